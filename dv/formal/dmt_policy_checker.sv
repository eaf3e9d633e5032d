module dmt_policy_checker
  import dmt_pkg::*;
#(
    parameter int unsigned ENGINE_STAGE = 9,
    parameter int unsigned TABLE_INDEX = 1
) (
    input logic clk,
    input logic rst_n,

    input logic         packet_valid,
    input logic         packet_parity,
    input miss_policy_t packet_expect,
    input miss_policy_t policy_engine,

    input bundle_state_e                                   state,
    input generation_t                                     generation,
    input logic                                            owner_parity,
    input logic                                            old_live,
    input miss_policy_t  [1:0][TABLE_COUNT-1:0]            shadow,
    input miss_policy_t  [TABLE_COUNT-1:0]                 policy_active,
    input miss_policy_t  [TABLE_COUNT-1:0]                 policy_pending,
    input logic          [TABLE_COUNT-1:0]                 policy_dirty,
    input logic                                            sweep_end,
    input logic                                            rollback_end
);

  logic        [1:0] live;
  logic        [1:0] views_ok;
  int unsigned       failures = 0;

  function automatic void fail(string name);
    failures++;
    $error("%s failed", name);
  endfunction

  assign live[0] = !generation[0] || state == BUNDLE_OPEN || old_live;
  assign live[1] = generation[0] || state == BUNDLE_OPEN || old_live;

  always_comb begin
    for (int parity = 0; parity < 2; parity++) begin
      views_ok[parity] = 1'b1;
      for (int t = 0; t < TABLE_COUNT; t++) begin
        miss_policy_t view;
        view = (policy_dirty[t] && 1'(parity) == owner_parity) ? policy_pending[t] :
            policy_active[t];
        views_ok[parity] &= view == shadow[parity][t];
      end
    end
  end

  // no mixed state: the engine stage takes the miss policy of the packet's own rule set
  a_policy_of_generation :
  assert property (@(posedge clk) disable iff (!rst_n)
      packet_valid |-> ##ENGINE_STAGE policy_engine == $past(packet_expect, ENGINE_STAGE))
  else fail("a_policy_of_generation");

  for (genvar parity = 0; parity < 2; parity++) begin : g_generation
    a_views_match_shadow :
    assert property (@(posedge clk) disable iff (!rst_n) live[parity] |-> views_ok[parity])
    else fail("a_views_match_shadow");
  end

  a_idle_clean :
  assert property (@(posedge clk) disable iff (!rst_n) state == BUNDLE_IDLE |-> policy_dirty == '0)
  else fail("a_idle_clean");

  c_packet_across_flip :
  cover property (@(posedge clk) disable iff (!rst_n)
      packet_valid && packet_parity == owner_parity && policy_dirty[TABLE_INDEX] ##1 sweep_end);

  c_packet_across_discard :
  cover property (@(posedge clk) disable iff (!rst_n)
      packet_valid && policy_dirty[TABLE_INDEX] ##1 rollback_end);

endmodule

bind dmt_policy_env dmt_policy_checker #(
    .ENGINE_STAGE(ENGINE_STAGE),
    .TABLE_INDEX (TABLE_INDEX)
) u_dmt_policy_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .packet_valid  (packet_valid),
    .packet_parity (packet_generation[0]),
    .packet_expect (packet_expect),
    .policy_engine (u_slot.policy_engine),
    .state         (bundle_csr_state),
    .generation    (bundle_seq_generation),
    .owner_parity  (bundle_flag_parity),
    .old_live      (old_live),
    .shadow        (shadow_q),
    .policy_active (bundle_seq_policy_active),
    .policy_pending(bundle_seq_policy_pending),
    .policy_dirty  (bundle_seq_policy_dirty),
    .sweep_end     (u_driver.u_ctrl.sweep_end),
    .rollback_end  (u_driver.u_ctrl.rollback_end)
);
