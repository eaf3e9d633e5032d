// a route with a random action
function dmt_rule dmt_test::make_route(int vrf, int family, int length, logic [63:0] prefix);
  dmt_rule rule = random_rule(3, '0);
  int gotos[3] = '{4, 5, 7};
  rule.kind = KIND_LPM;
  rule.vrf = vrf;
  rule.family = family;
  rule.length = length;
  rule.prefix = prefix_trim(family == 0 ? {prefix[63:32], 32'h0} : prefix, length);
  rule.goto_table = table_id_t'(gotos[$urandom_range(0, 2)]);
  rule.key = '0;
  return rule;
endfunction

function dmt_rule dmt_test::random_route(int vrf, int family);
  int length = family == 0 ? $urandom_range(0, 32) : $urandom_range(0, 64);
  if ($urandom_range(0, 3) == 0)
    length = family == 0 ? 8 * $urandom_range(0, 4) : 8 * $urandom_range(0, 8);
  return make_route(vrf, family, length, {$urandom(), $urandom()});
endfunction

// the address beat carries noise past the length, which the block ignores
function dmt_command dmt_test::make_route_add(dmt_rule rule);
  dmt_rule sent = rule.copy();
  sent.prefix = rule.prefix | (~prefix_trim('1, rule.length) & {$urandom(), $urandom()});
  return dmt_command::route_add(sent, host.tag());
endfunction

function dmt_command dmt_test::make_route_delete(dmt_rule rule);
  dmt_rule sent = rule.copy();
  sent.prefix = rule.prefix | (~prefix_trim('1, rule.length) & {$urandom(), $urandom()});
  return dmt_command::route_delete(sent, host.tag());
endfunction

// table 0 entries that write the VRF into metadata byte 0 and go to table 3
task dmt_test::setup_vrfs(int vrfs[$]);
  dmt_command closing;
  void'(send(make_control(OP_BUNDLE_OPEN), 1'b1));
  foreach (vrfs[i]) begin
    key_t key = dmt_layout::random_key(0);
    dmt_rule rule = random_rule(0, key);
    rule.meta_value = 32'(vrfs[i]);
    rule.meta_mask = 32'h0000_00ff;
    rule.goto_table = i % 4 == 3 ? 2 : 3;
    parser.vrf_key[vrfs[i]] = key;
    void'(send(make_add(rule), 1'b1));
  end
  closing = send(make_control(OP_BUNDLE_COMMIT), 1'b1);
  wait_commands();
  expect_status(closing, STATUS_OK, "VRF entries of table 0");
endtask

// a header that reaches the route at the given address
function hv_t dmt_test::route_hv(int vrf, int family, logic [63:0] address);
  hv_t hv = hv_for(0, dmt_layout::random_key(0));
  return parser.place_route(hv, vrf, family, address);
endfunction

// the route is present in the committed set
function bit dmt_test::route_present(dmt_rule rule);
  return model.store[3].get(rule.id(), model.epoch) != null;
endfunction

// A quick look at whether the route table is built: one ROUTE_ADD in a bundle.
task dmt_test::route_probe(output bit built);
  dmt_command add;
  dmt_command closing;
  void'(send(make_control(OP_BUNDLE_OPEN), 1'b1));
  add = send(make_route_add(make_route(1, 0, 8, 64'h0a00_0000_0000_0000)), 1'b1);
  closing = send(make_control(OP_BUNDLE_ABORT), 1'b1);
  wait_commands();
  built = add.status() == STATUS_OK;
  $display("MEASURE route_probe ROUTE_ADD completed %s", status_name(add.status()));
endtask

// routes across many VRFs and both families, with delete and re-add, aborts and failures
task dmt_test::test_route_mix();
  int vrfs[$];
  int bundles = 18;
  dmt_command commands[$];
  void'($value$plusargs("bundles=%d", bundles));
  start();
  if (!model.route_built) begin
    bit built;
    route_probe(built);
    dmt_report::error("the model takes the route table as not built (MODEL_ROUTE_ENGINE)");
    return;
  end
  policies_goto_next();
  for (int v = 0; v < 48; v++) vrfs.push_back(v * 5 + (v % 3));
  vrfs.push_back(255);
  setup_vrfs(vrfs);
  parser.hit_percent   = '{40, 0, 20, 0, 20, 0};
  parser.route_percent = 80;
  parser.start(1'b0);

  for (int b = 0; b < bundles; b++) begin
    int operations = b < 3 ? 100 : $urandom_range(1, 60);
    bit abort_bundle = b % 6 == 4;
    bit inject_failure = b % 7 == 5;
    int fail_at = inject_failure ? $urandom_range(0, operations - 1) : -1;
    bit touched[string];
    dmt_rule added[$];
    commands.delete();
    parser.start(b % 2 == 0);
    void'(send(make_control(OP_BUNDLE_OPEN), 1'b1));
    for (int i = 0; i < operations; i++) begin
      int roll = $urandom_range(0, 99);
      dmt_rule rule = model.store[3].random_rule();
      if (i == fail_at) begin
        if (rule != null && roll < 50 && !touched.exists(rule.id()))
          commands.push_back(send(make_route_add(rule), 1'b1));
        else commands.push_back(send(make_route_delete(random_route(vrfs[0], roll % 2)), 1'b1));
      end else if (roll < 55 || rule == null) begin
        dmt_rule route = random_route(vrfs[$urandom_range(0, vrfs.size()-1)], roll % 2);
        if (model.present_in_new(3, route.id())) continue;
        touched[route.id()] = 1'b1;
        added.push_back(route);
        commands.push_back(send(make_route_add(route), 1'b1));
      end else if (roll < 75 && !touched.exists(rule.id())) begin
        touched[rule.id()] = 1'b1;
        commands.push_back(send(make_route_delete(rule), 1'b1));
      end else if (roll < 88 && !touched.exists(rule.id())) begin
        // delete and re-add of one route with a new action
        dmt_rule again = make_route(rule.vrf, rule.family, rule.length, rule.prefix);
        touched[rule.id()] = 1'b1;
        commands.push_back(send(make_route_delete(rule), 1'b1));
        commands.push_back(send(make_route_add(again), 1'b1));
      end else if (roll < 94 && added.size() > 0) begin
        commands.push_back(send(make_route_delete(added.pop_back()), 1'b1));
      end else void'(send(random_policy($urandom_range(0, 5)), 1'b1));
    end
    void'(send(make_control(abort_bundle ? OP_BUNDLE_ABORT : OP_BUNDLE_COMMIT), 1'b1));
    wait_commands();
    if (b % 8 == 7) begin
      quiesce();
      check_all_registers();
    end
  end
  // an abort right behind route adds, while their trie copies are being written, with keys
  // aimed at the last route
  parser.route_recent = 1'b1;
  parser.start(1'b1);
  for (int i = 0; i < 12; i++) begin
    dmt_rule route = make_route(vrfs[i], 1, 64 - i, {$urandom(), $urandom()});
    dmt_command abort_command;
    parser.recent_route = route;
    void'(send(make_control(OP_BUNDLE_OPEN), 1'b1));
    for (int k = 0; k < i % 3; k++) void'(send(make_route_add(random_route(vrfs[i], 0)), 1'b1));
    void'(send(make_route_add(route), 1'b1));
    abort_command = send(make_control(OP_BUNDLE_ABORT), 1'b1);
    wait_commands();
    expect_status(abort_command, STATUS_OK, "abort right behind a route add");
    if (i < 3)
      $display(
          "MEASURE route_abort_behind_add abort_completion=%0d",
          abort_command.completion_cycle - abort_command.last_cycle
      );
    cycles(200);
  end
  parser.route_recent = 1'b0;
  $display("MEASURE route_mix routes=%0d", model.store[3].count());
  quiesce();
  check_all_registers();
endtask

// covering prefixes removed one by one down to the default route, in both families
task dmt_test::test_route_cover();
  int vrfs[$] = '{3, 77, 200};
  start();
  if (!model.route_built) begin
    dmt_report::error("the model takes the route table as not built (MODEL_ROUTE_ENGINE)");
    return;
  end
  policies_goto_next();
  setup_vrfs(vrfs);
  foreach (vrfs[v]) begin
    for (int family = 0; family < 2; family++) begin
      logic [63:0] address = {$urandom(), $urandom()};
      int lengths[$];
      dmt_rule routes[$];
      dmt_command closing;
      if (family == 0) lengths = '{0, 1, 8, 9, 16, 23, 24, 31, 32};
      else lengths = '{0, 7, 8, 16, 32, 48, 56, 63, 64};
      lengths.shuffle();
      void'(send(make_control(OP_BUNDLE_OPEN), 1'b1));
      foreach (lengths[i]) begin
        routes.push_back(make_route(vrfs[v], family, lengths[i], address));
        void'(send(make_route_add(routes[i]), 1'b1));
      end
      closing = send(make_control(OP_BUNDLE_COMMIT), 1'b1);
      wait_commands();
      expect_status(closing, STATUS_OK, "nested routes");

      // remove covering prefixes shortest first, longest first or in random order
      begin
        int order[$];
        routes.sort() with (item.length);
        for (int i = 0; i < routes.size(); i++) order.push_back(i);
        if (v == 1) order.reverse();
        else if (v == 2) order.shuffle();
        foreach (order[step]) begin
          for (int probe = 0; probe < 8; probe++) begin
            logic [63:0] probe_address = address;
            int length = routes[probe%routes.size()].length;
            if (probe > 0 && length < 64) probe_address ^= 64'(1) << (63 - length);
            present(route_hv(vrfs[v], family, probe_address));
          end
          cycles(20);
          void'(send(make_control(OP_BUNDLE_OPEN), 1'b1));
          void'(send(make_route_delete(routes[order[step]]), 1'b1));
          closing = send(make_control(OP_BUNDLE_COMMIT), 1'b1);
          for (int probe = 0; probe < 12; probe++) present(route_hv(vrfs[v], family, address));
          wait_commands();
          expect_status(closing, STATUS_OK, "removal of a covering route");
        end
      end
      for (int probe = 0; probe < 4; probe++) present(route_hv(vrfs[v], family, address));
      cycles(200);
    end
  end
  quiesce();
  check_all_registers();
endtask

// free nodes of every level and free results, as read from the registers
task dmt_test::read_lpm_free(output logic [15:0] free[9]);
  logic [31:0] data;
  logic [1:0] response;
  longint accepted;
  for (int l = 0; l < 9; l++) begin
    read_register(l < 8 ? 16'(16'h380 + 4 * l) : 16'h3a0, data, response, accepted);
    free[l] = data[15:0];
  end
endtask

function string dmt_test::lpm_free_text(logic [15:0] free[9]);
  string text = "";
  for (int l = 0; l < 8; l++) text = {text, $sformatf("%0d,", free[l])};
  return {text, $sformatf(" results %0d", free[8])};
endfunction

// IPv6 /64 routes that share their first five bytes, so that level 7 runs out while the
// levels above it still have room: the failing add has copied nodes down to level 6
task dmt_test::test_route_exhaust();
  int failures = 0;
  int bundles = 0;
  logic [15:0] free_before[9];
  logic [15:0] free_after[9];
  logic [39:0] stem = 40'({$urandom(), $urandom()});
  int vrfs[$] = '{9};
  start();
  if (!model.route_built) begin
    dmt_report::error("the model takes the route table as not built (MODEL_ROUTE_ENGINE)");
    return;
  end
  policies_goto_next();
  setup_vrfs(vrfs);
  host.gap_percent = 0;
  parser.route_percent = 60;
  parser.start(1'b0);
  while (failures == 0 && bundles < 16) begin
    dmt_command adds[$];
    dmt_command closing;
    dmt_rule routes[$];
    read_lpm_free(free_before);
    $display("MEASURE route_exhaust bundle=%0d routes=%0d free_nodes_by_level=%s", bundles,
             model.store[3].count(), lpm_free_text(free_before));
    if (model.route_free_mismatch(free_before) != "")
      dmt_report::error($sformatf("before route bundle %0d: %s", bundles,
                                  model.route_free_mismatch(free_before)));
    void'(send(make_control(OP_BUNDLE_OPEN), 1'b1));
    for (int i = 0; i < 300; i++) begin
      logic [63:0] address = {stem, 3'($urandom()), 21'($urandom())};
      dmt_rule route = make_route(vrfs[0], 1, 64, address);
      if (model.present_in_new(3, route.id())) continue;
      routes.push_back(route);
      adds.push_back(send(make_route_add(route), 1'b1));
    end
    closing = send(make_control(OP_BUNDLE_COMMIT), 1'b1);
    wait_commands();
    bundles++;
    foreach (adds[i]) begin
      if (adds[i].status() == STATUS_NO_RESOURCES) begin
        failures++;
        $display("MEASURE route_exhaust bundle=%0d no_resources_at_add=%0d routes_committed=%0d",
                 bundles, i, model.store[3].count());
        // nothing of the failed bundle is visible
        for (int k = 0; k <= i; k += 23) begin
          hv_t hv = route_hv(routes[k].vrf, 1, routes[k].prefix);
          expect_lookup(hv, 3, 1'b0, model.policy_history[model.epoch].policy[3].action_ptr,
                        "route of a bundle failed by NO_RESOURCES");
          present(hv);
        end
        break;
      end
    end
    quiesce();
    if (failures > 0) begin
      expect_status(closing, STATUS_BUNDLE_FAILED, "commit after NO_RESOURCES");
      read_lpm_free(free_after);
      $display("MEASURE route_exhaust after_rollback free_nodes_by_level=%s", lpm_free_text(
               free_after));
      if (model.route_free_mismatch(free_after) != "")
        dmt_report::error($sformatf("after the failed bundle: %s",
                                    model.route_free_mismatch(free_after)));
      if (free_after != free_before)
        dmt_report::error($sformatf(
                          "free nodes and results after the failed bundle %s, before it %s",
                          lpm_free_text(
                              free_after
                          ),
                          lpm_free_text(
                              free_before
                          )
                          ));
    end else expect_status(closing, STATUS_OK, "commit of routes before the trie is full");
  end
  if (failures == 0) dmt_report::error("no ROUTE_ADD ran out of trie resources");

  // a lone delete still works with the trie full, and a route added after it
  begin
    dmt_rule rule = model.store[3].random_rule();
    dmt_command del;
    dmt_command closing;
    void'(send(make_control(OP_BUNDLE_OPEN), 1'b1));
    del = send(make_route_delete(rule), 1'b1);
    closing = send(make_control(OP_BUNDLE_COMMIT), 1'b1);
    wait_commands();
    expect_status(del, STATUS_OK, "a lone route delete with the trie full");
    expect_status(closing, STATUS_OK, "commit of the lone delete");
    for (int k = 0; k < 8; k++) present(route_hv(rule.vrf, 1, rule.prefix));
  end
  quiesce();
  check_all_registers();
endtask

// reopen after route-heavy bundles, and a commit right behind a route operation
task dmt_test::test_route_timing();
  int sizes[$] = '{1, 16, 64, 256};
  int vrfs[$];
  longint worst_slack = 1 << 30;
  string part = "";
  void'($value$plusargs("part=%s", part));
  start();
  if (!model.route_built) begin
    dmt_report::error("the model takes the route table as not built (MODEL_ROUTE_ENGINE)");
    return;
  end
  policies_goto_next();
  for (int v = 0; v < 16; v++) vrfs.push_back(16 * v + 1);
  setup_vrfs(vrfs);
  host.gap_percent = 0;
  parser.route_percent = 70;
  parser.start(1'b1);
  if (part != "commit") begin
    foreach (sizes[s]) begin
      for (int kind = sizes[s] < 64 ? 1 : 0; kind < 2; kind++) begin
        int n = sizes[s];
        dmt_command commit;
        dmt_command reopen;
        longint latency;
        bit deleted[string];
        logic [15:0] free[9];
        read_lpm_free(free);
        $display("MEASURE route_reopen n=%0d routes=%0d free_nodes_by_level=%s", n,
                 model.store[3].count(), lpm_free_text(free));
        if (model.route_free_mismatch(free) != "")
          dmt_report::error($sformatf("before a bundle of %0d route operations: %s", n,
                                      model.route_free_mismatch(free)));
        void'(send(make_control(OP_BUNDLE_OPEN), 1'b1));
        for (int i = 0; i < n; i++) begin
          dmt_rule rule = model.store[3].random_rule();
          if (kind == 1 && i % 2 == 1 && rule != null && !deleted.exists(rule.id())) begin
            deleted[rule.id()] = 1'b1;
            void'(send(make_route_delete(rule), 1'b1));
          end else begin
            // deep IPv6 routes, which copy a node at every level
            dmt_rule route = make_route(
                vrfs[i%16], i % 3 == 0 ? 0 : 1, i % 3 == 0 ? 32 : 64, {$urandom(), $urandom()}
            );
            void'(send(make_route_add(route), 1'b1));
          end
        end
        commit = send(make_control(OP_BUNDLE_COMMIT), 1'b1);
        reopen = send(make_control(OP_BUNDLE_OPEN), 1'b1);
        wait_commands();
        expect_status(commit, STATUS_OK, "route-heavy commit");
        expect_status(reopen, STATUS_OK, "OPEN after a route-heavy commit");
        latency = reopen.completion_cycle - commit.last_cycle;
        $display("MEASURE route_reopen_cycles=%0d n=%0d bound=%0d", latency, n, 2 * n + 256);
        if (latency > 2 * n + 256)
          dmt_report::error($sformatf(
                            "OPEN completed %0d cycles after a commit of %0d route operations, bound %0d",
                            latency,
                            n,
                            2 * n + 256
                            ));
        if (2 * n + 256 - latency < worst_slack) worst_slack = 2 * n + 256 - latency;
        void'(send(make_control(OP_BUNDLE_ABORT), 1'b1));
        wait_commands();
      end
    end

    // a large bundle of short IPv4 routes, which live in the root nodes of eight VRFs
    begin
      dmt_command adds[$];
      dmt_command commit;
      dmt_command reopen;
      int first_failure = -1;
      int n = 0;
      bit used[string];
      void'(send(make_control(OP_BUNDLE_OPEN), 1'b1));
      while (n < 600) begin
        dmt_rule route = make_route(100 + n % 8, 0, $urandom_range(0, 8), {$urandom(), $urandom()});
        if (used.exists(route.id()) || model.present_in_new(3, route.id())) continue;
        used[route.id()] = 1'b1;
        adds.push_back(send(make_route_add(route), 1'b1));
        n++;
      end
      commit = send(make_control(OP_BUNDLE_COMMIT), 1'b1);
      reopen = send(make_control(OP_BUNDLE_OPEN), 1'b1);
      wait_commands();
      foreach (adds[i]) if (adds[i].status() != STATUS_OK && first_failure < 0) first_failure = i;
      $display("MEASURE route_reopen short_routes n=%0d first_failure=%0d commit=%s", n,
               first_failure, status_name(commit.status()));
      if (commit.status() == STATUS_OK) begin
        longint latency = reopen.completion_cycle - commit.last_cycle;
        $display("MEASURE route_reopen_cycles=%0d n=%0d bound=%0d", latency, n, 2 * n + 256);
        if (latency > 2 * n + 256)
          dmt_report::error($sformatf(
                            "OPEN completed %0d cycles after a commit of %0d route operations, bound %0d",
                            latency,
                            n,
                            2 * n + 256
                            ));
        if (2 * n + 256 - latency < worst_slack) worst_slack = 2 * n + 256 - latency;
      end
      void'(send(make_control(OP_BUNDLE_ABORT), 1'b1));
      wait_commands();
    end
    $display("MEASURE route_reopen slack_worst=%0d", worst_slack);
  end

  // commits right behind a route add that changes what keys of the commit cycle see
  if (part != "reopen") begin
    dmt_rule covering[$];
    dmt_command closing;
    void'(send(make_control(OP_BUNDLE_OPEN), 1'b1));
    foreach (vrfs[v]) begin
      for (int family = 0; family < 2; family++) begin
        dmt_rule route = make_route(
            vrfs[v], family, family == 0 ? 12 : 20, {$urandom(), $urandom()}
        );
        if (model.present_in_new(3, route.id())) continue;
        covering.push_back(route);
        void'(send(make_route_add(route), 1'b1));
      end
    end
    closing = send(make_control(OP_BUNDLE_COMMIT), 1'b1);
    wait_commands();
    expect_status(closing, STATUS_OK, "covering routes");
    parser.route_percent = 95;
    parser.route_recent  = 1'b1;
    for (int i = 0; i < 40; i++) begin
      dmt_rule outer = covering[$urandom_range(0, covering.size()-1)];
      int limit = outer.family == 0 ? 32 : 64;
      dmt_rule route = make_route(
          outer.vrf,
          outer.family,
          $urandom_range(
              outer.length + 1, limit
          ),
          outer.prefix | ({$urandom(), $urandom()} & ~prefix_trim(
              '1, outer.length))
      );
      dmt_command add;
      dmt_command commit;
      if (model.present_in_new(3, route.id())) continue;
      parser.recent_route = route;
      parser.enable = 1'b0;
      cycles($urandom_range(1, 3));
      parser.start(1'b1);
      void'(send(make_control(OP_BUNDLE_OPEN), 1'b1));
      add = send(make_route_add(route), 1'b1);
      commit = send(make_control(OP_BUNDLE_COMMIT), 1'b1);
      wait_commands();
      expect_status(add, STATUS_OK, "route add behind which a commit waits");
      expect_status(commit, STATUS_OK, "commit behind a route add");
      if (i < 4)
        $display(
            "MEASURE route_commit_behind add_completion=%0d commit_taken=%0d",
            add.completion_cycle - add.last_cycle,
            commit.last_cycle - add.last_cycle
        );
      cycles(8);
    end
  end
  parser.route_recent = 1'b0;
  for (int offset = -2; offset <= 6; offset++)
    $display(
        "MEASURE route_commit_offset=%0d keys=%0d keys_seeing_a_change=%0d",
        offset,
        board.offset_keys.exists(
            offset
        ) ? board.offset_keys[offset] : 0,
        board.offset_witness.exists(
            offset
        ) ? board.offset_witness[offset] : 0
    );
  if (part != "reopen" && (!board.offset_witness.exists(3) || !board.offset_witness.exists(4)))
    dmt_report::error("no key at t+3 and t+4 whose result a commit behind a route add changes");
  quiesce();
  check_all_registers();
endtask

// reset while a route add copies trie nodes
task dmt_test::route_copy_reset(inout key_t keys[$], inout int tables[$]);
  int vrfs[$] = '{5, 6};
  longint quickest = 1 << 30;
  longint slowest = 0;
  longint at;
  dmt_command add;
  setup_vrfs(vrfs);
  void'(send(make_control(OP_BUNDLE_OPEN), 1'b1));
  for (int i = 0; i < 200; i++) begin
    dmt_rule route = make_route(
        vrfs[i%2], i % 5 == 0 ? 0 : 1, i % 5 == 0 ? 24 : 64, {$urandom(), $urandom()}
    );
    if (i % 20 == 0) probe_routes.push_back(route);
    void'(send(make_route_add(route), 1'b1));
  end
  wait_commands();
  void'(send(make_control(OP_BUNDLE_COMMIT), 1'b1));
  void'(send(make_control(OP_BUNDLE_OPEN), 1'b1));
  wait_commands();
  for (int i = 0; i < 8; i++) begin
    add = send(make_route_add(make_route(vrfs[i%2], 1, 64, {$urandom(), $urandom()})), 1'b1);
    wait_command(add);
    if (add.completion_cycle - add.last_cycle < quickest)
      quickest = add.completion_cycle - add.last_cycle;
    if (add.completion_cycle - add.last_cycle > slowest)
      slowest = add.completion_cycle - add.last_cycle;
  end
  $display("MEASURE reset_walks route add_cycles quickest=%0d slowest=%0d", quickest, slowest);
  keys.delete();
  tables.delete();
  // An add can be quicker than the quickest of the eight above, so an add that
  // ends before the chosen cycle is followed by another one, up to eight.
  for (int attempt = 0; attempt < 8; attempt++) begin
    add = send(make_route_add(make_route(vrfs[0], 1, 64, {$urandom(), $urandom()})), 1'b1);
    while (!add.accepted) @(posedge vif.clk);
    at = add.last_cycle + $urandom_range(quickest / 4, quickest - 4);
    while (env.cycle < at && !add.done) @(posedge vif.clk);
    if (!add.done) break;
    $display("MEASURE reset_walks route add_done_before_reset attempt=%0d", attempt);
  end
  if (add.done) dmt_report::error("every route add finished before the reset");
  $display("MEASURE reset_walks route reset_cycles_into_add=%0d", env.cycle - add.last_cycle);
  reset_now("route");
endtask
