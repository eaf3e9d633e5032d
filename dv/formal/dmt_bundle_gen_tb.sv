module dmt_bundle_gen_tb;

  import dmt_pkg::*;
  import dmt_formal_tb_pkg::*;

  localparam int unsigned CYCLES_DEFAULT = 400000;
  localparam int unsigned RESET_CYCLES = 3;
  localparam int unsigned COMMITS_MIN = 100;
  localparam int unsigned CASE_MIN = 20;

  logic                              clk;
  logic                              rst_n;
  logic                              env_request;
  bundle_request_e                   env_request_kind;
  logic                              env_commit;
  logic                              env_append;
  record_kind_e                      env_record_kind;
  logic                              env_record_delete;
  logic                              env_cancel;
  logic            [LOG_INDEX_W-1:0] env_cancel_index;
  logic                              env_policy_write;
  logic                              env_walk_ready;

  string                             test_name;
  int unsigned                       cycles;
  int unsigned                       opens;
  int unsigned                       commits;
  int unsigned                       fails;
  int unsigned                       aborts;
  int unsigned                       sweep_writes;
  int unsigned                       rollback_writes;
  int unsigned                       failures;
  int unsigned                       bundle_length;

  dmt_bundle_gen_env u_env (
      .clk              (clk),
      .rst_n            (rst_n),
      .env_request      (env_request),
      .env_request_kind (env_request_kind),
      .env_commit       (env_commit),
      .env_append       (env_append),
      .env_record_kind  (env_record_kind),
      .env_record_delete(env_record_delete),
      .env_cancel       (env_cancel),
      .env_cancel_index (env_cancel_index),
      .env_policy_write (env_policy_write),
      .env_walk_ready   (env_walk_ready)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Bundles of a few to a few hundred operations. Requests are offered at
  // random and the environment keeps only the ones the update engine could
  // send in the state it sees.
  task automatic draw();
    int unsigned roll;
    roll = $urandom_range(999);
    env_request = roll < 20;
    roll = $urandom_range(99);
    if (roll < 45) env_request_kind = BUNDLE_REQ_OPEN;
    else if (roll < 60) env_request_kind = BUNDLE_REQ_CLOSE;
    else if (roll < 80) env_request_kind = BUNDLE_REQ_ABORT;
    else env_request_kind = BUNDLE_REQ_FAIL;
    env_commit = $urandom_range(999) < 1000 / (bundle_length + 2);
    env_append = $urandom_range(99) < 60;
    env_record_kind = record_kind_e'($urandom_range(3));
    env_record_delete = 1'($urandom_range(1));
    env_cancel = $urandom_range(99) < 5;
    env_cancel_index = LOG_INDEX_W'($urandom_range(1023));
    env_policy_write = $urandom_range(99) < 3;
    env_walk_ready = $urandom_range(99) < 70;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_env.open_accept) begin
        opens++;
        bundle_length = $urandom_range(3) == 0 ? $urandom_range(1200) : $urandom_range(40);
      end
      if (u_env.commit_in_open) commits++;
      if (u_env.request_accept && u_env.upd_bundle_req == BUNDLE_REQ_FAIL) fails++;
      if (u_env.request_accept && u_env.upd_bundle_req == BUNDLE_REQ_ABORT) aborts++;
      if (u_env.bundle_upd_walk_valid && u_env.upd_bundle_walk_ready) begin
        if (u_env.bundle_walk_is_rollback) rollback_writes++;
        else sweep_writes++;
      end
    end
  end

  initial begin
    test_name = test_start("bundle_gen", CYCLES_DEFAULT, cycles);

    bundle_length = 10;
    // reset falls after time zero so that a random start state sees its edge
    rst_n = 1'b1;
    draw();
    #1 rst_n = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;

    // one reset in the middle of the run
    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      draw();
      if (cycle == cycles / 2) begin
        rst_n = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
      end
    end
    repeat (4) @(negedge clk);

    failures = u_env.u_dmt_bundle_gen_checker.failures;
    $display("opens %0d commits %0d fails %0d aborts %0d sweep writes %0d rollback writes %0d",
             opens, commits, fails, aborts, sweep_writes, rollback_writes);
    $display("assertion failures %0d", failures);
    test_verdict(test_name, failures,
                 commits >= COMMITS_MIN && fails >= CASE_MIN && aborts >= CASE_MIN &&
                 sweep_writes >= COMMITS_MIN && rollback_writes >= CASE_MIN);
    $finish;
  end

endmodule
