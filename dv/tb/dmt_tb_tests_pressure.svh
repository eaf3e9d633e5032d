// Every block of level 3 is kept at 256 nodes at rest, except where stated, so that the free
// count alone tells whether an operation that needs one fits. The model places every block by
// the buddy rule and must agree.
class dmt_pressure_tests extends dmt_trie_tests;
  localparam int ARRAYS = 5;
  localparam int CHILDREN = 140;
  localparam int WIDE = 256;
  localparam logic [15:0] FREE_LEVEL3 = 16'h038c;

  int vrf;
  dmt_rule members[ARRAYS][$];
  bit used_third[ARRAYS][256];

  function new(dmt_test test);
    super.new(test);
    vrf = 90;
  endfunction

  task go(string part);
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
    build();
    case (part)
      "edge": edge_bundles();
      "race": race();
      "fragment": fragment();
      default: dmt_report::error($sformatf("no route pressure part named %s", part));
    endcase
    test.quiesce();
    test.check_all_registers();
  endtask

  // routes

  function dmt_rule new_child(int array_index);
    int third;
    do third = $urandom_range(0, 255); while (used_third[array_index][third]);
    used_third[array_index][third] = 1'b1;
    return ipv4(vrf, 32, {8'd10, 8'(array_index), 8'(third), 8'($urandom())});
  endfunction

  function dmt_rule some_member(int array_index);
    return members[array_index][$urandom_range(0, members[array_index].size() - 1)];
  endfunction

  // free counts

  // every count at rest against the placing model and the count derived from the committed routes
  task idle_free(string what, output logic [15:0] free[9]);
    int expected[9];
    int arrays[9][int];
    logic [31:0] data;
    logic [1:0] response;
    longint accepted;
    longint limit = test.env.cycle + 200_000;
    test.quiesce();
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
    $display("MEASURE route_pressure %s routes=%0d free_nodes_by_level=%s", what,
             model.store[3].count(), test.lpm_free_text(free));
    for (int m = 0; m < 9; m++)
      if (int'(free[m]) != expected[m])
        dmt_report::error($sformatf("%s: %s reads %0d, %0d derived from %0d committed routes",
                                    what, m == 8 ? "LPM_FREE_RESULTS" : $sformatf(
                                    "LPM_FREE_NODES(%0d)", m), free[m], expected[m],
                                    model.store[3].count()));
    if (model.route_free_mismatch(free) != "")
      dmt_report::error($sformatf("%s: %s", what, model.route_free_mismatch(free)));
    test.parser.start(1'b0);
  endtask

  // LPM_FREE_NODES(3) inside the open bundle, read once a later command has started
  task level3_settled(int expected, string what);
    logic [31:0] data;
    logic [1:0] response;
    longint accepted;
    settle();
    test.read_register(FREE_LEVEL3, data, response, accepted);
    $display("MEASURE route_pressure %s level3_free=%0d expected=%0d model=%0d", what, data[15:0],
             expected, model.route_free(3));
    if (int'(data[15:0]) != expected)
      dmt_report::error($sformatf("%s: LPM_FREE_NODES(3) reads %0d in the bundle, %0d expected",
                                  what, data[15:0], expected));
    if (int'(data[15:0]) != model.route_free(3))
      dmt_report::error($sformatf("%s: LPM_FREE_NODES(3) reads %0d in the bundle, model %0d",
                                  what, data[15:0], model.route_free(3)));
  endtask

  // one route operation of an open bundle, waited for and judged against the status expected
  task operation(dmt_command command, logic [7:0] status, string what);
    void'(test.send(command, 1'b1));
    test.wait_command(command);
    test.expect_status(command, status, what);
  endtask

  // Five arrays of 10.<array>, each grown one block size per bundle, so that a free block of
  // the next size exists wherever the smaller ones were placed. Level 3 then keeps 512 nodes.
  task build();
    int sizes[$] = '{1, 2, 4, 8, 16, 32, 64, 128, CHILDREN};
    logic [15:0] free[9];
    for (int a = 0; a < ARRAYS; a++) begin
      foreach (sizes[s]) begin
        dmt_command operations[$];
        dmt_command closing;
        dmt_rule added[$];
        while (members[a].size() + added.size() < sizes[s]) added.push_back(new_child(a));
        add_all(added, operations);
        bundle(operations, OP_BUNDLE_COMMIT, closing);
        expect_all_ok(operations, closing, $sformatf("array %0d grown to %0d children", a,
                                                     sizes[s]));
        foreach (added[i]) members[a].push_back(added[i]);
        idle_free($sformatf("array=%0d children=%0d", a, sizes[s]), free);
        probe(added, 4);
      end
    end
    if (int'(free[3]) != LPM_LEVEL_NODES - (ARRAYS + 1) * WIDE)
      dmt_report::error($sformatf("level 3 has %0d free nodes after the build, %0d intended",
                                  free[3], LPM_LEVEL_NODES - (ARRAYS + 1) * WIDE));
  endtask

  // bundles at the edge: two copies fit, the third add fails, deletes fall back on the
  // reserve block once, and a fourth copy fails even for a delete
  task edge_bundles();
    int free_rest = LPM_LEVEL_NODES - (ARRAYS + 1) * WIDE;
    logic [15:0] free_before[9];
    logic [15:0] free_after[9];
    dmt_command closing;
    dmt_command failing;
    dmt_rule routes[$];
    dmt_rule again;
    idle_free("edge before", free_before);

    // three adds into three arrays: the third finds no block of 256
    routes.delete();
    for (int a = 0; a < 3; a++) routes.push_back(new_child(a));
    void'(test.send(test.make_control(OP_BUNDLE_OPEN), 1'b1));
    operation(test.make_route_add(routes[0]), STATUS_OK, "edge, first copy");
    level3_settled(free_rest - WIDE, "edge, first copy");
    operation(test.make_route_add(routes[1]), STATUS_OK, "edge, second copy");
    level3_settled(free_rest - 2 * WIDE, "edge, second copy");
    failing = test.make_route_add(routes[2]);
    operation(failing, STATUS_NO_RESOURCES, "edge, third copy with level 3 empty");
    closing = test.send(test.make_control(OP_BUNDLE_COMMIT), 1'b1);
    test.wait_commands();
    test.expect_status(closing, STATUS_BUNDLE_FAILED, "edge, commit after NO_RESOURCES");
    idle_free("edge after the third copy failed", free_after);
    expect_free(free_before, free_after, "edge, rollback of three copies");
    probe(routes, 12);

    // delete and re-add in three arrays: two deletes take the free blocks, the third the
    // reserve block, and each re-add is edited in place
    routes.delete();
    void'(test.send(test.make_control(OP_BUNDLE_OPEN), 1'b1));
    for (int a = 0; a < 3; a++) begin
      dmt_rule rule = some_member(a);
      int expected = a == 0 ? free_rest - WIDE : free_rest - 2 * WIDE;
      routes.push_back(rule);
      operation(test.make_route_delete(rule), STATUS_OK, $sformatf("edge, delete in array %0d", a));
      level3_settled(expected, $sformatf("edge, delete in array %0d", a));
      again = test.make_route(rule.vrf, rule.family, rule.length, rule.prefix);
      operation(test.make_route_add(again), STATUS_OK, $sformatf("edge, re-add in array %0d", a));
      level3_settled(expected, $sformatf("edge, re-add in array %0d", a));
    end
    closing = test.send(test.make_control(OP_BUNDLE_COMMIT), 1'b1);
    test.wait_commands();
    test.expect_status(closing, STATUS_OK, "edge, commit of the deletes and re-adds");
    idle_free("edge after deletes and re-adds", free_after);
    expect_free(free_before, free_after, "edge, deletes and re-adds");
    probe(routes, 24);

    // four deletes: the fourth finds neither a free block nor the reserve block
    routes.delete();
    void'(test.send(test.make_control(OP_BUNDLE_OPEN), 1'b1));
    for (int a = 0; a < 4; a++) begin
      dmt_rule rule = some_member(a + 1);
      routes.push_back(rule);
      operation(test.make_route_delete(rule), a < 3 ? STATUS_OK : STATUS_NO_RESOURCES,
                $sformatf("edge, delete %0d of four", a));
      if (a < 3) level3_settled(a == 0 ? free_rest - WIDE : free_rest - 2 * WIDE, $sformatf(
                                "edge, delete %0d of four", a));
    end
    closing = test.send(test.make_control(OP_BUNDLE_ABORT), 1'b1);
    test.wait_commands();
    test.expect_status(closing, STATUS_OK, "edge, abort after the fourth delete");
    idle_free("edge after four deletes", free_after);
    expect_free(free_before, free_after, "edge, rollback of four deletes");
    probe(routes, 16);

    // a lone delete, then two copies that fill level 3 exactly and commit
    lone_delete("edge");
    routes.delete();
    routes.push_back(new_child(3));
    routes.push_back(new_child(4));
    void'(test.send(test.make_control(OP_BUNDLE_OPEN), 1'b1));
    operation(test.make_route_add(routes[0]), STATUS_OK, "edge, first of two copies");
    operation(test.make_route_add(routes[1]), STATUS_OK, "edge, second of two copies");
    level3_settled(free_rest - 2 * WIDE, "edge, two copies");
    closing = test.send(test.make_control(OP_BUNDLE_COMMIT), 1'b1);
    test.wait_commands();
    test.expect_status(closing, STATUS_OK, "edge, commit of two copies");
    members[3].push_back(routes[0]);
    members[4].push_back(routes[1]);
    idle_free("edge after two copies", free_after);
    probe(routes, 16);
  endtask

  // Singles (arrays of one node) of the level 2 nodes 11.0 to 11.7 in VRFs from 100 up. Every
  // array above a single stays small, so that an operation on a single copies little before it
  // reaches level 3.
  task add_singles(int total, ref dmt_rule singles[$]);
    logic [15:0] free[9];
    for (int first = 0; first < total; first += 128) begin
      dmt_command operations[$];
      dmt_command closing;
      dmt_rule added[$];
      for (int i = first; i < first + 128 && i < total; i++)
        added.push_back(ipv4(100 + i / 8, 32, {8'd11, 8'(i % 8), 8'($urandom()), 8'($urandom())}));
      add_all(added, operations);
      bundle(operations, OP_BUNDLE_COMMIT, closing);
      expect_all_ok(operations, closing, $sformatf("singles %0d to %0d", first, first +
                                                   added.size() - 1));
      foreach (added[k]) singles.push_back(added[k]);
      idle_free($sformatf("singles=%0d", singles.size()), free);
      probe(added, 4);
    end
  endtask

  // a second child for a single, which then needs a block of two nodes
  function dmt_rule second_child(dmt_rule single);
    logic [63:0] prefix = single.prefix;
    prefix[47:40] = ~prefix[47:40];
    return ipv4(single.vrf, 32, prefix[63:32]);
  endfunction

  // Level 3 is filled to its last node with arrays of one node (singles) beside the only
  // array of two nodes and its reserve block. When the bundle that removes the last array of two
  // ends, its two blocks are the only free space, one freed by the walk and the other, the
  // reserve block, released after it. The first operation behind the OPEN that waits for that
  // end grows a single to two nodes, which needs both blocks, and so fits only once the release
  // is done. A second single grown in the same bundle finds no block. From round 7 on, the first
  // operation is sent 2 cycles later each round after the OPEN completes.
  task race();
    string ends[$] = '{"commit", "abort", "failed"};
    int rounds = 22;
    int free_rest = LPM_LEVEL_NODES - (ARRAYS + 1) * WIDE;
    dmt_rule pair[$];
    dmt_rule singles[$];
    dmt_rule grown;
    dmt_command operations[$];
    dmt_command closing;
    logic [15:0] free[9];
    void'($value$plusargs("rounds=%d", rounds));

    // the array of two under 10.<ARRAYS>, then singles up to the last free node
    pair.push_back(ipv4(vrf, 32, {8'd10, 8'(ARRAYS), 16'h0100}));
    pair.push_back(ipv4(vrf, 32, {8'd10, 8'(ARRAYS), 16'h0200}));
    add_all(pair, operations);
    bundle(operations, OP_BUNDLE_COMMIT, closing);
    expect_all_ok(operations, closing, "race, the array of two");
    idle_free("race with the array of two", free);
    if (int'(free[3]) != free_rest - 4)
      dmt_report::error($sformatf("level 3 has %0d free nodes with the array of two, %0d intended",
                                  free[3], free_rest - 4));
    add_singles(free_rest - 5, singles);
    idle_free("race with level 3 full", free);
    if (free[3] != 0)
      dmt_report::error($sformatf("level 3 has %0d free nodes with %0d singles, 0 intended",
                                  free[3], singles.size()));
    singles.shuffle();

    for (int round = 0; round < rounds; round++) begin
      string ending = round == 0 || round % 3 == 0 ? "commit" : ends[round%3];
      string what = $sformatf("race %0d (%s)", round, ending);
      dmt_rule first = second_child(singles[0]);
      dmt_rule second = second_child(singles[1]);
      dmt_command removing[$];
      dmt_command opening;
      dmt_command race_first;
      dmt_command race_second;
      dmt_command race_closing;
      dmt_rule touched[$];

      // a grown single committed, which the removing bundle shrinks again
      if (ending == "commit" && round > 0) begin
        grown = second_child(singles[2]);
        operations.delete();
        operations.push_back(test.make_route_add(grown));
        bundle(operations, OP_BUNDLE_COMMIT, closing);
        expect_all_ok(operations, closing, {what, ", a single grown to two"});
      end
      idle_free({what, " before"}, free);

      // the bundle that removes the last array of two, and the OPEN right behind its end
      void'(test.send(test.make_control(OP_BUNDLE_OPEN), 1'b1));
      case (ending)
        "commit": begin
          if (round == 0)
            foreach (pair[i]) removing.push_back(test.send(test.make_route_delete(pair[i]), 1'b1));
          else removing.push_back(test.send(test.make_route_delete(grown), 1'b1));
          closing = test.send(test.make_control(OP_BUNDLE_COMMIT), 1'b1);
        end
        "abort": begin
          removing.push_back(test.send(test.make_route_add(second_child(singles[2])), 1'b1));
          closing = test.send(test.make_control(OP_BUNDLE_ABORT), 1'b1);
        end
        default: begin
          removing.push_back(test.send(test.make_route_add(second_child(singles[2])), 1'b1));
          removing.push_back(test.send(test.make_route_delete(ipv4(vrf, 32, 32'h0b00_0000)),
                                       1'b1));
          closing = test.send(test.make_control(OP_BUNDLE_COMMIT), 1'b1);
        end
      endcase
      opening = test.send(test.make_control(OP_BUNDLE_OPEN), 1'b1);
      if (round >= 7) begin
        test.wait_command(opening);
        test.cycles(2 * (round - 7));
      end
      race_first = test.send(test.make_route_add(first), 1'b1);
      test.wait_command(race_first);
      level3_settled(0, {what, ", first single grown"});
      race_second = test.make_route_add(second);
      operation(race_second, STATUS_NO_RESOURCES, {what, ", second single grown"});
      race_closing = test.send(test.make_control(OP_BUNDLE_ABORT), 1'b1);
      test.wait_commands();

      foreach (removing[i])
        test.expect_status(removing[i], ending == "failed" && i == 1 ? STATUS_NOT_FOUND : STATUS_OK, {
                           what, ", operation of the removing bundle"});
      test.expect_status(closing, ending == "failed" ? STATUS_BUNDLE_FAILED : STATUS_OK, {
                         what, ", end of the removing bundle"});
      test.expect_status(opening, STATUS_OK, {what, ", OPEN behind it"});
      test.expect_status(race_first, STATUS_OK, {what, ", first single grown behind the release"});
      test.expect_status(race_closing, STATUS_OK, {what, ", abort of the bundle behind"});
      $display("MEASURE route_pressure %s end=%0d open=%0d first_operation=%0d..%0d", what,
               closing.completion_cycle, opening.completion_cycle, race_first.last_cycle,
               race_first.completion_cycle);
      idle_free({what, " after"}, free);
      if (free[3] != 4)
        dmt_report::error($sformatf("%s: level 3 has %0d free nodes after the race, 4 intended",
                                    what, free[3]));
      touched.delete();
      touched.push_back(first);
      touched.push_back(second);
      for (int i = 0; i < 3; i++) touched.push_back(singles[i]);
      probe(touched, 12);
      probe(pair, 4);
      singles.shuffle();
    end
  endtask
  // The two free blocks of 256 filled with arrays of one node (singles, one level 2 node
  // 11.x or 12.x each), then every other single deleted. Below 256 free nodes a copy of 256
  // must fail, with 256 free the model's placement decides, and with every single gone it fits.
  task fragment();
    int free_rest = LPM_LEVEL_NODES - (ARRAYS + 1) * WIDE;
    int sizes[$] = '{1, 2, 4, 8, 16, 32, 64, 128, 256};
    dmt_rule singles[$];
    dmt_rule kept[$];
    dmt_rule gone[$];
    dmt_rule extra;
    dmt_command operations[$];
    dmt_command closing;
    dmt_command add;
    logic [15:0] free[9];
    logic [15:0] free_before[9];
    string outcome;
    dmt_rule copied;
    bit fits;

    // singles until level 3 is full: 256 under 11 and 255 under 12, grown by doubling
    for (int group = 0; group < 2; group++) begin
      int count = 0;
      foreach (sizes[s]) begin
        dmt_rule added[$];
        int target = group == 1 && sizes[s] == 256 ? 255 : sizes[s];
        operations.delete();
        while (count < target) begin
          added.push_back(ipv4(vrf, 32, {8'd11 + 8'(group), 8'(count), 8'($urandom()),
                                         8'($urandom())}));
          count++;
        end
        add_all(added, operations);
        bundle(operations, OP_BUNDLE_COMMIT, closing);
        expect_all_ok(operations, closing, $sformatf("singles under %0d, %0d of them", 11 + group,
                                                     target));
        foreach (added[i]) singles.push_back(added[i]);
        idle_free($sformatf("fragment singles=%0d", singles.size()), free);
        probe(added, 4);
      end
    end
    if (free[3] != 0)
      dmt_report::error($sformatf("level 3 has %0d free nodes with %0d singles, 0 intended",
                                  free[3], singles.size()));

    // one more single finds no node
    extra = ipv4(vrf, 32, {8'd12, 8'd255, 16'h0101});
    operations.delete();
    operations.push_back(test.make_route_add(extra));
    bundle(operations, OP_BUNDLE_COMMIT, closing);
    test.expect_status(operations[0], STATUS_NO_RESOURCES, "fragment, a single with level 3 full");
    test.expect_status(closing, STATUS_BUNDLE_FAILED, "fragment, commit after NO_RESOURCES");

    // every other single deleted, one short of a block of 256 in all
    foreach (singles[i]) begin
      if (i % 2 == 0 && gone.size() < WIDE - 1) gone.push_back(singles[i]);
      else kept.push_back(singles[i]);
    end
    operations.delete();
    delete_all(gone, operations);
    bundle(operations, OP_BUNDLE_COMMIT, closing);
    expect_all_ok(operations, closing, "fragment, every other single deleted");
    idle_free("fragment after every other single", free_before);
    probe(gone, 16);
    probe(kept, 16);

    // 255 free nodes cannot hold a copy of 256
    operations.delete();
    operations.push_back(test.make_route_add(new_child(0)));
    bundle(operations, OP_BUNDLE_COMMIT, closing);
    test.expect_status(operations[0], STATUS_NO_RESOURCES, "fragment, copy with 255 nodes free");
    test.expect_status(closing, STATUS_BUNDLE_FAILED, "fragment, commit after NO_RESOURCES");
    idle_free("fragment after the failed copy", free);
    expect_free(free_before, free, "fragment, rollback of the failed copy");

    // 256 free nodes, which form a block of 256 only where the model placed them so
    kept.shuffle();
    operations.delete();
    operations.push_back(test.make_route_delete(kept[0]));
    bundle(operations, OP_BUNDLE_COMMIT, closing);
    expect_all_ok(operations, closing, "fragment, lone delete of a single");
    void'(kept.pop_front());
    idle_free("fragment with 256 nodes free", free_before);
    copied = new_child(1);
    fits = model.route_fits(copied, 1'b1);
    operations.delete();
    add = test.make_route_add(copied);
    operations.push_back(add);
    bundle(operations, OP_BUNDLE_COMMIT, closing);
    outcome = status_name(add.status());
    $display("MEASURE route_pressure fragment copy_with_256_free=%s model=%0d largest_free_block=%0d",
             outcome, fits, model.route_live.memory[3].largest());
    test.expect_status(add, fits ? STATUS_OK : STATUS_NO_RESOURCES,
                       "fragment, copy with 256 nodes free");
    test.expect_status(closing, fits ? STATUS_OK : STATUS_BUNDLE_FAILED,
                       "fragment, end of the bundle of the copy");
    idle_free("fragment after the copy with 256 free", free);

    // with every single gone the reserve block of one node is released too, and two copies fit
    operations.delete();
    delete_all(kept, operations);
    bundle(operations, OP_BUNDLE_COMMIT, closing);
    expect_all_ok(operations, closing, "fragment, the other singles deleted");
    idle_free("fragment with no single", free);
    if (int'(free[3]) != free_rest)
      dmt_report::error($sformatf("fragment: level 3 has %0d free nodes with no single, %0d intended",
                                  free[3], free_rest));
    operations.delete();
    operations.push_back(test.make_route_add(new_child(2)));
    operations.push_back(test.make_route_add(new_child(3)));
    bundle(operations, OP_BUNDLE_COMMIT, closing);
    expect_all_ok(operations, closing, "fragment, two copies with no single left");
    idle_free("fragment after two copies", free);
    probe(kept, 16);
  endtask
endclass

task dmt_test::test_route_pressure();
  dmt_pressure_tests tests = new(this);
  string part = "edge";
  void'($value$plusargs("part=%s", part));
  tests.go(part);
endtask
