module dmt_lpm_root_formal
  import dmt_lpm_pkg::*;
#(
    parameter int unsigned ROOTS_USED = 2,
    localparam int unsigned ROOT_W = (ROOTS_USED > 1) ? $clog2(ROOTS_USED) : 1
) (
    input logic clk,

    input logic              [       2:0] env_event,
    input logic                           env_write,
    input logic              [ROOT_W-1:0] env_write_root,
    input lpm_root_pointer_t              env_write_pointer,
    input logic                           env_lookup,
    input logic              [ROOT_W-1:0] env_lookup_root,
    input logic                           env_lookup_old
);

  // The reset flop starts low in the first state of every trace and rises
  // after one cycle. Its initial value exists only for the solver.
  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  dmt_lpm_root_env #(
      .ROOTS_USED(ROOTS_USED)
  ) u_env (
      .clk              (clk),
      .rst_n            (rst_n),
      .env_event        (env_event),
      .env_write        (env_write),
      .env_write_root   (env_write_root),
      .env_write_pointer(env_write_pointer),
      .env_lookup       (env_lookup),
      .env_lookup_root  (env_lookup_root),
      .env_lookup_old   (env_lookup_old)
  );

endmodule
