module dmt_lpm_cow_checker #(
    parameter int unsigned DATA_W = 87,
    parameter int unsigned ADDRESS_W = 14,
    parameter int unsigned DEPTH = 2,
    localparam int unsigned FLIGHT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic                 cow_update_done,
    input logic                 cow_memory_req_valid,
    input logic                 memory_cow_req_ready,
    input logic                 cow_memory_req_write,
    input logic [ADDRESS_W-1:0] cow_memory_req_address,
    input logic [   DATA_W-1:0] cow_memory_req_data,
    input logic [ FLIGHT_W-1:0] flight_q
);

  default clocking @(posedge clk);
  endclocking

  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  // a held request stays as it is until the memory takes it; a read carries no data
  a_request_held :
  assert property (
      cow_memory_req_valid && !memory_cow_req_ready |=>
      cow_memory_req_valid && $stable(
      cow_memory_req_write
  ) && $stable(
      cow_memory_req_address
  ));

  a_write_data_held :
  assert property (
      cow_memory_req_valid && cow_memory_req_write && !memory_cow_req_ready |=>
      $stable(cow_memory_req_data));

  // a job ends with its last request taken
  a_done_drained :
  assert property (cow_update_done |-> !cow_memory_req_valid);

  a_flight_bound :
  assert property (flight_q <= FLIGHT_W'(DEPTH));

  c_request_held :
  cover property (cow_memory_req_valid && !memory_cow_req_ready);

endmodule

bind dmt_lpm_cow dmt_lpm_cow_checker #(
    .DATA_W   (DATA_W),
    .ADDRESS_W(ADDRESS_W),
    .DEPTH    (DEPTH)
) u_dmt_lpm_cow_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .cow_update_done       (cow_update_done),
    .cow_memory_req_valid  (cow_memory_req_valid),
    .memory_cow_req_ready  (memory_cow_req_ready),
    .cow_memory_req_write  (cow_memory_req_write),
    .cow_memory_req_address(cow_memory_req_address),
    .cow_memory_req_data   (cow_memory_req_data),
    .flight_q              (flight_q)
);
