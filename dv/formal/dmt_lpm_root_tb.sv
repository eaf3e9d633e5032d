module dmt_lpm_root_tb;

  import dmt_pkg::*;
  import dmt_lpm_pkg::*;
  import dmt_formal_pkg::*;
  import dmt_formal_tb_pkg::*;

  localparam int unsigned ROOTS_USED = 8;
  localparam int unsigned ROOT_W = $clog2(ROOTS_USED);
  localparam int unsigned CYCLES_DEFAULT = 100000;
  localparam int unsigned RESET_CYCLES = 3;
  localparam event_odds_t EVENT_ODDS = '{
      none: 75,
      open: 7,
      commit: 4,
      abort: 2,
      drain_end: 6
  };

  // least count of each event for the run to mean anything
  localparam int unsigned LOOKUPS_MIN = 20000;
  localparam int unsigned BUNDLE_EVENTS_MIN = 200;
  localparam int unsigned CASE_MIN = 50;

  logic                           clk;
  logic                           rst_n;
  logic              [       2:0] env_event;
  logic                           env_write;
  logic              [ROOT_W-1:0] env_write_root;
  lpm_root_pointer_t              env_write_pointer;
  logic                           env_lookup;
  logic              [ROOT_W-1:0] env_lookup_root;
  logic                           env_lookup_old;

  string                          test_name;
  int unsigned                    cycles;
  int unsigned                    lookups;
  int unsigned                    pending_lookups;
  int unsigned                    old_lookups;
  int unsigned                    flip_lookups;
  int unsigned                    discard_lookups;
  int unsigned                    opens;
  int unsigned                    commits;
  int unsigned                    aborts;
  int unsigned                    writes;
  int unsigned                    failures;
  logic                           enough;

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

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  task automatic draw();
    env_event         = draw_event(EVENT_ODDS);
    env_write         = $urandom_range(99) < 30;
    env_write_root    = ROOT_W'($urandom);
    env_write_pointer = lpm_root_pointer_t'($urandom);
    env_lookup        = $urandom_range(99) < 60;
    env_lookup_root   = ROOT_W'($urandom);
    env_lookup_old    = 1'($urandom_range(1));
  endtask

  // event counts
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_env.lookup_valid) begin
        lookups++;
        if (u_env.lookup_parity != u_env.gen_parity_q) old_lookups++;
        if (u_env.root[env_lookup_root].dirty &&
            u_env.lookup_parity == u_env.owner_parity_q) begin
          pending_lookups++;
        end
      end
      if (u_env.expect_valid_q[1] && u_env.root[u_env.expect_root_q[1]].dirty) begin
        if (u_env.flip_q) flip_lookups++;
        if (u_env.discard_q) discard_lookups++;
      end
      if (u_env.event_fire) begin
        case (u_env.bundle_event)
          EVENT_OPEN:   opens++;
          EVENT_COMMIT: commits++;
          EVENT_ABORT:  aborts++;
          default:      ;
        endcase
      end
      if (u_env.write_fire) writes++;
    end
  end

  initial begin
    test_name = test_start("lpm_roots", CYCLES_DEFAULT, cycles);

    // reset falls after time zero so that a random start state sees its edge
    rst_n = 1'b1;
    draw();
    #1 rst_n = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;

    // one reset in the middle of a run, with a bundle usually in progress
    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      draw();
      if (cycle == cycles / 2) begin
        rst_n = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
      end
    end
    env_lookup = 1'b0;
    repeat (4) @(negedge clk);

    failures = u_env.u_dmt_lpm_root_checker.failures;
    $display("lookups %0d (pending view %0d, previous generation %0d, across a flip %0d, across a discard %0d)",
             lookups, pending_lookups, old_lookups, flip_lookups, discard_lookups);
    $display("opens %0d commits %0d aborts %0d root writes %0d assertion failures %0d", opens,
             commits, aborts, writes, failures);

    enough = lookups >= LOOKUPS_MIN && commits >= BUNDLE_EVENTS_MIN && aborts >= CASE_MIN &&
        old_lookups >= CASE_MIN && pending_lookups >= CASE_MIN && flip_lookups >= CASE_MIN &&
        discard_lookups >= CASE_MIN;
    test_verdict(test_name, failures, enough);
    $finish;
  end

endmodule
