module dmt_policy_tb;

  import dmt_pkg::*;
  import dmt_formal_tb_pkg::*;

  localparam int unsigned TABLE_INDEX = 1;
  localparam int unsigned CYCLES_DEFAULT = 200000;
  localparam int unsigned RESET_CYCLES = 3;

  // least count of each event for the run to mean anything
  localparam int unsigned PACKETS_MIN = 20000;
  localparam int unsigned COMMITS_MIN = 100;
  localparam int unsigned CASE_MIN = 20;

  logic            clk;
  logic            rst_n;
  logic            env_request;
  bundle_request_e env_request_kind;
  logic            env_commit;
  logic            env_append;
  logic            env_policy_write;
  table_id_t       env_policy_table;
  miss_policy_t    env_policy;
  logic            env_walk_ready;
  logic            env_packet;
  logic            env_packet_old;
  logic            env_packet_hit;

  string           test_name;
  int unsigned     cycles;
  int unsigned     packets;
  int unsigned     pending_packets;
  int unsigned     old_packets;
  int unsigned     opens;
  int unsigned     commits;
  int unsigned     aborts;
  int unsigned     fails;
  int unsigned     policy_writes;
  int unsigned     flips;
  int unsigned     discards;
  int unsigned     failures;
  int unsigned     bundle_length;
  logic            enough;

  dmt_policy_env #(
      .TABLE_INDEX  (TABLE_INDEX),
      .SLOT_LENGTH  (SLOT_CYCLES[TABLE_INDEX]),
      .ENGINE_CYCLES(ACL_LOOKUP_CYCLES)
  ) u_env (
      .clk             (clk),
      .rst_n           (rst_n),
      .env_request     (env_request),
      .env_request_kind(env_request_kind),
      .env_commit      (env_commit),
      .env_append      (env_append),
      .env_policy_write(env_policy_write),
      .env_policy_table(env_policy_table),
      .env_policy      (env_policy),
      .env_walk_ready  (env_walk_ready),
      .env_packet      (env_packet),
      .env_packet_old  (env_packet_old),
      .env_packet_hit  (env_packet_hit)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Requests are offered at random and the environment keeps only the ones
  // the update engine could send in the state it sees.
  task automatic draw();
    int unsigned roll;
    roll = $urandom_range(999);
    env_request = roll < 20;
    roll = $urandom_range(99);
    if (roll < 45) env_request_kind = BUNDLE_REQ_OPEN;
    else if (roll < 60) env_request_kind = BUNDLE_REQ_CLOSE;
    else if (roll < 80) env_request_kind = BUNDLE_REQ_ABORT;
    else env_request_kind = BUNDLE_REQ_FAIL;
    env_commit       = $urandom_range(999) < 1000 / (bundle_length + 2);
    env_append       = $urandom_range(99) < 40;
    env_policy_write = $urandom_range(99) < 30;
    env_policy_table = $urandom_range(99) < 50 ? TABLE_ID_W'(TABLE_INDEX) :
        TABLE_ID_W'($urandom_range(TABLE_COUNT - 1));
    env_policy       = miss_policy_t'({$urandom, $urandom});
    env_walk_ready   = $urandom_range(99) < 70;
    env_packet       = $urandom_range(99) < 70;
    env_packet_old   = 1'($urandom_range(1));
    env_packet_hit   = $urandom_range(99) < 30;
  endtask

  // event counts
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_env.packet_valid) begin
        packets++;
        if (u_env.packet_generation != u_env.bundle_seq_generation) old_packets++;
        if (u_env.bundle_seq_policy_dirty[TABLE_INDEX] &&
            u_env.packet_generation[0] == u_env.bundle_flag_parity) begin
          pending_packets++;
        end
      end
      if (u_env.open_accept) begin
        opens++;
        bundle_length = $urandom_range(3) == 0 ? $urandom_range(300) : $urandom_range(20);
      end
      if (u_env.commit_in_open) commits++;
      if (u_env.request_accept && u_env.upd_bundle_req == BUNDLE_REQ_FAIL) fails++;
      if (u_env.request_accept && u_env.upd_bundle_req == BUNDLE_REQ_ABORT) aborts++;
      if (u_env.policy_fire) policy_writes++;
      if (u_env.u_driver.u_ctrl.sweep_end && u_env.bundle_seq_policy_dirty[TABLE_INDEX]) flips++;
      if (u_env.u_driver.u_ctrl.rollback_end && u_env.bundle_seq_policy_dirty[TABLE_INDEX]) discards++;
    end
  end

  initial begin
    test_name = test_start("miss_policy", CYCLES_DEFAULT, cycles);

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
    env_packet = 1'b0;
    repeat (SLOT_CYCLES[TABLE_INDEX] + 2) @(negedge clk);

    failures = u_env.u_dmt_policy_checker.failures;
    $display("packets %0d (pending view %0d, previous generation %0d)", packets, pending_packets,
             old_packets);
    $display("opens %0d commits %0d fails %0d aborts %0d policy writes %0d flips %0d discards %0d",
             opens, commits, fails, aborts, policy_writes, flips, discards);
    $display("assertion failures %0d", failures);

    enough = packets >= PACKETS_MIN && commits >= COMMITS_MIN && aborts >= CASE_MIN &&
        fails >= CASE_MIN && old_packets >= CASE_MIN && pending_packets >= CASE_MIN &&
        flips >= CASE_MIN && discards >= CASE_MIN;
    test_verdict(test_name, failures, enough);
    $finish;
  end

endmodule
