typedef enum int {
  PACE_EXACT,
  PACE_ACL,
  PACE_ROUTE
} pace_kind_e;

// bundles of adds of one kind, rolled back by ABORT or swept after a COMMIT, and the deletes of
// the committed adds, each closing command with an OPEN right behind it, under keys at one
// spacing from the first operation of the bundle to the end of its walk. Exact-match adds go
// round the tables of +exact_tables (0, 2 and 4 unless given), and +key_table=t leads every key
// to table t.
class dmt_walk_pace_tests;
  localparam int SPACING_NONE = 0;
  localparam int SPACING_MIX = -1;

  dmt_test test;
  dmt_model model;
  dmt_parser parser;

  int spacing;
  string spacing_name;
  bit pacing;
  longint next_key;
  longint key_cycles[$];
  int keys_scheduled;

  int vrfs[$];
  int route_longest;
  int exact_tables[$];
  int key_table;
  bit used[string];
  int figures;
  int over_bound;

  function new(dmt_test test);
    this.test = test;
    model = test.model;
    parser = test.parser;
  endfunction

  static function string kind_name(pace_kind_e kind);
    case (kind)
      PACE_EXACT: return "exact";
      PACE_ACL: return "acl";
      default: return "route";
    endcase
  endfunction

  // a comma-separated plusarg, or the default when it is absent
  static function void words(string plusarg, string fallback, output string list[$]);
    string text = fallback;
    int start = 0;
    void'($value$plusargs({plusarg, "=%s"}, text));
    list.delete();
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text[i] == ",") begin
        if (i > start) list.push_back(text.substr(start, i - 1));
        start = i + 1;
      end
    end
  endfunction

  static function bit exact_table(int t);
    return t >= 0 && t < int'(TABLE_COUNT) && TABLE_KIND[t] == KIND_EXACT;
  endfunction

  static function bit spacing_of(string name, output int value);
    case (name)
      "none": value = SPACING_NONE;
      "mix":  value = SPACING_MIX;
      default: begin
        value = name.atoi();
        if (value < 2) return 1'b0;
      end
    endcase
    return 1'b1;
  endfunction

  // Keys are placed in the parser's schedule a few cycles ahead, so that the parser drives
  // them whatever else runs. The random traffic of the parser stays off.
  task pace();
    while (pacing) begin
      if (spacing == SPACING_NONE) next_key = test.env.cycle + 6;
      else
        while (next_key <= test.env.cycle + 4) begin
          parser.schedule[next_key] = parser.make_hv();
          key_cycles.push_back(next_key);
          keys_scheduled++;
          test.last_scheduled = next_key;
          next_key += spacing == SPACING_MIX ? $urandom_range(2, 3) : spacing;
        end
      test.cycles(1);
    end
  endtask

  task run();
    string kind_words[$];
    string size_words[$];
    string spacing_words[$];
    string walk_words[$];
    string table_words[$];
    pace_kind_e kinds[$];
    int sizes[$];
    bit walks[string];
    dmt_command opening;
    dmt_command closing;

    words("kinds", "acl", kind_words);
    words("sizes", "300", size_words);
    words("spacings", "3", spacing_words);
    words("walks", "abort,commit,delete", walk_words);
    words("exact_tables", "0,2,4", table_words);
    key_table = -1;
    void'($value$plusargs("key_table=%d", key_table));
    foreach (table_words[i]) begin
      int t = table_words[i].atoi();
      if (table_words[i] != $sformatf("%0d", t) || !exact_table(t))
        dmt_report::error({"no exact-match table ", table_words[i]});
      else exact_tables.push_back(t);
    end
    if (exact_tables.size() == 0) dmt_report::error("no exact-match table for the adds");
    if (key_table != -1 && !exact_table(key_table))
      dmt_report::error($sformatf("keys are led to an exact-match table, not to %0d", key_table));
    foreach (kind_words[i]) begin
      case (kind_words[i])
        "exact": kinds.push_back(PACE_EXACT);
        "acl":   kinds.push_back(PACE_ACL);
        "route": kinds.push_back(PACE_ROUTE);
        default: dmt_report::error($sformatf("no record kind named %s", kind_words[i]));
      endcase
    end
    foreach (size_words[i]) begin
      int n = size_words[i].atoi();
      if (n < 1 || n > int'(LOG_DEPTH))
        dmt_report::error($sformatf("bundle size %s", size_words[i]));
      else sizes.push_back(n);
    end
    foreach (spacing_words[i]) begin
      int value;
      if (!spacing_of(spacing_words[i], value))
        dmt_report::error({"key spacing ", spacing_words[i], " is not none, mix or 2 and up"});
    end
    foreach (walk_words[i]) walks[walk_words[i]] = 1'b1;
    if (walks.exists("delete") && !walks.exists("commit"))
      dmt_report::error("the delete bundles take the rules of the commit bundles");
    if (dmt_report::errors > 0) return;

    test.start();
    foreach (kinds[i]) begin
      if (kinds[i] == PACE_ACL && !model.acl_built) begin
        dmt_report::error("the model takes the ACL engines as not built (MODEL_ACL_ENGINES)");
        return;
      end
      if (kinds[i] == PACE_ROUTE && !model.route_built) begin
        dmt_report::error("the model takes the route table as not built (MODEL_ROUTE_ENGINE)");
        return;
      end
    end
    test.host.gap_percent   = 0;
    test.host.ready_percent = 100;
    setup(kinds);

    void'(spacing_of(spacing_words[0], spacing));
    spacing_name = spacing_words[0];
    next_key = test.env.cycle + 4;
    pacing = 1'b1;
    fork
      pace();
    join_none

    opening = test.send(test.make_control(OP_BUNDLE_OPEN), 1'b1);
    test.wait_commands();
    test.expect_status(opening, STATUS_OK, "first OPEN");
    foreach (spacing_words[s])
      foreach (sizes[n])
        foreach (kinds[k]) begin
          void'(spacing_of(spacing_words[s], spacing));
          spacing_name = spacing_words[s];
          round(kinds[k], sizes[n], walks);
        end
    closing = test.send(test.make_control(OP_BUNDLE_ABORT), 1'b1);
    test.wait_commands();
    test.expect_status(closing, STATUS_OK, "ABORT of the last, empty bundle");

    pacing = 1'b0;
    $display("MEASURE walk_pace figures=%0d over_bound=%0d keys=%0d", figures, over_bound,
             keys_scheduled);
    test.quiesce();
    test.check_all_registers();
    // every packet executes table 0, and the register check above holds the block's counts
    // to the model's
    if (key_table > 0 && model.lookup_count[key_table] != model.lookup_count[0])
      dmt_report::error($sformatf(
                        "keys were to execute table %0d: %0d of %0d did",
                        key_table,
                        model.lookup_count[key_table],
                        model.lookup_count[0]
                        ));
    if (key_table >= 0)
      $display("MEASURE walk_pace key_table=%0d executed=%0d of %0d keys", key_table,
               model.lookup_count[key_table], model.lookup_count[0]);
  endtask

  // mask 0 of table 1 compares every key bit and owns memories 0 to 11, and table 0 entries
  // lead keys of 16 VRFs to the route table
  task setup(pace_kind_e kinds[$]);
    dmt_command commands[$];
    bit acl = 1'b0;
    bit route = 1'b0;
    foreach (kinds[i]) begin
      if (kinds[i] == PACE_ACL) acl = 1'b1;
      if (kinds[i] == PACE_ROUTE) route = 1'b1;
    end
    if (acl) begin
      commands.push_back(test.send(dmt_command::acl_mask(1, 0, '1, test.host.tag()), 1'b1));
      for (int memory = 0; memory < 12; memory++) begin
        dmt_command owner = dmt_command::acl_owner(1, memory, 0, 1'b0, test.host.tag());
        commands.push_back(test.send(owner, 1'b1));
      end
      test.wait_commands();
      foreach (commands[i]) test.expect_status(commands[i], STATUS_OK, "ACL layout");
    end
    if (route) begin
      for (int v = 0; v < 16; v++) vrfs.push_back(16 * v + 3);
      test.setup_vrfs(vrfs);
      parser.route_percent = 40;
    end
    parser.hit_percent = '{40, 60, 40, 0, 40, 0};
    parser.recent_percent = 30;
    // No key is placed to hit a table before the key table, so each of them misses and its
    // reset miss policy leads on. ACL rules and routes would hit, so they stay out of such runs.
    if (key_table >= 0) begin
      foreach (parser.hit_percent[t]) if (t < key_table) parser.hit_percent[t] = 0;
      if (key_table > 0 && (acl || route))
        dmt_report::error("keys are led past table 0 only in a run of exact-match bundles");
    end
  endtask

  function dmt_rule fresh(pace_kind_e kind, int index);
    dmt_rule rule;
    string name;
    bit taken;
    do begin
      case (kind)
        PACE_EXACT: begin
          int t = exact_tables[index%exact_tables.size()];
          rule = test.random_rule(t, dmt_layout::random_key(t));
        end
        PACE_ACL: begin
          rule = test.random_acl_rule(1, 0);
          rule.priority_value = $urandom_range(0, 65535);
          rule.rule_id = $urandom_range(0, 4095);
        end
        default: begin
          logic [7:0] firsts[4] = '{8'h0a, 8'h64, 8'hac, 8'hc0};
          int family = $urandom_range(0, 1);
          int longest = family == 0 ? 32 : 64;
          int length;
          logic [63:0] prefix = {$urandom(), $urandom()};
          prefix[63:56] = firsts[$urandom_range(0, 3)];
          if (route_longest < longest) longest = route_longest;
          length = $urandom_range(0, 3) == 0 ? 8 * $urandom_range(0, longest / 8) :
              $urandom_range(0, longest);
          rule = test.make_route(vrfs[index%vrfs.size()], family, length, prefix);
        end
      endcase
      name  = $sformatf("%0d%s", rule.table_index, rule.id());
      taken = used.exists(name) || model.present_in_new(rule.table_index, rule.id());
    end while (taken);
    used[name] = 1'b1;
    return rule;
  endfunction

  function dmt_command add(dmt_rule rule);
    case (rule.kind)
      KIND_EXACT: return test.make_add(rule);
      KIND_ACL: return test.make_acl_add(rule, 1'b1);
      default: return test.make_route_add(rule);
    endcase
  endfunction

  function dmt_command remove(dmt_rule rule);
    case (rule.kind)
      KIND_EXACT: return test.make_delete(rule.table_index, rule.key);
      KIND_ACL: return dmt_command::acl_delete(rule, test.host.tag());
      default: return test.make_route_delete(rule);
    endcase
  endfunction

  // the operations, all of which must complete OK before the closing command is sent, so that
  // the ABORT is taken after the last of them and the walk is timed from its transfer alone
  task operations(dmt_command commands[$], string what, output bit clean);
    foreach (commands[i]) void'(test.send(commands[i], 1'b1));
    test.wait_commands();
    clean = 1'b1;
    foreach (commands[i]) begin
      test.expect_status(commands[i], STATUS_OK, $sformatf("%s, operation %0d", what, i));
      if (!commands[i].done || commands[i].status() != STATUS_OK) clean = 1'b0;
    end
  endtask

  // a bundle with a failed operation is closed but not timed, because its N is not the size
  task round(pace_kind_e kind, int n, bit walks[string]);
    dmt_rule rules[$];
    dmt_command commands[$];
    bit clean;
    bit committed = 1'b0;
    string what = $sformatf("%s bundle of %0d at key spacing %s", kind_name(kind), n, spacing_name);

    // Every route operation can leave a block in each memory until the bundle ends. With
    // random first bytes a bundle of 1,024 adds ran out of blocks (NO_RESOURCES, as the model
    // predicted), and with lengths up to 64 bits so did 1,024 deletes. So routes share four
    // first bytes, and larger bundles keep to 24 bits.
    route_longest = n > 300 ? 24 : 64;

    if (walks.exists("abort")) begin
      used.delete();
      commands.delete();
      for (int i = 0; i < n; i++) commands.push_back(add(fresh(kind, i)));
      operations(commands, {"rolled back ", what}, clean);
      close(kind, "abort", n, 1'b1, clean, committed);
    end

    if (walks.exists("commit")) begin
      used.delete();
      commands.delete();
      for (int i = 0; i < n; i++) begin
        rules.push_back(fresh(kind, i));
        commands.push_back(add(rules[i]));
      end
      operations(commands, {"committed ", what}, clean);
      close(kind, "commit", n, 1'b0, clean, committed);
    end

    if (walks.exists("delete") && committed) begin
      commands.delete();
      foreach (rules[i]) commands.push_back(remove(rules[i]));
      operations(commands, {"deletes of the ", what}, clean);
      close(kind, "delete", n, 1'b0, clean, committed);
    end
  endtask

  // The next OPEN is timed from the transfer of the COMMIT (2N + 256), and the ABORT from its
  // own transfer (2N + 64), to the cycles in which their completions are transferred.
  task close(pace_kind_e kind, string walk, int n, bit abort_bundle, bit clean,
             output bit committed);
    dmt_command closing;
    dmt_command opening;
    longint from;
    longint to;
    longint cycles;
    longint bound;
    int keys = 0;
    int gap_low = 1 << 30;
    int gap_high = 0;
    longint previous = -1;
    string what = $sformatf(
        "%s walk of %0d %s records at key spacing %s", walk, n, kind_name(kind), spacing_name
    );

    closing = test.send(test.make_control(abort_bundle ? OP_BUNDLE_ABORT : OP_BUNDLE_COMMIT), 1'b1);
    opening = test.send(test.make_control(OP_BUNDLE_OPEN), 1'b1);
    test.wait_commands();
    committed = !abort_bundle && closing.done && closing.status() == STATUS_OK;
    if (!clean) begin
      key_cycles.delete();
      $display("MEASURE walk_pace kind=%s walk=%s n=%0d spacing=%s not timed, an operation failed",
               kind_name(kind), walk, n, spacing_name);
      return;
    end
    test.expect_status(closing, STATUS_OK, what);
    test.expect_status(opening, STATUS_OK, {"OPEN behind the ", what});
    if (!closing.done || !opening.done) return;
    if (opening.present_cycle != closing.last_cycle + 1)
      dmt_report::error($sformatf(
                        "%s: OPEN presented in cycle %0d, not right behind the closing command at %0d",
                        what,
                        opening.present_cycle,
                        closing.last_cycle
                        ));

    from = closing.last_cycle;
    to = abort_bundle ? closing.completion_cycle : opening.completion_cycle;
    cycles = to - from;
    bound = 2 * n + (abort_bundle ? 64 : 256);
    foreach (key_cycles[i]) begin
      if (key_cycles[i] < from || key_cycles[i] > to) continue;
      if (previous >= 0) begin
        if (key_cycles[i] - previous < gap_low) gap_low = int'(key_cycles[i] - previous);
        if (key_cycles[i] - previous > gap_high) gap_high = int'(key_cycles[i] - previous);
      end
      previous = key_cycles[i];
      keys++;
    end
    key_cycles.delete();
    figures++;
    $display(
        "MEASURE walk_pace kind=%s walk=%s n=%0d spacing=%s cycles=%0d bound=%0d slack=%0d keys=%0d gaps=%0d..%0d",
        kind_name(kind), walk, n, spacing_name, cycles, bound, bound - cycles, keys,
        keys > 1 ? gap_low : 0, gap_high);
    if (cycles > bound) begin
      over_bound++;
      dmt_report::error($sformatf(
                        "%s: %s completed %0d cycles after the %s, bound 2N + %0d = %0d",
                        what,
                        abort_bundle ? "ABORT" : "next OPEN",
                        cycles,
                        abort_bundle ? "ABORT" : "COMMIT",
                        abort_bundle ? 64 : 256,
                        bound
                        ));
    end
  endtask
endclass

task dmt_test::test_walk_pace();
  dmt_walk_pace_tests tests = new(this);
  tests.run();
endtask
