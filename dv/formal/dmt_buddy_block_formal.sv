module dmt_buddy_block_formal
  import dmt_lpm_pkg::*;
#(
    parameter int unsigned LEAVES = 16,
    parameter int unsigned ORDER_MAX = 4,
    localparam int unsigned ADDRESS_W = $clog2(LEAVES)
) (
    input logic clk,

    input logic                       env_request,
    input lpm_order_t                 env_request_order,
    input logic                       env_free,
    input logic       [ADDRESS_W-1:0] env_free_base,
    input lpm_order_t                 env_free_order
);

  // The reset flop starts low in the first state of every trace and rises
  // after one cycle. Its initial value exists only for the solver.
  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  dmt_buddy_block_env #(
      .LEAVES   (LEAVES),
      .ORDER_MAX(ORDER_MAX)
  ) u_env (
      .clk              (clk),
      .rst_n            (rst_n),
      .env_request      (env_request),
      .env_request_order(env_request_order),
      .env_free         (env_free),
      .env_free_base    (env_free_base),
      .env_free_order   (env_free_order)
  );

endmodule
