module dmt_top
  import dmt_pkg::*;
  import dmt_lpm_pkg::*;
#(
    localparam int unsigned AXIL_ADDRESS_W = 16,
    localparam int unsigned AXIL_DATA_W = 32,
    localparam int unsigned AXIL_STROBE_W = AXIL_DATA_W / 8,
    localparam int unsigned AXIL_PROT_W = 3,
    localparam int unsigned AXIL_RESP_W = 2
) (
    input logic clk,
    input logic rst_n,

    input logic             hv_valid,
    input logic [TAG_W-1:0] hv_tag,
    input logic [ HV_W-1:0] hv_data,

    output logic                                              result_valid,
    output logic [               TAG_W-1:0]                   result_tag,
    output logic [         TABLE_COUNT-1:0][ACTION_PTR_W-1:0] result_action_ptr,
    output logic [         TABLE_COUNT-1:0]                   result_executed,
    output logic [         TABLE_COUNT-1:0]                   result_hit,
    output logic [              META_W-1:0]                   result_metadata,
    output logic [               GEN_W-1:0]                   result_generation,
    output logic [$bits(disposition_e)-1:0]                   result_disposition,
    output logic [          TABLE_ID_W-1:0]                   result_deciding_table,

    input  logic                      s_axil_awvalid,
    output logic                      s_axil_awready,
    input  logic [AXIL_ADDRESS_W-1:0] s_axil_awaddr,
    input  logic [   AXIL_PROT_W-1:0] s_axil_awprot,
    input  logic                      s_axil_wvalid,
    output logic                      s_axil_wready,
    input  logic [   AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [ AXIL_STROBE_W-1:0] s_axil_wstrb,
    output logic                      s_axil_bvalid,
    input  logic                      s_axil_bready,
    output logic [   AXIL_RESP_W-1:0] s_axil_bresp,
    input  logic                      s_axil_arvalid,
    output logic                      s_axil_arready,
    input  logic [AXIL_ADDRESS_W-1:0] s_axil_araddr,
    input  logic [   AXIL_PROT_W-1:0] s_axil_arprot,
    output logic                      s_axil_rvalid,
    input  logic                      s_axil_rready,
    output logic [   AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [   AXIL_RESP_W-1:0] s_axil_rresp,

    input  logic              s_axis_cmd_tvalid,
    output logic              s_axis_cmd_tready,
    input  logic [AXIS_W-1:0] s_axis_cmd_tdata,
    input  logic              s_axis_cmd_tlast,

    output logic              m_axis_cpl_tvalid,
    input  logic              m_axis_cpl_tready,
    output logic [AXIS_W-1:0] m_axis_cpl_tdata,
    output logic              m_axis_cpl_tlast,

    output logic irq
);

  localparam int unsigned SELECT_COUNT_W = $clog2(KEY_SEL_PER_COMMAND + 1);
  localparam int unsigned ACL_TABLES = 2;
  localparam int unsigned ACL_TABLE_ID[ACL_TABLES] = '{1, 5};
  localparam int unsigned ACL_STASH_INDEX_W = $clog2(ACL_STASH);
  localparam int unsigned ACL_OCCUPANCY_W = 16;
  localparam int unsigned ROUTE_TABLE = 3;

  logic rst_sync_n;

  // sequencer
  generation_t bundle_seq_generation;
  logic bundle_flag_parity;
  miss_policy_t [TABLE_COUNT-1:0] bundle_seq_policy_active;
  miss_policy_t [TABLE_COUNT-1:0] bundle_seq_policy_pending;
  logic [TABLE_COUNT-1:0] bundle_seq_policy_dirty;
  logic [TABLE_COUNT-1:0] seq_kb_valid;
  logic [TABLE_COUNT-1:0][HV_W-1:0] seq_kb_header;
  metadata_t [TABLE_COUNT-1:0] seq_kb_metadata;
  logic [TABLE_COUNT-1:0] seq_engine_lookup_valid;
  logic [TABLE_COUNT-1:0] seq_engine_gen_parity;
  logic [TABLE_COUNT-1:0] engine_seq_hit;
  action_t [TABLE_COUNT-1:0] engine_seq_action;
  result_t seq_result;
  logic seq_csr_overrun;
  logic [TABLE_COUNT-1:0] seq_csr_lookup;
  logic [TABLE_COUNT-1:0] seq_csr_hit;
  logic seq_csr_result;
  logic seq_csr_drop;
  logic seq_csr_punt;

  // key selects
  logic [TABLE_COUNT-1:0] upd_kb_select_write;
  logic [KEY_BYTE_INDEX_W-1:0] upd_kb_select_first;
  logic [SELECT_COUNT_W-1:0] upd_kb_select_count;
  key_sel_t [KEY_SEL_PER_COMMAND-1:0] upd_kb_select_values;

  // exact-match maintenance
  logic [EM_TABLES-1:0][EM_BANKS-1:0] upd_em_req_valid;
  logic [EM_TABLES-1:0][EM_BANKS-1:0] em_upd_req_ready;
  em_maint_req_t [EM_TABLES-1:0][EM_BANKS-1:0] upd_em_req;
  logic [EM_TABLES-1:0][EM_BANKS-1:0] em_upd_rsp_valid;
  em_entry_t [EM_TABLES-1:0][EM_BANKS-1:0][EM_WAYS-1:0] em_upd_rsp_entries;
  em_stash_write_t [EM_TABLES-1:0] upd_em_stash_write;
  em_entry_t [EM_TABLES-1:0][EM_STASH-1:0] em_upd_stash;
  logic [EM_TABLES-1:0] em_init_done;

  // acl maintenance and layout
  logic [ACL_TABLES-1:0][ACL_MEMORIES-1:0] upd_acl_req_valid;
  logic [ACL_TABLES-1:0][ACL_MEMORIES-1:0] acl_upd_req_ready;
  logic [ACL_TABLES-1:0][ACL_MEMORIES-1:0] upd_acl_req_write;
  logic [ACL_TABLES-1:0][ACL_MEMORIES-1:0][ACL_BUCKET_W-1:0] upd_acl_req_bucket;
  logic [ACL_TABLES-1:0][ACL_MEMORIES-1:0][ACL_WAYS-1:0] upd_acl_req_way_enable;
  acl_entry_t [ACL_TABLES-1:0][ACL_MEMORIES-1:0] upd_acl_req_entry;
  logic [ACL_TABLES-1:0][ACL_MEMORIES-1:0] acl_upd_rsp_valid;
  acl_entry_t [ACL_TABLES-1:0][ACL_MEMORIES-1:0][ACL_WAYS-1:0] acl_upd_rsp_entries;
  logic [ACL_TABLES-1:0] upd_acl_stash_write;
  logic [ACL_TABLES-1:0][ACL_STASH_INDEX_W-1:0] upd_acl_stash_index;
  logic [ACL_TABLES-1:0][ACL_MASK_INDEX_W-1:0] upd_acl_stash_mask;
  acl_entry_t [ACL_TABLES-1:0] upd_acl_stash_entry;
  acl_entry_t [ACL_TABLES-1:0][ACL_STASH-1:0] acl_upd_stash;
  logic [ACL_TABLES-1:0][ACL_STASH-1:0][ACL_MASK_INDEX_W-1:0] acl_upd_stash_mask;
  logic [ACL_TABLES-1:0] upd_acl_mask_write;
  logic [ACL_TABLES-1:0][ACL_MASK_INDEX_W-1:0] upd_acl_mask_index;
  logic [ACL_TABLES-1:0][ACL_KEY_W-1:0] upd_acl_mask_value;
  logic [ACL_TABLES-1:0] upd_acl_owner_write;
  logic [ACL_TABLES-1:0][ACL_MEMORY_INDEX_W-1:0] upd_acl_owner_memory;
  acl_owner_t [ACL_TABLES-1:0] upd_acl_owner;
  logic [ACL_TABLES-1:0][ACL_MASKS-1:0][ACL_KEY_W-1:0] acl_upd_masks;
  acl_owner_t [ACL_TABLES-1:0][ACL_MEMORIES-1:0] acl_upd_owners;
  logic [ACL_TABLES-1:0] acl_init_done;

  // route maintenance and roots
  logic [LPM_LEVELS-1:0] upd_lpm_node_req_valid;
  logic [LPM_LEVELS-1:0] lpm_upd_node_req_ready;
  lpm_node_req_t [LPM_LEVELS-1:0] upd_lpm_node_req;
  logic [LPM_LEVELS-1:0] lpm_upd_node_rsp_valid;
  lpm_node_t [LPM_LEVELS-1:0] lpm_upd_node_rsp;
  logic upd_lpm_result_req_valid;
  logic lpm_upd_result_req_ready;
  lpm_result_req_t upd_lpm_result_req;
  logic lpm_upd_result_rsp_valid;
  action_t lpm_upd_result_rsp;
  lpm_root_index_t upd_lpm_root_index;
  lpm_root_t lpm_upd_root;
  logic upd_lpm_root_write;
  lpm_root_pointer_t upd_lpm_root_pending;
  logic upd_lpm_root_flip;
  logic upd_lpm_root_discard;
  logic lpm_init_done;

  // commands and completions
  logic cmdrx_upd_valid;
  logic upd_cmdrx_ready;
  command_t cmdrx_upd_command;
  logic upd_cmdrx_idle;
  logic upd_cpltx_valid;
  logic cpltx_upd_ready;
  completion_t upd_cpltx_completion;
  logic cpltx_cmdrx_room;
  logic cmdrx_bundle_commit_accept;
  logic cmdrx_csr_framing_error;

  // bundle controller
  logic upd_bundle_req_valid;
  logic bundle_upd_req_ready;
  bundle_request_e upd_bundle_req;
  logic bundle_upd_req_done;
  bundle_state_e bundle_upd_state;
  logic bundle_upd_committed;
  generation_t bundle_upd_generation;
  logic [LOG_COUNT_W-1:0] bundle_upd_log_count;
  logic upd_bundle_log_append;
  log_record_t upd_bundle_log_record;
  logic upd_bundle_cancel;
  logic [LOG_INDEX_W-1:0] upd_bundle_cancel_index;
  logic upd_bundle_policy_write;
  table_id_t upd_bundle_policy_table;
  miss_policy_t upd_bundle_policy;
  logic bundle_upd_walk_valid;
  logic upd_bundle_walk_ready;
  logic upd_bundle_walk_held;
  walk_write_t bundle_upd_walk_write;
  logic bundle_walk_is_rollback;
  logic bundle_lpm_flip;
  logic bundle_lpm_discard;

  // status
  logic [TABLE_COUNT-1:0][EM_OCCUPANCY_W-1:0] upd_csr_occupancy;
  logic [TABLE_COUNT-1:0][EM_STASH_INDEX_W:0] upd_csr_stash_used;
  logic [ACL_TABLES-1:0][ACL_MASKS-1:0][ACL_OCCUPANCY_W-1:0] upd_csr_acl_mask_occupancy;
  logic [LPM_LEVELS-1:0][LPM_FREE_COUNT_W-1:0] upd_csr_lpm_free_nodes;
  logic [LPM_FREE_COUNT_W-1:0] upd_csr_lpm_free_results;
  logic upd_csr_command_error;
  logic upd_csr_init_done;
  bundle_state_e bundle_csr_state;
  generation_t bundle_csr_generation;
  logic [LOG_COUNT_W-1:0] bundle_csr_log_count;
  logic bundle_csr_commit;
  logic bundle_csr_abort;
  logic bundle_csr_fail;

  dmt_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  dmt_sequencer u_sequencer (
      .clk                      (clk),
      .rst_n                    (rst_sync_n),
      .hv_valid                 (hv_valid),
      .hv_tag                   (hv_tag),
      .hv_data                  (hv_data),
      .bundle_seq_generation    (bundle_seq_generation),
      .bundle_seq_flag_parity   (bundle_flag_parity),
      .bundle_seq_policy_active (bundle_seq_policy_active),
      .bundle_seq_policy_pending(bundle_seq_policy_pending),
      .bundle_seq_policy_dirty  (bundle_seq_policy_dirty),
      .seq_kb_valid             (seq_kb_valid),
      .seq_kb_header            (seq_kb_header),
      .seq_kb_metadata          (seq_kb_metadata),
      .seq_engine_lookup_valid  (seq_engine_lookup_valid),
      .seq_engine_gen_parity    (seq_engine_gen_parity),
      .engine_seq_hit           (engine_seq_hit),
      .engine_seq_action        (engine_seq_action),
      .result_valid             (result_valid),
      .result                   (seq_result),
      .seq_csr_overrun          (seq_csr_overrun),
      .seq_csr_lookup           (seq_csr_lookup),
      .seq_csr_hit              (seq_csr_hit),
      .seq_csr_result           (seq_csr_result),
      .seq_csr_drop             (seq_csr_drop),
      .seq_csr_punt             (seq_csr_punt)
  );

  assign result_tag            = seq_result.tag;
  assign result_action_ptr     = seq_result.action_ptr;
  assign result_executed       = seq_result.executed;
  assign result_hit            = seq_result.hit;
  assign result_metadata       = seq_result.metadata;
  assign result_generation     = seq_result.generation;
  assign result_disposition    = seq_result.disposition;
  assign result_deciding_table = seq_result.deciding_table;

  // key builders
  for (genvar t = 0; t < TABLE_COUNT; t++) begin : g_table
    logic [KEY_BYTES[t]*8-1:0] kb_engine_key;

    dmt_key_builder #(
        .KEY_BYTES(KEY_BYTES[t])
    ) u_key_builder (
        .clk                 (clk),
        .rst_n               (rst_sync_n),
        .seq_kb_valid        (seq_kb_valid[t]),
        .seq_kb_header       (seq_kb_header[t]),
        .seq_kb_metadata     (seq_kb_metadata[t]),
        .upd_kb_select_write (upd_kb_select_write[t]),
        .upd_kb_select_first (upd_kb_select_first),
        .upd_kb_select_count (upd_kb_select_count),
        .upd_kb_select_values(upd_kb_select_values),
        .kb_engine_key       (kb_engine_key)
    );
  end

  // exact-match engines
  for (genvar e = 0; e < EM_TABLES; e++) begin : g_em
    localparam int unsigned TABLE_INDEX = EM_TABLE_ID[e];

    dmt_em_engine #(
        .KEY_W   (EM_KEY_W[e]),
        .BUCKET_W(EM_BUCKET_W[e])
    ) u_em_engine (
        .clk                  (clk),
        .rst_n                (rst_sync_n),
        .seq_em_lookup_valid  (seq_engine_lookup_valid[TABLE_INDEX]),
        .seq_em_gen_parity    (seq_engine_gen_parity[TABLE_INDEX]),
        .kb_em_key            (g_table[TABLE_INDEX].kb_engine_key),
        .bundle_em_flag_parity(bundle_flag_parity),
        .em_seq_hit           (engine_seq_hit[TABLE_INDEX]),
        .em_seq_action        (engine_seq_action[TABLE_INDEX]),
        .upd_em_req_valid     (upd_em_req_valid[e]),
        .em_upd_req_ready     (em_upd_req_ready[e]),
        .upd_em_req           (upd_em_req[e]),
        .em_upd_rsp_valid     (em_upd_rsp_valid[e]),
        .em_upd_rsp_entries   (em_upd_rsp_entries[e]),
        .upd_em_stash_write   (upd_em_stash_write[e]),
        .em_upd_stash         (em_upd_stash[e]),
        .em_init_done         (em_init_done[e])
    );
  end

  // acl engines
  for (genvar a = 0; a < ACL_TABLES; a++) begin : g_acl
    localparam int unsigned TABLE_INDEX = ACL_TABLE_ID[a];

    dmt_acl_engine u_acl_engine (
        .clk                   (clk),
        .rst_n                 (rst_sync_n),
        .seq_acl_lookup_valid  (seq_engine_lookup_valid[TABLE_INDEX]),
        .seq_acl_gen_parity    (seq_engine_gen_parity[TABLE_INDEX]),
        .kb_acl_key            (g_table[TABLE_INDEX].kb_engine_key),
        .bundle_acl_flag_parity(bundle_flag_parity),
        .acl_seq_hit           (engine_seq_hit[TABLE_INDEX]),
        .acl_seq_action        (engine_seq_action[TABLE_INDEX]),
        .upd_acl_req_valid     (upd_acl_req_valid[a]),
        .acl_upd_req_ready     (acl_upd_req_ready[a]),
        .upd_acl_req_write     (upd_acl_req_write[a]),
        .upd_acl_req_bucket    (upd_acl_req_bucket[a]),
        .upd_acl_req_way_enable(upd_acl_req_way_enable[a]),
        .upd_acl_req_entry     (upd_acl_req_entry[a]),
        .acl_upd_rsp_valid     (acl_upd_rsp_valid[a]),
        .acl_upd_rsp_entries   (acl_upd_rsp_entries[a]),
        .upd_acl_stash_write   (upd_acl_stash_write[a]),
        .upd_acl_stash_index   (upd_acl_stash_index[a]),
        .upd_acl_stash_mask    (upd_acl_stash_mask[a]),
        .upd_acl_stash_entry   (upd_acl_stash_entry[a]),
        .acl_upd_stash         (acl_upd_stash[a]),
        .acl_upd_stash_mask    (acl_upd_stash_mask[a]),
        .upd_acl_mask_write    (upd_acl_mask_write[a]),
        .upd_acl_mask_index    (upd_acl_mask_index[a]),
        .upd_acl_mask_value    (upd_acl_mask_value[a]),
        .upd_acl_owner_write   (upd_acl_owner_write[a]),
        .upd_acl_owner_memory  (upd_acl_owner_memory[a]),
        .upd_acl_owner         (upd_acl_owner[a]),
        .acl_upd_masks         (acl_upd_masks[a]),
        .acl_upd_owners        (acl_upd_owners[a]),
        .acl_init_done         (acl_init_done[a])
    );
  end

  // route engine
  dmt_lpm_engine u_lpm_engine (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .seq_lpm_lookup_valid    (seq_engine_lookup_valid[ROUTE_TABLE]),
      .seq_lpm_gen_parity      (seq_engine_gen_parity[ROUTE_TABLE]),
      .kb_lpm_key              (g_table[ROUTE_TABLE].kb_engine_key),
      .bundle_lpm_flag_parity  (bundle_flag_parity),
      .lpm_seq_hit             (engine_seq_hit[ROUTE_TABLE]),
      .lpm_seq_action          (engine_seq_action[ROUTE_TABLE]),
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
      .lpm_init_done           (lpm_init_done)
  );

  dmt_update_engine u_update_engine (
      .clk                       (clk),
      .rst_n                     (rst_sync_n),
      .cmdrx_upd_valid           (cmdrx_upd_valid),
      .upd_cmdrx_ready           (upd_cmdrx_ready),
      .cmdrx_upd_command         (cmdrx_upd_command),
      .upd_cmdrx_idle            (upd_cmdrx_idle),
      .upd_cpltx_valid           (upd_cpltx_valid),
      .cpltx_upd_ready           (cpltx_upd_ready),
      .upd_cpltx_completion      (upd_cpltx_completion),
      .upd_kb_select_write       (upd_kb_select_write),
      .upd_kb_select_first       (upd_kb_select_first),
      .upd_kb_select_count       (upd_kb_select_count),
      .upd_kb_select_values      (upd_kb_select_values),
      .upd_em_req_valid          (upd_em_req_valid),
      .em_upd_req_ready          (em_upd_req_ready),
      .upd_em_req                (upd_em_req),
      .em_upd_rsp_valid          (em_upd_rsp_valid),
      .em_upd_rsp_entries        (em_upd_rsp_entries),
      .upd_em_stash_write        (upd_em_stash_write),
      .em_upd_stash              (em_upd_stash),
      .em_init_done              (em_init_done),
      .upd_acl_req_valid         (upd_acl_req_valid),
      .acl_upd_req_ready         (acl_upd_req_ready),
      .upd_acl_req_write         (upd_acl_req_write),
      .upd_acl_req_bucket        (upd_acl_req_bucket),
      .upd_acl_req_way_enable    (upd_acl_req_way_enable),
      .upd_acl_req_entry         (upd_acl_req_entry),
      .acl_upd_rsp_valid         (acl_upd_rsp_valid),
      .acl_upd_rsp_entries       (acl_upd_rsp_entries),
      .upd_acl_stash_write       (upd_acl_stash_write),
      .upd_acl_stash_index       (upd_acl_stash_index),
      .upd_acl_stash_mask        (upd_acl_stash_mask),
      .upd_acl_stash_entry       (upd_acl_stash_entry),
      .acl_upd_stash             (acl_upd_stash),
      .acl_upd_stash_mask        (acl_upd_stash_mask),
      .upd_acl_mask_write        (upd_acl_mask_write),
      .upd_acl_mask_index        (upd_acl_mask_index),
      .upd_acl_mask_value        (upd_acl_mask_value),
      .upd_acl_owner_write       (upd_acl_owner_write),
      .upd_acl_owner_memory      (upd_acl_owner_memory),
      .upd_acl_owner             (upd_acl_owner),
      .acl_upd_masks             (acl_upd_masks),
      .acl_upd_owners            (acl_upd_owners),
      .acl_init_done             (acl_init_done),
      .upd_lpm_node_req_valid    (upd_lpm_node_req_valid),
      .lpm_upd_node_req_ready    (lpm_upd_node_req_ready),
      .upd_lpm_node_req          (upd_lpm_node_req),
      .lpm_upd_node_rsp_valid    (lpm_upd_node_rsp_valid),
      .lpm_upd_node_rsp          (lpm_upd_node_rsp),
      .upd_lpm_result_req_valid  (upd_lpm_result_req_valid),
      .lpm_upd_result_req_ready  (lpm_upd_result_req_ready),
      .upd_lpm_result_req        (upd_lpm_result_req),
      .lpm_upd_result_rsp_valid  (lpm_upd_result_rsp_valid),
      .lpm_upd_result_rsp        (lpm_upd_result_rsp),
      .upd_lpm_root_index        (upd_lpm_root_index),
      .lpm_upd_root              (lpm_upd_root),
      .upd_lpm_root_write        (upd_lpm_root_write),
      .upd_lpm_root_pending      (upd_lpm_root_pending),
      .upd_lpm_root_flip         (upd_lpm_root_flip),
      .upd_lpm_root_discard      (upd_lpm_root_discard),
      .lpm_init_done             (lpm_init_done),
      .upd_bundle_req_valid      (upd_bundle_req_valid),
      .bundle_upd_req_ready      (bundle_upd_req_ready),
      .upd_bundle_req            (upd_bundle_req),
      .bundle_upd_req_done       (bundle_upd_req_done),
      .bundle_upd_state          (bundle_upd_state),
      .bundle_upd_committed      (bundle_upd_committed),
      .bundle_upd_generation     (bundle_upd_generation),
      .bundle_upd_log_count      (bundle_upd_log_count),
      .upd_bundle_log_append     (upd_bundle_log_append),
      .upd_bundle_log_record     (upd_bundle_log_record),
      .upd_bundle_cancel         (upd_bundle_cancel),
      .upd_bundle_cancel_index   (upd_bundle_cancel_index),
      .upd_bundle_policy_write   (upd_bundle_policy_write),
      .upd_bundle_policy_table   (upd_bundle_policy_table),
      .upd_bundle_policy         (upd_bundle_policy),
      .bundle_upd_walk_valid     (bundle_upd_walk_valid),
      .upd_bundle_walk_ready     (upd_bundle_walk_ready),
      .upd_bundle_walk_held      (upd_bundle_walk_held),
      .bundle_upd_walk_write     (bundle_upd_walk_write),
      .bundle_lpm_flip           (bundle_lpm_flip),
      .bundle_lpm_discard        (bundle_lpm_discard),
      .upd_csr_occupancy         (upd_csr_occupancy),
      .upd_csr_stash_used        (upd_csr_stash_used),
      .upd_csr_acl_mask_occupancy(upd_csr_acl_mask_occupancy),
      .upd_csr_lpm_free_nodes    (upd_csr_lpm_free_nodes),
      .upd_csr_lpm_free_results  (upd_csr_lpm_free_results),
      .upd_csr_command_error     (upd_csr_command_error),
      .upd_csr_init_done         (upd_csr_init_done)
  );

  // the update engine takes no rollback flag yet
  // verilator lint_off UNUSEDSIGNAL
  logic unused_walk;
  // verilator lint_on UNUSEDSIGNAL

  assign unused_walk = bundle_walk_is_rollback;

  dmt_bundle_ctrl u_bundle_ctrl (
      .clk                       (clk),
      .rst_n                     (rst_sync_n),
      .cmdrx_bundle_commit_accept(cmdrx_bundle_commit_accept),
      .upd_bundle_req_valid      (upd_bundle_req_valid),
      .bundle_upd_req_ready      (bundle_upd_req_ready),
      .upd_bundle_req            (upd_bundle_req),
      .bundle_upd_req_done       (bundle_upd_req_done),
      .bundle_upd_state          (bundle_upd_state),
      .bundle_upd_committed      (bundle_upd_committed),
      .bundle_upd_generation     (bundle_upd_generation),
      .bundle_upd_log_count      (bundle_upd_log_count),
      .upd_bundle_log_append     (upd_bundle_log_append),
      .upd_bundle_log_record     (upd_bundle_log_record),
      .upd_bundle_cancel         (upd_bundle_cancel),
      .upd_bundle_cancel_index   (upd_bundle_cancel_index),
      .upd_bundle_policy_write   (upd_bundle_policy_write),
      .upd_bundle_policy_table   (upd_bundle_policy_table),
      .upd_bundle_policy         (upd_bundle_policy),
      .bundle_upd_walk_valid     (bundle_upd_walk_valid),
      .upd_bundle_walk_ready     (upd_bundle_walk_ready),
      .upd_bundle_walk_held      (upd_bundle_walk_held),
      .bundle_upd_walk_write     (bundle_upd_walk_write),
      .bundle_walk_is_rollback   (bundle_walk_is_rollback),
      .bundle_seq_generation     (bundle_seq_generation),
      .bundle_flag_parity        (bundle_flag_parity),
      .bundle_seq_policy_active  (bundle_seq_policy_active),
      .bundle_seq_policy_pending (bundle_seq_policy_pending),
      .bundle_seq_policy_dirty   (bundle_seq_policy_dirty),
      .bundle_lpm_flip           (bundle_lpm_flip),
      .bundle_lpm_discard        (bundle_lpm_discard),
      .bundle_csr_state          (bundle_csr_state),
      .bundle_csr_generation     (bundle_csr_generation),
      .bundle_csr_log_count      (bundle_csr_log_count),
      .bundle_csr_commit         (bundle_csr_commit),
      .bundle_csr_abort          (bundle_csr_abort),
      .bundle_csr_fail           (bundle_csr_fail)
  );

  dmt_cmd_rx u_cmd_rx (
      .clk                       (clk),
      .rst_n                     (rst_sync_n),
      .s_axis_cmd_tvalid         (s_axis_cmd_tvalid),
      .s_axis_cmd_tready         (s_axis_cmd_tready),
      .s_axis_cmd_tdata          (s_axis_cmd_tdata),
      .s_axis_cmd_tlast          (s_axis_cmd_tlast),
      .init_done                 (upd_csr_init_done),
      .upd_cmdrx_idle            (upd_cmdrx_idle),
      .cpltx_cmdrx_room          (cpltx_cmdrx_room),
      .cmdrx_upd_valid           (cmdrx_upd_valid),
      .upd_cmdrx_ready           (upd_cmdrx_ready),
      .cmdrx_upd_command         (cmdrx_upd_command),
      .cmdrx_bundle_commit_accept(cmdrx_bundle_commit_accept),
      .cmdrx_csr_framing_error   (cmdrx_csr_framing_error)
  );

  dmt_cpl_tx u_cpl_tx (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .upd_cpltx_valid     (upd_cpltx_valid),
      .cpltx_upd_ready     (cpltx_upd_ready),
      .upd_cpltx_completion(upd_cpltx_completion),
      .cpltx_cmdrx_room    (cpltx_cmdrx_room),
      .m_axis_cpl_tvalid   (m_axis_cpl_tvalid),
      .m_axis_cpl_tready   (m_axis_cpl_tready),
      .m_axis_cpl_tdata    (m_axis_cpl_tdata),
      .m_axis_cpl_tlast    (m_axis_cpl_tlast)
  );

  dmt_csr u_csr (
      .clk                       (clk),
      .rst_n                     (rst_sync_n),
      .s_axil_awvalid            (s_axil_awvalid),
      .s_axil_awready            (s_axil_awready),
      .s_axil_awaddr             (s_axil_awaddr),
      .s_axil_awprot             (s_axil_awprot),
      .s_axil_wvalid             (s_axil_wvalid),
      .s_axil_wready             (s_axil_wready),
      .s_axil_wdata              (s_axil_wdata),
      .s_axil_wstrb              (s_axil_wstrb),
      .s_axil_bvalid             (s_axil_bvalid),
      .s_axil_bready             (s_axil_bready),
      .s_axil_bresp              (s_axil_bresp),
      .s_axil_arvalid            (s_axil_arvalid),
      .s_axil_arready            (s_axil_arready),
      .s_axil_araddr             (s_axil_araddr),
      .s_axil_arprot             (s_axil_arprot),
      .s_axil_rvalid             (s_axil_rvalid),
      .s_axil_rready             (s_axil_rready),
      .s_axil_rdata              (s_axil_rdata),
      .s_axil_rresp              (s_axil_rresp),
      .seq_csr_overrun           (seq_csr_overrun),
      .seq_csr_lookup            (seq_csr_lookup),
      .seq_csr_hit               (seq_csr_hit),
      .seq_csr_result            (seq_csr_result),
      .seq_csr_drop              (seq_csr_drop),
      .seq_csr_punt              (seq_csr_punt),
      .upd_csr_occupancy         (upd_csr_occupancy),
      .upd_csr_stash_used        (upd_csr_stash_used),
      .upd_csr_acl_mask_occupancy(upd_csr_acl_mask_occupancy),
      .upd_csr_lpm_free_nodes    (upd_csr_lpm_free_nodes),
      .upd_csr_lpm_free_results  (upd_csr_lpm_free_results),
      .upd_csr_command_error     (upd_csr_command_error),
      .upd_csr_init_done         (upd_csr_init_done),
      .bundle_csr_state          (bundle_csr_state),
      .bundle_csr_generation     (bundle_csr_generation),
      .bundle_csr_log_count      (bundle_csr_log_count),
      .bundle_csr_commit         (bundle_csr_commit),
      .bundle_csr_abort          (bundle_csr_abort),
      .bundle_csr_fail           (bundle_csr_fail),
      .cmdrx_csr_framing_error   (cmdrx_csr_framing_error),
      .irq                       (irq)
  );

endmodule
