// update engine unit testbench: the engine drives three exact-match engines,
// two ACL engines, the route engine and a behavioural bundle controller.
// Expected statuses, table contents and lookup results come from the reference
// model below, which keeps each exact-match table as a key map, each ACL table
// as a rule list by mask and masked key and the route table as a route list per
// VRF and family, and mirrors the memories from the writes seen at the ports.
module tb;
  import dmt_pkg::*;
  import dmt_lpm_pkg::*;

  localparam int unsigned CLOCK_PERIOD = 2;
  localparam int unsigned TIMEOUT_CYCLES = 200000;

  localparam int unsigned ACL_TABLES = 2;
  localparam int unsigned ACL_STASH_INDEX_W = $clog2(ACL_STASH);
  localparam int unsigned ACL_OCCUPANCY_W = 16;
  localparam int unsigned ACL_KEY_BEATS = ACL_KEY_W / AXIS_W;
  localparam int unsigned ACL_TABLE_ID[ACL_TABLES] = '{1, 5};
  localparam int unsigned ROUTE_TABLE_ID = 3;
  localparam int unsigned ROUTE_MEMORIES = LPM_LEVELS + 1;

  // bucket hash of ACL memory j: CRC-32 from all ones, key bit 319 first
  localparam logic [31:0] ACL_POLYNOMIAL[ACL_MEMORIES] = '{
      32'h741b8cd7,
      32'h32583499,
      32'h814141ab,
      32'ha833982b,
      32'hf4acfb13,
      32'h8001801b,
      32'h5a0849e7,
      32'h93a409eb,
      32'h32c00699,
      32'hf1922815,
      32'h3aff2fad,
      32'h6938392d,
      32'h0b72ac3b,
      32'h2a1d7f5d,
      32'h27673637,
      32'hd120c3b7
  };

  typedef logic [EM_KEY_W_MAX-1:0] key_t;
  typedef logic [ACL_KEY_W-1:0] acl_key_t;
  typedef logic [ACL_MASK_INDEX_W+ACL_KEY_W-1:0] rule_key_t;

  typedef struct packed {
    logic [ACL_PRIORITY_W-1:0] priority_value;
    logic [ACL_RULE_ID_W-1:0]  rule_id;
    action_t                   action;
  } rule_value_t;

  typedef struct packed {
    logic                          in_stash;
    logic [ACL_MEMORY_INDEX_W-1:0] memory;
    logic [ACL_BUCKET_W-1:0]       bucket;
    logic [1:0]                    way;
    logic [ACL_STASH_INDEX_W-1:0]  slot;
  } acl_location_t;

  logic clk;
  logic rst_n;

  // dut ports
  logic cmdrx_upd_valid;
  logic upd_cmdrx_ready;
  command_t cmdrx_upd_command;
  logic upd_cmdrx_idle;
  logic upd_cpltx_valid;
  logic cpltx_upd_ready;
  completion_t upd_cpltx_completion;
  logic [TABLE_COUNT-1:0] upd_kb_select_write;
  logic [KEY_BYTE_INDEX_W-1:0] upd_kb_select_first;
  logic [3:0] upd_kb_select_count;
  key_sel_t [KEY_SEL_PER_COMMAND-1:0] upd_kb_select_values;
  logic [EM_TABLES-1:0][EM_BANKS-1:0] upd_em_req_valid;
  logic [EM_TABLES-1:0][EM_BANKS-1:0] em_upd_req_ready;
  em_maint_req_t [EM_TABLES-1:0][EM_BANKS-1:0] upd_em_req;
  logic [EM_TABLES-1:0][EM_BANKS-1:0] em_upd_rsp_valid;
  em_entry_t [EM_TABLES-1:0][EM_BANKS-1:0][EM_WAYS-1:0] em_upd_rsp_entries;
  em_stash_write_t [EM_TABLES-1:0] upd_em_stash_write;
  em_entry_t [EM_TABLES-1:0][EM_STASH-1:0] em_upd_stash;
  logic [EM_TABLES-1:0] em_init_done;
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
  logic [TABLE_COUNT-1:0][EM_OCCUPANCY_W-1:0] upd_csr_occupancy;
  logic [TABLE_COUNT-1:0][EM_STASH_INDEX_W:0] upd_csr_stash_used;
  logic [ACL_TABLES-1:0][ACL_MASKS-1:0][ACL_OCCUPANCY_W-1:0] upd_csr_acl_mask_occupancy;
  logic [LPM_LEVELS-1:0][LPM_FREE_COUNT_W-1:0] upd_csr_lpm_free_nodes;
  logic [LPM_FREE_COUNT_W-1:0] upd_csr_lpm_free_results;
  logic upd_csr_command_error;
  logic upd_csr_init_done;

  // route engine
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

  logic bundle_flag_parity;
  logic bundle_lpm_flip;
  logic bundle_lpm_discard;
  int unsigned walk_writes;
  int unsigned acl_walk_writes;
  int unsigned route_walk_writes;
  int unsigned policy_writes;

  // lookups
  logic [EM_TABLES-1:0] lookup_valid;
  key_t lookup_key;
  logic [EM_TABLES-1:0] lookup_hit;
  action_t [EM_TABLES-1:0] lookup_action;
  logic [ACL_TABLES-1:0] acl_lookup_valid;
  acl_key_t [ACL_TABLES-1:0] acl_lookup_key;
  logic [ACL_TABLES-1:0] acl_lookup_hit;
  action_t [ACL_TABLES-1:0] acl_lookup_action;
  logic route_lookup_valid;
  logic [KEY_BYTES[ROUTE_TABLE_ID]*8-1:0] route_lookup_key;
  logic route_lookup_hit;
  action_t route_lookup_action;

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = !clk;
  end

  dmt_update_engine u_dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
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

  for (genvar t = 0; t < EM_TABLES; t++) begin : g_engine
    dmt_em_engine #(
        .KEY_W   (EM_KEY_W[t]),
        .BUCKET_W(EM_BUCKET_W[t])
    ) u_engine (
        .clk                  (clk),
        .rst_n                (rst_n),
        .seq_em_lookup_valid  (lookup_valid[t]),
        .seq_em_gen_parity    (bundle_upd_generation[0]),
        .kb_em_key            (lookup_key[EM_KEY_W[t]-1:0]),
        .bundle_em_flag_parity(bundle_flag_parity),
        .em_seq_hit           (lookup_hit[t]),
        .em_seq_action        (lookup_action[t]),
        .upd_em_req_valid     (upd_em_req_valid[t]),
        .em_upd_req_ready     (em_upd_req_ready[t]),
        .upd_em_req           (upd_em_req[t]),
        .em_upd_rsp_valid     (em_upd_rsp_valid[t]),
        .em_upd_rsp_entries   (em_upd_rsp_entries[t]),
        .upd_em_stash_write   (upd_em_stash_write[t]),
        .em_upd_stash         (em_upd_stash[t]),
        .em_init_done         (em_init_done[t])
    );
  end

  for (genvar a = 0; a < ACL_TABLES; a++) begin : g_acl_engine
    dmt_acl_engine u_engine (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .seq_acl_lookup_valid  (acl_lookup_valid[a]),
        .seq_acl_gen_parity    (bundle_upd_generation[0]),
        .kb_acl_key            (acl_lookup_key[a]),
        .bundle_acl_flag_parity(bundle_flag_parity),
        .acl_seq_hit           (acl_lookup_hit[a]),
        .acl_seq_action        (acl_lookup_action[a]),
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

  dmt_lpm_engine u_route_engine (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .seq_lpm_lookup_valid    (route_lookup_valid),
      .seq_lpm_gen_parity      (bundle_upd_generation[0]),
      .kb_lpm_key              (route_lookup_key),
      .bundle_lpm_flag_parity  (bundle_flag_parity),
      .lpm_seq_hit             (route_lookup_hit),
      .lpm_seq_action          (route_lookup_action),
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

  upd_bundle_model #(
      .DRAIN(DRAIN_CYCLES)
  ) u_bundle (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .upd_bundle_req_valid   (upd_bundle_req_valid),
      .bundle_upd_req_ready   (bundle_upd_req_ready),
      .upd_bundle_req         (upd_bundle_req),
      .bundle_upd_req_done    (bundle_upd_req_done),
      .bundle_upd_state       (bundle_upd_state),
      .bundle_upd_committed   (bundle_upd_committed),
      .bundle_upd_generation  (bundle_upd_generation),
      .bundle_upd_log_count   (bundle_upd_log_count),
      .upd_bundle_log_append  (upd_bundle_log_append),
      .upd_bundle_log_record  (upd_bundle_log_record),
      .upd_bundle_cancel      (upd_bundle_cancel),
      .upd_bundle_cancel_index(upd_bundle_cancel_index),
      .upd_bundle_policy_write(upd_bundle_policy_write),
      .upd_bundle_policy_table(upd_bundle_policy_table),
      .upd_bundle_policy      (upd_bundle_policy),
      .bundle_upd_walk_valid  (bundle_upd_walk_valid),
      .upd_bundle_walk_ready  (upd_bundle_walk_ready),
      .upd_bundle_walk_held   (upd_bundle_walk_held),
      .bundle_upd_walk_write  (bundle_upd_walk_write),
      .bundle_flag_parity     (bundle_flag_parity),
      .bundle_lpm_flip        (bundle_lpm_flip),
      .bundle_lpm_discard     (bundle_lpm_discard),
      .walk_writes            (walk_writes),
      .acl_walk_writes        (acl_walk_writes),
      .route_walk_writes      (route_walk_writes),
      .policy_writes          (policy_writes)
  );

  // ------------------------------------------------------------------
  // reference model
  // ------------------------------------------------------------------

  string test_name;
  int unsigned errors;
  int unsigned commands;
  int unsigned cycle;
  int unsigned justified_full;
  int unsigned moved_writes;
  int unsigned lookups_checked;
  int unsigned max_stash_used;
  int unsigned status_seen[status_e];

  typedef enum {
    MODEL_IDLE,
    MODEL_OPEN,
    MODEL_FAILED
  } model_state_e;

  model_state_e model_state;
  bit closing;  // a commit is in flight, lookups of touched keys are skipped
  int unsigned model_log;

  action_t committed[EM_TABLES][key_t];
  action_t new_set[EM_TABLES][key_t];
  bit pending_add[EM_TABLES][key_t];
  bit pending_delete[EM_TABLES][key_t];
  bit touched[EM_TABLES][key_t];
  key_t pool[EM_TABLES][$];

  // bank mirror, indexed by table, bank, bucket and way
  em_entry_t mirror[int];

  function automatic int mirror_index(int t, int b, int bucket, int way);
    return ((t * EM_BANKS + b) * (1 << EM_BUCKET_W_MAX) + bucket) * EM_WAYS + way;
  endfunction

  function automatic em_entry_t mirror_get(int t, int b, int bucket, int way);
    int index = mirror_index(t, b, bucket, way);
    if (mirror.exists(index)) return mirror[index];
    return '0;
  endfunction

  // crc of the key from its top bit down, init all ones, low bits as the bucket
  function automatic int unsigned model_bucket(int t, int b, key_t key);
    logic [31:0] polynomial = (b == 0) ? 32'h04c11db7 : 32'h1edc6f41;
    logic [31:0] crc = 32'hffffffff;
    logic feedback;
    for (int i = EM_KEY_W[t] - 1; i >= 0; i--) begin
      feedback = crc[31] ^ key[i];
      crc = crc << 1;
      if (feedback) crc = crc ^ polynomial;
    end
    return crc & ((1 << EM_BUCKET_W[t]) - 1);
  endfunction

  function automatic key_t random_key(int t);
    key_t key = '0;
    for (int i = 0; i < EM_KEY_W_MAX; i += 32) key[i+:32] = $urandom;
    for (int i = EM_KEY_W[t]; i < EM_KEY_W_MAX; i++) key[i] = 1'b0;
    return key;
  endfunction

  function automatic action_t random_action(int t);
    action_t action;
    int unsigned table_id = EM_TABLE_ID[t];
    int unsigned choice;
    do begin
      choice = $urandom_range(7, table_id + 1);
    end while (choice == 6);
    action.goto_table = table_id_t'(choice);
    action.meta_value = $urandom;
    action.meta_mask  = $urandom;
    action.action_ptr = action_ptr_t'($urandom);
    return action;
  endfunction

  function automatic key_t committed_key(int t, int n);
    action_t snapshot[key_t] = committed[t];
    int i = 0;
    foreach (snapshot[key]) begin
      if (i == n) return key;
      i++;
    end
    return '0;
  endfunction

  function automatic int unsigned model_occupancy(int t);
    return committed[t].num() + pending_add[t].num();
  endfunction

  // acl tables: layout, rule lists of the committed and the new set, and the
  // slots the rules take, which the placement rule depends on
  acl_key_t acl_mask_model[ACL_TABLES][ACL_MASKS];
  int acl_owner_model[ACL_TABLES][ACL_MEMORIES];
  rule_value_t acl_committed[ACL_TABLES][rule_key_t];
  acl_location_t acl_committed_location[ACL_TABLES][rule_key_t];
  rule_value_t acl_new[ACL_TABLES][rule_key_t];
  acl_location_t acl_new_location[ACL_TABLES][rule_key_t];
  int unsigned acl_pending_add[ACL_TABLES][rule_key_t];
  acl_location_t acl_pending_delete[ACL_TABLES][$];
  bit acl_touched[ACL_TABLES];
  rule_key_t acl_pool[ACL_TABLES][$];

  bit acl_slot_used[ACL_TABLES][ACL_MEMORIES][ACL_BUCKETS][ACL_WAYS];
  bit acl_stash_used[ACL_TABLES][ACL_STASH];
  int acl_stash_owner[ACL_TABLES][ACL_STASH];
  int unsigned acl_occupancy_model[ACL_TABLES];
  int unsigned acl_mask_occupancy_model[ACL_TABLES][ACL_MASKS];
  int unsigned acl_memory_fill_model[ACL_TABLES][ACL_MEMORIES];
  int unsigned acl_stash_fill_model[ACL_TABLES];

  // memory mirror, indexed by table, memory, bucket and way
  acl_entry_t acl_mirror[int];

  int unsigned acl_lookups_checked;
  int unsigned acl_lookup_hits;
  int unsigned acl_stash_adds;
  int unsigned acl_cancels;
  int unsigned acl_layout_waits;

  function automatic int acl_mirror_index(int a, int memory, int bucket, int way);
    return ((a * ACL_MEMORIES + memory) * ACL_BUCKETS + bucket) * ACL_WAYS + way;
  endfunction

  function automatic acl_entry_t acl_mirror_get(int a, int memory, int bucket, int way);
    int index = acl_mirror_index(a, memory, bucket, way);
    if (acl_mirror.exists(index)) return acl_mirror[index];
    return '0;
  endfunction

  function automatic logic [ACL_BUCKET_W-1:0] acl_model_bucket(int memory, acl_key_t key);
    logic [31:0] crc = 32'hffffffff;
    logic feedback;
    for (int i = ACL_KEY_W - 1; i >= 0; i--) begin
      feedback = crc[31] ^ key[i];
      crc = crc << 1;
      if (feedback) crc = crc ^ ACL_POLYNOMIAL[memory];
    end
    return crc[ACL_BUCKET_W-1:0];
  endfunction

  function automatic rule_key_t acl_rule_key(int a, int mask, acl_key_t key);
    return {ACL_MASK_INDEX_W'(mask), key & acl_mask_model[a][mask]};
  endfunction

  function automatic acl_key_t acl_random_key();
    acl_key_t key;
    for (int i = 0; i < ACL_KEY_W; i += 32) key[i+:32] = $urandom;
    return key;
  endfunction

  function automatic acl_key_t acl_byte_mask(int first, int count);
    acl_key_t mask = '0;
    for (int b = first; b < first + count && b < ACL_KEY_W / 8; b++) mask[8*b+:8] = 8'hff;
    return mask;
  endfunction

  function automatic rule_value_t acl_random_value(int a);
    rule_value_t value;
    int unsigned choice;
    do begin
      choice = $urandom_range(7, ACL_TABLE_ID[a] + 1);
    end while (choice == 6);
    value.priority_value = ($urandom_range(2) == 0) ? ACL_PRIORITY_W'($urandom_range(1)) :
        ACL_PRIORITY_W'($urandom);
    value.rule_id = ($urandom_range(2) == 0) ? ACL_RULE_ID_W'($urandom_range(1)) :
        ACL_RULE_ID_W'($urandom);
    value.action.goto_table = table_id_t'(choice);
    value.action.meta_value = $urandom;
    value.action.meta_mask = $urandom;
    value.action.action_ptr = action_ptr_t'($urandom);
    return value;
  endfunction

  function automatic acl_entry_t acl_word(entry_flags_t flags, int unsigned log_index,
                                          acl_key_t masked_key, rule_value_t value);
    acl_entry_t entry;
    entry.flags = flags;
    entry.log_index = LOG_INDEX_W'(log_index);
    entry.priority_value = value.priority_value;
    entry.rule_id = value.rule_id;
    entry.action = value.action;
    entry.key = masked_key;
    return entry;
  endfunction

  // the candidate bucket with the most free ways among the memories the mask
  // owns, lowest memory and way first, then the lowest free stash slot
  function automatic bit acl_place(int a, int mask, acl_key_t masked_key,
                                   output acl_location_t location);
    int best_free = 0;
    location = '0;
    for (int j = 0; j < ACL_MEMORIES; j++) begin
      if (acl_owner_model[a][j] == mask) begin
        logic [ACL_BUCKET_W-1:0] bucket = acl_model_bucket(j, masked_key);
        int free = 0;
        for (int w = 0; w < ACL_WAYS; w++) free += !acl_slot_used[a][j][bucket][w];
        if (free > best_free) begin
          best_free = free;
          location.memory = ACL_MEMORY_INDEX_W'(j);
          location.bucket = bucket;
          for (int w = ACL_WAYS - 1; w >= 0; w--) begin
            if (!acl_slot_used[a][j][bucket][w]) location.way = 2'(w);
          end
        end
      end
    end
    if (best_free > 0) return 1'b1;
    for (int i = 0; i < ACL_STASH; i++) begin
      if (!acl_stash_used[a][i]) begin
        location.in_stash = 1'b1;
        location.slot = ACL_STASH_INDEX_W'(i);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int acl_slot_mask(int a, acl_location_t location);
    return location.in_stash ? acl_stash_owner[a][location.slot] :
        acl_owner_model[a][location.memory];
  endfunction

  function automatic void acl_fill(int a, acl_location_t location, int mask);
    if (location.in_stash) begin
      acl_stash_used[a][location.slot]  = 1'b1;
      acl_stash_owner[a][location.slot] = mask;
      acl_stash_fill_model[a]++;
    end else begin
      acl_slot_used[a][location.memory][location.bucket][location.way] = 1'b1;
      acl_memory_fill_model[a][location.memory]++;
    end
    acl_occupancy_model[a]++;
    acl_mask_occupancy_model[a][mask]++;
  endfunction

  function automatic void acl_free(int a, acl_location_t location);
    int mask = acl_slot_mask(a, location);
    if (location.in_stash) begin
      acl_stash_used[a][location.slot] = 1'b0;
      acl_stash_fill_model[a]--;
    end else begin
      acl_slot_used[a][location.memory][location.bucket][location.way] = 1'b0;
      acl_memory_fill_model[a][location.memory]--;
    end
    acl_occupancy_model[a]--;
    acl_mask_occupancy_model[a][mask]--;
  endfunction

  // the rule a lookup of the committed set finds: highest priority, then the
  // lowest rule id, then the lowest mask
  function automatic void acl_expected(int a, acl_key_t key, output bit hit,
                                       output action_t action);
    rule_value_t best = '0;
    int best_mask = -1;
    for (int m = 0; m < ACL_MASKS; m++) begin
      rule_key_t rule_key = acl_rule_key(a, m, key);
      if (acl_committed[a].exists(rule_key)) begin
        rule_value_t value = acl_committed[a][rule_key];
        if (best_mask < 0 || value.priority_value > best.priority_value ||
            (value.priority_value == best.priority_value && value.rule_id < best.rule_id)) begin
          best = value;
          best_mask = m;
        end
      end
    end
    hit = best_mask >= 0;
    action = hit ? best.action : '0;
  endfunction

  // bundle bookkeeping of the acl tables
  function automatic void acl_bundle_reset();
    for (int a = 0; a < ACL_TABLES; a++) begin
      acl_new[a] = acl_committed[a];
      acl_new_location[a] = acl_committed_location[a];
      acl_pending_add[a].delete();
      acl_pending_delete[a].delete();
      acl_touched[a] = 1'b0;
    end
  endfunction

  // the sweep frees the slots of deleted rules
  function automatic void acl_commit_model();
    for (int a = 0; a < ACL_TABLES; a++) begin
      for (int i = 0; i < acl_pending_delete[a].size(); i++) acl_free(a, acl_pending_delete[a][i]);
      acl_committed[a] = acl_new[a];
      acl_committed_location[a] = acl_new_location[a];
    end
  endfunction

  // the rollback frees the slots of added rules
  function automatic void acl_rollback_model();
    for (int a = 0; a < ACL_TABLES; a++) begin
      int unsigned pending[rule_key_t] = acl_pending_add[a];
      foreach (pending[rule_key]) acl_free(a, acl_new_location[a][rule_key]);
    end
  endfunction

  function automatic void acl_model_init();
    for (int a = 0; a < ACL_TABLES; a++) begin
      for (int m = 0; m < ACL_MASKS; m++) begin
        acl_mask_model[a][m] = '0;
        acl_mask_occupancy_model[a][m] = 0;
      end
      for (int j = 0; j < ACL_MEMORIES; j++) begin
        acl_owner_model[a][j] = -1;
        acl_memory_fill_model[a][j] = 0;
      end
      for (int i = 0; i < ACL_STASH; i++) begin
        acl_stash_used[a][i]  = 1'b0;
        acl_stash_owner[a][i] = 0;
      end
      acl_occupancy_model[a]  = 0;
      acl_stash_fill_model[a] = 0;
    end
    acl_bundle_reset();
  endfunction

  // route table: the committed and the new route list of every root (VRF x 2
  // + family), each route keyed by its length and its prefix
  typedef bit [LPM_LENGTH_W+LPM_ADDRESS_W-1:0] route_key_t;
  typedef bit [LPM_ADDRESS_W-1:0] address_t;

  action_t route_committed[LPM_ROOTS][route_key_t];
  action_t route_new[LPM_ROOTS][route_key_t];
  int unsigned route_committed_count;
  int unsigned route_new_count;
  bit route_touched[LPM_ROOTS];
  int unsigned route_roots[$];

  int unsigned route_lookups_checked;
  int unsigned route_lookup_hits;
  int unsigned route_frees_checked;

  function automatic int unsigned route_length_max(bit family);
    return family ? LPM_IPV6_LENGTH_MAX : LPM_IPV4_LENGTH_MAX;
  endfunction

  function automatic address_t prefix_mask(int unsigned length);
    return (length == 0) ? '0 : ~({LPM_ADDRESS_W{1'b1}} >> length);
  endfunction

  function automatic route_key_t route_key(int unsigned length, address_t prefix);
    return {LPM_LENGTH_W'(length), prefix & prefix_mask(length)};
  endfunction

  // longest match over the committed routes of a root, by a linear scan
  function automatic bit route_expected(int unsigned root, address_t address,
                                        output action_t action);
    int best_length = -1;
    action_t routes[route_key_t] = route_committed[root];
    action = '0;
    foreach (routes[key]) begin
      int length = int'(key[LPM_ADDRESS_W+:LPM_LENGTH_W]);
      address_t outside = (address ^ key[LPM_ADDRESS_W-1:0]) & prefix_mask(length);
      if (length > best_length && outside == '0) begin
        best_length = length;
        action = routes[key];
      end
    end
    return best_length >= 0;
  endfunction

  function automatic action_t route_random_action();
    action_t   action;
    table_id_t gotos  [3] = '{3'd4, 3'd5, 3'd7};
    action.goto_table = gotos[$urandom_range(2)];
    action.meta_value = $urandom;
    action.meta_mask  = $urandom;
    action.action_ptr = action_ptr_t'($urandom);
    return action;
  endfunction

  function automatic void route_bundle_reset();
    route_new = route_committed;
    route_new_count = route_committed_count;
    foreach (route_touched[r]) route_touched[r] = 1'b0;
  endfunction

  function automatic void route_commit_model();
    route_committed = route_new;
    route_committed_count = route_new_count;
  endfunction

  // Blocks the committed trie holds in each memory: a level 0 node per root in
  // use, a child array per node with children and a result array per node with
  // routes, each rounded up to a power of two.
  typedef bit [LPM_ROOT_INDEX_W+LPM_LEVEL_W+LPM_ADDRESS_W-1:0] node_key_t;

  function automatic int unsigned route_target_level(int unsigned length);
    return (length == 0) ? 0 : (length - 1) / LPM_STRIDE;
  endfunction

  function automatic int unsigned power_of_two_above(int unsigned count);
    int unsigned size = 1;
    while (size < count) size = size * 2;
    return size;
  endfunction

  function automatic node_key_t node_key(int unsigned root, int unsigned level, address_t prefix);
    return {LPM_ROOT_INDEX_W'(root), LPM_LEVEL_W'(level), prefix & prefix_mask(LPM_STRIDE * level)};
  endfunction

  function automatic void route_usage(output int unsigned used[ROUTE_MEMORIES]);
    bit sizes[ROUTE_MEMORIES][int unsigned];
    int unsigned children[node_key_t];
    int unsigned results[node_key_t];
    bit nodes[node_key_t];
    foreach (used[m]) used[m] = 0;
    for (int unsigned r = 0; r < LPM_ROOTS; r++) begin
      action_t routes[route_key_t] = route_committed[r];
      foreach (routes[key]) begin
        int unsigned length = key[LPM_ADDRESS_W+:LPM_LENGTH_W];
        address_t prefix = key[LPM_ADDRESS_W-1:0];
        node_key_t target = node_key(r, route_target_level(length), prefix);
        for (int unsigned level = 0; level <= route_target_level(length); level++) begin
          nodes[node_key(r, level, prefix)] = 1'b1;
        end
        if (results.exists(target)) results[target]++;
        else results[target] = 1;
      end
    end
    foreach (nodes[node]) begin
      int unsigned level = node[LPM_ADDRESS_W+:LPM_LEVEL_W];
      if (level == 0) begin
        used[0]++;
      end else begin
        node_key_t parent = {
          node[LPM_ADDRESS_W+LPM_LEVEL_W+:LPM_ROOT_INDEX_W],
          LPM_LEVEL_W'(level - 1),
          node[LPM_ADDRESS_W-1:0] & prefix_mask(LPM_STRIDE * (level - 1))
        };
        if (children.exists(parent)) children[parent]++;
        else children[parent] = 1;
      end
    end
    foreach (children[node]) begin
      used[node[LPM_ADDRESS_W+:LPM_LEVEL_W]+1] += power_of_two_above(children[node]);
      sizes[node[LPM_ADDRESS_W+:LPM_LEVEL_W]+1][power_of_two_above(children[node])] = 1'b1;
    end
    foreach (results[node]) begin
      used[LPM_LEVELS] += power_of_two_above(results[node]);
      sizes[LPM_LEVELS][power_of_two_above(results[node])] = 1'b1;
    end
    // a reserve block of every size in use, except at level 0
    for (int unsigned m = 1; m < ROUTE_MEMORIES; m++) begin
      foreach (sizes[m][size]) used[m] += size;
    end
  endfunction

  function automatic int unsigned route_capacity(int unsigned memory);
    if (memory == LPM_LEVELS) return LPM_RESULTS;
    return (memory == 0) ? LPM_LEVEL0_NODES : LPM_LEVEL_NODES;
  endfunction

  // ------------------------------------------------------------------
  // commands
  // ------------------------------------------------------------------

  function automatic command_t header_command(opcode_e opcode, int table_id, logic [31:0] argument);
    command_t command = '0;
    command.header.opcode = opcode;
    command.header.table_id = table_id_t'(table_id);
    command.header.tag = 16'(commands);
    command.header.argument = argument;
    command.beat_count = 4'd1;
    return command;
  endfunction

  function automatic command_t add_command(int t, key_t key, action_t action);
    command_t command = header_command(OP_EM_ADD, EM_TABLE_ID[t], '0);
    logic [6*AXIS_W-1:0] key_words = '0;
    key_words[EM_KEY_W_MAX-1:0] = key;
    command.payload[0] = {41'b0, action.goto_table, action.action_ptr};
    command.payload[1] = {action.meta_mask, action.meta_value};
    for (int k = 0; k < 6; k++) command.payload[2+k] = key_words[k*AXIS_W+:AXIS_W];
    command.beat_count = 4'(3 + key_beats(EM_TABLE_ID[t]));
    return command;
  endfunction

  function automatic command_t delete_command(int t, key_t key);
    command_t command = header_command(OP_EM_DELETE, EM_TABLE_ID[t], '0);
    logic [6*AXIS_W-1:0] key_words = '0;
    key_words[EM_KEY_W_MAX-1:0] = key;
    for (int k = 0; k < 6; k++) command.payload[k] = key_words[k*AXIS_W+:AXIS_W];
    command.beat_count = 4'(1 + key_beats(EM_TABLE_ID[t]));
    return command;
  endfunction

  // completion sink with random backpressure
  int unsigned ready_percent = 80;

  always @(posedge clk) begin
    cpltx_upd_ready <= ($urandom_range(99) < ready_percent);
  end

  task automatic issue(command_t command, output completion_t completion);
    int unsigned waited = 0;
    repeat ($urandom_range(2, 0)) @(posedge clk);
    cmdrx_upd_valid   <= 1'b1;
    cmdrx_upd_command <= command;
    @(posedge clk);
    while (!upd_cmdrx_ready) @(posedge clk);
    cmdrx_upd_valid   <= 1'b0;
    cmdrx_upd_command <= 'x;
    commands++;
    @(posedge clk);
    while (!(upd_cpltx_valid && cpltx_upd_ready)) begin
      @(posedge clk);
      waited++;
      if (waited > 20000) begin
        $error("no completion for opcode %02x tag %0d", command.header.opcode, command.header.tag);
        errors++;
        return;
      end
    end
    completion = upd_cpltx_completion;
    if (completion.opcode != command.header.opcode || completion.tag != command.header.tag) begin
      $error("completion echo %02x/%0d for %02x/%0d", completion.opcode, completion.tag,
             command.header.opcode, command.header.tag);
      errors++;
    end
    if (completion.generation != bundle_upd_generation) begin
      $error("completion generation %0d, controller %0d", completion.generation,
             bundle_upd_generation);
      errors++;
    end
    status_seen[completion.status]++;
  endtask

  task automatic expect_status(string what, completion_t completion, status_e expected);
    if (completion.status != expected) begin
      $error("%s: status %s, expected %s", what, completion.status.name(), expected.name());
      errors++;
    end
  endtask

  // a table operation that fails inside an open bundle fails the bundle
  task automatic note_failure(status_e status);
    if (status != STATUS_OK && status != STATUS_BAD_STATE && model_state == MODEL_OPEN)
      model_state = MODEL_FAILED;
  endtask

  task automatic open_bundle();
    completion_t completion;
    issue(header_command(OP_BUNDLE_OPEN, 0, '0), completion);
    if (model_state == MODEL_IDLE) begin
      expect_status("open", completion, STATUS_OK);
      model_state = MODEL_OPEN;
      model_log   = 0;
      for (int t = 0; t < EM_TABLES; t++) begin
        new_set[t] = committed[t];
        pending_add[t].delete();
        pending_delete[t].delete();
        touched[t].delete();
      end
      acl_bundle_reset();
      route_bundle_reset();
    end else begin
      expect_status("open", completion, STATUS_BAD_STATE);
    end
  endtask

  task automatic close_bundle(bit commit);
    completion_t completion;
    generation_t previous = bundle_upd_generation;
    closing = commit && model_state == MODEL_OPEN;
    issue(header_command(commit ? OP_BUNDLE_COMMIT : OP_BUNDLE_ABORT, 0, '0), completion);
    if (model_state == MODEL_IDLE) begin
      expect_status("close", completion, STATUS_BAD_STATE);
    end else if (commit && model_state == MODEL_OPEN) begin
      expect_status("commit", completion, STATUS_OK);
      if (completion.generation != previous + 1'b1) begin
        $error("commit generation %0d after %0d", completion.generation, previous);
        errors++;
      end
      for (int t = 0; t < EM_TABLES; t++) committed[t] = new_set[t];
      acl_commit_model();
      route_commit_model();
    end else begin
      expect_status("close", completion, commit ? STATUS_BUNDLE_FAILED : STATUS_OK);
      acl_rollback_model();
      if (completion.generation != previous) begin
        $error("generation moved on a failed close");
        errors++;
      end
    end
    if (model_state != MODEL_IDLE) begin
      for (int t = 0; t < EM_TABLES; t++) begin
        new_set[t] = committed[t];
        pending_add[t].delete();
        pending_delete[t].delete();
        touched[t].delete();
      end
      acl_bundle_reset();
      route_bundle_reset();
    end
    closing = 1'b0;
    model_state = MODEL_IDLE;
  endtask

  // wait for the sweep or rollback, then compare the whole mirror with the model
  task automatic settle_and_check();
    int unsigned found[EM_TABLES];
    wait (bundle_upd_state == BUNDLE_IDLE);
    // unused reserve blocks are freed in the 24 cycles after a walk
    repeat (24) @(posedge clk);
    foreach (mirror[index]) begin
      em_entry_t entry = mirror[index];
      int way = index % EM_WAYS;
      int bucket = (index / EM_WAYS) % (1 << EM_BUCKET_W_MAX);
      int b = (index / EM_WAYS / (1 << EM_BUCKET_W_MAX)) % EM_BANKS;
      int t = index / EM_WAYS / (1 << EM_BUCKET_W_MAX) / EM_BANKS;
      if (entry.flags == FLAGS_EMPTY) continue;
      found[t]++;
      if (entry.flags != FLAGS_ACTIVE) begin
        $error("table %0d bank %0d bucket %0d way %0d: flags %b after the walk", t, b, bucket, way,
               entry.flags);
        errors++;
      end
      if (!committed[t].exists(entry.key)) begin
        $error("table %0d bank %0d bucket %0d way %0d: key not in the model", t, b, bucket, way);
        errors++;
      end else if (committed[t][entry.key] != entry.action) begin
        $error("table %0d: action differs for a key", t);
        errors++;
      end
      if (model_bucket(t, b, entry.key) != bucket) begin
        $error("table %0d bank %0d: key stored in bucket %0d, hashes to %0d", t, b, bucket,
               model_bucket(t, b, entry.key));
        errors++;
      end
    end
    for (int t = 0; t < EM_TABLES; t++) begin
      for (int i = 0; i < EM_STASH; i++) begin
        em_entry_t entry = em_upd_stash[t][i];
        if (entry.flags == FLAGS_EMPTY) continue;
        found[t]++;
        if (entry.flags != FLAGS_ACTIVE || !committed[t].exists(
                entry.key
            ) || committed[t][entry.key] != entry.action) begin
          $error("table %0d stash %0d: entry differs from the model", t, i);
          errors++;
        end
      end
      if (found[t] != committed[t].num()) begin
        $error("table %0d: %0d entries stored, model has %0d", t, found[t], committed[t].num());
        errors++;
      end
      if (upd_csr_occupancy[EM_TABLE_ID[t]] != found[t]) begin
        $error("table %0d: occupancy %0d, %0d slots in use", t, upd_csr_occupancy[EM_TABLE_ID[t]],
               found[t]);
        errors++;
      end
    end
    check_acl_tables();
    check_route_table();
  endtask

  // copies of a key in its two buckets and the stash
  task automatic copies_of(int t, key_t key, output int unsigned count,
                           output em_entry_t copies[$]);
    count = 0;
    copies.delete();
    for (int b = 0; b < EM_BANKS; b++) begin
      int bucket = model_bucket(t, b, key);
      for (int w = 0; w < EM_WAYS; w++) begin
        em_entry_t entry = mirror_get(t, b, bucket, w);
        if (entry.flags != FLAGS_EMPTY && entry.key == key) begin
          count++;
          copies.push_back(entry);
        end
      end
    end
    for (int i = 0; i < EM_STASH; i++) begin
      if (em_upd_stash[t][i].flags != FLAGS_EMPTY && em_upd_stash[t][i].key == key) begin
        count++;
        copies.push_back(em_upd_stash[t][i]);
      end
    end
  endtask

  // the entries of one key inside an open bundle
  task automatic check_key(int t, key_t key);
    int unsigned count;
    em_entry_t copies[$];
    int unsigned want_active = 0;
    int unsigned want_add = 0;
    int unsigned want_delete = 0;
    int unsigned have_active = 0;
    int unsigned have_add = 0;
    int unsigned have_delete = 0;
    repeat (2) @(posedge clk);
    copies_of(t, key, count, copies);
    if (committed[t].exists(key)) begin
      if (pending_delete[t].exists(key)) want_delete = 1;
      else want_active = 1;
    end
    if (pending_add[t].exists(key)) want_add = 1;
    foreach (copies[i]) begin
      if (copies[i].flags == FLAGS_ACTIVE) have_active++;
      else if (copies[i].flags == FLAGS_PENDING_ADD) have_add++;
      else if (copies[i].flags == FLAGS_PENDING_DELETE) have_delete++;
      if (copies[i].flags == FLAGS_PENDING_ADD && copies[i].action != new_set[t][key]) begin
        $error("table %0d: pending add with the wrong action", t);
        errors++;
      end
    end
    if (have_active != want_active || have_add != want_add || have_delete != want_delete) begin
      $error(
          "table %0d: key has %0d active, %0d pending add, %0d pending delete; expected %0d %0d %0d",
          t, have_active, have_add, have_delete, want_active, want_add, want_delete);
      errors++;
    end
    if (upd_csr_occupancy[EM_TABLE_ID[t]] != model_occupancy(t)) begin
      $error("table %0d: occupancy %0d, model %0d", t, upd_csr_occupancy[EM_TABLE_ID[t]],
             model_occupancy(t));
      errors++;
    end
  endtask

  // an add may also fail below the limit, when both buckets and the stash are full
  function automatic bit full_justified(int t, key_t key);
    for (int b = 0; b < EM_BANKS; b++) begin
      int bucket = model_bucket(t, b, key);
      for (int w = 0; w < EM_WAYS; w++) begin
        if (mirror_get(t, b, bucket, w).flags == FLAGS_EMPTY) return 1'b0;
      end
    end
    for (int i = 0; i < EM_STASH; i++) begin
      if (em_upd_stash[t][i].flags == FLAGS_EMPTY) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic em_add(int t, key_t key, action_t action, output status_e status);
    completion_t completion;
    status_e expected;
    bit may_be_full;
    may_be_full = full_justified(t, key);
    issue(add_command(t, key, action), completion);
    status = completion.status;
    pool[t].push_back(key);
    if (model_state == MODEL_IDLE) expected = STATUS_BAD_STATE;
    else if (model_state == MODEL_FAILED) expected = STATUS_BUNDLE_FAILED;
    else if (model_log >= LOG_DEPTH) expected = STATUS_LOG_FULL;
    else if (new_set[t].exists(key)) expected = STATUS_DUPLICATE;
    else if (model_occupancy(t) >= EM_CAPACITY[t]) expected = STATUS_TABLE_FULL;
    else expected = STATUS_OK;
    if (expected == STATUS_OK && status == STATUS_TABLE_FULL && may_be_full) begin
      justified_full++;
      expected = STATUS_TABLE_FULL;
    end
    expect_status("add", completion, expected);
    if (model_state == MODEL_OPEN && status == STATUS_OK) begin
      new_set[t][key] = action;
      pending_add[t][key] = 1'b1;
      touched[t][key] = 1'b1;
      model_log++;
      check_key(t, key);
    end
    note_failure(status);
  endtask

  task automatic em_delete(int t, key_t key, output status_e status);
    completion_t completion;
    status_e expected;
    issue(delete_command(t, key), completion);
    status = completion.status;
    if (model_state == MODEL_IDLE) expected = STATUS_BAD_STATE;
    else if (model_state == MODEL_FAILED) expected = STATUS_BUNDLE_FAILED;
    else if (model_log >= LOG_DEPTH) expected = STATUS_LOG_FULL;
    else if (!new_set[t].exists(key)) expected = STATUS_NOT_FOUND;
    else expected = STATUS_OK;
    expect_status("delete", completion, expected);
    if (model_state == MODEL_OPEN && status == STATUS_OK) begin
      new_set[t].delete(key);
      if (pending_add[t].exists(key)) pending_add[t].delete(key);
      else pending_delete[t][key] = 1'b1;
      touched[t][key] = 1'b1;
      model_log++;
      check_key(t, key);
    end
    note_failure(status);
  endtask

  task automatic miss_policy(int table_id, int kind, int goto_table, status_e expected);
    completion_t completion;
    logic [31:0] argument = {6'b0, 2'(kind), 1'b0, 3'(goto_table), 20'($urandom)};
    issue(header_command(OP_MISS_POLICY, table_id, argument), completion);
    expect_status("miss policy", completion, expected);
    if (model_state == MODEL_OPEN && completion.status == STATUS_OK) model_log++;
    note_failure(completion.status);
  endtask

  task automatic key_select(int table_id, int first, int count, logic [63:0] selects,
                            status_e expected);
    completion_t completion;
    command_t command;
    logic [TABLE_COUNT-1:0] write_seen = '0;
    command = header_command(OP_KEY_SELECT, table_id, {20'b0, 4'(count), 2'b0, 6'(first)});
    command.payload[0] = selects;
    fork
      begin
        issue(command, completion);
      end
      begin
        forever begin
          @(posedge clk);
          if (upd_kb_select_write != '0) begin
            bit values_differ;
            write_seen = upd_kb_select_write;
            values_differ = 1'b0;
            for (int i = 0; i < KEY_SEL_PER_COMMAND; i++) begin
              if (upd_kb_select_values[i] != selects[8*i+:KEY_SEL_W]) values_differ = 1'b1;
            end
            if (upd_kb_select_first != 6'(first) || upd_kb_select_count != 4'(count) ||
                values_differ) begin
              $error("key select output differs from the command");
              errors++;
            end
          end
        end
      end
    join_any
    disable fork;
    expect_status("key select", completion, expected);
    if ((write_seen != '0) != (expected == STATUS_OK) ||
        (expected == STATUS_OK && write_seen != TABLE_COUNT'(1) << table_id)) begin
      $error("key select write %b for table %0d, status %s", write_seen, table_id, expected.name());
      errors++;
    end
    note_failure(completion.status);
  endtask

  task automatic bad_command(command_t command);
    completion_t completion;
    issue(command, completion);
    expect_status("bad command", completion, STATUS_BAD_COMMAND);
    note_failure(completion.status);
  endtask

  // acl commands
  function automatic command_t acl_add_command(int a, int mask, acl_key_t key, rule_value_t value);
    command_t command = header_command(
        OP_ACL_ADD,
        ACL_TABLE_ID[a],
        {
          value.priority_value, value.rule_id, 1'($urandom), ACL_MASK_INDEX_W'(mask)
        }
    );
    command.payload[0] = {41'($urandom), value.action.goto_table, value.action.action_ptr};
    command.payload[1] = {value.action.meta_mask, value.action.meta_value};
    for (int k = 0; k < ACL_KEY_BEATS; k++) command.payload[2+k] = key[k*AXIS_W+:AXIS_W];
    command.beat_count = 4'(3 + ACL_KEY_BEATS);
    return command;
  endfunction

  function automatic command_t acl_delete_command(int a, int mask, acl_key_t key);
    command_t command = header_command(
        OP_ACL_DELETE, ACL_TABLE_ID[a], ($urandom & ~32'h7) | 3'(mask)
    );
    for (int k = 0; k < ACL_KEY_BEATS; k++) command.payload[k] = key[k*AXIS_W+:AXIS_W];
    command.beat_count = 4'(1 + ACL_KEY_BEATS);
    return command;
  endfunction

  function automatic command_t acl_mask_command(int a, int mask, acl_key_t value);
    command_t command = header_command(OP_ACL_MASK, ACL_TABLE_ID[a], {29'b0, 3'(mask)});
    for (int k = 0; k < ACL_KEY_BEATS; k++) command.payload[k] = value[k*AXIS_W+:AXIS_W];
    command.beat_count = 4'(1 + ACL_KEY_BEATS);
    return command;
  endfunction

  // a negative mask gives the memory up
  function automatic command_t acl_owner_command(int a, int memory, int mask);
    return header_command(
        OP_ACL_OWNER,
        ACL_TABLE_ID[a],
        {
          24'b0, mask < 0, (mask < 0) ? 3'($urandom) : 3'(mask), 4'(memory)
        }
    );
  endfunction

  task automatic check_acl_status(string what);
    for (int a = 0; a < ACL_TABLES; a++) begin
      if (upd_csr_occupancy[ACL_TABLE_ID[a]] != acl_occupancy_model[a] ||
          upd_csr_stash_used[ACL_TABLE_ID[a]] != acl_stash_fill_model[a]) begin
        $error("%s: table %0d occupancy %0d stash %0d, model %0d and %0d", what, ACL_TABLE_ID[a],
               upd_csr_occupancy[ACL_TABLE_ID[a]], upd_csr_stash_used[ACL_TABLE_ID[a]],
               acl_occupancy_model[a], acl_stash_fill_model[a]);
        errors++;
      end
      for (int m = 0; m < ACL_MASKS; m++) begin
        if (upd_csr_acl_mask_occupancy[a][m] != acl_mask_occupancy_model[a][m]) begin
          $error("%s: table %0d mask %0d occupancy %0d, model %0d", what, ACL_TABLE_ID[a], m,
                 upd_csr_acl_mask_occupancy[a][m], acl_mask_occupancy_model[a][m]);
          errors++;
        end
      end
    end
  endtask

  // the word of one slot after an operation of the open bundle
  task automatic check_acl_word(string what, int a, acl_location_t location, int mask,
                                acl_entry_t expected);
    acl_entry_t word;
    repeat (2) @(posedge clk);
    if (location.in_stash) begin
      word = acl_upd_stash[a][location.slot];
      if (expected.flags != FLAGS_EMPTY && acl_upd_stash_mask[a][location.slot] != 3'(mask)) begin
        $error("%s: table %0d stash %0d mask %0d, expected %0d", what, ACL_TABLE_ID[a],
               location.slot, acl_upd_stash_mask[a][location.slot], mask);
        errors++;
      end
    end else begin
      word = acl_mirror_get(a, location.memory, location.bucket, location.way);
    end
    if (word !== expected) begin
      $error("%s: table %0d %s %0d bucket %0d way %0d holds %h, expected %h", what,
             ACL_TABLE_ID[a], location.in_stash ? "stash slot" : "memory",
             location.in_stash ? location.slot : location.memory, location.bucket, location.way,
             word, expected);
      errors++;
    end
    check_acl_status(what);
  endtask

  task automatic acl_add(int a, int mask, acl_key_t key, rule_value_t value,
                         output status_e status);
    completion_t completion;
    status_e expected;
    acl_location_t location;
    rule_key_t rule_key = acl_rule_key(a, mask, key);
    bit placed = acl_place(a, mask, rule_key[ACL_KEY_W-1:0], location);
    issue(acl_add_command(a, mask, key, value), completion);
    status = completion.status;
    acl_pool[a].push_back(rule_key);
    if (model_state == MODEL_IDLE) expected = STATUS_BAD_STATE;
    else if (model_state == MODEL_FAILED) expected = STATUS_BUNDLE_FAILED;
    else if (model_log >= LOG_DEPTH) expected = STATUS_LOG_FULL;
    else if (acl_new[a].exists(rule_key)) expected = STATUS_DUPLICATE;
    else if (!placed) expected = STATUS_TABLE_FULL;
    else expected = STATUS_OK;
    expect_status("acl add", completion, expected);
    if (model_state == MODEL_OPEN && status == STATUS_OK && expected == STATUS_OK) begin
      acl_fill(a, location, mask);
      acl_new[a][rule_key] = value;
      acl_new_location[a][rule_key] = location;
      acl_pending_add[a][rule_key] = model_log;
      acl_touched[a] = 1'b1;
      acl_stash_adds += location.in_stash;
      check_acl_word("acl add", a, location, mask, acl_word(
                     FLAGS_PENDING_ADD, model_log, rule_key[ACL_KEY_W-1:0], value));
      model_log++;
    end
    note_failure(status);
  endtask

  task automatic acl_delete(int a, int mask, acl_key_t key, output status_e status);
    completion_t completion;
    status_e expected;
    rule_key_t rule_key = acl_rule_key(a, mask, key);
    issue(acl_delete_command(a, mask, key), completion);
    status = completion.status;
    if (model_state == MODEL_IDLE) expected = STATUS_BAD_STATE;
    else if (model_state == MODEL_FAILED) expected = STATUS_BUNDLE_FAILED;
    else if (model_log >= LOG_DEPTH) expected = STATUS_LOG_FULL;
    else if (!acl_new[a].exists(rule_key)) expected = STATUS_NOT_FOUND;
    else expected = STATUS_OK;
    expect_status("acl delete", completion, expected);
    if (model_state == MODEL_OPEN && status == STATUS_OK && expected == STATUS_OK) begin
      acl_location_t location = acl_new_location[a][rule_key];
      acl_entry_t word;
      if (acl_pending_add[a].exists(rule_key)) begin
        // the pending add leaves at once and its record is cancelled
        acl_free(a, location);
        acl_pending_add[a].delete(rule_key);
        acl_cancels++;
        word = '0;
      end else begin
        acl_pending_delete[a].push_back(location);
        word = acl_word(FLAGS_PENDING_DELETE, model_log, rule_key[ACL_KEY_W-1:0],
                        acl_new[a][rule_key]);
      end
      acl_new[a].delete(rule_key);
      acl_new_location[a].delete(rule_key);
      acl_touched[a] = 1'b1;
      check_acl_word("acl delete", a, location, mask, word);
      model_log++;
    end
    note_failure(status);
  endtask

  // layout commands run with no bundle open and after any walk
  task automatic acl_mask(int a, int mask, acl_key_t value);
    completion_t completion;
    status_e expected;
    bit waits = model_state == MODEL_IDLE && bundle_upd_state != BUNDLE_IDLE;
    issue(acl_mask_command(a, mask, value), completion);
    if (model_state != MODEL_IDLE) expected = STATUS_BAD_STATE;
    else if (acl_mask_occupancy_model[a][mask] != 0) expected = STATUS_BUSY;
    else expected = STATUS_OK;
    expect_status("acl mask", completion, expected);
    acl_layout_waits += waits;
    if (expected == STATUS_OK) acl_mask_model[a][mask] = value;
    if (model_state == MODEL_IDLE) begin
      repeat (2) @(posedge clk);
      if (acl_upd_masks[a][mask] != acl_mask_model[a][mask]) begin
        $error("acl mask: table %0d mask %0d differs from the model", ACL_TABLE_ID[a], mask);
        errors++;
      end
      check_acl_status("acl mask");
    end
    note_failure(completion.status);
  endtask

  task automatic acl_owner(int a, int memory, int mask);
    completion_t completion;
    status_e expected;
    int current = acl_owner_model[a][memory];
    bit waits = model_state == MODEL_IDLE && bundle_upd_state != BUNDLE_IDLE;
    issue(acl_owner_command(a, memory, mask), completion);
    if (model_state != MODEL_IDLE) expected = STATUS_BAD_STATE;
    else if (acl_memory_fill_model[a][memory] != 0 ||
             (current >= 0 && acl_mask_occupancy_model[a][current] != 0))
      expected = STATUS_BUSY;
    else expected = STATUS_OK;
    expect_status("acl owner", completion, expected);
    acl_layout_waits += waits;
    if (expected == STATUS_OK) acl_owner_model[a][memory] = mask;
    if (model_state == MODEL_IDLE) begin
      repeat (2) @(posedge clk);
      if (acl_upd_owners[a][memory].owned != (acl_owner_model[a][memory] >= 0) ||
          (acl_owner_model[a][memory] >= 0 &&
           acl_upd_owners[a][memory].mask != 3'(acl_owner_model[a][memory]))) begin
        $error("acl owner: table %0d memory %0d differs from the model", ACL_TABLE_ID[a], memory);
        errors++;
      end
      check_acl_status("acl owner");
    end
    note_failure(completion.status);
  endtask

  // key select of any table, judged from the model's fill
  function automatic status_e select_expected(int table_id);
    if (model_state != MODEL_IDLE) return STATUS_BAD_STATE;
    for (int e = 0; e < EM_TABLES; e++) begin
      if (EM_TABLE_ID[e] == table_id && model_occupancy(e) != 0) return STATUS_BUSY;
    end
    for (int a = 0; a < ACL_TABLES; a++) begin
      if (ACL_TABLE_ID[a] == table_id && acl_occupancy_model[a] != 0) return STATUS_BUSY;
    end
    if (table_id == ROUTE_TABLE_ID && route_committed_count != 0) return STATUS_BUSY;
    return STATUS_OK;
  endfunction

  // route commands; bits of the address beat past the length are noise
  function automatic command_t route_command(bit add, int unsigned vrf, bit family,
                                             int unsigned length, address_t prefix,
                                             action_t action);
    logic [31:0] argument = {9'($urandom), 7'(length), 7'($urandom), family, 8'(vrf)};
    command_t command = header_command(
        add ? OP_ROUTE_ADD : OP_ROUTE_DELETE, ROUTE_TABLE_ID, argument
    );
    address_t mask = prefix_mask(length);
    address_t noise = {$urandom, $urandom};
    address_t address_beat = (prefix & mask) | (noise & ~mask);
    if (add) begin
      command.payload[0] = {41'($urandom), action.goto_table, action.action_ptr};
      command.payload[1] = {action.meta_mask, action.meta_value};
      command.payload[2] = address_beat;
      command.beat_count = 4'd4;
    end else begin
      command.payload[0] = address_beat;
      command.payload[1] = {$urandom, $urandom};
      command.beat_count = 4'd2;
    end
    return command;
  endfunction

  task automatic route_operation(bit add, int unsigned vrf, bit family, int unsigned length,
                                 address_t prefix, action_t action, output status_e status);
    completion_t completion;
    status_e expected;
    int unsigned root = vrf * 2 + family;
    route_key_t key = route_key(length, prefix);
    issue(route_command(add, vrf, family, length, prefix, action), completion);
    status = completion.status;
    if (length > route_length_max(family)) expected = STATUS_BAD_COMMAND;
    else if (model_state == MODEL_IDLE) expected = STATUS_BAD_STATE;
    else if (model_state == MODEL_FAILED) expected = STATUS_BUNDLE_FAILED;
    else if (model_log >= LOG_DEPTH) expected = STATUS_LOG_FULL;
    else if (add && route_new[root].exists(key)) expected = STATUS_DUPLICATE;
    else if (!add && !route_new[root].exists(key)) expected = STATUS_NOT_FOUND;
    else expected = STATUS_OK;
    expect_status(add ? "route add" : "route delete", completion, expected);
    if (model_state == MODEL_OPEN && status == STATUS_OK && expected == STATUS_OK) begin
      if (add) begin
        route_new[root][key] = action;
        route_new_count++;
      end else begin
        route_new[root].delete(key);
        route_new_count--;
      end
      route_touched[root] = 1'b1;
      model_log++;
    end
    note_failure(status);
    if (model_state != MODEL_FAILED &&
        upd_csr_occupancy[ROUTE_TABLE_ID] != EM_OCCUPANCY_W'(route_new_count)) begin
      $error("route count %0d, model %0d", upd_csr_occupancy[ROUTE_TABLE_ID], route_new_count);
      errors++;
    end
  endtask

  task automatic route_add(int unsigned vrf, bit family, int unsigned length, address_t prefix,
                           output status_e status);
    route_operation(1'b1, vrf, family, length, prefix, route_random_action(), status);
  endtask

  task automatic route_delete(int unsigned vrf, bit family, int unsigned length, address_t prefix,
                              output status_e status);
    route_operation(1'b0, vrf, family, length, prefix, '0, status);
  endtask

  // after a sweep or rollback: the route count and the free count of every
  // memory follow from the committed routes
  task automatic check_route_table();
    int unsigned used[ROUTE_MEMORIES];
    route_usage(used);
    for (int unsigned m = 0; m < ROUTE_MEMORIES; m++) begin
      int unsigned free = (m == LPM_LEVELS) ? upd_csr_lpm_free_results : upd_csr_lpm_free_nodes[m];
      if (free != route_capacity(m) - used[m]) begin
        $error("route memory %0d: %0d free, expected %0d", m, free, route_capacity(m) - used[m]);
        errors++;
      end
    end
    route_frees_checked++;
    if (upd_csr_occupancy[ROUTE_TABLE_ID] != EM_OCCUPANCY_W'(route_committed_count)) begin
      $error("route count %0d after the walk, model %0d", upd_csr_occupancy[ROUTE_TABLE_ID],
             route_committed_count);
      errors++;
    end
  endtask

  // every acl slot after a sweep or rollback holds an active rule of the
  // committed set at the location the model placed it, or nothing at all
  task automatic check_acl_tables();
    int unsigned found[ACL_TABLES];
    foreach (acl_mirror[index]) begin
      acl_entry_t entry = acl_mirror[index];
      int way = index % ACL_WAYS;
      int bucket = (index / ACL_WAYS) % ACL_BUCKETS;
      int memory = (index / ACL_WAYS / ACL_BUCKETS) % ACL_MEMORIES;
      int a = index / ACL_WAYS / ACL_BUCKETS / ACL_MEMORIES;
      rule_key_t rule_key;
      if (entry.flags == FLAGS_EMPTY) begin
        if (entry != '0) begin
          $error("acl table %0d memory %0d bucket %0d way %0d: empty slot not zero",
                 ACL_TABLE_ID[a], memory, bucket, way);
          errors++;
        end
        continue;
      end
      found[a]++;
      rule_key = {3'(acl_owner_model[a][memory]), entry.key};
      if (acl_owner_model[a][memory] < 0 || !acl_committed[a].exists(rule_key)) begin
        $error("acl table %0d memory %0d bucket %0d way %0d: rule not in the model",
               ACL_TABLE_ID[a], memory, bucket, way);
        errors++;
      end else if (entry != acl_word(
              FLAGS_ACTIVE, 0, entry.key, acl_committed[a][rule_key]
          ) || acl_committed_location[a][rule_key].in_stash || acl_committed_location[a][
              rule_key].memory != 4'(memory) || acl_committed_location[a][rule_key].bucket !=
              8'(bucket) || acl_committed_location[a][rule_key].way != 2'(way)) begin
        $error("acl table %0d memory %0d bucket %0d way %0d: word or place differs",
               ACL_TABLE_ID[a], memory, bucket, way);
        errors++;
      end
    end
    for (int a = 0; a < ACL_TABLES; a++) begin
      for (int i = 0; i < ACL_STASH; i++) begin
        acl_entry_t entry = acl_upd_stash[a][i];
        rule_key_t  rule_key = {acl_upd_stash_mask[a][i], entry.key};
        if (entry.flags == FLAGS_EMPTY) begin
          if (entry != '0) begin
            $error("acl table %0d stash %0d: empty slot not zero", ACL_TABLE_ID[a], i);
            errors++;
          end
          continue;
        end
        found[a]++;
        if (!acl_committed[a].exists(
                rule_key
            ) || entry != acl_word(
                FLAGS_ACTIVE, 0, entry.key, acl_committed[a][rule_key]
            ) || !acl_committed_location[a][rule_key].in_stash ||
                acl_committed_location[a][rule_key].slot != 4'(i)) begin
          $error("acl table %0d stash %0d: rule differs from the model", ACL_TABLE_ID[a], i);
          errors++;
        end
      end
      if (found[a] != acl_committed[a].num() || acl_occupancy_model[a] != acl_committed[a].num())
      begin
        $error("acl table %0d: %0d rules stored, %0d slots in the model, %0d rules committed",
               ACL_TABLE_ID[a], found[a], acl_occupancy_model[a], acl_committed[a].num());
        errors++;
      end
    end
    check_acl_status("after the walk");
  endtask

  // ------------------------------------------------------------------
  // monitors
  // ------------------------------------------------------------------

  // mirror of the banks from every accepted write; a write made by the engine
  // for a command must never leave a key that was stored without a copy
  logic [EM_TABLES-1:0][EM_BANKS-1:0][EM_BUCKET_W_MAX-1:0] read_bucket_1;
  logic [EM_TABLES-1:0][EM_BANKS-1:0][EM_BUCKET_W_MAX-1:0] read_bucket_2;
  logic [EM_TABLES-1:0][EM_BANKS-1:0] read_pending_1;
  logic [EM_TABLES-1:0][EM_BANKS-1:0] read_pending_2;
  // walk writes handed to the router and not yet taken by a bank; a bank
  // takes its writes in order and operations never run during a walk
  int unsigned walk_held[EM_TABLES][EM_BANKS];

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      for (int t = 0; t < EM_TABLES; t++) begin
        if (upd_csr_stash_used[EM_TABLE_ID[t]] > max_stash_used)
          max_stash_used = upd_csr_stash_used[EM_TABLE_ID[t]];
        for (int b = 0; b < EM_BANKS; b++) begin
          if (em_upd_rsp_valid[t][b]) begin
            if (!read_pending_2[t][b]) begin
              $error("table %0d bank %0d: read data without a read", t, b);
              errors++;
            end
            for (int w = 0; w < EM_WAYS; w++) begin
              if (em_upd_rsp_entries[t][b][w] != mirror_get(t, b, read_bucket_2[t][b], w)) begin
                $error("table %0d bank %0d bucket %0d way %0d: read data differs from the writes",
                       t, b, read_bucket_2[t][b], w);
                errors++;
              end
            end
          end
          read_pending_2[t][b] = read_pending_1[t][b];
          read_bucket_2[t][b] = read_bucket_1[t][b];
          read_pending_1[t][b] = upd_em_req_valid[t][b] && em_upd_req_ready[t][b] &&
              !upd_em_req[t][b].write;
          read_bucket_1[t][b] = upd_em_req[t][b].bucket;
          if (upd_em_req_valid[t][b] && em_upd_req_ready[t][b] && upd_em_req[t][b].write) begin
            automatic bit walk = walk_held[t][b] != 0;
            if (walk) walk_held[t][b]--;
            for (int w = 0; w < EM_WAYS; w++) begin
              if (upd_em_req[t][b].way_enable[w]) begin
                automatic em_entry_t previous = mirror_get(t, b, upd_em_req[t][b].bucket, w);
                automatic em_entry_t written = upd_em_req[t][b].entry;
                mirror[mirror_index(t, b, upd_em_req[t][b].bucket, w)] = written;
                if (!walk) check_overwrite(t, previous, written);
              end
            end
          end
          if (bundle_upd_walk_valid && upd_bundle_walk_ready &&
              bundle_upd_walk_write.kind == RECORD_EXACT && !bundle_upd_walk_write.in_stash &&
              bundle_upd_walk_write.em_table == 2'(t) && bundle_upd_walk_write.bank == 1'(b)) begin
            walk_held[t][b]++;
          end
        end
      end
    end
  end

  task automatic check_overwrite(int t, em_entry_t previous, em_entry_t written);
    int unsigned count;
    em_entry_t copies[$];
    bit same;
    if (previous.flags == FLAGS_EMPTY || previous.key == written.key) return;
    if (previous.flags != FLAGS_ACTIVE) begin
      if (!(previous.flags == FLAGS_PENDING_ADD && written.flags == FLAGS_EMPTY)) begin
        $error("table %0d: write over a pending entry of another key", t);
        errors++;
      end
      return;
    end
    moved_writes++;
    copies_of(t, previous.key, count, copies);
    same = 1'b0;
    foreach (copies[i]) begin
      if (copies[i].flags == FLAGS_ACTIVE && copies[i].action == previous.action) same = 1'b1;
    end
    if (!same) begin
      $error("table %0d: an active key lost its last copy", t);
      errors++;
    end
  endtask

  // lookups every second cycle into one random table; a packet of generation G
  // must see the committed set, except for keys of a bundle being committed
  typedef struct {
    bit valid;
    int t;
    key_t key;
    bit check;
    bit hit;
    action_t action;
  } lookup_expect_t;

  localparam int unsigned LOOKUP_DELAY = 6;

  lookup_expect_t lookup_pipe[LOOKUP_DELAY+1];
  bit lookups_on;

  always @(posedge clk) begin
    lookup_expect_t issue_now;
    issue_now = '{valid: 0, t: 0, key: '0, check: 0, hit: 0, action: '0};
    lookup_valid <= '0;
    if (rst_n && lookups_on && (cycle % 2 == 0) && upd_csr_init_done) begin
      automatic int t = $urandom_range(EM_TABLES - 1);
      key_t key;
      if (pool[t].size() > 0 && $urandom_range(9) > 0)
        key = pool[t][$urandom_range(pool[t].size()-1)];
      else key = random_key(t);
      issue_now.valid = 1;
      issue_now.t = t;
      issue_now.key = key;
      issue_now.check = !(closing && touched[t].exists(key));
      issue_now.hit = committed[t].exists(key);
      if (issue_now.hit) issue_now.action = committed[t][key];
      lookup_valid[t] <= 1'b1;
      lookup_key      <= key;
    end
    for (int i = LOOKUP_DELAY; i > 0; i--) lookup_pipe[i] = lookup_pipe[i-1];
    lookup_pipe[0] = issue_now;
    // the engine answers five cycles after the key stage, seen one edge later here
    if (lookup_pipe[LOOKUP_DELAY].valid && lookup_pipe[LOOKUP_DELAY].check) begin
      automatic int t = lookup_pipe[LOOKUP_DELAY].t;
      lookups_checked++;
      if (lookup_hit[t] != lookup_pipe[LOOKUP_DELAY].hit ||
          (lookup_pipe[LOOKUP_DELAY].hit && lookup_action[t] != lookup_pipe[LOOKUP_DELAY].action)) begin
        $error("lookup table %0d: hit %0b, expected %0b (state %s) key %h buckets %0d %0d", t,
               lookup_hit[t], lookup_pipe[LOOKUP_DELAY].hit, bundle_upd_state.name(),
               lookup_pipe[LOOKUP_DELAY].key[63:0], model_bucket(t, 0, lookup_pipe[LOOKUP_DELAY].key
               ), model_bucket(t, 1, lookup_pipe[LOOKUP_DELAY].key));
        errors++;
      end
    end
  end


  // mirror of the acl memories from every accepted write, and read data
  // checked against it two cycles after the read
  logic [ACL_TABLES-1:0][ACL_MEMORIES-1:0][ACL_BUCKET_W-1:0] acl_read_bucket_1;
  logic [ACL_TABLES-1:0][ACL_MEMORIES-1:0][ACL_BUCKET_W-1:0] acl_read_bucket_2;
  logic [ACL_TABLES-1:0][ACL_MEMORIES-1:0] acl_read_pending_1;
  logic [ACL_TABLES-1:0][ACL_MEMORIES-1:0] acl_read_pending_2;

  always @(posedge clk) begin
    if (!rst_n) begin
      acl_read_pending_1 = '0;
      acl_read_pending_2 = '0;
    end else begin
      for (int a = 0; a < ACL_TABLES; a++) begin
        for (int j = 0; j < ACL_MEMORIES; j++) begin
          if (acl_upd_rsp_valid[a][j]) begin
            if (!acl_read_pending_2[a][j]) begin
              $error("acl table %0d memory %0d: read data without a read", ACL_TABLE_ID[a], j);
              errors++;
            end
            for (int w = 0; w < ACL_WAYS; w++) begin
              if (acl_upd_rsp_entries[a][j][w] != acl_mirror_get(
                      a, j, acl_read_bucket_2[a][j], w
                  )) begin
                $error("acl table %0d memory %0d bucket %0d way %0d: read data differs",
                       ACL_TABLE_ID[a], j, acl_read_bucket_2[a][j], w);
                errors++;
              end
            end
          end
          acl_read_pending_2[a][j] = acl_read_pending_1[a][j];
          acl_read_bucket_2[a][j] = acl_read_bucket_1[a][j];
          acl_read_pending_1[a][j] = upd_acl_req_valid[a][j] && acl_upd_req_ready[a][j] &&
              !upd_acl_req_write[a][j];
          acl_read_bucket_1[a][j] = upd_acl_req_bucket[a][j];
          if (upd_acl_req_valid[a][j] && acl_upd_req_ready[a][j] && upd_acl_req_write[a][j]) begin
            for (int w = 0; w < ACL_WAYS; w++) begin
              if (upd_acl_req_way_enable[a][j][w]) begin
                acl_mirror[acl_mirror_index(a, j, upd_acl_req_bucket[a][j], w)] =
                    upd_acl_req_entry[a][j];
              end
            end
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && upd_csr_init_done && !((&em_init_done) && (&acl_init_done) && lpm_init_done)) begin
      $error("init done before every engine has cleared its memories");
      errors++;
    end
  end

  // acl lookups every second cycle into both tables, checked against the
  // committed rule list, except in a table whose bundle is being committed
  localparam int unsigned ACL_LOOKUP_DELAY = ACL_LOOKUP_CYCLES + 1;

  typedef struct {
    bit valid;
    bit check;
    bit hit;
    action_t action;
    acl_key_t key;
  } acl_lookup_expect_t;

  acl_lookup_expect_t acl_lookup_pipe[ACL_TABLES][ACL_LOOKUP_DELAY+1];
  bit acl_lookup_phase;

  function automatic acl_key_t acl_lookup_key_for(int a);
    if (acl_pool[a].size() > 0 && $urandom_range(3) > 0) begin
      rule_key_t rule_key = acl_pool[a][$urandom_range(acl_pool[a].size()-1)];
      acl_key_t  mask = acl_mask_model[a][rule_key[ACL_KEY_W+:ACL_MASK_INDEX_W]];
      return rule_key[ACL_KEY_W-1:0] | (acl_random_key() & ~mask);
    end
    return acl_random_key();
  endfunction

  always @(posedge clk) begin
    acl_lookup_valid <= '0;
    acl_lookup_phase = !acl_lookup_phase;
    for (int a = 0; a < ACL_TABLES; a++) begin
      acl_lookup_expect_t issue_now;
      issue_now = '{valid: 0, check: 0, hit: 0, action: '0, key: '0};
      if (rst_n && lookups_on && acl_lookup_phase && upd_csr_init_done) begin
        automatic acl_key_t key = acl_lookup_key_for(a);
        issue_now.valid = 1;
        issue_now.key   = key;
        issue_now.check = !(closing && acl_touched[a]);
        acl_expected(a, key, issue_now.hit, issue_now.action);
        acl_lookup_valid[a] <= 1'b1;
        acl_lookup_key[a]   <= key;
      end
      for (int i = ACL_LOOKUP_DELAY; i > 0; i--) acl_lookup_pipe[a][i] = acl_lookup_pipe[a][i-1];
      acl_lookup_pipe[a][0] = issue_now;
      if (acl_lookup_pipe[a][ACL_LOOKUP_DELAY].valid && acl_lookup_pipe[a][ACL_LOOKUP_DELAY].check)
      begin
        automatic acl_lookup_expect_t expected = acl_lookup_pipe[a][ACL_LOOKUP_DELAY];
        acl_lookups_checked++;
        acl_lookup_hits += expected.hit;
        if (acl_lookup_hit[a] != expected.hit ||
            (expected.hit && acl_lookup_action[a] != expected.action)) begin
          $error("acl lookup table %0d: hit %0b, expected %0b (state %s) key %h", ACL_TABLE_ID[a],
                 acl_lookup_hit[a], expected.hit, bundle_upd_state.name(), expected.key);
          errors++;
        end
      end
    end
  end

  // route lookups every second cycle into the roots of the test, checked
  // against the committed routes, except roots of a bundle being committed
  localparam int unsigned ROUTE_LOOKUP_DELAY = LPM_LOOKUP_CYCLES + 1;

  typedef struct {
    bit valid;
    bit check;
    bit hit;
    action_t action;
    int unsigned root;
    address_t address;
  } route_lookup_expect_t;

  route_lookup_expect_t route_lookup_pipe[ROUTE_LOOKUP_DELAY+1];
  bit route_lookup_phase;

  // an address under a committed route of the root, sometimes just past its
  // prefix, or a random one
  function automatic address_t route_lookup_address(int unsigned root);
    address_t address = {$urandom, $urandom};
    action_t routes[route_key_t] = route_committed[root];
    int pick;
    if (routes.num() == 0 || $urandom_range(9) < 2) return address;
    pick = $urandom_range(routes.num() - 1);
    foreach (routes[key]) begin
      if (pick == 0) begin
        int unsigned length = key[LPM_ADDRESS_W+:LPM_LENGTH_W];
        address = key[LPM_ADDRESS_W-1:0] | (address & ~prefix_mask(length));
        if ($urandom_range(3) == 0 && length > 0 && length < LPM_ADDRESS_W) begin
          address = address ^ (address_t'(1) << (LPM_ADDRESS_W - 1 - length));
        end
      end
      pick--;
    end
    return address;
  endfunction

  always @(posedge clk) begin
    route_lookup_expect_t issue_now;
    issue_now = '{valid: 0, check: 0, hit: 0, action: '0, root: 0, address: '0};
    route_lookup_valid <= 1'b0;
    route_lookup_phase = !route_lookup_phase;
    if (rst_n && lookups_on && route_lookup_phase && upd_csr_init_done && route_roots.size() > 0)
    begin
      automatic int unsigned root = route_roots[$urandom_range(route_roots.size()-1)];
      automatic address_t address;
      if ($urandom_range(19) == 0) root = $urandom_range(LPM_ROOTS - 1);
      address = route_lookup_address(root);
      issue_now.valid = 1;
      issue_now.root = root;
      issue_now.address = address;
      issue_now.check = !(closing && route_touched[root]);
      issue_now.hit = route_expected(root, address, issue_now.action);
      route_lookup_valid <= 1'b1;
      route_lookup_key   <= {address, 7'($urandom), 1'(root), 8'(root >> 1)};
    end
    for (int i = ROUTE_LOOKUP_DELAY; i > 0; i--) route_lookup_pipe[i] = route_lookup_pipe[i-1];
    route_lookup_pipe[0] = issue_now;
    if (route_lookup_pipe[ROUTE_LOOKUP_DELAY].valid && route_lookup_pipe[ROUTE_LOOKUP_DELAY].check)
    begin
      automatic route_lookup_expect_t expected = route_lookup_pipe[ROUTE_LOOKUP_DELAY];
      route_lookups_checked++;
      route_lookup_hits += expected.hit;
      if (route_lookup_hit != expected.hit || (expected.hit && route_lookup_action != expected.action))
      begin
        $error("route lookup vrf %0d family %0d address %h: hit %0b, expected %0b (state %s)",
               expected.root / 2, expected.root % 2, expected.address, route_lookup_hit,
               expected.hit, bundle_upd_state.name());
        errors++;
      end
    end
  end

  // a hung engine ends the test here: every command completes and every walk
  // write is taken well inside STALL_CYCLES
  localparam int unsigned STALL_CYCLES = 20000;

  int unsigned stall_cycles;
  event stalled;

  always @(posedge clk) begin
    if (!rst_n || !lookups_on || (upd_cpltx_valid && cpltx_upd_ready) ||
        (bundle_upd_walk_valid && upd_bundle_walk_ready)) begin
      stall_cycles <= 0;
    end else begin
      stall_cycles <= stall_cycles + 1;
      if (stall_cycles == STALL_CYCLES) begin
        $error("watchdog: no completion and no walk write for %0d cycles", STALL_CYCLES);
        errors++;
        ->stalled;
      end
    end
  end

  // ------------------------------------------------------------------
  // tests
  // ------------------------------------------------------------------

  // keys that share both buckets of table 0, from the null space of the hash
  function automatic void same_bucket_keys(key_t base, int unsigned count, ref key_t keys[$]);
    localparam int unsigned W = 64;
    logic [17:0] image[W];
    logic [17:0] basis_value[$];
    logic [W-1:0] basis_combination[$];
    int basis_pivot[$];
    logic [W-1:0] kernel[$];
    logic [17:0] zero_image;
    zero_image = {9'(model_bucket(0, 1, '0)), 9'(model_bucket(0, 0, '0))};
    for (int i = 0; i < W; i++) begin
      key_t unit = '0;
      unit[i]  = 1'b1;
      image[i] = {9'(model_bucket(0, 1, unit)), 9'(model_bucket(0, 0, unit))} ^ zero_image;
    end
    for (int i = 0; i < W; i++) begin
      logic [ 17:0] value = image[i];
      logic [W-1:0] combination = W'(1) << i;
      foreach (basis_value[j]) begin
        if (value[basis_pivot[j]]) begin
          value = value ^ basis_value[j];
          combination = combination ^ basis_combination[j];
        end
      end
      if (value == '0) begin
        kernel.push_back(combination);
      end else begin
        int pivot = 0;
        for (int p = 0; p < 18; p++) if (value[p]) pivot = p;
        basis_value.push_back(value);
        basis_combination.push_back(combination);
        basis_pivot.push_back(pivot);
      end
    end
    keys.delete();
    for (int n = 0; n < count; n++) begin
      key_t key = base;
      for (int k = 0; k < kernel.size(); k++) begin
        if ((n + 1) & (1 << k)) key[W-1:0] = key[W-1:0] ^ kernel[k];
      end
      keys.push_back(key);
    end
  endfunction

  task automatic test_protocol();
    completion_t completion;
    status_e status;
    key_t key;
    key_t key_b;
    action_t action;
    command_t command;

    // outside a bundle
    close_bundle(1);
    close_bundle(0);
    key = random_key(0);
    em_add(0, key, random_action(0), status);
    em_delete(0, key, status);
    miss_policy(0, 1, 3, STATUS_BAD_STATE);
    key_select(0, 0, 8, 64'h434241403f3e3d3c, STATUS_OK);
    key_select(0, 0, 8, 64'h444241403f3e3d3c, STATUS_BAD_COMMAND);
    key_select(2, 34, 8, 64'h7f7f7f7f7f7f7f7f, STATUS_OK);
    key_select(2, 35, 8, 64'h7f7f7f7f7f7f7f7f, STATUS_BAD_COMMAND);
    key_select(1, 0, 0, '0, STATUS_BAD_COMMAND);
    key_select(3, 0, 2, 64'h4400, STATUS_BAD_COMMAND);
    key_select(3, 0, 2, 64'h0044, STATUS_BAD_COMMAND);
    key_select(3, 0, 2, 64'hc33f, STATUS_OK);
    key_select(6, 0, 1, '0, STATUS_BAD_COMMAND);

    // adds, duplicate, delete of a pending add, commit
    open_bundle();
    open_bundle();
    key_select(0, 0, 1, '0, STATUS_BAD_STATE);
    for (int t = 0; t < EM_TABLES; t++) begin
      repeat (20) em_add(t, random_key(t), random_action(t), status);
    end
    key = random_key(1);
    action = random_action(1);
    em_add(1, key, action, status);
    em_delete(1, key, status);
    em_delete(1, key, status);
    if (status != STATUS_NOT_FOUND) begin
      $error("delete after delete: %s", status.name());
      errors++;
    end
    open_bundle();
    model_state = MODEL_FAILED;
    miss_policy(0, 2, 0, STATUS_BUNDLE_FAILED);
    close_bundle(1);
    settle_and_check();

    // the same adds again, commit
    open_bundle();
    for (int t = 0; t < EM_TABLES; t++) begin
      repeat (30) em_add(t, random_key(t), random_action(t), status);
    end
    miss_policy(0, 0, 0, STATUS_OK);
    miss_policy(4, 1, 5, STATUS_OK);
    miss_policy(5, 1, 7, STATUS_OK);
    close_bundle(1);
    settle_and_check();

    // layout refused while the table holds entries
    key_select(0, 0, 1, '0, STATUS_BUSY);
    key_select(5, 0, 1, '0, STATUS_OK);

    // delete and re-add of a committed key, delete of the re-add, abort
    key   = committed_key(0, 0);
    key_b = committed_key(0, 1);
    open_bundle();
    em_delete(0, key, status);
    em_add(0, key, random_action(0), status);
    em_add(0, key, random_action(0), status);
    open_bundle();
    model_state = MODEL_FAILED;
    close_bundle(0);
    settle_and_check();

    open_bundle();
    em_delete(0, key, status);
    em_add(0, key, random_action(0), status);
    em_delete(0, key, status);
    em_add(0, key, random_action(0), status);
    em_delete(0, key_b, status);
    close_bundle(0);
    settle_and_check();

    open_bundle();
    em_delete(0, key, status);
    em_add(0, key, random_action(0), status);
    em_delete(0, key_b, status);
    close_bundle(1);
    settle_and_check();

    // bad commands: each fails an open bundle
    open_bundle();
    em_add(0, random_key(0), random_action(0), status);
    bad_command(header_command(OP_EM_ADD, 1, '0));
    model_state = MODEL_FAILED;
    close_bundle(1);
    settle_and_check();

    command = add_command(0, random_key(0), random_action(0));
    command.payload[0][22:20] = 3'd6;
    bad_command(command);
    command.payload[0][22:20] = 3'd0;
    bad_command(command);
    bad_command(header_command(OP_MISS_POLICY, 0, {6'b0, 2'd3, 24'b0}));
    bad_command(header_command(OP_MISS_POLICY, 2, {6'b0, 2'd1, 1'b0, 3'd2, 20'b0}));
    bad_command(header_command(OP_ACL_ADD, 1, '0));
    bad_command(header_command(OP_ROUTE_DELETE, 3, {9'b0, 7'd33, 16'b0}));
    bad_command(header_command(OP_ACL_OWNER, 4, '0));
    bad_command(header_command(opcode_e'(8'h77), 0, '0));
    command = header_command(OP_BUNDLE_OPEN, 0, '0);
    command.framing_error = 1'b1;
    bad_command(command);

    open_bundle();
    miss_policy(2, 0, 0, STATUS_OK);
    command = header_command(OP_ACL_MASK, 2, '0);
    bad_command(command);
    model_state = MODEL_FAILED;
    em_delete(0, committed_key(0, 2), status);
    close_bundle(0);
    settle_and_check();

    // 1,024 operations fill the log, the next one fails the bundle
    open_bundle();
    for (int i = 0; i < LOG_DEPTH - 2; i++) miss_policy(i % 6, 0, 0, STATUS_OK);
    em_add(2, random_key(2), random_action(2), status);
    em_delete(2, committed_key(2, 0), status);
    em_add(2, random_key(2), random_action(2), status);
    close_bundle(0);
    settle_and_check();

    open_bundle();
    for (int i = 0; i < LOG_DEPTH; i++) miss_policy(i % 6, 1, 7, STATUS_OK);
    miss_policy(0, 1, 7, STATUS_LOG_FULL);
    close_bundle(1);
    settle_and_check();
  endtask

  // eight keys fill both buckets of one pair, sixteen more fill the stash, and
  // the next add fails the bundle with nothing left visible
  task automatic test_stash();
    key_t keys[$];
    status_e status;
    same_bucket_keys(random_key(0), 30, keys);
    for (int i = 1; i < keys.size(); i++) begin
      if (model_bucket(
              0, 0, keys[i]
          ) != model_bucket(
              0, 0, keys[0]
          ) || model_bucket(
              0, 1, keys[i]
          ) != model_bucket(
              0, 1, keys[0]
          )) begin
        $error("same-bucket key %0d hashes elsewhere", i);
        errors++;
      end
    end
    open_bundle();
    for (int i = 0; i < 8; i++) em_add(0, keys[i], random_action(0), status);
    close_bundle(1);
    settle_and_check();

    // the walk runs over the eight committed entries of the pair, then the stash
    open_bundle();
    for (int i = 8; i < 24; i++) em_add(0, keys[i], random_action(0), status);
    if (upd_csr_stash_used[0] != 16) begin
      $error("stash holds %0d entries, expected 16", upd_csr_stash_used[0]);
      errors++;
    end
    em_add(0, keys[24], random_action(0), status);
    if (status != STATUS_TABLE_FULL) begin
      $error("add past a full stash: %s", status.name());
      errors++;
    end
    close_bundle(1);
    settle_and_check();
    if (upd_csr_stash_used[0] != 0) begin
      $error("stash holds %0d entries after the rollback", upd_csr_stash_used[0]);
      errors++;
    end

    // the same keys committed in four bundles, then one more
    for (int round = 0; round < 4; round++) begin
      open_bundle();
      for (int i = 0; i < 4; i++) em_add(0, keys[8+round*4+i], random_action(0), status);
      close_bundle(1);
      settle_and_check();
    end
    open_bundle();
    em_add(0, keys[25], random_action(0), status);
    close_bundle(1);
    settle_and_check();

    // free one way and one stash slot
    open_bundle();
    em_delete(0, keys[10], status);
    em_delete(0, keys[2], status);
    close_bundle(1);
    settle_and_check();

    // delete and re-add of a stash entry, delete of a stash pending add whose
    // slot is then taken by the next add
    open_bundle();
    em_delete(0, keys[9], status);
    em_add(0, keys[9], random_action(0), status);
    em_add(0, keys[26], random_action(0), status);
    em_delete(0, keys[26], status);
    em_add(0, keys[27], random_action(0), status);
    close_bundle(1);
    settle_and_check();

    path_chain(EM_CUCKOO_PATH_MAX, 1'b0);
  endtask

  // a random key of table 0 with the given bucket in each bank, found by
  // solving the linear part of the two hashes
  function automatic key_t key_in_buckets(int bucket_0, int bucket_1);
    localparam int unsigned W = 64;
    logic [17:0] zero_image;
    logic [17:0] image[W];
    logic [17:0] basis_value[$];
    logic [W-1:0] basis_combination[$];
    int basis_pivot[$];
    logic [17:0] want;
    logic [W-1:0] change;
    key_t key;
    zero_image = {9'(model_bucket(0, 1, '0)), 9'(model_bucket(0, 0, '0))};
    for (int i = 0; i < W; i++) begin
      key_t unit = '0;
      unit[i]  = 1'b1;
      image[i] = {9'(model_bucket(0, 1, unit)), 9'(model_bucket(0, 0, unit))} ^ zero_image;
    end
    for (int i = 0; i < W; i++) begin
      logic [ 17:0] value = image[i];
      logic [W-1:0] combination = W'(1) << i;
      foreach (basis_value[j]) begin
        if (value[basis_pivot[j]]) begin
          value = value ^ basis_value[j];
          combination = combination ^ basis_combination[j];
        end
      end
      if (value != '0) begin
        int pivot = 0;
        for (int p = 0; p < 18; p++) if (value[p]) pivot = p;
        basis_value.push_back(value);
        basis_combination.push_back(combination);
        basis_pivot.push_back(pivot);
      end
    end
    key = random_key(0);
    want = {9'(bucket_1), 9'(bucket_0)} ^
        {9'(model_bucket(0, 1, key)), 9'(model_bucket(0, 0, key))};
    change = '0;
    foreach (basis_value[j]) begin
      if (want[basis_pivot[j]]) begin
        want   = want ^ basis_value[j];
        change = change ^ basis_combination[j];
      end
    end
    key[W-1:0] = key[W-1:0] ^ change;
    if (want != '0 || model_bucket(
            0, 0, key
        ) != bucket_0 || model_bucket(
            0, 1, key
        ) != bucket_1) begin
      $error("no key for buckets %0d and %0d", bucket_0, bucket_1);
      errors++;
    end
    return key;
  endfunction

  function automatic bit bucket_empty(int b, int bucket);
    for (int w = 0; w < EM_WAYS; w++) begin
      if (mirror_get(0, b, bucket, w).flags != FLAGS_EMPTY) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Chains of 1 to EM_CUCKOO_PATH_MAX entries with a free bucket at the end, so that the add
  // moves exactly the entries of its chain. The last chain ends in a bucket of pending adds
  // instead: its adds find no path within the limit and take stash slots until the stash is
  // full, and the next add fails with TABLE_FULL.
  task automatic test_path_lengths();
    int lengths[$] = '{1, 2, 3, 5, 11, EM_CUCKOO_PATH_MAX};
    foreach (lengths[i]) path_chain(lengths[i], 1'b0);
    path_chain(EM_CUCKOO_PATH_MAX, 1'b1);
  endtask

  function automatic bit bucket_holds(int b, int bucket, key_t key);
    for (int w = 0; w < EM_WAYS; w++) begin
      em_entry_t entry = mirror_get(0, b, bucket, w);
      if (entry.flags != FLAGS_EMPTY && entry.key == key) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit bucket_holds_active(int b, int bucket, key_t key);
    for (int w = 0; w < EM_WAYS; w++) begin
      em_entry_t entry = mirror_get(0, b, bucket, w);
      if (entry.flags == FLAGS_ACTIVE && entry.key == key) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int unsigned stash_count();
    int unsigned count = 0;
    for (int i = 0; i < EM_STASH; i++) count += em_upd_stash[0][i].flags != FLAGS_EMPTY;
    return count;
  endfunction

  // a cuckoo path of the given length: buckets C0 to Cn-1 alternate between bank 0 and
  // bank 1, and Cn has room unless end_full. Entry Ei sits in Ci with its other bucket Ci+1
  // and is the only active entry there, the other ways hold pending adds of the same bundle.
  // The new key has C0 and a bucket of pending adds as its buckets, so the walk can only
  // follow the chain.
  task automatic path_chain(int length, bit end_full);
    int chain[$];
    int side;
    bit taken[EM_BANKS][int];
    key_t entries[$];
    key_t blockers[$];
    key_t key;
    status_e status;
    int unsigned stash_before;

    // free buckets, distinct within each bank, and a side bucket in bank 1
    for (int i = 0; i <= length + 1; i++) begin
      int b = (i == length + 1) ? 1 : i % 2;
      int bucket;
      bit usable = 1'b0;
      while (!usable) begin
        bucket = $urandom_range((1 << EM_BUCKET_W[0]) - 1);
        usable = !taken[b].exists(bucket) && bucket_empty(b, bucket);
      end
      taken[b][bucket] = 1'b1;
      if (i <= length) chain.push_back(bucket);
      else side = bucket;
    end
    for (int i = 0; i < length; i++) begin
      if (i % 2 == 0) entries.push_back(key_in_buckets(chain[i], chain[i+1]));
      else entries.push_back(key_in_buckets(chain[i+1], chain[i]));
    end

    // an entry goes to bank 1 only when its bank 0 bucket is full, so the odd
    // entries are added behind blockers that are deleted again
    open_bundle();
    for (int i = 1; i < length; i += 2) begin
      repeat (EM_WAYS) begin
        key = key_in_buckets(chain[i+1], $urandom_range((1 << EM_BUCKET_W[0]) - 1));
        blockers.push_back(key);
        em_add(0, key, random_action(0), status);
      end
    end
    close_bundle(1);
    settle_and_check();
    open_bundle();
    for (int i = 1; i < length; i += 2) em_add(0, entries[i], random_action(0), status);
    close_bundle(1);
    settle_and_check();
    open_bundle();
    foreach (blockers[i]) em_delete(0, blockers[i], status);
    close_bundle(1);
    settle_and_check();
    open_bundle();
    for (int i = 0; i < length; i += 2) em_add(0, entries[i], random_action(0), status);
    close_bundle(1);
    settle_and_check();
    for (int i = 0; i < length; i++) begin
      if (!bucket_holds_active(i % 2, chain[i], entries[i])) begin
        $error("chain of %0d: entry %0d is not active in its bucket", length, i);
        errors++;
      end
    end

    // pending adds around the chain, then the adds that must walk it
    open_bundle();
    for (int i = 0; i < length; i += 2) begin
      repeat (EM_WAYS - 1) begin
        int other;
        do other = $urandom_range((1 << EM_BUCKET_W[0]) - 1); while (taken[1].exists(other));
        em_add(0, key_in_buckets(chain[i], other), random_action(0), status);
      end
    end
    for (int i = 1; i < length; i += 2) begin
      repeat (EM_WAYS - 1) em_add(0, key_in_buckets(chain[0], chain[i]), random_action(0), status);
    end
    repeat (EM_WAYS) em_add(0, key_in_buckets(chain[0], side), random_action(0), status);
    if (end_full) begin
      repeat (EM_WAYS) begin
        int other;
        do other = $urandom_range((1 << EM_BUCKET_W[0]) - 1); while (taken[1].exists(other));
        if (length % 2 == 0) key = key_in_buckets(chain[length], other);
        else key = key_in_buckets(chain[0], chain[length]);
        em_add(0, key, random_action(0), status);
      end
    end

    if (!end_full) begin
      stash_before = stash_count();
      key = key_in_buckets(chain[0], side);
      em_add(0, key, random_action(0), status);
      if (status != STATUS_OK) begin
        $error("add over a cuckoo path of %0d moves: %s", length, status.name());
        errors++;
      end
      if (stash_count() != stash_before) begin
        $error("an add with a cuckoo path of %0d moves took a stash slot", length);
        errors++;
      end
      if (!bucket_holds(0, chain[0], key)) begin
        $error("chain of %0d: the new key is not in the head bucket", length);
        errors++;
      end
      for (int i = 0; i < length; i++) begin
        if (!bucket_holds((i + 1) % 2, chain[i+1], entries[i])) begin
          $error("chain of %0d: entry %0d did not move to its other bucket", length, i);
          errors++;
        end
      end
    end else begin
      while (stash_count() < EM_STASH && model_state == MODEL_OPEN) begin
        stash_before = stash_count();
        key = key_in_buckets(chain[0], side);
        em_add(0, key, random_action(0), status);
        if (status != STATUS_OK || stash_count() != stash_before + 1) begin
          $error("add past a path of %0d moves: %s, stash %0d after %0d", length, status.name(),
                 stash_count(), stash_before);
          errors++;
        end
        for (int i = 0; i < length; i++) begin
          if (!bucket_holds(i % 2, chain[i], entries[i])) begin
            $error("chain of %0d: entry %0d moved on an add that took the stash", length, i);
            errors++;
          end
        end
      end
      em_add(0, key_in_buckets(chain[0], side), random_action(0), status);
      if (status != STATUS_TABLE_FULL) begin
        $error("add past a path of %0d moves with the stash full: %s", length, status.name());
        errors++;
      end
    end
    close_bundle(1);
    settle_and_check();
  endtask

  // random keys up to the admission limit: nothing may fail below 90% of the slots,
  // and the add at the limit fails
  task automatic test_fill(int t);
    status_e status;
    int unsigned target = (EM_CAPACITY[t] * 16 / 15) * 9 / 10;
    int unsigned first_failure = 0;
    int unsigned added = 0;
    while (committed[t].num() < EM_CAPACITY[t]) begin
      open_bundle();
      for (int i = 0; i < 200 && model_state == MODEL_OPEN; i++) begin
        em_add(t, random_key(t), random_action(t), status);
        if (status == STATUS_OK) added++;
        else if (first_failure == 0) first_failure = model_occupancy(t);
      end
      close_bundle(1);
      settle_and_check();
      if (first_failure != 0) break;
    end
    $display("fill table %0d: first failure at occupancy %0d (target %0d), stash peak %0d",
             EM_TABLE_ID[t], first_failure, target, max_stash_used);
    if (first_failure != 0 && first_failure < target) begin
      $error("table %0d: add failed at occupancy %0d, below %0d", EM_TABLE_ID[t], first_failure,
             target);
      errors++;
    end

    // delete about a third
    open_bundle();
    begin
      key_t keys[$];
      action_t snapshot[key_t] = committed[t];
      foreach (snapshot[key]) if ($urandom_range(2) == 0) keys.push_back(key);
      foreach (keys[i])
      if (model_state == MODEL_OPEN && i < LOG_DEPTH) em_delete(t, keys[i], status);
    end
    close_bundle(1);
    settle_and_check();
  endtask

  task automatic test_random(int unsigned operations);
    status_e status;
    int unsigned done = 0;
    while (done < operations) begin
      open_bundle();
      repeat ($urandom_range(
          40, 1
      )) begin
        int   t = $urandom_range(EM_TABLES - 1);
        int   choice = $urandom_range(99);
        key_t key;
        if (pool[t].size() > 0 && $urandom_range(2) > 0)
          key = pool[t][$urandom_range(pool[t].size()-1)];
        else key = random_key(t);
        if (choice < 50) em_add(t, key, random_action(t), status);
        else if (choice < 90) em_delete(t, key, status);
        else if (choice < 95) miss_policy($urandom_range(5), 0, 0, STATUS_OK);
        else bad_command(header_command(OP_EM_DELETE, 3, '0));
        done++;
        if (model_state != MODEL_OPEN) break;
      end
      close_bundle($urandom_range(3) > 0);
      if ($urandom_range(3) == 0) settle_and_check();
    end
    settle_and_check();
  endtask

  // masked keys of the low sixteen key bits that share one bucket of an acl
  // memory, from the null space of its hash
  function automatic void acl_same_bucket_keys(int memory, int unsigned count,
                                               ref acl_key_t keys[$]);
    localparam int unsigned W = 16;
    logic [ACL_BUCKET_W-1:0] image[W];
    logic [ACL_BUCKET_W-1:0] basis_value[$];
    logic [W-1:0] basis_combination[$];
    int basis_pivot[$];
    logic [W-1:0] kernel[$];
    logic [ACL_BUCKET_W-1:0] zero_image = acl_model_bucket(memory, '0);
    for (int i = 0; i < W; i++) begin
      acl_key_t unit = '0;
      unit[i]  = 1'b1;
      image[i] = acl_model_bucket(memory, unit) ^ zero_image;
    end
    for (int i = 0; i < W; i++) begin
      logic [ACL_BUCKET_W-1:0] value = image[i];
      logic [W-1:0] combination = W'(1) << i;
      foreach (basis_value[j]) begin
        if (value[basis_pivot[j]]) begin
          value = value ^ basis_value[j];
          combination = combination ^ basis_combination[j];
        end
      end
      if (value == '0) begin
        kernel.push_back(combination);
      end else begin
        int pivot = 0;
        for (int p = 0; p < ACL_BUCKET_W; p++) if (value[p]) pivot = p;
        basis_value.push_back(value);
        basis_combination.push_back(combination);
        basis_pivot.push_back(pivot);
      end
    end
    keys.delete();
    for (int n = 1; n <= count; n++) begin
      acl_key_t key = '0;
      for (int k = 0; k < kernel.size(); k++) begin
        if (n & (1 << k)) key[W-1:0] = key[W-1:0] ^ kernel[k];
      end
      keys.push_back(key);
    end
  endfunction

  function automatic acl_key_t acl_pool_key(int a, output int mask);
    rule_key_t rule_key = acl_pool[a][$urandom_range(acl_pool[a].size()-1)];
    mask = rule_key[ACL_KEY_W+:ACL_MASK_INDEX_W];
    return rule_key[ACL_KEY_W-1:0] | (acl_random_key() & ~acl_mask_model[a][mask]);
  endfunction

  // a rule of the bundle's new set, with other unmasked bits
  function automatic acl_key_t new_set_rule(int a, output int mask);
    rule_value_t snapshot[rule_key_t] = acl_new[a];
    int n = $urandom_range(snapshot.num() - 1);
    int i = 0;
    mask = 0;
    foreach (snapshot[rule_key]) begin
      if (i == n) begin
        mask = rule_key[ACL_KEY_W+:ACL_MASK_INDEX_W];
        return rule_key[ACL_KEY_W-1:0] | (acl_random_key() & ~acl_mask_model[a][mask]);
      end
      i++;
    end
    return '0;
  endfunction

  function automatic acl_key_t committed_rule(int a, int n, output int mask);
    rule_value_t snapshot[rule_key_t] = acl_committed[a];
    int i = 0;
    mask = 0;
    foreach (snapshot[rule_key]) begin
      if (i == n) begin
        mask = rule_key[ACL_KEY_W+:ACL_MASK_INDEX_W];
        return rule_key[ACL_KEY_W-1:0] | (acl_random_key() & ~acl_mask_model[a][mask]);
      end
      i++;
    end
    return '0;
  endfunction

  task automatic test_acl();
    status_e status;
    command_t command;
    acl_key_t keys[$];
    acl_key_t key;
    rule_value_t value;
    int mask;

    // layout with no bundle open: masks, then memories for them
    key_select(5, 0, 8, 64'h0706050403020100, select_expected(5));
    acl_mask(0, 0, acl_byte_mask(0, 13));
    acl_mask(0, 1, acl_byte_mask(0, 4));
    acl_mask(0, 2, acl_byte_mask(0, 2));
    acl_mask(0, 4, acl_byte_mask(20, 20));
    acl_mask(0, 6, acl_byte_mask(0, 2));
    acl_mask(1, 0, acl_byte_mask(0, 40));
    acl_mask(1, 3, acl_byte_mask(8, 4));
    for (int j = 0; j < 3; j++) acl_owner(0, j, 0);
    for (int j = 3; j < 5; j++) acl_owner(0, j, 1);
    acl_owner(0, 5, 2);
    acl_owner(0, 6, 6);
    acl_owner(0, 7, 4);
    acl_owner(0, 8, 4);
    acl_owner(1, 0, 0);
    acl_owner(1, 1, 0);
    acl_owner(1, 2, 3);
    acl_owner(1, 3, 3);
    acl_owner(1, 15, -1);

    // table operations outside a bundle
    acl_add(0, 0, acl_random_key(), acl_random_value(0), status);
    acl_delete(1, 0, acl_random_key(), status);

    // bad commands, outside and then inside a bundle
    command = acl_add_command(0, 0, acl_random_key(), acl_random_value(0));
    command.header.table_id = 3'd0;
    bad_command(command);
    command = acl_add_command(1, 0, acl_random_key(), acl_random_value(1));
    command.payload[0][22:20] = 3'd5;
    bad_command(command);
    command.payload[0][22:20] = 3'd6;
    bad_command(command);
    command = acl_delete_command(0, 1, acl_random_key());
    command.header.table_id = 3'd3;
    bad_command(command);
    command = acl_mask_command(0, 1, '1);
    command.header.table_id = 3'd2;
    bad_command(command);
    command = acl_owner_command(1, 4, 1);
    command.header.table_id = 3'd6;
    bad_command(command);
    command = acl_add_command(0, 0, acl_random_key(), acl_random_value(0));
    command.framing_error = 1'b1;
    bad_command(command);
    open_bundle();
    acl_add(0, 0, acl_random_key(), acl_random_value(0), status);
    command = acl_owner_command(0, 9, 1);
    command.header.table_id = 3'd4;
    bad_command(command);
    model_state = MODEL_FAILED;
    acl_add(0, 0, acl_random_key(), acl_random_value(0), status);
    acl_mask(0, 3, '1);
    close_bundle(1);
    settle_and_check();

    // adds under several masks of both tables, commit
    open_bundle();
    for (int i = 0; i < 24; i++) acl_add(0, i % 3, acl_random_key(), acl_random_value(0), status);
    for (int i = 0; i < 16; i++) begin
      acl_add(1, (i % 2) * 3, acl_random_key(), acl_random_value(1), status);
    end
    acl_add(0, 4, acl_random_key(), acl_random_value(0), status);
    close_bundle(1);
    settle_and_check();

    // layout refused inside a bundle, which goes on
    open_bundle();
    acl_mask(0, 5, '1);
    acl_owner(1, 9, 3);
    key_select(1, 0, 1, '0, select_expected(1));
    acl_add(1, 3, acl_random_key(), acl_random_value(1), status);
    // delete of a pending add, delete and re-add of a committed rule
    key = acl_random_key();
    acl_add(0, 1, key, acl_random_value(0), status);
    acl_delete(0, 1, key, status);
    key = committed_rule(0, 3, mask);
    acl_delete(0, mask, key, status);
    acl_add(0, mask, key, acl_random_value(0), status);
    key = committed_rule(1, 2, mask);
    acl_delete(1, mask, key, status);
    close_bundle(1);
    settle_and_check();

    // layout refused while rules are held
    acl_mask(0, 0, acl_byte_mask(1, 12));
    acl_owner(0, 0, 1);
    begin
      // the memory of mask 4 without its rule, busy because of the mask
      int empty = acl_memory_fill_model[0][7] == 0 ? 7 : 8;
      acl_owner(0, empty, -1);
    end
    acl_owner(0, 9, 4);
    key_select(1, 0, 1, '0, select_expected(1));

    // abort of adds and deletes
    open_bundle();
    repeat (6) acl_add(0, $urandom_range(2), acl_random_key(), acl_random_value(0), status);
    key = committed_rule(0, 0, mask);
    acl_delete(0, mask, key, status);
    key = committed_rule(1, 0, mask);
    acl_delete(1, mask, key, status);
    close_bundle(0);
    settle_and_check();

    // duplicate: the same masked key with other unmasked bits
    open_bundle();
    acl_add(1, 0, acl_random_key(), acl_random_value(1), status);
    key = committed_rule(0, 1, mask);
    acl_add(0, mask, key ^ ~acl_mask_model[0][mask], acl_random_value(0), status);
    if (status != STATUS_DUPLICATE) begin
      $error("add of a present rule: %s", status.name());
      errors++;
    end
    acl_add(0, mask, acl_random_key(), acl_random_value(0), status);
    acl_owner(0, 10, 1);
    close_bundle(1);
    settle_and_check();

    // not found
    open_bundle();
    acl_add(0, 0, acl_random_key(), acl_random_value(0), status);
    acl_delete(1, 3, acl_random_key(), status);
    if (status != STATUS_NOT_FOUND) begin
      $error("delete of an absent rule: %s", status.name());
      errors++;
    end
    close_bundle(0);
    settle_and_check();

    // layout commands wait for the sweep: emptying mask 4 and table 5 makes
    // them legal once the sweep has run
    open_bundle();
    begin
      rule_value_t snapshot[rule_key_t] = acl_committed[0];
      foreach (snapshot[rule_key]) begin
        if (rule_key[ACL_KEY_W+:ACL_MASK_INDEX_W] == 3'd4) begin
          acl_delete(0, 4, rule_key[ACL_KEY_W-1:0], status);
        end
      end
      snapshot = acl_committed[1];
      foreach (snapshot[rule_key]) begin
        acl_delete(1, rule_key[ACL_KEY_W+:ACL_MASK_INDEX_W], rule_key[ACL_KEY_W-1:0], status);
      end
    end
    close_bundle(1);
    if (bundle_upd_state == BUNDLE_IDLE) begin
      $error("no walk after the commit");
      errors++;
    end
    acl_mask(0, 4, acl_byte_mask(0, 40));
    key_select(5, 0, 2, 64'h4140, select_expected(5));
    acl_owner(1, 2, -1);
    settle_and_check();

    // table full: mask 6 owns only memory 6, so keys of one bucket fill its
    // four ways and then the sixteen stash slots
    acl_same_bucket_keys(6, 30, keys);
    foreach (keys[i]) begin
      if (acl_model_bucket(6, keys[i]) != acl_model_bucket(6, keys[0])) begin
        $error("same-bucket acl key %0d hashes elsewhere", i);
        errors++;
      end
    end
    open_bundle();
    for (int i = 0; i < 20; i++) acl_add(0, 6, keys[i], acl_random_value(0), status);
    if (upd_csr_stash_used[1] != 16) begin
      $error("acl stash holds %0d rules, expected 16", upd_csr_stash_used[1]);
      errors++;
    end
    acl_add(0, 6, keys[20], acl_random_value(0), status);
    if (status != STATUS_TABLE_FULL) begin
      $error("acl add past a full stash: %s", status.name());
      errors++;
    end
    close_bundle(1);
    settle_and_check();

    // the same rules committed in four bundles; a delete frees its slot at the
    // sweep, so the re-add and the stash churn come in the next bundle
    for (int round = 0; round < 4; round++) begin
      open_bundle();
      for (int i = 0; i < 5; i++) acl_add(0, 6, keys[round*5+i], acl_random_value(0), status);
      close_bundle(1);
      settle_and_check();
    end
    open_bundle();
    acl_delete(0, 6, keys[1], status);
    acl_delete(0, 6, keys[12], status);
    acl_add(0, 6, keys[23], acl_random_value(0), status);
    if (status != STATUS_TABLE_FULL) begin
      $error("acl add with only pending deletes free: %s", status.name());
      errors++;
    end
    close_bundle(0);
    settle_and_check();
    open_bundle();
    acl_delete(0, 6, keys[1], status);
    acl_delete(0, 6, keys[12], status);
    close_bundle(1);
    settle_and_check();
    open_bundle();
    acl_delete(0, 6, keys[6], status);
    acl_add(0, 6, keys[6], acl_random_value(0), status);
    acl_add(0, 6, keys[21], acl_random_value(0), status);
    acl_delete(0, 6, keys[21], status);
    acl_add(0, 6, keys[22], acl_random_value(0), status);
    close_bundle(1);
    settle_and_check();

    // the log fills, and log full comes before duplicate
    open_bundle();
    for (int i = 0; i < LOG_DEPTH - 1; i++) miss_policy(i % 6, 0, 0, STATUS_OK);
    acl_add(1, 0, acl_random_key(), acl_random_value(1), status);
    key = committed_rule(0, 0, mask);
    acl_add(0, mask, key, acl_random_value(0), status);
    if (status != STATUS_LOG_FULL) begin
      $error("add of a present rule with a full log: %s", status.name());
      errors++;
    end
    close_bundle(0);
    settle_and_check();
  endtask

  // random bundles of exact-match and acl operations, with layout commands
  // between them, some issued while the sweep still runs
  task automatic test_acl_random(int unsigned operations);
    status_e status;
    int unsigned done = 0;
    acl_mask(0, 0, acl_byte_mask(0, 13));
    acl_mask(0, 1, acl_byte_mask(0, 2));
    acl_mask(0, 2, acl_byte_mask(3, 1) & {ACL_KEY_W / 8{8'h0f}});
    acl_mask(0, 3, '1);
    acl_mask(1, 0, acl_byte_mask(12, 16));
    acl_mask(1, 5, acl_byte_mask(0, 1));
    for (int j = 0; j < 4; j++) acl_owner(0, j, 0);
    acl_owner(0, 4, 1);
    acl_owner(0, 5, 1);
    acl_owner(0, 6, 2);
    acl_owner(0, 7, 3);
    acl_owner(0, 8, 3);
    // mask 5 of table 5 owns no memory, so its rules go to the stash
    for (int j = 0; j < 3; j++) acl_owner(1, j, 0);
    while (done < operations) begin
      open_bundle();
      repeat ($urandom_range(
          30, 1
      )) begin
        int a = $urandom_range(ACL_TABLES - 1);
        int choice = $urandom_range(99);
        int mask;
        acl_key_t key;
        if (choice >= 45 && choice < 70 && acl_new[a].num() > 0 && $urandom_range(9) > 1) begin
          key = new_set_rule(a, mask);
        end else if (acl_pool[a].size() > 0 && $urandom_range(4) == 0) begin
          key = acl_pool_key(a, mask);
        end else begin
          key  = acl_random_key();
          mask = (a == 0) ? $urandom_range(3) : (($urandom_range(3) == 0) ? 5 : 0);
        end
        if (choice < 45) acl_add(a, mask, key, acl_random_value(a), status);
        else if (choice < 70) acl_delete(a, mask, key, status);
        else if (choice < 82) begin
          int t = $urandom_range(EM_TABLES - 1);
          em_add(t, random_key(t), random_action(t), status);
        end else if (choice < 90) begin
          int   t = $urandom_range(EM_TABLES - 1);
          key_t em_key = random_key(t);
          if (new_set[t].num() > 0 && $urandom_range(3) > 0) begin
            action_t snapshot[key_t] = new_set[t];
            int n = $urandom_range(snapshot.num() - 1);
            foreach (snapshot[k]) begin
              if (n == 0) em_key = k;
              n--;
            end
          end
          em_delete(t, em_key, status);
        end else if (choice < 95) miss_policy($urandom_range(5), 0, 0, STATUS_OK);
        else if (choice < 97) acl_mask(a, $urandom_range(7), acl_random_key());
        else begin
          command_t command = acl_add_command(a, mask, key, acl_random_value(a));
          command.payload[0][22:20] = 3'(ACL_TABLE_ID[a]);
          bad_command(command);
        end
        done++;
        if (model_state != MODEL_OPEN) break;
      end
      close_bundle($urandom_range(3) > 0);
      // layout commands, often while the sweep runs
      repeat ($urandom_range(
          2
      )) begin
        int a = $urandom_range(ACL_TABLES - 1);
        case ($urandom_range(
            3
        ))
          0:
          acl_mask(a, $urandom_range(7), acl_byte_mask($urandom_range(39), $urandom_range(8, 1)));
          1: acl_owner(a, $urandom_range(15), (a == 1) ? $urandom_range(4) : $urandom_range(7));
          2: acl_owner(a, $urandom_range(15), -1);
          default: key_select(ACL_TABLE_ID[a], 0, 1, '0, select_expected(ACL_TABLE_ID[a]));
        endcase
      end
      if ($urandom_range(3) == 0) settle_and_check();
    end
    settle_and_check();
  endtask

  // route tests: VRFs 0 to vrf_count - 1 of both families are looked up
  task automatic route_use_roots(int unsigned vrf_count);
    route_roots.delete();
    for (int unsigned r = 0; r < 2 * vrf_count; r++) route_roots.push_back(r);
  endtask

  typedef struct {
    int unsigned vrf;
    bit family;
    int unsigned length;
    address_t prefix;
  } route_t;

  // a random route, often nested inside or around a route of the new set
  function automatic route_t route_random(int unsigned vrf_count);
    route_t route;
    action_t routes[route_key_t];
    int unsigned draw = $urandom_range(9);
    int unsigned length_max;
    route.vrf = $urandom_range(vrf_count - 1);
    route.family = $urandom_range(1);
    route.prefix = {$urandom, $urandom};
    length_max = route_length_max(route.family);
    if (draw == 0) route.length = 0;
    else if (draw < 4) route.length = LPM_STRIDE * $urandom_range(length_max / LPM_STRIDE, 1);
    else route.length = $urandom_range(length_max, 1);
    routes = route_new[route.vrf*2+route.family];
    if (routes.num() != 0 && $urandom_range(1) == 1) begin
      int pick = $urandom_range(routes.num() - 1);
      foreach (routes[key]) begin
        if (pick == 0) begin
          int unsigned length = key[LPM_ADDRESS_W+:LPM_LENGTH_W];
          if (length <= route.length) begin
            route.prefix = key[LPM_ADDRESS_W-1:0] | (route.prefix & ~prefix_mask(length));
          end else begin
            route.prefix = key[LPM_ADDRESS_W-1:0];
          end
        end
        pick--;
      end
    end
    route.prefix &= prefix_mask(route.length);
    return route;
  endfunction

  // a route of the new set, if there is one
  function automatic bit route_existing(output route_t route);
    int unsigned roots[$];
    int unsigned root;
    int pick;
    action_t routes[route_key_t];
    route = '{vrf: 0, family: 0, length: 0, prefix: '0};
    for (int unsigned r = 0; r < LPM_ROOTS; r++) if (route_new[r].num() != 0) roots.push_back(r);
    if (roots.size() == 0) return 1'b0;
    root = roots[$urandom_range(roots.size()-1)];
    routes = route_new[root];
    route.vrf = root / 2;
    route.family = root % 2;
    pick = $urandom_range(routes.num() - 1);
    foreach (routes[key]) begin
      if (pick == 0) begin
        route.length = key[LPM_ADDRESS_W+:LPM_LENGTH_W];
        route.prefix = key[LPM_ADDRESS_W-1:0];
      end
      pick--;
    end
    return 1'b1;
  endfunction

  task automatic route_delete_all();
    action_t snapshot[LPM_ROOTS][route_key_t] = route_committed;
    status_e status;
    for (int unsigned r = 0; r < LPM_ROOTS; r++) begin
      action_t routes[route_key_t] = snapshot[r];
      foreach (routes[key]) begin
        route_delete(r / 2, r % 2, key[LPM_ADDRESS_W+:LPM_LENGTH_W], key[LPM_ADDRESS_W-1:0],
                     status);
      end
    end
  endtask

  task automatic test_route();
    status_e  status;
    command_t command;
    address_t ipv4 = 64'h0a14_1e28_0000_0000;
    address_t ipv6 = 64'h2001_0db8_1234_5678;
    route_use_roots(4);

    // outside a bundle: a malformed route command is judged before the state
    key_select(ROUTE_TABLE_ID, 0, 2, 64'h4140, select_expected(ROUTE_TABLE_ID));
    route_add(1, 0, 8, ipv4, status);
    route_delete(1, 1, 64, ipv6, status);
    route_add(1, 0, 33, ipv4, status);
    route_delete(2, 1, 65, ipv6, status);
    route_add(0, 0, 127, ipv4, status);
    command = route_command(1'b1, 1, 0, 8, ipv4, route_random_action());
    command.payload[0][22:20] = 3'd3;
    bad_command(command);
    command.payload[0][22:20] = 3'd6;
    bad_command(command);
    command.payload[0][22:20] = 3'd0;
    bad_command(command);
    command = route_command(1'b0, 1, 0, 8, ipv4, '0);
    command.header.table_id = 3'd2;
    bad_command(command);
    command = route_command(1'b1, 1, 0, 8, ipv4, route_random_action());
    command.header.table_id = 3'd4;
    bad_command(command);
    command.header.table_id = 3'd3;
    command.framing_error   = 1'b1;
    bad_command(command);

    // a duplicate fails the bundle, whose routes are rolled back
    open_bundle();
    route_add(1, 0, 0, '0, status);
    route_add(1, 0, 8, ipv4, status);
    route_add(1, 0, 16, ipv4, status);
    route_add(1, 0, 24, ipv4, status);
    route_add(1, 0, 32, ipv4, status);
    route_add(1, 1, 48, ipv6, status);
    route_add(1, 1, 64, ipv6, status);
    route_add(1, 0, 24, ipv4 ^ 64'h0000_00ff_0000_0000, status);
    if (status != STATUS_DUPLICATE) begin
      $error("add of a route present in the bundle: %s", status.name());
      errors++;
    end
    route_add(2, 0, 8, ipv4, status);
    route_add(2, 0, 40, ipv4, status);
    close_bundle(1);
    settle_and_check();

    // the same routes committed, with routes of other VRFs beside them
    open_bundle();
    route_add(1, 0, 0, '0, status);
    route_add(1, 0, 8, ipv4, status);
    route_add(1, 0, 16, ipv4, status);
    route_add(1, 0, 24, ipv4, status);
    route_add(1, 0, 32, ipv4, status);
    route_add(1, 0, 21, ipv4 ^ 64'h0000_0400_0000_0000, status);
    route_add(1, 1, 0, '0, status);
    route_add(1, 1, 48, ipv6, status);
    route_add(1, 1, 64, ipv6, status);
    route_add(0, 0, 8, ipv4, status);
    route_add(3, 1, 9, ipv6, status);
    route_add(2, 0, 32, ipv4, status);
    close_bundle(1);
    settle_and_check();
    key_select(ROUTE_TABLE_ID, 0, 1, '0, select_expected(ROUTE_TABLE_ID));

    // the covering prefix and the default route removed, then aborted
    open_bundle();
    route_delete(1, 0, 16, ipv4, status);
    route_delete(1, 0, 0, '0, status);
    route_add(1, 0, 20, ipv4, status);
    close_bundle(0);
    settle_and_check();

    // and committed
    open_bundle();
    route_delete(1, 0, 16, ipv4, status);
    route_delete(1, 0, 0, '0, status);
    route_delete(1, 1, 0, '0, status);
    close_bundle(1);
    settle_and_check();

    // delete and re-add replaces a route, add then delete leaves it absent,
    // and a second delete fails the bundle
    open_bundle();
    route_delete(1, 0, 24, ipv4, status);
    route_add(1, 0, 24, ipv4, status);
    route_add(1, 0, 12, ipv4, status);
    route_delete(1, 0, 12, ipv4, status);
    route_delete(1, 0, 12, ipv4, status);
    if (status != STATUS_NOT_FOUND) begin
      $error("delete of a route absent from the bundle: %s", status.name());
      errors++;
    end
    close_bundle(0);
    settle_and_check();
    open_bundle();
    route_delete(1, 0, 24, ipv4, status);
    route_add(1, 0, 24, ipv4, status);
    route_add(1, 0, 12, ipv4, status);
    route_delete(1, 0, 12, ipv4, status);
    close_bundle(1);
    settle_and_check();

    // a full log comes before the duplicate
    open_bundle();
    for (int i = 0; i < LOG_DEPTH - 1; i++) miss_policy(i % 6, 0, 0, STATUS_OK);
    route_add(3, 0, 4, ipv4, status);
    route_add(1, 0, 24, ipv4, status);
    if (status != STATUS_LOG_FULL) begin
      $error("add of a present route with a full log: %s", status.name());
      errors++;
    end
    close_bundle(0);
    settle_and_check();

    // a malformed route command fails an open bundle, and is still refused as
    // malformed once the bundle has failed
    open_bundle();
    route_add(3, 0, 4, ipv4, status);
    route_add(3, 0, 33, ipv4, status);
    route_delete(1, 1, 48, ipv6, status);
    command = route_command(1'b1, 3, 1, 8, ipv6, route_random_action());
    command.payload[0][22:20] = 3'd2;
    bad_command(command);
    close_bundle(1);
    settle_and_check();

    // routes beside exact-match entries and a miss policy in one bundle
    open_bundle();
    em_add(0, random_key(0), random_action(0), status);
    route_add(0, 1, 64, ipv6, status);
    miss_policy(3, 1, 5, STATUS_OK);
    em_add(1, random_key(1), random_action(1), status);
    route_delete(0, 0, 8, ipv4, status);
    route_add(0, 0, 8, ipv4 ^ 64'h0100_0000_0000_0000, status);
    close_bundle(1);
    settle_and_check();

    // every route deleted: the key select waits for the sweep, then is taken
    open_bundle();
    route_delete_all();
    close_bundle(1);
    key_select(ROUTE_TABLE_ID, 0, 2, 64'h4140, select_expected(ROUTE_TABLE_ID));
    settle_and_check();
    if (route_committed_count != 0) begin
      $error("%0d routes left after deleting all", route_committed_count);
      errors++;
    end
  endtask

  // random bundles of route operations with a few exact-match operations,
  // miss policies and malformed commands, committed or aborted
  task automatic test_route_random(int unsigned operations, int unsigned vrf_count);
    status_e status;
    int unsigned done = 0;
    route_use_roots(vrf_count);
    while (done < operations) begin
      int unsigned count = $urandom_range(30, 1);
      open_bundle();
      repeat (count) begin
        int choice = $urandom_range(99);
        route_t route;
        if (choice < 55) begin
          // a nested route often repeats one of the bundle, so most repeats are drawn again
          route = route_random(vrf_count);
          for (int tries = 0; tries < 4; tries++) begin
            if (!route_new[route.vrf*2+route.family].exists(route_key(route.length, route.prefix)))
              break;
            route = route_random(vrf_count);
          end
          route_add(route.vrf, route.family, route.length, route.prefix, status);
        end else if (choice < 80) begin
          if (!route_existing(route) || $urandom_range(24) == 0) route = route_random(vrf_count);
          route_delete(route.vrf, route.family, route.length, route.prefix, status);
        end else if (choice < 82) begin
          if (route_existing(route)) begin
            route_add(route.vrf, route.family, route.length, route.prefix, status);
          end
        end else if (choice < 90) begin
          int t = $urandom_range(EM_TABLES - 1);
          em_add(t, random_key(t), random_action(t), status);
        end else if (choice < 98) begin
          miss_policy($urandom_range(5), 0, 0, STATUS_OK);
        end else begin
          int unsigned length;
          route  = route_random(vrf_count);
          length = route_length_max(route.family) + 1 + $urandom_range(40);
          route_add(route.vrf, route.family, length, route.prefix, status);
        end
        done++;
        if (model_state != MODEL_OPEN) break;
      end
      close_bundle($urandom_range(3) > 0);
      if ($urandom_range(4) == 0) begin
        key_select(ROUTE_TABLE_ID, 0, 1, '0, select_expected(ROUTE_TABLE_ID));
      end
      if ($urandom_range(2) == 0) settle_and_check();
    end
    settle_and_check();
    $display("routes: %0d committed at the end", route_committed_count);
  endtask

  function automatic bit route_cases_reached();
    status_e wanted[3] = '{STATUS_DUPLICATE, STATUS_NOT_FOUND, STATUS_BAD_COMMAND};
    if (route_lookup_hits == 0 || route_walk_writes == 0 || route_frees_checked == 0) return 1'b0;
    foreach (wanted[i]) if (!status_seen.exists(wanted[i])) return 1'b0;
    return 1'b1;
  endfunction

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "upd_protocol";
    $display("TEST STARTED %s", test_name);
    errors = 0;
    commands = 0;
    cycle = 0;
    model_state = MODEL_IDLE;
    closing = 1'b0;
    lookups_on = 1'b0;
    cmdrx_upd_valid = 1'b0;
    cmdrx_upd_command = '0;
    lookup_valid = '0;
    lookup_key = '0;
    acl_lookup_valid = '0;
    acl_lookup_key = '0;
    acl_lookup_phase = 1'b0;
    route_lookup_valid = 1'b0;
    route_lookup_key = '0;
    route_lookup_phase = 1'b0;
    acl_model_init();
    route_committed_count = 0;
    route_bundle_reset();
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    fork
      begin
        wait (upd_csr_init_done);
        lookups_on = 1'b1;
        case (test_name)
          "upd_protocol": test_protocol();
          "upd_stash": test_stash();
          "upd_path": test_path_lengths();
          "upd_fill": test_fill(0);
          "upd_fill_t2": test_fill(1);
          "upd_fill_t4": test_fill(2);
          "upd_random": begin
            ready_percent = 50;
            test_random(600);
          end
          "upd_acl": test_acl();
          "upd_acl_random": begin
            ready_percent = 50;
            test_acl_random(1000);
          end
          "upd_route": test_route();
          "upd_route_random": begin
            ready_percent = 50;
            test_route_random(1200, 4);
          end
          default: begin
            $error("unknown test %s", test_name);
            errors++;
          end
        endcase
      end
      begin
        repeat (TIMEOUT_CYCLES * 20) @(posedge clk);
        $error("time-out");
        errors++;
      end
      begin
        @stalled;
      end
    join_any
    disable fork;
    lookups_on = 1'b0;
    repeat (10) @(posedge clk);
    $display(
        "%0d commands, %0d lookups checked, %0d overwrites of moved keys, %0d walk writes, %0d table-full with full buckets and stash, stash peak %0d",
        commands, lookups_checked, moved_writes, walk_writes, justified_full, max_stash_used);
    $display(
        "acl: %0d lookups checked, %0d hits, %0d walk writes, %0d stash adds, %0d cancels, %0d layout commands behind a walk",
        acl_lookups_checked, acl_lookup_hits, acl_walk_writes, acl_stash_adds, acl_cancels,
        acl_layout_waits);
    $display("route: %0d lookups checked, %0d hits, %0d walk writes, %0d free states checked",
             route_lookups_checked, route_lookup_hits, route_walk_writes, route_frees_checked);
    foreach (status_seen[s]) $display("  %s: %0d", s.name(), status_seen[s]);
    // the route tests must also have looked up, swept and rolled back routes
    if (test_name inside {"upd_route", "upd_route_random"} && !route_cases_reached()) begin
      $error("a route case was not reached");
      errors++;
    end
    // the acl tests must also have looked up, swept and rolled back rules
    if (test_name inside {"upd_acl", "upd_acl_random"} &&
        (acl_lookup_hits == 0 || acl_walk_writes == 0 || acl_stash_adds == 0 ||
         acl_cancels == 0 || acl_layout_waits == 0)) begin
      $error("an acl case was not reached");
      errors++;
    end
    if (errors == 0 && commands > 0 && lookups_checked > 0 && acl_lookups_checked > 0)
      $display("TEST PASSED %s", test_name);
    else $display("TEST FAILED %s (%0d errors)", test_name, errors);
    $finish;
  end

endmodule
