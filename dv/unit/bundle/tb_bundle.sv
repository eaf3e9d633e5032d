module tb_bundle;

  import dmt_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 2000000;
  localparam int unsigned ERROR_PRINT_LIMIT = 20;
  localparam int unsigned COMMIT_LAG = 4;
  localparam int unsigned SWEEP_BOUND_BASE = 150;
  localparam int unsigned ROLLBACK_BOUND_BASE = 64;
  localparam int unsigned OPEN_BOUND_BASE = 256;
  localparam int unsigned END_SLACK = 8;
  localparam int unsigned RATE_SLACK = 9;
  localparam int unsigned CLOSE_SLACK = 4;
  localparam int unsigned RECORD_W = $bits(log_record_t);
  localparam int unsigned RANDOM_WORDS = (RECORD_W + 31) / 32;
  localparam longint NEVER = -1;

  typedef enum int {
    READY_ALWAYS,
    READY_ALTERNATE,
    READY_PORT,
    READY_BURST
  } ready_mode_e;

  typedef enum int {
    END_COMMIT,
    END_ABORT,
    END_FAIL_CLOSE,
    END_FAIL_ABORT
  } ending_e;

  typedef enum int {
    MIX_RANDOM,
    MIX_WRITES,
    MIX_SKIPPED
  } mix_e;

  typedef enum int {
    RESET_NONE,
    RESET_OPEN,
    RESET_DRAIN,
    RESET_SWEEP,
    RESET_ROLLBACK,
    RESET_FAILED
  } reset_point_e;

  // design ports
  logic                              clk;
  logic                              rst_n;
  logic                              cmdrx_bundle_commit_accept;
  logic                              upd_bundle_req_valid;
  logic                              bundle_upd_req_ready;
  bundle_request_e                   upd_bundle_req;
  logic                              bundle_upd_req_done;
  bundle_state_e                     bundle_upd_state;
  logic                              bundle_upd_committed;
  generation_t                       bundle_upd_generation;
  logic            [LOG_COUNT_W-1:0] bundle_upd_log_count;
  logic                              upd_bundle_log_append;
  log_record_t                       upd_bundle_log_record;
  logic                              upd_bundle_cancel;
  logic            [LOG_INDEX_W-1:0] upd_bundle_cancel_index;
  logic                              upd_bundle_policy_write;
  table_id_t                         upd_bundle_policy_table;
  miss_policy_t                      upd_bundle_policy;
  logic                              bundle_upd_walk_valid;
  logic                              upd_bundle_walk_ready;
  logic                              upd_bundle_walk_held;
  walk_write_t                       bundle_upd_walk_write;
  logic                              bundle_walk_is_rollback;
  generation_t                       bundle_seq_generation;
  logic                              bundle_flag_parity;
  miss_policy_t    [TABLE_COUNT-1:0] bundle_seq_policy_active;
  miss_policy_t    [TABLE_COUNT-1:0] bundle_seq_policy_pending;
  logic            [TABLE_COUNT-1:0] bundle_seq_policy_dirty;
  logic                              bundle_lpm_flip;
  logic                              bundle_lpm_discard;
  bundle_state_e                     bundle_csr_state;
  generation_t                       bundle_csr_generation;
  logic            [LOG_COUNT_W-1:0] bundle_csr_log_count;
  logic                              bundle_csr_commit;
  logic                              bundle_csr_abort;
  logic                              bundle_csr_fail;

  // reference model
  log_record_t                       model_log                  [  LOG_DEPTH];
  bit                                model_cancel               [  LOG_DEPTH];
  int unsigned                       model_count;
  generation_t                       model_generation;
  generation_t                       model_owner;
  miss_policy_t                      model_active               [TABLE_COUNT];
  miss_policy_t                      model_pending              [TABLE_COUNT];
  bit                                model_dirty                [TABLE_COUNT];
  bundle_state_e                     model_state;
  bit                                model_close_pending;
  bit                                model_close_owed;

  // scheduled events
  longint                            commit_cycle;
  longint                            commit_point_cycle;
  longint                            sweep_cycle;
  bit                                fail_pulse_due;
  longint                            after_done_cycle;
  bit                                after_done_committed;
  bit                                after_done_idle;

  // walk in progress
  walk_write_t                       walk_expected              [          $];
  bit                                walk_active;
  bit                                walk_rollback;
  int unsigned                       walk_records;
  int unsigned                       walk_writes;
  longint                            walk_first_cycle;
  longint                            walk_reference_cycle;
  longint                            walk_last_write_cycle;
  int unsigned                       walk_stalls;
  bit                                walk_long_stall;
  bit                                walk_stall_previous;
  walk_write_t                       walk_held;
  bit                                rollback_over;
  int unsigned                       skid_writes;
  bit                                skid_held_previous;

  // request in progress
  bit                                request_pending;
  bundle_request_e                   request_kind;
  bundle_state_e                     request_state;
  longint                            request_cycle;
  bit                                open_eager;
  bit                                request_eager;
  int unsigned                       open_commit_records;
  longint                            open_commit_cycle;

  // stimulus settings
  ready_mode_e                       ready_mode;
  bit                                ready_phase;
  int unsigned                       ready_stall_left;

  // run statistics
  longint                            cycle;
  int unsigned                       error_count;
  string                             test_name;
  int unsigned                       seed;
  bit                                verbose;
  int unsigned                       count_sweeps;
  int unsigned                       count_rollbacks;
  int unsigned                       count_walk_writes;
  int unsigned                       count_skipped_cancel;
  int unsigned                       count_skipped_none;
  int unsigned                       count_stalls;
  int unsigned                       count_long_stall_walks;
  int unsigned                       count_flips;
  int unsigned                       count_discards;
  int unsigned                       count_policy_changes;
  int unsigned                       count_stray_commits;
  int unsigned                       count_eager_opens;
  int unsigned                       count_resets;
  int unsigned                       count_full_walks;
  int unsigned                       count_kind_writes          [          4];
  real                               worst_sweep_per_record;
  real                               worst_rollback_per_record;
  longint                            worst_sweep_margin;
  longint                            worst_rollback_margin;
  longint                            worst_open_margin;
  longint                            worst_rate_excess;
  int unsigned                       bounded_sweeps;
  int unsigned                       bounded_rollbacks;

  // driver view of the open bundle
  int unsigned                       driver_count;
  int unsigned                       driver_cancellable         [          $];

  dmt_bundle_ctrl u_dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .cmdrx_bundle_commit_accept(cmdrx_bundle_commit_accept),
      .upd_bundle_req_valid      (upd_bundle_req_valid),
      .bundle_upd_req_ready      (bundle_upd_req_ready),
      .upd_bundle_req            (upd_bundle_req),
      .bundle_upd_req_done       (bundle_upd_req_done),
      .bundle_upd_state          (bundle_upd_state),
      .bundle_upd_committed      (bundle_upd_committed),
      .bundle_upd_generation     (bundle_upd_generation),
      .bundle_upd_log_count      (bundle_upd_log_count),
      .upd_bundle_log_append     (upd_bundle_log_append),
      .upd_bundle_log_record     (upd_bundle_log_record),
      .upd_bundle_cancel         (upd_bundle_cancel),
      .upd_bundle_cancel_index   (upd_bundle_cancel_index),
      .upd_bundle_policy_write   (upd_bundle_policy_write),
      .upd_bundle_policy_table   (upd_bundle_policy_table),
      .upd_bundle_policy         (upd_bundle_policy),
      .bundle_upd_walk_valid     (bundle_upd_walk_valid),
      .upd_bundle_walk_ready     (upd_bundle_walk_ready),
      .upd_bundle_walk_held      (upd_bundle_walk_held),
      .bundle_upd_walk_write     (bundle_upd_walk_write),
      .bundle_walk_is_rollback   (bundle_walk_is_rollback),
      .bundle_seq_generation     (bundle_seq_generation),
      .bundle_flag_parity        (bundle_flag_parity),
      .bundle_seq_policy_active  (bundle_seq_policy_active),
      .bundle_seq_policy_pending (bundle_seq_policy_pending),
      .bundle_seq_policy_dirty   (bundle_seq_policy_dirty),
      .bundle_lpm_flip           (bundle_lpm_flip),
      .bundle_lpm_discard        (bundle_lpm_discard),
      .bundle_csr_state          (bundle_csr_state),
      .bundle_csr_generation     (bundle_csr_generation),
      .bundle_csr_log_count      (bundle_csr_log_count),
      .bundle_csr_commit         (bundle_csr_commit),
      .bundle_csr_abort          (bundle_csr_abort),
      .bundle_csr_fail           (bundle_csr_fail)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic void fail(string message);
    error_count++;
    if (error_count <= ERROR_PRINT_LIMIT) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endfunction

  function automatic longint max2(longint a, longint b);
    return (a > b) ? a : b;
  endfunction

  // after reset every table misses into the next one, table 5 ends the packet
  function automatic miss_policy_t initial_policy(int unsigned table_index);
    miss_policy_t policy;
    policy.kind = MISS_GOTO;
    policy.goto_table = (table_index == TABLE_COUNT - 1) ? TABLE_END : TABLE_ID_W'(table_index + 1);
    policy.action_ptr = '0;
    return policy;
  endfunction

  function automatic miss_policy_t random_policy(int unsigned table_index);
    miss_policy_t policy;
    policy.kind       = miss_kind_e'($urandom_range(2));
    policy.goto_table = TABLE_ID_W'($urandom_range(7, table_index + 1));
    policy.action_ptr = ACTION_PTR_W'($urandom);
    return policy;
  endfunction

  function automatic log_record_t random_record(record_kind_e kind, bit is_delete);
    logic [RANDOM_WORDS*32-1:0] bits;
    log_record_t record;
    for (int i = 0; i < RANDOM_WORDS; i++) begin
      bits[32*i+:32] = $urandom;
    end
    record = log_record_t'(bits[RECORD_W-1:0]);
    record.kind = kind;
    record.is_delete = is_delete;
    return record;
  endfunction

  // the write a record must produce, from the rules of the sweep and the rollback
  function automatic bit expected_write(log_record_t record, bit rollback,
                                        output walk_write_t write);
    bit entry_kept;
    write = '0;
    if (record.kind == RECORD_NONE) begin
      return 1'b0;
    end
    write.kind = record.kind;
    write.em_table = record.em_table;
    write.in_stash = record.in_stash;
    write.bank = record.bank;
    write.bucket = record.bucket;
    write.slot = record.slot;
    // sweep keeps what was added, rollback keeps what was deleted
    entry_kept = rollback ? record.is_delete : !record.is_delete;
    if (record.kind == RECORD_EXACT) begin
      if (entry_kept) begin
        write.entry.flags = FLAGS_ACTIVE;
        write.entry.log_index = '0;
        write.entry.action = record.entry.action;
        write.entry.key = record.entry.key;
      end
    end else if (record.kind == RECORD_ACL) begin
      if (entry_kept) begin
        write.entry = record.entry;
      end
    end else begin
      write.entry = record.entry;
      write.entry.flags = rollback ? FLAGS_EMPTY : FLAGS_ACTIVE;
    end
    return 1'b1;
  endfunction

  function automatic bit port_like(ready_mode_e mode);
    return mode != READY_BURST;
  endfunction

  // model
  function automatic void model_reset();
    model_count = 0;
    model_generation = '0;
    model_owner = '0;
    model_state = BUNDLE_IDLE;
    model_close_pending = 1'b0;
    model_close_owed = 1'b0;
    for (int t = 0; t < TABLE_COUNT; t++) begin
      model_active[t]  = initial_policy(t);
      model_pending[t] = initial_policy(t);
      model_dirty[t]   = 1'b0;
    end
    commit_cycle = NEVER;
    commit_point_cycle = NEVER;
    sweep_cycle = NEVER;
    fail_pulse_due = 1'b0;
    after_done_cycle = NEVER;
    walk_expected.delete();
    walk_active = 1'b0;
    walk_stall_previous = 1'b0;
    rollback_over = 1'b0;
    request_pending = 1'b0;
    open_eager = 1'b0;
  endfunction

  function automatic void start_walk(bit rollback, longint reference_cycle);
    walk_write_t write;
    walk_expected.delete();
    for (int unsigned i = 0; i < model_count; i++) begin
      if (model_cancel[i]) begin
        if (model_log[i].kind != RECORD_NONE) begin
          count_skipped_cancel++;
        end
      end else if (expected_write(model_log[i], rollback, write)) begin
        walk_expected.push_back(write);
      end else begin
        count_skipped_none++;
      end
    end
    walk_active = 1'b1;
    walk_rollback = rollback;
    walk_records = model_count;
    walk_writes = walk_expected.size();
    walk_first_cycle = cycle + 1;
    walk_reference_cycle = reference_cycle;
    walk_last_write_cycle = cycle;
    walk_stalls = 0;
    walk_long_stall = !port_like(ready_mode);
    walk_stall_previous = 1'b0;
    if (model_count == LOG_DEPTH) begin
      count_full_walks++;
    end
  endfunction

  // the walk must end soon after its last write and after one cycle per record
  function automatic bit walk_may_end();
    return walk_expected.size() == 0 && !skid_held_previous && upd_bundle_walk_held !== 1'b1;
  endfunction

  function automatic void check_walk_late();
    longint limit;
    if (!walk_active || walk_expected.size() != 0) begin
      return;
    end
    limit = max2(walk_last_write_cycle, walk_first_cycle + walk_records) + END_SLACK;
    if (cycle == limit + 1) begin
      fail(
          $sformatf(
          "walk of %0d records did not end %0d cycles after its last write", walk_records, END_SLACK
          ));
    end
  endfunction

  function automatic void finish_walk(longint end_cycle);
    longint measured;
    longint bound;
    longint rate_limit;
    real    per_record;
    measured = end_cycle - walk_reference_cycle;
    rate_limit = walk_records + walk_stalls + RATE_SLACK;
    worst_rate_excess =
        max2(worst_rate_excess, (end_cycle - walk_first_cycle) - walk_records - walk_stalls);
    if (end_cycle - walk_first_cycle > rate_limit) begin
      fail($sformatf(
           "walk of %0d records with %0d stalls took %0d cycles",
           walk_records,
           walk_stalls,
           end_cycle - walk_first_cycle
           ));
    end
    if (walk_long_stall) begin
      count_long_stall_walks++;
    end else begin
      bound = 2 * walk_records + (walk_rollback ? ROLLBACK_BOUND_BASE : SWEEP_BOUND_BASE);
      if (measured > bound) begin
        fail($sformatf(
             "%s of %0d records took %0d cycles, bound %0d",
             walk_rollback ? "rollback" : "sweep",
             walk_records,
             measured,
             bound
             ));
      end
      per_record = (walk_records == 0) ? 0.0 :
          real'(end_cycle - walk_first_cycle) / real'(walk_records);
      if (walk_rollback) begin
        bounded_rollbacks++;
        worst_rollback_margin = max2(worst_rollback_margin, measured - 2 * walk_records);
        if (walk_records >= 256 && per_record > worst_rollback_per_record) begin
          worst_rollback_per_record = per_record;
        end
      end else begin
        bounded_sweeps++;
        worst_sweep_margin = max2(worst_sweep_margin, measured - 2 * walk_records);
        if (walk_records >= 256 && per_record > worst_sweep_per_record) begin
          worst_sweep_per_record = per_record;
        end
      end
    end
    if (walk_rollback) begin
      count_rollbacks++;
    end else begin
      count_sweeps++;
    end
    walk_active = 1'b0;
  endfunction

  function automatic void discard_policies();
    for (int t = 0; t < TABLE_COUNT; t++) begin
      if (model_dirty[t]) begin
        model_pending[t] = model_active[t];
        model_dirty[t]   = 1'b0;
      end
    end
  endfunction

  function automatic void flip_policies();
    for (int t = 0; t < TABLE_COUNT; t++) begin
      if (model_dirty[t]) begin
        if (model_pending[t] != model_active[t]) begin
          count_policy_changes++;
        end
        model_active[t] = model_pending[t];
        model_dirty[t]  = 1'b0;
      end
    end
  endfunction

  function automatic void check_outputs();
    // the update engine sees OPEN from a commit's acceptance until its CLOSE
    if (bundle_upd_state !== (model_close_pending ? BUNDLE_OPEN : model_state) ||
        bundle_csr_state !== model_state) begin
      fail($sformatf(
           "state %s (status %s), expected %s, close pending %b",
           bundle_upd_state.name(),
           bundle_csr_state.name(),
           model_state.name(),
           model_close_pending
           ));
      model_state = bundle_upd_state;
    end
    if (bundle_seq_generation !== model_generation || bundle_upd_generation !== model_generation ||
        bundle_csr_generation !== model_generation) begin
      fail($sformatf(
           "generation %0d/%0d/%0d, expected %0d",
           bundle_seq_generation,
           bundle_upd_generation,
           bundle_csr_generation,
           model_generation
           ));
      model_generation = bundle_seq_generation;
    end
    if (bundle_flag_parity !== model_owner[0]) begin
      fail($sformatf(
           "flag owner parity %b, expected %b (owner %0d)",
           bundle_flag_parity,
           model_owner[0],
           model_owner
           ));
    end
    if (bundle_upd_log_count !== LOG_COUNT_W'(model_count) ||
        bundle_csr_log_count !== LOG_COUNT_W'(model_count)) begin
      fail(
          $sformatf(
          "log count %0d/%0d, expected %0d", bundle_upd_log_count, bundle_csr_log_count, model_count
          ));
    end
    for (int t = 0; t < TABLE_COUNT; t++) begin
      if (bundle_seq_policy_active[t] !== model_active[t] ||
          bundle_seq_policy_pending[t] !== model_pending[t] ||
          bundle_seq_policy_dirty[t] !== model_dirty[t]) begin
        fail($sformatf(
             "table %0d policy active %h pending %h dirty %b, expected %h %h %b",
             t,
             bundle_seq_policy_active[t],
             bundle_seq_policy_pending[t],
             bundle_seq_policy_dirty[t],
             model_active[t],
             model_pending[t],
             model_dirty[t]
             ));
        model_active[t]  = bundle_seq_policy_active[t];
        model_pending[t] = bundle_seq_policy_pending[t];
        model_dirty[t]   = bundle_seq_policy_dirty[t];
      end
    end
    if (bundle_csr_commit !== (cycle == commit_point_cycle)) begin
      fail($sformatf("commit pulse %b", bundle_csr_commit));
    end
    if (bundle_csr_fail !== fail_pulse_due) begin
      fail($sformatf("fail pulse %b, expected %b", bundle_csr_fail, fail_pulse_due));
    end
    if (bundle_csr_abort !== (bundle_upd_req_done && request_pending &&
                              request_kind == BUNDLE_REQ_ABORT)) begin
      fail($sformatf("abort pulse %b", bundle_csr_abort));
    end
  endfunction

  function automatic void check_reset_outputs();
    if (bundle_upd_state !== BUNDLE_IDLE || bundle_seq_generation !== '0 ||
        bundle_flag_parity !== 1'b0 || bundle_upd_log_count !== '0 ||
        bundle_upd_walk_valid !== 1'b0 || bundle_upd_req_done !== 1'b0 ||
        bundle_lpm_flip !== 1'b0 || bundle_lpm_discard !== 1'b0 || bundle_csr_commit !== 1'b0 ||
        bundle_csr_abort !== 1'b0 || bundle_csr_fail !== 1'b0 ||
        bundle_seq_policy_dirty !== '0) begin
      fail("outputs during reset differ from the reset values");
    end
    for (int t = 0; t < TABLE_COUNT; t++) begin
      if (bundle_seq_policy_active[t] !== initial_policy(
              t
          ) || bundle_seq_policy_pending[t] !== initial_policy(
              t
          )) begin
        fail($sformatf("table %0d policy during reset", t));
      end
    end
  endfunction

  // one cycle of the model: scheduled changes, walk ends, output compare,
  // then the events of this cycle, which take effect in the next one
  task automatic monitor_cycle();
    walk_write_t expected;

    // commit point and drain
    if (cycle == commit_cycle + COMMIT_LAG) begin
      if (model_state != BUNDLE_OPEN) begin
        fail($sformatf("commit point in state %s", model_state.name()));
      end
      model_generation = model_generation + 1'b1;
      model_state = BUNDLE_DRAIN;
      model_close_owed = 1'b1;
      commit_point_cycle = cycle;
      sweep_cycle = cycle + DRAIN_CYCLES;
      commit_cycle = NEVER;
    end
    if (cycle == sweep_cycle) begin
      model_state = BUNDLE_SWEEP;
      sweep_cycle = NEVER;
      start_walk(1'b0, commit_point_cycle);
      walk_first_cycle = cycle;
    end

    // end of a rollback
    if (bundle_lpm_discard === 1'b1) begin
      if (!walk_active || !walk_rollback || !walk_may_end()) begin
        fail($sformatf("discard with %0d rollback writes outstanding", walk_expected.size()));
      end else begin
        finish_walk(cycle);
        discard_policies();
        count_discards++;
        rollback_over = 1'b1;
      end
    end

    // end of a sweep
    if (model_state == BUNDLE_SWEEP && bundle_csr_state === BUNDLE_IDLE) begin
      if (!walk_may_end()) begin
        fail($sformatf("sweep ended with %0d writes outstanding", walk_expected.size()));
      end
      if (bundle_lpm_flip !== 1'b1) begin
        fail("sweep ended without the flip pulse");
      end
      finish_walk(cycle);
      flip_policies();
      count_flips++;
      model_state = BUNDLE_IDLE;
      model_count = 0;
    end else if (bundle_lpm_flip === 1'b1) begin
      fail("flip pulse outside the end of a sweep");
    end

    // a closed rollback
    if ((model_state == BUNDLE_ROLLBACK || model_state == BUNDLE_FAILED) &&
        bundle_csr_state === BUNDLE_IDLE) begin
      if (!rollback_over || !request_pending ||
          !(request_kind inside {BUNDLE_REQ_ABORT, BUNDLE_REQ_CLOSE})) begin
        fail($sformatf(
             "%s left before its rollback ended and its bundle was closed", model_state.name()));
      end
      model_state = BUNDLE_IDLE;
      model_count = 0;
    end
    check_walk_late();

    if (cycle == after_done_cycle) begin
      if (bundle_upd_committed !== after_done_committed) begin
        fail($sformatf(
             "committed %b after the close, expected %b", bundle_upd_committed, after_done_committed
             ));
      end
      if (after_done_idle && model_state != BUNDLE_IDLE) begin
        fail($sformatf("state %s after the closing request", model_state.name()));
      end
      after_done_cycle = NEVER;
    end

    check_outputs();
    fail_pulse_due = 1'b0;

    // walk port
    if (bundle_upd_walk_valid === 1'b1) begin
      if (!walk_active || walk_expected.size() == 0) begin
        fail("walk write with none expected");
      end else begin
        if (bundle_walk_is_rollback !== walk_rollback) begin
          fail($sformatf(
               "walk direction %b, expected rollback %b", bundle_walk_is_rollback, walk_rollback));
        end
        if (walk_stall_previous && bundle_upd_walk_write !== walk_held) begin
          fail("walk write changed while stalled");
        end
        if (upd_bundle_walk_ready) begin
          expected = walk_expected.pop_front();
          if (bundle_upd_walk_write !== expected) begin
            fail({
                 $sformatf(
                     "walk write %0d of %0d: %s table %0d stash %b bank %b bucket %h",
                     walk_writes - walk_expected.size(),
                     walk_writes,
                     bundle_upd_walk_write.kind.name(),
                     bundle_upd_walk_write.em_table,
                     bundle_upd_walk_write.in_stash,
                     bundle_upd_walk_write.bank,
                     bundle_upd_walk_write.bucket
                 ),
                 $sformatf(
                     " slot %h entry %h, expected %s table %0d stash %b bank %b",
                     bundle_upd_walk_write.slot,
                     bundle_upd_walk_write.entry,
                     expected.kind.name(),
                     expected.em_table,
                     expected.in_stash,
                     expected.bank
                 ),
                 $sformatf(
                     " bucket %h slot %h entry %h", expected.bucket, expected.slot, expected.entry
                 )
                 });
          end
          count_walk_writes++;
          count_kind_writes[expected.kind]++;
          walk_last_write_cycle = cycle;
          walk_stall_previous   = 1'b0;
        end else begin
          walk_stalls++;
          count_stalls++;
          if (walk_stall_previous) begin
            walk_long_stall = 1'b1;
          end
          walk_stall_previous = 1'b1;
          walk_held = bundle_upd_walk_write;
        end
      end
    end else begin
      if (walk_stall_previous) begin
        fail("walk valid dropped while stalled");
      end
      walk_stall_previous = 1'b0;
    end

    // request completion
    if (bundle_upd_req_done === 1'b1) begin
      if (!request_pending) begin
        fail("done without a request");
      end else begin
        case (request_kind)
          BUNDLE_REQ_OPEN, BUNDLE_REQ_FAIL: begin
            if (cycle > request_cycle + 1) begin
              fail(
                  $sformatf(
                  "%s done %0d cycles after its request", request_kind.name(), cycle - request_cycle
                  ));
            end
            if (request_kind == BUNDLE_REQ_OPEN && request_eager && !walk_long_stall) begin
              if (cycle - open_commit_cycle > 2 * open_commit_records + OPEN_BOUND_BASE) begin
                fail($sformatf(
                     "open done %0d cycles after a commit of %0d records",
                     cycle - open_commit_cycle,
                     open_commit_records
                     ));
              end
              worst_open_margin =
                  max2(worst_open_margin, cycle - open_commit_cycle - 2 * open_commit_records);
              count_eager_opens++;
            end
          end
          BUNDLE_REQ_CLOSE: begin
            after_done_cycle = cycle + 1;
            after_done_idle  = request_state == BUNDLE_FAILED;
            if (request_state == BUNDLE_FAILED) begin
              after_done_committed = 1'b0;
              if (!rollback_over) begin
                fail("close of a failed bundle done before its rollback ended");
              end
            end else begin
              after_done_committed = 1'b1;
              if (!model_close_owed) begin
                fail("close done before the commit point");
              end
              if (cycle > max2(request_cycle, commit_point_cycle) + CLOSE_SLACK) begin
                fail($sformatf(
                     "close done %0d cycles after the commit point", cycle - commit_point_cycle));
              end
              model_close_owed = 1'b0;
            end
          end
          default: begin
            after_done_cycle = cycle + 1;
            after_done_idle = 1'b1;
            after_done_committed = bundle_upd_committed;
            if (!rollback_over) begin
              fail("abort done before its rollback ended");
            end
          end
        endcase
        request_pending = 1'b0;
      end
    end

    // request acceptance
    if (upd_bundle_req_valid && bundle_upd_req_ready === 1'b1) begin
      if (request_pending) begin
        fail("request accepted while another one runs");
      end
      request_pending = 1'b1;
      request_kind = upd_bundle_req;
      request_state = model_state;
      request_cycle = cycle;
      request_eager = open_eager;
      if (upd_bundle_req inside {BUNDLE_REQ_CLOSE, BUNDLE_REQ_ABORT}) begin
        model_close_pending = 1'b0;
      end
      case (upd_bundle_req)
        BUNDLE_REQ_OPEN: begin
          if (model_state != BUNDLE_IDLE || walk_active) begin
            fail($sformatf("open taken in state %s", model_state.name()));
          end
          model_state   = BUNDLE_OPEN;
          model_owner   = model_generation + 1'b1;
          model_count   = 0;
          rollback_over = 1'b0;
        end
        BUNDLE_REQ_FAIL: begin
          model_state = BUNDLE_FAILED;
          fail_pulse_due = 1'b1;
          start_walk(1'b1, cycle);
        end
        BUNDLE_REQ_ABORT: begin
          if (model_state == BUNDLE_OPEN) begin
            model_state = BUNDLE_ROLLBACK;
            start_walk(1'b1, cycle);
          end
        end
        default: begin
        end
      endcase
    end

    // log and policy writes of the open bundle
    if (upd_bundle_log_append) begin
      model_log[model_count] = upd_bundle_log_record;
      model_cancel[model_count] = 1'b0;
      model_count++;
    end
    if (upd_bundle_cancel) begin
      model_cancel[upd_bundle_cancel_index] = 1'b1;
    end
    if (upd_bundle_policy_write) begin
      model_pending[upd_bundle_policy_table] = upd_bundle_policy;
      model_dirty[upd_bundle_policy_table]   = 1'b1;
    end

    // commit accepted at the command port
    if (cmdrx_bundle_commit_accept) begin
      if (model_state == BUNDLE_OPEN) begin
        model_close_pending = 1'b1;
        commit_cycle = cycle;
        open_commit_cycle = cycle;
        open_commit_records = model_count;
      end else begin
        count_stray_commits++;
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      check_reset_outputs();
      model_reset();
      skid_writes = 0;
      skid_held_previous = 1'b0;
      upd_bundle_walk_held <= 1'b0;
    end else begin
      monitor_cycle();
      engine_skid();
    end
    cycle = cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      fail("watchdog expired");
      $display("TEST FAILED %s (watchdog)", test_name);
      $finish;
    end
  end

  // The engine's skid hands a taken write to its unit in the next cycle. In
  // burst mode the unit stalls at random as well, which the walk must wait for
  // once its own writes are all taken.
  task automatic engine_skid();
    bit deliver;
    deliver = port_like(ready_mode) || $urandom_range(3) != 0;
    skid_held_previous = upd_bundle_walk_held;
    if (skid_writes != 0) begin
      if (walk_active && walk_expected.size() == 0) begin
        walk_last_write_cycle = cycle;
        if (!deliver) begin
          walk_stalls++;
        end
      end
      if (deliver) begin
        skid_writes--;
      end
    end
    if (bundle_upd_walk_valid === 1'b1 && upd_bundle_walk_ready) begin
      skid_writes++;
    end
    upd_bundle_walk_held <= skid_writes != 0;
  endtask

  // walk port readiness
  always @(posedge clk) begin
    logic ready;
    case (ready_mode)
      READY_ALWAYS: ready = 1'b1;
      READY_ALTERNATE: begin
        ready_phase = !ready_phase;
        ready = ready_phase;
      end
      READY_PORT:   ready = !upd_bundle_walk_ready || $urandom_range(1) == 1;
      default: begin
        if (ready_stall_left != 0) begin
          ready_stall_left--;
          ready = 1'b0;
        end else if ($urandom_range(3) == 0) begin
          ready_stall_left = $urandom_range(12);
          ready = 1'b0;
        end else begin
          ready = 1'b1;
        end
      end
    endcase
    upd_bundle_walk_ready <= ready;
  end

  // driver
  task automatic idle(int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic request(bundle_request_e kind);
    upd_bundle_req_valid <= 1'b1;
    upd_bundle_req       <= kind;
    forever begin
      @(posedge clk);
      if (bundle_upd_req_ready) begin
        break;
      end
    end
    upd_bundle_req_valid <= 1'b0;
    upd_bundle_req       <= bundle_request_e'($urandom_range(3));
    while (!bundle_upd_req_done) begin
      @(posedge clk);
    end
  endtask

  task automatic wait_idle();
    while (bundle_csr_state != BUNDLE_IDLE) begin
      @(posedge clk);
    end
    @(posedge clk);
  endtask

  task automatic wait_state(bundle_state_e state);
    while (bundle_csr_state != state) begin
      @(posedge clk);
    end
  endtask

  task automatic commit_pulse();
    cmdrx_bundle_commit_accept <= 1'b1;
    @(posedge clk);
    cmdrx_bundle_commit_accept <= 1'b0;
  endtask

  task automatic open_bundle();
    request(BUNDLE_REQ_OPEN);
    driver_count = 0;
    driver_cancellable.delete();
  endtask

  // one logged operation; a delete of a pending add cancels its record and
  // appends a record that writes nothing, in one cycle or in two
  task automatic operation(mix_e mix);
    int unsigned  choice;
    int unsigned  pick;
    record_kind_e kind;
    bit           is_delete;

    // a skipped mix adds entries and cancels each one in the next operation
    choice = $urandom_range(99);
    if (mix == MIX_SKIPPED) begin
      choice = (driver_cancellable.size() != 0) ? 80 : $urandom_range(54);
    end else if (mix == MIX_WRITES) begin
      choice = $urandom_range(64);
    end

    upd_bundle_log_append <= 1'b1;
    if (choice < 65) begin
      kind = (choice < 35) ? RECORD_EXACT : (choice < 55) ? RECORD_ACL : RECORD_ROUTE;
      is_delete = mix != MIX_SKIPPED && $urandom_range(2) == 0;
      upd_bundle_log_record <= random_record(kind, is_delete);
      if (kind != RECORD_ROUTE && !is_delete) begin
        driver_cancellable.push_back(driver_count);
      end
    end else if (choice < 75) begin
      pick = $urandom_range(TABLE_COUNT - 1);
      upd_bundle_log_record   <= '0;
      upd_bundle_policy_write <= 1'b1;
      upd_bundle_policy_table <= TABLE_ID_W'(pick);
      upd_bundle_policy       <= random_policy(pick);
    end else if (choice < 90 && driver_cancellable.size() != 0) begin
      pick = $urandom_range(driver_cancellable.size() - 1);
      upd_bundle_log_record <= random_record(RECORD_NONE, 1'b1);
      if ($urandom_range(1) == 0) begin
        upd_bundle_log_append <= 1'b0;
        upd_bundle_cancel <= 1'b1;
        upd_bundle_cancel_index <= LOG_INDEX_W'(driver_cancellable[pick]);
        @(posedge clk);
        upd_bundle_cancel <= 1'b0;
        upd_bundle_log_append <= 1'b1;
      end else begin
        upd_bundle_cancel <= 1'b1;
        upd_bundle_cancel_index <= LOG_INDEX_W'(driver_cancellable[pick]);
      end
      driver_cancellable.delete(pick);
    end else begin
      upd_bundle_log_record <= random_record(RECORD_NONE, 1'($urandom));
    end
    @(posedge clk);
    driver_count++;
    upd_bundle_log_append   <= 1'b0;
    upd_bundle_cancel       <= 1'b0;
    upd_bundle_policy_write <= 1'b0;
    upd_bundle_log_record   <= random_record(record_kind_e'($urandom_range(3)), 1'($urandom));
    upd_bundle_policy_table <= TABLE_ID_W'($urandom);
    upd_bundle_cancel_index <= LOG_INDEX_W'($urandom);
  endtask

  task automatic fill_bundle(int unsigned records, mix_e mix, int unsigned gap_max);
    for (int unsigned i = 0; i < records; i++) begin
      operation(mix);
      if (gap_max != 0 && $urandom_range(3) == 0) begin
        idle($urandom_range(gap_max));
      end
    end
  endtask

  task automatic reset_pulse();
    #($urandom_range(1, 8));
    rst_n = 1'b0;
    count_resets++;
    idle($urandom_range(1, 4));
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // one bundle from open to close; reset_point interrupts it with a reset
  task automatic run_bundle(int unsigned records, mix_e mix, ending_e ending, ready_mode_e mode,
                            int unsigned close_delay, bit eager_open, reset_point_e reset_point);
    ready_mode = mode;
    open_bundle();
    fill_bundle(records, mix, 3);
    if (reset_point == RESET_OPEN) begin
      reset_pulse();
      return;
    end
    idle($urandom_range(4));

    case (ending)
      END_COMMIT: begin
        commit_pulse();
        idle(close_delay);
        request(BUNDLE_REQ_CLOSE);
        if ($urandom_range(3) == 0) begin
          idle($urandom_range(20));
          commit_pulse();
        end
        if (reset_point == RESET_DRAIN) begin
          idle($urandom_range(60));
          reset_pulse();
          return;
        end
        if (reset_point == RESET_SWEEP) begin
          if (bundle_csr_state == BUNDLE_DRAIN) begin
            wait_state(BUNDLE_SWEEP);
          end
          idle($urandom_range(records / 2 + 4));
          reset_pulse();
          return;
        end
        if (eager_open) begin
          open_eager = 1'b1;
          open_bundle();
          open_eager = 1'b0;
          return;
        end
        if ($urandom_range(3) == 0 && bundle_csr_state == BUNDLE_DRAIN) begin
          wait_state(BUNDLE_SWEEP);
          idle($urandom_range(records + 2));
          commit_pulse();
        end
      end
      END_ABORT: begin
        request(BUNDLE_REQ_ABORT);
      end
      default: begin
        request(BUNDLE_REQ_FAIL);
        if (reset_point == RESET_ROLLBACK) begin
          idle($urandom_range(records / 2 + 2));
          reset_pulse();
          return;
        end
        idle($urandom_range(records * 3));
        if (reset_point == RESET_FAILED) begin
          reset_pulse();
          return;
        end
        if (ending == END_FAIL_CLOSE) begin
          commit_pulse();
          idle($urandom_range(3));
          request(BUNDLE_REQ_CLOSE);
        end else begin
          request(BUNDLE_REQ_ABORT);
        end
      end
    endcase
    wait_idle();
    if ($urandom_range(5) == 0) begin
      commit_pulse();
      idle($urandom_range(3));
    end
  endtask

  // after a reset the next open is presented in the first cycle out of reset
  task automatic after_reset();
    request(BUNDLE_REQ_OPEN);
    driver_count = 0;
    driver_cancellable.delete();
    fill_bundle($urandom_range(20), MIX_RANDOM, 2);
    request(BUNDLE_REQ_ABORT);
    wait_idle();
  endtask

  task automatic run_random(int unsigned bundles);
    int unsigned  records;
    int unsigned  pick;
    ending_e      ending;
    ready_mode_e  mode;
    mix_e         mix;
    int unsigned  close_delay;
    reset_point_e reset_point;
    for (int unsigned b = 0; b < bundles; b++) begin
      pick = $urandom_range(99);
      records = (pick < 10) ? 0 : (pick < 60) ? $urandom_range(1, 40) : (pick < 90) ?
          $urandom_range(41, 400) : $urandom_range(401, LOG_DEPTH);
      pick = $urandom_range(99);
      ending = (pick < 55) ? END_COMMIT : (pick < 75) ? END_ABORT :
          (pick < 90) ? END_FAIL_CLOSE : END_FAIL_ABORT;
      mode = ready_mode_e'($urandom_range(3));
      pick = $urandom_range(9);
      mix = (pick < 7) ? MIX_RANDOM : (pick < 9) ? MIX_WRITES : MIX_SKIPPED;
      close_delay = ($urandom_range(9) == 0) ? $urandom_range(9, 150) : $urandom_range(8);
      reset_point = RESET_NONE;
      if ($urandom_range(39) == 0) begin
        reset_point = (ending == END_COMMIT) ? reset_point_e'($urandom_range(3)) :
            (ending == END_ABORT) ? RESET_OPEN : reset_point_e'($urandom_range(4, 5));
      end
      if (verbose) begin
        $display("cycle %0d: bundle %0d, %0d records, %s, %s, %s, close after %0d, reset %s",
                 cycle, b, records, mix.name(), ending.name(), mode.name(), close_delay,
                 reset_point.name());
      end
      run_bundle(records, mix, ending, mode, close_delay, $urandom_range(4) == 0, reset_point);
      if (reset_point != RESET_NONE) begin
        after_reset();
      end else if (bundle_csr_state == BUNDLE_OPEN) begin
        request(BUNDLE_REQ_ABORT);
        wait_idle();
      end
    end
  endtask

  task automatic run_directed();
    ending_e endings[4] = '{END_COMMIT, END_ABORT, END_FAIL_CLOSE, END_FAIL_ABORT};
    int unsigned delays[8] = '{1, 2, 3, 4, 5, 8, 40, 130};

    // empty bundles, each ending
    foreach (endings[e]) begin
      run_bundle(0, MIX_RANDOM, endings[e], READY_ALWAYS, 1, 1'b0, RESET_NONE);
    end

    // the close request before and after the commit point and the sweep
    foreach (delays[d]) begin
      run_bundle(6, MIX_WRITES, END_COMMIT, READY_PORT, delays[d], 1'b0, RESET_NONE);
    end

    // full logs at the slowest port, each ending
    foreach (endings[e]) begin
      run_bundle(LOG_DEPTH, MIX_WRITES, endings[e], READY_ALTERNATE, 2, 1'b0, RESET_NONE);
    end
    run_bundle(LOG_DEPTH, MIX_WRITES, END_COMMIT, READY_ALTERNATE, 2, 1'b1, RESET_NONE);
    request(BUNDLE_REQ_ABORT);
    wait_idle();
    run_bundle(LOG_DEPTH, MIX_SKIPPED, END_COMMIT, READY_ALTERNATE, 2, 1'b0, RESET_NONE);
    run_bundle(LOG_DEPTH, MIX_SKIPPED, END_FAIL_CLOSE, READY_ALTERNATE, 2, 1'b0, RESET_NONE);
    run_bundle(LOG_DEPTH, MIX_RANDOM, END_COMMIT, READY_ALWAYS, 2, 1'b0, RESET_NONE);
    run_bundle(LOG_DEPTH, MIX_RANDOM, END_ABORT, READY_BURST, 2, 1'b0, RESET_NONE);

    // resets at each point of a bundle
    for (int r = RESET_OPEN; r <= RESET_FAILED; r++) begin
      run_bundle(200, MIX_RANDOM, (r <= RESET_SWEEP) ? END_COMMIT : END_FAIL_CLOSE, READY_PORT, 2,
                 1'b0, reset_point_e'(r));
      after_reset();
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "bundle";
    end
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    if (!$value$plusargs("verbose=%d", verbose)) begin
      verbose = 1'b0;
    end
    $display("TEST STARTED %s", test_name);

    rst_n                      = 1'b1;
    cmdrx_bundle_commit_accept = 1'b0;
    upd_bundle_req_valid       = 1'b0;
    upd_bundle_req             = BUNDLE_REQ_OPEN;
    upd_bundle_log_append      = 1'b0;
    upd_bundle_log_record      = '0;
    upd_bundle_cancel          = 1'b0;
    upd_bundle_cancel_index    = '0;
    upd_bundle_policy_write    = 1'b0;
    upd_bundle_policy_table    = '0;
    upd_bundle_policy          = '0;
    upd_bundle_walk_ready      = 1'b0;
    upd_bundle_walk_held       = 1'b0;
    skid_writes                = 0;
    skid_held_previous         = 1'b0;
    ready_mode                 = READY_ALWAYS;
    ready_phase                = 1'b0;
    ready_stall_left           = 0;
    cycle                      = 0;
    error_count                = 0;
    worst_sweep_per_record     = 0.0;
    worst_rollback_per_record  = 0.0;
    worst_sweep_margin         = -1000000;
    worst_rollback_margin      = -1000000;
    worst_open_margin          = -1000000;
    worst_rate_excess          = -1000000;
    model_reset();

    // the reset is asserted by an edge so that a random start state is reset
    #1 rst_n = 1'b0;
    idle(4);
    @(negedge clk);
    rst_n = 1'b1;
    idle(2);

    run_directed();
    $display("directed part done at cycle %0d, errors %0d", cycle, error_count);
    run_random(260);
    idle(8);

    $write("sweeps %0d, rollbacks %0d, full-log walks %0d, ", count_sweeps, count_rollbacks,
           count_full_walks);
    $display("walk writes %0d (exact %0d, acl %0d, route %0d)", count_walk_writes,
             count_kind_writes[RECORD_EXACT], count_kind_writes[RECORD_ACL],
             count_kind_writes[RECORD_ROUTE]);
    $write("skipped records: cancelled %0d, no write %0d; ", count_skipped_cancel,
           count_skipped_none);
    $display("stall cycles %0d, walks with long stalls %0d", count_stalls, count_long_stall_walks);
    $write("policy flips %0d (changed %0d), discards %0d, ", count_flips, count_policy_changes,
           count_discards);
    $display("stray commits %0d, early opens %0d, resets %0d", count_stray_commits,
             count_eager_opens, count_resets);
    $write("sweep: %0d bounded walks, worst %0.3f walk cycles per record (N >= 256), ",
           bounded_sweeps, worst_sweep_per_record);
    $display("worst 2N + %0d after the commit point (bound 2N + %0d)", worst_sweep_margin,
             SWEEP_BOUND_BASE);
    $write("rollback: %0d bounded walks, worst %0.3f walk cycles per record (N >= 256), ",
           bounded_rollbacks, worst_rollback_per_record);
    $display("worst 2N + %0d after the request (bound 2N + %0d)", worst_rollback_margin,
             ROLLBACK_BOUND_BASE);
    $display(
        "open after commit: worst 2N + %0d (bound 2N + %0d); walk length worst N + stalls + %0d",
        worst_open_margin, OPEN_BOUND_BASE, worst_rate_excess);

    // the run must have exercised what it claims to check
    if (count_sweeps < 100 || count_rollbacks < 60 || count_full_walks < 8 ||
        count_skipped_cancel == 0 || count_skipped_none == 0 || count_long_stall_walks == 0 ||
        count_policy_changes == 0 || count_discards < 60 || count_stray_commits < 10 ||
        count_eager_opens < 10 || count_resets < 5 || bounded_sweeps < 50 ||
        bounded_rollbacks < 30 || count_kind_writes[RECORD_EXACT] == 0 ||
        count_kind_writes[RECORD_ACL] == 0 || count_kind_writes[RECORD_ROUTE] == 0) begin
      fail("coverage of the run is short");
    end

    if (error_count == 0) begin
      $display("TEST PASSED %s", test_name);
    end else begin
      $display("TEST FAILED %s (%0d errors)", test_name, error_count);
    end
    $finish;
  end

endmodule
