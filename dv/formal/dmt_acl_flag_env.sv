module dmt_acl_flag_env
  import dmt_pkg::*;
  import dmt_formal_pkg::*;
#(
    parameter int unsigned MASKS_USED = 2,
    parameter int unsigned WAYS_USED = 2,
    parameter int unsigned STASH_USED = 2,
    parameter int unsigned PRIORITY_BITS = 2,
    parameter int unsigned VALUE_W = 1,
    localparam int unsigned SLOTS = MASKS_USED * WAYS_USED + STASH_USED,
    localparam int unsigned SLOT_W = $clog2(SLOTS)
) (
    input logic clk,
    input logic rst_n,

    // choices of the environment, free in the proof and random in simulation
    input logic [              2:0] env_op,
    input logic [       SLOT_W-1:0] env_slot,
    input logic [ACL_MASK_INDEX_W-1:0] env_mask,
    input logic [PRIORITY_BITS-1:0] env_priority,
    input logic [PRIORITY_BITS-1:0] env_rule_id,
    input logic [      VALUE_W-1:0] env_value,
    input logic [              2:0] env_event,
    input logic                     env_lookup,
    input logic                     env_lookup_old
);

  localparam int unsigned BANK_SLOTS = MASKS_USED * WAYS_USED;
  localparam int unsigned STASH_INDEX_W = $clog2(ACL_STASH);
  localparam int unsigned MASK_W = ACL_MASK_INDEX_W;
  localparam int unsigned HASH_FUNCTION_BASE = 2;
  localparam int unsigned MEMORY_W = (MASKS_USED > 1) ? $clog2(MASKS_USED) : 1;

  // a rule as the properties see it
  typedef struct packed {
    entry_flags_t             flags;
    logic [MASK_W-1:0]        mask;
    logic [PRIORITY_BITS-1:0] priority_value;
    logic [PRIORITY_BITS-1:0] rule_id;
    logic [VALUE_W-1:0]       value;
  } rule_t;

  typedef struct packed {
    logic                     present;
    logic [PRIORITY_BITS-1:0] priority_value;
    logic [PRIORITY_BITS-1:0] rule_id;
    logic [VALUE_W-1:0]       value;
  } shadow_rule_t;

  // engine
  logic                                                         seq_acl_lookup_valid;
  logic                                                         acl_seq_hit;
  action_t                                                      acl_seq_action;
  logic         [ ACL_MEMORIES-1:0]                             upd_acl_req_valid;
  logic         [ ACL_MEMORIES-1:0]                             acl_upd_req_ready;
  logic         [ ACL_MEMORIES-1:0]                             upd_acl_req_write;
  logic         [ ACL_MEMORIES-1:0][     ACL_BUCKET_W-1:0]      upd_acl_req_bucket;
  logic         [ ACL_MEMORIES-1:0][         ACL_WAYS-1:0]      upd_acl_req_way_enable;
  acl_entry_t   [ ACL_MEMORIES-1:0]                             upd_acl_req_entry;
  logic         [ ACL_MEMORIES-1:0]                             acl_upd_rsp_valid;
  acl_entry_t   [ ACL_MEMORIES-1:0][         ACL_WAYS-1:0]      acl_upd_rsp_entries;
  logic                                                         upd_acl_stash_write;
  acl_entry_t                                                   upd_acl_stash_entry;
  acl_entry_t   [    ACL_STASH-1:0]                             acl_upd_stash;
  logic         [    ACL_STASH-1:0][           MASK_W-1:0]      acl_upd_stash_mask;
  logic         [    ACL_MASKS-1:0][        ACL_KEY_W-1:0]      acl_upd_masks;
  acl_owner_t   [ ACL_MEMORIES-1:0]                             acl_upd_owners;
  logic                                                         acl_init_done;

  // layout: memory m is owned by mask m, every mask value stays zero
  logic         [ $clog2(MASKS_USED+1)-1:0]                     layout_count_q;
  logic         [ $clog2(MASKS_USED+1)-1:0]                     layout_shown_q;
  logic                                                         layout_done;
  logic                                                         owner_write;
  acl_owner_t                                                   owner;

  // bucket of the zero key in every used memory, held here because the memories are cut
  logic         [   MASKS_USED-1:0][     ACL_BUCKET_W-1:0]      zero_bucket;
  rule_t        [   MASKS_USED-1:0][        WAYS_USED-1:0]      bucket_q;
  rule_t        [        SLOTS-1:0]                             slot;

  // bundle side of the environment
  phase_e                                                       phase_q;
  logic                                                         gen_parity_q;
  logic                                                         owner_parity_q;
  shadow_rule_t [              1:0][       MASKS_USED-1:0]      shadow_q;

  // writer
  writer_op_e                                                   op;
  bundle_event_e                                                bundle_event;
  rule_t                                                        target;
  rule_t                                                        write_rule;
  logic                                                         slot_in_stash;
  logic         [         MEMORY_W-1:0]                         slot_memory;
  logic         [        WAYS_USED-1:0]                         slot_way_enable;
  logic         [    STASH_INDEX_W-1:0]                         slot_stash_index;
  logic         [           MASK_W-1:0]                         slot_mask;
  logic                                                         op_legal;
  logic                                                         op_fire;
  logic                                                         op_changes_table;
  logic                                                         pending_after;
  logic                                                         event_legal;
  logic                                                         event_fire;

  // lookups and their expected results
  logic                                                         lookup_previous_q;
  logic                                                         lookup_valid;
  logic                                                         lookup_parity;
  logic                                                         lookup_accept;
  logic                                                         expect_hit;
  logic         [      VALUE_W-1:0]                             expect_value;
  logic         [ACL_LOOKUP_CYCLES:1]                           expect_valid_q;
  logic         [ACL_LOOKUP_CYCLES:1]                           expect_parity_q;
  logic         [ACL_LOOKUP_CYCLES:1]                           expect_hit_q;
  logic         [ACL_LOOKUP_CYCLES:1][      VALUE_W-1:0]        expect_value_q;
  logic         [        SLOTS-1:0]                             expect_visible;
  logic         [              4:1][        SLOTS-1:0]          expect_visible_q;
  logic                                                         compare_ok;
  logic                                                         old_in_flight;
  logic                                                         result_ok;
  logic                                                         init_seen_q;

  function automatic acl_entry_t widen(rule_t rule);
    acl_entry_t wide;
    wide                                = '0;
    wide.flags                          = rule.flags;
    wide.priority_value                 = ACL_PRIORITY_W'(rule.priority_value);
    wide.rule_id                        = ACL_RULE_ID_W'(rule.rule_id);
    wide.action.action_ptr[VALUE_W-1:0] = rule.value;
    return wide;
  endfunction

  function automatic action_t expect_action(logic [VALUE_W-1:0] value);
    action_t action;
    action                         = '0;
    action.action_ptr[VALUE_W-1:0] = value;
    return action;
  endfunction

  function automatic rule_t narrow(acl_entry_t wide, logic [MASK_W-1:0] mask);
    rule_t rule;
    rule.flags          = wide.flags;
    rule.mask           = mask;
    rule.priority_value = wide.priority_value[PRIORITY_BITS-1:0];
    rule.rule_id        = wide.rule_id[PRIORITY_BITS-1:0];
    rule.value          = wide.action.action_ptr[VALUE_W-1:0];
    return rule;
  endfunction

  // every field of a stored entry beyond the ones the environment writes is zero
  function automatic logic entry_narrow(acl_entry_t wide);
    return wide == widen(narrow(wide, '0));
  endfunction

  dmt_acl_engine u_engine (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .seq_acl_lookup_valid  (seq_acl_lookup_valid),
      .seq_acl_gen_parity    (lookup_parity),
      .kb_acl_key            ('0),
      .bundle_acl_flag_parity(owner_parity_q),
      .acl_seq_hit           (acl_seq_hit),
      .acl_seq_action        (acl_seq_action),
      .upd_acl_req_valid     (upd_acl_req_valid),
      .acl_upd_req_ready     (acl_upd_req_ready),
      .upd_acl_req_write     (upd_acl_req_write),
      .upd_acl_req_bucket    (upd_acl_req_bucket),
      .upd_acl_req_way_enable(upd_acl_req_way_enable),
      .upd_acl_req_entry     (upd_acl_req_entry),
      .acl_upd_rsp_valid     (acl_upd_rsp_valid),
      .acl_upd_rsp_entries   (acl_upd_rsp_entries),
      .upd_acl_stash_write   (upd_acl_stash_write),
      .upd_acl_stash_index   (slot_stash_index),
      .upd_acl_stash_mask    (write_rule.mask),
      .upd_acl_stash_entry   (upd_acl_stash_entry),
      .acl_upd_stash         (acl_upd_stash),
      .acl_upd_stash_mask    (acl_upd_stash_mask),
      .upd_acl_mask_write    (1'b0),
      .upd_acl_mask_index    ('0),
      .upd_acl_mask_value    ('0),
      .upd_acl_owner_write   (owner_write),
      .upd_acl_owner_memory  (ACL_MEMORY_INDEX_W'(layout_count_q)),
      .upd_acl_owner         (owner),
      .acl_upd_masks         (acl_upd_masks),
      .acl_upd_owners        (acl_upd_owners),
      .acl_init_done         (acl_init_done)
  );

  // layout, one owner write per used memory after reset
  // The control unit registers an owner write, so a memory shows its owner
  // one cycle after the count has moved past it.
  assign owner_write = 32'(layout_count_q) != MASKS_USED;
  assign owner.owned = 1'b1;
  assign owner.mask  = MASK_W'(layout_count_q);
  assign layout_done = 32'(layout_shown_q) == MASKS_USED;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      layout_count_q <= '0;
      layout_shown_q <= '0;
    end else begin
      if (owner_write) begin
        layout_count_q <= layout_count_q + 1'b1;
      end
      layout_shown_q <= layout_count_q;
    end
  end

  for (genvar memory = 0; memory < MASKS_USED; memory++) begin : g_zero_bucket
    dmt_hash #(
        .KEY_W   (ACL_KEY_W),
        .INDEX_W (ACL_BUCKET_W),
        .FUNCTION(HASH_FUNCTION_BASE + memory)
    ) u_hash (
        .hash_key  ('0),
        .hash_index(zero_bucket[memory])
    );
  end

  // slots: the used ways of each zero bucket, then the used stash entries
  always_comb begin
    for (int code = 0; code < SLOTS; code++) begin
      if (code < BANK_SLOTS) begin
        slot[code]      = bucket_q[code/WAYS_USED][code%WAYS_USED];
        slot[code].mask = MASK_W'(code / WAYS_USED);
      end else begin
        slot[code] = narrow(acl_upd_stash[code-BANK_SLOTS], acl_upd_stash_mask[code-BANK_SLOTS]);
      end
    end
  end

  assign slot_in_stash = 32'(env_slot) >= BANK_SLOTS;
  assign slot_memory = MEMORY_W'(32'(env_slot) / WAYS_USED);
  assign slot_way_enable = WAYS_USED'(1) << (32'(env_slot) % WAYS_USED);
  assign slot_stash_index = STASH_INDEX_W'(32'(env_slot) - BANK_SLOTS);
  assign slot_mask = slot_in_stash ? env_mask : MASK_W'(slot_memory);
  assign target = slot[env_slot];

  // writer step
  assign op = writer_op_e'(env_op);
  assign bundle_event = bundle_event_e'(env_event);

  always_comb begin
    op_legal   = 1'b0;
    write_rule = '0;
    case (op)
      WRITER_ADD: begin
        op_legal = phase_q == PHASE_OPEN && target.flags == FLAGS_EMPTY &&
            32'(slot_mask) < MASKS_USED && !shadow_q[owner_parity_q][slot_mask].present;
        write_rule.flags          = FLAGS_PENDING_ADD;
        write_rule.mask           = slot_mask;
        write_rule.priority_value = env_priority;
        write_rule.rule_id        = env_rule_id;
        write_rule.value          = env_value;
      end
      WRITER_DELETE: begin
        op_legal = phase_q == PHASE_OPEN &&
            (target.flags == FLAGS_ACTIVE || target.flags == FLAGS_PENDING_ADD);
        if (target.flags == FLAGS_ACTIVE) begin
          write_rule       = target;
          write_rule.flags = FLAGS_PENDING_DELETE;
        end
      end
      WRITER_WALK: begin
        op_legal = (phase_q == PHASE_SWEEP || phase_q == PHASE_ROLLBACK) &&
            flags_pending(target.flags);
        if ((target.flags == FLAGS_PENDING_ADD) == (phase_q == PHASE_SWEEP)) begin
          write_rule       = target;
          write_rule.flags = FLAGS_ACTIVE;
        end
      end
      default: begin
        op_legal = 1'b0;
      end
    endcase
    op_legal = op_legal && 32'(env_slot) < SLOTS && acl_init_done && layout_done;
    if (!slot_in_stash) begin
      write_rule.mask = MASK_W'(slot_memory);
    end
  end

  assign op_changes_table = op == WRITER_ADD || op == WRITER_DELETE;

  // memory writes wait for a cycle the lookups leave free, stash writes never wait
  always_comb begin
    upd_acl_req_valid      = '0;
    upd_acl_req_write      = '0;
    upd_acl_req_bucket     = '0;
    upd_acl_req_way_enable = '0;
    upd_acl_req_entry      = '0;
    for (int memory = 0; memory < MASKS_USED; memory++) begin
      upd_acl_req_valid[memory] = op_legal && !slot_in_stash && 32'(slot_memory) == memory;
      upd_acl_req_write[memory] = 1'b1;
      upd_acl_req_bucket[memory] = zero_bucket[memory];
      upd_acl_req_way_enable[memory] = ACL_WAYS'(slot_way_enable);
      upd_acl_req_entry[memory] = widen(write_rule);
    end
    upd_acl_stash_write = op_legal && slot_in_stash;
    upd_acl_stash_entry = widen(write_rule);
  end

  assign op_fire = op_legal && (slot_in_stash || acl_upd_req_ready[slot_memory]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bucket_q <= '0;
    end else if (op_fire && !slot_in_stash) begin
      for (int way = 0; way < WAYS_USED; way++) begin
        if (slot_way_enable[way]) begin
          bucket_q[slot_memory][way] <= write_rule;
        end
      end
    end
  end

  always_comb begin
    pending_after = 1'b0;
    for (int code = 0; code < SLOTS; code++) begin
      if (op_fire && env_slot == SLOT_W'(code)) begin
        pending_after = pending_after || flags_pending(write_rule.flags);
      end else begin
        pending_after = pending_after || flags_pending(slot[code].flags);
      end
    end
  end

  // bundle events
  always_comb begin
    case (bundle_event)
      EVENT_OPEN: begin
        event_legal = phase_q == PHASE_IDLE ||
            ((phase_q == PHASE_SWEEP || phase_q == PHASE_ROLLBACK) && !pending_after);
      end
      EVENT_COMMIT, EVENT_ABORT: begin
        event_legal = phase_q == PHASE_OPEN && !op_changes_table;
      end
      EVENT_DRAIN_END: begin
        event_legal = phase_q == PHASE_DRAIN && !old_in_flight;
      end
      EVENT_WALK_END: begin
        event_legal = (phase_q == PHASE_SWEEP || phase_q == PHASE_ROLLBACK) && !pending_after;
      end
      default: begin
        event_legal = 1'b0;
      end
    endcase
  end

  assign event_fire = event_legal && acl_init_done && layout_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q        <= PHASE_IDLE;
      gen_parity_q   <= 1'b0;
      owner_parity_q <= 1'b0;
    end else if (event_fire) begin
      case (bundle_event)
        EVENT_OPEN: begin
          phase_q        <= PHASE_OPEN;
          owner_parity_q <= !gen_parity_q;
        end
        EVENT_COMMIT: begin
          phase_q      <= PHASE_DRAIN;
          gen_parity_q <= !gen_parity_q;
        end
        EVENT_ABORT: begin
          phase_q <= PHASE_ROLLBACK;
        end
        EVENT_DRAIN_END: begin
          phase_q <= PHASE_SWEEP;
        end
        default: begin
          phase_q <= PHASE_IDLE;
        end
      endcase
    end
  end

  // rule sets by generation parity, one rule per mask at most
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q <= '0;
    end else if (event_fire && bundle_event == EVENT_OPEN) begin
      shadow_q[!gen_parity_q] <= shadow_q[gen_parity_q];
    end else if (op_fire && op == WRITER_ADD) begin
      shadow_q[owner_parity_q][slot_mask].present        <= 1'b1;
      shadow_q[owner_parity_q][slot_mask].priority_value <= env_priority;
      shadow_q[owner_parity_q][slot_mask].rule_id        <= env_rule_id;
      shadow_q[owner_parity_q][slot_mask].value          <= env_value;
    end else if (op_fire && op == WRITER_DELETE) begin
      shadow_q[owner_parity_q][target.mask].present <= 1'b0;
    end
  end

  // lookups: one every second cycle, old generation only while draining
  assign lookup_valid = env_lookup && !lookup_previous_q;
  assign lookup_parity = (phase_q == PHASE_DRAIN && env_lookup_old) ? !gen_parity_q : gen_parity_q;
  assign lookup_accept = lookup_valid && acl_init_done;
  assign seq_acl_lookup_valid = lookup_valid;

  // highest priority, then lowest rule id, then lowest mask
  always_comb begin
    logic [PRIORITY_BITS-1:0] best_priority;
    logic [PRIORITY_BITS-1:0] best_rule_id;
    expect_hit    = 1'b0;
    expect_value  = '0;
    best_priority = '0;
    best_rule_id  = '0;
    for (int mask = 0; mask < MASKS_USED; mask++) begin
      shadow_rule_t rule;
      rule = shadow_q[lookup_parity][mask];
      if (rule.present && (!expect_hit || rule.priority_value > best_priority ||
                           (rule.priority_value == best_priority && rule.rule_id < best_rule_id))) begin
        expect_hit    = 1'b1;
        expect_value  = rule.value;
        best_priority = rule.priority_value;
        best_rule_id  = rule.rule_id;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_previous_q <= 1'b0;
      expect_valid_q    <= '0;
    end else begin
      lookup_previous_q <= lookup_valid;
      expect_valid_q    <= {expect_valid_q[ACL_LOOKUP_CYCLES-1:1], lookup_accept};
    end
  end

  always_ff @(posedge clk) begin
    expect_parity_q <= {expect_parity_q[ACL_LOOKUP_CYCLES-1:1], lookup_parity};
    expect_hit_q    <= {expect_hit_q[ACL_LOOKUP_CYCLES-1:1], expect_hit};
    expect_value_q  <= {expect_value_q[ACL_LOOKUP_CYCLES-1:1], expect_value};
  end

  // slots whose rule the packet's generation sees, checked at the compare stage
  always_comb begin
    for (int code = 0; code < SLOTS; code++) begin
      expect_visible[code] = flags_visible(slot[code].flags, lookup_parity == owner_parity_q);
    end
  end

  always_ff @(posedge clk) begin
    expect_visible_q <= {expect_visible_q[3:1], expect_visible};
  end

  always_comb begin
    compare_ok = 1'b1;
    if (expect_valid_q[4]) begin
      for (int code = 0; code < SLOTS; code++) begin
        if (code < BANK_SLOTS) begin
          compare_ok = compare_ok && u_engine.memory_way_hit_s4[code/WAYS_USED][code%WAYS_USED] ==
              expect_visible_q[4][code];
        end else begin
          compare_ok = compare_ok && u_engine.stash_match_s4[code-BANK_SLOTS] ==
              expect_visible_q[4][code];
        end
      end
    end
  end

  always_comb begin
    old_in_flight = lookup_accept && lookup_parity != gen_parity_q;
    for (int stage = 1; stage <= ACL_LOOKUP_CYCLES; stage++) begin
      old_in_flight = old_in_flight ||
          (expect_valid_q[stage] && expect_parity_q[stage] != gen_parity_q);
    end
  end

  assign result_ok = expect_valid_q[ACL_LOOKUP_CYCLES] ?
      (acl_seq_hit == expect_hit_q[ACL_LOOKUP_CYCLES] &&
       (!acl_seq_hit || acl_seq_action == expect_action(expect_value_q[ACL_LOOKUP_CYCLES]))) :
      !acl_seq_hit;

  // the memory clear is cut in the proof, and once over it never returns
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_seen_q <= 1'b0;
    end else if (acl_init_done) begin
      init_seen_q <= 1'b1;
    end
  end

  // the same state, flat, for the bound checker
  entry_flags_t [SLOTS-1:0]                 slot_flags;
  logic         [SLOTS-1:0][    MASK_W-1:0] slot_mask_index;
  logic         [      1:0][MASKS_USED-1:0] shadow_present;

  always_comb begin
    for (int code = 0; code < SLOTS; code++) begin
      slot_flags[code]      = slot[code].flags;
      slot_mask_index[code] = slot[code].mask;
    end
    for (int parity = 0; parity < 2; parity++) begin
      for (int mask = 0; mask < MASKS_USED; mask++) begin
        shadow_present[parity][mask] = shadow_q[parity][mask].present;
      end
    end
  end

`ifdef FORMAL
  logic [ACL_MEMORIES-1:0] read_s4;
  logic [ACL_MEMORIES-1:0] read_s2;
  logic [ACL_MEMORIES-1:0] memory_mask_zero;
  logic [ACL_MEMORIES-1:0][ACL_BUCKET_W-1:0] bucket_s2;

  // The memories are cut: a lookup's read returns the zero bucket as it
  // stood in its read issue cycle, two cycles earlier.
  rule_t [1:2][MASKS_USED-1:0][WAYS_USED-1:0] bucket_read_q;

  always_ff @(posedge clk) begin
    bucket_read_q <= {bucket_q, bucket_read_q[1]};
  end

  for (genvar memory = 0; memory < ACL_MEMORIES; memory++) begin : g_read
    assign read_s2[memory] = u_engine.g_memory[memory].u_memory.read_s2;
    assign read_s4[memory] = u_engine.g_memory[memory].u_memory.read_s4;
    assign memory_mask_zero[memory] = u_engine.g_memory[memory].u_memory.memory_mask_q == '0;
    assign bucket_s2[memory] = u_engine.g_memory[memory].u_memory.bucket_s2;

    if (memory < MASKS_USED) begin : g_used
      logic read_matches;

      always_comb begin
        read_matches = 1'b1;
        for (int way = 0; way < ACL_WAYS; way++) begin
          if (way < WAYS_USED) begin
            read_matches = read_matches && u_engine.g_memory[memory].u_memory.way_entry_s4[way] ==
                widen(bucket_read_q[2][memory][way]);
          end else begin
            read_matches = read_matches &&
                u_engine.g_memory[memory].u_memory.way_entry_s4[way].flags == FLAGS_EMPTY;
          end
        end
      end

      always_comb begin
        if (rst_n && read_s4[memory]) begin
          m_read_data : assume (read_matches);
        end
      end
    end
  end

  always_comb begin
    if (rst_n && init_seen_q) begin
      m_init_stays : assume (acl_init_done);
    end
  end

  // views of the table under each generation in use
  logic [1:0]                 live;
  logic [1:0][MASKS_USED-1:0] view_ok;
  logic                       table_matches_shadow;
  logic                       flags_all_legal;
  logic                       pending_any;
  logic                       stash_clean;
  logic                       owner_ok;
  logic                       layout_ok;
  logic                       reads_ok;
  logic                       slots_empty;

  assign live[0] = gen_parity_q == 1'b0 || phase_q == PHASE_OPEN || phase_q == PHASE_DRAIN;
  assign live[1] = gen_parity_q == 1'b1 || phase_q == PHASE_OPEN || phase_q == PHASE_DRAIN;

  always_comb begin
    table_matches_shadow = 1'b1;
    for (int parity = 0; parity < 2; parity++) begin
      for (int mask = 0; mask < MASKS_USED; mask++) begin
        int unsigned copies;
        logic        fields_ok;
        copies    = 0;
        fields_ok = 1'b1;
        for (int code = 0; code < SLOTS; code++) begin
          if (flags_visible(slot[code].flags, 1'(parity) == owner_parity_q) &&
              32'(slot[code].mask) == mask) begin
            copies++;
            fields_ok = fields_ok &&
                slot[code].priority_value == shadow_q[parity][mask].priority_value &&
                slot[code].rule_id == shadow_q[parity][mask].rule_id &&
                slot[code].value == shadow_q[parity][mask].value;
          end
        end
        view_ok[parity][mask] = !live[parity] ||
            (copies == (shadow_q[parity][mask].present ? 1 : 0) && fields_ok);
        table_matches_shadow = table_matches_shadow && view_ok[parity][mask];
      end
    end
  end

  always_comb begin
    flags_all_legal = 1'b1;
    pending_any = 1'b0;
    slots_empty = 1'b1;
    for (int code = 0; code < SLOTS; code++) begin
      slots_empty = slots_empty && slot[code].flags == FLAGS_EMPTY;
      flags_all_legal = flags_all_legal && flags_legal(slot[code].flags) &&
          (slot[code].flags == FLAGS_EMPTY || 32'(slot[code].mask) < MASKS_USED);
      pending_any = pending_any || flags_pending(slot[code].flags);
    end
  end

  // unused stash entries stay empty and used ones hold only the written fields
  always_comb begin
    stash_clean = 1'b1;
    for (int i = 0; i < ACL_STASH; i++) begin
      stash_clean = stash_clean && entry_narrow(acl_upd_stash[i]) &&
          u_engine.u_stash.mask_value_q[i] == '0;
      if (i >= STASH_USED) begin
        stash_clean = stash_clean && acl_upd_stash[i].flags == FLAGS_EMPTY;
      end
    end
  end

  always_comb begin
    case (phase_q)
      PHASE_OPEN, PHASE_ROLLBACK: owner_ok = owner_parity_q != gen_parity_q;
      PHASE_DRAIN, PHASE_SWEEP:   owner_ok = owner_parity_q == gen_parity_q;
      default:                    owner_ok = 1'b1;
    endcase
  end

  // owners and masks as the layout left them
  always_comb begin
    layout_ok = acl_upd_masks == '0 && memory_mask_zero == '1;
    for (int memory = 0; memory < ACL_MEMORIES; memory++) begin
      if (memory < 32'(layout_shown_q)) begin
        layout_ok = layout_ok && acl_upd_owners[memory].owned &&
            32'(acl_upd_owners[memory].mask) == memory;
      end else begin
        layout_ok = layout_ok && !acl_upd_owners[memory].owned;
      end
    end
  end

  // a lookup reads the zero bucket of an owned memory
  always_comb begin
    reads_ok = 1'b1;
    for (int memory = 0; memory < MASKS_USED; memory++) begin
      if (read_s2[memory]) begin
        reads_ok = reads_ok && bucket_s2[memory] == zero_bucket[memory];
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      a_result_matches_generation : assert (result_ok);
      a_compare_matches_generation : assert (compare_ok);
      a_owner_generation : assert (owner_ok);
      a_layout : assert (layout_ok);
      a_reads_zero_bucket : assert (reads_ok);
      a_stash_clean : assert (stash_clean);
      a_flags_legal : assert (flags_all_legal);
      if (acl_init_done && layout_done) begin
        a_table_matches_shadow : assert (table_matches_shadow);
        a_no_pending_when_idle : assert (phase_q != PHASE_IDLE || !pending_any);
      end else begin
        a_clean_before_init : assert (phase_q == PHASE_IDLE && shadow_q == '0 && slots_empty);
      end
    end
  end

  // reachability
  logic [MASKS_USED-1:0] mask_pending_add;
  logic [MASKS_USED-1:0] mask_pending_delete;
  logic                  stash_pending;

  always_comb begin
    mask_pending_add    = '0;
    mask_pending_delete = '0;
    stash_pending       = 1'b0;
    for (int code = 0; code < SLOTS; code++) begin
      if (32'(slot[code].mask) < MASKS_USED) begin
        if (slot[code].flags == FLAGS_PENDING_ADD) mask_pending_add[slot[code].mask] = 1'b1;
        if (slot[code].flags == FLAGS_PENDING_DELETE) mask_pending_delete[slot[code].mask] = 1'b1;
      end
      if (code >= BANK_SLOTS && flags_pending(slot[code].flags)) begin
        stash_pending = 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      c_new_lookup_sees_pending_add :
      cover (lookup_accept && lookup_parity == owner_parity_q && mask_pending_add != '0 &&
             expect_hit);
      c_old_lookup_skips_pending_add :
      cover (lookup_accept && lookup_parity != gen_parity_q && mask_pending_add != '0);
      c_lookup_across_open :
      cover (event_fire && bundle_event == EVENT_OPEN && phase_q == PHASE_SWEEP &&
             expect_valid_q[1] && expect_hit_q[1]);
      c_sweep_write_beside_lookup :
      cover (op_fire && op == WRITER_WALK && phase_q == PHASE_SWEEP && !slot_in_stash &&
             (expect_valid_q[1] || expect_valid_q[3]));
      c_rollback_beside_lookup :
      cover (op_fire && op == WRITER_WALK && phase_q == PHASE_ROLLBACK &&
             target.flags == FLAGS_PENDING_ADD && expect_valid_q[2]);
      c_stash_against_memory :
      cover (lookup_accept && expect_hit && stash_pending && bucket_q[0][0].flags != FLAGS_EMPTY &&
             shadow_q[lookup_parity][0].present && shadow_q[lookup_parity][1].present);
    end
  end
`endif

endmodule
