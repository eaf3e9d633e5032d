module tb_acl;

  import dmt_pkg::*;

  localparam int unsigned ACL_TABLES = 2;
  localparam int unsigned STASH_INDEX_W = $clog2(ACL_STASH);
  localparam int unsigned OCCUPANCY_W = 16;
  localparam int unsigned RULE_W = ACL_PRIORITY_W + ACL_RULE_ID_W + ACTION_W + ACL_KEY_W;
  localparam int unsigned KEY_BYTES_ACL = ACL_KEY_W / 8;
  localparam int unsigned BASE_KEYS = 48;
  localparam int unsigned RING = 16;
  localparam longint WATCHDOG_CYCLES = 3_000_000;
  localparam int unsigned COMMAND_TIMEOUT = 1000;
  localparam int unsigned ERROR_PRINT_LIMIT = 20;
  localparam int unsigned RANDOM_BUNDLES = 300;
  localparam int unsigned CAPACITY_RULES = 4096;
  localparam int unsigned CAPACITY_BIG_MASK_RULES = 3000;
  localparam int unsigned CAPACITY_BIG_MASK_MEMORIES = 12;
  localparam table_id_t TABLE_OF[ACL_TABLES] = '{3'd1, 3'd5};

  // hash of memory j: CRC-32, all-ones start, key bit 319 first, low bucket bits kept
  localparam logic [31:0] POLYNOMIAL[ACL_MEMORIES] = '{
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

  typedef logic [ACL_KEY_W-1:0] key_t;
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
    logic [STASH_INDEX_W-1:0]      slot;
  } location_t;

  // design ports
  logic clk;
  logic rst_n;

  logic [ACL_TABLES-1:0] lookup_valid;
  logic [ACL_TABLES-1:0] lookup_parity;
  key_t [ACL_TABLES-1:0] lookup_key;
  logic flag_parity;
  logic [ACL_TABLES-1:0] acl_seq_hit;
  action_t [ACL_TABLES-1:0] acl_seq_action;
  logic [ACL_TABLES-1:0] acl_init_done;

  logic [ACL_TABLES-1:0][ACL_MEMORIES-1:0] req_valid;
  logic [ACL_TABLES-1:0][ACL_MEMORIES-1:0] req_ready;
  logic [ACL_TABLES-1:0][ACL_MEMORIES-1:0] req_write;
  logic [ACL_TABLES-1:0][ACL_MEMORIES-1:0][ACL_BUCKET_W-1:0] req_bucket;
  logic [ACL_TABLES-1:0][ACL_MEMORIES-1:0][ACL_WAYS-1:0] req_way_enable;
  acl_entry_t [ACL_TABLES-1:0][ACL_MEMORIES-1:0] req_entry;
  logic [ACL_TABLES-1:0][ACL_MEMORIES-1:0] rsp_valid;
  acl_entry_t [ACL_TABLES-1:0][ACL_MEMORIES-1:0][ACL_WAYS-1:0] rsp_entries;
  logic [ACL_TABLES-1:0] stash_write;
  logic [ACL_TABLES-1:0][STASH_INDEX_W-1:0] stash_index;
  logic [ACL_TABLES-1:0][ACL_MASK_INDEX_W-1:0] stash_mask;
  acl_entry_t [ACL_TABLES-1:0] stash_entry;
  acl_entry_t [ACL_TABLES-1:0][ACL_STASH-1:0] stash_entries;
  logic [ACL_TABLES-1:0][ACL_STASH-1:0][ACL_MASK_INDEX_W-1:0] stash_masks;
  logic [ACL_TABLES-1:0] mask_write;
  logic [ACL_TABLES-1:0][ACL_MASK_INDEX_W-1:0] mask_index;
  logic [ACL_TABLES-1:0][ACL_KEY_W-1:0] mask_value;
  logic [ACL_TABLES-1:0] owner_write;
  logic [ACL_TABLES-1:0][ACL_MEMORY_INDEX_W-1:0] owner_memory;
  acl_owner_t [ACL_TABLES-1:0] owner_value;
  logic [ACL_TABLES-1:0][ACL_MASKS-1:0][ACL_KEY_W-1:0] masks;
  acl_owner_t [ACL_TABLES-1:0][ACL_MEMORIES-1:0] owners;

  logic upd_acl_start;
  command_t upd_acl_command;
  logic upd_acl_log_full;
  logic [LOG_INDEX_W-1:0] upd_acl_log_index;
  logic acl_upd_done;
  status_e acl_upd_status;
  logic acl_upd_log_append;
  log_record_t acl_upd_log_record;
  logic acl_upd_cancel;
  logic [LOG_INDEX_W-1:0] acl_upd_cancel_index;
  logic walk_valid;
  logic walk_ready;
  walk_write_t walk_write;
  logic [ACL_TABLES-1:0][OCCUPANCY_W-1:0] occupancy;
  logic [ACL_TABLES-1:0][ACL_MASKS-1:0][OCCUPANCY_W-1:0] mask_occupancy;

  // bundle controller stand-in
  generation_t generation_q;
  generation_t flag_owner_q;
  log_record_t log_record[LOG_DEPTH];
  bit log_cancel[LOG_DEPTH];
  int unsigned log_count;

  // reference model: rule lists per table, mask and masked key
  key_t model_mask[ACL_TABLES][ACL_MASKS];
  int model_owner[ACL_TABLES][ACL_MEMORIES];
  rule_value_t rules_new[ACL_TABLES][rule_key_t];
  rule_value_t rules_old[ACL_TABLES][rule_key_t];
  location_t location_new[ACL_TABLES][rule_key_t];
  location_t location_old[ACL_TABLES][rule_key_t];
  int unsigned pending_add_record[ACL_TABLES][rule_key_t];
  rule_key_t rule_keys[ACL_TABLES][$];

  // slot occupancy, which the placement rule depends on
  bit slot_used[ACL_TABLES][ACL_MEMORIES][ACL_BUCKETS][ACL_WAYS];
  bit stash_used[ACL_TABLES][ACL_STASH];
  acl_entry_t model_stash[ACL_TABLES][ACL_STASH];
  int stash_owner[ACL_TABLES][ACL_STASH];
  int unsigned model_occupancy[ACL_TABLES];
  int unsigned model_mask_occupancy[ACL_TABLES][ACL_MASKS];

  // lookups in flight, by issue cycle
  bit ring_valid[ACL_TABLES][RING];
  key_t ring_key[ACL_TABLES][RING];
  bit ring_parity[ACL_TABLES][RING];
  bit ring_hit[ACL_TABLES][RING];
  action_t ring_action[ACL_TABLES][RING];
  bit ring_in_stash[ACL_TABLES][RING];
  int ring_candidates[ACL_TABLES][RING];

  // stimulus
  key_t base_key[BASE_KEYS];
  bit lookup_enable;
  int unsigned lookup_percent;
  bit capacity_phase;

  longint cycle;
  bit run_random;
  bit run_capacity;
  int unsigned error_count;
  string test_name;
  int unsigned seed;

  // coverage of the run
  int unsigned count_lookups;
  int unsigned count_hits;
  int unsigned count_multi_mask;
  int unsigned count_priority_tie;
  int unsigned count_mask_tie;
  int unsigned count_stash_hit;
  int unsigned count_old_set_differs;
  int unsigned count_status[status_e];
  int unsigned count_cancel;
  int unsigned count_commits;
  int unsigned count_rollbacks;
  int unsigned count_walk_writes;
  int unsigned count_stash_records;
  int unsigned count_capacity_failures;
  int unsigned count_owner_busy_by_memory;
  int unsigned count_owner_busy_by_mask;
  int unsigned count_layout_ok;

  // units under test
  for (genvar a = 0; a < ACL_TABLES; a++) begin : g_engine
    dmt_acl_engine u_engine (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .seq_acl_lookup_valid  (lookup_valid[a]),
        .seq_acl_gen_parity    (lookup_parity[a]),
        .kb_acl_key            (lookup_key[a]),
        .bundle_acl_flag_parity(flag_parity),
        .acl_seq_hit           (acl_seq_hit[a]),
        .acl_seq_action        (acl_seq_action[a]),
        .upd_acl_req_valid     (req_valid[a]),
        .acl_upd_req_ready     (req_ready[a]),
        .upd_acl_req_write     (req_write[a]),
        .upd_acl_req_bucket    (req_bucket[a]),
        .upd_acl_req_way_enable(req_way_enable[a]),
        .upd_acl_req_entry     (req_entry[a]),
        .acl_upd_rsp_valid     (rsp_valid[a]),
        .acl_upd_rsp_entries   (rsp_entries[a]),
        .upd_acl_stash_write   (stash_write[a]),
        .upd_acl_stash_index   (stash_index[a]),
        .upd_acl_stash_mask    (stash_mask[a]),
        .upd_acl_stash_entry   (stash_entry[a]),
        .acl_upd_stash         (stash_entries[a]),
        .acl_upd_stash_mask    (stash_masks[a]),
        .upd_acl_mask_write    (mask_write[a]),
        .upd_acl_mask_index    (mask_index[a]),
        .upd_acl_mask_value    (mask_value[a]),
        .upd_acl_owner_write   (owner_write[a]),
        .upd_acl_owner_memory  (owner_memory[a]),
        .upd_acl_owner         (owner_value[a]),
        .acl_upd_masks         (masks[a]),
        .acl_upd_owners        (owners[a]),
        .acl_init_done         (acl_init_done[a])
    );
  end

  dmt_acl_update u_update (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .upd_acl_start         (upd_acl_start),
      .upd_acl_command       (upd_acl_command),
      .upd_acl_log_full      (upd_acl_log_full),
      .upd_acl_log_index     (upd_acl_log_index),
      .acl_upd_done          (acl_upd_done),
      .acl_upd_status        (acl_upd_status),
      .acl_upd_log_append    (acl_upd_log_append),
      .acl_upd_log_record    (acl_upd_log_record),
      .acl_upd_cancel        (acl_upd_cancel),
      .acl_upd_cancel_index  (acl_upd_cancel_index),
      .upd_acl_walk_valid    (walk_valid),
      .acl_upd_walk_ready    (walk_ready),
      .upd_acl_walk_write    (walk_write),
      .upd_acl_req_valid     (req_valid),
      .acl_upd_req_ready     (req_ready),
      .upd_acl_req_write     (req_write),
      .upd_acl_req_bucket    (req_bucket),
      .upd_acl_req_way_enable(req_way_enable),
      .upd_acl_req_entry     (req_entry),
      .acl_upd_rsp_valid     (rsp_valid),
      .acl_upd_rsp_entries   (rsp_entries),
      .upd_acl_stash_write   (stash_write),
      .upd_acl_stash_index   (stash_index),
      .upd_acl_stash_mask    (stash_mask),
      .upd_acl_stash_entry   (stash_entry),
      .acl_upd_stash         (stash_entries),
      .acl_upd_stash_mask    (stash_masks),
      .upd_acl_mask_write    (mask_write),
      .upd_acl_mask_index    (mask_index),
      .upd_acl_mask_value    (mask_value),
      .upd_acl_owner_write   (owner_write),
      .upd_acl_owner_memory  (owner_memory),
      .upd_acl_owner         (owner_value),
      .acl_upd_masks         (masks),
      .acl_upd_owners        (owners),
      .acl_upd_occupancy     (occupancy),
      .acl_upd_mask_occupancy(mask_occupancy)
  );

  assign flag_parity = flag_owner_q[0];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic void fail(string message);
    error_count++;
    if (error_count <= ERROR_PRINT_LIMIT) begin
      $error("cycle %0d: %s", cycle, message);
    end
  endfunction

  // model hash, written from the definition of the bucket index
  function automatic logic [ACL_BUCKET_W-1:0] model_bucket(int unsigned memory, key_t key);
    logic [31:0] crc;
    logic        feedback;
    crc = '1;
    for (int i = ACL_KEY_W - 1; i >= 0; i--) begin
      feedback = crc[31] ^ key[i];
      crc = {crc[30:0], 1'b0};
      if (feedback) begin
        crc = crc ^ POLYNOMIAL[memory];
      end
    end
    return crc[ACL_BUCKET_W-1:0];
  endfunction

  function automatic key_t random_key();
    key_t key;
    for (int w = 0; w < ACL_KEY_W / 32; w++) begin
      key[32*w+:32] = $urandom;
    end
    return key;
  endfunction

  function automatic key_t byte_mask(int unsigned first, int unsigned count);
    key_t mask;
    mask = '0;
    for (int unsigned b = first; b < first + count && b < KEY_BYTES_ACL; b++) begin
      mask[8*b+:8] = 8'hff;
    end
    return mask;
  endfunction

  function automatic rule_key_t make_rule_key(int unsigned a, int unsigned mask, key_t key);
    return {ACL_MASK_INDEX_W'(mask), key & model_mask[a][mask]};
  endfunction

  // preference of the matching rule: priority, then rule id, then mask
  function automatic bit preferred(rule_value_t value, int unsigned mask, rule_value_t other,
                                   int unsigned other_mask);
    if (value.priority_value != other.priority_value) begin
      return value.priority_value > other.priority_value;
    end
    if (value.rule_id != other.rule_id) begin
      return value.rule_id < other.rule_id;
    end
    return mask < other_mask;
  endfunction

  // the answer for a key from the rule list it sees
  function automatic void expected_result(int unsigned a, key_t key, bit use_new, bit observed,
                                          output bit hit, output action_t action,
                                          output bit in_stash, output int candidates);
    rule_value_t best;
    int          best_mask;
    rule_value_t value;
    rule_key_t   rule_key;
    bit          found;
    hit        = 1'b0;
    action     = '0;
    in_stash   = 1'b0;
    candidates = 0;
    best_mask  = -1;
    best       = '0;
    for (int m = 0; m < ACL_MASKS; m++) begin
      rule_key = make_rule_key(a, m, key);
      found    = 1'b0;
      if (use_new && rules_new[a].exists(rule_key)) begin
        value = rules_new[a][rule_key];
        found = 1'b1;
      end else if (!use_new && rules_old[a].exists(rule_key)) begin
        value = rules_old[a][rule_key];
        found = 1'b1;
      end
      if (found) begin
        candidates++;
        if (observed && best_mask >= 0 && value.priority_value == best.priority_value) begin
          if (value.rule_id == best.rule_id) begin
            count_mask_tie++;
          end else begin
            count_priority_tie++;
          end
        end
        if (best_mask < 0 || preferred(value, m, best, best_mask)) begin
          best = value;
          best_mask = m;
          in_stash  = use_new ? location_new[a][rule_key].in_stash :
              location_old[a][rule_key].in_stash;
        end
      end
    end
    if (best_mask >= 0) begin
      hit    = 1'b1;
      action = best.action;
    end
  endfunction

  // slot bookkeeping
  function automatic int slot_mask(int unsigned a, location_t location);
    return location.in_stash ? stash_owner[a][location.slot] : model_owner[a][location.memory];
  endfunction

  function automatic void fill_slot(int unsigned a, location_t location, int unsigned mask);
    if (location.in_stash) begin
      stash_used[a][location.slot]  = 1'b1;
      stash_owner[a][location.slot] = mask;
    end else begin
      slot_used[a][location.memory][location.bucket][location.way] = 1'b1;
    end
    model_occupancy[a]++;
    model_mask_occupancy[a][mask]++;
  endfunction

  function automatic void free_slot(int unsigned a, location_t location);
    int mask;
    mask = slot_mask(a, location);
    if (location.in_stash) begin
      stash_used[a][location.slot] = 1'b0;
    end else begin
      slot_used[a][location.memory][location.bucket][location.way] = 1'b0;
    end
    model_occupancy[a]--;
    model_mask_occupancy[a][mask]--;
  endfunction

  function automatic int unsigned memory_fill(int unsigned a, int unsigned memory);
    int unsigned count;
    count = 0;
    for (int b = 0; b < ACL_BUCKETS; b++) begin
      for (int w = 0; w < ACL_WAYS; w++) begin
        count += slot_used[a][memory][b][w];
      end
    end
    return count;
  endfunction

  function automatic acl_entry_t stash_word(entry_flags_t flags, int unsigned log_index,
                                            key_t masked_key, rule_value_t value);
    acl_entry_t entry;
    entry.flags          = flags;
    entry.log_index      = LOG_INDEX_W'(log_index);
    entry.priority_value = value.priority_value;
    entry.rule_id        = value.rule_id;
    entry.action         = value.action;
    entry.key            = masked_key;
    return entry;
  endfunction

  // the stash is exported whole, so its words are compared with the model
  function automatic void check_stash(string where);
    for (int a = 0; a < ACL_TABLES; a++) begin
      for (int i = 0; i < ACL_STASH; i++) begin
        if (stash_entries[a][i] !== model_stash[a][i]) begin
          fail($sformatf(
               "%s: table %0d stash %0d holds %h, expected %h",
               where,
               TABLE_OF[a],
               i,
               stash_entries[a][i],
               model_stash[a][i]
               ));
        end else if (stash_used[a][i] && stash_masks[a][i] != ACL_MASK_INDEX_W'(stash_owner[a][i])) begin
          fail($sformatf(
               "%s: table %0d stash %0d mask %0d, expected %0d",
               where,
               TABLE_OF[a],
               i,
               stash_masks[a][i],
               stash_owner[a][i]
               ));
        end
      end
    end
  endfunction

  // placement: the candidate bucket with the most free ways among the mask's
  // memories, lowest memory and lowest way first, then the lowest free stash slot
  function automatic bit place(int unsigned a, int unsigned mask, key_t masked_key,
                               output location_t location);
    int                      best_free;
    int                      free;
    logic [ACL_BUCKET_W-1:0] bucket;
    location  = '0;
    best_free = 0;
    for (int j = 0; j < ACL_MEMORIES; j++) begin
      if (model_owner[a][j] == int'(mask)) begin
        bucket = model_bucket(j, masked_key);
        free   = 0;
        for (int w = 0; w < ACL_WAYS; w++) begin
          free += !slot_used[a][j][bucket][w];
        end
        if (free > best_free) begin
          best_free       = free;
          location.memory = ACL_MEMORY_INDEX_W'(j);
          location.bucket = bucket;
          for (int w = ACL_WAYS - 1; w >= 0; w--) begin
            if (!slot_used[a][j][bucket][w]) begin
              location.way = 2'(w);
            end
          end
        end
      end
    end
    if (best_free > 0) begin
      return 1'b1;
    end
    for (int i = 0; i < ACL_STASH; i++) begin
      if (!stash_used[a][i]) begin
        location.in_stash = 1'b1;
        location.slot     = STASH_INDEX_W'(i);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic log_record_t rule_record(int unsigned a, bit is_delete, location_t location,
                                              int unsigned mask, key_t masked_key,
                                              rule_value_t value);
    log_record_t record;
    record           = '0;
    record.kind      = RECORD_ACL;
    record.is_delete = is_delete;
    record.em_table  = 2'(a);
    record.in_stash  = location.in_stash;
    if (location.in_stash) begin
      record.bucket = EM_BUCKET_W_MAX'(mask);
      record.slot   = location.slot;
    end else begin
      record.bucket = {location.memory, location.bucket};
      record.slot   = EM_STASH_INDEX_W'(location.way);
    end
    record.entry[RULE_W-1:0] = {value.priority_value, value.rule_id, value.action, masked_key};
    return record;
  endfunction

  function automatic location_t record_location(log_record_t record);
    location_t location;
    location          = '0;
    location.in_stash = record.in_stash;
    location.memory   = record.bucket[ACL_BUCKET_W+:ACL_MEMORY_INDEX_W];
    location.bucket   = record.bucket[ACL_BUCKET_W-1:0];
    location.way      = record.slot[1:0];
    location.slot     = record.slot;
    return location;
  endfunction

  // commands
  function automatic command_t new_command(logic [7:0] opcode, int unsigned a,
                                           logic [31:0] argument, int unsigned beats);
    command_t command;
    command                 = '0;
    command.header.opcode   = opcode;
    command.header.table_id = TABLE_OF[a];
    command.header.tag      = 16'($urandom);
    command.header.argument = argument;
    command.header.reserved = 5'($urandom);
    command.beat_count      = CMD_BEAT_COUNT_W'(beats);
    return command;
  endfunction

  function automatic command_t add_command(int unsigned a, int unsigned mask, key_t key,
                                           rule_value_t value);
    command_t command;
    command = new_command(
        OP_ACL_ADD,
        a,
        {
          value.priority_value, value.rule_id, 1'($urandom), ACL_MASK_INDEX_W'(mask)
        },
        8
    );
    command.payload[0] = {41'($urandom), value.action.goto_table, value.action.action_ptr};
    command.payload[1] = {value.action.meta_mask, value.action.meta_value};
    for (int k = 0; k < ACL_KEY_W / AXIS_W; k++) begin
      command.payload[2+k] = key[AXIS_W*k+:AXIS_W];
    end
    return command;
  endfunction

  function automatic command_t delete_command(int unsigned a, int unsigned mask, key_t key);
    command_t command;
    command = new_command(OP_ACL_DELETE, a, ($urandom & ~32'h7) | mask, 6);
    for (int k = 0; k < ACL_KEY_W / AXIS_W; k++) begin
      command.payload[k] = key[AXIS_W*k+:AXIS_W];
    end
    return command;
  endfunction

  function automatic table_id_t legal_goto(int unsigned a);
    int unsigned first;
    int unsigned pick;
    first = TABLE_OF[a] + 1;
    pick  = $urandom_range(TABLE_COUNT - first);
    return (first + pick >= TABLE_COUNT) ? TABLE_END : TABLE_ID_W'(first + pick);
  endfunction

  function automatic rule_value_t random_value(int unsigned a);
    rule_value_t value;
    case ($urandom_range(
        5
    ))
      0, 1, 2: value.priority_value = ACL_PRIORITY_W'($urandom_range(1));
      3:       value.priority_value = '1;
      default: value.priority_value = ACL_PRIORITY_W'($urandom);
    endcase
    case ($urandom_range(
        3
    ))
      0, 1:    value.rule_id = ACL_RULE_ID_W'($urandom_range(1));
      default: value.rule_id = ACL_RULE_ID_W'($urandom);
    endcase
    value.action.goto_table = legal_goto(a);
    value.action.meta_value = $urandom;
    value.action.meta_mask  = $urandom;
    value.action.action_ptr = ACTION_PTR_W'($urandom);
    return value;
  endfunction

  // one command through the start and done handshake, with the log kept here
  task automatic run_command(command_t command, output status_e status, output bit appended,
                             output log_record_t record, output bit cancel,
                             output int unsigned cancel_index);
    int unsigned waited;
    upd_acl_start     <= 1'b1;
    upd_acl_command   <= command;
    upd_acl_log_full  <= log_count >= LOG_DEPTH;
    upd_acl_log_index <= LOG_INDEX_W'(log_count);
    @(posedge clk);
    upd_acl_start <= 1'b0;
    waited = 0;
    forever begin
      @(posedge clk);
      if (acl_upd_done) begin
        break;
      end
      waited++;
      if (waited > COMMAND_TIMEOUT) begin
        fail($sformatf("no done for opcode %h", command.header.opcode));
        break;
      end
    end
    status       = acl_upd_status;
    appended     = acl_upd_log_append;
    record       = acl_upd_log_record;
    cancel       = acl_upd_cancel;
    cancel_index = acl_upd_cancel_index;
    count_status[status]++;
    if (appended) begin
      if (log_count >= LOG_DEPTH) begin
        fail("record appended to a full log");
      end else begin
        log_record[log_count] = record;
        log_cancel[log_count] = 1'b0;
        log_count++;
      end
    end
    if (cancel) begin
      count_cancel++;
      if (cancel_index >= log_count || log_record[cancel_index].kind != RECORD_ACL ||
          log_record[cancel_index].is_delete) begin
        fail($sformatf("cancel of record %0d, which is no rule add", cancel_index));
      end else begin
        log_cancel[cancel_index] = 1'b1;
      end
    end
    // A stash write reaches the engine in the cycle of the done pulse and is
    // stored at its end. An owner command is followed at once, so that the
    // next command checks the owner in the first cycle the memories show it.
    if (command.header.opcode != OP_ACL_OWNER) @(posedge clk);
  endtask

  task automatic check_outcome(string what, status_e status, status_e expected_status, bit appended,
                               bit expect_append, log_record_t record, log_record_t expected_record,
                               bit cancel, bit expect_cancel, int unsigned cancel_index,
                               int unsigned expected_cancel_index);
    if (status !== expected_status) begin
      fail($sformatf("%s: status %s, expected %s", what, status.name(), expected_status.name()));
    end
    if (appended !== expect_append) begin
      fail($sformatf("%s: log append %b, expected %b", what, appended, expect_append));
    end else if (appended && record !== expected_record) begin
      fail($sformatf("%s: record %h, expected %h", what, record, expected_record));
    end
    if (cancel !== expect_cancel) begin
      fail($sformatf("%s: cancel %b, expected %b", what, cancel, expect_cancel));
    end else if (cancel && cancel_index != expected_cancel_index) begin
      fail($sformatf("%s: cancel index %0d, expected %0d", what, cancel_index, expected_cancel_index
           ));
    end
  endtask

  // rule add, judged by the model first
  task automatic acl_add(int unsigned a, int unsigned mask, key_t key, rule_value_t value, bit bad,
                         output status_e status);
    command_t    command;
    rule_key_t   rule_key;
    key_t        masked_key;
    location_t   location;
    status_e     expected;
    log_record_t expected_record;
    log_record_t record;
    bit          appended;
    bit          cancel;
    int unsigned cancel_index;
    int unsigned record_index;
    command    = add_command(a, mask, key, value);
    rule_key   = make_rule_key(a, mask, key);
    masked_key = key & model_mask[a][mask];
    expected_record = '0;
    record_index = log_count;
    if (bad) begin
      if ($urandom_range(1) != 0) begin
        command.framing_error = 1'b1;
      end else begin
        command.payload[0][22:20] = TABLE_OF[a] - TABLE_ID_W'($urandom_range(TABLE_OF[a]));
      end
      expected = STATUS_BAD_COMMAND;
    end else if (log_count >= LOG_DEPTH) begin
      expected = STATUS_LOG_FULL;
    end else if (rules_new[a].exists(rule_key)) begin
      expected = STATUS_DUPLICATE;
    end else if (!place(a, mask, masked_key, location)) begin
      expected = STATUS_TABLE_FULL;
    end else begin
      expected        = STATUS_OK;
      expected_record = rule_record(a, 1'b0, location, mask, masked_key, value);
    end
    run_command(command, status, appended, record, cancel, cancel_index);
    check_outcome($sformatf("add t%0d m%0d", TABLE_OF[a], mask), status, expected, appended,
                  expected == STATUS_OK, record, expected_record, cancel, 1'b0, cancel_index, 0);
    if (expected == STATUS_OK) begin
      fill_slot(a, location, mask);
      rules_new[a][rule_key]          = value;
      location_new[a][rule_key]       = location;
      pending_add_record[a][rule_key] = record_index;
      rule_keys[a].push_back(rule_key);
      count_stash_records += location.in_stash;
      if (location.in_stash) begin
        model_stash[a][location.slot] =
            stash_word(FLAGS_PENDING_ADD, record_index, masked_key, value);
      end
    end
    check_stash("after add");
  endtask

  task automatic acl_delete(int unsigned a, int unsigned mask, key_t key, bit bad,
                            output status_e status);
    command_t    command;
    rule_key_t   rule_key;
    key_t        masked_key;
    location_t   location;
    status_e     expected;
    log_record_t expected_record;
    log_record_t record;
    bit          appended;
    bit          cancel;
    bit          expect_cancel;
    int unsigned cancel_index;
    int unsigned expected_cancel_index;
    int unsigned record_index;
    command               = delete_command(a, mask, key);
    rule_key              = make_rule_key(a, mask, key);
    masked_key            = key & model_mask[a][mask];
    expected_record       = '0;
    expect_cancel         = 1'b0;
    expected_cancel_index = 0;
    record_index          = log_count;
    if (bad) begin
      command.framing_error = 1'b1;
      expected              = STATUS_BAD_COMMAND;
    end else if (log_count >= LOG_DEPTH) begin
      expected = STATUS_LOG_FULL;
    end else if (!rules_new[a].exists(rule_key)) begin
      expected = STATUS_NOT_FOUND;
    end else begin
      expected = STATUS_OK;
      location = location_new[a][rule_key];
      if (pending_add_record[a].exists(rule_key)) begin
        expect_cancel         = 1'b1;
        expected_cancel_index = pending_add_record[a][rule_key];
      end else begin
        expected_record = rule_record(a, 1'b1, location, mask, masked_key, rules_new[a][rule_key]);
      end
    end
    run_command(command, status, appended, record, cancel, cancel_index);
    check_outcome($sformatf("delete t%0d m%0d", TABLE_OF[a], mask), status, expected, appended,
                  expected == STATUS_OK, record, expected_record, cancel, expect_cancel,
                  cancel_index, expected_cancel_index);
    if (expected == STATUS_OK) begin
      if (location.in_stash) begin
        model_stash[a][location.slot] = expect_cancel ? '0 :
            stash_word(FLAGS_PENDING_DELETE, record_index, masked_key, rules_new[a][rule_key]);
      end
      if (expect_cancel) begin
        free_slot(a, location);
        pending_add_record[a].delete(rule_key);
      end
      rules_new[a].delete(rule_key);
      location_new[a].delete(rule_key);
    end
    check_stash("after delete");
  endtask

  task automatic acl_mask(int unsigned a, int unsigned mask, key_t value, bit bad);
    command_t    command;
    status_e     status;
    status_e     expected;
    log_record_t record;
    bit          appended;
    bit          cancel;
    int unsigned cancel_index;
    command = new_command(OP_ACL_MASK, a, mask, 6);
    for (int k = 0; k < ACL_KEY_W / AXIS_W; k++) begin
      command.payload[k] = value[AXIS_W*k+:AXIS_W];
    end
    command.framing_error = bad;
    if (bad) begin
      expected = STATUS_BAD_COMMAND;
    end else if (model_mask_occupancy[a][mask] != 0) begin
      expected = STATUS_BUSY;
    end else begin
      expected = STATUS_OK;
    end
    run_command(command, status, appended, record, cancel, cancel_index);
    check_outcome($sformatf("mask t%0d m%0d", TABLE_OF[a], mask), status, expected, appended, 1'b0,
                  record, '0, cancel, 1'b0, cancel_index, 0);
    if (expected == STATUS_OK) begin
      model_mask[a][mask] = value;
      count_layout_ok++;
    end
  endtask

  task automatic acl_owner(int unsigned a, int unsigned memory, int mask);
    command_t    command;
    status_e     status;
    status_e     expected;
    log_record_t record;
    bit          appended;
    bit          cancel;
    int unsigned cancel_index;
    int          current;
    command = new_command(OP_ACL_OWNER, a, {24'($urandom), mask < 0, 3'(mask), 4'(memory)}, 1);
    current = model_owner[a][memory];
    if (memory_fill(a, memory) != 0) begin
      expected = STATUS_BUSY;
      count_owner_busy_by_memory++;
    end else if (current >= 0 && model_mask_occupancy[a][current] != 0) begin
      expected = STATUS_BUSY;
      count_owner_busy_by_mask++;
    end else begin
      expected = STATUS_OK;
    end
    run_command(command, status, appended, record, cancel, cancel_index);
    check_outcome($sformatf("owner t%0d mem%0d", TABLE_OF[a], memory), status, expected, appended,
                  1'b0, record, '0, cancel, 1'b0, cancel_index, 0);
    if (expected == STATUS_OK) begin
      model_owner[a][memory] = mask;
      count_layout_ok++;
    end
  endtask

  // bundle stand-in: open, commit with drain and sweep, rollback
  task automatic open_bundle();
    @(posedge clk);
    flag_owner_q <= generation_q + 1'b1;
    log_count = 0;
  endtask

  // sweep or rollback, one record per accepted write
  task automatic run_walk(bit rollback);
    walk_write_t write;
    bit          active;
    for (int unsigned i = 0; i < log_count; i++) begin
      if (log_record[i].kind != RECORD_ACL || log_cancel[i]) begin
        continue;
      end
      active         = log_record[i].is_delete == rollback;
      write          = '0;
      write.kind     = RECORD_ACL;
      write.em_table = log_record[i].em_table;
      write.in_stash = log_record[i].in_stash;
      write.bank     = log_record[i].bank;
      write.bucket   = log_record[i].bucket;
      write.slot     = log_record[i].slot;
      if (active) begin
        write.entry = log_record[i].entry;
        // the position of flags.active may carry the write's kind
        write.entry.flags.active = 1'($urandom_range(1));
      end
      repeat ($urandom_range(1)) @(posedge clk);
      walk_valid <= 1'b1;
      walk_write <= write;
      do begin
        @(posedge clk);
      end while (!walk_ready);
      walk_valid <= 1'b0;
      count_walk_writes++;
      if (!active) begin
        free_slot(log_record[i].em_table, record_location(log_record[i]));
      end
      if (log_record[i].in_stash) begin
        model_stash[log_record[i].em_table][log_record[i].slot] = '0;
        if (active) begin
          model_stash[log_record[i].em_table][log_record[i].slot][RULE_W-1:0] =
              log_record[i].entry[RULE_W-1:0];
          model_stash[log_record[i].em_table][log_record[i].slot].flags = FLAGS_ACTIVE;
        end
      end
    end
    log_count = 0;
  endtask

  // the last walk write reaches the stash three cycles after it is taken
  task automatic check_occupancy(string where);
    repeat (3) @(posedge clk);
    check_stash(where);
    for (int a = 0; a < ACL_TABLES; a++) begin
      if (occupancy[a] != OCCUPANCY_W'(model_occupancy[a])) begin
        fail($sformatf(
             "%s: table %0d occupancy %0d, expected %0d",
             where,
             TABLE_OF[a],
             occupancy[a],
             model_occupancy[a]
             ));
      end
      for (int m = 0; m < ACL_MASKS; m++) begin
        if (mask_occupancy[a][m] != OCCUPANCY_W'(model_mask_occupancy[a][m])) begin
          fail($sformatf(
               "%s: table %0d mask %0d occupancy %0d, expected %0d",
               where,
               TABLE_OF[a],
               m,
               mask_occupancy[a][m],
               model_mask_occupancy[a][m]
               ));
        end
      end
    end
  endtask

  task automatic commit_bundle();
    @(posedge clk);
    generation_q <= generation_q + 1'b1;
    // packets of the old generation leave the engine before the sweep
    repeat (DRAIN_CYCLES) @(posedge clk);
    for (int a = 0; a < ACL_TABLES; a++) begin
      rules_old[a]    = rules_new[a];
      location_old[a] = location_new[a];
      pending_add_record[a].delete();
    end
    run_walk(1'b0);
    count_commits++;
    check_occupancy("after sweep");
  endtask

  task automatic rollback_bundle();
    run_walk(1'b1);
    for (int a = 0; a < ACL_TABLES; a++) begin
      rules_new[a]    = rules_old[a];
      location_new[a] = location_old[a];
      pending_add_record[a].delete();
    end
    count_rollbacks++;
    check_occupancy("after rollback");
  endtask

  // lookups: every second cycle most of the time, keys near the rules
  function automatic key_t lookup_key_for(int unsigned a);
    key_t      key;
    rule_key_t rule_key;
    key_t      mask;
    if (capacity_phase || $urandom_range(3) == 0) begin
      if (rule_keys[a].size() != 0 && $urandom_range(7) != 0) begin
        rule_key = rule_keys[a][$urandom_range(rule_keys[a].size()-1)];
        mask     = model_mask[a][rule_key[ACL_KEY_W+:ACL_MASK_INDEX_W]];
        return rule_key[ACL_KEY_W-1:0] | (random_key() & ~mask);
      end
      return random_key();
    end
    key = base_key[$urandom_range(BASE_KEYS-1)];
    // scramble some byte groups so that only the masks that ignore them match
    if ($urandom_range(3) == 0) key[31:0] = $urandom;
    if ($urandom_range(3) == 0) key[63:32] = $urandom;
    if ($urandom_range(3) == 0) key[103:64] = 40'({$urandom, $urandom});
    if ($urandom_range(3) == 0) key[159:104] = 56'({$urandom, $urandom});
    if ($urandom_range(3) == 0) key[191:160] = $urandom;
    if ($urandom_range(2) == 0) key[319:192] = {$urandom, $urandom, $urandom, $urandom};
    return key;
  endfunction

  always @(posedge clk) begin
    for (int a = 0; a < ACL_TABLES; a++) begin
      if (!rst_n || !lookup_enable || lookup_valid[a]) begin
        lookup_valid[a] <= 1'b0;
      end else if ($urandom_range(99) < lookup_percent) begin
        lookup_valid[a]  <= 1'b1;
        lookup_key[a]    <= lookup_key_for(a);
        lookup_parity[a] <= generation_q[0];
      end
    end
  end

  // lookup monitor: sample at issue, choose the rule list with the flag
  // owner parity two cycles later, check the answer seven cycles after issue
  always @(posedge clk) begin
    int unsigned issue;
    int unsigned read;
    int unsigned answer;
    bit          use_new;
    cycle++;
    issue  = int'(cycle % RING);
    read   = int'((cycle + RING - 2) % RING);
    answer = int'((cycle + RING - ACL_LOOKUP_CYCLES) % RING);
    for (int a = 0; a < ACL_TABLES; a++) begin
      if (!rst_n) begin
        for (int s = 0; s < RING; s++) begin
          ring_valid[a][s] = 1'b0;
        end
        continue;
      end
      if (ring_valid[a][answer]) begin
        count_lookups++;
        if (acl_seq_hit[a] !== ring_hit[a][answer]) begin
          fail($sformatf(
               "table %0d key %h: hit %b, expected %b",
               TABLE_OF[a],
               ring_key[a][answer],
               acl_seq_hit[a],
               ring_hit[a][answer]
               ));
        end else if (ring_hit[a][answer] && acl_seq_action[a] !== ring_action[a][answer]) begin
          fail($sformatf(
               "table %0d key %h: action %h, expected %h",
               TABLE_OF[a],
               ring_key[a][answer],
               acl_seq_action[a],
               ring_action[a][answer]
               ));
        end
        count_hits += ring_hit[a][answer];
        count_stash_hit += ring_hit[a][answer] && ring_in_stash[a][answer];
        count_multi_mask += ring_candidates[a][answer] > 1;
      end else if (acl_seq_hit[a] !== 1'b0) begin
        fail($sformatf("table %0d: hit with no lookup", TABLE_OF[a]));
      end
      ring_valid[a][answer] = 1'b0;
      if (ring_valid[a][read]) begin
        bit      old_hit;
        action_t old_action;
        bit      old_in_stash;
        int      old_candidates;
        use_new = ring_parity[a][read] == flag_parity;
        expected_result(a, ring_key[a][read], use_new, 1'b1, ring_hit[a][read],
                        ring_action[a][read], ring_in_stash[a][read], ring_candidates[a][read]);
        expected_result(a, ring_key[a][read], !use_new, 1'b0, old_hit, old_action, old_in_stash,
                        old_candidates);
        count_old_set_differs += old_hit != ring_hit[a][read] ||
            (old_hit && old_action != ring_action[a][read]);
      end
      ring_valid[a][issue]  = lookup_valid[a] && acl_init_done[a];
      ring_key[a][issue]    = lookup_key[a];
      ring_parity[a][issue] = lookup_parity[a];
    end
    if (cycle > WATCHDOG_CYCLES) begin
      fail("watchdog expired");
      $display("TEST FAILED %s (watchdog)", test_name);
      $finish;
    end
  end

  // reset of the block and of the model
  task automatic apply_reset();
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    generation_q <= '0;
    flag_owner_q <= '0;
    log_count = 0;
    for (int a = 0; a < ACL_TABLES; a++) begin
      rules_new[a].delete();
      rules_old[a].delete();
      location_new[a].delete();
      location_old[a].delete();
      pending_add_record[a].delete();
      rule_keys[a].delete();
      model_occupancy[a] = 0;
      for (int m = 0; m < ACL_MASKS; m++) begin
        model_mask[a][m] = '0;
        model_mask_occupancy[a][m] = 0;
      end
      for (int j = 0; j < ACL_MEMORIES; j++) begin
        model_owner[a][j] = -1;
        for (int b = 0; b < ACL_BUCKETS; b++) begin
          for (int w = 0; w < ACL_WAYS; w++) begin
            slot_used[a][j][b][w] = 1'b0;
          end
        end
      end
      for (int i = 0; i < ACL_STASH; i++) begin
        stash_used[a][i]  = 1'b0;
        stash_owner[a][i] = 0;
        model_stash[a][i] = '0;
      end
    end
    rst_n <= 1'b1;
    // lookups run through the memory clear and must all miss
    do begin
      @(posedge clk);
    end while (acl_init_done != '1);
    check_occupancy("after reset");
  endtask

  // scenario: random bundles over overlapping masks
  // nested and overlapping masks, each in one of two widths; mask 7 starts
  // with the pattern of mask 2, so that equal masked keys meet under two masks
  function automatic key_t random_mask_pattern(int unsigned mask);
    bit narrow;
    narrow = 1'($urandom_range(1));
    case (mask)
      0:       return narrow ? byte_mask(0, 36) : '1;
      1:       return byte_mask(0, narrow ? 12 : 13);
      2, 7:    return byte_mask(0, narrow ? 3 : 4);
      3:       return byte_mask(4, narrow ? 3 : 4);
      4:       return byte_mask(8, narrow ? 6 : 8);
      5:       return byte_mask(0, 8) | byte_mask(20, narrow ? 2 : 4);
      default: return byte_mask(0, 16) & random_key();
    endcase
  endfunction

  task automatic random_setup();
    status_e status;
    for (int a = 0; a < ACL_TABLES; a++) begin
      for (int m = 0; m < ACL_MASKS - 1; m++) begin
        acl_mask(a, m, random_mask_pattern(m), 1'b0);
      end
      acl_mask(a, 7, model_mask[a][2], 1'b0);
      // mask 0 owns four memories, masks 1 to 6 two each, mask 7 lives in the stash
      for (int j = 0; j < ACL_MEMORIES; j++) begin
        acl_owner(a, j, j < 4 ? 0 : (j - 4) / 2 + 1);
      end
    end
  endtask

  function automatic rule_key_t pick_rule(int unsigned a, ref rule_value_t list[rule_key_t]);
    rule_key_t   rule_key;
    int unsigned pick;
    pick = $urandom_range(list.size() - 1);
    void'(list.first(rule_key));
    repeat (pick) void'(list.next(rule_key));
    return rule_key;
  endfunction

  function automatic int unsigned free_stash_slots(int unsigned a);
    int unsigned count;
    count = 0;
    for (int i = 0; i < ACL_STASH; i++) begin
      count += !stash_used[a][i];
    end
    return count;
  endfunction

  // an operation that fails on purpose, which fails the bundle
  task automatic failing_operation(int unsigned a, output status_e status);
    rule_key_t rule_key;
    case ($urandom_range(
        4
    ))
      0: begin
        if (rules_new[a].size() != 0) begin
          rule_key = pick_rule(a, rules_new[a]);
          acl_add(a, rule_key[ACL_KEY_W+:ACL_MASK_INDEX_W], rule_key[ACL_KEY_W-1:0], random_value(a
                  ), 1'b0, status);
        end else begin
          acl_delete(a, $urandom_range(ACL_MASKS - 1), random_key(), 1'b0, status);
        end
      end
      1: acl_delete(a, $urandom_range(ACL_MASKS - 1), random_key(), 1'b0, status);
      2: acl_add(a, $urandom_range(ACL_MASKS - 1), random_key(), random_value(a), 1'b1, status);
      3: acl_delete(a, $urandom_range(ACL_MASKS - 1), random_key(), 1'b1, status);
      default: begin
        // stash-only mask until the stash is full
        do begin
          acl_add(a, 7, random_key(), random_value(a), 1'b0, status);
        end while (status == STATUS_OK);
      end
    endcase
  endtask

  // one bundle; returns when it has been committed or rolled back
  task automatic random_bundle(int unsigned operations);
    status_e     status;
    int unsigned a;
    int unsigned mask;
    int          failing_at;
    key_t        key;
    rule_key_t   rule_key;
    bit          failed;
    open_bundle();
    failed     = 1'b0;
    failing_at = $urandom_range(4) == 0 ? int'($urandom_range(operations - 1)) : -1;
    for (int n = 0; n < int'(operations) && !failed; n++) begin
      a      = $urandom_range(ACL_TABLES - 1);
      status = STATUS_OK;
      if (n == failing_at) begin
        failing_operation(a, status);
      end else begin
        case ($urandom_range(
            99
        )) inside
          [0 : 59]: begin
            // a new rule near one of the base keys
            mask = $urandom_range(6);
            key  = base_key[$urandom_range(BASE_KEYS-1)] ^ (random_key() & ~model_mask[a][mask]);
            if (!rules_new[a].exists(make_rule_key(a, mask, key))) begin
              acl_add(a, mask, key, random_value(a), 1'b0, status);
            end
          end
          [60 : 79]: begin
            if (rules_new[a].size() != 0) begin
              rule_key = pick_rule(a, rules_new[a]);
              mask     = rule_key[ACL_KEY_W+:ACL_MASK_INDEX_W];
              acl_delete(a, mask, rule_key[ACL_KEY_W-1:0] | (random_key() & ~model_mask[a][mask]),
                         1'b0, status);
            end
          end
          [80 : 91]: begin
            // delete of a rule added in this bundle, or re-add of a deleted one
            if (pending_add_record[a].size() != 0 && $urandom_range(1) != 0) begin
              void'(pending_add_record[a].first(rule_key));
              acl_delete(a, rule_key[ACL_KEY_W+:ACL_MASK_INDEX_W], rule_key[ACL_KEY_W-1:0], 1'b0,
                         status);
            end else if (rules_old[a].size() != 0) begin
              rule_key = pick_rule(a, rules_old[a]);
              if (!rules_new[a].exists(rule_key)) begin
                acl_add(a, rule_key[ACL_KEY_W+:ACL_MASK_INDEX_W], rule_key[ACL_KEY_W-1:0],
                        random_value(a), 1'b0, status);
              end else begin
                acl_delete(a, rule_key[ACL_KEY_W+:ACL_MASK_INDEX_W], rule_key[ACL_KEY_W-1:0], 1'b0,
                           status);
              end
            end
          end
          default: begin
            // the stash-only mask, near a base key so that it competes
            if (free_stash_slots(a) > 2) begin
              key = base_key[$urandom_range(BASE_KEYS-1)] ^ (random_key() & ~model_mask[a][7]);
              if (!rules_new[a].exists(make_rule_key(a, 7, key))) begin
                acl_add(a, 7, key, random_value(a), 1'b0, status);
              end
            end
          end
        endcase
      end
      failed = status != STATUS_OK;
    end
    if (failed || $urandom_range(4) == 0) begin
      rollback_bundle();
    end else begin
      commit_bundle();
    end
  endtask

  // layout commands between bundles, mostly refused while masks hold rules
  task automatic random_layout();
    int unsigned a;
    int unsigned mask;
    a = $urandom_range(ACL_TABLES - 1);
    case ($urandom_range(
        3
    ))
      0: begin
        mask = $urandom_range(ACL_MASKS - 1);
        acl_mask(a, mask, random_mask_pattern(mask), $urandom_range(15) == 0);
      end
      // mask 7 keeps no memory and lives in the stash
      1, 2: acl_owner(a, $urandom_range(ACL_MEMORIES - 1), $urandom_range(ACL_MASKS - 2));
      default: acl_owner(a, $urandom_range(ACL_MEMORIES - 1), -1);
    endcase
  endtask

  // empty one mask in a committed bundle, then give it a new pattern and memories
  task automatic clear_mask(int unsigned a, int unsigned mask);
    status_e status;
    rule_key_t doomed[$];
    rule_key_t rule_key;
    open_bundle();
    if (rules_new[a].first(rule_key)) begin
      do begin
        if (rule_key[ACL_KEY_W+:ACL_MASK_INDEX_W] == ACL_MASK_INDEX_W'(mask)) begin
          doomed.push_back(rule_key);
        end
      end while (rules_new[a].next(
          rule_key
      ));
    end
    foreach (doomed[i]) begin
      acl_delete(a, mask, doomed[i][ACL_KEY_W-1:0], 1'b0, status);
    end
    commit_bundle();
    acl_mask(a, mask, random_mask_pattern(mask), 1'b0);
    for (int j = 0; j < ACL_MEMORIES; j++) begin
      if (model_owner[a][j] == int'(mask) && $urandom_range(1) != 0) begin
        acl_owner(a, j, mask % (ACL_MASKS - 2) + 1);
      end else if (model_owner[a][j] < 0) begin
        acl_owner(a, j, mask);
      end
    end
  endtask

  // a bundle of 1,024 records, then one operation too many
  task automatic log_full_case();
    status_e     status;
    key_t        key;
    int unsigned a;
    int unsigned mask   [ACL_TABLES];
    // a mask with a memory, so that a slot is always free for the add
    for (int t = 0; t < ACL_TABLES; t++) begin
      mask[t] = 0;
      for (int j = ACL_MEMORIES - 1; j >= 0; j--) begin
        if (model_owner[t][j] >= 0) begin
          mask[t] = model_owner[t][j];
        end
      end
    end
    open_bundle();
    for (int unsigned n = 0; n < LOG_DEPTH / 2; n++) begin
      a   = n % ACL_TABLES;
      key = random_key();
      acl_add(a, mask[a], key, random_value(a), 1'b0, status);
      if (status != STATUS_OK) begin
        fail($sformatf("log full case: add %0d completed with %s", n, status.name()));
      end
      acl_delete(a, mask[a], key, 1'b0, status);
    end
    acl_add(0, 2, random_key(), random_value(0), 1'b0, status);
    if (status != STATUS_LOG_FULL) begin
      fail($sformatf("operation 1,025 completed with %s", status.name()));
    end
    rollback_bundle();
  endtask

  // an owner command at once behind another on the same memory
  task automatic owner_back_to_back();
    for (int unsigned a = 0; a < ACL_TABLES; a++) begin
      for (int j = 0; j < ACL_MEMORIES; j++) begin
        if (model_owner[a][j] < 0 && memory_fill(a, j) == 0) begin
          for (int m = 0; m < ACL_MASKS - 1; m++) begin
            if (model_mask_occupancy[a][m] != 0) begin
              acl_owner(a, j, m);
              acl_owner(a, j, (m + 1) % (ACL_MASKS - 1));
              break;
            end
          end
          break;
        end
      end
    end
  endtask

  task automatic random_scenario();
    random_setup();
    lookup_enable  = 1'b1;
    lookup_percent = 90;
    for (int unsigned b = 0; b < RANDOM_BUNDLES; b++) begin
      random_bundle($urandom_range(1, 40));
      repeat ($urandom_range(3)) random_layout();
      owner_back_to_back();
      if (b % 30 == 29) begin
        clear_mask($urandom_range(ACL_TABLES - 1), $urandom_range(1, 6));
      end
    end
    log_full_case();
    repeat (40) @(posedge clk);
  endtask

  // scenario: 4,096 rules in table 1, 3,000 of them under one mask
  task automatic capacity_scenario();
    status_e     status;
    key_t        key;
    int unsigned mask;
    int unsigned count      [3];
    int unsigned total;
    int unsigned in_bundle;
    int unsigned max_fill;
    int unsigned used_stash;
    capacity_phase = 1'b1;
    acl_mask(0, 0, byte_mask(0, 13), 1'b0);
    acl_mask(0, 1, byte_mask(0, 4) | byte_mask(8, 2), 1'b0);
    acl_mask(0, 2, byte_mask(4, 4) | byte_mask(10, 2), 1'b0);
    for (int j = 0; j < ACL_MEMORIES; j++) begin
      acl_owner(0, j,
                j < CAPACITY_BIG_MASK_MEMORIES ? 0 : (j < CAPACITY_BIG_MASK_MEMORIES + 2 ? 1 : 2));
    end
    lookup_enable  = 1'b1;
    lookup_percent = 95;
    count          = '{0, 0, 0};
    total          = 0;
    in_bundle      = 0;
    open_bundle();
    while (total < CAPACITY_RULES) begin
      // masks in random order, each up to its share
      do begin
        mask = $urandom_range(2);
      end while (count[mask] >= (mask == 0 ? CAPACITY_BIG_MASK_RULES :
                                 (CAPACITY_RULES - CAPACITY_BIG_MASK_RULES) / 2));
      do begin
        key = random_key();
      end while (rules_new[0].exists(
          make_rule_key(0, mask, key)
      ));
      acl_add(0, mask, key, random_value(0), 1'b0, status);
      if (status != STATUS_OK) begin
        count_capacity_failures++;
        $display("capacity: insert %0d under mask %0d failed with %s", total, mask, status.name());
        rollback_bundle();
        break;
      end
      count[mask]++;
      total++;
      in_bundle++;
      if (in_bundle == LOG_DEPTH || total == CAPACITY_RULES) begin
        commit_bundle();
        if (total < CAPACITY_RULES) begin
          open_bundle();
        end
        in_bundle = 0;
      end
    end
    max_fill = 0;
    for (int j = 0; j < ACL_MEMORIES; j++) begin
      for (int b = 0; b < ACL_BUCKETS; b++) begin
        int unsigned fill;
        fill = 0;
        for (int w = 0; w < ACL_WAYS; w++) begin
          fill += slot_used[0][j][b][w];
        end
        max_fill = fill > max_fill ? fill : max_fill;
      end
    end
    used_stash = 0;
    for (int i = 0; i < ACL_STASH; i++) begin
      used_stash += stash_used[0][i];
    end
    $display("capacity: %0d rules placed (%0d, %0d, %0d by mask), %0d failed inserts,", total,
             count[0], count[1], count[2], count_capacity_failures);
    $display("capacity: fullest bucket %0d of %0d ways, %0d stash slots used, occupancy %0d",
             max_fill, ACL_WAYS, used_stash, occupancy[0]);
    if (count_capacity_failures != 0 || total != CAPACITY_RULES) begin
      fail("capacity: not every rule was placed");
    end
    // layout changes are refused while rules are held
    acl_mask(0, 0, '1, 1'b0);
    acl_owner(0, 0, 1);
    acl_owner(0, 12, 0);
    repeat (6000) @(posedge clk);
    capacity_phase = 1'b0;
  endtask

  function automatic bit has_word(string text, string word);
    for (int i = 0; i + word.len() <= text.len(); i++) begin
      if (text.substr(i, i + word.len() - 1) == word) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // reset while an add is in execution and lookups are in flight
  task automatic reset_in_operation();
    rule_value_t value;
    value = random_value(0);
    @(posedge clk);
    upd_acl_start   <= 1'b1;
    upd_acl_command <= add_command(0, 0, random_key(), value);
    @(posedge clk);
    upd_acl_start <= 1'b0;
    repeat ($urandom_range(1, 6)) @(posedge clk);
    apply_reset();
  endtask

  task automatic require(bit condition, string what);
    if (!condition) begin
      fail($sformatf("not exercised: %s", what));
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "acl";
    end
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    $display("TEST STARTED %s", test_name);

    // a falling edge, so that the reset acts before the first clock edge
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    cycle             = 0;
    error_count       = 0;
    lookup_enable     = 1'b0;
    lookup_percent    = 0;
    capacity_phase    = 1'b0;
    lookup_valid      = '0;
    lookup_parity     = '0;
    lookup_key        = '0;
    upd_acl_start     = 1'b0;
    upd_acl_command   = '0;
    upd_acl_log_full  = 1'b0;
    upd_acl_log_index = '0;
    walk_valid        = 1'b0;
    walk_write        = '0;
    generation_q      = '0;
    flag_owner_q      = '0;

    for (int k = 0; k < BASE_KEYS; k++) begin
      base_key[k] = random_key();
    end
    lookup_enable  = 1'b1;
    lookup_percent = 90;
    apply_reset();

    // a name with "random" or "capacity" runs that part alone, any other name both
    run_random   = !has_word(test_name, "capacity");
    run_capacity = !has_word(test_name, "random");

    if (run_random) begin
      random_scenario();
      require(count_multi_mask != 0, "several masks matching one key");
      require(count_priority_tie != 0, "equal priorities decided by rule id");
      require(count_mask_tie != 0, "equal priority and rule id decided by mask");
      require(count_stash_hit != 0, "hit in the stash");
      require(count_old_set_differs != 0, "packets that see the old rule list");
      require(count_status[STATUS_DUPLICATE] != 0, "duplicate");
      require(count_status[STATUS_NOT_FOUND] != 0, "not found");
      require(count_status[STATUS_TABLE_FULL] != 0, "table full");
      require(count_status[STATUS_BAD_COMMAND] != 0, "bad command");
      require(count_status[STATUS_LOG_FULL] != 0, "log full");
      require(count_status[STATUS_BUSY] != 0, "busy");
      require(count_owner_busy_by_memory != 0, "owner refused for a memory that holds rules");
      require(count_owner_busy_by_mask != 0, "owner refused for a mask that holds rules");
      require(count_cancel != 0, "delete of a pending add");
      require(count_stash_records != 0, "rule placed in the stash");
    end
    if (run_random && run_capacity) begin
      reset_in_operation();
    end
    if (run_capacity) begin
      capacity_scenario();
    end
    lookup_enable = 1'b0;
    repeat (20) @(posedge clk);

    $display("lookups %0d, hits %0d, several masks %0d, rule id ties %0d, mask ties %0d",
             count_lookups, count_hits, count_multi_mask, count_priority_tie, count_mask_tie);
    $display("stash hits %0d, old list differs %0d, commits %0d, rollbacks %0d, walk writes %0d",
             count_stash_hit, count_old_set_differs, count_commits, count_rollbacks,
             count_walk_writes);
    $display("cancels %0d, stash records %0d, owner busy %0d by memory and %0d by mask",
             count_cancel, count_stash_records, count_owner_busy_by_memory,
             count_owner_busy_by_mask);
    $display("layout commands done %0d, capacity failures %0d", count_layout_ok,
             count_capacity_failures);
    foreach (count_status[status]) begin
      $display("status %s: %0d", status.name(), count_status[status]);
    end
    if (error_count == 0) begin
      $display("TEST PASSED %s", test_name);
    end else begin
      $display("TEST FAILED %s (%0d errors)", test_name, error_count);
    end
    $finish;
  end

endmodule
