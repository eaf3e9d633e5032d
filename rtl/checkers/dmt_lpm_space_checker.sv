module dmt_lpm_space_checker
  import dmt_lpm_pkg::*;
#(
    parameter int unsigned LEAVES = 2048,
    parameter int unsigned ORDER_MAX = 8,
    parameter bit RESERVE = 1'b1,
    localparam int unsigned ORDERS = ORDER_MAX + 1,
    localparam int unsigned ADDRESS_W = $clog2(LEAVES)
) (
    input logic clk,
    input logic rst_n,

    input logic                                             space_update_settled,
    input logic                                             update_space_keep,
    input logic                                             delete_q,
    input logic                                             fallback_q,
    input logic                                             array_taken_q,
    input logic       [ADDRESS_W-1:0]                       array_base_q,
    input logic                                             update_space_query,
    input logic       [ADDRESS_W-1:0]                       update_space_query_base,
    input logic                                             space_update_private,
    input logic                                             space_update_reserve,
    input logic                                             space_update_trimmed,
    input logic                                             update_space_walk,
    input logic                                             update_space_sweep,
    input logic                                             update_space_allocated,
    input lpm_order_t                                       update_space_allocated_order,
    input logic                                             update_space_allocated_reserve,
    input logic                                             update_space_retired,
    input lpm_order_t                                       update_space_retired_order,
    input logic                                             update_space_walk_end,
    input logic                                             pending_q,
    input logic                                             scan_q,
    input lpm_slot_e  [   ORDERS-1:0]                       slot_q,
    input logic       [   ORDERS-1:0][LPM_FREE_COUNT_W-1:0] count_q
);

  logic keep;
  logic [ORDERS-1:0] taken;
  logic [ORDERS-1:0] matched;
  logic mark_set;
  logic [LEAVES-1:0] marks_q;
  logic expected_q;
  logic query_known_q;
  logic [1:0] query_age_q;

  assign keep = space_update_settled && update_space_keep;
  assign mark_set = keep && (array_taken_q || fallback_q);

  // reference marks, one flop per base
  /* verilator lint_off WIDTHCONCAT */
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marks_q <= '0;
    end else if (update_space_walk_end) begin
      marks_q <= '0;
    end else if (mark_set) begin
      marks_q[array_base_q] <= 1'b1;
    end
  end
  /* verilator lint_on WIDTHCONCAT */

  // answer due two cycles after a query
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      query_age_q <= '0;
    end else begin
      query_age_q <= {query_age_q[0], update_space_query};
    end
  end

  always_ff @(posedge clk) begin
    if (update_space_query) begin
      expected_q <= marks_q[update_space_query_base];
      query_known_q <= !$isunknown(update_space_query_base);
    end
  end

  always_comb begin
    for (int o = 0; o < ORDERS; o++) begin
      taken[o]   = slot_q[o] == SLOT_TAKEN;
      matched[o] = (slot_q[o] == SLOT_HELD) == (count_q[o] != '0);
    end
  end

  default clocking @(posedge clk);
  endclocking

  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  // reserve blocks go only to deletes
  a_reserve_for_delete :
  assert property (keep && fallback_q |-> delete_q);

  if (!RESERVE) begin : g_no_reserve
    a_no_reserve :
    assert property (!space_update_reserve && slot_q == '0);
  end

  a_trimmed_from_reserve :
  assert property (space_update_trimmed |-> space_update_reserve);

  // a rollback returns a reserve block to the slot it came from
  a_return_to_taken :
  assert property (
      update_space_walk && !update_space_sweep && update_space_allocated &&
      update_space_allocated_reserve |-> slot_q[update_space_allocated_order] == SLOT_TAKEN);

  // the committed set holds every array a sweep counts out
  a_count_positive :
  assert property (
      update_space_walk && update_space_sweep && update_space_retired |->
      count_q[update_space_retired_order] != '0);

  // every taken slot is refilled or given back by the end of the walk
  a_walk_end_untaken :
  assert property (update_space_walk_end |-> taken == '0);

  // after the release, a block is held for exactly the orders in use
  a_reserve_matches_arrays :
  assert property ($fell(scan_q) |-> &matched);

  // the free counts settle within 24 cycles of the end of a walk
  a_release_in_time :
  assert property (update_space_walk_end |-> ##[1:23] !scan_q && !pending_q);

  a_scan_after_walk :
  assert property (scan_q |-> !update_space_walk);

  // private marks
  // levels below the path have no array, so their bases are unknown
  a_private_answer :
  assert property (query_age_q[1] && query_known_q |-> space_update_private == expected_q);

  a_private_query_held :
  assert property (query_age_q[0] |-> $stable(update_space_query_base) && !update_space_walk_end);

  a_mark_port_shared :
  assert property ($onehot0(
      {update_space_query, mark_set, update_space_walk}
  ) && !(mark_set && update_space_walk_end));

  a_mark_settled :
  assert property (mark_set |=> !(update_space_query || mark_set || update_space_walk) [* 2]);

  for (genvar o = 0; o < ORDERS; o++) begin : g_order
    a_taken_after_delete :
    assert property (slot_q[o] == SLOT_TAKEN && $past(
        slot_q[o]
    ) != SLOT_TAKEN |-> $past(
        keep && fallback_q && delete_q
    ));
  end

  c_fallback :
  cover property (keep && fallback_q);

  c_trimmed :
  cover property (keep && space_update_trimmed);

  c_return :
  cover property (update_space_walk && !update_space_sweep && update_space_allocated_reserve);

  c_private_answer :
  cover property (query_age_q[1] && query_known_q && expected_q);

  c_second_free :
  cover property (pending_q);

endmodule

bind dmt_lpm_space dmt_lpm_space_checker #(
    .LEAVES   (LEAVES),
    .ORDER_MAX(ORDER_MAX),
    .RESERVE  (RESERVE)
) u_dmt_lpm_space_checker (
    .clk                           (clk),
    .rst_n                         (rst_n),
    .space_update_settled          (space_update_settled),
    .update_space_keep             (update_space_keep),
    .delete_q                      (delete_q),
    .fallback_q                    (fallback_q),
    .array_taken_q                 (array_taken_q),
    .array_base_q                  (array_base_q),
    .update_space_query            (update_space_query),
    .update_space_query_base       (update_space_query_base),
    .space_update_private          (space_update_private),
    .space_update_reserve          (space_update_reserve),
    .space_update_trimmed          (space_update_trimmed),
    .update_space_walk             (update_space_walk),
    .update_space_sweep            (update_space_sweep),
    .update_space_allocated        (update_space_allocated),
    .update_space_allocated_order  (update_space_allocated_order),
    .update_space_allocated_reserve(update_space_allocated_reserve),
    .update_space_retired          (update_space_retired),
    .update_space_retired_order    (update_space_retired_order),
    .update_space_walk_end         (update_space_walk_end),
    .pending_q                     (pending_q),
    .scan_q                        (scan_q),
    .slot_q                        (slot_q),
    .count_q                       (count_q)
);
