module dmt_buddy_block_checker
  import dmt_lpm_pkg::*;
#(
    parameter int unsigned LEAVES = 16,
    parameter int unsigned ORDER_MAX = 4,
    localparam int unsigned ADDRESS_W = $clog2(LEAVES)
) (
    input logic clk,
    input logic rst_n,

    input logic                       request,
    input logic                       done,
    input logic                       ok,
    input logic                       grant,
    input logic                       pending,
    input logic                       running,
    input logic                       free_recent,
    input logic                       ready,
    input logic                       free_ready,
    input logic                       grant_aligned,
    input logic                       grant_in_free,
    input logic                       fail_allowed,
    input logic                       expect_ok,
    input logic       [ADDRESS_W-1:0] expect_base,
    input logic       [ADDRESS_W-1:0] base,
    input logic                       count_ok,
    input logic                       done_on_time,
    input logic                       everything_free,
    input lpm_order_t                 pending_order
);

  int unsigned failures = 0;

  function automatic void fail(string name);
    failures++;
    $error("%s failed", name);
  endfunction

  default clocking @(posedge clk);
  endclocking

  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  // done latency of an allocator without RAM
  localparam int unsigned GRANT_CYCLES = 6;

  a_grant_aligned :
  assert property (grant |-> grant_aligned)
  else fail("a_grant_aligned");

  a_grant_in_free :
  assert property (grant |-> grant_in_free)
  else fail("a_grant_in_free");

  a_fail_allowed :
  assert property (done && !ok |-> fail_allowed)
  else fail("a_fail_allowed");

  a_grant_first_fit :
  assert property (done |-> ok == expect_ok && (!ok || base == expect_base))
  else fail("a_grant_first_fit");

  a_top_after_all_freed :
  assert property (done && everything_free && int'(pending_order) == ORDER_MAX |-> ok)
  else fail("a_top_after_all_freed");

  a_free_count :
  assert property (count_ok)
  else fail("a_free_count");

  a_done_pending :
  assert property (done |-> pending)
  else fail("a_done_pending");

  a_done_in_time :
  assert property (request |-> ##[1:GRANT_CYCLES] done)
  else fail("a_done_in_time");

  a_done_latency :
  assert property (done |-> done_on_time)
  else fail("a_done_latency");

  a_ready_idle :
  assert property (ready |-> !running)
  else fail("a_ready_idle");

  a_ready_returns :
  assert property (!running && !free_recent |-> ready)
  else fail("a_ready_returns");

  a_free_ready_returns :
  assert property (!running |-> free_ready)
  else fail("a_free_ready_returns");

endmodule

bind dmt_buddy_block_env dmt_buddy_block_checker #(
    .LEAVES   (LEAVES),
    .ORDER_MAX(ORDER_MAX)
) u_dmt_buddy_block_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .request        (update_alloc_request),
    .done           (alloc_update_done),
    .ok             (alloc_update_ok),
    .grant          (grant),
    .pending        (pending_q),
    .running        (alloc_running),
    .free_recent    (free_recent),
    .ready          (alloc_update_ready),
    .free_ready     (alloc_update_free_ready),
    .grant_aligned  (grant_aligned),
    .grant_in_free  (grant_in_free),
    .fail_allowed   (fail_allowed),
    .expect_ok      (expect_ok),
    .expect_base    (expect_base),
    .base           (alloc_update_base),
    .count_ok       (count_ok),
    .done_on_time   (done_on_time),
    .everything_free(everything_free),
    .pending_order  (pending_order_q)
);
