// random keys of table t sharing a candidate bucket with key, alternately in bank 0 and bank 1
function void dmt_test::bucket_mates(int t, key_t key, int count, output key_t mates[$]);
  int buckets[2];
  buckets[0] = em_bucket(t, key, 0);
  buckets[1] = em_bucket(t, key, 1);
  mates.delete();
  while (mates.size() < count) begin
    int   bank = mates.size() % 2;
    key_t candidate = dmt_layout::random_key(t);
    if (candidate != key && em_bucket(t, candidate, bank) == buckets[bank])
      mates.push_back(candidate);
  end
endfunction

// a new key whose two candidate buckets are claimed by the most entries, so that at high
// occupancy its add needs a cuckoo path
function key_t dmt_test::crowded_key(int t, int tries);
  int claims[2][int];
  int best = -1;
  key_t chosen;
  foreach (model.store[t].committed[id]) begin
    key_t key = model.store[t].committed[id].key;
    for (int bank = 0; bank < 2; bank++) begin
      int bucket = em_bucket(t, key, bank);
      claims[bank][bucket] = claims[bank].exists(bucket) ? claims[bank][bucket] + 1 : 1;
    end
  end
  for (int i = 0; i < tries; i++) begin
    key_t key = dmt_layout::random_key(t);
    int   score = 0;
    for (int bank = 0; bank < 2; bank++) begin
      int bucket = em_bucket(t, key, bank);
      if (claims[bank].exists(bucket)) score += claims[bank][bucket];
    end
    if (score > best && model.store[t].get(exact_id(key), model.epoch) == null) begin
      best   = score;
      chosen = key;
    end
  end
  return chosen;
endfunction

// A bundle rewrites key K with its last log record, commits with an OPEN waiting behind it, and
// the next bundle changes other entries of K's buckets. Keys of K go across the drain, the
// sweep, the reopen and the next commit.
task dmt_test::test_sweep_reopen();
  int iterations = 32;
  int fillers[4] = '{0, 2, 30, 200};
  key_t key = dmt_layout::random_key(0);
  key_t mates[$];
  int failed;
  int offset_keys[int];
  int worst_slack = 1 << 30;
  start();
  void'($value$plusargs("iterations=%d", iterations));
  policies_goto_next();
  host.gap_percent   = 0;
  host.ready_percent = 100;
  fill(0, 300, 300, 1'b1, failed);
  bucket_mates(0, key, 6, mates);
  $display("MEASURE sweep_reopen key buckets %0d/%0d", em_bucket(0, key, 0), em_bucket(0, key, 1));

  for (int it = 0; it < iterations; it++) begin
    int variant = it % 3;
    int filler = fillers[(it/3)%4];
    int phase = (it / 12) % 2;
    int operations;
    longint first_key;
    longint last_key;
    dmt_command commit;
    dmt_command reopen;
    dmt_command second_commit;
    dmt_command records[$];
    longint bound;
    longint reopen_cycles;
    longint key_cycles[$];

    // K present before the bundle
    if (model.store[0].get(exact_id(key), model.epoch) == null) begin
      void'(send(make_control(OP_BUNDLE_OPEN), 1'b1));
      void'(send(make_add(random_rule(0, key)), 1'b1));
      void'(send(make_control(OP_BUNDLE_COMMIT), 1'b1));
      wait_commands();
    end

    // filler records first, so the sweep has filler + 2 or 3 records before K's
    void'(send(make_control(OP_BUNDLE_OPEN), 1'b1));
    for (int i = 0; i < filler; i++) begin
      int t = i % 2 == 0 ? 2 : 4;
      void'(send(make_add(random_rule(t, dmt_layout::random_key(t))), 1'b1));
    end
    wait_commands();

    // keys of K every second cycle from here on
    first_key = env.cycle + 4 + phase;
    if (first_key < last_scheduled + 2) first_key = last_scheduled + 2;
    last_key = first_key + 2 * (2 * (filler + 3) + 256 + 400);
    key_cycles.delete();
    // Keys every second cycle leave the walk the other cycles, so its end keeps one parity
    // against them. Every other iteration spaces them by two or three cycles to move it.
    for (longint c = first_key; c <= last_key; c += 2) begin
      if (it % 2 == 1 && $urandom_range(0, 1) == 0) c++;
      parser.schedule[c] = hv_for(0, key);
      key_cycles.push_back(c);
    end
    last_key = key_cycles[$];
    last_scheduled = last_key;

    case (variant)
      0: begin
        records.push_back(send(make_delete(0, key), 1'b1));
        records.push_back(send(make_add(random_rule(0, key)), 1'b1));
      end
      1: begin
        key_t other = dmt_layout::random_key(0);
        records.push_back(send(make_add(random_rule(0, other)), 1'b1));
        records.push_back(send(make_delete(0, key), 1'b1));
      end
      default: begin
        records.push_back(send(make_delete(0, key), 1'b1));
        records.push_back(send(make_add(random_rule(0, key)), 1'b1));
        records.push_back(send(make_delete(0, key), 1'b1));
      end
    endcase
    operations = filler + records.size();
    commit = send(make_control(OP_BUNDLE_COMMIT), 1'b1);
    reopen = send(make_control(OP_BUNDLE_OPEN), 1'b1);

    // the next bundle: other entries of K's buckets and the miss policy of table 0
    foreach (mates[i]) begin
      if (i % 3 != it % 3) continue;
      if (model.store[0].committed.exists(exact_id(mates[i]))) begin
        void'(send(make_delete(0, mates[i]), 1'b1));
      end else void'(send(make_add(random_rule(0, mates[i])), 1'b1));
    end
    void'(send(make_policy(0, 1, 1, action_ptr_t'($urandom_range(1, 'hfffff))), 1'b1));
    second_commit = send(make_control(OP_BUNDLE_COMMIT), 1'b1);
    wait_commands();
    foreach (records[i]) expect_status(records[i], STATUS_OK, "records of K");
    expect_status(commit, STATUS_OK, "commit with an OPEN behind it");
    expect_status(reopen, STATUS_OK, "OPEN waiting behind the commit");
    expect_status(second_commit, STATUS_OK, "commit of the next bundle");

    reopen_cycles = reopen.completion_cycle - commit.last_cycle;
    bound = 2 * operations + 256;
    if (bound - reopen_cycles < worst_slack) worst_slack = bound - reopen_cycles;
    if (reopen_cycles > bound)
      dmt_report::error($sformatf(
                        "OPEN completed %0d cycles after a commit of %0d operations, bound %0d",
                        reopen_cycles,
                        operations,
                        bound
                        ));
    foreach (key_cycles[i]) begin
      longint offset = key_cycles[i] - reopen.completion_cycle;
      if (offset >= -12 && offset <= 12) offset_keys[int'(offset)]++;
    end
    if (first_key > commit.last_cycle || last_key < second_commit.last_cycle + 200)
      dmt_report::error($sformatf(
                        "keys of K at %0d..%0d do not span the commit at %0d and the next at %0d",
                        first_key,
                        last_key,
                        commit.last_cycle,
                        second_commit.last_cycle
                        ));
    $display(
        "MEASURE sweep_reopen iteration=%0d variant=%0d operations=%0d reopen_cycles=%0d bound=%0d keys_before_commit=%0d keys_after_reopen=%0d",
        it, variant, operations, reopen_cycles, bound, (commit.last_cycle - first_key) / 2 + 1,
        (last_key - reopen.completion_cycle) / 2);
    while (env.cycle < last_key + 2) @(posedge vif.clk);
  end
  // offsets from the OPEN completion, which follows the end of the sweep
  begin
    string text = "";
    for (int offset = -12; offset <= 12; offset++) begin
      int count = offset_keys.exists(offset) ? offset_keys[offset] : 0;
      text = {text, $sformatf(" %0d:%0d", offset, count)};
      if (count == 0 && offset >= -10 && offset <= 10)
        dmt_report::error($sformatf("no key of K at offset %0d from the end of the walk", offset));
    end
    $display("MEASURE sweep_reopen keys_by_offset_from_reopen%s", text);
    $display("MEASURE sweep_reopen reopen_slack_worst=%0d", worst_slack);
  end
  quiesce();
  check_all_registers();
endtask

// a word of a comma-separated list
function bit dmt_test::has_word(string list, string word);
  int start = 0;
  for (int i = 0; i <= list.len(); i++) begin
    if (i == list.len() || list[i] == ",") begin
      if (list.substr(start, i - 1) == word) return 1'b1;
      start = i + 1;
    end
  end
  return 1'b0;
endfunction

// rst_n falls at the next falling clock edge
task dmt_test::reset_now(string what);
  @(negedge vif.clk);
  vif.rst_n = 1'b0;
  parser.enable = 1'b0;
  $display("MEASURE reset_walks reset_at=%0d during=%s", env.cycle, what);
endtask

// after a reset in mid-operation: accesses at the release, an empty block, normal operation
task dmt_test::after_reset(key_t keys[$], int tables[$], string what);
  dmt_axil_request read_request;
  dmt_axil_request write_request;
  longint third_edge;
  longint limit;
  dmt_command command;
  cycles($urandom_range(2, 6));
  release_with_accesses(2'b11, read_request, write_request, third_edge);
  limit = env.cycle + 200;
  while ((!read_request.done || !write_request.done) && env.cycle < limit) @(posedge vif.clk);
  if (read_request.address_cycle != third_edge || !read_request.done)
    dmt_report::error($sformatf(
                      "%s: read after reset taken at cycle %0d, expected %0d",
                      what,
                      read_request.address_cycle,
                      third_edge
                      ));
  if (write_request.address_cycle != third_edge || write_request.data_cycle != third_edge ||
      !write_request.done)
    dmt_report::error($sformatf(
                      "%s: write after reset taken at cycles %0d/%0d, expected %0d",
                      what,
                      write_request.address_cycle,
                      write_request.data_cycle,
                      third_edge
                      ));
  if (read_request.read_data !== 32'h444d_5431 || read_request.response !== 2'b00)
    dmt_report::error($sformatf(
                      "%s: ID read after reset gave %08h response %0d",
                      what,
                      read_request.read_data,
                      read_request.response
                      ));
  model.int_enable = 6'b010000;
  wait_init();
  wait_commands();
  command = send(make_control(OP_BUNDLE_ABORT), 1'b1);
  wait_commands();
  expect_status(command, STATUS_OK, {"empty bundle after the reset during ", what});

  // every table, counter and register at its reset value
  quiesce();
  check_all_registers();

  // entries, rules and routes from before the reset are gone
  setup_layout();
  foreach (keys[i]) begin
    hv_t hv = hv_for(tables[i], keys[i]);
    expect_lookup(hv, tables[i], 1'b0, '0, {"entry from before the reset during ", what});
    present(hv);
  end
  parser.vrf_key.delete();
  foreach (probe_routes[i]) begin
    hv_t hv = route_hv(probe_routes[i].vrf, probe_routes[i].family, probe_routes[i].prefix);
    expect_lookup(hv, 3, 1'b0, '0, {"route from before the reset during ", what});
    present(hv);
  end
  if (probe_acl.size() > 0) begin
    acl_layout_setup(1, probe_masks, probe_memories);
    foreach (probe_acl[i]) begin
      hv_t hv = dmt_layout::place_masked(
          1,
          probe_acl[i].key,
          probe_masks[probe_acl[i].mask_index],
          hv_for(
              0, dmt_layout::random_key(0))
      );
      expect_lookup(hv, 1, 1'b0, '0, {"ACL rule from before the reset during ", what});
      present(hv);
    end
  end
  probe_routes.delete();
  probe_acl.delete();
  cycles(300);

  // normal operation
  parser.start(1'b1);
  random_bundle(40, 1'b0, 1'b0, 1'b0);
  wait_commands();
  random_bundle(20, 1'b0, 1'b0, 1'b1);
  wait_commands();
  quiesce();
  check_all_registers();
endtask

// rst_n asserted during a cuckoo move, a sweep, a rollback, a command transfer and a route copy
task dmt_test::test_reset_walks();
  key_t keys[$];
  int tables[$];
  int failed;
  logic [31:0] data;
  logic [1:0] response;
  longint accepted;
  string cases[$];
  string only = "";
  void'($value$plusargs("walk=%s", only));
  cases = '{"cuckoo", "sweep", "rollback", "transfer"};
  if (model.route_built) cases.push_back("route");
  start();
  foreach (cases[c]) begin
    string what = cases[c];
    if (only != "" && !has_word(only, what)) continue;
    keys.delete();
    tables.delete();
    host.gap_percent   = 0;
    host.ready_percent = 100;
    parser.hit_percent = '{60, 0, 50, 0, 50, 0};
    parser.start(1'b1);
    case (what)
      "cuckoo": begin
        // adds of crowded keys at 90% occupancy are timed, and the reset falls inside one
        longint quickest = 1 << 30;
        longint slowest_crowded = 0;
        longint at;
        dmt_command add;
        fill(0, model.fill_threshold[0], 1024, 1'b1, failed);
        for (int i = 0; i < 4; i++) keys.push_back(model.store[0].random_rule().key);
        for (int i = 0; i < 4; i++) tables.push_back(0);
        void'(send(make_control(OP_BUNDLE_OPEN), 1'b1));
        for (int i = 0; i < 12; i++) begin
          bit crowded = i % 2 == 1;
          longint latency;
          add = send(
              make_add(
                  random_rule(0, crowded ? crowded_key(0, 400) : dmt_layout::random_key(0))
              ),
              1'b1
          );
          wait_command(add);
          latency = add.completion_cycle - add.last_cycle;
          if (latency < quickest) quickest = latency;
          if (crowded && latency > slowest_crowded) slowest_crowded = latency;
        end
        $display("MEASURE reset_walks cuckoo add_cycles quickest=%0d crowded_slowest=%0d",
                 quickest, slowest_crowded);
        if (slowest_crowded < quickest + 20)
          dmt_report::error("adds of crowded keys are not slower than other adds");
        // the reset falls at least 8 cycles past the quickest add, so the add is on a path
        for (int i = 0; i < 20; i++) begin
          add = send(make_add(random_rule(0, crowded_key(0, 400))), 1'b1);
          while (!add.accepted) @(posedge vif.clk);
          at = add.last_cycle + quickest + 8 + $urandom_range(0, (slowest_crowded - quickest) / 3);
          while (env.cycle < at && !add.done) @(posedge vif.clk);
          if (!add.done) break;
        end
        if (add.done) dmt_report::error("no crowded add ran long enough for the reset");
        $display("MEASURE reset_walks cuckoo reset_cycles_into_add=%0d occupancy=%0d",
                 env.cycle - add.last_cycle, model.slots_used(0));
        reset_now(what);
      end
      "sweep", "rollback": begin
        // 1,000 operations, then the state is polled until the walk shows
        int wanted = what == "sweep" ? BUNDLE_SWEEP : BUNDLE_ROLLBACK;
        int skip = $urandom_range(1, 60);
        bit seen = 1'b0;
        dmt_command closing;
        void'(send(make_control(OP_BUNDLE_OPEN), 1'b1));
        for (int i = 0; i < 1000; i++) begin
          int   t = i % 2 == 0 ? 2 : 4;
          key_t key = dmt_layout::random_key(t);
          if (i % 100 == 0) begin
            keys.push_back(key);
            tables.push_back(t);
          end
          void'(send(make_add(random_rule(t, key)), 1'b1));
        end
        wait_commands();
        closing = send(make_control(what == "sweep" ? OP_BUNDLE_COMMIT : OP_BUNDLE_ABORT), 1'b1);
        while (!closing.accepted) @(posedge vif.clk);
        while (!seen && !(what == "rollback" && closing.done) &&
               env.cycle < closing.last_cycle + 4000) begin
          read_register(16'h008, data, response, accepted);
          if (data[6:4] == wanted) begin
            skip--;
            if (skip == 0) seen = 1'b1;
          end
        end
        if (!seen) dmt_report::error($sformatf("%s: state %0d never seen for long", what, wanted));
        $display("MEASURE reset_walks %s state_read_at=%0d cycles_after_closing=%0d", what,
                 accepted, accepted - closing.last_cycle);
        reset_now(what);
      end
      "transfer": begin
        // ACL rules in place, then a nine-beat command with gaps between its beats
        dmt_command command;
        int stop_beat = $urandom_range(1, 7);
        probe_memories = '{2, 2, 0, 0, 0, 0, 0, 0};
        foreach (probe_masks[m]) probe_masks[m] = m < 2 ? byte_mask(2 + m, 9 + m) : '0;
        acl_layout_setup(1, probe_masks, probe_memories);
        void'(send(make_control(OP_BUNDLE_OPEN), 1'b1));
        for (int i = 0; i < 12; i++) begin
          probe_acl.push_back(random_acl_rule(1, i % 3));
          void'(send(make_acl_add(probe_acl[i], 1'b1), 1'b1));
        end
        void'(send(make_control(OP_BUNDLE_COMMIT), 1'b1));
        wait_commands();
        host.gap_percent = 100;
        host.gap_max = 3;
        command = send(make_add(random_rule(2, dmt_layout::random_key(2))));
        while (!(host.current == command && host.beat >= stop_beat)) @(posedge vif.clk);
        $display("MEASURE reset_walks transfer beats_taken=%0d of %0d presenting=%0d", host.beat,
                 command.beats.size(), host.presenting);
        reset_now(what);
        host.gap_percent = 0;
      end
      default: begin
        route_copy_reset(keys, tables);
      end
    endcase
    after_reset(keys, tables, what);
  end
endtask
