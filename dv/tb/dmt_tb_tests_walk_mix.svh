typedef enum int {
  WALK_EM_ADD,
  WALK_EM_DELETE,
  WALK_EM_DELETE_ADDED,
  WALK_EM_READD,
  WALK_ACL_ADD,
  WALK_ACL_DELETE,
  WALK_ACL_DELETE_ADDED,
  WALK_ACL_READD,
  WALK_ROUTE_ADD,
  WALK_ROUTE_DELETE,
  WALK_ROUTE_DELETE_ADDED,
  WALK_ROUTE_READD,
  WALK_POLICY,
  WALK_KINDS
} walk_record_e;

typedef enum int {
  WALK_FAIL_NONE,
  WALK_FAIL_EM_DUPLICATE,
  WALK_FAIL_ACL_DUPLICATE,
  WALK_FAIL_ROUTE_DUPLICATE,
  WALK_FAIL_EM_NOT_FOUND,
  WALK_FAIL_ACL_NOT_FOUND,
  WALK_FAIL_ROUTE_NOT_FOUND,
  WALK_FAIL_LOG_FULL
} walk_failure_e;

typedef enum int {
  WALK_COMMIT,
  WALK_ABORT,
  WALK_FAILED
} walk_closing_e;

typedef struct packed {
  walk_closing_e closing;
  int operations;
  walk_failure_e failure;
} walk_plan_t;

// one bundle on its way through the port
class dmt_walk_bundle;
  int index;
  walk_plan_t plan;
  int logged;
  dmt_command operations[$];
  logic [7:0] expected[$];
  dmt_command failing;
  dmt_command closing;
  dmt_command opening;
  hv_t probes[$];
  int kinds[WALK_KINDS];
  longint stalled_at_closing;
endclass

// bundles of every record kind, interleaved, closed by COMMIT, by ABORT or after a failed
// operation, each followed at once by the next OPEN, under keys every second cycle.
class dmt_walk_tests;
  localparam int AFTER_FAILURE = 16;

  dmt_test test;
  dmt_model model;
  dmt_parser parser;

  int vrfs[$];
  bit protected_ids[string];
  bit stalls;
  bit stalling;
  bit stall_request;
  longint stalled_cycles;

  // the bundle's new set as the commands are queued, before any of them completes
  bit state[string];
  dmt_rule added[3][$];
  dmt_rule removed[3][$];
  dmt_rule touched[$];

  // worst margin to the bound, per way of closing
  longint slack[3];
  int slack_operations[3];

  function new(dmt_test test);
    this.test = test;
    model = test.model;
    parser = test.parser;
    foreach (slack[i]) slack[i] = -1;
  endfunction

  static function string kind_name(walk_record_e kind);
    string name = kind.name();
    return name.substr(5, name.len() - 1);
  endfunction

  static function string closing_name(walk_closing_e closing);
    case (closing)
      WALK_COMMIT: return "commit";
      WALK_ABORT: return "abort";
      default: return "failed";
    endcase
  endfunction

  static function walk_plan_t round(walk_closing_e closing, int operations,
                                    walk_failure_e failure = WALK_FAIL_NONE);
    walk_plan_t plan;
    plan.closing = closing;
    plan.operations = operations;
    plan.failure = failure;
    return plan;
  endfunction

  function void plans(string name, output walk_plan_t rounds[$]);
    rounds.delete();
    case (name)
      "commit": begin
        int sizes[6] = '{300, 1024, 500, 800, 200, 1024};
        foreach (sizes[i]) rounds.push_back(round(WALK_COMMIT, sizes[i]));
      end
      "abort": begin
        int sizes[6] = '{300, 1024, 500, 800, 200, 1024};
        foreach (sizes[i]) rounds.push_back(round(WALK_ABORT, sizes[i]));
      end
      "fail": begin
        rounds.push_back(round(WALK_FAILED, 600, WALK_FAIL_EM_DUPLICATE));
        rounds.push_back(round(WALK_FAILED, 500, WALK_FAIL_ACL_DUPLICATE));
        rounds.push_back(round(WALK_FAILED, 800, WALK_FAIL_ROUTE_NOT_FOUND));
        rounds.push_back(round(WALK_FAILED, 400, WALK_FAIL_EM_NOT_FOUND));
        rounds.push_back(round(WALK_FAILED, int'(LOG_DEPTH), WALK_FAIL_LOG_FULL));
        rounds.push_back(round(WALK_FAILED, 300, WALK_FAIL_ROUTE_DUPLICATE));
        rounds.push_back(round(WALK_FAILED, 700, WALK_FAIL_ACL_NOT_FOUND));
      end
      "stall": begin
        rounds.push_back(round(WALK_COMMIT, 600));
        rounds.push_back(round(WALK_ABORT, 500));
        rounds.push_back(round(WALK_FAILED, 700, WALK_FAIL_EM_DUPLICATE));
        rounds.push_back(round(WALK_COMMIT, int'(LOG_DEPTH)));
        rounds.push_back(round(WALK_FAILED, int'(LOG_DEPTH), WALK_FAIL_LOG_FULL));
        rounds.push_back(round(WALK_ABORT, 300));
        rounds.push_back(round(WALK_FAILED, 400, WALK_FAIL_ROUTE_NOT_FOUND));
      end
      default: dmt_report::error($sformatf("no walk plan named %s", name));
    endcase
  endfunction

  task run();
    string name = "commit";
    walk_plan_t rounds[$];
    dmt_walk_bundle current;
    dmt_walk_bundle next;
    void'($value$plusargs("plan=%s", name));
    stalls = name == "stall";
    plans(name, rounds);
    test.start();
    if (!model.acl_built || !model.route_built) begin
      dmt_report::error("the walk tests need the ACL engines and the route table built");
      return;
    end
    setup();

    if (stalls) begin
      stalling = 1'b1;
      fork
        stall();
      join_none
    end

    // every round queues its bundle, its closing command and the next OPEN
    void'(test.send(test.make_control(OP_BUNDLE_OPEN), 1'b1));
    queue(0, rounds[0], 1'b1, current);
    foreach (rounds[r]) begin
      watch(current);
      if (r + 1 < rounds.size()) queue(r + 1, rounds[r+1], 1'b1, next);
      else queue(r + 1, round(WALK_COMMIT, 40), 1'b0, next);
      judge(current);
      current = next;
    end
    watch(current);
    judge(current);

    stalling = 1'b0;
    test.host.ready_hold_low = 1'b0;
    test.host.ready_percent = 100;
    $display("MEASURE walk_mix plan=%s rounds=%0d stalled_cycles=%0d", name, rounds.size(),
             stalled_cycles);
    for (int c = 0; c < 3; c++)
      if (slack[c] >= 0)
        $display(
            "MEASURE walk_mix closing=%s worst_slack=%0d n=%0d",
            closing_name(
                walk_closing_e'(c)
            ),
            slack[c],
            slack_operations[c]
        );
    test.quiesce();
    test.check_all_registers();
  endtask

  // ACL masks and owners, VRF entries, then a committed set with something of every kind
  task setup();
    logic [ACL_KEY_W-1:0] masks[8];
    int memories[8] = '{4, 4, 4, 4, 0, 0, 0, 0};
    dmt_command operations[$];
    dmt_command closing;
    foreach (masks[m]) masks[m] = '0;
    masks[0] = test.byte_mask(2, 9);
    masks[1] = test.byte_mask(2, 5);
    masks[2] = test.byte_mask(10, 17);
    masks[3] = test.byte_mask(18, 39);
    test.acl_layout_setup(1, masks, memories);
    test.acl_layout_setup(5, masks, memories);
    for (int v = 0; v < 32; v++) vrfs.push_back(7 * v + 1);
    test.setup_vrfs(vrfs);
    foreach (parser.vrf_key[v]) protected_ids[name_of(0, exact_id(parser.vrf_key[v]))] = 1'b1;

    test.host.gap_percent = 0;
    test.host.ready_percent = 100;
    parser.hit_percent = '{50, 60, 40, 0, 40, 60};
    parser.route_percent = 40;
    parser.recent_percent = 30;
    parser.start(1'b1);

    clear();
    void'(test.send(test.make_control(OP_BUNDLE_OPEN), 1'b1));
    test.policies_goto_next();
    for (int i = 0; i < 360; i++) begin
      walk_record_e kind = i % 3 == 0 ? WALK_EM_ADD : (i % 3 == 1 ? WALK_ACL_ADD : WALK_ROUTE_ADD);
      operations.push_back(test.send(record(kind), 1'b1));
    end
    closing = test.send(test.make_control(OP_BUNDLE_COMMIT), 1'b1);
    test.wait_commands();
    foreach (operations[i])
      test.expect_status(operations[i], STATUS_OK, "operation of the first bundle");
    test.expect_status(closing, STATUS_OK, "commit of the first bundle");
    $display("MEASURE walk_mix committed entries=%0d,%0d,%0d acl=%0d,%0d routes=%0d",
             model.store[0].count(), model.store[2].count(), model.store[4].count(),
             model.store[1].count(), model.store[5].count(), model.store[3].count());
  endtask

  // the completion stream is held off for stretches and pulsed between them. A closing
  // command cuts the pulsed stretch short, so that every walk meets a stall however short.
  task stall();
    while (stalling) begin
      int low = $urandom_range(20, 300);
      int high = $urandom_range(10, 200);
      test.host.ready_hold_low = 1'b1;
      for (int i = 0; i < low && stalling; i++) begin
        test.cycles(1);
        stalled_cycles++;
      end
      test.host.ready_hold_low = 1'b0;
      test.host.ready_percent  = $urandom_range(30, 100);
      for (int i = 0; i < high && stalling && !stall_request; i++) test.cycles(1);
      stall_request = 1'b0;
    end
    test.host.ready_hold_low = 1'b0;
    test.host.ready_percent  = 100;
  endtask

  // the bundle's picture of the new set

  function void clear();
    state.delete();
    touched.delete();
    for (int f = 0; f < 3; f++) begin
      added[f].delete();
      removed[f].delete();
    end
  endfunction

  static function string name_of(int t, string id);
    return $sformatf("%0d%s", t, id);
  endfunction

  function bit present(dmt_rule rule);
    string name = name_of(rule.table_index, rule.id());
    if (state.exists(name)) return state[name];
    return model.store[rule.table_index].committed.exists(rule.id());
  endfunction

  // a committed rule of table t that this bundle has not touched
  function dmt_rule pick_committed(int t);
    for (int tries = 0; tries < 40; tries++) begin
      dmt_rule rule = model.store[t].random_rule();
      string   name;
      if (rule == null) return null;
      name = name_of(t, rule.id());
      if (!state.exists(name) && !protected_ids.exists(name)) return rule;
    end
    return null;
  endfunction

  static function dmt_rule take(ref dmt_rule rules[$]);
    int index = $urandom_range(0, rules.size() - 1);
    dmt_rule rule = rules[index];
    rules.delete(index);
    return rule;
  endfunction

  static function int family_of(dmt_rule rule);
    case (rule.kind)
      KIND_EXACT: return 0;
      KIND_ACL: return 1;
      default: return 2;
    endcase
  endfunction

  static function int exact_table();
    int roll = $urandom_range(0, 9);
    return roll < 2 ? 0 : (roll < 6 ? 2 : 4);
  endfunction

  static function int acl_table();
    return $urandom_range(0, 1) == 0 ? 1 : 5;
  endfunction

  function dmt_command add(dmt_rule rule);
    int f = family_of(rule);
    state[name_of(rule.table_index, rule.id())] = 1'b1;
    added[f].push_back(rule);
    touched.push_back(rule);
    case (f)
      0: return test.make_add(rule);
      1: return test.make_acl_add(rule, 1'b1);
      default: return test.make_route_add(rule);
    endcase
  endfunction

  function dmt_command remove(dmt_rule rule);
    int f = family_of(rule);
    state[name_of(rule.table_index, rule.id())] = 1'b0;
    removed[f].push_back(rule);
    touched.push_back(rule);
    case (f)
      0: return test.make_delete(rule.table_index, rule.key);
      1: return dmt_command::acl_delete(rule, test.host.tag());
      default: return test.make_route_delete(rule);
    endcase
  endfunction

  function dmt_rule fresh(int f);
    dmt_rule rule;
    case (f)
      0: begin
        int t = exact_table();
        do rule = test.random_rule(t, dmt_layout::random_key(t)); while (present(rule));
      end
      1: begin
        int t = acl_table();
        do rule = test.random_acl_rule(t, $urandom_range(0, 3)); while (present(rule));
      end
      default: begin
        do rule = test.random_route(vrfs[$urandom_range(0, vrfs.size()-1)], $urandom_range(0, 1));
            while (present(rule));
      end
    endcase
    return rule;
  endfunction

  // the same key, rule or route with a new action
  function dmt_rule again(dmt_rule old);
    case (family_of(
        old
    ))
      0: return test.random_rule(old.table_index, old.key);
      1: return test.tied_acl_rule(old.table_index, old.mask_index, old.key);
      default: return test.make_route(old.vrf, old.family, old.length, old.prefix);
    endcase
  endfunction

  // one record of the kind, or of the nearest kind that the new set allows; kind is updated
  function dmt_command record(inout walk_record_e kind);
    int f = kind == WALK_POLICY ? -1 : int'(kind) / 4;
    int step = f < 0 ? 0 : int'(kind) % 4;
    if (f < 0) return test.random_policy($urandom_range(0, 5));
    if (step == 3 && removed[f].size() == 0) step = 2;
    if (step == 2 && added[f].size() == 0) step = 1;
    if (step == 1) begin
      dmt_rule rule = pick_committed(f == 0 ? exact_table() : (f == 1 ? acl_table() : 3));
      kind = walk_record_e'(4 * f + (rule == null ? 0 : 1));
      return rule == null ? add(fresh(f)) : remove(rule);
    end
    kind = walk_record_e'(4 * f + step);
    case (step)
      0: return add(fresh(f));
      2: return remove(take(added[f]));
      default: return add(again(take(removed[f])));
    endcase
  endfunction

  // an operation that the specification fails with the status given
  function dmt_command failing_record(walk_failure_e failure, output logic [7:0] status);
    dmt_rule rule;
    int f;
    status = STATUS_DUPLICATE;
    case (failure)
      WALK_FAIL_EM_DUPLICATE, WALK_FAIL_ACL_DUPLICATE, WALK_FAIL_ROUTE_DUPLICATE: begin
        f = failure == WALK_FAIL_EM_DUPLICATE ? 0 : (failure == WALK_FAIL_ACL_DUPLICATE ? 1 : 2);
        if (added[f].size() > 0) rule = added[f][$urandom_range(0, added[f].size()-1)];
        else rule = pick_committed(f == 0 ? exact_table() : (f == 1 ? acl_table() : 3));
        rule = again(rule);
        case (f)
          0: return test.make_add(rule);
          1: return test.make_acl_add(rule, 1'b1);
          default: return test.make_route_add(rule);
        endcase
      end
      WALK_FAIL_EM_NOT_FOUND, WALK_FAIL_ACL_NOT_FOUND, WALK_FAIL_ROUTE_NOT_FOUND: begin
        status = STATUS_NOT_FOUND;
        f = failure == WALK_FAIL_EM_NOT_FOUND ? 0 : (failure == WALK_FAIL_ACL_NOT_FOUND ? 1 : 2);
        rule = removed[f].size() > 0 ? removed[f][$urandom_range(0, removed[f].size()-1)] :
            fresh(f);
        case (f)
          0: return test.make_delete(rule.table_index, rule.key);
          1: return dmt_command::acl_delete(rule, test.host.tag());
          default: return test.make_route_delete(rule);
        endcase
      end
      default: begin
        walk_record_e kind = walk_record_e'($urandom_range(0, int'(WALK_KINDS) - 1));
        status = STATUS_LOG_FULL;
        return record(kind);
      end
    endcase
  endfunction

  static function int weight(walk_record_e kind);
    case (kind)
      WALK_EM_ADD: return 14;
      WALK_ACL_ADD: return 12;
      WALK_ROUTE_ADD: return 10;
      WALK_EM_DELETE: return 7;
      WALK_EM_DELETE_ADDED, WALK_EM_READD, WALK_ACL_DELETE, WALK_POLICY: return 6;
      default: return 5;
    endcase
  endfunction

  // record kinds in their proportions, at least two of each, shuffled
  function void deck(int operations, output walk_record_e kinds[$]);
    int total = 0;
    kinds.delete();
    for (int k = 0; k < int'(WALK_KINDS); k++) total += weight(walk_record_e'(k));
    for (int k = 0; k < int'(WALK_KINDS); k++) begin
      int count = operations * weight(walk_record_e'(k)) / total;
      if (count < 2) count = 2;
      for (int i = 0; i < count; i++) kinds.push_back(walk_record_e'(k));
    end
    while (kinds.size() < operations) kinds.push_back(walk_record_e'(4 * $urandom_range(0, 2)));
    kinds.shuffle();
  endfunction

  // keys of what the bundle touched: EM keys, packets matching ACL rules, addresses in routes
  function hv_t probe_of(dmt_rule rule);
    case (family_of(
        rule
    ))
      0: return test.hv_for(rule.table_index, rule.key);
      1: begin
        logic [ACL_KEY_W-1:0] mask = model.acl_mask[rule.table_index==1?0 : 1][rule.mask_index];
        return dmt_layout::place_masked(
            rule.table_index, rule.key, mask, test.hv_for(0, dmt_layout::random_key(0))
        );
      end
      default: begin
        logic [63:0] address = rule.prefix | (~prefix_trim(
            '1, rule.length
        ) & {$urandom(), $urandom()});
        return test.route_hv(rule.vrf, rule.family, address);
      end
    endcase
  endfunction

  // queues one bundle, its closing command and, with reopen, the next OPEN
  task queue(int index, walk_plan_t plan, bit reopen, output dmt_walk_bundle bundle);
    walk_record_e kinds[$];
    int fail_at = -1;
    int total = plan.operations;
    bundle = new();
    bundle.index = index;
    bundle.plan = plan;
    foreach (bundle.kinds[k]) bundle.kinds[k] = 0;
    clear();
    if (plan.closing == WALK_FAILED) begin
      fail_at = plan.failure == WALK_FAIL_LOG_FULL ? plan.operations : plan.operations / 2;
      total   = fail_at + 1 + AFTER_FAILURE;
    end
    deck(total, kinds);
    bundle.logged = fail_at >= 0 ? fail_at : plan.operations;

    for (int i = 0; i < total; i++) begin
      dmt_command command;
      logic [7:0] status = STATUS_OK;
      if (i == fail_at) begin
        command = failing_record(plan.failure, status);
        command.note = "fails the bundle";
        bundle.failing = command;
      end else begin
        walk_record_e kind = kinds[i];
        command = record(kind);
        if (fail_at >= 0 && i > fail_at) status = STATUS_BUNDLE_FAILED;
        else bundle.kinds[kind]++;
      end
      bundle.operations.push_back(test.send(command, 1'b1));
      bundle.expected.push_back(status);
    end
    bundle.closing = test.send(
        test.make_control(plan.closing == WALK_ABORT ? OP_BUNDLE_ABORT : OP_BUNDLE_COMMIT), 1'b1);
    if (reopen) bundle.opening = test.send(test.make_control(OP_BUNDLE_OPEN), 1'b1);

    touched.shuffle();
    foreach (touched[i]) if (i < 160) bundle.probes.push_back(probe_of(touched[i]));
  endtask

  // from the transfer of the closing command to its completion, with keys of what the bundle
  // touched spread over the walk
  task watch(dmt_walk_bundle bundle);
    longint limit = test.env.cycle + 2_000_000;
    longint at;
    int step;
    while (!bundle.closing.accepted && !bundle.closing.lost && test.env.cycle < limit)
      test.cycles(1);
    bundle.stalled_at_closing = stalled_cycles;
    stall_request = stalls;
    at = test.env.cycle + 8;
    step = (2 * bundle.logged + 400) / (bundle.probes.size() + 1);
    if (step < 4) step = 4;
    foreach (bundle.probes[i]) begin
      while (parser.schedule.exists(
          at
      ) || parser.schedule.exists(
          at - 1
      ) || parser.schedule.exists(
          at + 1
      ))
      at++;
      parser.schedule[at] = bundle.probes[i];
      if (at > test.last_scheduled) test.last_scheduled = at;
      at += step;
    end
    test.wait_command(bundle.closing, 2_000_000);
  endtask

  // statuses, and the closing or reopening time against its bound
  task judge(dmt_walk_bundle bundle);
    walk_closing_e closing = bundle.plan.closing;
    string what = $sformatf(
        "round %0d (%s of %0d)", bundle.index, closing_name(closing), bundle.plan.operations
    );
    string text = "";
    longint measured = -1;
    longint bound = 0;
    longint from_abort = -1;
    longint stalled;
    if (bundle.opening != null) test.wait_command(bundle.opening, 2_000_000);
    stalled = stalled_cycles - bundle.stalled_at_closing;

    foreach (bundle.operations[i])
      test.expect_status(bundle.operations[i], bundle.expected[i], $sformatf(
                         "%s, operation %0d", what, i));
    test.expect_status(bundle.closing, closing == WALK_FAILED ? STATUS_BUNDLE_FAILED : STATUS_OK,
                       what);
    if (bundle.opening != null)
      test.expect_status(bundle.opening, STATUS_OK, {"OPEN right behind ", what});
    foreach (bundle.kinds[k]) begin
      text = {text, $sformatf(" %s=%0d", kind_name(walk_record_e'(k)), bundle.kinds[k])};
      if (bundle.kinds[k] == 0 && bundle.plan.operations >= 200)
        dmt_report::error($sformatf("%s: no record of kind %s", what, kind_name(walk_record_e'(k))
                          ));
    end

    // the ABORT is timed from the later of its transfer and the completion of the last
    // operation, because the port may take it while that operation still runs.
    case (closing)
      WALK_COMMIT: begin
        if (bundle.opening != null && bundle.opening.done) begin
          measured = bundle.opening.completion_cycle - bundle.closing.last_cycle;
          bound = 2 * bundle.logged + 256;
        end
      end
      WALK_ABORT: begin
        longint start = bundle.closing.last_cycle;
        if (bundle.operations.size() > 0 && bundle.operations[$].completion_cycle > start)
          start = bundle.operations[$].completion_cycle;
        from_abort = bundle.closing.completion_cycle - bundle.closing.last_cycle;
        measured = bundle.closing.completion_cycle - start;
        bound = 2 * bundle.logged + 64;
      end
      default: begin
        measured = bundle.closing.completion_cycle - bundle.failing.completion_cycle;
        bound = 2 * bundle.logged + 64;
        if (!stalls && bundle.closing.last_cycle > bundle.failing.completion_cycle + bound / 2)
          dmt_report::error($sformatf(
                            "%s: the closing COMMIT came %0d cycles after the failure, too late to time the rollback",
                            what,
                            bundle.closing.last_cycle - bundle.failing.completion_cycle
                            ));
      end
    endcase
    $display(
        "MEASURE walk_mix round=%0d closing=%s commands=%0d logged=%0d cycles=%0d%s bound=%0d stalled=%0d kinds:%s",
        bundle.index, closing_name(closing), bundle.operations.size(), bundle.logged, measured,
        from_abort >= 0 ? $sformatf(" from_abort=%0d", from_abort) : "", bound, stalled, text);

    // with stalls the bound does not apply, but the walk must have met a stall
    if (stalls) begin
      if (bundle.opening != null && stalled == 0)
        dmt_report::error($sformatf("%s: no stall of the completion stream during the walk", what));
      return;
    end
    if (measured < 0) return;
    if (measured > bound)
      dmt_report::error($sformatf(
                        "%s: %0d cycles, bound 2N + %0d = %0d for N = %0d",
                        what,
                        measured,
                        closing == WALK_COMMIT ? 256 : 64,
                        bound,
                        bundle.logged
                        ));
    if (slack[closing] < 0 || bound - measured < slack[closing]) begin
      slack[closing] = bound - measured;
      slack_operations[closing] = bundle.logged;
    end
  endtask
endclass

task dmt_test::test_walk_mix();
  dmt_walk_tests tests = new(this);
  tests.run();
endtask
