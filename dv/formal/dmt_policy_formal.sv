module dmt_policy_formal
  import dmt_pkg::*;
#(
    parameter int unsigned TABLE_INDEX = 1,
    parameter int unsigned SLOT_LENGTH = 12,
    parameter int unsigned ENGINE_CYCLES = 7
) (
    input logic clk,

    input logic            env_request,
    input bundle_request_e env_request_kind,
    input logic            env_commit,
    input logic            env_append,
    input logic            env_policy_write,
    input table_id_t       env_policy_table,
    input miss_policy_t    env_policy,
    input logic            env_walk_ready,
    input logic            env_packet,
    input logic            env_packet_old,
    input logic            env_packet_hit
);

  // The reset flop starts low in the first state of every trace and rises
  // after one cycle. Its initial value exists only for the solver.
  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  dmt_policy_env #(
      .TABLE_INDEX  (TABLE_INDEX),
      .SLOT_LENGTH  (SLOT_LENGTH),
      .ENGINE_CYCLES(ENGINE_CYCLES)
  ) u_env (
      .clk             (clk),
      .rst_n           (rst_n),
      .env_request     (env_request),
      .env_request_kind(env_request_kind),
      .env_commit      (env_commit),
      .env_append      (env_append),
      .env_policy_write(env_policy_write),
      .env_policy_table(env_policy_table),
      .env_policy      (env_policy),
      .env_walk_ready  (env_walk_ready),
      .env_packet      (env_packet),
      .env_packet_old  (env_packet_old),
      .env_packet_hit  (env_packet_hit)
  );

endmodule
