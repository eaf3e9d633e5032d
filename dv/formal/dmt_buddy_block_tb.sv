module dmt_buddy_block_tb;

  import dmt_lpm_pkg::*;
  import dmt_formal_tb_pkg::*;

  localparam int unsigned LEAVES = 256;
  localparam int unsigned ORDER_MAX = 6;
  localparam int unsigned ADDRESS_W = $clog2(LEAVES);
  localparam int unsigned CYCLES_DEFAULT = 100000;
  localparam int unsigned RESET_CYCLES = 3;
  localparam int unsigned PHASE_CYCLES = 2000;

  // least count of each event for the run to mean anything
  localparam int unsigned GRANTS_MIN = 2000;
  localparam int unsigned CASE_MIN = 20;

  typedef struct {
    int unsigned base;
    int unsigned order;
  } block_t;

  logic                        clk;
  logic                        rst_n;
  logic                        env_request;
  lpm_order_t                  env_request_order;
  logic                        env_free;
  logic        [ADDRESS_W-1:0] env_free_base;
  lpm_order_t                  env_free_order;

  string                       test_name;
  int unsigned                 cycles;
  logic                        filling;
  int unsigned                 grants;
  int unsigned                 splits;
  int unsigned                 refusals;
  int unsigned                 fragmented;
  int unsigned                 frees;
  int unsigned                 merges;
  int unsigned                 back_to_back;
  int unsigned                 top_after_empty;
  int unsigned                 failures;
  logic                        enough;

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

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Most frees name a block that the shadow holds, so that the table fills
  // and empties again. The others are mostly refused by the environment.
  task automatic pick_free();
    block_t held[$];
    for (int unsigned m = 0; m <= ORDER_MAX; m++) begin
      for (int unsigned index = 0; index < (LEAVES >> m); index++) begin
        if (u_env.taken_q[m][index]) begin
          held.push_back('{base: index << m, order: m});
        end
      end
    end
    if (held.size() == 0 || $urandom_range(9) == 0) begin
      env_free_base  = ADDRESS_W'($urandom);
      env_free_order = lpm_order_t'($urandom_range(ORDER_MAX + 1));
    end else begin
      block_t block;
      block          = held[$urandom_range(held.size()-1)];
      env_free_base  = ADDRESS_W'(block.base);
      env_free_order = lpm_order_t'(block.order);
    end
  endtask

  // the table fills and drains in turns
  task automatic draw(int unsigned cycle);
    filling = (cycle / PHASE_CYCLES) % 2 == 0;
    env_request = $urandom_range(99) < (filling ? 60 : 10);
    env_request_order = lpm_order_t'($urandom_range(ORDER_MAX + 1));
    env_free = $urandom_range(99) < (filling ? 15 : 70);
    pick_free();
  endtask

  // event counts
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_env.grant) begin
        grants++;
        if (!u_env.block_maximal[u_env.pending_order_q][u_env.alloc_update_base>>u_env.pending_order_q]) begin
          splits++;
        end
        if (u_env.everything_free && int'(u_env.pending_order_q) == ORDER_MAX) top_after_empty++;
      end
      if (u_env.alloc_update_done && !u_env.alloc_update_ok) begin
        refusals++;
        if (u_env.free_leaves >= (1 << u_env.pending_order_q)) fragmented++;
      end
      if (u_env.update_alloc_free) begin
        frees++;
        if (u_env.freed_q[0]) back_to_back++;
        if (int'(u_env.update_alloc_free_order) < ORDER_MAX &&
            u_env.block_free[u_env.update_alloc_free_order][(u_env.update_alloc_free_base >>
                u_env.update_alloc_free_order) ^ 1]) begin
          merges++;
        end
      end
    end
  end

  initial begin
    test_name = test_start("buddy_blocks", CYCLES_DEFAULT, cycles);

    // reset falls after time zero so that a random start state sees its edge
    rst_n = 1'b1;
    draw(0);
    #1 rst_n = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;

    // one reset in the middle of a run, usually with blocks held
    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      draw(cycle);
      if (cycle == cycles / 2 + PHASE_CYCLES / 2) begin
        rst_n = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
      end
    end
    env_request = 1'b0;
    env_free = 1'b0;
    repeat (LPM_ALLOC_CYCLES + 2) @(negedge clk);

    failures = u_env.u_dmt_buddy_block_checker.failures;
    $display(
        "grants %0d (split %0d, top order into an empty table %0d), refusals %0d (fragmented %0d)",
        grants, splits, top_after_empty, refusals, fragmented);
    $display("frees %0d (merging %0d, back to back %0d) assertion failures %0d", frees, merges,
             back_to_back, failures);

    enough = grants >= GRANTS_MIN && splits >= CASE_MIN && top_after_empty >= CASE_MIN &&
        fragmented >= CASE_MIN && merges >= CASE_MIN && back_to_back >= CASE_MIN;
    test_verdict(test_name, failures, enough);
    $finish;
  end

endmodule
