module dmt_buddy_block_env
  import dmt_lpm_pkg::*;
#(
    parameter int unsigned LEAVES = 16,
    parameter int unsigned ORDER_MAX = 4,
    localparam int unsigned ADDRESS_W = $clog2(LEAVES),
    localparam int unsigned ORDERS = ORDER_MAX + 1
) (
    input logic clk,
    input logic rst_n,

    // choices of the environment, free in the proof and random in simulation
    input logic                       env_request,
    input lpm_order_t                 env_request_order,
    input logic                       env_free,
    input logic       [ADDRESS_W-1:0] env_free_base,
    input lpm_order_t                 env_free_order
);

  localparam int unsigned WAIT_W = $clog2(LPM_ALLOC_CYCLES + 1);

  // done latency of an allocator without RAM
  localparam int unsigned GRANT_CYCLES = 6;
  localparam int unsigned REFUSE_CYCLES = 2;

  // A free keeps ready low until it is written back, two cycles after it.
  localparam int unsigned FREE_WRITE_CYCLES = 2;

  // allocator
  logic                                           alloc_update_ready;
  logic                                           update_alloc_request;
  lpm_order_t                                     update_alloc_order;
  logic                                           alloc_update_done;
  logic                                           alloc_update_ok;
  logic       [        ADDRESS_W-1:0]             alloc_update_base;
  logic                                           alloc_update_free_ready;
  logic                                           update_alloc_free;
  logic       [        ADDRESS_W-1:0]             update_alloc_free_base;
  lpm_order_t                                     update_alloc_free_order;
  logic       [ LPM_FREE_COUNT_W-1:0]             alloc_update_free_count;

  // caller
  logic                                           pending_q;
  lpm_order_t                                     pending_order_q;
  logic       [           WAIT_W-1:0]             wait_q;
  logic       [FREE_WRITE_CYCLES-1:0]             freed_q;
  lpm_order_t                                     counted_order_q;
  logic                                           free_recent;
  logic                                           alloc_running;
  logic                                           request_legal;
  logic                                           free_legal;
  logic                                           grant;

  // shadow: blocks handed out, by order and index
  logic       [           ORDERS-1:0][LEAVES-1:0] taken_q;
  logic       [           LEAVES-1:0]             leaf_free;
  logic       [           ORDERS-1:0][LEAVES-1:0] block_free;
  logic       [           ORDERS-1:0][LEAVES-1:0] block_maximal;
  logic       [ LPM_FREE_COUNT_W-1:0]             free_leaves;
  logic                                           expect_ok;
  logic       [        ADDRESS_W-1:0]             expect_base;
  logic                                           grant_aligned;
  logic                                           grant_in_free;
  logic                                           fail_allowed;
  logic                                           count_ok;
  logic                                           done_on_time;
  logic                                           everything_free;
  logic                                           granted_q;

  function automatic logic aligned(logic [ADDRESS_W-1:0] base, lpm_order_t order);
    return (base & ~({ADDRESS_W{1'b1}} << order)) == '0;
  endfunction

  dmt_buddy_alloc #(
      .LEAVES   (LEAVES),
      .ORDER_MAX(ORDER_MAX)
  ) u_alloc (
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
      .alloc_update_free_count(alloc_update_free_count)
  );

  // free leaves and free blocks of the shadow
  always_comb begin
    for (int leaf = 0; leaf < LEAVES; leaf++) begin
      leaf_free[leaf] = 1'b1;
      for (int m = 0; m < ORDERS; m++) begin
        if (taken_q[m][leaf>>m]) begin
          leaf_free[leaf] = 1'b0;
        end
      end
    end
    block_free = '0;
    for (int m = 0; m < ORDERS; m++) begin
      for (int index = 0; index < (LEAVES >> m); index++) begin
        block_free[m][index] = (m == 0) ? leaf_free[index] :
            block_free[m-1][2*index] && block_free[m-1][2*index+1];
      end
    end
    block_maximal = '0;
    for (int m = 0; m < ORDERS; m++) begin
      for (int index = 0; index < (LEAVES >> m); index++) begin
        block_maximal[m][index] = block_free[m][index] &&
            (m == ORDER_MAX || !block_free[(m+1)%ORDERS][index>>1]);
      end
    end
  end

  always_comb begin
    free_leaves = '0;
    for (int leaf = 0; leaf < LEAVES; leaf++) begin
      free_leaves = free_leaves + LPM_FREE_COUNT_W'(leaf_free[leaf]);
    end
  end

  assign everything_free = leaf_free == '1;

  // The allocator takes the lowest free block of the smallest order that
  // fits and splits it, which leaves the granted block at its base.
  always_comb begin
    expect_ok   = 1'b0;
    expect_base = '0;
    for (int m = ORDERS - 1; m >= 0; m--) begin
      if (m >= int'(pending_order_q) && block_maximal[m] != '0) begin
        expect_ok = 1'b1;
        for (int index = (LEAVES >> m) - 1; index >= 0; index--) begin
          if (block_maximal[m][index]) begin
            expect_base = ADDRESS_W'(index << m);
          end
        end
      end
    end
  end

  // requests only while ready, frees only of blocks handed out and never
  // while an allocation runs
  assign alloc_running = pending_q && !alloc_update_done;
  assign request_legal = alloc_update_ready && int'(env_request_order) <= ORDER_MAX;
  assign update_alloc_request = env_request && request_legal;
  assign update_alloc_order = env_request_order;

  assign free_legal = alloc_update_free_ready && !alloc_running && !update_alloc_request &&
      int'(env_free_order) <= ORDER_MAX && aligned(
      env_free_base, env_free_order
  ) && taken_q[env_free_order][env_free_base>>env_free_order];
  assign update_alloc_free = env_free && free_legal;
  assign update_alloc_free_base = env_free_base;
  assign update_alloc_free_order = env_free_order;

  assign grant = alloc_update_done && alloc_update_ok && pending_q;
  assign free_recent = freed_q != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
      wait_q    <= '0;
      freed_q   <= '0;
    end else begin
      freed_q <= FREE_WRITE_CYCLES'({freed_q, update_alloc_free});
      if (update_alloc_request) begin
        pending_q <= 1'b1;
        wait_q    <= '0;
      end else if (alloc_update_done) begin
        pending_q <= 1'b0;
      end else if (pending_q && wait_q != '1) begin
        wait_q <= wait_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (update_alloc_request) begin
      pending_order_q <= update_alloc_order;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q <= '0;
    end else begin
      if (grant) begin
        taken_q[pending_order_q][alloc_update_base>>pending_order_q] <= 1'b1;
      end
      if (update_alloc_free) begin
        taken_q[update_alloc_free_order][update_alloc_free_base>>update_alloc_free_order] <= 1'b0;
      end
    end
  end

  // some block was handed out before
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      granted_q <= 1'b0;
    end else if (grant) begin
      granted_q <= 1'b1;
    end
  end

  // properties of a grant and of a failed request
  assign grant_aligned = aligned(
      alloc_update_base, pending_order_q
  ) && int'(alloc_update_base) + (1 << pending_order_q) <= LEAVES;
  assign grant_in_free = block_free[pending_order_q][alloc_update_base>>pending_order_q];
  assign fail_allowed = block_free[pending_order_q] == '0;

  assign done_on_time = wait_q == WAIT_W'((alloc_update_ok ? GRANT_CYCLES : REFUSE_CYCLES) - 1);

  // An allocation counts from its done pulse and a free from the second
  // cycle after its request.
  always_ff @(posedge clk) begin
    counted_order_q <= update_alloc_free_order;
  end

  assign count_ok = alloc_update_free_count ==
      free_leaves - (grant ? LPM_FREE_COUNT_W'(1) << pending_order_q : '0) -
      (freed_q[0] ? LPM_FREE_COUNT_W'(1) << counted_order_q : '0);

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      a_grant_aligned : assert (!grant || grant_aligned);
      a_grant_in_free : assert (!grant || grant_in_free);
      a_fail_allowed : assert (!(alloc_update_done && !alloc_update_ok) || fail_allowed);
      a_grant_first_fit :
      assert (!alloc_update_done || (alloc_update_ok == expect_ok &&
                                     (!alloc_update_ok || alloc_update_base == expect_base)));
      a_top_after_all_freed :
      assert (!(alloc_update_done && everything_free && int'(pending_order_q) == ORDER_MAX) ||
              alloc_update_ok);
      a_free_count : assert (count_ok);
      a_done_pending : assert (!alloc_update_done || pending_q);
      a_ok_with_done : assert (!alloc_update_ok || alloc_update_done);
      a_done_in_time :
      assert (!pending_q || alloc_update_done || wait_q < WAIT_W'(GRANT_CYCLES - 1));
      a_done_latency : assert (!alloc_update_done || done_on_time);
      a_ready_idle : assert (!alloc_update_ready || !alloc_running);
      a_ready_returns : assert (alloc_running || free_recent || alloc_update_ready);
      a_free_ready_returns : assert (alloc_running || alloc_update_free_ready);
    end
  end

  // Induction strengthening: the stored bitmaps hold the maximal free blocks
  // of the shadow, and each summary tells whether its word was empty one
  // cycle before. A free reaches the bitmaps two cycles after it, so the last
  // two frees are taken back out of the shadow for the compare. The split is
  // stored in the cycle of the done pulse, one cycle before the shadow takes
  // the granted block, so the compare adds that block.
`ifdef FORMAL_INDUCTION
  localparam int unsigned WORD_W = 64;
  localparam int unsigned CODE_W = 2;

  logic       [FREE_WRITE_CYCLES-1:0][ADDRESS_W-1:0] freed_base_q;
  lpm_order_t [FREE_WRITE_CYCLES-1:0]                freed_order_q;
  logic       [           ORDERS-1:0]                words_any_q;
  logic       [           ORDERS-1:0][   LEAVES-1:0] word_taken;
  logic       [           ORDERS-1:0][   LEAVES-1:0] word_expect;
  logic       [           ORDERS-1:0][   LEAVES-1:0] stored;
  logic       [           ORDERS-1:0]                stored_summary;
  logic                                              shadow_disjoint;
  logic                                              words_ok;
  logic                                              summaries_ok;
  logic       [           ORDERS-1:0]                write_clean;
  logic       [           ORDERS-1:0]                write_forward;
  logic                                              write_in_use;

  function automatic logic [ORDERS-1:0][LEAVES-1:0] maximal(logic [ORDERS-1:0][LEAVES-1:0] taken);
    logic [LEAVES-1:0] free;
    logic [ORDERS-1:0][LEAVES-1:0] whole;
    logic [ORDERS-1:0][LEAVES-1:0] result;
    for (int leaf = 0; leaf < LEAVES; leaf++) begin
      free[leaf] = 1'b1;
      for (int m = 0; m < ORDERS; m++) begin
        if (taken[m][leaf>>m]) begin
          free[leaf] = 1'b0;
        end
      end
    end
    whole  = '0;
    result = '0;
    for (int m = 0; m < ORDERS; m++) begin
      for (int index = 0; index < (LEAVES >> m); index++) begin
        whole[m][index] = (m == 0) ? free[index] : whole[m-1][2*index] && whole[m-1][2*index+1];
      end
    end
    for (int m = 0; m < ORDERS; m++) begin
      for (int index = 0; index < (LEAVES >> m); index++) begin
        result[m][index] = whole[m][index] && (m == ORDER_MAX || !whole[(m+1)%ORDERS][index>>1]);
      end
    end
    return result;
  endfunction

  always_ff @(posedge clk) begin
    freed_base_q  <= {freed_base_q, update_alloc_free_base};
    freed_order_q <= {freed_order_q, update_alloc_free_order};
    for (int m = 0; m < ORDERS; m++) begin
      words_any_q[m] <= stored[m] != '0;
    end
  end

  always_comb begin
    word_taken = taken_q;
    for (int s = 0; s < FREE_WRITE_CYCLES; s++) begin
      if (freed_q[s]) begin
        word_taken[freed_order_q[s]][freed_base_q[s]>>freed_order_q[s]] = 1'b1;
      end
    end
    if (grant) begin
      word_taken[pending_order_q][alloc_update_base>>pending_order_q] = 1'b1;
    end
  end

  assign word_expect = maximal(word_taken);

  // Orders in flops come in pairs from order 0 up, with a two-bit code per
  // block of the upper order, and an order left over has a bitmap of its own.
  for (genvar m = 0; m < ORDERS; m++) begin : g_stored
    localparam int unsigned BITS = LEAVES >> m;

    assign write_forward[m] = u_alloc.g_order[m].forward_q;

    if (m % 2 == 0 && m < ORDER_MAX) begin : g_pair
      localparam int unsigned CODES = (BITS / 2 < WORD_W / CODE_W) ? BITS / 2 : WORD_W / CODE_W;

      always_comb begin
        stored[m]   = '0;
        stored[m+1] = '0;
        for (int index = 0; index < BITS / 2; index++) begin
          logic [CODE_W-1:0] code;
          code = u_alloc.g_order[m].g_pair.u_pair.rows_q[index/CODES][index%CODES];
          stored[m][2*index] = code == 2'b01;
          stored[m][2*index+1] = code == 2'b10;
          stored[m+1][index] = code == 2'b11;
        end
      end

      assign stored_summary[m]   = u_alloc.g_order[m].g_pair.u_pair.lower_summary_q != '0;
      assign stored_summary[m+1] = u_alloc.g_order[m].g_pair.u_pair.upper_summary_q != '0;

      // The summaries are taken from the write registers, not from the codes,
      // so these must hold words that a code can store.
      always_comb begin
        logic [WORD_W-1:0] lower;
        logic [WORD_W-1:0] upper;
        lower = u_alloc.g_order[m].write_data_q;
        upper = u_alloc.g_order[m+1].write_data_q;
        write_clean[m] = (lower >> (2 * CODES)) == '0;
        write_clean[m+1] = (upper >> CODES) == '0;
        for (int index = 0; index < CODES; index++) begin
          if ($countones({upper[index], lower[2*index+1], lower[2*index]}) > 1) begin
            write_clean[m+1] = 1'b0;
          end
        end
      end

    end else if (m % 2 == 0) begin : g_single
      always_comb begin
        stored[m] = '0;
        for (int index = 0; index < BITS; index++) begin
          stored[m][index] = u_alloc.g_order[m].g_single.u_bitmap.g_flops.words_q[index/WORD_W][index%WORD_W];
        end
      end

      assign stored_summary[m] = u_alloc.g_order[m].g_single.u_bitmap.summary_q != '0;

      assign write_clean[m] = BITS >= WORD_W || (u_alloc.g_order[m].write_data_q >> BITS) == '0;
    end
  end

  // no block of the shadow lies inside another
  always_comb begin
    shadow_disjoint = 1'b1;
    for (int m = 0; m < ORDERS; m++) begin
      for (int index = 0; index < (LEAVES >> m); index++) begin
        for (int above = m + 1; above < ORDERS; above++) begin
          if (taken_q[m][index] && taken_q[above][index>>(above-m)]) begin
            shadow_disjoint = 1'b0;
          end
        end
      end
    end
  end

  assign words_ok = stored == word_expect;

  // every write register is loaded together, and a write or forward uses it
  assign write_in_use = u_alloc.write_request_q != '0 || write_forward != '0;

  always_comb begin
    summaries_ok = 1'b1;
    for (int m = 0; m < ORDERS; m++) begin
      summaries_ok = summaries_ok && stored_summary[m] == words_any_q[m];
    end
  end

  always_comb begin
    if (rst_n) begin
      a_shadow_disjoint : assert (shadow_disjoint);
      a_words_match_shadow : assert (words_ok);
      a_summaries_match_shadow : assert (summaries_ok);
      a_write_data_clean : assert (!write_in_use || write_clean == '1);
    end
  end
`endif

  always_comb begin
    if (rst_n) begin
      c_grant_split :
      cover (grant && !block_maximal[pending_order_q][alloc_update_base>>pending_order_q]);
      c_fail_fragmented :
      cover (alloc_update_done && !alloc_update_ok && free_leaves >= (1 << pending_order_q));
      c_top_after_all_freed :
      cover (grant && granted_q && everything_free && int'(pending_order_q) == ORDER_MAX);
      c_free_merge :
      cover (update_alloc_free && int'(update_alloc_free_order) < ORDER_MAX &&
             block_free[update_alloc_free_order][(update_alloc_free_base>>update_alloc_free_order)^1]);
      c_free_back_to_back : cover (update_alloc_free && freed_q[0]);
      c_free_with_done : cover (update_alloc_free && alloc_update_done);
    end
  end
`endif

endmodule
