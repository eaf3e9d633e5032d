module dmt_buddy_checker
  import dmt_lpm_pkg::*;
#(
    parameter int unsigned LEAVES = 2048,
    parameter int unsigned ORDER_MAX = 8,
    parameter int unsigned RAM_ORDERS = 0,
    parameter int unsigned ALLOC_CYCLES_MAX = 12,
    localparam int unsigned ADDRESS_W = $clog2(LEAVES),
    localparam int unsigned ORDERS = ORDER_MAX + 1,
    localparam int unsigned WORD_W = 64,
    localparam int unsigned BIT_INDEX_W = $clog2(WORD_W)
) (
    input logic clk,
    input logic rst_n,

    input logic                       alloc_update_ready,
    input logic                       update_alloc_request,
    input lpm_order_t                 update_alloc_order,
    input logic                       alloc_update_done,
    input logic                       alloc_update_ok,
    input logic       [ADDRESS_W-1:0] alloc_update_base,

    input logic                       alloc_update_free_ready,
    input logic                       update_alloc_free,
    input logic       [ADDRESS_W-1:0] update_alloc_free_base,
    input lpm_order_t                 update_alloc_free_order,

    input logic [LPM_FREE_COUNT_W-1:0] alloc_update_free_count,

    // the allocation steps that write, the free pipeline from its last read,
    // and the bitmap ports
    input logic                                   alloc_prepare,
    input logic                                   alloc_commit,
    input lpm_order_t                             alloc_pick,
    input logic                                   compute_valid,
    input logic       [ADDRESS_W-1:0]             compute_base,
    input lpm_order_t                             compute_order,
    input logic       [   ORDERS-1:0][WORD_W-1:0] compute_word,
    input logic                                   free_write,
    input logic       [   ORDERS-1:0][WORD_W-1:0] bitmap_read_data,
    input logic       [   ORDERS-1:0]             bitmap_read_request,
    input logic       [   ORDERS-1:0]             bitmap_write_request
);

  logic                              pending_q;
  lpm_order_t                        pending_order_q;
  logic       [LPM_FREE_COUNT_W-1:0] count_q;
  logic       [LPM_FREE_COUNT_W-1:0] expected_count;
  logic                              freed_q;
  lpm_order_t                        freed_order_q;
  logic                              alloc_taken;
  logic                              own_block_set;
  logic       [          ORDERS-1:0] commit_orders;
  logic                              taken_block_free;

  function automatic logic aligned(logic [ADDRESS_W-1:0] base, lpm_order_t order);
    return (base & ~({ADDRESS_W{1'b1}} << order)) == '0;
  endfunction

  function automatic int unsigned block_size(lpm_order_t order);
    return 1 << order;
  endfunction

  // the upper order of a pair of flop orders has 32 blocks to a word
  function automatic int unsigned word_blocks(int order);
    return (order > int'(RAM_ORDERS) && (order - int'(RAM_ORDERS)) % 2 == 1) ? WORD_W / 2 : WORD_W;
  endfunction

  // requests in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
    end else if (update_alloc_request) begin
      pending_q <= 1'b1;
    end else if (alloc_update_done) begin
      pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (update_alloc_request) begin
      pending_order_q <= update_alloc_order;
    end
  end

  // free count, from the handshakes alone
  assign alloc_taken = alloc_update_done && alloc_update_ok;
  assign expected_count = count_q - (alloc_taken ? LPM_FREE_COUNT_W'(block_size(
      pending_order_q
  )) : '0);

  // a free shows in the count two cycles after its request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freed_q <= 1'b0;
    end else begin
      freed_q <= update_alloc_free;
    end
  end

  always_ff @(posedge clk) begin
    freed_order_q <= update_alloc_free_order;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= LPM_FREE_COUNT_W'(LEAVES);
    end else begin
      count_q <= expected_count +
          (freed_q ? LPM_FREE_COUNT_W'(block_size(freed_order_q)) : '0);
    end
  end

  // the freed block, or a block that holds it, is already free
  always_comb begin
    own_block_set = 1'b0;
    for (int m = 0; m < ORDERS; m++) begin
      if (m >= int'(compute_order)) begin
        own_block_set |= compute_word[m][BIT_INDEX_W'((int'(compute_base)>>m)&(word_blocks(m)-1))];
      end
    end
  end

  // the taken order and every order split on the way down to the request
  always_comb begin
    for (int m = 0; m < ORDERS; m++) begin
      commit_orders[m] = m >= int'(pending_order_q) && m <= int'(alloc_pick);
    end
  end

  // the taken block in the word that the prepare step clears it in
  always_comb begin
    taken_block_free = 1'b0;
    for (int m = 0; m < ORDERS; m++) begin
      if (int'(alloc_pick) == m) begin
        taken_block_free =
            bitmap_read_data[m][BIT_INDEX_W'((int'(alloc_update_base)>>m)&(word_blocks(m)-1))];
      end
    end
  end

  default clocking @(posedge clk);
  endclocking

  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  a_outputs_known :
  assert property (!$isunknown({alloc_update_ready, alloc_update_done, alloc_update_free_ready}));

  a_ok_known :
  assert property (alloc_update_done |-> !$isunknown(alloc_update_ok));

  a_base_known :
  assert property (alloc_taken |-> !$isunknown(alloc_update_base));

  a_count_known :
  assert property (!$isunknown(alloc_update_free_count));

  // caller
  a_request_ready :
  assert property (update_alloc_request |-> alloc_update_ready);

  a_request_order :
  assert property (update_alloc_request |-> int'(update_alloc_order) <= ORDER_MAX);

  a_free_ready :
  assert property (update_alloc_free |-> alloc_update_free_ready);

  a_free_outside_alloc :
  assert property (update_alloc_free |->
      !update_alloc_request && (!pending_q || alloc_update_done));

  a_free_aligned :
  assert property (update_alloc_free |-> int'(update_alloc_free_order) <= ORDER_MAX && aligned(
      update_alloc_free_base, update_alloc_free_order
  ));

  a_no_double_free :
  assert property (compute_valid |-> !own_block_set);

  // allocation
  a_done_in_time :
  assert property (update_alloc_request |-> ##[1:ALLOC_CYCLES_MAX] alloc_update_done);

  a_done_once :
  assert property (alloc_update_done |-> pending_q);

  a_ok_with_done :
  assert property (alloc_update_ok |-> alloc_update_done);

  a_base_aligned :
  assert property (alloc_taken |-> aligned(alloc_update_base, pending_order_q));

  a_base_inside :
  assert property (alloc_taken |-> int'(alloc_update_base) + block_size(pending_order_q) <= LEAVES);

  a_free_count :
  assert property (alloc_update_free_count == expected_count);

  // The commit and a free share the write registers, and the prepare step
  // reads without forwarding, so no free may be in its last two stages then.
  a_commit_after_prepare :
  assert property (alloc_commit |-> $past(alloc_prepare));

  a_no_free_in_allocation :
  assert property (compute_valid || free_write |-> !alloc_prepare && !alloc_commit);

  a_commit_orders :
  assert property (alloc_commit |-> bitmap_write_request == commit_orders);

  a_write_owner :
  assert property (!alloc_commit && !free_write |-> bitmap_write_request == '0);

  a_taken_block_free :
  assert property (alloc_prepare |-> taken_block_free);

  // a split order is written from the base alone, so its word must be empty
  for (genvar m = RAM_ORDERS; m < ORDERS; m++) begin : g_flop_order
    a_split_word_empty :
    assert property (alloc_prepare && commit_orders[m] && m < int'(alloc_pick) |->
        bitmap_read_data[m] == '0);
  end

  // a RAM bitmap takes a read and a write at most every second cycle
  for (genvar m = 0; m < RAM_ORDERS; m++) begin : g_ram_order
    a_read_spacing :
    assert property (bitmap_read_request[m] |=> !bitmap_read_request[m]);

    a_write_spacing :
    assert property (bitmap_write_request[m] |=> !bitmap_write_request[m]);
  end

  c_alloc_fail :
  cover property (alloc_update_done && !alloc_update_ok);

  c_free_back_to_back :
  cover property (update_alloc_free ##1 update_alloc_free);

  c_ram_read_overlap :
  cover property (bitmap_read_request != '0 && compute_valid);

  c_free_merge :
  cover property (free_write && $countones(bitmap_write_request) >= 3);

endmodule

bind dmt_buddy_alloc dmt_buddy_checker #(
    .LEAVES    (LEAVES),
    .ORDER_MAX (ORDER_MAX),
    .RAM_ORDERS(RAM_ORDERS)
) u_dmt_buddy_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .alloc_update_ready     (alloc_update_ready),
    .update_alloc_request   (update_alloc_request),
    .update_alloc_order     (update_alloc_order),
    .alloc_update_done      (alloc_update_done),
    .alloc_update_ok        (alloc_update_ok),
    .alloc_update_base      (alloc_update_base),
    .alloc_update_free_ready(alloc_update_free_ready),
    .update_alloc_free      (update_alloc_free),
    .update_alloc_free_base (update_alloc_free_base),
    .update_alloc_free_order(update_alloc_free_order),
    .alloc_update_free_count(alloc_update_free_count),
    .alloc_prepare          (alloc_prepare),
    .alloc_commit           (alloc_commit),
    .alloc_pick             (alloc_pick_q),
    .compute_valid          (compute_valid),
    .compute_base           (compute_base),
    .compute_order          (compute_order),
    .compute_word           (compute_word),
    .free_write             (free_write_q),
    .bitmap_read_data       (bitmap_read_data),
    .bitmap_read_request    (bitmap_read_request),
    .bitmap_write_request   (bitmap_write_request)
);
