function dmt_rule dmt_test::random_acl_rule(int t, int mask_index);
  dmt_rule rule = random_rule(t, '0);
  logic [ACL_KEY_W-1:0] mask = model.acl_mask[t==1?0 : 1][mask_index];
  int priorities[4] = '{10, 20, 20, 300};
  rule.kind = KIND_ACL;
  rule.mask_index = mask_index;
  for (int w = 0; w < int'(ACL_KEY_W) / 32; w++) rule.key[32*w+:32] = $urandom();
  rule.key = key_t'(rule.key[ACL_KEY_W-1:0] & mask);
  rule.priority_value = priorities[$urandom_range(0, 3)];
  rule.rule_id = $urandom_range(0, 15);
  return rule;
endfunction

// the rule with noise in the key bits its mask clears
function dmt_command dmt_test::make_acl_add(dmt_rule rule, bit noise);
  dmt_rule sent = rule.copy();
  logic [ACL_KEY_W-1:0] mask = model.acl_mask[rule.table_index==1?0 : 1][rule.mask_index];
  if (noise) begin
    for (int w = 0; w < int'(ACL_KEY_W) / 32; w++) sent.key[32*w+:32] = $urandom();
    sent.key = key_t'((sent.key[ACL_KEY_W-1:0] & ~mask) | rule.key[ACL_KEY_W-1:0]);
  end
  return dmt_command::acl_add(sent, host.tag());
endfunction

task dmt_test::acl_bundle(int operations, bit abort_bundle, bit inject_failure);
  dmt_rule added[$];
  bit deleted[string];
  int fail_at = inject_failure ? $urandom_range(0, operations - 1) : -1;
  void'(send(make_control(OP_BUNDLE_OPEN)));
  for (int i = 0; i < operations; i++) begin
    int t = $urandom_range(0, 1) == 0 ? 1 : 5;
    int mask_index = $urandom_range(0, 3);
    int roll = $urandom_range(0, 99);
    if (i == fail_at) begin
      dmt_rule rule = model.store[t].random_rule();
      if (rule != null && !deleted.exists(rule.id()) && roll < 50)
        void'(send(make_acl_add(rule, 1'b1)));
      else void'(send(dmt_command::acl_delete(random_acl_rule(t, mask_index), host.tag())));
    end else if (roll < 60) begin
      dmt_rule rule = random_acl_rule(t, mask_index);
      added.push_back(rule);
      void'(send(make_acl_add(rule, 1'b1)));
    end else if (roll < 85) begin
      dmt_rule rule = model.store[t].random_rule();
      if (rule != null && !deleted.exists(rule.id())) begin
        deleted[rule.id()] = 1'b1;
        void'(send(dmt_command::acl_delete(rule, host.tag())));
      end else if (added.size() > 0) begin
        dmt_rule other = added.pop_back();
        void'(send(dmt_command::acl_delete(other, host.tag())));
      end else void'(send(random_policy(t)));
    end else if (roll < 92) begin
      void'(send(make_add(random_rule(2, dmt_layout::random_key(2)))));
    end else void'(send(random_policy($urandom_range(0, 5))));
  end
  void'(send(make_control(abort_bundle ? OP_BUNDLE_ABORT : OP_BUNDLE_COMMIT)));
endtask

task dmt_test::test_acl();
  dmt_command command;
  dmt_command commands[$];
  logic [ACL_KEY_W-1:0] masks[4];
  bit used[string];
  int bundles = 30;
  void'($value$plusargs("bundles=%d", bundles));
  start();
  if (!model.acl_built) begin
    dmt_report::error("the model takes the ACL engines as not built (MODEL_ACL_ENGINES)");
    return;
  end
  policies_goto_next();

  // masks: a 4-byte field, an 8-byte field, a 2-byte field and the whole key
  masks[0] = '0;
  masks[0][8*2+:32] = '1;
  masks[1] = '0;
  masks[1][8*2+:64] = '1;
  masks[2] = '0;
  masks[2][8*12+:16] = '1;
  masks[3] = '1;
  masks[3][15:0] = '0;
  foreach (masks[m]) begin
    void'(send(dmt_command::acl_mask(1, m, masks[m], host.tag())));
    void'(send(dmt_command::acl_mask(5, m, masks[m], host.tag())));
  end
  for (int memory = 0; memory < 12; memory++) begin
    int owner = memory < 3 ? 0 : (memory < 6 ? 1 : (memory < 9 ? 2 : 3));
    commands.push_back(send(dmt_command::acl_owner(1, memory, owner, 1'b0, host.tag())));
    commands.push_back(send(dmt_command::acl_owner(5, memory, owner, 1'b0, host.tag())));
  end
  wait_commands();
  foreach (commands[i]) expect_status(commands[i], STATUS_OK, "ACL layout");

  // a layout command inside a bundle is refused and does not fail it
  commands.delete();
  void'(send(make_control(OP_BUNDLE_OPEN)));
  commands.push_back(send(dmt_command::acl_mask(1, 5, '1, host.tag())));
  commands.push_back(send(dmt_command::acl_owner(5, 13, 1, 1'b0, host.tag())));
  command = send(make_control(OP_BUNDLE_COMMIT));
  wait_commands();
  foreach (commands[i]) expect_status(commands[i], STATUS_BAD_STATE, "ACL layout in a bundle");
  expect_status(command, STATUS_OK, "commit after refused layout commands");

  // rules with equal priorities, so rule id and mask index decide
  void'(send(make_control(OP_BUNDLE_OPEN)));
  for (int i = 0; i < 160; i++) begin
    int t = i % 3 == 0 ? 5 : 1;
    dmt_rule rule;
    do rule = random_acl_rule(t, i % 4); while (used.exists($sformatf("%0d%s", t, rule.id())));
    used[$sformatf("%0d%s", t, rule.id())] = 1'b1;
    void'(send(make_acl_add(rule, 1'b1)));
  end
  command = send(make_control(OP_BUNDLE_COMMIT));
  wait_commands();
  expect_status(command, STATUS_OK, "ACL rules");
  // nested rules: one key matched under every mask, ties broken by rule id, then mask index
  begin
    dmt_rule groups[$];
    void'(send(make_control(OP_BUNDLE_OPEN)));
    for (int g = 0; g < 12; g++) begin
      int t = g % 2 == 0 ? 1 : 5;
      dmt_rule base = random_acl_rule(t, 3);
      for (int m = 0; m < 4; m++) begin
        dmt_rule rule = base.copy();
        rule.mask_index = m;
        rule.key = key_t'(base.key[ACL_KEY_W-1:0] & masks[m]);
        rule.action_ptr = action_ptr_t'($urandom_range(1, 'hfffff));
        case (g % 6)
          0: rule.priority_value = 50;
          1: rule.priority_value = 50 + m;
          2: rule.priority_value = 80 - m;
          3: rule.priority_value = m == 2 ? 90 : 40;
          default: rule.priority_value = 60;
        endcase
        rule.rule_id = g % 6 == 4 ? 7 : (g % 6 == 5 ? 20 - m : 9);
        void'(send(make_acl_add(rule, 1'b1)));
      end
      groups.push_back(base);
    end
    command = send(make_control(OP_BUNDLE_COMMIT));
    wait_commands();
    expect_status(command, STATUS_OK, "nested ACL rules");
    foreach (groups[g]) begin
      hv_t hv = hv_for(0, dmt_layout::random_key(0));
      hv = dmt_layout::place_masked(groups[g].table_index, groups[g].key, masks[3], hv);
      for (int i = 0; i < 4; i++) present(hv);
    end
    cycles(400);
  end
  parser.hit_percent = '{30, 70, 20, 0, 30, 70};
  parser.start(1'b0);
  cycles(3000);

  // busy layout
  quiesce();
  commands.delete();
  commands.push_back(send(dmt_command::acl_mask(1, 0, '1, host.tag())));
  commands.push_back(send(dmt_command::acl_owner(1, 0, 3, 1'b0, host.tag())));
  commands.push_back(send(dmt_command::key_select(5, 4, 1, '{7'd3}, host.tag())));
  wait_commands();
  foreach (commands[i]) expect_status(commands[i], STATUS_BUSY, "layout change of a table in use");
  command = send(dmt_command::acl_owner(1, 14, 3, 1'b0, host.tag()));
  wait_commands();
  expect_status(command, STATUS_OK, "owner of an unowned memory");
  check_all_registers();

  // random bundles of ACL and exact-match operations under traffic
  parser.start(1'b1);
  for (int b = 0; b < bundles; b++) begin
    acl_bundle($urandom_range(1, 60), b % 7 == 3, b % 5 == 2);
    wait_commands();
    if (b % 10 == 9) begin
      quiesce();
      check_all_registers();
      parser.start(b % 2 == 0);
    end
  end
  quiesce();
  check_all_registers();
endtask

// a mask of whole key bytes first to last
function logic [ACL_KEY_W-1:0] dmt_test::byte_mask(int first, int last);
  logic [ACL_KEY_W-1:0] mask = '0;
  for (int j = first; j <= last; j++) mask[8*j+:8] = 8'hff;
  return mask;
endfunction

// masks and memories of one ACL table, every memory given in order of the counts
task dmt_test::acl_layout_setup(int t, logic [ACL_KEY_W-1:0] masks[8], int memories[8]);
  dmt_command commands[$];
  int memory = 0;
  foreach (masks[m]) commands.push_back(send(dmt_command::acl_mask(t, m, masks[m], host.tag())));
  foreach (memories[m]) begin
    for (int k = 0; k < memories[m]; k++) begin
      commands.push_back(send(dmt_command::acl_owner(t, memory, m, 1'b0, host.tag())));
      memory++;
    end
  end
  wait_commands();
  foreach (commands[i]) expect_status(commands[i], STATUS_OK, "ACL layout");
endtask

// a rule with a random priority and rule id, many of them tied
function dmt_rule dmt_test::tied_acl_rule(int t, int mask_index, key_t base);
  dmt_rule rule = random_acl_rule(t, mask_index);
  logic [ACL_KEY_W-1:0] mask = model.acl_mask[t==1?0 : 1][mask_index];
  int roll = $urandom_range(0, 9);
  rule.key = key_t'(base[ACL_KEY_W-1:0] & mask);
  rule.priority_value = roll < 4 ? 1000 : (roll < 6 ? 2000 + mask_index : $urandom_range(0, 65535));
  rule.rule_id = $urandom_range(0, 2) == 0 ? $urandom_range(0, 4095) : 40 + $urandom_range(0, 2);
  return rule;
endfunction

// random ACL rules in families that one packet matches under several masks, in bundles with
// exact-match operations, under traffic
task dmt_test::test_acl_mix();
  logic [ACL_KEY_W-1:0] masks[8];
  int memories[8] = '{2, 2, 2, 2, 2, 2, 2, 2};
  key_t bases[2][$];
  int bundles = 24;
  void'($value$plusargs("bundles=%d", bundles));
  start();
  if (!model.acl_built) begin
    dmt_report::error("the model takes the ACL engines as not built (MODEL_ACL_ENGINES)");
    return;
  end
  policies_goto_next();

  // nested masks over the same bytes, a short one, one apart and one with the metadata bytes
  masks[0] = byte_mask(2, 5);
  masks[1] = byte_mask(2, 9);
  masks[2] = byte_mask(2, 13);
  masks[3] = byte_mask(2, 21);
  masks[4] = byte_mask(2, 39);
  masks[5] = byte_mask(2, 3);
  masks[6] = byte_mask(30, 39);
  masks[7] = byte_mask(0, 5);
  acl_layout_setup(1, masks, memories);
  acl_layout_setup(5, masks, memories);
  parser.hit_percent = '{40, 80, 30, 0, 30, 80};
  parser.start(1'b0);

  for (int b = 0; b < bundles; b++) begin
    int operations = b < 3 ? 200 : $urandom_range(1, 80);
    bit abort_bundle = b % 7 == 5;
    bit inject_failure = b % 6 == 4;
    int fail_at = inject_failure ? $urandom_range(0, operations - 1) : -1;
    bit touched[string];
    dmt_rule added[$];
    parser.start(b % 3 == 0);
    void'(send(make_control(OP_BUNDLE_OPEN)));
    for (int i = 0; i < operations; i++) begin
      int t = $urandom_range(0, 1) == 0 ? 1 : 5;
      int a = t == 1 ? 0 : 1;
      int roll = $urandom_range(0, 99);
      dmt_rule rule = model.store[t].random_rule();
      if (i == fail_at) begin
        if (rule != null && roll < 50 && !touched.exists(rule.id()))
          void'(send(make_acl_add(rule, 1'b1)));
        else void'(send(dmt_command::acl_delete(random_acl_rule(t, roll % 8), host.tag())));
      end else if (roll < 50 || rule == null) begin
        // a family: one base key under two to five masks
        key_t base = bases[a].size() > 0 && roll < 25 ? bases[a][$urandom_range(
            0, bases[a].size()-1
        )] : key_t'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(),
                     $urandom(), $urandom(), $urandom(), $urandom()});
        int count = $urandom_range(2, 5);
        bases[a].push_back(base);
        for (int k = 0; k < count; k++) begin
          dmt_rule member = tied_acl_rule(t, $urandom_range(0, 7), base);
          if (model.present_in_new(t, member.id()) || touched.exists(member.id())) continue;
          touched[member.id()] = 1'b1;
          added.push_back(member);
          void'(send(make_acl_add(member, 1'b1)));
          i++;
        end
      end else if (roll < 70 && !touched.exists(rule.id())) begin
        touched[rule.id()] = 1'b1;
        void'(send(dmt_command::acl_delete(rule, host.tag())));
      end else if (roll < 78 && !touched.exists(rule.id())) begin
        // delete and re-add with a new priority and action
        dmt_rule again = tied_acl_rule(t, rule.mask_index, rule.key);
        touched[rule.id()] = 1'b1;
        void'(send(dmt_command::acl_delete(rule, host.tag())));
        void'(send(make_acl_add(again, 1'b1)));
      end else if (roll < 83 && added.size() > 0) begin
        void'(send(dmt_command::acl_delete(added.pop_back(), host.tag())));
      end else if (roll < 95) begin
        int e = roll % 3 == 0 ? 0 : (roll % 3 == 1 ? 2 : 4);
        dmt_rule entry = model.store[e].random_rule();
        if (entry != null && roll % 2 == 0 && !touched.exists(entry.id())) begin
          touched[entry.id()] = 1'b1;
          void'(send(make_delete(e, entry.key)));
        end else void'(send(make_add(random_rule(e, dmt_layout::random_key(e)))));
      end else void'(send(random_policy($urandom_range(0, 5))));
    end
    void'(send(make_control(abort_bundle ? OP_BUNDLE_ABORT : OP_BUNDLE_COMMIT)));
    wait_commands();

    // packets built from family bases, which match several masks at once
    for (int k = 0; k < 40; k++) begin
      int t = k % 2 == 0 ? 1 : 5;
      int a = t == 1 ? 0 : 1;
      if (bases[a].size() == 0) continue;
      present(dmt_layout::place_masked(
              t,
              bases[a][$urandom_range(
                  0, bases[a].size()-1
              )],
              masks[4] | masks[6] | masks[7],
              hv_for(
                  0, dmt_layout::random_key(0))
              ));
    end
    if (b % 8 == 7) begin
      quiesce();
      check_all_registers();
    end
  end
  $display("MEASURE acl_mix rules=%0d,%0d stash_used=%0d,%0d", model.store[1].count(),
           model.store[5].count(), model.acl_stash_used[0], model.acl_stash_used[1]);
  if (model.acl_multiple_matches == 0 || model.acl_rule_id_ties == 0)
    dmt_report::error("no packet matched several ACL rules with tied priorities and rule ids");
  quiesce();
  check_all_registers();
endtask

// 4,096 rules in table 1, with the memories in proportion to the rules of each mask: 3,000
// under one mask (12 memories), or with +layout=spread 1,296 and seven masks of 400 rules, two
// memories each
task dmt_test::test_acl_capacity();
  logic [ACL_KEY_W-1:0] masks[8];
  int memories[8] = '{12, 2, 2, 0, 0, 0, 0, 0};
  int counts[8] = '{3000, 548, 548, 0, 0, 0, 0, 0};
  int placed[8] = '{0, 0, 0, 0, 0, 0, 0, 0};
  int failed = 0;
  int order[$];
  string layout = "";
  logic [31:0] data;
  logic [1:0] response;
  longint accepted;
  void'($value$plusargs("layout=%s", layout));
  start();
  if (!model.acl_built) begin
    dmt_report::error("the model takes the ACL engines as not built (MODEL_ACL_ENGINES)");
    return;
  end
  policies_goto_next();
  foreach (masks[m]) masks[m] = '0;
  if (layout == "spread") begin
    memories = '{2, 2, 2, 2, 2, 2, 2, 2};
    counts = '{1296, 400, 400, 400, 400, 400, 400, 400};
    masks[0] = byte_mask(2, 14);
    for (int m = 1; m < 8; m++) masks[m] = byte_mask(4 * m - 2, 4 * m + 1);
  end else begin
    masks[0] = byte_mask(2, 14);
    masks[1] = byte_mask(2, 5);
    masks[2] = byte_mask(6, 9);
  end
  acl_layout_setup(1, masks, memories);
  foreach (counts[m]) begin
    if (counts[m] > 0 && counts[m] > 4 * int'(ACL_BUCKETS * ACL_WAYS) * memories[m] / 5)
      dmt_report::error($sformatf("mask %0d: %0d rules in %0d memories is above 80%% of the slots",
                                  m, counts[m], memories[m]));
    for (int i = 0; i < counts[m]; i++) order.push_back(m);
  end
  order.shuffle();
  host.gap_percent   = 0;
  parser.hit_percent = '{20, 90, 20, 0, 20, 0};
  parser.start(1'b1);
  for (int first = 0; first < order.size(); first += int'(LOG_DEPTH)) begin
    dmt_command adds[$];
    int masks_of[$];
    dmt_command closing;
    void'(send(make_control(OP_BUNDLE_OPEN), 1'b1));
    for (int i = first; i < first + int'(LOG_DEPTH) && i < order.size(); i++) begin
      dmt_rule rule;
      do begin
        rule = random_acl_rule(1, order[i]);
        rule.priority_value = $urandom_range(0, 65535);
        rule.rule_id = $urandom_range(0, 4095);
      end while (model.present_in_new(
          1, rule.id()
      ));
      adds.push_back(send(make_acl_add(rule, 1'b1), 1'b1));
      masks_of.push_back(order[i]);
    end
    closing = send(make_control(OP_BUNDLE_COMMIT), 1'b1);
    wait_commands();
    foreach (adds[i]) begin
      if (adds[i].status() == STATUS_OK) placed[masks_of[i]]++;
      else begin
        failed++;
        $display("MEASURE acl_capacity failed_add=%0d mask=%0d status=%s", first + i, masks_of[i],
                 status_name(adds[i].status()));
      end
    end
    expect_status(closing, STATUS_OK, "bundle of ACL adds");
    if (failed > 0) break;
  end
  quiesce();
  read_register(16'h214, data, response, accepted);
  $display(
      "MEASURE acl_capacity layout=%s placed=%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d failed=%0d rules=%0d stash_used=%0d model_stash=%0d placement_predicted=%0d",
      layout == "" ? "proportional" : layout, placed[0], placed[1], placed[2], placed[3],
      placed[4], placed[5], placed[6], placed[7], failed, model.store[1].count(), data[4:0],
      model.acl_stash_used[0], model.acl_exact[0]);
  begin
    int fullest = 0;
    int buckets_full = 0;
    for (int m = 0; m < int'(ACL_MEMORIES); m++)
    for (int b = 0; b < int'(ACL_BUCKETS); b++) begin
      if (model.acl_used[0][m][b] > fullest) fullest = model.acl_used[0][m][b];
      if (model.acl_used[0][m][b] == int'(ACL_WAYS)) buckets_full++;
    end
    $display("MEASURE acl_capacity model_full_buckets=%0d", buckets_full);
  end
  if (failed > 0 || model.store[1].count() != 4096)
    dmt_report::error($sformatf("%0d of 4096 ACL rules placed", model.store[1].count()));
  if (!model.acl_exact[0])
    dmt_report::error("ACL placement is no longer predicted, with no add taken back in a bundle");

  // lookups of every mask against the model
  for (int i = 0; i < 400; i++) begin
    dmt_rule rule = model.store[1].random_rule();
    present(dmt_layout::place_masked(1, rule.key, masks[rule.mask_index], hv_for(
            0, dmt_layout::random_key(0))));
  end
  cycles(2000);
  check_all_registers();
endtask

// mask and owner changes: refused in a bundle, busy while a rule is held, accepted when empty
task dmt_test::test_acl_layout();
  logic [ACL_KEY_W-1:0] masks[8];
  int memories[8] = '{2, 2, 0, 0, 0, 0, 0, 0};
  dmt_command command;
  dmt_command commands[$];
  dmt_rule rules[$];
  start();
  if (!model.acl_built) begin
    dmt_report::error("the model takes the ACL engines as not built (MODEL_ACL_ENGINES)");
    return;
  end
  policies_goto_next();
  parser.hit_percent = '{20, 80, 20, 0, 20, 80};
  parser.start(1'b0);
  foreach (masks[m]) masks[m] = byte_mask(2 + m, 9 + m);
  for (int round = 0; round < 2; round++) begin
    int t = round == 0 ? 1 : 5;
    rules.delete();
    acl_layout_setup(t, masks, memories);

    // inside an open bundle: BAD_STATE, and the bundle goes on
    commands.delete();
    void'(send(make_control(OP_BUNDLE_OPEN)));
    commands.push_back(send(dmt_command::acl_mask(t, 0, '1, host.tag())));
    commands.push_back(send(dmt_command::acl_owner(t, 0, 1, 1'b0, host.tag())));
    commands.push_back(send(dmt_command::acl_owner(t, 9, 2, 1'b0, host.tag())));
    commands.push_back(send(dmt_command::acl_mask(t, 6, '1, host.tag())));
    for (int i = 0; i < 6; i++) begin
      rules.push_back(random_acl_rule(t, i % 3));
      void'(send(make_acl_add(rules[i], 1'b1)));
    end
    commands.push_back(send(dmt_command::acl_owner(t, 2, 0, 1'b1, host.tag())));
    command = send(make_control(OP_BUNDLE_COMMIT));
    wait_commands();
    foreach (commands[i]) expect_status(commands[i], STATUS_BAD_STATE, "ACL layout in a bundle");
    expect_status(command, STATUS_OK, "commit after refused layout commands");

    // mask 0 and 1 own memories and hold rules, mask 2 holds its rules in the stash
    commands.delete();
    commands.push_back(send(dmt_command::acl_mask(t, 0, '1, host.tag())));
    commands.push_back(send(dmt_command::acl_mask(t, 2, '1, host.tag())));
    commands.push_back(send(dmt_command::acl_owner(t, 0, 3, 1'b0, host.tag())));
    commands.push_back(send(dmt_command::acl_owner(t, 1, 0, 1'b1, host.tag())));
    commands.push_back(send(dmt_command::acl_owner(t, 3, 0, 1'b0, host.tag())));
    wait_commands();
    foreach (commands[i]) expect_status(commands[i], STATUS_BUSY, "layout change of a mask in use");
    quiesce();
    check_all_registers();
    parser.start(1'b0);

    // a memory nobody owns can be given to a mask that holds rules
    command = send(dmt_command::acl_owner(t, 7, 1, 1'b0, host.tag()));
    wait_commands();
    expect_status(command, STATUS_OK, "owner of an unowned memory");

    // the rules of mask 0 deleted, then layout commands right behind the commit
    commands.delete();
    void'(send(make_control(OP_BUNDLE_OPEN)));
    foreach (rules[i])
    if (rules[i].mask_index == 0) void'(send(dmt_command::acl_delete(rules[i], host.tag())));
    void'(send(make_control(OP_BUNDLE_COMMIT)));
    commands.push_back(send(dmt_command::acl_mask(t, 0, byte_mask(20, 39), host.tag())));
    commands.push_back(send(dmt_command::acl_owner(t, 0, 2, 1'b0, host.tag())));
    commands.push_back(send(dmt_command::acl_owner(t, 1, 0, 1'b1, host.tag())));
    wait_commands();
    foreach (commands[i])
    expect_status(commands[i], STATUS_OK, "layout change after the mask emptied");

    // rules of a mask added and aborted leave it empty
    commands.delete();
    void'(send(make_control(OP_BUNDLE_OPEN)));
    for (int i = 0; i < 5; i++) void'(send(make_acl_add(random_acl_rule(t, 5), 1'b1)));
    void'(send(make_control(OP_BUNDLE_ABORT)));
    commands.push_back(send(dmt_command::acl_mask(t, 5, byte_mask(0, 1), host.tag())));
    wait_commands();
    foreach (commands[i]) expect_status(commands[i], STATUS_OK, "layout change after an abort");

    // rules under the new layout, then everything removed and the masks cleared
    void'(send(make_control(OP_BUNDLE_OPEN)));
    for (int i = 0; i < 20; i++) void'(send(make_acl_add(random_acl_rule(t, i % 3), 1'b1)));
    void'(send(make_control(OP_BUNDLE_COMMIT)));
    wait_commands();
    cycles(1500);
    quiesce();
    check_all_registers();
    parser.start(1'b1);
    commands.delete();
    void'(send(make_control(OP_BUNDLE_OPEN)));
    foreach (model.store[t].committed[id])
    void'(send(dmt_command::acl_delete(model.store[t].committed[id], host.tag())));
    void'(send(make_control(OP_BUNDLE_COMMIT)));
    for (int m = 0; m < 8; m++)
    commands.push_back(send(dmt_command::acl_mask(t, m, '0, host.tag())));
    for (int k = 0; k < 16; k++)
    commands.push_back(send(dmt_command::acl_owner(t, k, 0, 1'b1, host.tag())));
    wait_commands();
    foreach (commands[i])
    expect_status(commands[i], STATUS_OK, "layout cleared after every rule went");
    quiesce();
    check_all_registers();
  end
endtask

// a rule under a mask value that the model takes only when its ACL_MASK completes
function dmt_rule dmt_test::acl_rule_under(int t, int mask_index, logic [ACL_KEY_W-1:0] mask);
  dmt_rule rule = random_acl_rule(t, mask_index);
  for (int w = 0; w < int'(ACL_KEY_W) / 32; w++) rule.key[32*w+:32] = $urandom();
  rule.key = key_t'(rule.key[ACL_KEY_W-1:0] & mask);
  return rule;
endfunction

// adds under one mask value, back to back, with noise in the key bits the mask clears
function void dmt_test::send_acl_adds(int t, int mask_index, logic [ACL_KEY_W-1:0] mask,
                                      int count, inout dmt_rule rules[$],
                                      inout dmt_command adds[$]);
  for (int i = 0; i < count; i++) begin
    dmt_rule rule = acl_rule_under(t, mask_index, mask);
    dmt_rule sent = rule.copy();
    for (int w = 0; w < int'(ACL_KEY_W) / 32; w++) sent.key[32*w+:32] = $urandom();
    sent.key = key_t'((sent.key[ACL_KEY_W-1:0] & ~mask) | rule.key[ACL_KEY_W-1:0]);
    rules.push_back(rule);
    adds.push_back(send(dmt_command::acl_add(sent, host.tag()), 1'b1));
  end
endfunction

// one packet aimed at each rule, which the model must show hitting that rule
task dmt_test::present_acl_hits(int t, dmt_rule rules[$], logic [ACL_KEY_W-1:0] masks[8],
                                string what);
  foreach (rules[i]) begin
    hv_t hv = dmt_layout::place_masked(t, rules[i].key, masks[rules[i].mask_index], hv_for(
                                       0, dmt_layout::random_key(0)));
    expect_lookup(hv, t, 1'b1, rules[i].action_ptr, what);
    present(hv);
  end
  cycles(2 * rules.size() + 200);
endtask

// four to eight whole key bytes
function logic [ACL_KEY_W-1:0] dmt_test::random_byte_mask();
  int first = $urandom_range(0, 35);
  int last = first + $urandom_range(3, 7);
  return byte_mask(first, last > 39 ? 39 : last);
endfunction

// ACL_MASK, ACL_OWNER and the bundles that use them with no idle beat between commands and
// the completion stream always ready, on both ACL tables and on random memories and masks
task dmt_test::test_layout_back_to_back();
  int rounds = 4;
  void'($value$plusargs("rounds=%d", rounds));
  start();
  if (!model.acl_built) begin
    dmt_report::error("the model takes the ACL engines as not built (MODEL_ACL_ENGINES)");
    return;
  end
  host.gap_percent = 0;
  parser.hit_percent = '{20, 60, 20, 0, 20, 60};
  parser.start(1'b0);

  for (int round = 0; round < 2 * rounds; round++) begin
    int t = round % 2 == 0 ? 1 : 5;
    int memories[16];
    int mask_order[8];
    int with_rules;
    int spare;
    int fresh;
    int other;
    int target;
    bit behind_commit = $urandom_range(0, 1);
    logic [ACL_KEY_W-1:0] masks[8];
    logic [ACL_KEY_W-1:0] old_mask;
    dmt_command first;
    dmt_command second;
    dmt_command layout[$];
    dmt_command adds[$];
    dmt_command commits[$];
    dmt_rule step_rules[$];

    foreach (memories[k]) memories[k] = k;
    foreach (mask_order[m]) mask_order[m] = m;
    memories.shuffle();
    mask_order.shuffle();
    with_rules = mask_order[0];
    spare = mask_order[1];
    fresh = mask_order[2];
    other = mask_order[3];
    foreach (masks[m]) masks[m] = '0;
    $display("round %0d: table %0d memories %0d,%0d,%0d,%0d masks %0d,%0d,%0d,%0d%s", round, t,
             memories[0], memories[1], memories[2], memories[3], with_rules, spare, fresh, other,
             behind_commit ? ", owner change behind the first commit" : "");

    // four masks set, and a memory owned by the spare mask
    for (int i = 0; i < 4; i++) begin
      masks[mask_order[i]] = random_byte_mask();
      layout.push_back(send(dmt_command::acl_mask(t, mask_order[i], masks[mask_order[i]],
                                                  host.tag())));
    end
    layout.push_back(send(dmt_command::acl_owner(t, memories[1], spare, 1'b0, host.tag())));
    wait_commands();
    foreach (layout[i]) expect_status(layout[i], STATUS_OK, "ACL layout of the round");

    // a new mask value and a first memory, then adds at once
    layout.delete();
    old_mask = masks[with_rules];
    do masks[with_rules] = random_byte_mask(); while (masks[with_rules] == old_mask);
    layout.push_back(send(dmt_command::acl_mask(t, with_rules, masks[with_rules], host.tag()),
                          1'b1));
    layout.push_back(send(dmt_command::acl_owner(t, memories[0], with_rules, 1'b0, host.tag()),
                          1'b1));
    void'(send(make_control(OP_BUNDLE_OPEN), 1'b1));
    send_acl_adds(t, with_rules, masks[with_rules], $urandom_range(20, 40), step_rules, adds);
    commits.push_back(send(make_control(OP_BUNDLE_COMMIT), 1'b1));

    // an owner change, then adds under the new owner and under the mask that lost the memory
    if (!behind_commit) wait_commands();
    target = $urandom_range(0, 1) == 0 ? with_rules : fresh;
    layout.push_back(send(dmt_command::acl_owner(t, memories[1], target, 1'b0, host.tag()), 1'b1));
    void'(send(make_control(OP_BUNDLE_OPEN), 1'b1));
    send_acl_adds(t, target, masks[target], target == fresh ? $urandom_range(20, 40) :
                  $urandom_range(5, 15), step_rules, adds);
    send_acl_adds(t, spare, masks[spare], $urandom_range(1, 3), step_rules, adds);
    commits.push_back(send(make_control(OP_BUNDLE_COMMIT), 1'b1));
    wait_commands();
    foreach (layout[i]) expect_status(layout[i], STATUS_OK, "layout command right before adds");

    // given to a mask with rules, the memory is busy for the second owner command
    first = send(dmt_command::acl_owner(t, memories[2], with_rules, 1'b0, host.tag()), 1'b1);
    second = send(dmt_command::acl_owner(t, memories[2], other, $urandom_range(0, 1), host.tag()),
                  1'b1);
    void'(send(make_control(OP_BUNDLE_OPEN), 1'b1));
    send_acl_adds(t, with_rules, masks[with_rules], $urandom_range(5, 15), step_rules, adds);
    commits.push_back(send(make_control(OP_BUNDLE_COMMIT), 1'b1));
    wait_commands();
    expect_status(first, STATUS_OK, "owner of an unowned memory");
    expect_status(second, STATUS_BUSY, "second owner command after the memory went to rules");

    // given to an empty mask, the memory can move again at once
    first = send(dmt_command::acl_owner(t, memories[3], other, 1'b0, host.tag()), 1'b1);
    second = send(dmt_command::acl_owner(t, memories[3], fresh, 1'b0, host.tag()), 1'b1);
    void'(send(make_control(OP_BUNDLE_OPEN), 1'b1));
    send_acl_adds(t, fresh, masks[fresh], $urandom_range(20, 30), step_rules, adds);
    commits.push_back(send(make_control(OP_BUNDLE_COMMIT), 1'b1));
    wait_commands();
    expect_status(first, STATUS_OK, "owner of an unowned memory");
    expect_status(second, STATUS_OK,
                  "second owner command after the memory went to an empty mask");

    // a memory whose mask holds rules stays busy for both
    first = send(dmt_command::acl_owner(t, memories[0], other, 1'b0, host.tag()), 1'b1);
    second = send(dmt_command::acl_owner(t, memories[0], 0, 1'b1, host.tag()), 1'b1);
    wait_commands();
    expect_status(first, STATUS_BUSY, "owner change of a memory whose mask holds rules");
    expect_status(second, STATUS_BUSY, "second owner change of a memory whose mask holds rules");
    foreach (adds[i]) expect_status(adds[i], STATUS_OK, "add right behind layout commands");
    foreach (commits[i])
    expect_status(commits[i], STATUS_OK, "commit of adds behind layout commands");

    // packets at every rule, then the registers
    present_acl_hits(t, step_rules, masks, "rule added right behind layout commands");
    quiesce();
    check_all_registers();
    parser.start(1'b0);

    // every rule deleted, and the layout cleared right behind the commit
    layout.delete();
    commits.delete();
    void'(send(make_control(OP_BUNDLE_OPEN), 1'b1));
    foreach (model.store[t].committed[id])
    void'(send(dmt_command::acl_delete(model.store[t].committed[id], host.tag()), 1'b1));
    commits.push_back(send(make_control(OP_BUNDLE_COMMIT), 1'b1));
    for (int m = 0; m < 8; m++)
    layout.push_back(send(dmt_command::acl_mask(t, m, '0, host.tag()), 1'b1));
    for (int k = 0; k < 16; k++)
    layout.push_back(send(dmt_command::acl_owner(t, k, 0, 1'b1, host.tag()), 1'b1));
    wait_commands();
    expect_status(commits[0], STATUS_OK, "commit of the deletes");
    foreach (layout[i]) expect_status(layout[i], STATUS_OK, "layout cleared after every rule went");
    quiesce();
    check_all_registers();
    parser.start(1'b0);
  end
  $display("MEASURE layout_back_to_back rounds=%0d command_stall_cycles=%0d placement_predicted=%0d,%0d",
           2 * rounds, host.stall_cycles, model.acl_exact[0], model.acl_exact[1]);
  if (!model.acl_exact[0] || !model.acl_exact[1])
    dmt_report::error("ACL placement is no longer predicted, with no add taken back in a bundle");
endtask
