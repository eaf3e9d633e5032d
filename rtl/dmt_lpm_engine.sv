module dmt_lpm_engine
  import dmt_pkg::*;
  import dmt_lpm_pkg::*;
#(
    localparam int unsigned KEY_W = KEY_BYTES[3] * 8
) (
    input logic clk,
    input logic rst_n,

    // lookup
    input logic             seq_lpm_lookup_valid,
    input logic             seq_lpm_gen_parity,
    input logic [KEY_W-1:0] kb_lpm_key,
    input logic             bundle_lpm_flag_parity,

    output logic    lpm_seq_hit,
    output action_t lpm_seq_action,

    // node memories
    input  logic          [LPM_LEVELS-1:0] upd_lpm_node_req_valid,
    output logic          [LPM_LEVELS-1:0] lpm_upd_node_req_ready,
    input  lpm_node_req_t [LPM_LEVELS-1:0] upd_lpm_node_req,
    output logic          [LPM_LEVELS-1:0] lpm_upd_node_rsp_valid,
    output lpm_node_t     [LPM_LEVELS-1:0] lpm_upd_node_rsp,

    // result memory
    input  logic            upd_lpm_result_req_valid,
    output logic            lpm_upd_result_req_ready,
    input  lpm_result_req_t upd_lpm_result_req,
    output logic            lpm_upd_result_rsp_valid,
    output action_t         lpm_upd_result_rsp,

    // roots
    input  lpm_root_index_t   upd_lpm_root_index,
    output lpm_root_t         lpm_upd_root,
    input  logic              upd_lpm_root_write,
    input  lpm_root_pointer_t upd_lpm_root_pending,
    input  logic              upd_lpm_root_flip,
    input  logic              upd_lpm_root_discard,

    output logic lpm_init_done
);

  lpm_walk_t [          LPM_LEVELS:0] level_walk;
  logic      [          LPM_LEVELS:0] level_read_next;
  logic                               level_clear;
  logic                               level_clear_next;
  logic      [LPM_NODE_ADDRESS_W-1:0] clear_address;

  // clear and roots, the key stage and the root read
  dmt_lpm_root_table u_root (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .seq_lpm_lookup_valid    (seq_lpm_lookup_valid),
      .seq_lpm_gen_parity      (seq_lpm_gen_parity),
      .kb_lpm_key              (kb_lpm_key),
      .bundle_lpm_flag_parity  (bundle_lpm_flag_parity),
      .root_level_walk_s2      (level_walk[0]),
      .root_level_read_next    (level_read_next[0]),
      .root_engine_init_done   (lpm_init_done),
      .root_level_clear        (level_clear),
      .root_level_clear_next   (level_clear_next),
      .root_level_clear_address(clear_address),
      .upd_lpm_root_index      (upd_lpm_root_index),
      .lpm_upd_root            (lpm_upd_root),
      .upd_lpm_root_write      (upd_lpm_root_write),
      .upd_lpm_root_pending    (upd_lpm_root_pending),
      .upd_lpm_root_flip       (upd_lpm_root_flip),
      .upd_lpm_root_discard    (upd_lpm_root_discard)
  );

  // eight levels of three cycles, level l issues its read in s2 + 3l
  for (genvar level = 0; level < LPM_LEVELS; level++) begin : g_level
    localparam int unsigned NODES = (level == 0) ? LPM_LEVEL0_NODES : LPM_LEVEL_NODES;
    localparam int unsigned ADDRESS_W = $clog2(NODES);

    dmt_lpm_level #(
        .LEVEL(level),
        .NODES(NODES)
    ) u_level (
        .clk                       (clk),
        .rst_n                     (rst_n),
        .engine_level_clear        (level_clear),
        .engine_level_clear_next   (level_clear_next),
        .engine_level_clear_address(clear_address[ADDRESS_W-1:0]),
        .upstream_level_walk_c0    (level_walk[level]),
        .level_downstream_walk_c3  (level_walk[level+1]),
        .upstream_level_read_next  (level_read_next[level]),
        .level_downstream_read_next(level_read_next[level+1]),
        .upd_level_req_valid       (upd_lpm_node_req_valid[level]),
        .level_upd_req_ready       (lpm_upd_node_req_ready[level]),
        .upd_level_req             (upd_lpm_node_req[level]),
        .level_upd_rsp_valid       (lpm_upd_node_rsp_valid[level]),
        .level_upd_rsp_node        (lpm_upd_node_rsp[level])
    );
  end

  // result read, hit and action
  dmt_lpm_result_table u_result (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .root_result_init_done   (lpm_init_done),
      .root_result_clear_next  (level_clear_next),
      .level_result_walk_s26   (level_walk[LPM_LEVELS]),
      .level_result_read_next  (level_read_next[LPM_LEVELS]),
      .lpm_seq_hit             (lpm_seq_hit),
      .lpm_seq_action          (lpm_seq_action),
      .upd_lpm_result_req_valid(upd_lpm_result_req_valid),
      .lpm_upd_result_req_ready(lpm_upd_result_req_ready),
      .upd_lpm_result_req      (upd_lpm_result_req),
      .lpm_upd_result_rsp_valid(lpm_upd_result_rsp_valid),
      .lpm_upd_result_rsp      (lpm_upd_result_rsp)
  );

endmodule
