// route table free space: fills, reserves, rollbacks and the reopen bound
class dmt_trie_tests;
  dmt_test  test;
  dmt_model model;

  function new(dmt_test test);
    this.test = test;
    model = test.model;
  endfunction

  task run(string which);
    test.start();
    if (!model.route_built) begin
      dmt_report::error("the model takes the route table as not built (MODEL_ROUTE_ENGINE)");
      return;
    end
    test.policies_goto_next();
    test.host.gap_percent = 0;
    test.parser.gap_max = 16;
    test.parser.route_percent = 70;
    test.parser.start(1'b0);
    case (which)
      "trie_level_full": level_full();
      "trie_grow_abort": grow_abort();
      "trie_shrink_regrow": shrink_regrow();
      "trie_all_roots": all_roots();
      "trie_failed_first_order": failed_first_order();
      "trie_history": history();
      "trie_reopen": reopen();
      "trie_release_race": release_race();
      default: dmt_report::error($sformatf("no route table test named %s", which));
    endcase
    test.quiesce();
    test.check_all_registers();
  endtask

  // helpers

  function dmt_rule ipv4(int vrf, int length, logic [31:0] address);
    return test.make_route(vrf, 0, length, {address, 32'h0});
  endfunction

  function dmt_rule ipv6(int vrf, int length, logic [63:0] address);
    return test.make_route(vrf, 1, length, address);
  endfunction

  function void add_all(dmt_rule routes[$], ref dmt_command operations[$]);
    foreach (routes[i]) operations.push_back(test.make_route_add(routes[i]));
  endfunction

  function void delete_all(dmt_rule routes[$], ref dmt_command operations[$]);
    foreach (routes[i]) operations.push_back(test.make_route_delete(routes[i]));
  endfunction

  // one bundle, closed by COMMIT or ABORT, and waited for
  task bundle(dmt_command operations[$], logic [7:0] closing_opcode, output dmt_command closing);
    void'(test.send(test.make_control(OP_BUNDLE_OPEN), 1'b1));
    foreach (operations[i]) void'(test.send(operations[i], 1'b1));
    closing = test.send(test.make_control(closing_opcode), 1'b1);
    test.wait_commands(4_000_000);
  endtask

  function int first_failure(dmt_command operations[$]);
    foreach (operations[i]) if (operations[i].status() != STATUS_OK) return i;
    return -1;
  endfunction

  function void expect_all_ok(dmt_command operations[$], dmt_command closing, string what);
    int failed = first_failure(operations);
    if (failed >= 0)
      dmt_report::error($sformatf(
                        "%s: operation %0d of %0d, %s, completed %s",
                        what,
                        failed,
                        operations.size(),
                        operations[failed].sprint(),
                        status_name(
                            operations[failed].status()
                        )
                        ));
    test.expect_status(closing, STATUS_OK, what);
  endfunction

  // keys aimed at the routes and just past them, checked by the scoreboard
  task probe(dmt_rule routes[$], int count);
    for (int i = 0; i < count && routes.size() > 0; i++) begin
      dmt_rule rule = routes[$urandom_range(0, routes.size()-1)];
      logic [63:0] address = rule.prefix | (~prefix_trim(
          '1, rule.length
      ) & {$urandom(), $urandom()});
      if (i % 4 == 3 && rule.length > 0) address ^= 64'(1) << (64 - rule.length);
      test.present(test.route_hv(rule.vrf, rule.family, address));
    end
    test.cycles(200);
  endtask

  function void expect_model_free(logic [15:0] free[9], string what);
    if (model.route_free_mismatch(free) != "")
      dmt_report::error($sformatf("%s: %s", what, model.route_free_mismatch(free)));
  endfunction

  // A miss policy equal to the bundle's own, waited for. The free counts are settled only
  // once a later command has started, and this one changes none of them.
  task settle();
    miss_policy_t same = model.bundle_policy.policy[5];
    dmt_command filler = test.send(test.make_policy(5, int'(same.kind), int'(same.goto_table),
                                                    same.action_ptr), 1'b1);
    test.wait_command(filler);
  endtask

  task read_free(string what, output logic [15:0] free[9]);
    test.quiesce();
    settle();
    test.read_lpm_free(free);
    $display("MEASURE %s routes=%0d free_nodes_by_level=%s", what, model.store[3].count(),
             test.lpm_free_text(free));
    expect_model_free(free, what);
    test.parser.start(1'b0);
  endtask

  function void expect_free(logic [15:0] free_before[9], logic [15:0] free_after[9], string what);
    if (free_after != free_before)
      dmt_report::error($sformatf(
                        "%s: free nodes and results %s, before the bundle opened %s",
                        what,
                        test.lpm_free_text(
                            free_after
                        ),
                        test.lpm_free_text(
                            free_before
                        )
                        ));
  endfunction

  // A lone ROUTE_DELETE of a committed route in a bundle of its own, which the specification
  // lets complete OK after any history. The keys behind the commit must see it gone.
  task lone_delete(string what);
    dmt_rule rule = model.store[3].random_rule();
    dmt_command operations[$];
    dmt_command closing;
    int epoch = model.epoch;
    if (rule == null) begin
      dmt_report::error($sformatf("%s: no route left to delete", what));
      return;
    end
    operations.push_back(test.make_route_delete(rule));
    bundle(operations, OP_BUNDLE_COMMIT, closing);
    test.expect_status(operations[0], STATUS_OK, {what, ", lone route delete"});
    test.expect_status(closing, STATUS_OK, {what, ", commit of the lone delete"});
    if (closing.status() == STATUS_OK && model.epoch != epoch + 1)
      dmt_report::error($sformatf("%s: the commit of the lone delete was not taken", what));
    for (int i = 0; i < 6; i++) test.present(test.route_hv(rule.vrf, rule.family, rule.prefix));
    test.cycles(150);
    test.check_register(16'h00c);
  endtask

  // IPv4 /32 routes under 10.<array>.x.y of one VRF: each array is the child array of one
  // level 2 node, given 129 children so that it sits in a block of 256 level 3 nodes
  function void wide_array(int vrf, int array_index, int children, output dmt_rule routes[$]);
    int thirds[$];
    for (int c = 0; c < 256; c++) thirds.push_back(c);
    thirds.shuffle();
    routes.delete();
    for (int c = 0; c < children; c++)
    routes.push_back(ipv4(vrf, 32, {8'd10, 8'(array_index), 8'(thirds[c]), 8'($urandom())}));
  endfunction

  // wide arrays added a bundle each until one add runs out; the failed bundle must leave
  // the free counts as they were
  task fill_level3(int vrf, output int arrays);
    bit full = 1'b0;
    arrays = 0;
    while (!full && arrays < 16) begin
      dmt_rule routes[$];
      dmt_command operations[$];
      dmt_command closing;
      logic [15:0] free_before[9];
      logic [15:0] free_after[9];
      int failed;
      wide_array(vrf, arrays, 129, routes);
      add_all(routes, operations);
      read_free($sformatf("trie_fill bundle=%0d", arrays), free_before);
      bundle(operations, OP_BUNDLE_COMMIT, closing);
      failed = first_failure(operations);
      if (failed >= 0) begin
        full = 1'b1;
        test.expect_status(operations[failed], STATUS_NO_RESOURCES, "wide level 3 array");
        test.expect_status(closing, STATUS_BUNDLE_FAILED, "commit after NO_RESOURCES");
        $display("MEASURE trie_fill no_resources bundle=%0d add=%0d routes=%0d", arrays, failed,
                 model.store[3].count());
        read_free("trie_fill after_rollback", free_after);
        expect_free(free_before, free_after, "rollback of the bundle that ran out");
        probe(routes, 24);
      end else begin
        test.expect_status(closing, STATUS_OK, "wide level 3 array");
        probe(routes, 8);
        arrays++;
      end
    end
    if (!full) dmt_report::error($sformatf("level 3 still has room after %0d wide arrays", arrays));
  endtask

  // tests

  task level_full();
    int arrays;
    logic [15:0] free[9];
    fill_level3(7, arrays);
    lone_delete("level 3 full");
    read_free("trie_level_full after_delete", free);
  endtask

  task grow_abort();
    int vrf = 40;
    dmt_rule base[$];
    dmt_rule grown[$];
    dmt_command operations[$];
    dmt_command closing;
    logic [15:0] free_before[9];
    logic [15:0] free_during[9];
    logic [15:0] free_after[9];
    logic [7:0] firsts[$];

    // one child under the root and one under that child
    for (int b = 1; b < 256; b++) firsts.push_back(8'(b));
    firsts.shuffle();
    base.push_back(ipv4(vrf, 16, {firsts[0], 8'd7, 16'h0}));
    base.push_back(ipv4(vrf, 24, {firsts[0], 8'd7, 8'd1, 8'h0}));
    add_all(base, operations);
    bundle(operations, OP_BUNDLE_COMMIT, closing);
    expect_all_ok(operations, closing, "base routes");

    // both child arrays grow from 1 to 5 nodes, through blocks of 2, 4 and 8
    for (int i = 1; i <= 4; i++) begin
      grown.push_back(ipv4(vrf, 16, {firsts[i], 8'($urandom()), 16'h0}));
      grown.push_back(ipv4(vrf, 24, {firsts[0], 8'd7 + 8'(i), 8'($urandom()), 8'h0}));
    end
    grown.push_back(ipv6(vrf, 64, {$urandom(), $urandom()}));
    read_free("trie_grow_abort before", free_before);
    operations.delete();
    add_all(grown, operations);
    void'(test.send(test.make_control(OP_BUNDLE_OPEN), 1'b1));
    foreach (operations[i]) void'(test.send(operations[i], 1'b1));
    test.wait_commands();
    settle();
    test.read_lpm_free(free_during);
    $display("MEASURE trie_grow_abort open free_nodes_by_level=%s", test.lpm_free_text(free_during
             ));
    expect_model_free(free_during, "grown arrays in the open bundle");
    for (int l = 1; l < 3; l++)
      if (free_during[l] >= free_before[l])
        dmt_report::error($sformatf(
                          "level %0d has %0d free nodes with grown arrays in the bundle, %0d before",
                          l,
                          free_during[l],
                          free_before[l]
                          ));
    closing = test.send(test.make_control(OP_BUNDLE_ABORT), 1'b1);
    test.wait_commands();
    if (first_failure(operations) >= 0 || closing.status() != STATUS_OK)
      dmt_report::error("the growing bundle did not run to its abort");
    read_free("trie_grow_abort after_abort", free_after);
    expect_free(free_before, free_after, "abort of grown arrays");
    probe(grown, 24);

    // the same bundle committed
    operations.delete();
    add_all(grown, operations);
    bundle(operations, OP_BUNDLE_COMMIT, closing);
    expect_all_ok(operations, closing, "grown arrays committed");
    read_free("trie_grow_abort after_commit", free_after);
    probe(grown, 48);
    probe(base, 16);
  endtask

  // deletes in one bundle, and where that runs out, in smaller bundles down to lone deletes
  task delete_in_bundles(dmt_rule routes[$], string what);
    int size = routes.size();
    while (routes.size() > 0) begin
      dmt_rule part[$];
      dmt_command operations[$];
      dmt_command closing;
      for (int i = 0; i < size && i < routes.size(); i++) part.push_back(routes[i]);
      delete_all(part, operations);
      bundle(operations, OP_BUNDLE_COMMIT, closing);
      if (closing.status() == STATUS_OK) begin
        repeat (part.size()) void'(routes.pop_front());
      end else begin
        $display("MEASURE %s deletes=%0d failed=%s", what, part.size(), status_name(
                 operations[first_failure(operations)].status()));
        if (size == 1) begin
          dmt_report::error($sformatf("%s: a lone delete failed", what));
          return;
        end
        size = size > 16 ? 16 : 1;
      end
    end
  endtask

  task shrink_regrow();
    dmt_rule kept[$];
    logic [15:0] free[9];

    // Six root child arrays of 256 level 1 nodes, each grown in two bundles. One bundle from 1
    // to 256 would hold the final block, its garbage and a reserve block of every order at
    // once, which the memory does not have room for next to five full arrays.
    for (int v = 0; v < 6; v++) begin
      dmt_rule routes[$];
      for (int b = 0; b < 256; b++)
      routes.push_back(ipv4(50 + v, 16, {8'(b), 8'($urandom()), 16'h0}));
      routes.shuffle();
      for (int half = 0; half < 2; half++) begin
        dmt_command operations[$];
        dmt_command closing;
        for (int i = 128 * half; i < 128 * half + 128; i++)
        operations.push_back(test.make_route_add(routes[i]));
        bundle(operations, OP_BUNDLE_COMMIT, closing);
        expect_all_ok(operations, closing, $sformatf("128 /16 routes of VRF %0d", 50 + v));
      end
      read_free($sformatf("trie_shrink_regrow filled=%0d", v + 1), free);
      probe(routes, 8);
    end

    // all but one of each
    for (int v = 0; v < 6; v++) begin
      dmt_rule routes[$];
      foreach (model.store[3].committed[id])
      if (model.store[3].committed[id].vrf == 50 + v)
        routes.push_back(model.store[3].committed[id]);
      routes.shuffle();
      if (routes.size() > 0) kept.push_back(routes.pop_back());
      delete_in_bundles(routes, $sformatf("trie_shrink_regrow vrf=%0d", 50 + v));
      read_free($sformatf("trie_shrink_regrow shrunk=%0d", v + 1), free);
    end
    probe(kept, 24);

    // a seventh VRF takes 256 level 1 nodes again
    begin
      dmt_rule routes[$];
      dmt_command operations[$];
      dmt_command closing;
      for (int b = 0; b < 256; b++) routes.push_back(ipv4(56, 16, {8'(b), 8'($urandom()), 16'h0}));
      routes.shuffle();
      add_all(routes, operations);
      bundle(operations, OP_BUNDLE_COMMIT, closing);
      expect_all_ok(operations, closing, "256 /16 routes of a seventh VRF after the shrink");
      read_free("trie_shrink_regrow regrown", free);
      probe(routes, 32);
    end
  endtask

  task all_roots();
    dmt_rule first[$];
    dmt_rule second[$];
    dmt_command operations[$];
    dmt_command closing;
    logic [15:0] free[9];
    for (int vrf = 0; vrf < 256; vrf++) begin
      for (int family = 0; family < 2; family++) begin
        logic [63:0] address = {$urandom(), $urandom()};
        first.push_back(test.make_route(vrf, family, 4, address));
        second.push_back(test.make_route(vrf, family, 6, ~address));
      end
    end
    add_all(first, operations);
    bundle(operations, OP_BUNDLE_COMMIT, closing);
    expect_all_ok(operations, closing, "a route in each of the 512 roots");
    read_free("trie_all_roots first", free);
    probe(first, 32);

    // every root is copied in one bundle
    operations.delete();
    add_all(second, operations);
    bundle(operations, OP_BUNDLE_COMMIT, closing);
    expect_all_ok(operations, closing, "a second route in each of the 512 roots");
    read_free("trie_all_roots second", free);
    probe(first, 32);
    probe(second, 32);
  endtask

  // one bundle: a first add, which is checked to take blocks, then a failing command
  task first_then_fail(dmt_rule adds[$], dmt_command failing, logic [7:0] failing_status,
                       logic [7:0] closing_opcode, string what);
    dmt_command operations[$];
    dmt_command closing;
    logic [15:0] free_before[9];
    logic [15:0] free_during[9];
    logic [15:0] free_after[9];
    read_free({"trie_failed_first_order before ", what}, free_before);
    add_all(adds, operations);
    void'(test.send(test.make_control(OP_BUNDLE_OPEN), 1'b1));
    foreach (operations[i]) void'(test.send(operations[i], 1'b1));
    test.wait_commands();
    settle();
    test.read_lpm_free(free_during);
    if (free_during == free_before)
      dmt_report::error($sformatf("%s: free counts unchanged after the first add", what));
    expect_model_free(free_during, {what, ", after the first add"});
    void'(test.send(failing, 1'b1));
    closing = test.send(test.make_control(closing_opcode), 1'b1);
    test.wait_commands();
    if (first_failure(operations) >= 0) dmt_report::error($sformatf("%s: the add failed", what));
    test.expect_status(failing, failing_status, what);
    test.expect_status(closing,
                       closing_opcode == OP_BUNDLE_ABORT ? STATUS_OK : STATUS_BUNDLE_FAILED, {
                       what, ", closing"});
    read_free({"trie_failed_first_order after ", what}, free_after);
    expect_free(free_before, free_after, what);
    probe(adds, 16);
  endtask

  task failed_first_order();
    int vrf = 60;
    dmt_rule adds[$];
    dmt_rule base[$];
    dmt_command operations[$];
    dmt_command closing;
    dmt_command failing;
    logic [31:0] stem = {8'd10, 8'd20, 16'h0};

    // from an empty table: the first arrays of every level and the result memory
    adds.push_back(ipv6(vrf, 64, {$urandom(), $urandom()}));
    failing = test.make_route_delete(ipv6(vrf, 64, {$urandom(), $urandom()}));
    first_then_fail(adds, failing, STATUS_NOT_FOUND, OP_BUNDLE_COMMIT, "empty table, not found");

    // a committed /16 and /24 of order 0 arrays, then the first array of 2 level 1 nodes
    base.push_back(ipv4(vrf, 16, stem));
    base.push_back(ipv4(vrf, 24, stem | 32'h0000_0100));
    add_all(base, operations);
    bundle(operations, OP_BUNDLE_COMMIT, closing);
    expect_all_ok(operations, closing, "base routes");
    adds.delete();
    adds.push_back(ipv4(vrf, 16, {8'd11, 8'd20, 16'h0}));
    failing = test.make_route_add(base[0]);
    first_then_fail(adds, failing, STATUS_DUPLICATE, OP_BUNDLE_ABORT,
                    "order 1 at level 1, duplicate");

    // the first array of 4 level 2 nodes and of 4 results, then a malformed route
    adds.delete();
    for (int i = 1; i <= 3; i++) adds.push_back(ipv4(vrf, 24, stem + 32'(i << 16) + 32'h0000_0100));
    for (int i = 0; i < 3; i++) adds.push_back(ipv4(vrf, 8 - i, 32'h0a00_0000));
    begin
      dmt_rule bad = ipv4(vrf, 24, stem | 32'h0000_0900);
      failing = test.make_route_add(bad);
      failing.beats[0][54:48] = 7'd40;
      failing.note = "IPv4 route of length 40";
    end
    first_then_fail(adds, failing, STATUS_BAD_COMMAND, OP_BUNDLE_COMMIT,
                    "order 2 at level 2 and in the results, bad length");

    // the same, failed by the delete of an absent route
    failing = test.make_route_delete(ipv4(vrf, 24, stem | 32'h0000_0a00));
    first_then_fail(adds, failing, STATUS_NOT_FOUND, OP_BUNDLE_ABORT, "order 2 again, not found");

    // the adds committed at last
    operations.delete();
    add_all(adds, operations);
    bundle(operations, OP_BUNDLE_COMMIT, closing);
    expect_all_ok(operations, closing, "the adds of the failed bundles");
    probe(adds, 24);
    probe(base, 8);
  endtask

  // Route bundles at the edge of the trie, each followed by a lone delete. The bundles regrow
  // a wide array towards the edge, delete most of one so that it shrinks through smaller
  // blocks with the level full, or mix adds and deletes anywhere.
  task history();
    int arrays;
    int bundles = 32;
    int outcomes[string];
    void'($value$plusargs("bundles=%d", bundles));
    fill_level3(8, arrays);
    lone_delete("after the fill");
    for (int b = 0; b < bundles; b++) begin
      dmt_command operations[$];
      dmt_command closing;
      bit touched[string];
      int count = $urandom_range(1, 40);
      int array_index = arrays > 0 ? $urandom_range(0, arrays - 1) : 0;
      bit abort_bundle = b % 5 == 3;

      if (b % 4 == 0) begin
        for (int i = 0; i < count; i++) begin
          dmt_rule route = ipv4(8, 32, {8'd10, 8'(array_index), 16'($urandom())});
          if (touched.exists(route.id()) || model.store[3].committed.exists(route.id())) continue;
          touched[route.id()] = 1'b1;
          operations.push_back(test.make_route_add(route));
        end
      end else if (b % 4 == 1) begin
        dmt_rule members[$];
        foreach (model.store[3].committed[id]) begin
          dmt_rule rule = model.store[3].committed[id];
          if (rule.vrf == 8 && rule.family == 0 && rule.length == 32 &&
              rule.prefix[63:48] == {8'd10, 8'(array_index)})
            members.push_back(rule);
        end
        members.shuffle();
        count = $urandom_range(10, 70);
        for (int i = 0; i < count && i < members.size(); i++)
        operations.push_back(test.make_route_delete(members[i]));
      end else begin
        for (int i = 0; i < count; i++) begin
          dmt_rule rule = model.store[3].random_rule();
          int roll = $urandom_range(0, 99);
          if (roll < 45) begin
            dmt_rule route;
            if (roll < 20)
              route = ipv4(8, 32, {8'd10, 8'($urandom_range(0, arrays)), 16'($urandom())});
            else if (roll < 35) route = ipv6(8, 64, {$urandom(), $urandom()});
            else route = test.random_route(8, roll % 2);
            if (touched.exists(route.id()) || model.store[3].committed.exists(route.id())) continue;
            touched[route.id()] = 1'b1;
            operations.push_back(test.make_route_add(route));
          end else if (rule != null && !touched.exists(rule.id())) begin
            touched[rule.id()] = 1'b1;
            operations.push_back(test.make_route_delete(rule));
            if (roll > 90) operations.push_back(test.make_route_add(rule));
          end
        end
      end

      // a duplicate add or a delete of an absent route somewhere in the bundle
      if (b % 6 == 4) begin
        dmt_rule rule = model.store[3].random_rule();
        dmt_command failing = rule != null && b % 12 == 4 ? test.make_route_add(
            rule
        ) : test.make_route_delete(
            ipv6(8, 64, {$urandom(), $urandom()})
        );
        operations.insert($urandom_range(0, operations.size()), failing);
      end

      bundle(operations, abort_bundle ? OP_BUNDLE_ABORT : OP_BUNDLE_COMMIT, closing);
      begin
        int failed = first_failure(operations);
        string outcome = failed < 0 ? status_name(
            closing.status()
        ) : status_name(
            operations[failed].status()
        );
        outcomes[outcome] = outcomes.exists(outcome) ? outcomes[outcome] + 1 : 1;
      end
      lone_delete($sformatf("history bundle %0d", b));
      if (b % 6 == 5) begin
        test.quiesce();
        test.check_all_registers();
        test.parser.start(1'b0);
      end
    end
    foreach (outcomes[outcome])
      $display("MEASURE trie_history bundles_ending=%s count=%0d", outcome, outcomes[outcome]);
  endtask

  // A commit of 1,024 route operations, a delete and an add in each of the 512 roots, with an
  // OPEN behind it. The delete comes first, so that every root keeps a child array of one node
  // and the bundle fits the level memories. IPv6 /64 paths reach level 7, IPv4 /32 level 3.
  task reopen();
    dmt_rule old_routes[$];
    dmt_rule new_routes[$];
    dmt_command operations[$];
    dmt_command closing;
    dmt_command commit;
    dmt_command waiting;
    longint latency;
    int n;
    for (int vrf = 0; vrf < 256; vrf++) begin
      for (int family = 0; family < 2; family++) begin
        logic [7:0] first = 8'($urandom());
        int length = family == 0 ? 32 : 64;
        old_routes.push_back(test.make_route(
                             vrf, family, length, {first, 24'($urandom()), $urandom()}));
        new_routes.push_back(test.make_route(
                             vrf, family, length, {first + 8'd128, 24'($urandom()), $urandom()}));
      end
    end
    add_all(old_routes, operations);
    bundle(operations, OP_BUNDLE_COMMIT, closing);
    expect_all_ok(operations, closing, "a deep route in each of the 512 roots");
    test.quiesce();
    test.parser.start(1'b0);

    operations.delete();
    for (int i = 0; i < old_routes.size(); i++) begin
      operations.push_back(test.make_route_delete(old_routes[i]));
      operations.push_back(test.make_route_add(new_routes[i]));
    end
    n = operations.size();
    void'(test.send(test.make_control(OP_BUNDLE_OPEN), 1'b1));
    foreach (operations[i]) void'(test.send(operations[i], 1'b1));
    commit  = test.send(test.make_control(OP_BUNDLE_COMMIT), 1'b1);
    waiting = test.send(test.make_control(OP_BUNDLE_OPEN), 1'b1);
    test.wait_commands(4_000_000);
    expect_all_ok(operations, commit, "1,024 route operations");
    test.expect_status(waiting, STATUS_OK, "OPEN behind the commit");
    latency = waiting.completion_cycle - commit.last_cycle;
    if (commit.status() != STATUS_OK)
      $display("MEASURE trie_reopen no commit, the bundle ended %s", status_name(commit.status()));
    else $display("MEASURE trie_reopen_cycles=%0d n=%0d bound=%0d", latency, n, 2 * n + 256);
    if (commit.status() == STATUS_OK && waiting.done && latency > 2 * n + 256)
      dmt_report::error($sformatf(
                        "OPEN completed %0d cycles after a commit of %0d route operations, bound %0d",
                        latency,
                        n,
                        2 * n + 256
                        ));
    void'(test.send(test.make_control(OP_BUNDLE_ABORT), 1'b1));
    test.wait_commands();
    probe(new_routes, 32);
    probe(old_routes, 16);
  endtask

  // free counts derived from the committed routes by the block rules of the route table
  function void derive_free(output int free[9], output int arrays[9][int]);
    int results[string];
    int children[string];
    int node_level[string];
    string parent[string];
    foreach (arrays[m]) arrays[m].delete();
    foreach (model.store[3].committed[id]) begin
      dmt_rule rule = model.store[3].committed[id];
      int root = 2 * rule.vrf + rule.family;
      int target = rule.length == 0 ? 0 : (rule.length - 1) / 8;
      string above = "";
      for (int l = 0; l <= target; l++) begin
        string node = $sformatf("%0d_%0d_%h", root, l, prefix_trim(rule.prefix, 8 * l));
        if (!node_level.exists(node)) begin
          node_level[node] = l;
          parent[node] = above;
        end
        above = node;
      end
      results[above] = results.exists(above) ? results[above] + 1 : 1;
    end

    foreach (node_level[node]) begin
      if (node_level[node] == 0) continue;
      children[parent[node]] = children.exists(parent[node]) ? children[parent[node]] + 1 : 1;
    end

    // arrays by memory and block size
    foreach (node_level[node]) if (node_level[node] == 0) count_array(arrays[0], 1);
    foreach (children[node]) count_array(arrays[node_level[node]+1], block_size(children[node]));
    foreach (results[node]) count_array(arrays[8], block_size(results[node]));

    for (int m = 0; m < 9; m++) begin
      free[m] = m == 8 ? LPM_RESULTS : (m == 0 ? LPM_LEVEL0_NODES : LPM_LEVEL_NODES);
      foreach (arrays[m][size]) begin
        free[m] -= size * arrays[m][size];
        if (m > 0) free[m] -= size;
      end
    end
  endfunction

  function int block_size(int count);
    int size = 1;
    while (size < count) size *= 2;
    return size;
  endfunction

  function void count_array(ref int sizes[int], input int size);
    sizes[size] = sizes.exists(size) ? sizes[size] + 1 : 1;
  endfunction

  // no bundle and no walk in STATUS, then every free count against the derived one and the model
  task check_free(string what, output logic [15:0] free[9]);
    logic [31:0] data;
    logic [1:0] response;
    longint accepted;
    longint limit = test.env.cycle + 200_000;
    int expected[9];
    int arrays[9][int];
    forever begin
      test.read_register(16'h008, data, response, accepted);
      if (data[6:4] == BUNDLE_IDLE && data[26:16] == 0) break;
      if (test.env.cycle > limit) begin
        dmt_report::error($sformatf("%s: STATUS still reads %08h", what, data));
        break;
      end
    end

    test.read_lpm_free(free);
    derive_free(expected, arrays);
    $display("MEASURE trie_release_race %s cycle=%0d free_nodes_by_level=%s", what, test.env.cycle,
             test.lpm_free_text(free));
    for (int m = 0; m < 9; m++)
      if (int'(free[m]) != expected[m])
        dmt_report::error($sformatf(
                          "%s: %s reads %0d free, %0d expected from %0d committed routes",
                          what,
                          m == 8 ? "LPM_FREE_RESULTS" : $sformatf(
                              "LPM_FREE_NODES(%0d)", m
                          ),
                          free[m],
                          expected[m],
                          model.store[3].count()
                          ));
    expect_model_free(free, what);
  endtask

  // arrays of one block size in one memory, from the committed routes
  function int arrays_of(int memory, int size);
    int free  [9];
    int arrays[9] [int];
    derive_free(free, arrays);
    return arrays[memory].exists(size) ? arrays[memory][size] : 0;
  endfunction

  // With stagger set, the bundle behind the OPEN waits 2 cycles per round after the OPEN
  // completes, so that its first operation lands at every point of the release after the walk.
  bit stagger;

  // One array is made the only one of its block size in its memory (a child array at level 2
  // or 7, or a result array) and shrunk below that size by a commit. An OPEN with a short
  // bundle is queued right behind that COMMIT, so that the bundle meets the release of the
  // reserve block that the committed set no longer needs.
  task release_race();
    string race = "abort";
    int rounds = 6;
    void'($value$plusargs("race=%s", race));
    void'($value$plusargs("rounds=%d", rounds));
    stagger = $test$plusargs("stagger");
    if (!(race inside {"abort", "operation", "failed"})) begin
      dmt_report::error($sformatf("no release race named %s", race));
      return;
    end
    for (int round = 0; round < rounds; round++) race_round(race, round);
  endtask

  localparam int LADDER[4] = '{9, 17, 33, 65};

  // Free count of one memory, read back to back while watching is set. Two reads wait in the
  // host's queue at all times, so that a read is taken every other cycle.
  bit watching;
  longint watch_cycles[$];
  int watch_values[$];

  task watch_free(int memory);
    logic [15:0] address = memory == 8 ? 16'h3a0 : 16'(16'h380 + 4 * memory);
    watch_cycles.delete();
    watch_values.delete();
    test.host.response_ready_percent = 100;
    watching = 1'b1;
    fork
      begin
        dmt_axil_request pending[$];
        while (watching || pending.size() > 0) begin
          while (watching && pending.size() < 2) begin
            dmt_axil_request request = new();
            request.address = address;
            test.host.reads.push_back(request);
            pending.push_back(request);
          end
          @(posedge test.vif.clk);
          while (pending.size() > 0 && (pending[0].done || pending[0].lost)) begin
            if (pending[0].done && pending[0].response === 2'b00) begin
              watch_cycles.push_back(pending[0].address_cycle);
              watch_values.push_back(int'(pending[0].read_data[15:0]));
            end
            void'(pending.pop_front());
          end
        end
      end
    join_none
  endtask

  task stop_watch();
    test.cycles(40);
    watching = 1'b0;
    test.cycles(20);
    test.host.response_ready_percent = 70;
  endtask

  // Every watched read taken from cycle first up to cycle last must give the settled count. A
  // read in the cycle of the completion counts, because the counts settle before it.
  function int expect_settled(longint first, longint last, int expected, string what);
    int reads = 0;
    int wrong = 0;
    foreach (watch_cycles[i]) begin
      if (watch_cycles[i] < first || watch_cycles[i] >= last) continue;
      reads++;
      if (watch_values[i] == expected) continue;
      if (wrong == 0)
        dmt_report::error($sformatf(
                          "%s: free count read %0d in cycle %0d, %0d cycles from the completion in cycle %0d, settled count %0d",
                          what,
                          watch_values[i],
                          watch_cycles[i],
                          watch_cycles[i] - first,
                          first,
                          expected
                          ));
      wrong++;
    end
    if (wrong > 1) dmt_report::error($sformatf("%s: %0d of %0d reads not settled", what, wrong, reads));
    return reads;
  endfunction

  task race_round(string race, int round);
    int vrf = 80 + round;
    int memory = round % 3 == 0 ? 2 : (round % 3 == 1 ? 8 : 7);
    int size = $urandom_range(5, 8);
    int kept = $urandom_range(1, 4);
    string what = $sformatf(
        "round %0d (%s, %s)", round, race, memory == 8 ? "results" : $sformatf("level %0d", memory)
    );
    logic [47:0] stem = {16'hfd00, $urandom()};
    logic [7:0] seconds[$];
    dmt_rule members[$];
    dmt_rule others[$];
    dmt_rule deleted[$];
    dmt_rule ladder[$];
    dmt_command operations[$];
    dmt_command closing;
    dmt_command commit;
    dmt_command reopen;
    dmt_command extra[$];
    logic [15:0] free_before[9];
    logic [15:0] free_after[9];
    logic [15:0] free_later[9];

    // the wide array and smaller ones beside it
    for (int b = 0; b < 256; b++) seconds.push_back(8'(b));
    seconds.shuffle();
    for (int i = 0; i < size; i++)
      case (memory)
        2: members.push_back(ipv4(vrf, 24, {8'd10, seconds[i], 8'($urandom()), 8'h0}));
        7: members.push_back(ipv6(vrf, 64, {stem, seconds[i], 8'($urandom())}));
        default: members.push_back(ipv4(vrf, 16, {8'd20, seconds[i], 16'h0}));
      endcase
    for (int i = 0; i < 2; i++) others.push_back(ipv4(vrf, 24, {8'd11, seconds[i], 16'h0100}));
    others.push_back(ipv4(vrf, 24, {8'd12, seconds[0], 16'h0200}));
    others.push_back(ipv4(vrf, 16, {8'd21, seconds[0], 16'h0}));
    for (int i = 0; i < 2; i++) others.push_back(ipv6(vrf, 64, {~stem, seconds[i], 8'h0}));

    // Arrays of 9, 17, 33 and 65 in the same memory, which the shrinking bundle deletes whole.
    // Their reserve blocks of 16 to 128 are released after the one of 8, one order after the
    // other, so that the release outlasts the walk by a few cycles.
    foreach (LADDER[j])
      for (int i = 0; i < LADDER[j]; i++)
        case (memory)
          2: ladder.push_back(ipv4(vrf, 24, {8'(40 + j), 8'(i), 8'($urandom()), 8'h0}));
          7: ladder.push_back(ipv6(vrf, 64, {16'(16'hfc00 + j), stem[31:0], 8'(i), 8'($urandom())}));
          default: ladder.push_back(ipv4(vrf, 16, {8'(50 + j), 8'(i), 16'h0}));
        endcase
    add_all(members, operations);
    add_all(others, operations);
    add_all(ladder, operations);
    bundle(operations, OP_BUNDLE_COMMIT, closing);
    expect_all_ok(operations, closing, {what, ", setup"});
    if (arrays_of(memory, 8) != 1)
      dmt_report::error($sformatf(
                        "%s: %0d arrays of 8 in memory %0d after the setup, 1 intended",
                        what,
                        arrays_of(
                            memory, 8
                        ),
                        memory
                        ));
    check_free({what, " setup"}, free_before);
    probe(members, 16);
    probe(ladder, 8);

    // shrink below 5, then OPEN right behind the COMMIT
    watch_free(memory);
    members.shuffle();
    operations.delete();
    delete_all(ladder, operations);
    while (members.size() > kept) begin
      deleted.push_back(members.pop_back());
      operations.push_back(test.make_route_delete(deleted[$]));
    end
    void'(test.send(test.make_control(OP_BUNDLE_OPEN), 1'b1));
    foreach (operations[i]) void'(test.send(operations[i], 1'b1));
    commit = test.send(test.make_control(OP_BUNDLE_COMMIT), 1'b1);
    reopen = test.send(test.make_control(OP_BUNDLE_OPEN), 1'b1);
    if (stagger) begin
      test.wait_command(reopen);
      test.cycles(2 * round);
    end

    // Re-adds grow the array back to 5 or more, so that the bundle sets aside a reserve block of
    // the size whose last reserve block the sweep is releasing. The largest ladder array is then
    // grown again through every block size, and the end of the bundle releases each of them.
    if (race == "operation" || (race == "failed" && round % 2 == 1)) begin
      for (int i = 0; i < 5 - kept; i++)
        extra.push_back(test.send(test.make_route_add(deleted[i]), 1'b1));
      for (int i = ladder.size() - LADDER[$size(LADDER)-1]; i < ladder.size(); i++)
        extra.push_back(test.send(test.make_route_add(ladder[i]), 1'b1));
    end
    if (race == "failed")
      extra.push_back(test.send(test.make_route_delete(ipv4(vrf, 24, {8'd13, 24'h0})), 1'b1));
    closing =
        test.send(test.make_control(race == "failed" ? OP_BUNDLE_COMMIT : OP_BUNDLE_ABORT), 1'b1);
    test.wait_commands();
    stop_watch();

    expect_all_ok(operations, commit, {what, ", shrinking bundle"});
    test.expect_status(reopen, STATUS_OK, {what, ", OPEN behind the commit"});
    foreach (extra[i])
      test.expect_status(extra[i],
                         i == extra.size() - 1 && race == "failed" ? STATUS_NOT_FOUND : STATUS_OK, {
                         what, ", operation of the reopened bundle"});
    test.expect_status(closing, race == "failed" ? STATUS_BUNDLE_FAILED : STATUS_OK, {
                       what, ", closing of the reopened bundle"});
    if (arrays_of(memory, 8) != 0)
      dmt_report::error(
          $sformatf(
          "%s: %0d arrays of 8 in memory %0d after the shrink", what, arrays_of(memory, 8), memory
          ));
    $display("MEASURE trie_release_race %s size=%0d kept=%0d commit=%0d open=%0d closed=%0d", what,
             size, kept, commit.last_cycle, reopen.completion_cycle, closing.completion_cycle);
    if (extra.size() > 0)
      $display("MEASURE trie_release_race %s first_operation=%0d", what, extra[0].last_cycle);

    // right after the closing command, and again after a long quiet spell
    check_free({what, " after the race"}, free_after);

    // The free count from the completion of the OPEN up to the first add behind it, and from
    // the closing command on. A bundle without adds changes no free count.
    begin
      int settled[9];
      int arrays[9][int];
      longint adds_from = test.env.cycle;
      int open_reads;
      int close_reads;
      foreach (extra[i])
        if (extra[i].opcode() == OP_ROUTE_ADD && extra[i].first_cycle < adds_from)
          adds_from = extra[i].first_cycle;
      derive_free(settled, arrays);
      open_reads = expect_settled(reopen.completion_cycle, adds_from, settled[memory], {
                                  what, ", behind the OPEN"});
      close_reads = expect_settled(closing.completion_cycle, test.env.cycle, settled[memory], {
                                   what, ", behind the closing command"});
      $display("MEASURE trie_release_race %s settled_reads open=%0d closed=%0d", what, open_reads,
               close_reads);
    end
    test.cycles(5_000);
    check_free({what, " after 5000 more cycles"}, free_later);
    expect_free(free_after, free_later, {what, ", free counts moving with no walk"});
    probe(members, 16);
    probe(deleted, 16);
    probe(others, 8);
    probe(ladder, 8);
  endtask
endclass

task dmt_test::test_trie(string which);
  dmt_trie_tests tests = new(this);
  tests.run(which);
endtask
