module dmt_acl_flag_formal
  import dmt_pkg::*;
#(
    parameter int unsigned MASKS_USED = 2,
    parameter int unsigned WAYS_USED = 2,
    parameter int unsigned STASH_USED = 2,
    parameter int unsigned PRIORITY_BITS = 2,
    parameter int unsigned VALUE_W = 1,
    localparam int unsigned SLOT_W = $clog2(MASKS_USED * WAYS_USED + STASH_USED)
) (
    input logic clk,

    input logic [                 2:0] env_op,
    input logic [          SLOT_W-1:0] env_slot,
    input logic [ACL_MASK_INDEX_W-1:0] env_mask,
    input logic [   PRIORITY_BITS-1:0] env_priority,
    input logic [   PRIORITY_BITS-1:0] env_rule_id,
    input logic [         VALUE_W-1:0] env_value,
    input logic [                 2:0] env_event,
    input logic                        env_lookup,
    input logic                        env_lookup_old
);

  // The reset flop starts low in the first state of every trace and rises
  // after one cycle. Its initial value exists only for the solver.
  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  dmt_acl_flag_env #(
      .MASKS_USED   (MASKS_USED),
      .WAYS_USED    (WAYS_USED),
      .STASH_USED   (STASH_USED),
      .PRIORITY_BITS(PRIORITY_BITS),
      .VALUE_W      (VALUE_W)
  ) u_env (
      .clk           (clk),
      .rst_n         (rst_n),
      .env_op        (env_op),
      .env_slot      (env_slot),
      .env_mask      (env_mask),
      .env_priority  (env_priority),
      .env_rule_id   (env_rule_id),
      .env_value     (env_value),
      .env_event     (env_event),
      .env_lookup    (env_lookup),
      .env_lookup_old(env_lookup_old)
  );

endmodule
