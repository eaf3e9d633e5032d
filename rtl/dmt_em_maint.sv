module dmt_em_maint
  import dmt_pkg::*;
#(
    localparam int unsigned EM_INDEX_W   = $clog2(EM_TABLES),
    localparam int unsigned STASH_USED_W = $clog2(EM_STASH + 1)
) (
    input logic clk,
    input logic rst_n,

    // operation from the command unit
    input  logic                           command_emupd_start,
    input  logic                           command_emupd_delete,
    input  logic        [  EM_INDEX_W-1:0] command_emupd_table,
    input  logic        [EM_KEY_W_MAX-1:0] command_emupd_key,
    input  action_t                        command_emupd_action,
    input  logic        [ LOG_INDEX_W-1:0] command_emupd_log_index,
    output logic                           emupd_command_done,
    output status_e                        emupd_command_status,
    output logic                           emupd_command_log_append,
    output log_record_t                    emupd_command_log_record,
    output logic                           emupd_command_cancel,
    output logic        [ LOG_INDEX_W-1:0] emupd_command_cancel_index,

    // sweep and rollback writes
    input  logic        bundle_upd_walk_valid,
    output logic        router_bundle_walk_ready,
    input  walk_write_t bundle_upd_walk_write,

    // exact-match engines
    output logic            [EM_TABLES-1:0][EM_BANKS-1:0]              upd_em_req_valid,
    input  logic            [EM_TABLES-1:0][EM_BANKS-1:0]              em_upd_req_ready,
    output em_maint_req_t   [EM_TABLES-1:0][EM_BANKS-1:0]              upd_em_req,
    input  logic            [EM_TABLES-1:0][EM_BANKS-1:0]              em_upd_rsp_valid,
    input  em_entry_t       [EM_TABLES-1:0][EM_BANKS-1:0][EM_WAYS-1:0] em_upd_rsp_entries,
    output em_stash_write_t [EM_TABLES-1:0]                            upd_em_stash_write,
    input  em_entry_t       [EM_TABLES-1:0][EM_STASH-1:0]              em_upd_stash,

    // table fill
    output logic [EM_TABLES-1:0][EM_OCCUPANCY_W-1:0] router_occupancy,
    output logic [EM_TABLES-1:0][  STASH_USED_W-1:0] router_stash_used
);

  logic            [    EM_INDEX_W-1:0]              emupd_router_table;
  logic            [      EM_BANKS-1:0]              emupd_router_req_valid;
  logic            [      EM_BANKS-1:0]              router_emupd_req_ready;
  em_maint_req_t   [      EM_BANKS-1:0]              emupd_router_req;
  logic                                              emupd_router_fill;
  logic                                              emupd_router_free;
  logic            [      EM_BANKS-1:0]              router_emupd_rsp_valid;
  em_entry_t       [      EM_BANKS-1:0][EM_WAYS-1:0] router_emupd_rsp_entries;
  em_stash_write_t                                   emupd_router_stash_write;
  em_entry_t       [      EM_STASH-1:0]              router_emupd_stash;
  logic            [EM_OCCUPANCY_W-1:0]              router_emupd_occupancy;

  dmt_em_update u_em_update (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .command_emupd_start       (command_emupd_start),
      .command_emupd_delete      (command_emupd_delete),
      .command_emupd_table       (command_emupd_table),
      .command_emupd_key         (command_emupd_key),
      .command_emupd_action      (command_emupd_action),
      .command_emupd_log_index   (command_emupd_log_index),
      .emupd_command_done        (emupd_command_done),
      .emupd_command_status      (emupd_command_status),
      .emupd_command_log_append  (emupd_command_log_append),
      .emupd_command_log_record  (emupd_command_log_record),
      .emupd_command_cancel      (emupd_command_cancel),
      .emupd_command_cancel_index(emupd_command_cancel_index),
      .emupd_router_table        (emupd_router_table),
      .emupd_router_req_valid    (emupd_router_req_valid),
      .router_emupd_req_ready    (router_emupd_req_ready),
      .emupd_router_req          (emupd_router_req),
      .emupd_router_fill         (emupd_router_fill),
      .emupd_router_free         (emupd_router_free),
      .router_emupd_rsp_valid    (router_emupd_rsp_valid),
      .router_emupd_rsp_entries  (router_emupd_rsp_entries),
      .emupd_router_stash_write  (emupd_router_stash_write),
      .router_emupd_stash        (router_emupd_stash),
      .router_emupd_occupancy    (router_emupd_occupancy)
  );

  dmt_upd_router u_router (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .emupd_router_table      (emupd_router_table),
      .emupd_router_req_valid  (emupd_router_req_valid),
      .router_emupd_req_ready  (router_emupd_req_ready),
      .emupd_router_req        (emupd_router_req),
      .emupd_router_fill       (emupd_router_fill),
      .emupd_router_free       (emupd_router_free),
      .router_emupd_rsp_valid  (router_emupd_rsp_valid),
      .router_emupd_rsp_entries(router_emupd_rsp_entries),
      .emupd_router_stash_write(emupd_router_stash_write),
      .router_emupd_stash      (router_emupd_stash),
      .router_emupd_occupancy  (router_emupd_occupancy),
      .bundle_upd_walk_valid   (bundle_upd_walk_valid),
      .router_bundle_walk_ready(router_bundle_walk_ready),
      .bundle_upd_walk_write   (bundle_upd_walk_write),
      .upd_em_req_valid        (upd_em_req_valid),
      .em_upd_req_ready        (em_upd_req_ready),
      .upd_em_req              (upd_em_req),
      .em_upd_rsp_valid        (em_upd_rsp_valid),
      .em_upd_rsp_entries      (em_upd_rsp_entries),
      .upd_em_stash_write      (upd_em_stash_write),
      .em_upd_stash            (em_upd_stash),
      .router_occupancy        (router_occupancy),
      .router_stash_used       (router_stash_used)
  );

endmodule
