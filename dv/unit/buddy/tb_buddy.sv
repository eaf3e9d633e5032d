module tb_buddy #(
    parameter int unsigned LEAVES = 2048,
    parameter int unsigned ORDER_MAX = 8
);
  import dmt_lpm_pkg::*;

  localparam int unsigned ADDRESS_W = $clog2(LEAVES);
  localparam int unsigned DONE_CYCLES_MAX = 12;
  localparam int unsigned INIT_CYCLES_MAX = 20_000;
  localparam int unsigned WAIT_CYCLES_MAX = 500;
  localparam longint WATCHDOG_CYCLES = 4_000_000;

  logic                              clk;
  logic                              rst_n;
  logic                              alloc_update_ready;
  logic                              update_alloc_request;
  lpm_order_t                        update_alloc_order;
  logic                              alloc_update_done;
  logic                              alloc_update_ok;
  logic       [       ADDRESS_W-1:0] alloc_update_base;
  logic                              alloc_update_free_ready;
  logic                              update_alloc_free;
  logic       [       ADDRESS_W-1:0] update_alloc_free_base;
  lpm_order_t                        update_alloc_free_order;
  logic       [LPM_FREE_COUNT_W-1:0] alloc_update_free_count;

  dmt_buddy_alloc #(
      .LEAVES   (LEAVES),
      .ORDER_MAX(ORDER_MAX)
  ) u_dut (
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

  typedef struct {
    int base;
    int order;
  } block_t;

  // per-leaf model: full[j][i] is set while every leaf of block i of order j is free, and a
  // maximal block is a full one whose parent is not, which is the block an allocation takes
  bit     leaf_taken        [     LEAVES];
  bit     full              [ORDER_MAX+1] [LEAVES];
  bit     maximal           [ORDER_MAX+1] [int];
  int     model_free;
  block_t live              [          $];

  // driver and checker state
  string  test_name;
  int     errors;
  longint cycle;
  bit     initialized;
  bit     alloc_running;
  longint request_cycle;
  int     request_order;
  bit     predicted_ok;
  int     predicted_base;
  bit     result_ok;
  int     result_base;
  int     free_ready_low;

  // figures
  int     allocations_ok    [ORDER_MAX+1];
  int     allocations_failed[ORDER_MAX+1];
  int     frees;
  int     buddy_merges;
  int     adjacent_frees;
  int     done_cycles_max;
  longint init_cycles;
  int     resets;

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  // model

  function automatic void refresh(int order, int index);
    bit is_maximal;
    if (index < 0 || index >= int'(LEAVES >> order)) return;
    is_maximal = full[order][index] && (order == int'(ORDER_MAX) || !full[order+1][index>>1]);
    if (is_maximal) maximal[order][index] = 1'b1;
    else if (maximal[order].exists(index)) maximal[order].delete(index);
  endfunction

  function automatic void touch(int base, int order);
    for (int j = 0; j <= order; j++)
    for (int i = base >> j; i < (base + (1 << order)) >> j; i++) refresh(j, i);
    for (int j = order; j <= int'(ORDER_MAX); j++) begin
      refresh(j, base >> j);
      refresh(j, (base >> j) ^ 1);
    end
  endfunction

  function automatic void model_reset();
    for (int leaf = 0; leaf < int'(LEAVES); leaf++) leaf_taken[leaf] = 1'b0;
    for (int j = 0; j <= int'(ORDER_MAX); j++) begin
      maximal[j].delete();
      for (int i = 0; i < int'(LEAVES >> j); i++) full[j][i] = 1'b1;
    end
    for (int i = 0; i < int'(LEAVES >> ORDER_MAX); i++) maximal[ORDER_MAX][i] = 1'b1;
    model_free = LEAVES;
    live.delete();
  endfunction

  function automatic void model_take(int base, int order);
    for (int leaf = base; leaf < base + (1 << order); leaf++) begin
      if (leaf_taken[leaf])
        fail($sformatf("block %0d of order %0d overlaps a live block at leaf %0d", base, order, leaf
             ));
      leaf_taken[leaf] = 1'b1;
    end
    for (int j = 0; j <= order; j++)
    for (int i = base >> j; i < (base + (1 << order)) >> j; i++) full[j][i] = 1'b0;
    for (int j = order + 1; j <= int'(ORDER_MAX); j++) full[j][base>>j] = 1'b0;
    touch(base, order);
    model_free -= 1 << order;
    live.push_back('{base: base, order: order});
  endfunction

  function automatic void model_release(int base, int order);
    int index = -1;
    foreach (live[i]) if (live[i].base == base && live[i].order == order) index = i;
    if (index < 0) begin
      fail($sformatf("bench frees block %0d of order %0d, which is not live", base, order));
      return;
    end
    live.delete(index);
    for (int leaf = base; leaf < base + (1 << order); leaf++) leaf_taken[leaf] = 1'b0;
    for (int j = 0; j <= order; j++)
    for (int i = base >> j; i < (base + (1 << order)) >> j; i++) full[j][i] = 1'b1;
    for (int j = order + 1; j <= int'(ORDER_MAX); j++) begin
      int i = base >> j;
      full[j][i] = full[j-1][2*i] && full[j-1][2*i+1];
    end
    touch(base, order);
    model_free += 1 << order;
  endfunction

  // the lowest maximal block of the smallest order that fits, split down to the request
  function automatic bit predict(int order, output int base);
    base = 0;
    for (int j = order; j <= int'(ORDER_MAX); j++) begin
      int index;
      if (maximal[j].first(index)) begin
        base = index << j;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // an aligned region of the order with no taken leaf, found by brute force
  function automatic bit region_free(int order);
    for (int base = 0; base < int'(LEAVES); base += 1 << order) begin
      bit clear = 1'b1;
      for (int leaf = base; leaf < base + (1 << order) && clear; leaf++)
      if (leaf_taken[leaf]) clear = 1'b0;
      if (clear) return 1'b1;
    end
    return 1'b0;
  endfunction

  // one cycle: inputs driven in the last one were taken at the edge in between
  task automatic tick();
    int counted_late = 0;

    @(negedge clk);
    cycle++;
    if (!rst_n) return;

    if (update_alloc_request) begin
      update_alloc_request = 1'b0;
      alloc_running = 1'b1;
    end
    if (update_alloc_free) begin
      update_alloc_free = 1'b0;
      model_release(int'(update_alloc_free_base), int'(update_alloc_free_order));
      counted_late = 1 << update_alloc_free_order;
      frees++;
    end

    if ($isunknown({alloc_update_ready, alloc_update_done, alloc_update_free_ready}))
      fail("ready, done or free ready is unknown after reset");
    if (!initialized) begin
      if (alloc_update_done) fail("done before the allocator was ready");
      if (alloc_update_ready !== 1'b1) return;
      initialized = 1'b1;
    end

    // allocation result
    if (alloc_update_done) begin
      if (!alloc_running) fail("done with no allocation running");
      else begin
        int latency = int'(cycle - request_cycle);
        int base = int'(alloc_update_base);
        alloc_running = 1'b0;
        if (latency > done_cycles_max) done_cycles_max = latency;
        if (latency > int'(DONE_CYCLES_MAX))
          fail($sformatf("done %0d cycles after the request of order %0d", latency, request_order));
        result_ok   = alloc_update_ok;
        result_base = base;
        if (alloc_update_ok !== predicted_ok)
          fail($sformatf(
               "allocation of order %0d gave ok=%b, the model has %s free block of that order or above (%0d leaves free)",
               request_order,
               alloc_update_ok,
               predicted_ok ? "a" : "no",
               model_free
               ));
        if (alloc_update_ok === 1'b1) begin
          allocations_ok[request_order]++;
          if ($isunknown(alloc_update_base)) fail("allocated base is unknown");
          else if (base % (1 << request_order) != 0)
            fail($sformatf("base %0d is not aligned to order %0d", base, request_order));
          else if (base + (1 << request_order) > int'(LEAVES))
            fail($sformatf(
                 "block %0d of order %0d runs past %0d leaves", base, request_order, LEAVES));
          else begin
            if (predicted_ok && base != predicted_base)
              fail($sformatf(
                   "order %0d allocated at %0d, the first free block of the smallest order gives %0d",
                   request_order,
                   base,
                   predicted_base
                   ));
            model_take(base, request_order);
          end
        end else allocations_failed[request_order]++;
      end
    end else if (alloc_running && cycle - request_cycle > DONE_CYCLES_MAX + 2) begin
      fail($sformatf("no done for the request of order %0d", request_order));
      alloc_running = 1'b0;
      result_ok = 1'b0;
    end

    // handshake rules
    if (alloc_running && alloc_update_ready) fail("ready is high while an allocation runs");
    if (!alloc_running && !alloc_update_done && !alloc_update_free_ready) begin
      free_ready_low++;
      if (free_ready_low >= 2) fail("free ready low for two cycles with no allocation running");
    end else free_ready_low = 0;

    // a free reaches the count a cycle after the model
    if (alloc_update_free_count !== LPM_FREE_COUNT_W'(model_free - counted_late))
      fail($sformatf(
           "free count %0d, the model has %0d", alloc_update_free_count, model_free - counted_late
           ));
  endtask

  // driver

  task automatic wait_for(bit free_side);
    int waited = 0;
    string what = free_side ? "free ready" : "ready";
    while ((free_side ? alloc_update_free_ready : alloc_update_ready) !== 1'b1 || alloc_running)
    begin
      tick();
      waited++;
      if (waited > int'(WAIT_CYCLES_MAX)) begin
        fail($sformatf("%s stays low for %0d cycles", what, WAIT_CYCLES_MAX));
        break;
      end
    end
  endtask

  task automatic allocate(int order, output bit ok, output int base);
    wait_for(1'b0);
    predicted_ok = predict(order, predicted_base);
    if (predicted_ok !== region_free(order))
      fail($sformatf("bench model disagrees with itself on order %0d", order));
    request_order = order;
    request_cycle = cycle;
    update_alloc_order = lpm_order_t'(order);
    update_alloc_request = 1'b1;
    tick();
    while (alloc_running && rst_n) tick();
    ok   = result_ok && rst_n;
    base = result_base;
  endtask

  task automatic free_block(int base, int order);
    wait_for(1'b1);
    update_alloc_free_base = ADDRESS_W'(base);
    update_alloc_free_order = lpm_order_t'(order);
    update_alloc_free = 1'b1;
    tick();
  endtask

  // two frees presented in adjacent cycles where free ready allows it
  task automatic free_pair(block_t first, block_t second);
    longint first_cycle;
    free_block(first.base, first.order);
    first_cycle = cycle;
    free_block(second.base, second.order);
    if (cycle == first_cycle + 1) adjacent_frees++;
  endtask

  task automatic reset_dut(int low_cycles);
    longint released;
    @(negedge clk);
    rst_n = 1'b0;
    update_alloc_request = 1'b0;
    update_alloc_free = 1'b0;
    alloc_running = 1'b0;
    initialized = 1'b0;
    free_ready_low = 0;
    model_reset();
    repeat (low_cycles) tick();
    rst_n = 1'b1;
    released = cycle;
    while (!initialized && cycle - released < INIT_CYCLES_MAX) tick();
    if (!initialized) fail($sformatf("ready still low %0d cycles after reset", INIT_CYCLES_MAX));
    if (cycle - released > init_cycles) init_cycles = cycle - released;
    resets++;
  endtask

  function automatic int random_order();
    int roll = $urandom_range(0, 99);
    if (roll < 30) return 0;
    if (roll < 45) return int'(ORDER_MAX);
    return $urandom_range(0, ORDER_MAX);
  endfunction

  function automatic int buddy_of(int index);
    foreach (live[i])
    if (live[i].order == live[index].order && live[i].base == (live[index].base ^ (1 << live[index].order)))
      return i;
    return -1;
  endfunction

  // phases

  // buddies of every order taken from a fresh state, freed back to back and taken merged
  task automatic phase_buddies();
    for (int order = 0; order < int'(ORDER_MAX); order++) begin
      bit ok_low;
      bit ok_high;
      bit ok_merged;
      int low;
      int high;
      int merged;
      allocate(order, ok_low, low);
      allocate(order, ok_high, high);
      if (!ok_low || !ok_high || (low ^ high) != (1 << order)) begin
        fail(
            $sformatf(
            "order %0d twice from a fresh state gave %0d and %0d, not two buddies", order, low, high
            ));
        continue;
      end
      free_pair('{base: high, order: order}, '{base: low, order: order});
      allocate(order + 1, ok_merged, merged);
      if (!ok_merged || merged != (low & ~((2 << order) - 1)))
        fail($sformatf(
             "order %0d after freeing buddies %0d and %0d gave ok=%b base %0d",
             order + 1,
             low,
             high,
             ok_merged,
             merged
             ));
      else buddy_merges++;
      free_block(merged, order + 1);
    end
  endtask

  task automatic phase_random(int operations, int reset_at);
    for (int step = 0; step < operations; step++) begin
      int roll = $urandom_range(0, 99);

      // allocations lead until a quarter of the leaves is left, so frees meet a crowded map
      bit take = $urandom_range(0, 99) < (model_free > int'(LEAVES / 4) ? 75 : 30);
      if (step == reset_at) begin
        fork
          begin
            if (live.size() > 0 && roll < 50) begin
              block_t victim = live[$urandom_range(0, live.size()-1)];
              free_block(victim.base, victim.order);
            end else begin
              bit ok;
              int base;
              allocate(random_order(), ok, base);
            end
          end
          begin
            repeat ($urandom_range(1, 6)) @(negedge clk);
          end
        join_any
        disable fork;
        $display("MEASURE buddy reset_in_traffic step=%0d cycle=%0d live=%0d", step, cycle,
                 live.size());
        reset_dut($urandom_range(1, 5));
      end else if (live.size() == 0 || take) begin
        bit ok;
        int base;
        allocate(random_order(), ok, base);
      end else if (roll < 30 && ORDER_MAX > 0) begin
        // free a pair of live buddies back to back and take the merged block
        int first = $urandom_range(0, live.size() - 1);
        int second = -1;
        for (int tries = 0; tries < 8 && second < 0; tries++) begin
          first  = $urandom_range(0, live.size() - 1);
          second = live[first].order < int'(ORDER_MAX) ? buddy_of(first) : -1;
        end
        if (second >= 0) begin
          bit ok;
          int base;
          block_t low = live[first];
          block_t high = live[second];
          free_pair(low, high);
          allocate(low.order + 1, ok, base);
          if (ok) buddy_merges++;
        end
      end else if (roll < 70) begin
        block_t victim = live[$urandom_range(0, live.size()-1)];
        free_block(victim.base, victim.order);
      end else begin
        // a burst of frees on consecutive free-ready cycles
        int count = $urandom_range(2, 6);
        for (int i = 0; i < count && live.size() > 0; i++) begin
          block_t victim = live[$urandom_range(0, live.size()-1)];
          free_block(victim.base, victim.order);
        end
      end
    end
  endtask

  // every order taken until it fails, largest first, then everything freed
  task automatic phase_exhaust();
    for (int order = ORDER_MAX; order >= 0; order--) begin
      bit ok = 1'b1;
      int base;
      while (ok && errors == 0) allocate(order, ok, base);
    end
    if (model_free != 0) fail($sformatf("%0d leaves still free after exhaustion", model_free));
    for (int order = 0; order <= int'(ORDER_MAX); order++) begin
      bit ok;
      int base;
      allocate(order, ok, base);
      if (ok) fail($sformatf("order %0d allocated with every leaf taken", order));
    end
    $display("MEASURE buddy exhausted live_blocks=%0d", live.size());
    live.shuffle();
    while (live.size() > 0) begin
      block_t victim = live[0];
      free_block(victim.base, victim.order);
    end
    begin
      bit ok;
      int base;
      allocate(ORDER_MAX, ok, base);
      if (!ok || base != 0)
        fail($sformatf("after freeing everything order %0d gave ok=%b base %0d", ORDER_MAX, ok, base
             ));
      free_block(base, ORDER_MAX);
    end
  endtask

  // a random fragmented state run into exhaustion at every order
  task automatic phase_fragment(int operations);
    phase_random(operations, -1);
    for (int order = ORDER_MAX; order >= 0; order--) begin
      bit ok = 1'b1;
      int base;
      while (ok && errors == 0) allocate(order, ok, base);
    end
    while (live.size() > 0) begin
      block_t victim = live[$urandom_range(0, live.size()-1)];
      free_block(victim.base, victim.order);
    end
  endtask

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    int operations;
    operations = LEAVES >= 16384 ? 3000 : 4000;
    if (!$value$plusargs("test=%s", test_name)) test_name = "buddy";
    void'($value$plusargs("operations=%d", operations));
    $display("TEST STARTED %s", test_name);
    errors = 0;
    cycle = 0;
    update_alloc_request = 1'b0;
    update_alloc_order = '0;
    update_alloc_free = 1'b0;
    update_alloc_free_base = '0;
    update_alloc_free_order = '0;

    // A random start state needs a falling reset edge, not a reset low from time zero, so the
    // reset is held high for two edges with the assertions off.
    $assertoff;
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    fork
      reset_dut(4);
      begin
        @(negedge rst_n);
        $asserton;
      end
    join
    if (alloc_update_free_count !== LPM_FREE_COUNT_W'(LEAVES))
      fail($sformatf("free count %0d after reset", alloc_update_free_count));

    phase_buddies();
    phase_random(operations, $urandom_range(operations / 4, operations / 2));
    phase_exhaust();
    phase_fragment(operations / 2);

    repeat (4) tick();
    $display("MEASURE buddy leaves=%0d order_max=%0d cycles=%0d init_cycles=%0d resets=%0d",
             LEAVES, ORDER_MAX, cycle, init_cycles, resets);
    $display(
        "MEASURE buddy frees=%0d merges_checked=%0d adjacent_free_pairs=%0d done_cycles_max=%0d",
        frees, buddy_merges, adjacent_frees, done_cycles_max);
    for (int order = 0; order <= int'(ORDER_MAX); order++)
    $display(
        "MEASURE buddy order=%0d allocated=%0d failed=%0d",
        order,
        allocations_ok[order],
        allocations_failed[order]
    );
    if (buddy_merges == 0 && ORDER_MAX > 0) fail("no merge of buddies was checked");
    if (errors == 0) $display("TEST PASSED %s", test_name);
    else $display("TEST FAILED %s %0d errors", test_name, errors);
    $finish;
  end

  always @(posedge clk) begin
    if (cycle >= WATCHDOG_CYCLES) begin
      $display("TEST FAILED %s watchdog after %0d cycles", test_name, cycle);
      $finish;
    end
  end

endmodule

module tb_buddy_l0;
  tb_buddy #(
      .LEAVES   (1024),
      .ORDER_MAX(0)
  ) bench ();
endmodule

module tb_buddy_level;
  tb_buddy #(
      .LEAVES   (2048),
      .ORDER_MAX(8)
  ) bench ();
endmodule

module tb_buddy_result;
  tb_buddy #(
      .LEAVES   (16384),
      .ORDER_MAX(9)
  ) bench ();
endmodule
