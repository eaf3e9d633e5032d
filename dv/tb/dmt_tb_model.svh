function automatic string exact_id(key_t key);
  return $sformatf("e%h", key);
endfunction

// ids changed by one bundle or one commit, null for absent
class dmt_change_set;
  dmt_rule rule[string];
endclass

class dmt_policy_set;
  miss_policy_t policy[TABLE_COUNT];

  function dmt_policy_set copy();
    dmt_policy_set other = new();
    other.policy = policy;
    return other;
  endfunction
endclass

// the committed rules of one table, with the values that each commit replaced
class dmt_rule_store;
  dmt_rule committed[string];
  dmt_change_set history[int];
  int committed_epoch;
  string ids[$];
  int position[string];

  function dmt_rule get(string id, int epoch);
    for (int e = epoch + 1; e <= committed_epoch; e++) begin
      if (history.exists(e)) begin
        if (history[e].rule.exists(id)) return history[e].rule[id];
      end
    end
    if (committed.exists(id)) return committed[id];
    return null;
  endfunction

  function void commit(dmt_change_set changes, int epoch);
    dmt_change_set previous = new();
    foreach (changes.rule[id]) begin
      previous.rule[id] = committed.exists(id) ? committed[id] : null;
      if (changes.rule[id] == null) begin
        if (committed.exists(id)) begin
          int index = position[id];
          string moved = ids[ids.size()-1];
          ids[index] = moved;
          position[moved] = index;
          void'(ids.pop_back());
          position.delete(id);
          committed.delete(id);
        end
      end else begin
        if (!committed.exists(id)) begin
          position[id] = ids.size();
          ids.push_back(id);
        end
        committed[id] = changes.rule[id];
      end
    end
    history[epoch]  = previous;
    committed_epoch = epoch;
  endfunction

  function void forget_through(int epoch);
    int keys[$];
    foreach (history[e]) if (e <= epoch) keys.push_back(e);
    foreach (keys[i]) history.delete(keys[i]);
  endfunction

  function int count();
    return committed.size();
  endfunction

  function dmt_rule random_rule();
    if (ids.size() == 0) return null;
    return committed[ids[$urandom_range(0, ids.size()-1)]];
  endfunction
endclass

// one memory of the route table, handed out as a buddy system
class dmt_buddy_space;
  int top;
  int free_units;
  bit free_block[15][int];

  function new(int size);
    top = $clog2(size);
    clear();
  endfunction

  function void clear();
    for (int k = 0; k < 15; k++) free_block[k].delete();
    free_block[top][0] = 1'b1;
    free_units = 1 << top;
  endfunction

  function dmt_buddy_space copy();
    dmt_buddy_space other = new(1 << top);
    for (int k = 0; k <= top; k++) other.free_block[k] = free_block[k];
    other.free_units = free_units;
    return other;
  endfunction

  // the lowest-addressed free block of the smallest order at or above the one asked for
  function int take(int order);
    for (int k = order; k <= top; k++) begin
      int address;
      if (free_block[k].first(address)) begin
        free_block[k].delete(address);
        for (int half = k - 1; half >= order; half--) free_block[half][address+(1<<half)] = 1'b1;
        free_units -= 1 << order;
        return address;
      end
    end
    return -1;
  endfunction

  function void give(int address, int order);
    free_units += 1 << order;
    while (order < top && free_block[order].exists(address ^ (1 << order))) begin
      free_block[order].delete(address ^ (1 << order));
      address &= ~(1 << order);
      order++;
    end
    free_block[order][address] = 1'b1;
  endfunction

  // size of the largest free block, 0 with none
  function int largest();
    for (int k = top; k >= 0; k--) if (free_block[k].size() > 0) return 1 << k;
    return 0;
  endfunction

  // one given block taken, for a memory rebuilt after a sweep
  function bit take_at(int address, int order);
    for (int k = order; k <= top; k++) begin
      int base = address & ~((1 << k) - 1);
      if (!free_block[k].exists(base)) continue;
      free_block[k].delete(base);
      for (int half = k - 1; half >= order; half--) begin
        int lower = address & ~((1 << (half + 1)) - 1);
        free_block[half][(address & (1 << half)) != 0 ? lower : lower + (1 << half)] = 1'b1;
      end
      free_units -= 1 << order;
      return 1'b1;
    end
    return 1'b0;
  endfunction
endclass

// Arrays of the route table placed in its nine memories (levels 0 to 7, then the results) by
// the block rules of the specification. Nodes are named root_level_prefix, arrays n<node> for
// a root node, c<node> for the child array of a node and r<node> for its result array.
class dmt_route_space;
  int failed_memory;

  dmt_buddy_space memory[9];
  int routes_at[string];
  int children_at[string];
  int block_memory[string];
  int block_address[string];
  int block_order[string];
  bit block_new[string];
  int reserve_at[9][int];
  bit reserve_used[9][int];
  int retired_at[9][int];
  bit reserve_split[9][int];

  function new();
    for (int m = 0; m < 9; m++)
      memory[m] = new(m == 8 ? LPM_RESULTS : (m == 0 ? LPM_LEVEL0_NODES : LPM_LEVEL_NODES));
  endfunction

  function dmt_route_space copy();
    dmt_route_space other = new();
    for (int m = 0; m < 9; m++) begin
      other.memory[m] = memory[m].copy();
      other.reserve_at[m] = reserve_at[m];
      other.reserve_used[m] = reserve_used[m];
      other.retired_at[m] = retired_at[m];
      other.reserve_split[m] = reserve_split[m];
    end
    other.routes_at = routes_at;
    other.children_at = children_at;
    other.block_memory = block_memory;
    other.block_address = block_address;
    other.block_order = block_order;
    other.block_new = block_new;
    return other;
  endfunction

  static function int order_of(int size);
    int order = 0;
    while ((1 << order) < size) order++;
    return order;
  endfunction

  function int free_count(int m);
    return memory[m].free_units;
  endfunction

  // One ROUTE_ADD or ROUTE_DELETE of a route that is absent or present as required. Returns
  // 0 for NO_RESOURCES. With keep clear, or on failure, nothing changes.
  function bit operate(dmt_rule rule, bit is_add, bit keep);
    int last = rule.length == 0 ? 0 : (rule.length - 1) / 8;
    string path[9];
    bit present[9];
    bit removed[9];
    int children_after[9];
    int memories[$];
    string ids[$];
    int sizes[$];
    int placed[$];
    int reserved[$];
    bit fallback[$];
    int taken_memory[$];
    int taken_address[$];
    int taken_order[$];
    bit ok = 1'b1;
    failed_memory = -1;

    for (int l = 0; l <= last; l++) begin
      path[l] = $sformatf("%0d_%0d_%h", 2 * rule.vrf + rule.family, l, prefix_trim(rule.prefix, 8 * l));
      present[l] = children_at.exists(path[l]);
    end

    // the arrays on the path and their new sizes, 0 for an array that goes
    memories.push_back(0);
    ids.push_back({"n", path[0]});
    if (is_add) begin
      sizes.push_back(1);
      for (int l = 1; l <= last; l++) begin
        memories.push_back(l);
        ids.push_back({"c", path[l-1]});
        sizes.push_back((present[l-1] ? children_at[path[l-1]] : 0) + (present[l] ? 0 : 1));
      end
      memories.push_back(8);
      ids.push_back({"r", path[last]});
      sizes.push_back((present[last] ? routes_at[path[last]] : 0) + 1);
    end else begin
      for (int l = last; l >= 0; l--) begin
        int routes;
        if (!present[l]) begin
          $error("route model: node %s of a present route is missing", path[l]);
          return 1'b0;
        end
        routes = routes_at[path[l]] - (l == last ? 1 : 0);
        children_after[l] = children_at[path[l]] - (l < last && removed[l+1] ? 1 : 0);
        removed[l] = routes == 0 && children_after[l] == 0;
      end
      sizes.push_back(removed[0] ? 0 : 1);
      for (int l = 1; l <= last; l++) begin
        memories.push_back(l);
        ids.push_back({"c", path[l-1]});
        sizes.push_back(children_after[l-1]);
      end
      memories.push_back(8);
      ids.push_back({"r", path[last]});
      sizes.push_back(routes_at[path[last]] - 1);
    end

    // blocks
    foreach (ids[i]) begin
      int m = memories[i];
      string id = ids[i];
      bit held = block_address.exists(id);
      int order = order_of(sizes[i]);
      bit need_reserve = m > 0 && !reserve_at[m].exists(order);
      int array_block;
      int reserve_block;
      placed.push_back(-1);
      reserved.push_back(-1);
      fallback.push_back(1'b0);
      if (sizes[i] == 0) continue;
      if (held && block_new[id] && block_order[id] == order) begin
        placed[i] = block_address[id];
        continue;
      end

      // the array's block first, then a new reserve block of its size
      array_block   = memory[m].take(order);
      reserve_block = need_reserve && array_block >= 0 ? memory[m].take(order) : -1;
      if (array_block >= 0 && (!need_reserve || reserve_block >= 0)) begin
        taken_memory.push_back(m);
        taken_address.push_back(array_block);
        taken_order.push_back(order);
        if (need_reserve) begin
          taken_memory.push_back(m);
          taken_address.push_back(reserve_block);
          taken_order.push_back(order);
        end
        placed[i]   = array_block;
        reserved[i] = reserve_block;
        continue;
      end
      if (array_block >= 0) memory[m].give(array_block, order);

      // a delete falls back on the reserve block of the array's present size
      if (is_add || m == 0 || !held) begin
        ok = 1'b0;
        break;
      end
      begin
        int present_order = block_order[id];
        // An upper half split off by an earlier fallback of this bundle becomes a reserve block
        // only at the sweep, so no later delete of the bundle may fall back on it.
        if (!reserve_at[m].exists(present_order) || reserve_used[m].exists(present_order) ||
            reserve_split[m].exists(present_order) || order < present_order - 1) begin
          ok = 1'b0;
          break;
        end
        placed[i]   = reserve_at[m][present_order];
        fallback[i] = 1'b1;
      end
    end

    if (!ok) failed_memory = memories[placed.size()-1];
    if (!ok || !keep) begin
      foreach (taken_memory[i]) memory[taken_memory[i]].give(taken_address[i], taken_order[i]);
      return ok;
    end

    // the arrays in their new blocks; a block left behind stays taken until the bundle ends
    foreach (ids[i]) begin
      int m = memories[i];
      string id = ids[i];
      int order = order_of(sizes[i]);
      if (sizes[i] == 0) begin
        if (block_address.exists(id)) begin
          block_memory.delete(id);
          block_address.delete(id);
          block_order.delete(id);
          block_new.delete(id);
        end
        continue;
      end
      if (fallback[i]) begin
        int present_order = block_order[id];
        reserve_used[m][present_order] = 1'b1;
        retired_at[m][present_order] = block_address[id];
        if (order < present_order && !reserve_at[m].exists(order)) begin
          reserve_at[m][order] = placed[i] + (1 << order);
          reserve_split[m][order] = 1'b1;
        end
      end else if (reserved[i] >= 0) reserve_at[m][order] = reserved[i];
      block_memory[id] = m;
      block_address[id] = placed[i];
      block_order[id] = order;
      block_new[id] = 1'b1;
    end

    // nodes
    if (is_add) begin
      for (int l = 0; l <= last; l++) begin
        if (present[l]) continue;
        routes_at[path[l]] = 0;
        children_at[path[l]] = 0;
        if (l > 0) children_at[path[l-1]]++;
      end
      routes_at[path[last]]++;
    end else begin
      routes_at[path[last]]--;
      for (int l = last; l >= 0; l--) begin
        if (!removed[l]) continue;
        routes_at.delete(path[l]);
        children_at.delete(path[l]);
        if (l > 0) children_at[path[l-1]]--;
      end
    end
    return 1'b1;
  endfunction

  // The sweep after a commit: the blocks the committed set no longer uses are freed, a
  // reserve block is kept for every size the committed set holds, and a reserve block taken by
  // a delete is refilled from the block that delete retired.
  function void sweep();
    bit orders[9][int];
    foreach (block_memory[id]) orders[block_memory[id]][block_order[id]] = 1'b1;
    for (int m = 1; m < 9; m++) begin
      int kept[int];
      foreach (reserve_at[m][order]) begin
        if (!orders[m].exists(order)) continue;
        kept[order] = reserve_used[m].exists(order) ? retired_at[m][order] : reserve_at[m][order];
      end
      foreach (orders[m][order])
        if (!kept.exists(order))
          $error("route model: memory %0d holds arrays of order %0d with no reserve block", m,
                 order);
      reserve_at[m] = kept;
      reserve_used[m].delete();
      retired_at[m].delete();
      reserve_split[m].delete();
    end
    block_new.delete();

    // the memories rebuilt from the blocks still taken
    for (int m = 0; m < 9; m++) memory[m].clear();
    foreach (block_memory[id])
      if (!memory[block_memory[id]].take_at(block_address[id], block_order[id]))
        $error("route model: block of %s at %0d overlaps another", id, block_address[id]);
    for (int m = 1; m < 9; m++)
      foreach (reserve_at[m][order])
        if (!memory[m].take_at(reserve_at[m][order], order))
          $error("route model: reserve block of order %0d in memory %0d overlaps another", order, m);
  endfunction
endclass

// transaction-level model of the block, written from the interface specification
class dmt_model;
  bit acl_built;
  bit route_built;

  // rule sets
  dmt_rule_store store[TABLE_COUNT];
  dmt_policy_set policy_history[int];
  key_sel_t key_select[TABLE_COUNT][KEY_BYTES_MAX];
  logic [ACL_KEY_W-1:0] acl_mask[2][ACL_MASKS];
  int acl_owner[2][ACL_MEMORIES];

  // ACL slots, placed by the hash functions and the placement rule of the specification. A
  // pending add deleted in its own bundle may free its slot at once or at the sweep; where the
  // two differ for a later add, placement is no longer predicted until the table is empty.
  int acl_used[2][ACL_MEMORIES][ACL_BUCKETS];
  int acl_stash_used[2];
  bit acl_exact[2];
  dmt_rule acl_taken[2][$];
  dmt_rule acl_released[2][$];
  dmt_rule acl_cancelled[2][$];
  int acl_table_full[2];
  int acl_bucket_cache[string];

  // Exact-match slot holders by candidate bucket pair. Entries of one pair can only sit in its
  // two buckets or in the stash, so once they fill all of those an add of the pair must fail.
  int em_holders[TABLE_COUNT][int];
  int bundle_em_added[TABLE_COUNT][$];
  int bundle_em_deleted[TABLE_COUNT][$];
  int bundle_em_cancelled[TABLE_COUNT][$];
  int em_pair_full;

  // ACL lookups of checked results with several matching rules, and ties among them
  bit counting;
  int acl_multiple_matches;
  int acl_priority_ties;
  int acl_rule_id_ties;

  // bundle
  bundle_state_e state;
  int epoch;
  dmt_change_set bundle_change[TABLE_COUNT];
  dmt_policy_set bundle_policy;
  int bundle_ops;
  int bundle_adds[TABLE_COUNT];
  bit bundle_freed_slot;
  int bundle_route_ops;
  int bundle_fail_ops;

  // route memories, and their copy from before the bundle's first route operation
  dmt_route_space route_live;
  dmt_route_space route_saved;
  bit route_touched;

  // commit points: epoch e is seen by keys presented at or after epoch_start[e]
  longint epoch_start[int];
  longint open_commits[$];
  longint last_commit_cycle;
  int last_commit_ops;
  int table_full_below_limit;

  // events and counters
  int unsigned overrun_count;
  int unsigned commit_count;
  int unsigned abort_count;
  int unsigned fail_count;
  int unsigned result_count;
  int unsigned drop_count;
  int unsigned punt_count;
  int unsigned lookup_count[TABLE_COUNT];
  int unsigned hit_count[TABLE_COUNT];
  int unsigned miss_count[TABLE_COUNT];
  logic [5:0] int_status;
  logic [5:0] int_enable;
  bit framing_unsure;
  bit init_seen;
  longint last_key_cycle;

  // keys that were added, for traffic that hits
  key_t pool[TABLE_COUNT][$];
  key_t recent[TABLE_COUNT][$];

  int fill_threshold[TABLE_COUNT];
  int admission_limit[TABLE_COUNT];
  int bank_slots[TABLE_COUNT];

  function new();
    int value;
    acl_built   = MODEL_ACL_ENGINES;
    route_built = MODEL_ROUTE_ENGINE;
    if ($value$plusargs("acl_engines=%d", value)) acl_built = value != 0;
    if ($value$plusargs("route_engine=%d", value)) route_built = value != 0;
    fill_threshold = '{3686, 0, 29491, 0, 14745, 0};
    admission_limit = '{3840, 0, 30720, 0, 15360, 0};
    bank_slots = '{4096, 0, 32768, 0, 16384, 0};
    reset();
  endfunction

  static function dmt_policy_set reset_policies();
    dmt_policy_set set = new();
    for (int t = 0; t < int'(TABLE_COUNT); t++) begin
      set.policy[t].kind = MISS_GOTO;
      set.policy[t].goto_table = t == int'(TABLE_COUNT) - 1 ? TABLE_END : table_id_t'(t + 1);
      set.policy[t].action_ptr = '0;
    end
    return set;
  endfunction

  function void clear_bundle();
    for (int t = 0; t < int'(TABLE_COUNT); t++) begin
      bundle_change[t] = new();
      bundle_adds[t]   = 0;
    end
    bundle_policy = policy_history[epoch].copy();
    for (int t = 0; t < int'(TABLE_COUNT); t++) begin
      bundle_em_added[t].delete();
      bundle_em_deleted[t].delete();
      bundle_em_cancelled[t].delete();
    end
    bundle_ops = 0;
    bundle_freed_slot = 1'b0;
    bundle_route_ops = 0;
  endfunction

  function void reset();
    for (int t = 0; t < int'(TABLE_COUNT); t++) begin
      store[t] = new();
      for (int j = 0; j < int'(KEY_BYTES_MAX); j++) key_select[t][j] = KEY_SEL_ZERO;
      lookup_count[t] = 0;
      hit_count[t] = 0;
      miss_count[t] = 0;
      pool[t].delete();
      recent[t].delete();
      em_holders[t].delete();
    end
    for (int a = 0; a < 2; a++) begin
      for (int m = 0; m < int'(ACL_MASKS); m++) acl_mask[a][m] = '0;
      for (int k = 0; k < int'(ACL_MEMORIES); k++) acl_owner[a][k] = -1;
      acl_slots_clear(a);
      acl_table_full[a] = 0;
    end
    policy_history.delete();
    policy_history[0] = reset_policies();
    epoch = 0;
    epoch_start.delete();
    epoch_start[0] = -1;
    open_commits.delete();
    state = BUNDLE_IDLE;
    clear_bundle();
    bundle_fail_ops = 0;
    route_live = new();
    route_saved = null;
    route_touched = 1'b0;
    overrun_count = 0;
    commit_count = 0;
    abort_count = 0;
    fail_count = 0;
    result_count = 0;
    drop_count = 0;
    punt_count = 0;
    int_status = '0;
    int_enable = '0;
    framing_unsure = 1'b0;
    init_seen = 1'b0;
    last_key_cycle = -10;
    last_commit_cycle = -1;
    last_commit_ops = 0;
  endfunction

  // ACL placement

  function void acl_slots_clear(int a);
    for (int m = 0; m < int'(ACL_MEMORIES); m++)
    for (int b = 0; b < int'(ACL_BUCKETS); b++) acl_used[a][m][b] = 0;
    acl_stash_used[a] = 0;
    acl_exact[a] = 1'b1;
    acl_taken[a].delete();
    acl_released[a].delete();
    acl_cancelled[a].delete();
  endfunction

  // candidate buckets by rule and memory, as a rule is judged and then applied
  function int acl_bucket_cached(dmt_rule rule, int memory);
    string name = $sformatf("%0d_%s", memory, rule.id());
    if (!acl_bucket_cache.exists(name)) begin
      if (acl_bucket_cache.size() > 200_000) acl_bucket_cache.delete();
      acl_bucket_cache[name] = acl_bucket_of(rule.key, memory);
    end
    return acl_bucket_cache[name];
  endfunction

  // the slot an add takes: memory and bucket, memory -1 for the stash, -2 for none
  function void acl_place(int t, dmt_rule rule, bit cancelled_free, output int memory,
                          output int bucket);
    int a = t == 1 ? 0 : 1;
    int best_free = 0;
    memory = -2;
    bucket = 0;
    for (int m = 0; m < int'(ACL_MEMORIES); m++) begin
      int b;
      int free;
      if (acl_owner[a][m] != rule.mask_index) continue;
      b = acl_bucket_cached(rule, m);
      free = int'(ACL_WAYS) - acl_used[a][m][b];
      if (cancelled_free)
        foreach (acl_cancelled[a][i])
        if (acl_cancelled[a][i].acl_memory == m && acl_cancelled[a][i].acl_bucket == b) free++;
      if (free > best_free) begin
        best_free = free;
        memory = m;
        bucket = b;
      end
    end
    if (memory == -2) begin
      int stash = acl_stash_used[a];
      if (cancelled_free)
        foreach (acl_cancelled[a][i]) if (acl_cancelled[a][i].acl_memory == -1) stash--;
      if (stash < int'(ACL_STASH)) memory = -1;
    end
  endfunction

  // 1: the add fits, 0: it does not, -1: not known
  function int acl_add_fits(int t, dmt_rule rule);
    int a = t == 1 ? 0 : 1;
    int memory;
    int bucket;
    int memory_free;
    int bucket_free;
    if (!acl_exact[a]) return -1;
    acl_place(t, rule, 1'b0, memory, bucket);
    acl_place(t, rule, 1'b1, memory_free, bucket_free);
    if (memory != memory_free || bucket != bucket_free) return -1;
    return memory == -2 ? 0 : 1;
  endfunction

  function void acl_take(int t, dmt_rule rule);
    int a = t == 1 ? 0 : 1;
    int memory;
    int bucket;
    if (acl_add_fits(t, rule) != 1) begin
      if (acl_exact[a])
        $display(
            "NOTE table %0d: ACL placement no longer predicted (an add after a cancelled add)", t
        );
      acl_exact[a] = 1'b0;
      return;
    end
    acl_place(t, rule, 1'b0, memory, bucket);
    rule.acl_memory = memory;
    rule.acl_bucket = bucket;
    if (memory == -1) acl_stash_used[a]++;
    else acl_used[a][memory][bucket]++;
    acl_taken[a].push_back(rule);
  endfunction

  function void acl_free(int a, dmt_rule rule);
    if (rule.acl_memory == -1) acl_stash_used[a]--;
    else if (rule.acl_memory >= 0) acl_used[a][rule.acl_memory][rule.acl_bucket]--;
  endfunction

  // slots freed by the sweep of a commit or by a rollback
  function void acl_close(bit committed);
    for (int a = 0; a < 2; a++) begin
      int t = a == 0 ? 1 : 5;
      if (acl_exact[a]) begin
        if (committed) begin
          foreach (acl_released[a][i]) acl_free(a, acl_released[a][i]);
          foreach (acl_cancelled[a][i]) acl_free(a, acl_cancelled[a][i]);
        end else begin
          foreach (acl_taken[a][i]) acl_free(a, acl_taken[a][i]);
        end
      end
      acl_taken[a].delete();
      acl_released[a].delete();
      acl_cancelled[a].delete();
      if (store[t].count() == 0 && !acl_exact[a]) acl_slots_clear(a);
    end
  endfunction

  // route memories

  function void route_open();
    route_touched = 1'b0;
  endfunction

  function void route_close(bit committed);
    if (!route_touched) return;
    if (committed) route_live.sweep();
    else route_live = route_saved;
    route_touched = 1'b0;
  endfunction

  // 1: the route operation fits, 0: it fails with NO_RESOURCES
  function bit route_fits(dmt_rule rule, bit is_add);
    return route_live.operate(rule, is_add, 1'b0);
  endfunction

  // a route operation that completed OK
  function void route_apply(dmt_rule rule, bit is_add);
    if (!route_touched) begin
      route_saved = route_live.copy();
      route_touched = 1'b1;
    end
    void'(route_live.operate(rule, is_add, 1'b1));
  endfunction

  // free nodes of level m, or free results for m = 8, after the operations completed so far
  function int route_free(int m);
    return route_live.free_count(m);
  endfunction

  // the counts read from LPM_FREE_NODES and LPM_FREE_RESULTS against the model, "" if equal
  function string route_free_mismatch(logic [15:0] free[9]);
    string text = "";
    for (int m = 0; m < 9; m++)
      if (int'(free[m]) != route_free(m))
        text = {text, $sformatf("%s%s reads %0d, model %0d", text == "" ? "" : ", ",
                                m == 8 ? "LPM_FREE_RESULTS" : $sformatf("LPM_FREE_NODES(%0d)", m),
                                free[m], route_free(m))};
    return text;
  endfunction

  // exact-match slots

  function int em_pair(int t, key_t key);
    return (em_bucket(t, key, 0) << 16) | em_bucket(t, key, 1);
  endfunction

  function int em_pair_holders(int t, key_t key);
    int pair = em_pair(t, key);
    return em_holders[t].exists(pair) ? em_holders[t][pair] : 0;
  endfunction

  // 1: an add of the key cannot fit, 0: it may, -1: an add cancelled in this bundle decides
  function int em_pair_blocked(int t, key_t key);
    int pair = em_pair(t, key);
    int limit = int'(EM_BANKS * EM_WAYS + EM_STASH);
    int holders = em_pair_holders(t, key);
    if (holders < limit) return 0;
    foreach (bundle_em_cancelled[t][i]) if (bundle_em_cancelled[t][i] == pair) holders--;
    return holders >= limit ? 1 : -1;
  endfunction

  function void em_release(int t, int pairs[$]);
    foreach (pairs[i]) begin
      em_holders[t][pairs[i]]--;
      if (em_holders[t][pairs[i]] == 0) em_holders[t].delete(pairs[i]);
    end
  endfunction

  // slots freed by the sweep of a commit, or by the rollback of an abort or a failure
  function void em_close(bit committed);
    for (int t = 0; t < int'(TABLE_COUNT); t++) begin
      if (committed) em_release(t, bundle_em_deleted[t]);
      else em_release(t, bundle_em_added[t]);
    end
  endfunction

  // lookup side

  function bit key_arrives(longint cycle);
    if (last_key_cycle == cycle - 1) begin
      overrun_count++;
      int_status[0] = 1'b1;
      return 1'b0;
    end
    last_key_cycle = cycle;
    return 1'b1;
  endfunction

  function int epoch_at(longint cycle);
    int e = epoch;
    while (e > 0 && epoch_start[e] > cycle) e--;
    return e;
  endfunction

  // no commit still awaiting its completion can change what a key of this cycle saw
  function bit resolvable(longint cycle);
    foreach (open_commits[i]) if (open_commits[i] + 4 <= cycle) return 1'b0;
    return 1'b1;
  endfunction

  function key_t build_key(int t, hv_t hv, metadata_t metadata);
    key_t key = '0;
    for (int j = 0; j < int'(KEY_BYTES[t]); j++) begin
      int source = int'(key_select[t][j]);
      if (source < int'(HV_BYTES)) key[8*j+:8] = hv[8*source+:8];
      else if (source < int'(HV_BYTES + META_BYTES)) key[8*j+:8] = metadata[8*(source-HV_BYTES)+:8];
      else key[8*j+:8] = 8'h00;
    end
    return key;
  endfunction

  function dmt_rule lookup(int t, key_t key, int e);
    dmt_rule best;
    case (TABLE_KIND[t])
      KIND_EXACT: return store[t].get(exact_id(key_trim(t, key)), e);
      KIND_ACL: begin
        // at most one rule per mask and masked key, so each mask is one look-up
        int match_count = 0;
        if (!acl_built) return null;
        for (int m = 0; m < int'(ACL_MASKS); m++) begin
          logic [ACL_KEY_W-1:0] masked = key[ACL_KEY_W-1:0] & acl_mask[t==1?0 : 1][m];
          dmt_rule rule = store[t].get($sformatf("a%0d_%h", m, masked), e);
          if (rule == null) continue;
          match_count++;
          if (counting && best != null && rule.priority_value == best.priority_value) begin
            acl_priority_ties++;
            if (rule.rule_id == best.rule_id) acl_rule_id_ties++;
          end
          if (best == null || rule.priority_value > best.priority_value ||
              (rule.priority_value == best.priority_value &&
               (rule.rule_id < best.rule_id ||
                (rule.rule_id == best.rule_id && rule.mask_index < best.mask_index))))
            best = rule;
        end
        if (counting && match_count > 1) acl_multiple_matches++;
        return best;
      end
      default: begin
        // the longest length first, one look-up each
        int vrf = int'(key[7:0]);
        int family = int'(key[8]);
        logic [63:0] address = key[79:16];
        if (!route_built) return null;
        for (int length = family == 1 ? 64 : 32; length >= 0; length--) begin
          logic [63:0] prefix = prefix_trim(address, length);
          best = store[t].get($sformatf("r%0d_%0d_%0d_%h", vrf, family, length, prefix), e);
          if (best != null) return best;
        end
        return null;
      end
    endcase
  endfunction

  function dmt_result predict(hv_t hv, logic [TAG_W-1:0] tag, int e);
    dmt_result result = new();
    dmt_policy_set policies = policy_history[e];
    metadata_t metadata = hv[META_W-1:0];
    int next_table = 0;
    bit ended = 1'b0;
    result.tag = tag;
    result.generation = generation_t'(e);
    result.action_ptr = '0;
    result.executed = '0;
    result.hit = '0;
    result.disposition = DISP_FORWARD;
    result.deciding_table = '0;
    for (int t = 0; t < int'(TABLE_COUNT); t++) begin
      dmt_rule rule;
      if (ended || t != next_table) continue;
      result.executed[t] = 1'b1;
      result.deciding_table = table_id_t'(t);
      rule = lookup(t, build_key(t, hv, metadata), e);
      if (rule != null) begin
        result.hit[t] = 1'b1;
        result.action_ptr[t] = rule.action_ptr;
        metadata = (metadata & ~rule.meta_mask) | (rule.meta_value & rule.meta_mask);
        if (rule.goto_table == TABLE_END) ended = 1'b1;
        else next_table = int'(rule.goto_table);
      end else begin
        miss_policy_t policy = policies.policy[t];
        result.action_ptr[t] = policy.action_ptr;
        case (policy.kind)
          MISS_DROP: begin
            ended = 1'b1;
            result.disposition = DISP_DROP;
          end
          MISS_PUNT: begin
            ended = 1'b1;
            result.disposition = DISP_PUNT;
          end
          default: begin
            if (policy.goto_table == TABLE_END) ended = 1'b1;
            else next_table = int'(policy.goto_table);
          end
        endcase
      end
    end
    result.metadata = metadata;
    return result;
  endfunction

  function void account(dmt_result result);
    result_count++;
    if (result.disposition == DISP_DROP) drop_count++;
    if (result.disposition == DISP_PUNT) punt_count++;
    for (int t = 0; t < int'(TABLE_COUNT); t++) begin
      if (!result.executed[t]) continue;
      lookup_count[t]++;
      if (result.hit[t]) hit_count[t]++;
      else miss_count[t]++;
    end
  endfunction

  // history no longer needed by any key at or after this epoch
  function void forget_before(int e);
    int old[$];
    if (e <= 0) return;
    for (int t = 0; t < int'(TABLE_COUNT); t++) store[t].forget_through(e);
    foreach (policy_history[k]) if (k < e) old.push_back(k);
    foreach (old[i]) policy_history.delete(old[i]);
  endfunction

  // command side

  function void command_accepted(dmt_command command);
    if (command.opcode() == OP_BUNDLE_COMMIT) open_commits.push_back(command.last_cycle);
  endfunction

  function bit present_in_new(int t, string id);
    if (bundle_change[t].rule.exists(id)) return bundle_change[t].rule[id] != null;
    return store[t].committed.exists(id);
  endfunction

  function int slots_used(int t);
    return store[t].count() + bundle_adds[t];
  endfunction

  function dmt_rule decode_rule(dmt_command command);
    dmt_rule rule = new();
    int t = command.table_index();
    logic [31:0] argument = command.argument();
    int key_first;
    rule.table_index = t;
    rule.kind = TABLE_KIND[t];
    rule.acl_memory = -2;
    case (command.opcode())
      OP_EM_ADD, OP_ACL_ADD, OP_ROUTE_ADD: begin
        rule.action_ptr = command.beats[1][19:0];
        rule.goto_table = command.beats[1][22:20];
        rule.meta_value = command.beats[2][31:0];
        rule.meta_mask = command.beats[2][63:32];
        key_first = 3;
      end
      default: key_first = 1;
    endcase
    rule.key = '0;
    for (int k = key_first; k < command.beats.size(); k++) begin
      for (int i = 0; i < 64; i++) begin
        if (64 * (k - key_first) + i < int'(EM_KEY_W_MAX))
          rule.key[64*(k-key_first)+i] = command.beats[k][i];
      end
    end
    case (rule.kind)
      KIND_EXACT: rule.key = key_trim(t, rule.key);
      KIND_ACL: begin
        rule.mask_index = int'(argument[2:0]);
        rule.rule_id = int'(argument[15:4]);
        rule.priority_value = int'(argument[31:16]);
        rule.key = key_t'(rule.key[ACL_KEY_W-1:0] & acl_mask[t==1?0 : 1][rule.mask_index]);
      end
      default: begin
        rule.vrf = int'(argument[7:0]);
        rule.family = int'(argument[8]);
        rule.length = int'(argument[22:16]);
        rule.prefix = prefix_trim(command.beats[key_first], rule.length);
        rule.key = '0;
      end
    endcase
    return rule;
  endfunction

  function void fail_bundle();
    state = BUNDLE_FAILED;
    fail_count++;
    int_status[3]   = 1'b1;
    bundle_fail_ops = bundle_ops;
  endfunction

  function void close_bundle();
    state = BUNDLE_IDLE;
    clear_bundle();
  endfunction

  // the statuses the specification allows for a command in the present state; the first is
  // the usual one, the others depend on hash placement or on memory use
  function void allowed_statuses(dmt_command command, output logic [7:0] allowed[$],
                                 output bit framing, output bit unsure);
    logic [7:0] op = command.opcode();
    int t = command.table_index();
    int beats = command.beats.size();
    int need = 0;
    int kind = 0;
    bit table_ok = 1'b0;
    bit known = 1'b1;
    bit content_bad = 1'b0;
    bit unbuilt = 1'b0;
    bit bad;
    allowed.delete();
    framing = 1'b0;
    unsure  = 1'b0;
    case (op)
      OP_BUNDLE_OPEN, OP_BUNDLE_COMMIT, OP_BUNDLE_ABORT: begin
        kind = 1;
        table_ok = 1'b1;
        need = 1;
      end
      OP_EM_ADD: begin
        kind = 2;
        table_ok = TABLE_KIND[t] == KIND_EXACT && t < int'(TABLE_COUNT);
        need = table_ok ? 3 + command_key_beats(t) : 0;
      end
      OP_EM_DELETE: begin
        kind = 2;
        table_ok = TABLE_KIND[t] == KIND_EXACT && t < int'(TABLE_COUNT);
        need = table_ok ? 1 + command_key_beats(t) : 0;
      end
      OP_ACL_ADD: begin
        kind = 2;
        table_ok = t == 1 || t == 5;
        need = 8;
      end
      OP_ACL_DELETE: begin
        kind = 2;
        table_ok = t == 1 || t == 5;
        need = 6;
      end
      OP_ROUTE_ADD: begin
        kind = 2;
        table_ok = t == 3;
        need = 4;
      end
      OP_ROUTE_DELETE: begin
        kind = 2;
        table_ok = t == 3;
        need = 2;
      end
      OP_MISS_POLICY: begin
        kind = 3;
        table_ok = t < int'(TABLE_COUNT);
        need = 1;
      end
      OP_KEY_SELECT: begin
        kind = 4;
        table_ok = t < int'(TABLE_COUNT);
        need = 2;
      end
      OP_ACL_MASK: begin
        kind = 4;
        table_ok = t == 1 || t == 5;
        need = 6;
      end
      OP_ACL_OWNER: begin
        kind = 4;
        table_ok = t == 1 || t == 5;
        need = 1;
      end
      default: known = 1'b0;
    endcase
    if (beats > 9) framing = 1'b1;
    else if (known && table_ok) framing = beats != need;
    else unsure = 1'b1;

    if (known && table_ok && beats == need) begin
      case (op)
        OP_EM_ADD, OP_ACL_ADD: content_bad = !goto_allowed(t, int'(command.beats[1][22:20]));
        OP_ROUTE_ADD, OP_ROUTE_DELETE: begin
          int length = int'(command.argument() [22:16]);
          int limit = command.argument() [8] ? 64 : 32;
          content_bad = length > limit;
          if (op == OP_ROUTE_ADD && !goto_allowed(t, int'(command.beats[1][22:20])))
            content_bad = 1'b1;
        end
        OP_MISS_POLICY: begin
          content_bad = command.argument() [25:24] == 2'd3 ||
              !goto_allowed(t, int'(command.argument() [22:20]));
        end
        OP_KEY_SELECT: begin
          int first = int'(command.argument() [5:0]);
          int count = int'(command.argument() [11:8]);
          if (count < 1 || count > 8 || first + count > int'(KEY_BYTES[t])) content_bad = 1'b1;
          else begin
            for (int i = 0; i < count; i++) begin
              int select = int'(command.beats[1][8*i+:7]);
              if (!(select < int'(HV_BYTES + META_BYTES) || select == int'(KEY_SEL_ZERO)))
                content_bad = 1'b1;
            end
          end
        end
        default: ;
      endcase
    end
    unbuilt = (!acl_built && (op == OP_ACL_ADD || op == OP_ACL_DELETE || op == OP_ACL_MASK ||
                              op == OP_ACL_OWNER)) ||
        (!route_built && (op == OP_ROUTE_ADD || op == OP_ROUTE_DELETE));
    bad = !known || !table_ok || beats != need || content_bad || unbuilt;

    // a bad command is refused before any state check, in every state
    if (bad) begin
      allowed.push_back(STATUS_BAD_COMMAND);
      return;
    end

    case (kind)
      1: begin
        case (op)
          OP_BUNDLE_OPEN: allowed.push_back(state == BUNDLE_IDLE ? STATUS_OK : STATUS_BAD_STATE);
          OP_BUNDLE_COMMIT: begin
            case (state)
              BUNDLE_OPEN: allowed.push_back(STATUS_OK);
              BUNDLE_FAILED: allowed.push_back(STATUS_BUNDLE_FAILED);
              default: allowed.push_back(STATUS_BAD_STATE);
            endcase
          end
          default: allowed.push_back(state == BUNDLE_IDLE ? STATUS_BAD_STATE : STATUS_OK);
        endcase
      end
      2, 3: begin
        if (state == BUNDLE_IDLE) allowed.push_back(STATUS_BAD_STATE);
        else if (state == BUNDLE_FAILED) allowed.push_back(STATUS_BUNDLE_FAILED);
        else if (bundle_ops >= int'(LOG_DEPTH)) allowed.push_back(STATUS_LOG_FULL);
        else if (kind == 3) allowed.push_back(STATUS_OK);
        else begin
          dmt_rule rule = decode_rule(command);
          bit present = present_in_new(t, rule.id());
          bit is_add = op == OP_EM_ADD || op == OP_ACL_ADD || op == OP_ROUTE_ADD;
          if (is_add && present) allowed.push_back(STATUS_DUPLICATE);
          else if (!is_add && !present) allowed.push_back(STATUS_NOT_FOUND);
          else if (op == OP_EM_ADD) begin
            int used = slots_used(t);
            int blocked = em_pair_blocked(t, rule.key);
            if (blocked == 1) allowed.push_back(STATUS_TABLE_FULL);
            else if (used >= admission_limit[t]) begin
              allowed.push_back(STATUS_TABLE_FULL);
              if (bundle_freed_slot) allowed.push_back(STATUS_OK);
            end else begin
              allowed.push_back(STATUS_OK);
              if (used >= fill_threshold[t] || blocked < 0) allowed.push_back(STATUS_TABLE_FULL);
            end
          end else if (op == OP_ACL_ADD) begin
            int fits = acl_add_fits(t, rule);
            if (fits != 0) allowed.push_back(STATUS_OK);
            if (fits != 1) allowed.push_back(STATUS_TABLE_FULL);
          end else if (op == OP_ROUTE_ADD || op == OP_ROUTE_DELETE) begin
            int fits = route_fits(rule, is_add);
            if (fits != 0) allowed.push_back(STATUS_OK);
            if (fits != 1) allowed.push_back(STATUS_NO_RESOURCES);
          end else allowed.push_back(STATUS_OK);
        end
      end
      4: begin
        if (state != BUNDLE_IDLE) allowed.push_back(STATUS_BAD_STATE);
        else if (op == OP_KEY_SELECT)
          allowed.push_back(store[t].count() > 0 ? STATUS_BUSY : STATUS_OK);
        else if (op == OP_ACL_MASK) begin
          int mask_index = int'(command.argument() [2:0]);
          allowed.push_back(rules_under_mask(t, mask_index) > 0 ? STATUS_BUSY : STATUS_OK);
        end else begin
          int memory = int'(command.argument() [3:0]);
          int owner = acl_owner[t==1?0 : 1][memory];
          allowed.push_back(owner >= 0 && rules_under_mask(t, owner) > 0 ? STATUS_BUSY : STATUS_OK);
        end
      end
      default: allowed.push_back(STATUS_BAD_COMMAND);
    endcase
  endfunction

  function int rules_under_mask(int t, int mask_index);
    int count = 0;
    foreach (store[t].committed[id]) if (store[t].committed[id].mask_index == mask_index) count++;
    return count;
  endfunction

  // one command at its completion: judge the observed status, then apply the outcome
  function bit execute(dmt_command command, logic [7:0] observed, output logic [7:0] expected,
                       output string allowed_text);
    logic [7:0] allowed[$];
    bit framing;
    bit unsure;
    bit match = 1'b0;
    logic [7:0] op = command.opcode();
    int t = command.table_index();
    allowed_statuses(command, allowed, framing, unsure);
    allowed_text = "";
    foreach (allowed[i]) begin
      allowed_text = {allowed_text, i == 0 ? "" : " or ", status_name(allowed[i])};
      if (allowed[i] == observed) match = 1'b1;
    end
    expected = match ? observed : allowed[0];
    if (!match && state == BUNDLE_OPEN && (op == OP_ROUTE_ADD || op == OP_ROUTE_DELETE) &&
        (expected == STATUS_OK || expected == STATUS_NO_RESOURCES)) begin
      dmt_rule rule = decode_rule(command);
      bit fits = route_fits(rule, op == OP_ROUTE_ADD);
      $display("NOTE route table: the model %s for %s of %s", fits ? "places every array" :
               $sformatf("finds no block in memory %0d", route_live.failed_memory),
               op == OP_ROUTE_ADD ? "the add" : "the delete", rule.id());
    end
    if (op == OP_EM_ADD && expected == STATUS_TABLE_FULL && state == BUNDLE_OPEN && slots_used(
            t
        ) < admission_limit[t])
      table_full_below_limit++;
    if (op == OP_ACL_ADD && observed == STATUS_TABLE_FULL) acl_table_full[t==1?0 : 1]++;
    if (op == OP_EM_ADD && expected == STATUS_TABLE_FULL && state == BUNDLE_OPEN &&
        em_pair_blocked(t, decode_rule(command).key) == 1)
      em_pair_full++;

    if (op == OP_BUNDLE_COMMIT && open_commits.size() > 0) void'(open_commits.pop_front());
    if (framing) int_status[1] = 1'b1;
    if (unsure) framing_unsure = 1'b1;
    if (expected != STATUS_OK) int_status[2] = 1'b1;

    case (expected)
      STATUS_OK: begin
        case (op)
          OP_BUNDLE_OPEN: begin
            state = BUNDLE_OPEN;
            clear_bundle();
            route_open();
          end
          OP_BUNDLE_COMMIT: begin
            epoch++;
            epoch_start[epoch] = command.last_cycle + 4;
            for (int k = 0; k < int'(TABLE_COUNT); k++) store[k].commit(bundle_change[k], epoch);
            acl_close(1'b1);
            em_close(1'b1);
            route_close(1'b1);
            policy_history[epoch] = bundle_policy.copy();
            commit_count++;
            int_status[4] = 1'b1;
            last_commit_cycle = command.last_cycle;
            last_commit_ops = bundle_ops;
            close_bundle();
          end
          OP_BUNDLE_ABORT: begin
            abort_count++;
            acl_close(1'b0);
            em_close(1'b0);
            route_close(1'b0);
            close_bundle();
          end
          OP_MISS_POLICY: begin
            miss_policy_t policy;
            policy.action_ptr = command.argument() [19:0];
            policy.goto_table = command.argument() [22:20];
            policy.kind = miss_kind_e'(command.argument() [25:24]);
            bundle_policy.policy[t] = policy;
            bundle_ops++;
          end
          OP_KEY_SELECT: begin
            int first = int'(command.argument() [5:0]);
            int count = int'(command.argument() [11:8]);
            for (int i = 0; i < count; i++) key_select[t][first+i] = command.beats[1][8*i+:7];
          end
          OP_ACL_MASK:
          acl_mask[t==1?0 : 1][command.argument() [2:0]] = {
            command.beats[5], command.beats[4], command.beats[3], command.beats[2], command.beats[1]
          };
          OP_ACL_OWNER: begin
            acl_owner[t == 1 ? 0 : 1][command.argument()[3:0]] =
                command.argument()[7] ? -1 : int'(command.argument()[6:4]);
          end
          default: begin
            dmt_rule rule = decode_rule(command);
            string id = rule.id();
            bit is_add = op == OP_EM_ADD || op == OP_ACL_ADD || op == OP_ROUTE_ADD;
            if (is_add) begin
              if (rule.kind == KIND_ACL) acl_take(t, rule);
              bundle_change[t].rule[id] = rule;
              bundle_adds[t]++;
              if (rule.kind == KIND_EXACT) begin
                int pair = em_pair(t, rule.key);
                em_holders[t][pair] = em_holders[t].exists(pair) ? em_holders[t][pair] + 1 : 1;
                bundle_em_added[t].push_back(pair);
                if (pool[t].size() < 65536) pool[t].push_back(rule.key);
                recent[t].push_back(rule.key);
                if (recent[t].size() > 8) void'(recent[t].pop_front());
              end
            end else begin
              bit cancel = bundle_change[t].rule.exists(id) && bundle_change[t].rule[id] != null;
              if (cancel) bundle_freed_slot = 1'b1;
              if (rule.kind == KIND_EXACT) begin
                bundle_em_deleted[t].push_back(em_pair(t, rule.key));
                if (cancel) bundle_em_cancelled[t].push_back(em_pair(t, rule.key));
              end
              if (rule.kind == KIND_ACL) begin
                int a = t == 1 ? 0 : 1;
                if (cancel) acl_cancelled[a].push_back(bundle_change[t].rule[id]);
                else acl_released[a].push_back(store[t].committed[id]);
              end
              bundle_change[t].rule[id] = null;
            end
            if (rule.kind == KIND_LPM) begin
              route_apply(rule, is_add);
              bundle_route_ops++;
            end
            bundle_ops++;
          end
        endcase
      end
      STATUS_BUNDLE_FAILED: begin
        if (op == OP_BUNDLE_COMMIT && state == BUNDLE_FAILED) begin
          acl_close(1'b0);
          em_close(1'b0);
          route_close(1'b0);
          close_bundle();
        end
      end
      default: begin
        if (state == BUNDLE_OPEN && expected != STATUS_BAD_STATE) fail_bundle();
        if (op == OP_ROUTE_ADD || op == OP_ROUTE_DELETE) bundle_route_ops++;
      end
    endcase
    return match;
  endfunction

  function generation_t generation();
    return generation_t'(epoch);
  endfunction

  // registers: expected value and the bits that can be compared in a quiet period
  function bit register_expected(logic [15:0] address, output logic [31:0] value,
                                 output logic [31:0] compare);
    int offset = int'({address[15:2], 2'b00});
    value   = '0;
    compare = '1;
    if (offset == 'h000) value = 32'h444d_5431;
    else if (offset == 'h004) value = 32'h0001_0000;
    else if (offset == 'h008) begin
      value[0] = init_seen;
      if (!init_seen) compare[0] = 1'b0;
      value[6:4]   = state;
      value[26:16] = state == BUNDLE_OPEN ? 11'(bundle_ops) : '0;
      if (state == BUNDLE_FAILED) compare[26:16] = '0;
    end else if (offset == 'h00c) value[15:0] = generation();
    else if (offset == 'h010) begin
      value[5:0] = int_status;
      if (framing_unsure) compare[1] = 1'b0;
      if (!init_seen) compare[5] = 1'b0;
    end else if (offset == 'h014) value[5:0] = int_enable;
    else if (offset == 'h020) value = overrun_count;
    else if (offset == 'h024) value = commit_count;
    else if (offset == 'h028) value = abort_count;
    else if (offset == 'h02c) value = fail_count;
    else if (offset == 'h030) value = result_count;
    else if (offset == 'h034) value = drop_count;
    else if (offset == 'h038) value = punt_count;
    else if (offset >= 'h100 && offset < 'h160 && offset[3:0] <= 4'h8) begin
      int t = (offset - 'h100) / 16;
      case (offset[3:0])
        4'h0: value = lookup_count[t];
        4'h4: value = hit_count[t];
        default: value = miss_count[t];
      endcase
    end else if (offset >= 'h200 && offset < 'h260 && offset[3:0] <= 4'h4) begin
      int t = (offset - 'h200) / 16;
      if (offset[3:0] == 4'h0) begin
        if (TABLE_KIND[t] == KIND_EXACT) begin
          value[15:0] = 16'(slots_used(t));
          if (state == BUNDLE_FAILED || (state == BUNDLE_OPEN && bundle_freed_slot)) compare = '0;
        end else begin
          bit built = TABLE_KIND[t] == KIND_ACL ? acl_built : route_built;
          value[15:0] = built ? 16'(store[t].count()) : '0;
          if (built && state != BUNDLE_IDLE) compare = '0;
        end
      end else begin
        // exact-match stash use depends on the cuckoo search: only its width is checked,
        // and that it is zero when the table is empty
        if (TABLE_KIND[t] == KIND_ACL && acl_built && acl_exact[t==1?0 : 1] && state == BUNDLE_IDLE)
          value[4:0] = 5'(acl_stash_used[t==1?0 : 1]);
        else if (TABLE_KIND[t] == KIND_EXACT && state == BUNDLE_IDLE && store[t].count() == 0)
          value = '0;
        else if (TABLE_KIND[t] == KIND_EXACT || (TABLE_KIND[t] == KIND_ACL && acl_built))
          compare = 32'hffff_ffe0;
      end
    end else if (offset >= 'h300 && offset < 'h340) begin
      int a = (offset - 'h300) / 32;
      int m = ((offset - 'h300) % 32) / 4;
      if (acl_built) begin
        value[15:0] = 16'(rules_under_mask(a == 0 ? 1 : 5, m));
        if (state != BUNDLE_IDLE) compare = '0;
      end
    end else if ((offset >= 'h380 && offset < 'h3a0) || offset == 'h3a0) begin
      // exact at rest; inside a bundle only once a later command has started
      if (route_built) begin
        value[15:0] = 16'(route_free(offset == 'h3a0 ? 8 : (offset - 'h380) / 4));
        if (state != BUNDLE_IDLE) compare = 32'hffff_0000;
      end
    end else return 1'b0;
    return 1'b1;
  endfunction

  function logic [15:0] random_register_address(bit mapped);
    logic [15:0] address;
    logic [31:0] value;
    logic [31:0] compare;
    do begin
      address = 16'($urandom_range(0, 'h3ff));
      if ($urandom_range(0, 9) == 0) address = 16'($urandom());
    end while (register_expected(
        address, value, compare
    ) != mapped);
    return address;
  endfunction
endclass
