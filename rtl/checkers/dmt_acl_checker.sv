module dmt_acl_checker
  import dmt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                 seq_acl_lookup_valid,
    input logic                 seq_acl_gen_parity,
    input logic [ACL_KEY_W-1:0] kb_acl_key,
    input logic                 bundle_acl_flag_parity,

    input logic    acl_seq_hit,
    input action_t acl_seq_action,

    input logic       [ACL_MEMORIES-1:0]               upd_acl_req_valid,
    input logic       [ACL_MEMORIES-1:0]               acl_upd_req_ready,
    input logic       [ACL_MEMORIES-1:0]               upd_acl_req_write,
    // only the flags of a written entry are checked here
    // verilator lint_off UNUSEDSIGNAL
    input acl_entry_t [ACL_MEMORIES-1:0]               upd_acl_req_entry,
    // verilator lint_on UNUSEDSIGNAL
    input logic       [ACL_MEMORIES-1:0]               acl_upd_rsp_valid,
    input acl_entry_t [ACL_MEMORIES-1:0][ACL_WAYS-1:0] acl_upd_rsp_entries,

    input logic                                               upd_acl_stash_write,
    input entry_flags_t                                       upd_acl_stash_flags,
    input acl_entry_t   [ACL_STASH-1:0]                       acl_upd_stash,
    input logic         [ACL_STASH-1:0][ACL_MASK_INDEX_W-1:0] acl_upd_stash_mask,

    input logic                          upd_acl_mask_write,
    input logic                          upd_acl_owner_write,
    input acl_owner_t [ACL_MEMORIES-1:0] acl_upd_owners,

    input logic acl_init_done,

    // internals
    input logic                                             lookup_valid_s2,
    input logic                                             lookup_valid_s4,
    input logic    [ACL_MEMORIES-1:0]                       memory_read_s2,
    input logic    [ACL_MEMORIES-1:0][        ACL_WAYS-1:0] memory_way_hit_s4,
    input logic    [   ACL_STASH-1:0]                       stash_match_s2,
    input logic    [   ACL_STASH-1:0]                       stash_match_s4,
    input logic    [   ACL_STASH-1:0][ACL_MASK_INDEX_W-1:0] stash_mask_s4,
    input logic    [   ACL_MASKS-1:0]                       mask_hit_s6,
    input logic    [   ACL_MASKS-1:0][  ACL_PRIORITY_W-1:0] mask_priority_s6,
    input logic    [   ACL_MASKS-1:0][   ACL_RULE_ID_W-1:0] mask_rule_id_s6,
    input action_t [   ACL_MASKS-1:0]                       mask_action_s6,
    input logic    [   ACL_MASKS-1:0]                       mask_win_s6,
    input logic                                             stash_committed_s2,
    input logic    [ACL_MEMORIES-1:0]                       memory_committed_s4,
    input logic    [ACL_MEMORIES-1:0]                       memory_arbiter_ready
);

  localparam int unsigned COUNT_W = $clog2(ACL_MEMORIES * ACL_WAYS + ACL_STASH + 1);

  function automatic logic flags_legal(entry_flags_t flags);
    return (flags == FLAGS_EMPTY) || (flags == FLAGS_ACTIVE) || (flags == FLAGS_PENDING_ADD) ||
        (flags == FLAGS_PENDING_DELETE);
  endfunction

  // rule a is preferred to rule b
  function automatic logic preferred(
      logic [ACL_PRIORITY_W-1:0] priority_a, logic [ACL_RULE_ID_W-1:0] rule_id_a, int mask_a,
      logic [ACL_PRIORITY_W-1:0] priority_b, logic [ACL_RULE_ID_W-1:0] rule_id_b, int mask_b);
    if (priority_a != priority_b) begin
      return priority_a > priority_b;
    end
    if (rule_id_a != rule_id_b) begin
      return rule_id_a < rule_id_b;
    end
    return mask_a < mask_b;
  endfunction

  logic    [ACL_MEMORIES-1:0] maint_accept;
  logic    [ACL_MEMORIES-1:0] maint_read_accept;
  logic    [ACL_MEMORIES-1:0] response_flags_legal;
  logic                       stash_flags_legal;
  logic    [   ACL_MASKS-1:0] one_hit_per_mask;
  logic                       winner_beats_all;
  action_t                    winner_action;
  logic    [   ACL_MASKS-1:0] tie_on_priority;

  for (genvar j = 0; j < ACL_MEMORIES; j++) begin : g_accept
    assign maint_accept[j] = upd_acl_req_valid[j] && acl_upd_req_ready[j];
    assign maint_read_accept[j] = maint_accept[j] && !upd_acl_req_write[j];
  end

  always_comb begin
    for (int j = 0; j < ACL_MEMORIES; j++) begin
      response_flags_legal[j] = 1'b1;
      for (int w = 0; w < ACL_WAYS; w++) begin
        response_flags_legal[j] &= flags_legal(acl_upd_rsp_entries[j][w].flags);
      end
    end
    stash_flags_legal = 1'b1;
    for (int i = 0; i < ACL_STASH; i++) begin
      stash_flags_legal &= flags_legal(acl_upd_stash[i].flags);
    end
  end

  // visible hits of every mask over its memories and its stash entries
  always_comb begin
    for (int m = 0; m < ACL_MASKS; m++) begin
      logic [COUNT_W-1:0] hits;
      hits = '0;
      for (int j = 0; j < ACL_MEMORIES; j++) begin
        if (acl_upd_owners[j].owned && acl_upd_owners[j].mask == ACL_MASK_INDEX_W'(m)) begin
          hits = hits + COUNT_W'($countones(memory_way_hit_s4[j]));
        end
      end
      for (int i = 0; i < ACL_STASH; i++) begin
        if (stash_match_s4[i] && stash_mask_s4[i] == ACL_MASK_INDEX_W'(m)) begin
          hits = hits + 1'b1;
        end
      end
      one_hit_per_mask[m] = hits <= COUNT_W'(1);
    end
  end

  // the chosen mask is preferred to every other mask with a hit
  always_comb begin
    winner_beats_all = 1'b1;
    winner_action    = '0;
    tie_on_priority  = '0;
    for (int a = 0; a < ACL_MASKS; a++) begin
      if (mask_win_s6[a]) begin
        winner_action = mask_action_s6[a];
        for (int b = 0; b < ACL_MASKS; b++) begin
          if (b != a && mask_hit_s6[b]) begin
            winner_beats_all &= preferred(
                mask_priority_s6[a],
                mask_rule_id_s6[a],
                a,
                mask_priority_s6[b],
                mask_rule_id_s6[b],
                b
            );
            tie_on_priority[b] = mask_priority_s6[a] == mask_priority_s6[b];
          end
        end
      end
    end
  end

  default clocking @(posedge clk);
  endclocking

  // assertions sample the asynchronous reset, which the design only uses as a reset
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  // reset
  // verilator lint_off SYNCASYNCNET
  a_outputs_low_in_reset :
  assert property (disable iff (1'b0) !rst_n |->
      !acl_seq_hit && (acl_upd_req_ready == '0) && (acl_upd_rsp_valid == '0) && !acl_init_done);
  // verilator lint_on SYNCASYNCNET

  a_outputs_known :
  assert property (!$isunknown({acl_seq_hit, acl_upd_req_ready, acl_upd_rsp_valid, acl_init_done}));

  a_inputs_known :
  assert property (!$isunknown(
      {
        seq_acl_lookup_valid,
        bundle_acl_flag_parity,
        upd_acl_req_valid,
        upd_acl_stash_write,
        upd_acl_mask_write,
        upd_acl_owner_write
      }
  ));

  a_lookup_known :
  assert property (seq_acl_lookup_valid |-> !$isunknown({seq_acl_gen_parity, kb_acl_key}));

  a_action_known :
  assert property (acl_seq_hit |-> !$isunknown(acl_seq_action));

  // initialization
  a_init_done_holds :
  assert property (acl_init_done |=> acl_init_done);

  a_miss_before_init :
  assert property (!acl_init_done |-> !acl_seq_hit);

  // lookup
  a_lookup_spacing :
  assert property (seq_acl_lookup_valid |=> !seq_acl_lookup_valid);

  a_hit_latency :
  assert property (acl_seq_hit |-> $past(seq_acl_lookup_valid && acl_init_done, ACL_LOOKUP_CYCLES));

  a_stash_compare_with_read :
  assert property (stash_match_s2 != '0 |-> lookup_valid_s2);

  // visibility and priority
  a_one_hit_per_mask :
  assert property (lookup_valid_s4 |-> one_hit_per_mask == '1);

  a_hits_only_in_lookup :
  assert property (!lookup_valid_s4 |-> memory_way_hit_s4 == '0 && stash_match_s4 == '0);

  a_one_winner :
  assert property ((mask_hit_s6 != '0) == $onehot(
      mask_win_s6
  ) && (mask_win_s6 & ~mask_hit_s6) == '0);

  a_winner_beats_all :
  assert property (winner_beats_all);

  a_result_is_winner :
  assert property (mask_win_s6 != '0 |=> acl_seq_hit && acl_seq_action == $past(winner_action));

  a_miss_without_hit :
  assert property (mask_hit_s6 == '0 |=> !acl_seq_hit);

  // flags
  a_stash_flags_legal :
  assert property (stash_flags_legal);

  a_stash_write_flags_legal :
  assert property (upd_acl_stash_write |-> flags_legal(upd_acl_stash_flags));

  // layout
  a_layout_writes_apart :
  assert property (!(upd_acl_mask_write && upd_acl_owner_write));

  for (genvar j = 0; j < ACL_MEMORIES; j++) begin : g_memory
    // arbitration
    a_no_grant_in_lookup_read :
    assert property (memory_read_s2[j] |-> !acl_upd_req_ready[j]);

    a_read_only_when_owned :
    assert property (memory_read_s2[j] |-> lookup_valid_s2 && acl_upd_owners[j].owned);

    a_owned_memory_read :
    assert property (lookup_valid_s2 && acl_upd_owners[j].owned |-> memory_read_s2[j]);

    a_not_ready_before_init :
    assert property (!acl_init_done |-> !acl_upd_req_ready[j]);

    // the registered ready must match the slot the lookup leaves free
    a_ready_in_free_slot :
    assert property (acl_upd_req_ready[j] == (acl_init_done && !memory_read_s2[j]));

    a_ready_as_arbiter :
    assert property (acl_upd_req_ready[j] == (acl_init_done && memory_arbiter_ready[j]));

    a_write_flags_legal :
    assert property (maint_accept[j] && upd_acl_req_write[j] |-> flags_legal(
        upd_acl_req_entry[j].flags
    ));

    // maintenance response
    a_response_after_read :
    assert property (maint_read_accept[j] |-> ##MAINT_READ_CYCLES acl_upd_rsp_valid[j]);

    a_response_requested :
    assert property (acl_upd_rsp_valid[j] |-> $past(maint_read_accept[j], MAINT_READ_CYCLES));

    a_response_flags_legal :
    assert property (acl_upd_rsp_valid[j] |-> response_flags_legal[j]);

    c_memory_hit :
    cover property (memory_way_hit_s4[j] != '0);
  end

  for (genvar i = 0; i < ACL_STASH; i++) begin : g_stash
    a_stash_mask_of_live_entry :
    assert property (stash_match_s4[i] |-> stash_mask_s4[i] == $past(acl_upd_stash_mask[i], 2));
  end

  c_stash_hit :
  cover property (stash_match_s4 != '0);

  c_several_masks_hit :
  cover property ($countones(mask_hit_s6) >= 3);

  c_priority_tie :
  cover property (tie_on_priority != '0);

  c_stash_write_in_lookup_read :
  cover property (lookup_valid_s2 && upd_acl_stash_write);

  c_grant_between_lookups :
  cover property (maint_accept != '0 && $past(lookup_valid_s2));

  // The stash compare at s2 and the memory compare at s4 both use the
  // packet's own generation against the flag owner of the read issue cycle,
  // whatever a sweep, rollback or next open writes in between.
  a_stash_generation :
  assert property (seq_acl_lookup_valid && acl_init_done |-> ##2
      stash_committed_s2 == ($past(seq_acl_gen_parity, 2) == bundle_acl_flag_parity));

  a_memory_generation :
  assert property (seq_acl_lookup_valid && acl_init_done |-> ##4
      memory_committed_s4 == {ACL_MEMORIES{$past(seq_acl_gen_parity, 4) == $past(
          bundle_acl_flag_parity, 2)}});

  c_owner_changes_after_read :
  cover property (lookup_valid_s2 ##1 $changed(bundle_acl_flag_parity));

endmodule

bind dmt_acl_engine dmt_acl_checker u_dmt_acl_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .seq_acl_lookup_valid  (seq_acl_lookup_valid),
    .seq_acl_gen_parity    (seq_acl_gen_parity),
    .kb_acl_key            (kb_acl_key),
    .bundle_acl_flag_parity(bundle_acl_flag_parity),
    .acl_seq_hit           (acl_seq_hit),
    .acl_seq_action        (acl_seq_action),
    .upd_acl_req_valid     (upd_acl_req_valid),
    .acl_upd_req_ready     (acl_upd_req_ready),
    .upd_acl_req_write     (upd_acl_req_write),
    .upd_acl_req_entry     (upd_acl_req_entry),
    .acl_upd_rsp_valid     (acl_upd_rsp_valid),
    .acl_upd_rsp_entries   (acl_upd_rsp_entries),
    .upd_acl_stash_write   (upd_acl_stash_write),
    .upd_acl_stash_flags   (upd_acl_stash_entry.flags),
    .acl_upd_stash         (acl_upd_stash),
    .acl_upd_stash_mask    (acl_upd_stash_mask),
    .upd_acl_mask_write    (upd_acl_mask_write),
    .upd_acl_owner_write   (upd_acl_owner_write),
    .acl_upd_owners        (acl_upd_owners),
    .acl_init_done         (acl_init_done),
    .lookup_valid_s2       (lookup_valid_s2),
    .lookup_valid_s4       (u_control.lookup_valid_s4),
    .memory_read_s2        (memory_read_s2),
    .memory_way_hit_s4     (memory_way_hit_s4),
    .stash_match_s2        (stash_match_s2),
    .stash_match_s4        (stash_match_s4),
    .stash_mask_s4         (stash_mask_s4),
    .mask_hit_s6           (mask_hit_s6),
    .mask_priority_s6      (mask_priority_s6),
    .mask_rule_id_s6       (mask_rule_id_s6),
    .mask_action_s6        (mask_action_s6),
    .mask_win_s6           (mask_win_s6),
    .stash_committed_s2    (u_stash.lookup_stash_committed_s2),
    .memory_committed_s4({
      g_memory[15].u_memory.lookup_memory_committed_s4,
      g_memory[14].u_memory.lookup_memory_committed_s4,
      g_memory[13].u_memory.lookup_memory_committed_s4,
      g_memory[12].u_memory.lookup_memory_committed_s4,
      g_memory[11].u_memory.lookup_memory_committed_s4,
      g_memory[10].u_memory.lookup_memory_committed_s4,
      g_memory[9].u_memory.lookup_memory_committed_s4,
      g_memory[8].u_memory.lookup_memory_committed_s4,
      g_memory[7].u_memory.lookup_memory_committed_s4,
      g_memory[6].u_memory.lookup_memory_committed_s4,
      g_memory[5].u_memory.lookup_memory_committed_s4,
      g_memory[4].u_memory.lookup_memory_committed_s4,
      g_memory[3].u_memory.lookup_memory_committed_s4,
      g_memory[2].u_memory.lookup_memory_committed_s4,
      g_memory[1].u_memory.lookup_memory_committed_s4,
      g_memory[0].u_memory.lookup_memory_committed_s4
    }),
    .memory_arbiter_ready({
      g_memory[15].u_memory.arb_maint_ready,
      g_memory[14].u_memory.arb_maint_ready,
      g_memory[13].u_memory.arb_maint_ready,
      g_memory[12].u_memory.arb_maint_ready,
      g_memory[11].u_memory.arb_maint_ready,
      g_memory[10].u_memory.arb_maint_ready,
      g_memory[9].u_memory.arb_maint_ready,
      g_memory[8].u_memory.arb_maint_ready,
      g_memory[7].u_memory.arb_maint_ready,
      g_memory[6].u_memory.arb_maint_ready,
      g_memory[5].u_memory.arb_maint_ready,
      g_memory[4].u_memory.arb_maint_ready,
      g_memory[3].u_memory.arb_maint_ready,
      g_memory[2].u_memory.arb_maint_ready,
      g_memory[1].u_memory.arb_maint_ready,
      g_memory[0].u_memory.arb_maint_ready
    })
);
