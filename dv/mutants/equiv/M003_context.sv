// the mutated line drives only router_emupd_req_ready, whose cone holds the
// table index, the engines' ready and the bank request registers with the
// valids and walk headers that load them, so the entries are tied off.
// The exact-match sub-unit never gives an index of EM_TABLES or more (see
// M003_range.sv), so such an index is folded onto table 0 here.
module m003_context
  import dmt_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic [$clog2(EM_TABLES)-1:0]         table_in,
    input  logic [         EM_BANKS-1:0]         emupd_router_req_valid,
    input  logic [EM_TABLES-1:0][EM_BANKS-1:0]   em_upd_req_ready,
    input  logic [EM_TABLES-1:0][EM_BANKS-1:0]   em_upd_rsp_valid,
    input  logic                                 bundle_upd_walk_valid,
    input  walk_header_t                         bundle_upd_walk_header,
    output logic [         EM_BANKS-1:0]         router_emupd_req_ready
);

  logic [$clog2(EM_TABLES)-1:0] table_index;

  assign table_index = (table_in < EM_TABLES) ? table_in : '0;

  dmt_upd_router u_router (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .emupd_router_table      (table_index),
      .emupd_router_req_valid  (emupd_router_req_valid),
      .router_emupd_req_ready  (router_emupd_req_ready),
      .emupd_router_req        ('0),
      .emupd_router_fill       (1'b0),
      .emupd_router_free       (1'b0),
      .router_emupd_rsp_valid  (),
      .router_emupd_rsp_entries(),
      .emupd_router_stash_write('0),
      .router_emupd_stash      (),
      .router_emupd_occupancy  (),
      .bundle_upd_walk_valid   (bundle_upd_walk_valid),
      .router_bundle_walk_ready(),
      .bundle_upd_walk_write   (walk_write_from(bundle_upd_walk_header, '0)),
      .upd_em_req_valid        (),
      .em_upd_req_ready        (em_upd_req_ready),
      .upd_em_req              (),
      .em_upd_rsp_valid        (em_upd_rsp_valid),
      .em_upd_rsp_entries      ('0),
      .upd_em_stash_write      (),
      .em_upd_stash            ('0),
      .router_occupancy        (),
      .router_stash_used       ()
  );

endmodule
