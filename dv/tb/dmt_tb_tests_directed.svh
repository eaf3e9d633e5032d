// One change per bundle, committed while keys that see it enter every second cycle around the
// acceptance cycle t of the COMMIT.
//
// The update engine takes the memory cycles the keys leave free, so when the keys run during the
// change itself, t always falls at the same offset parity from them. The change therefore runs
// with no keys. The completion stream is held low until identical miss policies behind the
// change stop the command port, and it is released in an even or an odd cycle of the key stream
// by turns, so that t - 1, t, t + 3 and t + 4 each carry a key.
task dmt_test::test_commit_point();
  string variant = "em_add";
  int attempts_min = 4;
  int attempts_max = 10;
  int offsets[4] = '{-1, 0, 3, 4};
  int covered[int];
  int attempts = 0;
  int held_attempts = 0;
  longint held_worst = 0;
  logic [ACL_KEY_W-1:0] masks[8];
  int memories[8] = '{2, 0, 0, 0, 0, 0, 0, 0};
  dmt_rule deletable[$];
  int vrfs[$] = '{9};
  void'($value$plusargs("variant=%s", variant));
  start();
  host.gap_percent = 0;
  parser.enable = 1'b0;

  // rules the variant works on
  case (variant)
    "em_add", "miss_policy": ;
    "em_delete": begin
      dmt_command closing;
      void'(send(make_control(OP_BUNDLE_OPEN), 1'b1));
      for (int i = 0; i < attempts_max; i++) begin
        dmt_rule rule = random_rule(0, dmt_layout::random_key(0));
        deletable.push_back(rule);
        void'(send(make_add(rule), 1'b1));
      end
      closing = send(make_control(OP_BUNDLE_COMMIT), 1'b1);
      wait_commands();
      expect_status(closing, STATUS_OK, "entries to delete");
    end
    "acl_add": begin
      if (!model.acl_built) begin
        dmt_report::error("the model takes the ACL engines as not built (MODEL_ACL_ENGINES)");
        return;
      end
      foreach (masks[m]) masks[m] = '0;
      masks[0] = byte_mask(2, 9);
      acl_layout_setup(1, masks, memories);
    end
    "route_add": begin
      if (!model.route_built) begin
        dmt_report::error("the model takes the route table as not built (MODEL_ROUTE_ENGINE)");
        return;
      end
      setup_vrfs(vrfs);
    end
    default: begin
      dmt_report::error($sformatf("commit_point: no variant named %s", variant));
      return;
    end
  endcase
  quiesce();

  while (attempts < attempts_max && (attempts < attempts_min || covered.size() < 4)) begin
    int phase = attempts % 2;
    dmt_command change;
    dmt_command commit;
    hv_t hv;
    longint key_cycles[$];
    longint t;
    longint release_cycle;
    int fillers;
    bit stalled;
    int epoch_before = model.epoch;

    // the change and a header that sees it
    case (variant)
      "em_add": begin
        dmt_rule rule = random_rule(0, dmt_layout::random_key(0));
        change = make_add(rule);
        hv = hv_for(0, rule.key);
      end
      "em_delete": begin
        dmt_rule rule = deletable.pop_front();
        change = make_delete(0, rule.key);
        hv = hv_for(0, rule.key);
      end
      "acl_add": begin
        dmt_rule rule = random_acl_rule(1, 0);
        change = make_acl_add(rule, 1'b1);
        hv = dmt_layout::place_masked(1, rule.key, masks[0], hv_for(0, dmt_layout::random_key(0)));
      end
      "route_add": begin
        dmt_rule route;
        logic [63:0] address;
        do begin
          route = make_route(vrfs[0], 0, 24, {$urandom(), $urandom()});
          address = route.prefix | 64'(32'($urandom_range(0, 255)) << 32);
        end while (model.lookup(3, {address, 8'h00, 8'(vrfs[0])}, model.epoch) != null);
        change = make_route_add(route);
        hv = route_hv(vrfs[0], 0, address);
      end
      default: begin
        int kinds[3] = '{0, 1, 2};
        change = make_policy(0, kinds[attempts%3], 2, action_ptr_t'(20'h0c000 + attempts));
        hv = hv_for(0, dmt_layout::random_key(0));
      end
    endcase

    // OPEN, the change and fillers with the completion stream held, then the COMMIT
    host.ready_hold_low = 1'b1;
    void'(send(make_control(OP_BUNDLE_OPEN), 1'b1));
    void'(send(change, 1'b1));
    stalled = 1'b0;
    fillers = 0;
    while (!stalled && fillers < 256) begin
      miss_policy_t same = model.bundle_policy.policy[5];
      dmt_command filler = send(make_policy(5, int'(same.kind), int'(same.goto_table),
                                            same.action_ptr), 1'b1);
      longint limit = env.cycle + 64;
      fillers++;
      while (!filler.accepted && env.cycle < limit) @(posedge vif.clk);
      stalled = !filler.accepted;
    end
    commit = send(make_control(OP_BUNDLE_COMMIT), 1'b1);
    if (!stalled) begin
      dmt_report::error("commit_point: 256 commands with no completion taken did not stop the command port");
      host.ready_hold_low = 1'b0;
      break;
    end

    // keys at even cycles from here on, and the completion stream released in a cycle of the
    // attempt's parity
    release_cycle = env.cycle + 12;
    if (release_cycle % 2 != phase) release_cycle++;
    while (!(commit.accepted && env.cycle > commit.last_cycle + 8) && !commit.lost &&
           env.cycle < max_cycles) begin
      longint target = env.cycle + 3;
      if (env.cycle >= release_cycle) host.ready_hold_low = 1'b0;
      if (target % 2 == 0 && target >= last_scheduled + 2) begin
        parser.schedule[target] = hv;
        last_scheduled = target;
        key_cycles.push_back(target);
      end
      @(posedge vif.clk);
    end
    host.ready_hold_low = 1'b0;
    wait_commands();
    expect_status(change, STATUS_OK, {variant, " change"});
    expect_status(commit, STATUS_OK, {variant, " commit"});
    if (commit.status() != STATUS_OK || model.epoch != epoch_before + 1) break;

    // keys at the four offsets, each one that the change alters
    t = commit.last_cycle;
    if (commit.last_cycle > commit.present_cycle) held_attempts++;
    if (commit.last_cycle - commit.present_cycle > held_worst)
      held_worst = commit.last_cycle - commit.present_cycle;
    begin
      dmt_result old_walk = model.predict(hv, '0, epoch_before);
      dmt_result new_walk = model.predict(hv, '0, model.epoch);
      if (old_walk.same_walk(new_walk))
        dmt_report::error($sformatf("commit_point %s: the change does not alter the key's walk",
                                    variant));
      foreach (key_cycles[i]) begin
        longint offset = key_cycles[i] - t;
        foreach (offsets[k])
        if (offset == offsets[k]) covered[offsets[k]] = covered.exists(offsets[k]) ?
            covered[offsets[k]] + 1 : 1;
      end
    end
    if (key_cycles.size() > 0)
      $display(
          "MEASURE commit_point variant=%s attempt=%0d fillers=%0d release_to_t=%0d held_cycles=%0d keys=%0d offsets=%0d..%0d",
          variant, attempts, fillers, t - release_cycle, commit.last_cycle - commit.present_cycle,
          key_cycles.size(), key_cycles[0] - t, key_cycles[key_cycles.size()-1] - t);
    attempts++;
    cycles(LATENCY + 20);
  end

  // every key above is checked by the scoreboard against the rule set of its generation
  quiesce();
  foreach (offsets[k])
  $display("MEASURE commit_point variant=%s offset=%0d keys=%0d", variant, offsets[k],
           covered.exists(offsets[k]) ? covered[offsets[k]] : 0);
  $display("MEASURE commit_point variant=%s attempts=%0d held_attempts=%0d held_cycles_worst=%0d",
           variant, attempts, held_attempts, held_worst);
  foreach (offsets[k])
  if (!covered.exists(offsets[k]))
    dmt_report::error($sformatf("commit_point %s: no key at offset %0d from t in %0d commits",
                                variant, offsets[k], attempts));
  if (held_attempts == 0)
    dmt_report::error($sformatf("commit_point %s: the COMMIT never waited for tready", variant));
  check_all_registers();
endtask

// Keys of table t that share both candidate buckets of key. The bucket hash is affine in the
// key bits, so key ^ d shares them for every d in the kernel of the bucket bits.
function void dmt_test::pair_mates(int t, key_t key, int count, output key_t mates[$]);
  int width = 8 * int'(KEY_BYTES[t]);
  key_t zero = '0;
  int origin[2];
  logic [31:0] basis[32];
  key_t basis_combo[32];
  bit basis_set[32];
  key_t kernel[$];
  bit seen[string];
  origin[0] = em_bucket(t, zero, 0);
  origin[1] = em_bucket(t, zero, 1);
  foreach (basis_set[b]) basis_set[b] = 1'b0;

  // Gaussian elimination over the unit keys, keeping the combinations that reduce to zero
  for (int i = 0; i < width; i++) begin
    key_t combo = '0;
    logic [31:0] value;
    bit inserted = 1'b0;
    combo[i] = 1'b1;
    value = 32'((em_bucket(t, combo, 0) ^ origin[0]) << 16 | (em_bucket(t, combo, 1) ^ origin[1]));
    for (int b = 31; b >= 0 && !inserted; b--) begin
      if (!value[b]) continue;
      if (basis_set[b]) begin
        value ^= basis[b];
        combo ^= basis_combo[b];
      end else begin
        basis[b] = value;
        basis_combo[b] = combo;
        basis_set[b] = 1'b1;
        inserted = 1'b1;
      end
    end
    if (!inserted) kernel.push_back(combo);
  end

  mates.delete();
  seen[exact_id(key_trim(t, key))] = 1'b1;
  while (mates.size() < count) begin
    key_t mate = key_trim(t, key);
    foreach (kernel[k]) if ($urandom_range(0, 1) == 1) mate ^= kernel[k];
    if (seen.exists(exact_id(mate))) continue;
    seen[exact_id(mate)] = 1'b1;
    mates.push_back(mate);
  end
endfunction

// A bundle of table 0 adds and deletes whose last add of one bucket pair finds both buckets
// full of the pair's entries and the stash full: TABLE_FULL, and nothing of the bundle is seen.
task dmt_test::test_stash_overflow();
  int holders = int'(EM_BANKS * EM_WAYS + EM_STASH);
  int committed_mates = 6;
  key_t base = dmt_layout::random_key(0);
  key_t mates[$];
  key_t others[$];
  key_t watched[$];
  dmt_rule mate_rules[$];
  dmt_rule other_rules[$];
  dmt_command commands[$];
  dmt_command failing;
  dmt_command later[$];
  dmt_command closing;
  logic [31:0] data;
  logic [1:0] response;
  longint accepted;
  // static, so that the traffic loop forked below sees the clear at its end
  static bit watching;
  start();
  host.gap_percent = 0;

  // the pair keys, and other keys clear of both buckets
  pair_mates(0, base, holders + 2, mates);
  mates.push_front(key_trim(0, base));
  foreach (mates[i])
  if (em_bucket(0, mates[i], 0) != em_bucket(0, base, 0) ||
      em_bucket(0, mates[i], 1) != em_bucket(0, base, 1))
    dmt_report::error($sformatf("pair key %h has buckets %0d/%0d, wanted %0d/%0d", mates[i],
                                em_bucket(0, mates[i], 0), em_bucket(0, mates[i], 1),
                                em_bucket(0, base, 0), em_bucket(0, base, 1)));
  while (others.size() < 8) begin
    key_t key = dmt_layout::random_key(0);
    if (em_bucket(0, key, 0) != em_bucket(0, base, 0) &&
        em_bucket(0, key, 1) != em_bucket(0, base, 1))
      others.push_back(key);
  end
  foreach (mates[i]) mate_rules.push_back(random_rule(0, mates[i]));
  foreach (others[i]) other_rules.push_back(random_rule(0, others[i]));
  $display("MEASURE stash_overflow buckets=%0d/%0d pair_keys=%0d slots_for_the_pair=%0d",
           em_bucket(0, base, 0), em_bucket(0, base, 1), mates.size(), holders);

  // committed: three other keys and six of the pair
  void'(send(make_control(OP_BUNDLE_OPEN), 1'b1));
  for (int i = 0; i < 3; i++) void'(send(make_add(other_rules[i]), 1'b1));
  for (int i = 0; i < committed_mates; i++) void'(send(make_add(mate_rules[i]), 1'b1));
  closing = send(make_control(OP_BUNDLE_COMMIT), 1'b1);
  wait_commands();
  expect_status(closing, STATUS_OK, "committed keys of the pair");
  quiesce();
  check_register(16'h200);

  // keys of every pair and other key throughout the bundle and after it
  parser.hit_percent = '{80, 0, 20, 0, 20, 0};
  parser.recent_percent = 60;
  parser.start(1'b0);
  foreach (mates[i]) watched.push_back(mates[i]);
  foreach (others[i]) watched.push_back(others[i]);
  watching = 1'b1;
  fork
    while (watching) begin
      present(hv_for(0, watched[$urandom_range(0, watched.size()-1)]));
      cycles($urandom_range(2, 5));
    end
  join_none

  // other adds and deletes, a delete of a committed pair key (its slot stays held), an add
  // taken back, then the pair keys up to the last slot of the stash
  void'(send(make_control(OP_BUNDLE_OPEN), 1'b1));
  commands.push_back(send(make_add(other_rules[3]), 1'b1));
  commands.push_back(send(make_delete(0, others[0]), 1'b1));
  commands.push_back(send(make_delete(0, mates[0]), 1'b1));
  commands.push_back(send(make_add(other_rules[4]), 1'b1));
  commands.push_back(send(make_delete(0, others[4]), 1'b1));
  for (int i = committed_mates; i < holders; i++)
    commands.push_back(send(make_add(mate_rules[i]), 1'b1));
  wait_commands();
  foreach (commands[i]) expect_status(commands[i], STATUS_OK, "bundle before the overflow");
  read_register(16'h204, data, response, accepted);
  $display("MEASURE stash_overflow stash_used_before_overflow=%0d expected=%0d", data[4:0],
           int'(EM_STASH));
  if (data[4:0] != 5'(EM_STASH))
    dmt_report::error($sformatf("STASH_USED(0) reads %0d with %0d entries held by one bucket pair",
                                data[4:0], holders));

  // the overflowing add, the commands after it and the closing commit
  failing = send(make_add(mate_rules[holders]), 1'b1);
  later.push_back(send(make_add(other_rules[5]), 1'b1));
  later.push_back(send(make_delete(0, others[1]), 1'b1));
  later.push_back(send(make_policy(0, 0, 7, 20'h0e000), 1'b1));
  later.push_back(send(make_add(mate_rules[holders+1]), 1'b1));
  closing = send(make_control(OP_BUNDLE_COMMIT), 1'b1);
  wait_commands();
  expect_status(failing, STATUS_TABLE_FULL, "add with both buckets and the stash full");
  foreach (later[i]) expect_status(later[i], STATUS_BUNDLE_FAILED, "command after TABLE_FULL");
  expect_status(closing, STATUS_BUNDLE_FAILED, "commit of the overflowed bundle");
  $display("MEASURE stash_overflow table_full=%s predicted_by_model=%0d close_cycles=%0d bound=%0d",
           status_name(failing.status()), model.em_pair_full,
           closing.completion_cycle - failing.completion_cycle, 2 * (commands.size() + 1) + 64);
  if (model.em_pair_full == 0)
    dmt_report::error("the model did not predict TABLE_FULL for the overflowing add");
  if (closing.completion_cycle - failing.completion_cycle > 2 * (commands.size() + 1) + 64)
    dmt_report::error($sformatf("the failed bundle closed %0d cycles after its failure",
                                closing.completion_cycle - failing.completion_cycle));

  // the committed set only
  cycles(200);
  foreach (mates[i]) begin
    bit present_before = i < committed_mates;
    expect_lookup(hv_for(0, mates[i]), 0, present_before,
                  present_before ? mate_rules[i].action_ptr : '0, "pair key after the failure");
  end
  for (int i = 0; i < 6; i++)
    expect_lookup(hv_for(0, others[i]), 0, i < 3, i < 3 ? other_rules[i].action_ptr : '0,
                  "other key after the failure");
  cycles(600);
  watching = 1'b0;
  quiesce();
  check_all_registers();

  // the pair takes adds again once the failed bundle is rolled back
  commands.delete();
  void'(send(make_control(OP_BUNDLE_OPEN), 1'b1));
  for (int i = committed_mates; i < committed_mates + 4; i++)
    commands.push_back(send(make_add(mate_rules[i]), 1'b1));
  commands.push_back(send(make_control(OP_BUNDLE_COMMIT), 1'b1));
  wait_commands();
  foreach (commands[i]) expect_status(commands[i], STATUS_OK, "pair adds after the rollback");
  for (int i = 0; i < committed_mates + 4; i++) present(hv_for(0, mates[i]));
  quiesce();
  check_all_registers();
endtask

// OPEN right behind the COMMIT of 1,024 ACL operations, adds alone and then deletes with adds
task dmt_test::test_reopen_acl();
  logic [ACL_KEY_W-1:0] masks[8];
  int memories[8] = '{2, 2, 2, 2, 0, 0, 0, 0};
  int n = int'(LOG_DEPTH);
  longint worst = -1;
  dmt_command open_command;
  start();
  if (!model.acl_built) begin
    dmt_report::error("the model takes the ACL engines as not built (MODEL_ACL_ENGINES)");
    return;
  end
  foreach (masks[m]) masks[m] = '0;
  masks[0] = byte_mask(2, 9);
  masks[1] = byte_mask(2, 5);
  masks[2] = byte_mask(10, 17);
  masks[3] = byte_mask(18, 39);
  acl_layout_setup(1, masks, memories);
  acl_layout_setup(5, masks, memories);
  host.ready_percent = 100;
  host.gap_percent = 0;
  parser.hit_percent = '{20, 80, 20, 0, 20, 80};
  parser.start(1'b1);

  open_command = send(make_control(OP_BUNDLE_OPEN), 1'b1);
  for (int round = 0; round < 3; round++) begin
    dmt_command operations[$];
    dmt_command commit;
    longint latency;
    bit touched[string];
    int deletes = 0;
    for (int i = 0; i < n; i++) begin
      int t = i % 2 == 0 ? 1 : 5;
      dmt_rule old_rule = model.store[t].random_rule();
      if (round > 0 && i % 4 >= 2 && old_rule != null && !touched.exists(old_rule.id())) begin
        touched[old_rule.id()] = 1'b1;
        operations.push_back(send(dmt_command::acl_delete(old_rule, host.tag()), 1'b1));
        deletes++;
      end else begin
        dmt_rule rule;
        do rule = random_acl_rule(t, $urandom_range(0, 3));
        while (model.present_in_new(t, rule.id()) || touched.exists(rule.id()));
        touched[rule.id()] = 1'b1;
        operations.push_back(send(make_acl_add(rule, 1'b1), 1'b1));
      end
    end
    wait_commands();
    foreach (operations[i]) expect_status(operations[i], STATUS_OK, "ACL operation");
    commit = send(make_control(OP_BUNDLE_COMMIT), 1'b1);
    open_command = send(make_control(OP_BUNDLE_OPEN), 1'b1);
    wait_commands();
    expect_status(commit, STATUS_OK, "commit of 1,024 ACL operations");
    expect_status(open_command, STATUS_OK, "OPEN after the ACL commit");
    latency = open_command.completion_cycle - commit.last_cycle;
    $display("MEASURE reopen_acl_cycles=%0d n=%0d deletes=%0d bound=%0d rules=%0d,%0d", latency,
             n, deletes, 2 * n + 256, model.store[1].count(), model.store[5].count());
    if (latency > 2 * n + 256)
      dmt_report::error($sformatf(
                        "OPEN completed %0d cycles after a commit of %0d ACL operations, bound %0d",
                        latency, n, 2 * n + 256));
    if (latency > worst) worst = latency;
  end
  void'(send(make_control(OP_BUNDLE_COMMIT), 1'b1));
  wait_commands();
  $display("MEASURE reopen_acl_cycles_worst=%0d n=%0d bound=%0d placement_predicted=%0d,%0d",
           worst, n, 2 * n + 256, model.acl_exact[0], model.acl_exact[1]);
  if (!model.acl_exact[0] || !model.acl_exact[1])
    dmt_report::error("ACL placement is no longer predicted, with no add taken back in a bundle");
  quiesce();
  check_all_registers();
endtask

// A layout command of ACL table 1 (+layout=select, mask or owner) sent at every offset around
// the end of the sweep that deletes the table's only rule, which is under mask 0. The table is
// empty once the sweep is over, so every one completes OK.
task dmt_test::test_layout_sweep_end();
  string layout = "select";
  logic [ACL_KEY_W-1:0] masks[8];
  int memories[8] = '{2, 0, 0, 0, 0, 0, 0, 0};
  int first_offset = 90;
  int last_offset = 140;
  key_sel_t selects[] = new[8];
  start();
  if (!model.acl_built) begin
    dmt_report::error("the model takes the ACL engines as not built (MODEL_ACL_ENGINES)");
    return;
  end
  void'($value$plusargs("first_offset=%d", first_offset));
  void'($value$plusargs("last_offset=%d", last_offset));
  void'($value$plusargs("layout=%s", layout));
  foreach (masks[m]) masks[m] = '0;
  masks[0] = byte_mask(2, 9);
  acl_layout_setup(1, masks, memories);
  host.gap_percent = 0;
  foreach (selects[i]) selects[i] = dmt_layout::select_of(1, i);

  for (int offset = first_offset; offset <= last_offset; offset++) begin
    dmt_rule rule = random_acl_rule(1, 0);
    dmt_command add;
    dmt_command remove;
    dmt_command commit;
    dmt_command layout_command;

    // one committed rule
    void'(send(make_control(OP_BUNDLE_OPEN), 1'b1));
    add = send(make_acl_add(rule, 1'b0), 1'b1);
    void'(send(make_control(OP_BUNDLE_COMMIT), 1'b1));
    wait_commands();
    expect_status(add, STATUS_OK, "add of the one rule");
    quiesce();

    // its delete, and the layout command at the offset from the commit
    void'(send(make_control(OP_BUNDLE_OPEN), 1'b1));
    remove = send(dmt_command::acl_delete(rule, host.tag()), 1'b1);
    commit = send(make_control(OP_BUNDLE_COMMIT), 1'b1);
    while (!commit.accepted && !commit.lost) @(posedge vif.clk);
    while (env.cycle < commit.last_cycle + offset) @(posedge vif.clk);
    case (layout)
      "mask":  layout_command = send(dmt_command::acl_mask(1, 0, masks[0], host.tag()), 1'b1);
      "owner": layout_command = send(dmt_command::acl_owner(1, 0, 0, 1'b0, host.tag()), 1'b1);
      default: layout_command = send(dmt_command::key_select(1, 0, 8, selects, host.tag()), 1'b1);
    endcase
    wait_commands();
    expect_status(remove, STATUS_OK, "delete of the one rule");
    expect_status(layout_command, STATUS_OK, $sformatf(
                  "layout command sent %0d cycles after the COMMIT", offset));
    $display("MEASURE layout=%s offset=%0d status=%s", layout, offset, status_name(
             layout_command.status()));
    quiesce();
  end
  check_all_registers();
endtask
