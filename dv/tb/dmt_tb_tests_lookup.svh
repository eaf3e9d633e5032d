task dmt_test::test_smoke();
  key_t keys[TABLE_COUNT][$];
  dmt_rule rule;
  dmt_command commit;
  start();
  void'(send(make_control(OP_BUNDLE_OPEN)));
  for (int i = 0; i < 4; i++) begin
    keys[0].push_back(dmt_layout::random_key(0));
    rule = random_rule(0, keys[0][i]);
    rule.goto_table = table_id_t'(i == 0 ? 2 : (i == 1 ? 4 : (i == 2 ? 7 : 1)));
    rule.meta_mask = i == 3 ? 32'h0000_00ff : '0;
    void'(send(make_add(rule)));
    keys[2].push_back(dmt_layout::random_key(2));
    rule = random_rule(2, keys[2][i]);
    rule.goto_table = table_id_t'(i < 2 ? 4 : 7);
    rule.meta_mask = '0;
    void'(send(make_add(rule)));
    keys[4].push_back(dmt_layout::random_key(4));
    rule = random_rule(4, keys[4][i]);
    rule.goto_table = table_id_t'(i < 2 ? 5 : 7);
    void'(send(make_add(rule)));
  end
  void'(send(make_policy(0, 1, 2, 20'h00a01)));
  void'(send(make_policy(2, 2, 7, 20'h00a02)));
  void'(send(make_policy(3, 1, 4, 20'h00a03)));
  void'(send(make_policy(4, 0, 7, 20'h00a04)));
  commit = send(make_control(OP_BUNDLE_COMMIT));
  wait_commands();
  expect_status(commit, STATUS_OK, "smoke commit");
  for (int i = 0; i < 4; i++) begin
    present(hv_for(0, keys[0][i]));
    present(hv_for(2, keys[2][i]));
    present(hv_for(4, keys[4][i]));
  end
  parser.start(1'b0);
  cycles(3000);
  parser.start(1'b1);
  cycles(2000);
  quiesce();
  check_all_registers();
endtask

task dmt_test::test_random_traffic();
  int bundles = 100;
  dmt_knobs knobs = new();
  void'($value$plusargs("bundles=%d", bundles));
  start();
  for (int b = 0; b < bundles; b++) begin
    if (!knobs.randomize()) dmt_report::error("knobs of the random traffic test do not solve");
    parser.start(knobs.full_rate);
    parser.gap_max = knobs.key_gap_max;
    host.gap_percent = knobs.command_gap_percent;
    host.ready_percent = knobs.ready_percent;
    random_bundle(knobs.operations, knobs.abort_bundle, knobs.inject_failure, knobs.back_to_back);
    wait_commands();
    if (b % 20 == 19) begin
      quiesce();
      check_all_registers();
    end
  end
  quiesce();
  check_all_registers();
endtask

task dmt_test::test_commit_timing();
  int failed;
  int iterations = 48;
  longint worst_add = 0;
  longint worst_hold = 0;
  longint worst_behind = -1000;
  longint best_add = 1 << 30;
  start();
  host.gap_percent = 0;
  parser.start(1'b1);
  fill(0, 3500, 1024, 1'b1, failed);
  parser.hit_percent = '{90, 0, 60, 0, 60, 0};
  parser.recent_percent = 70;
  for (int i = 0; i < iterations; i++) begin
    dmt_command adds[$];
    dmt_command commit;
    parser.enable = 1'b0;
    cycles($urandom_range(1, 3));

    // At full rate the commit is nearly always taken on the phase of keys at t-1 and t+3,
    // so every second bundle runs under keys at random gaps to reach t and t+4 as well.
    parser.start(i % 2 == 0);
    void'(send(make_control(OP_BUNDLE_OPEN), 1'b1));
    for (int k = 0; k < 3; k++) begin
      adds.push_back(send(make_add(random_rule(0, dmt_layout::random_key(0))), 1'b1));
    end
    adds.push_back(send(make_add(random_rule(4, dmt_layout::random_key(4))), 1'b1));
    commit = send(make_control(OP_BUNDLE_COMMIT), 1'b1);
    wait_commands();
    expect_status(commit, STATUS_OK, "commit behind adds");
    foreach (adds[k]) begin
      longint latency = adds[k].completion_cycle - adds[k].last_cycle;
      if (latency > worst_add) worst_add = latency;
      if (latency < best_add) best_add = latency;
    end
    if (commit.last_cycle - commit.present_cycle > worst_hold)
      worst_hold = commit.last_cycle - commit.present_cycle;
    if (adds[adds.size()-1].completion_cycle - commit.last_cycle > worst_behind)
      worst_behind = adds[adds.size()-1].completion_cycle - commit.last_cycle;
    cycles(12);

    // more bundles, up to four times as many, until keys at t, t+3 and t+4 saw a change
    if (i == iterations - 1 && iterations < 192 &&
        !(board.offset_witness.exists(0) && board.offset_witness.exists(3) &&
          board.offset_witness.exists(4)))
      iterations++;
  end
  quiesce();
  $display("MEASURE bundles=%0d", iterations);
  $display("MEASURE add_completion_cycles_best=%0d worst=%0d commit_held_cycles_worst=%0d",
           best_add, worst_add, worst_hold);
  $display("MEASURE last_add_completion_minus_commit_taken_worst=%0d", worst_behind);
  for (int offset = -2; offset <= 6; offset++)
    $display(
        "MEASURE commit_offset=%0d keys=%0d keys_seeing_a_change=%0d",
        offset,
        board.offset_keys.exists(
            offset
        ) ? board.offset_keys[offset] : 0,
        board.offset_witness.exists(
            offset
        ) ? board.offset_witness[offset] : 0
    );
  if (!board.offset_witness.exists(
          0
      ) || !board.offset_witness.exists(
          3
      ) || !board.offset_witness.exists(
          4
      ))
    dmt_report::error(
        "commit point not exercised: no key at t, t+3 and t+4 whose result the commit changes");
  check_all_registers();
endtask

task dmt_test::test_full_rate();
  int bundles = 80;
  longint first_cycle;
  void'($value$plusargs("bundles=%d", bundles));
  start();
  host.gap_percent = 0;
  host.ready_percent = 90;
  parser.hit_percent = '{70, 0, 60, 0, 60, 0};
  parser.recent_percent = 30;
  parser.start(1'b1);
  first_cycle = env.cycle;
  for (int b = 0; b < bundles; b++) begin
    random_bundle($urandom_range(1, 100), b % 9 == 4, b % 7 == 3, 1'b1);
    wait_commands();
  end
  parser.enable = 1'b0;
  $display("MEASURE full_rate_cycles=%0d keys=%0d", env.cycle - first_cycle, board.keys_accepted);
  if (board.keys_dropped != 0)
    dmt_report::error($sformatf("%0d keys dropped at one key every second cycle", board.keys_dropped
                      ));
  quiesce();
  check_all_registers();
endtask

task dmt_test::test_fill();
  int tables[$];
  int choice = -1;
  int failed;
  logic [31:0] data;
  logic [1:0] response;
  longint accepted;
  void'($value$plusargs("fill_table=%d", choice));
  if (choice < 0) tables = '{0, 4, 2};
  else tables.push_back(choice);
  start();
  host.gap_percent   = 0;
  host.ready_percent = 100;
  parser.hit_percent = '{50, 0, 50, 0, 50, 0};
  parser.start(1'b1);
  foreach (tables[i]) begin
    int t = tables[i];
    longint begin_cycle = env.cycle;
    fill(t, model.fill_threshold[t], 1024, 1'b1, failed);
    quiesce();
    read_register(16'(16'h200 + 16 * t), data, response, accepted);
    $display(
        "MEASURE fill_table=%0d entries=%0d bank_slots=%0d occupancy_register=%0d percent=%0.2f cycles=%0d",
        t, model.store[t].count(), model.bank_slots[t], data[15:0],
        100.0 * model.store[t].count() / model.bank_slots[t], env.cycle - begin_cycle);
    read_register(16'(16'h204 + 16 * t), data, response, accepted);
    $display("MEASURE fill_table=%0d stash_used=%0d", t, data[4:0]);
    parser.start(1'b1);
  end
  quiesce();
  check_all_registers();
endtask

// deletes and adds near the admission limit of table 0 under full-rate lookups of its keys
task dmt_test::test_churn();
  int failed;
  int bundles = 60;
  int table_full = 0;
  int stash_worst = 0;
  int low = 3600;
  logic [31:0] data;
  logic [1:0] response;
  longint accepted;
  void'($value$plusargs("bundles=%d", bundles));
  start();
  host.gap_percent = 0;
  parser.hit_percent = '{90, 0, 20, 0, 20, 0};
  parser.recent_percent = 40;
  parser.start(1'b1);
  fill(0, low, 1024, 1'b1, failed);
  for (int b = 0; b < bundles; b++) begin
    dmt_command commands[$];
    bit deleted[string];
    int operations = $urandom_range(20, 200);
    int count = model.store[0].count();
    void'(send(make_control(OP_BUNDLE_OPEN), 1'b1));
    for (int i = 0; i < operations; i++) begin
      bit add = count < low ? 1'b1 : (count > 3800 ? 1'b0 : $urandom_range(0, 1) == 1);
      if (add) begin
        commands.push_back(send(make_add(random_rule(0, dmt_layout::random_key(0))), 1'b1));
        count++;
      end else begin
        dmt_rule rule;
        do rule = model.store[0].random_rule(); while (deleted.exists(rule.id()));
        deleted[rule.id()] = 1'b1;
        void'(send(make_delete(0, rule.key), 1'b1));
        if ($urandom_range(0, 3) == 0) begin
          commands.push_back(send(make_add(random_rule(0, rule.key)), 1'b1));
          i++;
        end else count--;
      end
    end
    void'(send(make_control(b % 10 == 7 ? OP_BUNDLE_ABORT : OP_BUNDLE_COMMIT), 1'b1));
    wait_commands();
    foreach (commands[i]) if (commands[i].status() == STATUS_TABLE_FULL) table_full++;
    read_register(16'h204, data, response, accepted);
    if (int'(data[4:0]) > stash_worst) stash_worst = int'(data[4:0]);
  end
  $display(
      "MEASURE churn_bundles=%0d table_full=%0d below_admission_limit=%0d stash_used_worst=%0d entries=%0d",
      bundles, table_full, model.table_full_below_limit, stash_worst, model.store[0].count());
  quiesce();
  check_all_registers();
endtask

task dmt_test::test_overrun();
  int bursts = 40;
  int expected_drops = 0;
  logic [1:0] response;
  start();
  write_register(16'h014, 32'h01, 4'h1, response);
  void'(send(make_control(OP_BUNDLE_OPEN)));
  for (int i = 0; i < 20; i++) void'(send(make_add(random_rule(0, dmt_layout::random_key(0)))));
  void'(send(make_control(OP_BUNDLE_COMMIT)));
  wait_commands();
  quiesce();
  check_register(16'h010);
  check_irq();
  for (int b = 0; b < bursts; b++) begin
    int length = $urandom_range(2, 7);
    longint target = env.cycle + 4;
    if (target < last_scheduled + 2) target = last_scheduled + 2;
    for (int i = 0; i < length; i++) begin
      parser.schedule[target+i] = parser.model.pool[0].size() > 0 && i % 2 == 0 ?
          hv_for(0, model.pool[0][$urandom_range(0, model.pool[0].size()-1)]) : hv_for(0, '0);
    end
    expected_drops += length / 2;
    last_scheduled = target + length + $urandom_range(0, 3);
    cycles(length + 6);
  end
  cycles(200);
  quiesce();
  $display("MEASURE overrun_keys_dropped=%0d expected=%0d", model.overrun_count, expected_drops);
  if (model.overrun_count != expected_drops)
    dmt_report::error($sformatf(
                      "the model counted %0d dropped keys, the bursts give %0d",
                      model.overrun_count,
                      expected_drops
                      ));
  check_all_registers();
  write_register(16'h010, 32'h01, 4'h1, response);
  check_register(16'h010);
  check_irq();
endtask
