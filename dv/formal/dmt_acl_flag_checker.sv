module dmt_acl_flag_checker
  import dmt_pkg::*;
  import dmt_formal_pkg::*;
#(
    parameter int unsigned MASKS_USED = 2,
    parameter int unsigned SLOTS = 6,
    parameter int unsigned VALUE_W = 1
) (
    input logic clk,
    input logic rst_n,

    input logic                  lookup_accept,
    input logic                  lookup_hit_expected,
    input logic    [VALUE_W-1:0] lookup_value_expected,
    input logic                  acl_seq_hit,
    input action_t               acl_seq_action,
    input logic                  acl_init_done,

    input phase_e                                               phase,
    input logic                                                 gen_parity,
    input logic                                                 owner_parity,
    input logic         [      1:0][MASKS_USED-1:0]             shadow_present,
    input entry_flags_t [SLOTS-1:0]                             slot_flags,
    input logic         [SLOTS-1:0][ACL_MASK_INDEX_W-1:0]       slot_mask_index
);

  localparam int unsigned COUNT_W = $clog2(SLOTS) + 1;

  logic        [1:0]                               live;
  logic        [1:0][MASKS_USED-1:0][COUNT_W-1:0] visible_rules;
  logic                                            pending_any;
  int unsigned                                     failures = 0;

  function automatic void fail(string name);
    failures++;
    $error("%s failed", name);
  endfunction

  assign live[0] = !gen_parity || phase == PHASE_OPEN || phase == PHASE_DRAIN;
  assign live[1] = gen_parity || phase == PHASE_OPEN || phase == PHASE_DRAIN;

  always_comb begin
    pending_any = 1'b0;
    for (int parity = 0; parity < 2; parity++) begin
      for (int mask = 0; mask < MASKS_USED; mask++) begin
        visible_rules[parity][mask] = '0;
        for (int i = 0; i < SLOTS; i++) begin
          if (flags_visible(slot_flags[i], 1'(parity) == owner_parity) &&
              32'(slot_mask_index[i]) == mask) begin
            visible_rules[parity][mask] = visible_rules[parity][mask] + 1'b1;
          end
        end
      end
    end
    for (int i = 0; i < SLOTS; i++) begin
      pending_any |= flags_pending(slot_flags[i]);
    end
  end

  // no mixed state: every result is the best rule of the packet's own rule set
  a_result_matches_generation :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_accept |-> ##ACL_LOOKUP_CYCLES
      acl_seq_hit == $past(lookup_hit_expected, ACL_LOOKUP_CYCLES) &&
      (!acl_seq_hit || (acl_seq_action.action_ptr == ACTION_PTR_W'($past(
          lookup_value_expected, ACL_LOOKUP_CYCLES))) && acl_seq_action.goto_table == '0 &&
       acl_seq_action.meta_mask == '0 && acl_seq_action.meta_value == '0))
  else fail("a_result_matches_generation");

  a_hit_has_lookup :
  assert property (@(posedge clk) disable iff (!rst_n)
      acl_seq_hit |-> $past(lookup_accept, ACL_LOOKUP_CYCLES))
  else fail("a_hit_has_lookup");

  for (genvar parity = 0; parity < 2; parity++) begin : g_generation
    for (genvar mask = 0; mask < MASKS_USED; mask++) begin : g_mask
      a_one_rule_per_mask :
      assert property (@(posedge clk) disable iff (!rst_n)
          acl_init_done && live[parity] |->
          visible_rules[parity][mask] == (shadow_present[parity][mask] ? 1 : 0))
      else fail("a_one_rule_per_mask");
    end
  end

  a_no_pending_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) phase == PHASE_IDLE |-> !pending_any)
  else fail("a_no_pending_when_idle");

  c_old_lookup_with_pending :
  cover property (@(posedge clk) disable iff (!rst_n)
      lookup_accept && phase == PHASE_DRAIN && pending_any && lookup_hit_expected);

endmodule

bind dmt_acl_flag_env dmt_acl_flag_checker #(
    .MASKS_USED(MASKS_USED),
    .SLOTS     (SLOTS),
    .VALUE_W   (VALUE_W)
) u_dmt_acl_flag_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .lookup_accept        (lookup_accept),
    .lookup_hit_expected  (expect_hit),
    .lookup_value_expected(expect_value),
    .acl_seq_hit          (acl_seq_hit),
    .acl_seq_action       (acl_seq_action),
    .acl_init_done        (acl_init_done),
    .phase                (phase_q),
    .gen_parity           (gen_parity_q),
    .owner_parity         (owner_parity_q),
    .shadow_present       (shadow_present),
    .slot_flags           (slot_flags),
    .slot_mask_index      (slot_mask_index)
);
