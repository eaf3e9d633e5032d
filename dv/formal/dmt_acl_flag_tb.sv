module dmt_acl_flag_tb;

  import dmt_pkg::*;
  import dmt_formal_pkg::*;
  import dmt_formal_tb_pkg::*;

  localparam int unsigned MASKS_USED = 3;
  localparam int unsigned WAYS_USED = 4;
  localparam int unsigned STASH_USED = 4;
  localparam int unsigned PRIORITY_BITS = 3;
  localparam int unsigned VALUE_W = 4;
  localparam int unsigned SLOTS = MASKS_USED * WAYS_USED + STASH_USED;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned CYCLES_DEFAULT = 100000;
  localparam int unsigned RESET_CYCLES = 3;
  localparam event_odds_t EVENT_ODDS = '{
      none: 80,
      open: 4,
      commit: 3,
      abort: 1,
      drain_end: 6
  };

  // least count of each event for the run to mean anything
  localparam int unsigned LOOKUPS_MIN = 10000;
  localparam int unsigned HITS_MIN = 1000;
  localparam int unsigned BUNDLE_EVENTS_MIN = 50;
  localparam int unsigned CASE_MIN = 20;

  logic                        clk;
  logic                        rst_n;
  logic [                 2:0] env_op;
  logic [          SLOT_W-1:0] env_slot;
  logic [ACL_MASK_INDEX_W-1:0] env_mask;
  logic [   PRIORITY_BITS-1:0] env_priority;
  logic [   PRIORITY_BITS-1:0] env_rule_id;
  logic [         VALUE_W-1:0] env_value;
  logic [                 2:0] env_event;
  logic                        env_lookup;
  logic                        env_lookup_old;

  string                       test_name;
  int unsigned                 cycles;
  int unsigned                 lookups;
  int unsigned                 hits;
  int unsigned                 old_lookups;
  int unsigned                 mixed_lookups;
  int unsigned                 old_delete_lookups;
  int unsigned                 opens;
  int unsigned                 commits;
  int unsigned                 aborts;
  int unsigned                 adds;
  int unsigned                 deletes;
  int unsigned                 stash_writes;
  int unsigned                 walk_writes;
  int unsigned                 walk_beside_lookup;
  int unsigned                 failures;
  logic                        enough;

  dmt_acl_flag_env #(
      .MASKS_USED   (MASKS_USED),
      .WAYS_USED    (WAYS_USED),
      .STASH_USED   (STASH_USED),
      .PRIORITY_BITS(PRIORITY_BITS),
      .VALUE_W      (VALUE_W)
  ) u_env (
      .clk           (clk),
      .rst_n         (rst_n),
      .env_op        (env_op),
      .env_slot      (env_slot),
      .env_mask      (env_mask),
      .env_priority  (env_priority),
      .env_rule_id   (env_rule_id),
      .env_value     (env_value),
      .env_event     (env_event),
      .env_lookup    (env_lookup),
      .env_lookup_old(env_lookup_old)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Half of the table steps pick a slot that the step can act on, so that
  // bundles fill and sweeps finish.
  function automatic logic [SLOT_W-1:0] pick_slot(writer_op_e op);
    int unsigned candidates[$];
    for (int code = 0; code < SLOTS; code++) begin
      entry_flags_t flags;
      flags = u_env.slot_flags[code];
      case (op)
        WRITER_ADD: if (flags == FLAGS_EMPTY) candidates.push_back(code);
        WRITER_DELETE:
        if (flags == FLAGS_ACTIVE || flags == FLAGS_PENDING_ADD) candidates.push_back(code);
        WRITER_WALK: if (flags_pending(flags)) candidates.push_back(code);
        default: candidates.push_back(code);
      endcase
    end
    if (candidates.size() == 0 || $urandom_range(1) == 0) begin
      return SLOT_W'($urandom_range(SLOTS - 1));
    end
    return SLOT_W'(candidates[$urandom_range(candidates.size()-1)]);
  endfunction

  task automatic draw();
    int unsigned roll;
    writer_op_e  op;

    roll = $urandom_range(99);
    if (roll < 35) op = WRITER_ADD;
    else if (roll < 55) op = WRITER_DELETE;
    else if (roll < 90) op = WRITER_WALK;
    else op = WRITER_NONE;
    env_op       = op;
    env_slot     = pick_slot(op);
    env_mask     = ACL_MASK_INDEX_W'($urandom_range(MASKS_USED - 1));
    env_priority = PRIORITY_BITS'($urandom);
    env_rule_id  = PRIORITY_BITS'($urandom);
    env_value    = VALUE_W'($urandom);

    env_event = draw_event(EVENT_ODDS);

    env_lookup     = $urandom_range(99) < 70;
    env_lookup_old = 1'($urandom_range(1));
  endtask

  // event counts
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_env.lookup_accept) begin
        lookups++;
        if (u_env.expect_hit) hits++;
        if (u_env.lookup_parity != u_env.gen_parity_q) old_lookups++;
        for (int code = 0; code < SLOTS; code++) begin
          if (u_env.expect_hit && flags_pending(u_env.slot_flags[code])) begin
            mixed_lookups++;
            break;
          end
        end
        for (int code = 0; code < SLOTS; code++) begin
          if (u_env.lookup_parity != u_env.gen_parity_q &&
              u_env.slot_flags[code] == FLAGS_PENDING_DELETE) begin
            old_delete_lookups++;
            break;
          end
        end
      end
      if (u_env.event_fire) begin
        case (u_env.bundle_event)
          EVENT_OPEN:   opens++;
          EVENT_COMMIT: commits++;
          EVENT_ABORT:  aborts++;
          default:      ;
        endcase
      end
      if (u_env.op_fire) begin
        case (u_env.op)
          WRITER_ADD:    adds++;
          WRITER_DELETE: deletes++;
          WRITER_WALK: begin
            walk_writes++;
            if (u_env.expect_valid_q[1] || u_env.expect_valid_q[3]) walk_beside_lookup++;
          end
          default: ;
        endcase
        if (u_env.upd_acl_stash_write) stash_writes++;
      end
    end
  end

  initial begin
    test_name = test_start("acl_flags", CYCLES_DEFAULT, cycles);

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
    repeat (ACL_LOOKUP_CYCLES + 2) @(negedge clk);

    failures = u_env.u_dmt_acl_flag_checker.failures;
    $display("lookups %0d (hits %0d, previous generation %0d, with pending rules %0d)", lookups,
             hits, old_lookups, mixed_lookups);
    $display("lookups of the previous generation beside a pending delete %0d", old_delete_lookups);
    $display("opens %0d commits %0d aborts %0d adds %0d deletes %0d walk writes %0d (%0d beside a lookup)",
             opens, commits, aborts, adds, deletes, walk_writes, walk_beside_lookup);
    $display("stash writes %0d assertion failures %0d", stash_writes, failures);

    enough = lookups >= LOOKUPS_MIN && hits >= HITS_MIN && commits >= BUNDLE_EVENTS_MIN &&
        aborts >= CASE_MIN && old_lookups >= CASE_MIN && mixed_lookups >= CASE_MIN && old_delete_lookups >= CASE_MIN &&
        stash_writes >= CASE_MIN && walk_beside_lookup >= CASE_MIN;
    test_verdict(test_name, failures, enough);
    $finish;
  end

endmodule
