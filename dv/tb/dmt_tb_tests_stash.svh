// ACL rules of one mask that share their candidate bucket in every memory the mask owns. The
// bucket hash is affine in the masked key bits, so base ^ d shares them for every d in the
// kernel of the bucket bits over the mask.
function void dmt_test::acl_mates(int t, int mask_index, key_t base, int count,
                                  output key_t mates[$]);
  int a = t == 1 ? 0 : 1;
  logic [ACL_KEY_W-1:0] mask = model.acl_mask[a][mask_index];
  int memories[$];
  key_t zero = '0;
  logic [31:0] origin;
  logic [31:0] basis[32];
  key_t basis_combo[32];
  bit basis_set[32];
  key_t kernel[$];
  bit seen[string];
  key_t start = key_t'(base[ACL_KEY_W-1:0] & mask);
  mates.delete();

  for (int m = 0; m < int'(ACL_MEMORIES); m++)
    if (model.acl_owner[a][m] == mask_index && memories.size() < 4) memories.push_back(m);
  if (memories.size() == 0) begin
    dmt_report::error($sformatf("acl_mates: mask %0d of table %0d owns no memory", mask_index, t));
    return;
  end
  origin = '0;
  foreach (memories[i]) origin[8*i+:8] = 8'(acl_bucket_of(zero, memories[i]));
  foreach (basis_set[b]) basis_set[b] = 1'b0;

  // elimination over the mask bits, keeping the combinations that reduce to zero
  for (int i = 0; i < int'(ACL_KEY_W); i++) begin
    key_t combo = '0;
    logic [31:0] value = '0;
    bit inserted = 1'b0;
    if (!mask[i]) continue;
    combo[i] = 1'b1;
    foreach (memories[k]) value[8*k+:8] = 8'(acl_bucket_of(combo, memories[k]));
    value ^= origin;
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

  seen[$sformatf("%h", start)] = 1'b1;
  mates.push_back(start);
  while (mates.size() < count) begin
    key_t mate = start;
    foreach (kernel[k]) if ($urandom_range(0, 1) == 1) mate ^= kernel[k];
    if (seen.exists($sformatf("%h", mate))) continue;
    seen[$sformatf("%h", mate)] = 1'b1;
    mates.push_back(mate);
  end
  foreach (mates[i])
  foreach (memories[k])
  if (acl_bucket_of(mates[i], memories[k]) != acl_bucket_of(start, memories[k]))
    dmt_report::error($sformatf("acl_mates: key %h has bucket %0d in memory %0d, wanted %0d",
                                mates[i], acl_bucket_of(mates[i], memories[k]), memories[k],
                                acl_bucket_of(start, memories[k])));
endfunction

// keys of the watched rules, one every two to six cycles, until watching is cleared
task dmt_test::watch_start();
  watching = 1'b1;
  fork
    while (watching) begin
      dmt_rule rule = watched[$urandom_range(0, watched.size()-1)];
      present(dmt_layout::place_masked(rule.table_index, rule.key, watched_masks[rule.mask_index],
                                       hv_for(0, dmt_layout::random_key(0))));
      cycles($urandom_range(2, 6));
    end
  join_none
endtask

// the loop stopped, the block quiet and every register compared, then the keys again
task dmt_test::watch_settle();
  watching = 1'b0;
  cycles(8);
  quiesce();
  check_all_registers();
  parser.start(1'b0);
  watch_start();
endtask

// Rules of mask 0 (memories 0 and 1) and mask 1 (memory 2) of table 1 that share one bucket
// in each of their memories, so that the buckets and then the shared stash fill. The add that
// finds no way and no stash slot must fail with TABLE_FULL and leave nothing of its bundle
// visible, and a delete of a stash rule must make room for the next add.
task dmt_test::test_acl_stash_full();
  logic [ACL_KEY_W-1:0] masks[8];
  int memories[8] = '{2, 1, 0, 0, 0, 0, 0, 0};
  int slots[2];
  key_t keys[$];
  dmt_rule pair_rules[$];
  dmt_rule single_rules[$];
  dmt_rule other_rules[$];
  dmt_rule deleted_rule;
  dmt_rule seed_rule;
  dmt_command commands[$];
  dmt_command later[$];
  dmt_command failing;
  dmt_command closing;
  logic [31:0] data;
  logic [1:0] response;
  longint accepted;
  int stash_before;
  int predicted_index;
  int pair_next;
  int single_next;
  start();
  if (!model.acl_built) begin
    dmt_report::error("the model takes the ACL engines as not built (MODEL_ACL_ENGINES)");
    return;
  end
  policies_goto_next();
  host.gap_percent = 0;

  // layout, and the rules of each crowded bucket
  foreach (masks[m]) masks[m] = '0;
  masks[0] = byte_mask(2, 9);
  masks[1] = byte_mask(10, 17);
  acl_layout_setup(1, masks, memories);
  slots[0] = 2 * int'(ACL_WAYS);
  slots[1] = int'(ACL_WAYS);
  seed_rule = random_acl_rule(1, 0);
  acl_mates(1, 0, seed_rule.key, slots[0] + int'(ACL_STASH) + 4, keys);
  foreach (keys[i]) begin
    dmt_rule rule = random_acl_rule(1, 0);
    rule.key = keys[i];
    rule.rule_id = i;
    pair_rules.push_back(rule);
  end
  seed_rule = random_acl_rule(1, 1);
  acl_mates(1, 1, seed_rule.key, slots[1] + int'(ACL_STASH) + 4, keys);
  foreach (keys[i]) begin
    dmt_rule rule = random_acl_rule(1, 1);
    rule.key = keys[i];
    rule.rule_id = 100 + i;
    single_rules.push_back(rule);
  end
  while (other_rules.size() < 6) begin
    int mask_index = other_rules.size() % 2;
    dmt_rule rule = random_acl_rule(1, mask_index);
    dmt_rule crowd = mask_index == 0 ? pair_rules[0] : single_rules[0];
    bit clash = 1'b0;
    for (int m = 0; m < 3; m++)
      if (model.acl_owner[0][m] == mask_index &&
          acl_bucket_of(rule.key, m) == acl_bucket_of(crowd.key, m))
        clash = 1'b1;
    if (!clash) other_rules.push_back(rule);
  end
  $display("MEASURE acl_stash_full buckets mask0=%0d/%0d mask1=%0d", acl_bucket_of(
           pair_rules[0].key, 0), acl_bucket_of(pair_rules[0].key, 1), acl_bucket_of(
           single_rules[0].key, 2));

  // keys of every rule throughout, checked by the scoreboard against the committed set
  foreach (pair_rules[i]) watched.push_back(pair_rules[i]);
  foreach (single_rules[i]) watched.push_back(single_rules[i]);
  foreach (other_rules[i]) watched.push_back(other_rules[i]);
  parser.hit_percent = '{10, 60, 10, 0, 10, 0};
  parser.start(1'b0);
  watched_masks = masks;
  watch_start();

  // committed: both buckets of mask 0 and the bucket of mask 1 full, six rules in the stash
  void'(send(make_control(OP_BUNDLE_OPEN), 1'b1));
  for (int i = 0; i < 3; i++) commands.push_back(send(make_acl_add(other_rules[i], 1'b1), 1'b1));
  for (int i = 0; i < slots[0] + 3; i++)
    commands.push_back(send(make_acl_add(pair_rules[i], 1'b1), 1'b1));
  for (int i = 0; i < slots[1] + 3; i++)
    commands.push_back(send(make_acl_add(single_rules[i], 1'b1), 1'b1));
  closing = send(make_control(OP_BUNDLE_COMMIT), 1'b1);
  wait_commands();
  foreach (commands[i]) expect_status(commands[i], STATUS_OK, "rules of the crowded buckets");
  expect_status(closing, STATUS_OK, "commit of the crowded buckets");
  pair_next = slots[0] + 3;
  single_next = slots[1] + 3;
  watch_settle();
  stash_before = model.acl_stash_used[0];
  if (stash_before != 6)
    dmt_report::error($sformatf("the model places %0d rules in the stash, 6 intended",
                                stash_before));

  // A bundle that adds one rule elsewhere and deletes a committed stash rule, whose slot stays
  // held until the sweep, then adds crowded rules one at a time until the model finds no room.
  commands.delete();
  void'(send(make_control(OP_BUNDLE_OPEN), 1'b1));
  commands.push_back(send(make_acl_add(other_rules[3], 1'b1), 1'b1));
  deleted_rule = null;
  foreach (model.store[1].committed[id])
  if (model.store[1].committed[id].acl_memory == -1 && deleted_rule == null)
    deleted_rule = model.store[1].committed[id];
  commands.push_back(send(dmt_command::acl_delete(deleted_rule, host.tag()), 1'b1));
  wait_commands();
  predicted_index = int'(ACL_STASH) - stash_before;
  for (int i = 0; i < 2 * int'(ACL_STASH); i++) begin
    dmt_rule rule = i % 2 == 0 ? pair_rules[pair_next] : single_rules[single_next];
    if (i % 2 == 0) pair_next++;
    else single_next++;
    if (model.acl_add_fits(1, rule) != 1) begin
      $display("MEASURE acl_stash_full failing_add=%0d predicted=%0d fits=%0d mask=%0d", i,
               predicted_index, model.acl_add_fits(1, rule), rule.mask_index);
      if (i != predicted_index || model.acl_add_fits(1, rule) != 0)
        dmt_report::error($sformatf(
                          "the model finds no room at crowded add %0d (fits %0d), %0d intended",
                          i, model.acl_add_fits(1, rule), predicted_index));
      read_register(16'h214, data, response, accepted);
      $display("MEASURE acl_stash_full stash_used_before_failure=%0d expected=%0d", data[4:0],
               int'(ACL_STASH));
      if (data[4:0] != 5'(ACL_STASH))
        dmt_report::error($sformatf("STASH_USED(1) reads %0d with the stash full in the bundle",
                                    data[4:0]));
      failing = send(make_acl_add(rule, 1'b1), 1'b1);
      break;
    end
    commands.push_back(send(make_acl_add(rule, 1'b1), 1'b1));
    wait_commands();
  end
  if (failing == null) begin
    dmt_report::error("no crowded add ran out of room");
    return;
  end
  later.push_back(send(make_acl_add(other_rules[4], 1'b1), 1'b1));
  later.push_back(send(dmt_command::acl_delete(pair_rules[0], host.tag()), 1'b1));
  later.push_back(send(make_policy(1, 2, 7, 20'h0a5a5), 1'b1));
  closing = send(make_control(OP_BUNDLE_COMMIT), 1'b1);
  wait_commands();
  foreach (commands[i]) expect_status(commands[i], STATUS_OK, "bundle before the stash filled");
  expect_status(failing, STATUS_TABLE_FULL, "ACL add with its buckets and the stash full");
  foreach (later[i]) expect_status(later[i], STATUS_BUNDLE_FAILED, "command after TABLE_FULL");
  expect_status(closing, STATUS_BUNDLE_FAILED, "commit of the bundle that ran out");
  $display("MEASURE acl_stash_full table_full=%s close_cycles=%0d bound=%0d", status_name(
           failing.status()), closing.completion_cycle - failing.completion_cycle,
           2 * (commands.size() + 1) + 64);
  if (closing.completion_cycle - failing.completion_cycle > 2 * (commands.size() + 1) + 64)
    dmt_report::error($sformatf("the failed bundle closed %0d cycles after its failure",
                                closing.completion_cycle - failing.completion_cycle));

  // only the committed rules are seen
  cycles(200);
  foreach (watched[i]) begin
    bit committed = model.store[1].committed.exists(watched[i].id());
    hv_t hv = dmt_layout::place_masked(1, watched[i].key, masks[watched[i].mask_index], hv_for(
                                       0, dmt_layout::random_key(0)));
    dmt_result result = model.predict(hv, '0, model.epoch);
    if (result.executed[1] && result.hit[1] != committed)
      dmt_report::error($sformatf("rule %s: the model gives hit=%0b after the failed bundle",
                                  watched[i].id(), result.hit[1]));
    present(hv);
  end
  cycles(2 * watched.size() + 20);
  watch_settle();

  // the same adds committed, up to a full stash
  commands.delete();
  pair_next = slots[0] + 3;
  single_next = slots[1] + 3;
  void'(send(make_control(OP_BUNDLE_OPEN), 1'b1));
  for (int i = 0; i < predicted_index; i++) begin
    dmt_rule rule = i % 2 == 0 ? pair_rules[pair_next] : single_rules[single_next];
    if (i % 2 == 0) pair_next++;
    else single_next++;
    commands.push_back(send(make_acl_add(rule, 1'b1), 1'b1));
  end
  closing = send(make_control(OP_BUNDLE_COMMIT), 1'b1);
  wait_commands();
  foreach (commands[i]) expect_status(commands[i], STATUS_OK, "adds up to a full stash");
  expect_status(closing, STATUS_OK, "commit of a full stash");
  watch_settle();
  if (model.acl_stash_used[0] != int'(ACL_STASH))
    dmt_report::error($sformatf("the model holds %0d stash rules after the fill",
                                model.acl_stash_used[0]));

  // with the stash full: an add elsewhere fits, and a delete of a stash rule does not make
  // room before its sweep, so the crowded add after it fails
  commands.delete();
  deleted_rule = null;
  foreach (model.store[1].committed[id])
  if (model.store[1].committed[id].acl_memory == -1 && deleted_rule == null)
    deleted_rule = model.store[1].committed[id];
  void'(send(make_control(OP_BUNDLE_OPEN), 1'b1));
  commands.push_back(send(make_acl_add(other_rules[4], 1'b1), 1'b1));
  commands.push_back(send(dmt_command::acl_delete(deleted_rule, host.tag()), 1'b1));
  wait_commands();
  if (model.acl_add_fits(1, single_rules[single_next]) != 0)
    dmt_report::error("the model finds room for a crowded add with the stash full");
  failing = send(make_acl_add(single_rules[single_next], 1'b1), 1'b1);
  closing = send(make_control(OP_BUNDLE_ABORT), 1'b1);
  wait_commands();
  foreach (commands[i]) expect_status(commands[i], STATUS_OK, "operations with the stash full");
  expect_status(failing, STATUS_TABLE_FULL, "crowded add behind a delete of a stash rule");
  expect_status(closing, STATUS_OK, "abort of the failed bundle");
  watch_settle();

  // a committed delete of a stash rule frees its slot for the next crowded add
  commands.delete();
  void'(send(make_control(OP_BUNDLE_OPEN), 1'b1));
  commands.push_back(send(dmt_command::acl_delete(deleted_rule, host.tag()), 1'b1));
  commands.push_back(send(make_control(OP_BUNDLE_COMMIT), 1'b1));
  wait_commands();
  foreach (commands[i]) expect_status(commands[i], STATUS_OK, "delete of a stash rule");
  watch_settle();
  if (model.acl_stash_used[0] != int'(ACL_STASH) - 1 ||
      model.acl_add_fits(1, pair_rules[pair_next]) != 1)
    dmt_report::error($sformatf("after the delete the model holds %0d stash rules, fits %0d",
                                model.acl_stash_used[0], model.acl_add_fits(
                                1, pair_rules[pair_next])));
  commands.delete();
  void'(send(make_control(OP_BUNDLE_OPEN), 1'b1));
  commands.push_back(send(make_acl_add(pair_rules[pair_next], 1'b1), 1'b1));
  commands.push_back(send(make_control(OP_BUNDLE_COMMIT), 1'b1));
  wait_commands();
  foreach (commands[i]) expect_status(commands[i], STATUS_OK, "crowded add after the delete");
  cycles(400);
  watching = 1'b0;
  cycles(8);
  quiesce();
  check_all_registers();
  $display("MEASURE acl_stash_full rules=%0d stash_used=%0d placement_predicted=%0d",
           model.store[1].count(), model.acl_stash_used[0], model.acl_exact[0]);
  if (!model.acl_exact[0])
    dmt_report::error("ACL placement is no longer predicted, with no add taken back in a bundle");
endtask
