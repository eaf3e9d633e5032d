module dmt_em_flag_tb;

  import dmt_pkg::*;
  import dmt_formal_pkg::*;
  import dmt_formal_tb_pkg::*;

  localparam int unsigned KEY_W = 2;
  localparam int unsigned BUCKET_W = 1;
  localparam int unsigned VALUE_W = 1;
  localparam int unsigned STASH_USED = 4;
  localparam int unsigned SLOT_W = BUCKET_W + 4;
  localparam int unsigned CYCLES_DEFAULT = 200000;
  localparam int unsigned RESET_CYCLES = 3;
  localparam event_odds_t EVENT_ODDS = '{none: 80, open: 4, commit: 3, abort: 1, drain_end: 6};

  // least count of each event for the run to mean anything
  localparam int unsigned LOOKUPS_MIN = 20000;
  localparam int unsigned HITS_MIN = 2000;
  localparam int unsigned BUNDLE_EVENTS_MIN = 50;
  localparam int unsigned CASE_MIN = 20;

  logic                      clk;
  logic                      rst_n;
  logic        [        2:0] env_op;
  logic        [ SLOT_W-1:0] env_slot;
  logic        [ SLOT_W-1:0] env_source;
  logic        [  KEY_W-1:0] env_key;
  logic        [VALUE_W-1:0] env_value;
  logic        [        2:0] env_event;
  logic                      env_lookup;
  logic        [  KEY_W-1:0] env_lookup_key;
  logic                      env_lookup_old;

  string                     test_name;
  int unsigned               cycles;
  int unsigned               lookups;
  int unsigned               hits;
  int unsigned               old_lookups;
  int unsigned               opens;
  int unsigned               commits;
  int unsigned               aborts;
  int unsigned               adds;
  int unsigned               deletes;
  int unsigned               moves;
  int unsigned               stash_writes;
  int unsigned               walk_writes;
  int unsigned               reads;
  int unsigned               pending_hits;
  int unsigned               move_lookups;
  int unsigned               failures;
  logic                      enough;

  dmt_em_flag_env #(
      .KEY_W     (KEY_W),
      .BUCKET_W  (BUCKET_W),
      .VALUE_W   (VALUE_W),
      .WAYS_USED (EM_WAYS),
      .STASH_USED(STASH_USED)
  ) u_env (
      .clk           (clk),
      .rst_n         (rst_n),
      .env_op        (env_op),
      .env_slot      (env_slot),
      .env_source    (env_source),
      .env_key       (env_key),
      .env_value     (env_value),
      .env_event     (env_event),
      .env_lookup    (env_lookup),
      .env_lookup_key(env_lookup_key),
      .env_lookup_old(env_lookup_old)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Half of the table steps pick a slot that the step can act on, so that
  // bundles fill and sweeps finish; the other half stay uniform and are
  // mostly refused by the environment.
  function automatic logic [SLOT_W-1:0] pick_slot(writer_op_e op);
    int unsigned candidates[$];
    for (int code = 0; code < 2 ** SLOT_W; code++) begin
      entry_flags_t flags;
      flags = u_env.slot_flags[code];
      case (op)
        WRITER_ADD: if (flags == FLAGS_EMPTY) candidates.push_back(code);
        WRITER_DELETE:
        if (flags == FLAGS_ACTIVE || flags == FLAGS_PENDING_ADD) candidates.push_back(code);
        WRITER_MOVE: if (flags == FLAGS_ACTIVE) candidates.push_back(code);
        WRITER_WALK: if (flags_pending(flags)) candidates.push_back(code);
        default: candidates.push_back(code);
      endcase
    end
    if (candidates.size() == 0 || $urandom_range(1) == 0) begin
      return SLOT_W'($urandom);
    end
    return SLOT_W'(candidates[$urandom_range(candidates.size()-1)]);
  endfunction

  task automatic draw();
    int unsigned roll;
    writer_op_e  op;

    roll = $urandom_range(99);
    if (roll < 30) op = WRITER_ADD;
    else if (roll < 45) op = WRITER_DELETE;
    else if (roll < 57) op = WRITER_MOVE;
    else if (roll < 67) op = WRITER_REMOVE;
    else if (roll < 90) op = WRITER_WALK;
    else if (roll < 95) op = WRITER_READ;
    else op = WRITER_NONE;
    env_op         = op;
    env_slot       = pick_slot(op == WRITER_MOVE ? WRITER_ADD : op);
    env_source     = pick_slot(WRITER_MOVE);
    env_key        = KEY_W'($urandom);
    env_value      = VALUE_W'($urandom);

    env_event      = draw_event(EVENT_ODDS);

    env_lookup     = $urandom_range(99) < 70;
    env_lookup_key = KEY_W'($urandom);
    env_lookup_old = 1'($urandom_range(1));
  endtask

  // event counts
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_env.lookup_accept) begin
        lookups++;
        if (u_env.expect_hit) hits++;
        if (u_env.lookup_parity != u_env.gen_parity_q) old_lookups++;
        if (u_env.expect_hit && u_env.lookup_parity == u_env.owner_parity_q &&
            u_env.phase_q == PHASE_DRAIN) begin
          pending_hits++;
        end
        if (u_env.move_active_q && u_env.move_key == env_lookup_key) move_lookups++;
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
          WRITER_MOVE:   moves++;
          WRITER_WALK:   walk_writes++;
          WRITER_READ:   reads++;
          default:       ;
        endcase
        if (u_env.upd_em_stash_write.write) stash_writes++;
      end
    end
  end

  initial begin
    test_name = test_start("em_flags", CYCLES_DEFAULT, cycles);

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
    repeat (EM_LOOKUP_CYCLES + 2) @(negedge clk);

    failures = u_env.u_dmt_em_flag_checker.failures;
    $display(
        "lookups %0d (hits %0d, previous generation %0d, pending add hits %0d, during a move %0d)",
        lookups, hits, old_lookups, pending_hits, move_lookups);
    $display("opens %0d commits %0d aborts %0d adds %0d deletes %0d moves %0d walk writes %0d",
             opens, commits, aborts, adds, deletes, moves, walk_writes);
    $display("stash writes %0d maintenance reads %0d assertion failures %0d", stash_writes, reads,
             failures);

    enough = lookups >= LOOKUPS_MIN && hits >= HITS_MIN && commits >= BUNDLE_EVENTS_MIN &&
        aborts >= CASE_MIN && old_lookups >= CASE_MIN && pending_hits >= CASE_MIN &&
        move_lookups >= CASE_MIN && moves >= CASE_MIN && stash_writes >= CASE_MIN &&
        reads >= CASE_MIN && walk_writes >= BUNDLE_EVENTS_MIN;
    test_verdict(test_name, failures, enough);
    $finish;
  end

endmodule
