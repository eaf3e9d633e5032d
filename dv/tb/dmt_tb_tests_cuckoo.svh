// A random key of table 0 moved onto the given bucket of each bank. Both bucket hashes are
// affine in the key bits, so the change is solved by elimination over the unit keys.
function key_t dmt_test::key_in_buckets(int bucket_0, int bucket_1);
  key_t zero = '0;
  key_t key = dmt_layout::random_key(0);
  logic [17:0] origin;
  logic [17:0] basis[18];
  logic [63:0] basis_combo[18];
  bit basis_set[18];
  logic [17:0] want;
  logic [63:0] change = '0;
  origin = {9'(em_bucket(0, zero, 1)), 9'(em_bucket(0, zero, 0))};
  foreach (basis_set[b]) basis_set[b] = 1'b0;

  for (int i = 0; i < 64; i++) begin
    key_t unit = '0;
    logic [17:0] value;
    logic [63:0] combo = 64'(1) << i;
    unit[i] = 1'b1;
    value = {9'(em_bucket(0, unit, 1)), 9'(em_bucket(0, unit, 0))} ^ origin;
    for (int b = 17; b >= 0; b--) begin
      if (!value[b]) continue;
      if (basis_set[b]) begin
        value ^= basis[b];
        combo ^= basis_combo[b];
      end else begin
        basis[b] = value;
        basis_combo[b] = combo;
        basis_set[b] = 1'b1;
        break;
      end
    end
  end

  want = {9'(bucket_1), 9'(bucket_0)} ^ {9'(em_bucket(0, key, 1)), 9'(em_bucket(0, key, 0))};
  for (int b = 17; b >= 0; b--) begin
    if (!want[b] || !basis_set[b]) continue;
    want ^= basis[b];
    change ^= basis_combo[b];
  end
  key[63:0] = key[63:0] ^ change;
  if (em_bucket(0, key, 0) != bucket_0 || em_bucket(0, key, 1) != bucket_1)
    dmt_report::error($sformatf("no key of table 0 for buckets %0d/%0d", bucket_0, bucket_1));
  return key;
endfunction

// Two chains of table 0 built as in the update bench. Chain c holds buckets C0 to C16, in bank
// 0 for even i and bank 1 for odd i, and entry Ei sits in Ci with Ci+1 as its other bucket.
// The other ways of every chain bucket and of a side bucket hold pending adds, so an add with
// buckets C0 and the side bucket can only walk the chain. Chain 0 ends in a free bucket and
// its add moves all 16 entries. Chain 1 ends in a full bucket, so its adds take the stash
// until it is full, and the next one fails with TABLE_FULL.
task dmt_test::test_cuckoo_path();
  localparam int LENGTH = 16;
  int buckets = 1 << 9;
  int chain[2][LENGTH+1];
  int side[2];
  bit taken[2][int];
  key_t entries[2][LENGTH];
  dmt_rule entry_rules[2][LENGTH];
  key_t blockers[$];
  key_t fillers[$];
  dmt_rule pending[$];
  dmt_rule walkers[$];
  dmt_command commands[$];
  dmt_command closing;
  dmt_command failing;
  dmt_command later;
  int filler_count = 3545;
  int stash_start;
  int occupancy_at_last;
  logic [31:0] data;
  logic [1:0] response;
  longint accepted;
  start();
  host.gap_percent = 0;

  // chain and side buckets, distinct within each bank
  for (int c = 0; c < 2; c++) begin
    for (int i = 0; i <= LENGTH + 1; i++) begin
      int b = i == LENGTH + 1 ? 1 : i % 2;
      int bucket;
      do bucket = $urandom_range(0, buckets - 1); while (taken[b].exists(bucket));
      taken[b][bucket] = 1'b1;
      if (i <= LENGTH) chain[c][i] = bucket;
      else side[c] = bucket;
    end
    for (int i = 0; i < LENGTH; i++) begin
      entries[c][i] = i % 2 == 0 ? key_in_buckets(chain[c][i], chain[c][i+1]) :
          key_in_buckets(chain[c][i+1], chain[c][i]);
      entry_rules[c][i] = random_rule(0, entries[c][i]);
    end
  end

  // Fill the rest of the table, clear of every chain and side bucket, to bring the occupancy
  // of the last add past the fill figure. Below it the model requires OK of every add whose
  // bucket pair has room, and it does not follow cuckoo paths.
  while (fillers.size() < filler_count) begin
    key_t key = dmt_layout::random_key(0);
    if (!taken[0].exists(em_bucket(0, key, 0)) && !taken[1].exists(em_bucket(0, key, 1)))
      fillers.push_back(key);
  end
  for (int first = 0; first < filler_count; first += 1000) begin
    commands.delete();
    void'(send(make_control(OP_BUNDLE_OPEN), 1'b1));
    for (int i = first; i < first + 1000 && i < filler_count; i++)
      commands.push_back(send(make_add(random_rule(0, fillers[i])), 1'b1));
    closing = send(make_control(OP_BUNDLE_COMMIT), 1'b1);
    wait_commands();
    foreach (commands[i]) expect_status(commands[i], STATUS_OK, "filler add");
    expect_status(closing, STATUS_OK, "commit of filler adds");
  end
  quiesce();
  read_register(16'h204, data, response, accepted);
  stash_start = int'(data[4:0]);
  $display("MEASURE cuckoo_path fillers=%0d stash_used=%0d", model.store[0].count(), stash_start);
  check_register(16'h200);

  // An add goes to bank 1 only when its bank 0 bucket is full, so the odd entries are added
  // behind blockers in their bank 0 bucket, which are deleted again.
  void'(send(make_control(OP_BUNDLE_OPEN), 1'b1));
  for (int c = 0; c < 2; c++)
    for (int i = 1; i < LENGTH; i += 2)
      repeat (EM_WAYS) begin
        int other;
        do other = $urandom_range(0, buckets - 1); while (taken[1].exists(other));
        blockers.push_back(key_in_buckets(chain[c][i+1], other));
        void'(send(make_add(random_rule(0, blockers[$])), 1'b1));
      end
  void'(send(make_control(OP_BUNDLE_COMMIT), 1'b1));
  void'(send(make_control(OP_BUNDLE_OPEN), 1'b1));
  for (int c = 0; c < 2; c++)
    for (int i = 1; i < LENGTH; i += 2) void'(send(make_add(entry_rules[c][i]), 1'b1));
  void'(send(make_control(OP_BUNDLE_COMMIT), 1'b1));
  void'(send(make_control(OP_BUNDLE_OPEN), 1'b1));
  foreach (blockers[i]) void'(send(make_delete(0, blockers[i]), 1'b1));
  void'(send(make_control(OP_BUNDLE_COMMIT), 1'b1));
  commands.delete();
  void'(send(make_control(OP_BUNDLE_OPEN), 1'b1));
  for (int c = 0; c < 2; c++)
    for (int i = 0; i < LENGTH; i += 2) commands.push_back(send(make_add(entry_rules[c][i]), 1'b1));
  commands.push_back(send(make_control(OP_BUNDLE_COMMIT), 1'b1));
  wait_commands();
  foreach (commands[i]) expect_status(commands[i], STATUS_OK, "chain entry");
  quiesce();
  check_register(16'h200);
  check_register(16'h204);
  for (int c = 0; c < 2; c++)
    for (int i = 0; i < LENGTH; i++) begin
      expect_lookup(hv_for(0, entries[c][i]), 0, 1'b1, entry_rules[c][i].action_ptr,
                    "chain entry");
      present(hv_for(0, entries[c][i]));
    end
  quiesce();

  // chain 0: pending adds around it, then the add whose only path has 16 moves
  commands.delete();
  pending.delete();
  void'(send(make_control(OP_BUNDLE_OPEN), 1'b1));
  for (int i = 0; i < LENGTH; i += 2)
    repeat (EM_WAYS - 1) begin
      int other;
      do other = $urandom_range(0, buckets - 1); while (taken[1].exists(other));
      pending.push_back(random_rule(0, key_in_buckets(chain[0][i], other)));
    end
  for (int i = 1; i < LENGTH; i += 2)
    repeat (EM_WAYS - 1) pending.push_back(random_rule(0, key_in_buckets(chain[0][0], chain[0][i])));
  repeat (EM_WAYS) pending.push_back(random_rule(0, key_in_buckets(chain[0][0], side[0])));
  foreach (pending[i]) commands.push_back(send(make_add(pending[i]), 1'b1));
  wait_commands();
  foreach (commands[i]) expect_status(commands[i], STATUS_OK, "pending add of chain 0");
  walkers.push_back(random_rule(0, key_in_buckets(chain[0][0], side[0])));
  failing = send(make_add(walkers[0]), 1'b1);
  wait_commands();
  expect_status(failing, STATUS_OK, "add over the path of 16 moves");
  read_register(16'h204, data, response, accepted);
  if (int'(data[4:0]) != stash_start)
    dmt_report::error($sformatf("STASH_USED(0) reads %0d after the add over 16 moves, was %0d",
                                data[4:0], stash_start));
  closing = send(make_control(OP_BUNDLE_COMMIT), 1'b1);
  wait_commands();
  expect_status(closing, STATUS_OK, "commit of chain 0");
  quiesce();
  check_register(16'h200);
  check_register(16'h204);
  for (int i = 0; i < LENGTH; i++) begin
    expect_lookup(hv_for(0, entries[0][i]), 0, 1'b1, entry_rules[0][i].action_ptr,
                  "moved entry of chain 0");
    present(hv_for(0, entries[0][i]));
  end
  foreach (pending[i]) present(hv_for(0, pending[i].key));
  expect_lookup(hv_for(0, walkers[0].key), 0, 1'b1, walkers[0].action_ptr, "add over 16 moves");
  present(hv_for(0, walkers[0].key));
  quiesce();

  // chain 1: pending adds around it and in its last bucket, then the adds past it
  commands.delete();
  pending.delete();
  walkers.delete();
  void'(send(make_control(OP_BUNDLE_OPEN), 1'b1));
  for (int i = 0; i < LENGTH; i += 2)
    repeat (EM_WAYS - 1) begin
      int other;
      do other = $urandom_range(0, buckets - 1); while (taken[1].exists(other));
      pending.push_back(random_rule(0, key_in_buckets(chain[1][i], other)));
    end
  for (int i = 1; i < LENGTH; i += 2)
    repeat (EM_WAYS - 1) pending.push_back(random_rule(0, key_in_buckets(chain[1][0], chain[1][i])));
  repeat (EM_WAYS) pending.push_back(random_rule(0, key_in_buckets(chain[1][0], side[1])));
  repeat (EM_WAYS) begin
    int other;
    do other = $urandom_range(0, buckets - 1); while (taken[1].exists(other));
    pending.push_back(random_rule(0, key_in_buckets(chain[1][LENGTH], other)));
  end
  foreach (pending[i]) commands.push_back(send(make_add(pending[i]), 1'b1));
  wait_commands();
  foreach (commands[i]) expect_status(commands[i], STATUS_OK, "pending add of chain 1");

  for (int used = stash_start; used < int'(EM_STASH); used++) begin
    dmt_command add;
    walkers.push_back(random_rule(0, key_in_buckets(chain[1][0], side[1])));
    add = send(make_add(walkers[$]), 1'b1);
    wait_commands();
    expect_status(add, STATUS_OK, "add past chain 1 with a stash slot free");
    read_register(16'h204, data, response, accepted);
    if (int'(data[4:0]) != used + 1)
      dmt_report::error($sformatf("STASH_USED(0) reads %0d after add %0d past chain 1, expected %0d",
                                  data[4:0], walkers.size(), used + 1));
  end

  // The model allows OK or TABLE_FULL at this occupancy. The bundle leaves no path and no
  // stash slot, so the specification requires TABLE_FULL.
  occupancy_at_last = model.slots_used(0);
  if (occupancy_at_last < model.fill_threshold[0])
    dmt_report::error($sformatf("occupancy %0d is below the fill figure before the last add",
                                occupancy_at_last));
  walkers.push_back(random_rule(0, key_in_buckets(chain[1][0], side[1])));
  failing = send(make_add(walkers[$]), 1'b1);
  later = send(make_add(random_rule(0, dmt_layout::random_key(0))), 1'b1);
  closing = send(make_control(OP_BUNDLE_COMMIT), 1'b1);
  wait_commands();
  expect_status(failing, STATUS_TABLE_FULL, "add past chain 1 with the stash full");
  expect_status(later, STATUS_BUNDLE_FAILED, "add after TABLE_FULL");
  expect_status(closing, STATUS_BUNDLE_FAILED, "commit of the overflowed bundle");
  $display("MEASURE cuckoo_path stash_adds=%0d last=%s occupancy_at_last=%0d",
           walkers.size() - 1, status_name(failing.status()), occupancy_at_last);

  // the committed set only
  quiesce();
  check_all_registers();
  read_register(16'h204, data, response, accepted);
  if (int'(data[4:0]) != stash_start)
    dmt_report::error($sformatf("STASH_USED(0) reads %0d after the rollback, was %0d", data[4:0],
                                stash_start));
  for (int i = 0; i < LENGTH; i++) begin
    expect_lookup(hv_for(0, entries[1][i]), 0, 1'b1, entry_rules[1][i].action_ptr,
                  "entry of chain 1 after the rollback");
    present(hv_for(0, entries[1][i]));
  end
  foreach (walkers[i]) begin
    expect_lookup(hv_for(0, walkers[i].key), 0, 1'b0, '0, "add past chain 1 after the rollback");
    present(hv_for(0, walkers[i].key));
  end
  for (int i = 0; i < 64; i++) present(hv_for(0, fillers[$urandom_range(0, filler_count - 1)]));
  quiesce();
endtask
