module dmt_update_engine
  import dmt_pkg::*;
  import dmt_lpm_pkg::*;
#(
    localparam int unsigned ACL_TABLES = 2,
    localparam int unsigned ACL_STASH_INDEX_W = $clog2(ACL_STASH),
    localparam int unsigned ACL_OCCUPANCY_W = 16,
    localparam int unsigned STASH_USED_W = EM_STASH_INDEX_W + 1
) (
    input logic clk,
    input logic rst_n,

    // commands and completions
    input  logic        cmdrx_upd_valid,
    output logic        upd_cmdrx_ready,
    input  command_t    cmdrx_upd_command,
    output logic        upd_cmdrx_idle,
    output logic        upd_cpltx_valid,
    input  logic        cpltx_upd_ready,
    output completion_t upd_cpltx_completion,

    // key selects
    output logic     [        TABLE_COUNT-1:0] upd_kb_select_write,
    output logic     [   KEY_BYTE_INDEX_W-1:0] upd_kb_select_first,
    output logic     [                    3:0] upd_kb_select_count,
    output key_sel_t [KEY_SEL_PER_COMMAND-1:0] upd_kb_select_values,

    // exact-match engines, index 0, 1, 2 for tables 0, 2, 4
    output logic            [EM_TABLES-1:0][EM_BANKS-1:0]              upd_em_req_valid,
    input  logic            [EM_TABLES-1:0][EM_BANKS-1:0]              em_upd_req_ready,
    output em_maint_req_t   [EM_TABLES-1:0][EM_BANKS-1:0]              upd_em_req,
    input  logic            [EM_TABLES-1:0][EM_BANKS-1:0]              em_upd_rsp_valid,
    input  em_entry_t       [EM_TABLES-1:0][EM_BANKS-1:0][EM_WAYS-1:0] em_upd_rsp_entries,
    output em_stash_write_t [EM_TABLES-1:0]                            upd_em_stash_write,
    input  em_entry_t       [EM_TABLES-1:0][EM_STASH-1:0]              em_upd_stash,
    input  logic            [EM_TABLES-1:0]                            em_init_done,

    // acl engines, index 0 for table 1 and 1 for table 5
    output logic       [ACL_TABLES-1:0][ACL_MEMORIES-1:0]                   upd_acl_req_valid,
    input  logic       [ACL_TABLES-1:0][ACL_MEMORIES-1:0]                   acl_upd_req_ready,
    output logic       [ACL_TABLES-1:0][ACL_MEMORIES-1:0]                   upd_acl_req_write,
    output logic       [ACL_TABLES-1:0][ACL_MEMORIES-1:0][ACL_BUCKET_W-1:0] upd_acl_req_bucket,
    output logic       [ACL_TABLES-1:0][ACL_MEMORIES-1:0][    ACL_WAYS-1:0] upd_acl_req_way_enable,
    output acl_entry_t [ACL_TABLES-1:0][ACL_MEMORIES-1:0]                   upd_acl_req_entry,
    input  logic       [ACL_TABLES-1:0][ACL_MEMORIES-1:0]                   acl_upd_rsp_valid,
    input  acl_entry_t [ACL_TABLES-1:0][ACL_MEMORIES-1:0][    ACL_WAYS-1:0] acl_upd_rsp_entries,

    output logic [ACL_TABLES-1:0] upd_acl_stash_write,
    output logic [ACL_TABLES-1:0][ACL_STASH_INDEX_W-1:0] upd_acl_stash_index,
    output logic [ACL_TABLES-1:0][ACL_MASK_INDEX_W-1:0] upd_acl_stash_mask,
    output acl_entry_t [ACL_TABLES-1:0] upd_acl_stash_entry,
    input acl_entry_t [ACL_TABLES-1:0][ACL_STASH-1:0] acl_upd_stash,
    input logic [ACL_TABLES-1:0][ACL_STASH-1:0][ACL_MASK_INDEX_W-1:0] acl_upd_stash_mask,

    output logic       [ACL_TABLES-1:0]                                        upd_acl_mask_write,
    output logic       [ACL_TABLES-1:0][  ACL_MASK_INDEX_W-1:0]                upd_acl_mask_index,
    output logic       [ACL_TABLES-1:0][         ACL_KEY_W-1:0]                upd_acl_mask_value,
    output logic       [ACL_TABLES-1:0]                                        upd_acl_owner_write,
    output logic       [ACL_TABLES-1:0][ACL_MEMORY_INDEX_W-1:0]                upd_acl_owner_memory,
    output acl_owner_t [ACL_TABLES-1:0]                                        upd_acl_owner,
    input  logic       [ACL_TABLES-1:0][         ACL_MASKS-1:0][ACL_KEY_W-1:0] acl_upd_masks,
    input  acl_owner_t [ACL_TABLES-1:0][      ACL_MEMORIES-1:0]                acl_upd_owners,
    input  logic       [ACL_TABLES-1:0]                                        acl_init_done,

    // route engine, table 3
    output logic              [LPM_LEVELS-1:0] upd_lpm_node_req_valid,
    input  logic              [LPM_LEVELS-1:0] lpm_upd_node_req_ready,
    output lpm_node_req_t     [LPM_LEVELS-1:0] upd_lpm_node_req,
    input  logic              [LPM_LEVELS-1:0] lpm_upd_node_rsp_valid,
    input  lpm_node_t         [LPM_LEVELS-1:0] lpm_upd_node_rsp,
    output logic                               upd_lpm_result_req_valid,
    input  logic                               lpm_upd_result_req_ready,
    output lpm_result_req_t                    upd_lpm_result_req,
    input  logic                               lpm_upd_result_rsp_valid,
    input  action_t                            lpm_upd_result_rsp,
    output lpm_root_index_t                    upd_lpm_root_index,
    input  lpm_root_t                          lpm_upd_root,
    output logic                               upd_lpm_root_write,
    output lpm_root_pointer_t                  upd_lpm_root_pending,
    output logic                               upd_lpm_root_flip,
    output logic                               upd_lpm_root_discard,
    input  logic                               lpm_init_done,

    // bundle controller
    output logic                              upd_bundle_req_valid,
    input  logic                              bundle_upd_req_ready,
    output bundle_request_e                   upd_bundle_req,
    input  logic                              bundle_upd_req_done,
    input  bundle_state_e                     bundle_upd_state,
    input  logic                              bundle_upd_committed,
    input  generation_t                       bundle_upd_generation,
    input  logic            [LOG_COUNT_W-1:0] bundle_upd_log_count,
    output logic                              upd_bundle_log_append,
    output log_record_t                       upd_bundle_log_record,
    output logic                              upd_bundle_cancel,
    output logic            [LOG_INDEX_W-1:0] upd_bundle_cancel_index,
    output logic                              upd_bundle_policy_write,
    output table_id_t                         upd_bundle_policy_table,
    output miss_policy_t                      upd_bundle_policy,
    input  logic                              bundle_upd_walk_valid,
    output logic                              upd_bundle_walk_ready,
    output logic                              upd_bundle_walk_held,
    input  walk_write_t                       bundle_upd_walk_write,
    input  logic                              bundle_lpm_flip,
    input  logic                              bundle_lpm_discard,

    // status, by table id
    output logic [TABLE_COUNT-1:0][EM_OCCUPANCY_W-1:0] upd_csr_occupancy,
    output logic [TABLE_COUNT-1:0][STASH_USED_W-1:0] upd_csr_stash_used,
    output logic [ACL_TABLES-1:0][ACL_MASKS-1:0][ACL_OCCUPANCY_W-1:0] upd_csr_acl_mask_occupancy,
    output logic [LPM_LEVELS-1:0][LPM_FREE_COUNT_W-1:0] upd_csr_lpm_free_nodes,
    output logic [LPM_FREE_COUNT_W-1:0] upd_csr_lpm_free_results,
    output logic upd_csr_command_error,
    output logic upd_csr_init_done
);

  localparam int unsigned EM_INDEX_W = $clog2(EM_TABLES);

  logic                                                      command_emupd_start;
  logic                                                      command_emupd_delete;
  logic         [       EM_INDEX_W-1:0]                      command_emupd_table;
  logic         [     EM_KEY_W_MAX-1:0]                      command_emupd_key;
  action_t                                                   command_emupd_action;
  logic         [      LOG_INDEX_W-1:0]                      command_emupd_log_index;
  logic                                                      emupd_command_done;
  status_e                                                   emupd_command_status;
  logic                                                      emupd_command_log_append;
  log_record_t                                               emupd_command_log_record;
  logic                                                      emupd_command_cancel;
  logic         [      LOG_INDEX_W-1:0]                      emupd_command_cancel_index;

  logic         [        EM_TABLES-1:0][ EM_OCCUPANCY_W-1:0] router_occupancy;
  logic         [        EM_TABLES-1:0][   STASH_USED_W-1:0] router_stash_used;
  logic                                                      router_bundle_walk_ready;
  logic                                                      bundle_router_walk_valid;
  walk_write_t                                               bundle_units_walk_write;

  logic                                                      command_aclupd_start;
  command_t                                                  command_aclupd_command;
  logic                                                      command_aclupd_log_full;
  logic         [      LOG_INDEX_W-1:0]                      command_aclupd_log_index;
  logic                                                      aclupd_command_done;
  status_e                                                   aclupd_command_status;
  logic                                                      aclupd_command_log_append;
  log_record_t                                               aclupd_command_log_record;
  logic                                                      aclupd_command_cancel;
  logic         [      LOG_INDEX_W-1:0]                      aclupd_command_cancel_index;
  logic                                                      bundle_aclupd_walk_valid;
  logic                                                      aclupd_bundle_walk_ready;
  logic         [       ACL_TABLES-1:0][ACL_OCCUPANCY_W-1:0] aclupd_occupancy;
  entry_flags_t [       ACL_TABLES-1:0][      ACL_STASH-1:0] acl_stash_flags;

  logic                                                      command_lpmupd_start;
  command_t                                                  command_lpmupd_command;
  logic                                                      command_lpmupd_log_full;
  logic                                                      lpmupd_command_done;
  status_e                                                   lpmupd_command_status;
  logic                                                      lpmupd_command_log_append;
  log_record_t                                               lpmupd_command_log_record;
  logic                                                      bundle_lpmupd_walk_valid;
  logic                                                      lpmupd_walk_ready;
  // read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                      lpmupd_idle;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                      lpmupd_releasing;
  logic         [LPM_ROUTE_COUNT_W-1:0]                      lpmupd_route_count;

  // init done, walk skid and fill by table id
  for (genvar a = 0; a < ACL_TABLES; a++) begin : g_acl_stash
    for (genvar i = 0; i < ACL_STASH; i++) begin : g_entry
      assign acl_stash_flags[a][i] = acl_upd_stash[a][i].flags;
    end
  end

  dmt_upd_status u_status (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .em_init_done            (em_init_done),
      .acl_init_done           (acl_init_done),
      .lpm_init_done           (lpm_init_done),
      .upd_csr_init_done       (upd_csr_init_done),
      .bundle_upd_walk_valid   (bundle_upd_walk_valid),
      .bundle_upd_walk_write   (bundle_upd_walk_write),
      .upd_bundle_walk_ready   (upd_bundle_walk_ready),
      .upd_bundle_walk_held    (upd_bundle_walk_held),
      .bundle_router_walk_valid(bundle_router_walk_valid),
      .bundle_aclupd_walk_valid(bundle_aclupd_walk_valid),
      .bundle_lpmupd_walk_valid(bundle_lpmupd_walk_valid),
      .bundle_units_walk_write (bundle_units_walk_write),
      .router_bundle_walk_ready(router_bundle_walk_ready),
      .aclupd_bundle_walk_ready(aclupd_bundle_walk_ready),
      .lpmupd_walk_ready       (lpmupd_walk_ready),
      .router_occupancy        (router_occupancy),
      .router_stash_used       (router_stash_used),
      .aclupd_occupancy        (aclupd_occupancy),
      .acl_upd_stash_flags     (acl_stash_flags),
      .lpmupd_route_count      (lpmupd_route_count),
      .upd_csr_occupancy       (upd_csr_occupancy),
      .upd_csr_stash_used      (upd_csr_stash_used)
  );

  dmt_upd_command u_command (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .init_done                  (upd_csr_init_done),
      .cmdrx_upd_valid            (cmdrx_upd_valid),
      .upd_cmdrx_ready            (upd_cmdrx_ready),
      .cmdrx_upd_command          (cmdrx_upd_command),
      .upd_cmdrx_idle             (upd_cmdrx_idle),
      .upd_cpltx_valid            (upd_cpltx_valid),
      .cpltx_upd_ready            (cpltx_upd_ready),
      .upd_cpltx_completion       (upd_cpltx_completion),
      .upd_kb_select_write        (upd_kb_select_write),
      .upd_kb_select_first        (upd_kb_select_first),
      .upd_kb_select_count        (upd_kb_select_count),
      .upd_kb_select_values       (upd_kb_select_values),
      .upd_bundle_req_valid       (upd_bundle_req_valid),
      .bundle_upd_req_ready       (bundle_upd_req_ready),
      .upd_bundle_req             (upd_bundle_req),
      .bundle_upd_req_done        (bundle_upd_req_done),
      .bundle_upd_state           (bundle_upd_state),
      .bundle_upd_committed       (bundle_upd_committed),
      .bundle_upd_generation      (bundle_upd_generation),
      .bundle_upd_log_count       (bundle_upd_log_count),
      .upd_bundle_log_append      (upd_bundle_log_append),
      .upd_bundle_log_record      (upd_bundle_log_record),
      .upd_bundle_cancel          (upd_bundle_cancel),
      .upd_bundle_cancel_index    (upd_bundle_cancel_index),
      .upd_bundle_policy_write    (upd_bundle_policy_write),
      .upd_bundle_policy_table    (upd_bundle_policy_table),
      .upd_bundle_policy          (upd_bundle_policy),
      .command_emupd_start        (command_emupd_start),
      .command_emupd_delete       (command_emupd_delete),
      .command_emupd_table        (command_emupd_table),
      .command_emupd_key          (command_emupd_key),
      .command_emupd_action       (command_emupd_action),
      .command_emupd_log_index    (command_emupd_log_index),
      .emupd_command_done         (emupd_command_done),
      .emupd_command_status       (emupd_command_status),
      .emupd_command_log_append   (emupd_command_log_append),
      .emupd_command_log_record   (emupd_command_log_record),
      .emupd_command_cancel       (emupd_command_cancel),
      .emupd_command_cancel_index (emupd_command_cancel_index),
      .command_aclupd_start       (command_aclupd_start),
      .command_aclupd_command     (command_aclupd_command),
      .command_aclupd_log_full    (command_aclupd_log_full),
      .command_aclupd_log_index   (command_aclupd_log_index),
      .aclupd_command_done        (aclupd_command_done),
      .aclupd_command_status      (aclupd_command_status),
      .aclupd_command_log_append  (aclupd_command_log_append),
      .aclupd_command_log_record  (aclupd_command_log_record),
      .aclupd_command_cancel      (aclupd_command_cancel),
      .aclupd_command_cancel_index(aclupd_command_cancel_index),
      .command_lpmupd_start       (command_lpmupd_start),
      .command_lpmupd_command     (command_lpmupd_command),
      .command_lpmupd_log_full    (command_lpmupd_log_full),
      .lpmupd_command_done        (lpmupd_command_done),
      .lpmupd_command_status      (lpmupd_command_status),
      .lpmupd_command_log_append  (lpmupd_command_log_append),
      .lpmupd_command_log_record  (lpmupd_command_log_record),
      .lpmupd_command_releasing   (lpmupd_releasing),
      .upd_command_occupancy      (upd_csr_occupancy),
      .upd_csr_command_error      (upd_csr_command_error)
  );

  // exact-match operations and the write routing to the engines
  dmt_em_maint u_em_maint (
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
      .bundle_upd_walk_valid     (bundle_router_walk_valid),
      .router_bundle_walk_ready  (router_bundle_walk_ready),
      .bundle_upd_walk_write     (bundle_units_walk_write),
      .upd_em_req_valid          (upd_em_req_valid),
      .em_upd_req_ready          (em_upd_req_ready),
      .upd_em_req                (upd_em_req),
      .em_upd_rsp_valid          (em_upd_rsp_valid),
      .em_upd_rsp_entries        (em_upd_rsp_entries),
      .upd_em_stash_write        (upd_em_stash_write),
      .em_upd_stash              (em_upd_stash),
      .router_occupancy          (router_occupancy),
      .router_stash_used         (router_stash_used)
  );

  // acl operations and layout commands of tables 1 and 5
  dmt_acl_update u_acl_update (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .upd_acl_start         (command_aclupd_start),
      .upd_acl_command       (command_aclupd_command),
      .upd_acl_log_full      (command_aclupd_log_full),
      .upd_acl_log_index     (command_aclupd_log_index),
      .acl_upd_done          (aclupd_command_done),
      .acl_upd_status        (aclupd_command_status),
      .acl_upd_log_append    (aclupd_command_log_append),
      .acl_upd_log_record    (aclupd_command_log_record),
      .acl_upd_cancel        (aclupd_command_cancel),
      .acl_upd_cancel_index  (aclupd_command_cancel_index),
      .upd_acl_walk_valid    (bundle_aclupd_walk_valid),
      .acl_upd_walk_ready    (aclupd_bundle_walk_ready),
      .upd_acl_walk_write    (bundle_units_walk_write),
      .upd_acl_req_valid     (upd_acl_req_valid),
      .acl_upd_req_ready     (acl_upd_req_ready),
      .upd_acl_req_write     (upd_acl_req_write),
      .upd_acl_req_bucket    (upd_acl_req_bucket),
      .upd_acl_req_way_enable(upd_acl_req_way_enable),
      .upd_acl_req_entry     (upd_acl_req_entry),
      .acl_upd_rsp_valid     (acl_upd_rsp_valid),
      .acl_upd_rsp_entries   (acl_upd_rsp_entries),
      .upd_acl_stash_write   (upd_acl_stash_write),
      .upd_acl_stash_index   (upd_acl_stash_index),
      .upd_acl_stash_mask    (upd_acl_stash_mask),
      .upd_acl_stash_entry   (upd_acl_stash_entry),
      .acl_upd_stash         (acl_upd_stash),
      .acl_upd_stash_mask    (acl_upd_stash_mask),
      .upd_acl_mask_write    (upd_acl_mask_write),
      .upd_acl_mask_index    (upd_acl_mask_index),
      .upd_acl_mask_value    (upd_acl_mask_value),
      .upd_acl_owner_write   (upd_acl_owner_write),
      .upd_acl_owner_memory  (upd_acl_owner_memory),
      .upd_acl_owner         (upd_acl_owner),
      .acl_upd_masks         (acl_upd_masks),
      .acl_upd_owners        (acl_upd_owners),
      .acl_upd_occupancy     (aclupd_occupancy),
      .acl_upd_mask_occupancy(upd_csr_acl_mask_occupancy)
  );

  // route operations of table 3 and the route records of the walk
  dmt_lpm_update u_lpm_update (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .upd_lpm_start           (command_lpmupd_start),
      .upd_lpm_command         (command_lpmupd_command),
      .upd_lpm_log_full        (command_lpmupd_log_full),
      .lpm_upd_idle            (lpmupd_idle),
      .lpm_upd_done            (lpmupd_command_done),
      .lpm_upd_status          (lpmupd_command_status),
      .lpm_upd_log_append      (lpmupd_command_log_append),
      .lpm_upd_log_record      (lpmupd_command_log_record),
      .upd_lpm_walk_valid      (bundle_lpmupd_walk_valid),
      .lpm_upd_walk_ready      (lpmupd_walk_ready),
      .upd_lpm_walk_write      (bundle_units_walk_write),
      .bundle_lpm_flip         (bundle_lpm_flip),
      .bundle_lpm_discard      (bundle_lpm_discard),
      .lpm_upd_releasing       (lpmupd_releasing),
      .upd_lpm_node_req_valid  (upd_lpm_node_req_valid),
      .lpm_upd_node_req_ready  (lpm_upd_node_req_ready),
      .upd_lpm_node_req        (upd_lpm_node_req),
      .lpm_upd_node_rsp_valid  (lpm_upd_node_rsp_valid),
      .lpm_upd_node_rsp        (lpm_upd_node_rsp),
      .upd_lpm_result_req_valid(upd_lpm_result_req_valid),
      .lpm_upd_result_req_ready(lpm_upd_result_req_ready),
      .upd_lpm_result_req      (upd_lpm_result_req),
      .lpm_upd_result_rsp_valid(lpm_upd_result_rsp_valid),
      .lpm_upd_result_rsp      (lpm_upd_result_rsp),
      .upd_lpm_root_index      (upd_lpm_root_index),
      .lpm_upd_root            (lpm_upd_root),
      .upd_lpm_root_write      (upd_lpm_root_write),
      .upd_lpm_root_pending    (upd_lpm_root_pending),
      .upd_lpm_root_flip       (upd_lpm_root_flip),
      .upd_lpm_root_discard    (upd_lpm_root_discard),
      .lpm_upd_route_count     (lpmupd_route_count),
      .lpm_upd_free_nodes      (upd_csr_lpm_free_nodes),
      .lpm_upd_free_results    (upd_csr_lpm_free_results)
  );

endmodule
