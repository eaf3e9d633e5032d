// unit testbench of the route table: lookup engine and route update sub-unit
// against a longest-prefix reference kept as a rule list per VRF and family
module tb_lpm;

  import dmt_pkg::*;
  import dmt_lpm_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 30_000_000;
  localparam int unsigned PIPE = LPM_LOOKUP_CYCLES + 1;
  localparam int unsigned DRAIN = 40;
  // reserve blocks of unused sizes are freed after the walk, at most two cycles each
  localparam int unsigned SETTLE = 2 * (LPM_RESULT_ORDER_MAX + 2);
  localparam int unsigned MEMORIES = LPM_LEVELS + 1;

  typedef bit [LPM_LENGTH_W+LPM_ADDRESS_W-1:0] route_key_t;

  // ------------------------------------------------------------------
  // design
  // ------------------------------------------------------------------

  logic                                                            clk;
  logic                                                            rst_n;

  logic                                                            seq_lpm_lookup_valid;
  logic                                                            seq_lpm_gen_parity;
  logic              [                 79:0]                       kb_lpm_key;
  logic                                                            bundle_lpm_flag_parity;
  logic                                                            lpm_seq_hit;
  action_t                                                         lpm_seq_action;

  logic              [       LPM_LEVELS-1:0]                       node_req_valid;
  logic              [       LPM_LEVELS-1:0]                       node_req_ready;
  lpm_node_req_t     [       LPM_LEVELS-1:0]                       node_req;
  logic              [       LPM_LEVELS-1:0]                       node_rsp_valid;
  lpm_node_t         [       LPM_LEVELS-1:0]                       node_rsp;
  logic                                                            result_req_valid;
  logic                                                            result_req_ready;
  lpm_result_req_t                                                 result_req;
  logic                                                            result_rsp_valid;
  action_t                                                         result_rsp;
  lpm_root_index_t                                                 root_index;
  lpm_root_t                                                       root;
  logic                                                            root_write;
  lpm_root_pointer_t                                               root_pending;
  logic                                                            root_flip;
  logic                                                            root_discard;
  logic                                                            lpm_init_done;

  logic                                                            upd_lpm_start;
  command_t                                                        upd_lpm_command;
  logic                                                            upd_lpm_log_full;
  logic                                                            lpm_upd_idle;
  logic                                                            lpm_upd_done;
  status_e                                                         lpm_upd_status;
  logic                                                            lpm_upd_log_append;
  log_record_t                                                     lpm_upd_log_record;
  logic                                                            upd_lpm_walk_valid;
  logic                                                            lpm_upd_walk_ready;
  walk_write_t                                                     upd_lpm_walk_write;
  logic                                                            bundle_lpm_flip;
  logic                                                            bundle_lpm_discard;
  logic              [LPM_ROUTE_COUNT_W-1:0]                       route_count;
  logic              [       LPM_LEVELS-1:0][LPM_FREE_COUNT_W-1:0] free_nodes;
  logic              [ LPM_FREE_COUNT_W-1:0]                       free_results;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  dmt_lpm_engine u_engine (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .seq_lpm_lookup_valid    (seq_lpm_lookup_valid),
      .seq_lpm_gen_parity      (seq_lpm_gen_parity),
      .kb_lpm_key              (kb_lpm_key),
      .bundle_lpm_flag_parity  (bundle_lpm_flag_parity),
      .lpm_seq_hit             (lpm_seq_hit),
      .lpm_seq_action          (lpm_seq_action),
      .upd_lpm_node_req_valid  (node_req_valid),
      .lpm_upd_node_req_ready  (node_req_ready),
      .upd_lpm_node_req        (node_req),
      .lpm_upd_node_rsp_valid  (node_rsp_valid),
      .lpm_upd_node_rsp        (node_rsp),
      .upd_lpm_result_req_valid(result_req_valid),
      .lpm_upd_result_req_ready(result_req_ready),
      .upd_lpm_result_req      (result_req),
      .lpm_upd_result_rsp_valid(result_rsp_valid),
      .lpm_upd_result_rsp      (result_rsp),
      .upd_lpm_root_index      (root_index),
      .lpm_upd_root            (root),
      .upd_lpm_root_write      (root_write),
      .upd_lpm_root_pending    (root_pending),
      .upd_lpm_root_flip       (root_flip),
      .upd_lpm_root_discard    (root_discard),
      .lpm_init_done           (lpm_init_done)
  );

  dmt_lpm_update u_update (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .upd_lpm_start           (upd_lpm_start),
      .upd_lpm_command         (upd_lpm_command),
      .upd_lpm_log_full        (upd_lpm_log_full),
      .lpm_upd_idle            (lpm_upd_idle),
      .lpm_upd_done            (lpm_upd_done),
      .lpm_upd_status          (lpm_upd_status),
      .lpm_upd_log_append      (lpm_upd_log_append),
      .lpm_upd_log_record      (lpm_upd_log_record),
      .upd_lpm_walk_valid      (upd_lpm_walk_valid),
      .lpm_upd_walk_ready      (lpm_upd_walk_ready),
      .upd_lpm_walk_write      (upd_lpm_walk_write),
      .bundle_lpm_flip         (bundle_lpm_flip),
      .bundle_lpm_discard      (bundle_lpm_discard),
      .upd_lpm_node_req_valid  (node_req_valid),
      .lpm_upd_node_req_ready  (node_req_ready),
      .upd_lpm_node_req        (node_req),
      .lpm_upd_node_rsp_valid  (node_rsp_valid),
      .lpm_upd_node_rsp        (node_rsp),
      .upd_lpm_result_req_valid(result_req_valid),
      .lpm_upd_result_req_ready(result_req_ready),
      .upd_lpm_result_req      (result_req),
      .lpm_upd_result_rsp_valid(result_rsp_valid),
      .lpm_upd_result_rsp      (result_rsp),
      .upd_lpm_root_index      (root_index),
      .lpm_upd_root            (root),
      .upd_lpm_root_write      (root_write),
      .upd_lpm_root_pending    (root_pending),
      .upd_lpm_root_flip       (root_flip),
      .upd_lpm_root_discard    (root_discard),
      .lpm_upd_route_count     (route_count),
      .lpm_upd_free_nodes      (free_nodes),
      .lpm_upd_free_results    (free_results)
  );

  // ------------------------------------------------------------------
  // reference: committed and new rule sets, one list per root
  // ------------------------------------------------------------------

  string           test_name;
  int unsigned     errors;
  longint unsigned cycle;

  action_t         committed          [LPM_ROOTS] [route_key_t];
  action_t         new_set            [LPM_ROOTS] [route_key_t];
  int unsigned     committed_routes;
  int unsigned     new_routes;

  generation_t     generation;
  generation_t     owner;
  bit              bundle_open;
  bit              bundle_failed;
  log_record_t     log_records        [        $];
  bit              force_log_full;
  bit              verbose;

  // figures
  int unsigned     lookups_checked;
  int unsigned     lookups_hit;
  int unsigned     ops_done           [ status_e];
  longint unsigned add_cycles;
  int unsigned     add_count;
  longint unsigned delete_cycles;
  int unsigned     delete_count;
  int unsigned     op_cycles_max;
  int unsigned     capacity_routes;
  int unsigned     capacity_routes_v6;
  int unsigned     sweeps;
  int unsigned     rollbacks;
  int unsigned     reserve_takes;
  int unsigned     trimmed_takes;
  lpm_blocks_t     last_blocks;
  bit              walk_gaps = 1'b1;
  int unsigned     walk_records;
  longint unsigned walk_cycles;

  function automatic int unsigned length_max(bit family);
    return family ? LPM_IPV6_LENGTH_MAX : LPM_IPV4_LENGTH_MAX;
  endfunction

  function automatic bit [LPM_ADDRESS_W-1:0] prefix_mask(int unsigned length);
    return (length == 0) ? '0 : ~({LPM_ADDRESS_W{1'b1}} >> length);
  endfunction

  function automatic route_key_t make_key(int unsigned length, bit [LPM_ADDRESS_W-1:0] prefix);
    return {LPM_LENGTH_W'(length), prefix & prefix_mask(length)};
  endfunction

  function automatic int unsigned root_of(int unsigned vrf, bit family);
    return vrf * 2 + family;
  endfunction

  // longest match by a linear scan of the root's rule list
  function automatic bit reference_lookup(int unsigned root_number, bit [LPM_ADDRESS_W-1:0] address,
                                          output action_t action);
    int best_length;
    route_key_t key;
    best_length = -1;
    action = '0;
    for (
        bit more = committed[root_number].first(key); more; more = committed[root_number].next(key)
    ) begin
      int unsigned length;
      bit [LPM_ADDRESS_W-1:0] prefix;
      length = key[LPM_ADDRESS_W+:LPM_LENGTH_W];
      prefix = key[LPM_ADDRESS_W-1:0];
      if (int'(length) > best_length && ((address ^ prefix) & prefix_mask(length)) == '0) begin
        best_length = length;
        action = committed[root_number][key];
      end
    end
    return best_length >= 0;
  endfunction

  // ------------------------------------------------------------------
  // lookups every second cycle, checked against the generation they entered under
  // ------------------------------------------------------------------

  bit          lookup_enable;
  int unsigned lookup_percent;
  int unsigned lookup_roots   [   $];
  bit          expect_valid   [PIPE];
  bit          expect_hit     [PIPE];
  action_t     expect_action  [PIPE];
  int unsigned lookup_slot;

  function automatic bit [LPM_ADDRESS_W-1:0] lookup_address(int unsigned root_number);
    bit [LPM_ADDRESS_W-1:0] address;
    route_key_t key;
    address = {$urandom, $urandom};
    if (committed[root_number].num() != 0 && $urandom_range(9, 0) < 8) begin
      int unsigned pick;
      int unsigned index;
      pick  = $urandom_range(committed[root_number].num() - 1, 0);
      index = 0;
      for (
          bit more = committed[root_number].first(key);
          more;
          more = committed[root_number].next(key)
      ) begin
        if (index == pick) begin
          int unsigned length;
          length = key[LPM_ADDRESS_W+:LPM_LENGTH_W];
          address = (key[LPM_ADDRESS_W-1:0] & prefix_mask(length)) |
              (address & ~prefix_mask(length));
          // sometimes step just past the prefix, to probe its edge
          if ($urandom_range(3, 0) == 0 && length > 0 && length < LPM_ADDRESS_W) begin
            address = address ^ (64'h1 << (LPM_ADDRESS_W - 1 - length));
          end
          break;
        end
        index++;
      end
    end
    return address;
  endfunction

  always @(posedge clk) begin
    int unsigned slot_out;
    int unsigned lookup_draw;
    cycle <= cycle + 1;
    lookup_slot = (lookup_slot + 1) % PIPE;
    slot_out = lookup_slot;

    // check the result of the key driven PIPE edges ago
    if (rst_n) begin
      if (expect_valid[slot_out]) begin
        lookups_checked++;
        if (lpm_seq_hit !== expect_hit[slot_out] ||
            (expect_hit[slot_out] && lpm_seq_action !== expect_action[slot_out])) begin
          errors++;
          if (errors < 20) begin
            $error("lookup mismatch at cycle %0d: hit %b action %h, expected hit %b action %h",
                   cycle, lpm_seq_hit, lpm_seq_action, expect_hit[slot_out],
                   expect_action[slot_out]);
          end
        end
        if (expect_hit[slot_out]) begin
          lookups_hit++;
        end
      end else if (lpm_seq_hit !== 1'b0) begin
        errors++;
        $error("hit without lookup at cycle %0d", cycle);
      end
    end
    expect_valid[slot_out] = 1'b0;

    // next key, never in two consecutive cycles
    seq_lpm_lookup_valid <= 1'b0;
    lookup_draw = $urandom_range(99, 0);
    if (rst_n && lookup_enable && !seq_lpm_lookup_valid && lookup_roots.size() != 0 &&
        lookup_draw < lookup_percent) begin
      int unsigned root_number;
      bit [LPM_ADDRESS_W-1:0] address;
      action_t action;
      bit hit;
      if ($urandom_range(19, 0) == 0) begin
        root_number = $urandom_range(LPM_ROOTS - 1, 0);
      end else begin
        root_number = lookup_roots[$urandom_range(lookup_roots.size()-1, 0)];
      end
      address = lookup_address(root_number);
      hit = reference_lookup(root_number, address, action);
      seq_lpm_lookup_valid <= 1'b1;
      seq_lpm_gen_parity <= generation[0];
      kb_lpm_key <= {address, 7'($urandom), 1'(root_number), 8'(root_number >> 1)};
      expect_valid[slot_out] = 1'b1;
      expect_hit[slot_out] = hit;
      expect_action[slot_out] = action;
    end
  end

  // ------------------------------------------------------------------
  // update engine and bundle controller stand-ins
  // ------------------------------------------------------------------

  function automatic action_t random_action();
    action_t   action;
    table_id_t gotos  [3] = '{3'd4, 3'd5, 3'd7};
    action.goto_table = gotos[$urandom_range(2, 0)];
    action.meta_value = $urandom;
    action.meta_mask  = $urandom;
    action.action_ptr = ACTION_PTR_W'($urandom);
    return action;
  endfunction

  function automatic command_t route_command(bit add, int unsigned vrf, bit family,
                                             int unsigned length, bit [LPM_ADDRESS_W-1:0] prefix,
                                             action_t action);
    command_t command;
    bit [LPM_ADDRESS_W-1:0] address_beat;
    command = '0;
    // bits past the length are ignored by the block, so fill them with noise
    address_beat = (prefix & prefix_mask(length)) | ({$urandom, $urandom} & ~prefix_mask(length));
    command.beat_count = add ? 4 : 2;
    command.header.opcode = add ? OP_ROUTE_ADD : OP_ROUTE_DELETE;
    command.header.table_id = 3;
    command.header.tag = 16'($urandom);
    command.header.argument = {9'($urandom), 7'(length), 7'($urandom), family, 8'(vrf)};
    if (add) begin
      command.payload[0] = {41'($urandom), action.goto_table, action.action_ptr};
      command.payload[1] = {action.meta_mask, action.meta_value};
      command.payload[2] = address_beat;
    end else begin
      command.payload[0] = address_beat;
    end
    return command;
  endfunction

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // one command to the sub-unit; returns its status
  task automatic issue(input command_t command, output status_e status, output int unsigned took);
    longint unsigned start;
    upd_lpm_log_full <= force_log_full || log_records.size() >= LOG_DEPTH;
    upd_lpm_command <= command;
    upd_lpm_start <= 1'b1;
    @(posedge clk);
    start = cycle;
    upd_lpm_start <= 1'b0;
    do @(posedge clk); while (!lpm_upd_done);
    took   = int'(cycle - start);
    status = lpm_upd_status;
    if (lpm_upd_log_append) begin
      log_records.push_back(lpm_upd_log_record);
      last_blocks = lpm_blocks_t'(lpm_upd_log_record.entry.key[LPM_BLOCKS_W-1:0]);
      if (last_blocks.allocated_reserve != '0) reserve_takes++;
      if (last_blocks.allocated_trimmed != '0) trimmed_takes++;
    end
    if ((status == STATUS_OK) != lpm_upd_log_append) begin
      errors++;
      $error("log append %b with status %s", lpm_upd_log_append, status.name());
    end
    if (ops_done.exists(status)) ops_done[status]++;
    else ops_done[status] = 1;
  endtask

  task automatic present_walk(bit sweep);
    longint unsigned start;
    start = cycle;
    foreach (log_records[i]) begin
      walk_write_t walk;
      walk = '0;
      walk.kind = log_records[i].kind;
      walk.entry = log_records[i].entry;
      walk.entry.flags = sweep ? FLAGS_ACTIVE : FLAGS_EMPTY;
      if (walk_gaps) repeat ($urandom_range(1, 0)) @(posedge clk);
      upd_lpm_walk_write <= walk;
      upd_lpm_walk_valid <= 1'b1;
      do @(posedge clk); while (!lpm_upd_walk_ready);
      upd_lpm_walk_valid <= 1'b0;
    end
    if (!walk_gaps) begin
      walk_records = log_records.size();
      walk_cycles  = cycle - start;
    end
    @(posedge clk);
  endtask

  task automatic bundle_open_task();
    if (bundle_open) begin
      $fatal(1, "testbench: open while open");
    end
    owner = generation + 1'b1;
    bundle_lpm_flag_parity <= owner[0];
    bundle_open   = 1'b1;
    bundle_failed = 1'b0;
    log_records.delete();
    @(posedge clk);
  endtask

  task automatic rollback();
    present_walk(1'b0);
    bundle_lpm_discard <= 1'b1;
    @(posedge clk);
    bundle_lpm_discard <= 1'b0;
    wait_cycles(SETTLE);
    new_set = committed;
    new_routes = committed_routes;
    log_records.delete();
    rollbacks++;
  endtask

  task automatic bundle_commit();
    if (!bundle_failed) begin
      // commit point: new packets carry the new generation
      generation = generation + 1'b1;
      committed = new_set;
      committed_routes = new_routes;
      wait_cycles(DRAIN);
      present_walk(1'b1);
      bundle_lpm_flip <= 1'b1;
      @(posedge clk);
      bundle_lpm_flip <= 1'b0;
      wait_cycles(SETTLE);
      sweeps++;
    end
    bundle_open = 1'b0;
    log_records.delete();
    check_free_state("commit");
  endtask

  task automatic bundle_abort();
    if (!bundle_failed) begin
      rollback();
    end
    bundle_open = 1'b0;
    check_free_state("abort");
  endtask

  // a route operation inside the open bundle, checked against the new set
  task automatic route_operation(input bit add, input int unsigned vrf, input bit family,
                                 input int unsigned length, input bit [LPM_ADDRESS_W-1:0] prefix,
                                 input action_t action, output status_e status);
    route_key_t key;
    int unsigned root_number;
    status_e expected;
    int unsigned took;
    bit bad;
    bit log_full;
    root_number = root_of(vrf, family);
    key = make_key(length, prefix);
    bad = length > length_max(family) || (add && !(action.goto_table inside {3'd4, 3'd5, 3'd7}));
    if (bundle_failed) begin
      status = STATUS_BUNDLE_FAILED;
      return;
    end
    // judged before the operation appends its own record
    log_full = force_log_full || log_records.size() >= LOG_DEPTH;
    issue(route_command(add, vrf, family, length, prefix, action), status, took);
    if (verbose) begin
      $display("%0d: route %s vrf %0d family %0d /%0d %h: %s in %0d cycles", cycle,
               add ? "add" : "delete", vrf, family, length, prefix, status.name(), took);
    end
    if (bad) expected = STATUS_BAD_COMMAND;
    else if (log_full) expected = STATUS_LOG_FULL;
    else if (add && new_set[root_number].exists(key)) expected = STATUS_DUPLICATE;
    else if (!add && !new_set[root_number].exists(key)) expected = STATUS_NOT_FOUND;
    else expected = STATUS_OK;
    if (status != expected && !(status == STATUS_NO_RESOURCES && expected == STATUS_OK)) begin
      errors++;
      $error("route %s vrf %0d family %0d /%0d %h: status %s, expected %s", add ? "add" : "delete",
             vrf, family, length, prefix, status.name(), expected.name());
    end
    if (status == STATUS_OK) begin
      if (add) begin
        new_set[root_number][key] = action;
        new_routes++;
        add_cycles += took;
        add_count++;
      end else begin
        new_set[root_number].delete(key);
        new_routes--;
        delete_cycles += took;
        delete_count++;
      end
      if (took > op_cycles_max) op_cycles_max = took;
    end else begin
      // a failed operation fails the bundle, whose rollback runs at once
      bundle_failed = 1'b1;
      rollback();
    end
    @(posedge clk);
    if (route_count !== LPM_ROUTE_COUNT_W'(new_routes)) begin
      errors++;
      $error("route count %0d, expected %0d", route_count, new_routes);
    end
  endtask

  // ------------------------------------------------------------------
  // expected free state: block sizes of the committed trie, by level
  // ------------------------------------------------------------------

  function automatic int unsigned block_size(int unsigned count);
    int unsigned size;
    size = 1;
    while (size < count) size = size * 2;
    return size;
  endfunction

  function automatic int unsigned target_level(int unsigned length);
    return (length == 0) ? 0 : (length - 1) / LPM_STRIDE;
  endfunction

  typedef bit [LPM_ROOT_INDEX_W+LPM_LEVEL_W+LPM_ADDRESS_W-1:0] node_key_t;

  function automatic node_key_t node_key(int unsigned root_number, int unsigned level,
                                         bit [LPM_ADDRESS_W-1:0] prefix);
    return {
      LPM_ROOT_INDEX_W'(root_number), LPM_LEVEL_W'(level), prefix & prefix_mask(LPM_STRIDE * level)
    };
  endfunction

  task automatic expected_usage(output int unsigned used[MEMORIES]);
    int unsigned children[node_key_t];
    int unsigned results[node_key_t];
    bit nodes[node_key_t];
    bit sizes[MEMORIES][int unsigned];
    route_key_t key;
    foreach (used[m]) used[m] = 0;
    for (int unsigned r = 0; r < LPM_ROOTS; r++) begin
      for (bit more = committed[r].first(key); more; more = committed[r].next(key)) begin
        int unsigned length;
        bit [LPM_ADDRESS_W-1:0] prefix;
        length = key[LPM_ADDRESS_W+:LPM_LENGTH_W];
        prefix = key[LPM_ADDRESS_W-1:0];
        for (int unsigned level = 0; level <= target_level(length); level++) begin
          nodes[node_key(r, level, prefix)] = 1'b1;
        end
        if (results.exists(node_key(r, target_level(length), prefix))) begin
          results[node_key(r, target_level(length), prefix)]++;
        end else begin
          results[node_key(r, target_level(length), prefix)] = 1;
        end
      end
    end
    foreach (nodes[node]) begin
      int unsigned level;
      level = node[LPM_ADDRESS_W+:LPM_LEVEL_W];
      if (level == 0) begin
        used[0]++;
      end else begin
        node_key_t parent;
        parent = {
          node[LPM_ADDRESS_W+LPM_LEVEL_W+:LPM_ROOT_INDEX_W],
          LPM_LEVEL_W'(level - 1),
          node[LPM_ADDRESS_W-1:0] & prefix_mask(LPM_STRIDE * (level - 1))
        };
        if (children.exists(parent)) children[parent]++;
        else children[parent] = 1;
      end
    end
    foreach (children[node]) begin
      used[node[LPM_ADDRESS_W+:LPM_LEVEL_W]+1] += block_size(children[node]);
      sizes[node[LPM_ADDRESS_W+:LPM_LEVEL_W]+1][block_size(children[node])] = 1'b1;
    end
    foreach (results[node]) begin
      used[LPM_LEVELS] += block_size(results[node]);
      sizes[LPM_LEVELS][block_size(results[node])] = 1'b1;
    end
    // one reserve block of every size the committed set uses, except at level 0
    for (int unsigned m = 1; m < MEMORIES; m++) begin
      foreach (sizes[m][size]) used[m] += size;
    end
  endtask

  function automatic int unsigned capacity(int unsigned memory);
    if (memory == LPM_LEVELS) return LPM_RESULTS;
    return (memory == 0) ? LPM_LEVEL0_NODES : LPM_LEVEL_NODES;
  endfunction

  function automatic int unsigned free_of(int unsigned memory);
    return (memory == LPM_LEVELS) ? free_results : free_nodes[memory];
  endfunction

  task automatic check_free_state(string where);
    int unsigned used[MEMORIES];
    expected_usage(used);
    for (int unsigned m = 0; m < MEMORIES; m++) begin
      if (free_of(m) != capacity(m) - used[m]) begin
        errors++;
        $error("after %s: memory %0d has %0d free, expected %0d", where, m, free_of(m), capacity(m
               ) - used[m]);
      end
    end
    if (route_count !== LPM_ROUTE_COUNT_W'(committed_routes)) begin
      errors++;
      $error("after %s: route count %0d, expected %0d", where, route_count, committed_routes);
    end
  endtask

  // least free share over the memories, in percent, from the reference trie
  task automatic tightest_memory(output int unsigned percent, output int unsigned memory);
    int unsigned used[MEMORIES];
    expected_usage(used);
    percent = 100;
    memory  = 0;
    for (int unsigned m = 0; m < MEMORIES; m++) begin
      if ((capacity(m) - used[m]) * 100 / capacity(m) < percent) begin
        percent = (capacity(m) - used[m]) * 100 / capacity(m);
        memory  = m;
      end
    end
  endtask

  // ------------------------------------------------------------------
  // route generators
  // ------------------------------------------------------------------

  typedef struct {
    int unsigned vrf;
    bit family;
    int unsigned length;
    bit [LPM_ADDRESS_W-1:0] prefix;
  } route_t;

  function automatic route_t random_route(int unsigned vrf_count);
    route_t route;
    int unsigned root_number;
    route_key_t key;
    route.vrf = $urandom_range(vrf_count - 1, 0);
    route.family = $urandom_range(1, 0);
    root_number = root_of(route.vrf, route.family);
    route.prefix = {$urandom, $urandom};
    case ($urandom_range(
        9, 0
    ))
      0: route.length = 0;
      1, 2: route.length = $urandom_range(length_max(route.family), 1);
      3, 4: route.length = LPM_STRIDE * $urandom_range(length_max(route.family) / LPM_STRIDE, 1);
      default: route.length = $urandom_range(length_max(route.family), 1);
    endcase
    // grow from or cover an existing route, so prefixes nest
    if (new_set[root_number].num() != 0 && $urandom_range(1, 0) == 1) begin
      int unsigned pick;
      int unsigned index;
      pick  = $urandom_range(new_set[root_number].num() - 1, 0);
      index = 0;
      for (
          bit more = new_set[root_number].first(key); more; more = new_set[root_number].next(key)
      ) begin
        if (index == pick) begin
          int unsigned length;
          length = key[LPM_ADDRESS_W+:LPM_LENGTH_W];
          if (length <= route.length) begin
            route.prefix = (key[LPM_ADDRESS_W-1:0] & prefix_mask(length)) |
                (route.prefix & ~prefix_mask(length));
          end else begin
            route.prefix = key[LPM_ADDRESS_W-1:0];
          end
          break;
        end
        index++;
      end
    end
    route.prefix &= prefix_mask(route.length);
    return route;
  endfunction

  function automatic bit pick_existing(output route_t route);
    int unsigned roots[$];
    route_key_t  key;
    for (int unsigned r = 0; r < LPM_ROOTS; r++) begin
      if (new_set[r].num() != 0) roots.push_back(r);
    end
    if (roots.size() == 0) return 1'b0;
    begin
      int unsigned root_number;
      int unsigned pick;
      int unsigned index;
      root_number = roots[$urandom_range(roots.size()-1, 0)];
      pick = $urandom_range(new_set[root_number].num() - 1, 0);
      index = 0;
      for (
          bit more = new_set[root_number].first(key); more; more = new_set[root_number].next(key)
      ) begin
        if (index == pick) begin
          route.vrf = root_number / 2;
          route.family = root_number % 2;
          route.length = key[LPM_ADDRESS_W+:LPM_LENGTH_W];
          route.prefix = key[LPM_ADDRESS_W-1:0];
          break;
        end
        index++;
      end
    end
    return 1'b1;
  endfunction

  task automatic add_route(route_t route, output status_e status);
    route_operation(1'b1, route.vrf, route.family, route.length, route.prefix, random_action(),
                    status);
  endtask

  task automatic delete_route(route_t route, output status_e status);
    route_operation(1'b0, route.vrf, route.family, route.length, route.prefix, '0, status);
  endtask

  task automatic use_roots(int unsigned vrf_count);
    lookup_roots.delete();
    for (int unsigned r = 0; r < 2 * vrf_count; r++) lookup_roots.push_back(r);
  endtask

  // ------------------------------------------------------------------
  // phases
  // ------------------------------------------------------------------

  task automatic expect_status(status_e status, status_e expected, string what);
    if (status != expected) begin
      errors++;
      $error("%s: status %s, expected %s", what, status.name(), expected.name());
    end
  endtask

  // covering prefixes, the default route, statuses and their order
  task automatic phase_directed();
    status_e status;
    route_t  route;
    action_t action;
    use_roots(4);
    bundle_open_task();
    route = '{vrf: 1, family: 0, length: 0, prefix: '0};
    add_route(route, status);
    expect_status(status, STATUS_OK, "default route");
    route = '{vrf: 1, family: 0, length: 8, prefix: 64'h0a00_0000_0000_0000};
    add_route(route, status);
    route = '{vrf: 1, family: 0, length: 16, prefix: 64'h0a01_0000_0000_0000};
    add_route(route, status);
    route = '{vrf: 1, family: 0, length: 24, prefix: 64'h0a01_0200_0000_0000};
    add_route(route, status);
    route = '{vrf: 1, family: 0, length: 32, prefix: 64'h0a01_0203_0000_0000};
    add_route(route, status);
    route = '{vrf: 1, family: 0, length: 25, prefix: 64'h0a01_0280_0000_0000};
    add_route(route, status);
    route = '{vrf: 1, family: 1, length: 64, prefix: 64'h2001_0db8_0000_0001};
    add_route(route, status);
    route = '{vrf: 1, family: 1, length: 0, prefix: '0};
    add_route(route, status);
    route = '{vrf: 1, family: 1, length: 48, prefix: 64'h2001_0db8_0000_0000};
    add_route(route, status);
    route = '{vrf: 1, family: 1, length: 57, prefix: 64'h2001_0db8_0000_0080};
    add_route(route, status);
    bundle_commit();
    expect_status(status, STATUS_OK, "directed adds");
    wait_cycles(400);

    // remove covering prefixes and the default route
    bundle_open_task();
    route = '{vrf: 1, family: 0, length: 16, prefix: 64'h0a01_0000_0000_0000};
    delete_route(route, status);
    expect_status(status, STATUS_OK, "delete /16");
    route = '{vrf: 1, family: 0, length: 0, prefix: '0};
    delete_route(route, status);
    expect_status(status, STATUS_OK, "delete default");
    route = '{vrf: 1, family: 1, length: 48, prefix: 64'h2001_0db8_0000_0000};
    delete_route(route, status);
    route = '{vrf: 1, family: 0, length: 32, prefix: 64'h0a01_0203_0000_0000};
    delete_route(route, status);
    bundle_commit();
    wait_cycles(400);

    // delete and re-add in one bundle, add then delete in one bundle
    bundle_open_task();
    route = '{vrf: 1, family: 0, length: 24, prefix: 64'h0a01_0200_0000_0000};
    delete_route(route, status);
    expect_status(status, STATUS_OK, "delete before re-add");
    add_route(route, status);
    expect_status(status, STATUS_OK, "re-add");
    route = '{vrf: 2, family: 1, length: 33, prefix: 64'hfe80_0000_8000_0000};
    add_route(route, status);
    delete_route(route, status);
    expect_status(status, STATUS_OK, "delete of an add of the bundle");
    delete_route(route, status);
    expect_status(status, STATUS_NOT_FOUND, "second delete");
    bundle_commit();
    wait_cycles(400);

    // duplicate fails the bundle and rolls back what it did
    bundle_open_task();
    route = '{vrf: 3, family: 0, length: 20, prefix: 64'hc0a8_0000_0000_0000};
    add_route(route, status);
    route = '{vrf: 1, family: 0, length: 8, prefix: 64'h0a00_0000_0000_0000};
    add_route(route, status);
    expect_status(status, STATUS_DUPLICATE, "duplicate");
    add_route(route, status);
    expect_status(status, STATUS_BUNDLE_FAILED, "after failure");
    bundle_commit();
    wait_cycles(200);

    // malformed routes: length past the family, goto not later
    bundle_open_task();
    route = '{vrf: 0, family: 0, length: 33, prefix: '0};
    add_route(route, status);
    expect_status(status, STATUS_BAD_COMMAND, "IPv4 /33");
    bundle_abort();
    bundle_open_task();
    route = '{vrf: 0, family: 1, length: 65, prefix: '0};
    delete_route(route, status);
    expect_status(status, STATUS_BAD_COMMAND, "IPv6 /65");
    bundle_abort();
    bundle_open_task();
    action = random_action();
    action.goto_table = 3'd3;
    route_operation(1'b1, 0, 0, 8, 64'h0b00_0000_0000_0000, action, status);
    expect_status(status, STATUS_BAD_COMMAND, "goto 3");
    bundle_abort();
    bundle_open_task();
    action.goto_table = 3'd6;
    route_operation(1'b1, 0, 0, 8, 64'h0b00_0000_0000_0000, action, status);
    expect_status(status, STATUS_BAD_COMMAND, "goto 6");
    bundle_abort();

    // log full comes after bad command and before duplicate
    bundle_open_task();
    force_log_full = 1'b1;
    route = '{vrf: 1, family: 0, length: 8, prefix: 64'h0a00_0000_0000_0000};
    add_route(route, status);
    expect_status(status, STATUS_LOG_FULL, "log full before duplicate");
    bundle_abort();
    bundle_open_task();
    route = '{vrf: 0, family: 0, length: 40, prefix: '0};
    add_route(route, status);
    expect_status(status, STATUS_BAD_COMMAND, "bad command before log full");
    force_log_full = 1'b0;
    bundle_abort();
    wait_cycles(200);

    // a result array copied into a private block and then outgrowing it: the
    // rollback and the sweep each free both blocks once
    bundle_open_task();
    route = '{vrf: 6, family: 0, length: 24, prefix: 64'h0a14_0100_0000_0000};
    add_route(route, status);
    bundle_commit();
    for (int unsigned closing = 0; closing < 2; closing++) begin
      bundle_open_task();
      for (int unsigned x = 2; x < 4; x++) begin
        route.prefix = {8'h0a, 8'h14, 8'(x), 40'd0};
        add_route(route, status);
        expect_status(status, STATUS_OK, "outgrown private array");
      end
      if (closing == 0) bundle_abort();
      else bundle_commit();
    end
    wait_cycles(200);
  endtask

  // random bundles over many VRFs and both families, some aborted
  task automatic phase_random(int unsigned bundles, int unsigned vrf_count);
    status_e status;
    route_t  route;
    use_roots(vrf_count);
    for (int unsigned b = 0; b < bundles; b++) begin
      int unsigned operations;
      operations = $urandom_range(24, 1);
      bundle_open_task();
      for (int unsigned i = 0; i < operations && !bundle_failed; i++) begin
        int unsigned choice;
        choice = $urandom_range(9, 0);
        if (choice < 6 || !pick_existing(route)) begin
          route = random_route(vrf_count);
          add_route(route, status);
        end else if (choice < 8) begin
          delete_route(route, status);
        end else begin
          // replace: delete and add the same route again
          delete_route(route, status);
          if (status == STATUS_OK) add_route(route, status);
        end
      end
      if ($urandom_range(5, 0) == 0) bundle_abort();
      else bundle_commit();
      wait_cycles($urandom_range(60, 0));
    end
  endtask

  // level 2 runs out part way through a bundle that touches every root
  task automatic phase_exhaust();
    status_e status;
    route_t route;
    int unsigned done_roots;
    int unsigned free_before[MEMORIES];
    // clean slate: delete everything
    bundle_open_task();
    while (pick_existing(
        route
    )) begin
      delete_route(route, status);
    end
    bundle_commit();
    use_roots(LPM_VRFS);

    // one /24 under every root
    for (int unsigned chunk = 0; chunk < LPM_ROOTS / 128; chunk++) begin
      bundle_open_task();
      for (int unsigned r = chunk * 128; r < (chunk + 1) * 128; r++) begin
        route.vrf = r / 2;
        route.family = r % 2;
        route.length = 24;
        route.prefix = {8'(r), 8'(r >> 8), 8'd1, 40'd0};
        add_route(route, status);
        expect_status(status, STATUS_OK, "root fill");
      end
      bundle_commit();
    end
    for (int unsigned m = 0; m < MEMORIES; m++) free_before[m] = free_of(m);

    // two more /24s under every root grow each level 2 array to four nodes
    // and leave a block of two as garbage, so level 2 runs out part way
    bundle_open_task();
    done_roots = 0;
    for (int unsigned r = 0; r < LPM_ROOTS && !bundle_failed; r++) begin
      for (int unsigned third = 2; third < 4 && !bundle_failed; third++) begin
        route.vrf = r / 2;
        route.family = r % 2;
        route.length = 24;
        route.prefix = {8'(r), 8'(third), 8'd1, 40'd0};
        add_route(route, status);
      end
      if (!bundle_failed) done_roots++;
    end
    if (status != STATUS_NO_RESOURCES) begin
      errors++;
      $error("level 2 exhaustion: last status %s after %0d roots", status.name(), done_roots);
    end
    // level 2 has 2,048 - 512 - 1 free nodes, and each root takes 4 + 2 of them
    // besides the two new reserve blocks
    if (done_roots == 0 || done_roots > (LPM_LEVEL_NODES - LPM_ROOTS - 1 - 6) / 6) begin
      errors++;
      $error("level 2 exhaustion after %0d roots", done_roots);
    end
    bundle_commit();
    for (int unsigned m = 0; m < MEMORIES; m++) begin
      if (free_of(m) != free_before[m]) begin
        errors++;
        $error("after the failed bundle memory %0d has %0d free, %0d before", m, free_of(m),
               free_before[m]);
      end
    end
    $display("exhaust: level 2 ran out after %0d of %0d roots, free state restored", done_roots,
             LPM_ROOTS);

    // an abort after several route operations restores the free state too
    bundle_open_task();
    for (int unsigned i = 0; i < 40; i++) begin
      route = random_route(LPM_VRFS);
      add_route(route, status);
    end
    bundle_abort();
    for (int unsigned m = 0; m < MEMORIES; m++) begin
      if (free_of(m) != free_before[m]) begin
        errors++;
        $error("after the abort memory %0d has %0d free, %0d before", m, free_of(m),
               free_before[m]);
      end
    end
  endtask

  // delete everything; every memory must then be wholly free. Near capacity
  // a bundle of many deletes may run out of blocks, so the bundle shrinks
  // down to one delete, which the reserve always lets through.
  task automatic delete_all(string where);
    status_e status;
    route_t route;
    int unsigned size;
    size = 200;
    while (pick_existing(
        route
    )) begin
      bundle_open_task();
      for (int unsigned i = 0; i < size && !bundle_failed && pick_existing(route); i++) begin
        delete_route(route, status);
        if (status == STATUS_NO_RESOURCES && size == 1) begin
          errors++;
          $error("%s: a bundle of one delete failed with no resources", where);
        end else if (status != STATUS_OK && status != STATUS_NO_RESOURCES) begin
          errors++;
          $error("%s: delete failed with %s", where, status.name());
        end
      end
      size = bundle_failed ? (size + 3) / 4 : (size < 100 ? size * 2 : 200);
      bundle_commit();
    end
    for (int unsigned m = 0; m < MEMORIES; m++) begin
      if (free_of(m) != capacity(m)) begin
        errors++;
        $error("%s: memory %0d has %0d free of %0d after deleting every route", where, m, free_of(m
               ), capacity(m));
      end
    end
  endtask

  // fill, rewrite every route, delete all, re-add with larger child arrays
  task automatic phase_churn();
    status_e status;
    route_t  routes [$];
    route_t  route;
    delete_all("churn start");
    use_roots(16);
    // 16 VRFs, each route in its own /16 of four /8s: child arrays of four
    for (int unsigned v = 0; v < 16; v++) begin
      for (int unsigned i = 0; i < 32; i++) begin
        route.vrf = v;
        route.family = i % 2;
        route.length = route.family ? 40 : 24;
        route.prefix = {8'(i % 4), 8'(i / 4), 8'(v), 40'($urandom) & 40'hff_0000_0000};
        routes.push_back(route);
      end
    end
    foreach (routes[i]) begin
      if (i % 64 == 0) bundle_open_task();
      add_route(routes[i], status);
      expect_status(status, STATUS_OK, "churn fill");
      if (i % 64 == 63) bundle_commit();
    end
    if (bundle_open) bundle_commit();
    // rewrite: delete and add each route with a new action
    foreach (routes[i]) begin
      if (i % 32 == 0) bundle_open_task();
      delete_route(routes[i], status);
      expect_status(status, STATUS_OK, "churn rewrite delete");
      add_route(routes[i], status);
      expect_status(status, STATUS_OK, "churn rewrite add");
      if (i % 32 == 31) bundle_commit();
    end
    if (bundle_open) bundle_commit();
    delete_all("churn");
    // larger arrays: 32 distinct first bytes per root
    routes.delete();
    for (int unsigned v = 0; v < 16; v++) begin
      for (int unsigned i = 0; i < 64; i++) begin
        route.vrf = v;
        route.family = i % 2;
        route.length = route.family ? 64 : 32;
        route.prefix = {8'(i / 2 * 8 + v % 8), 8'(v), 48'($urandom) & 48'hffff_ffff_0000};
        routes.push_back(route);
      end
    end
    foreach (routes[i]) begin
      if (i % 128 == 0) bundle_open_task();
      add_route(routes[i], status);
      expect_status(status, STATUS_OK, "churn re-add with larger arrays");
      if (i % 128 == 127) bundle_commit();
    end
    if (bundle_open) bundle_commit();
  endtask

  // /24-heavy VRFs until the first no-resources, then a lone delete still fits
  task automatic phase_capacity(bit family);
    status_e status;
    route_t route;
    int unsigned held;
    int unsigned percent;
    int unsigned memory;
    bit full;
    delete_all("capacity start");
    use_roots(LPM_VRFS);
    full = 1'b0;
    for (int unsigned b = 0; !full; b++) begin
      bundle_open_task();
      for (int unsigned i = 0; i < 64 && !bundle_failed; i++) begin
        route.vrf = $urandom_range(LPM_VRFS - 1, 0);
        route.family = family;
        route.length = family ? 48 : 24;
        // every VRF holds its /24s under two /16s of one /8
        route.prefix = {8'd10, 7'(route.vrf), 1'($urandom), 8'($urandom), 40'd0};
        if (family) begin
          route.prefix = {32'h2001_0db8, 7'(route.vrf), 1'($urandom), 8'($urandom), 16'd0};
        end
        route.prefix &= prefix_mask(route.length);
        if (new_set[root_of(route.vrf, route.family)].exists(make_key(route.length, route.prefix)))
          continue;
        add_route(route, status);
        if (status == STATUS_NO_RESOURCES) full = 1'b1;
      end
      bundle_commit();
      if (b > 2000) begin
        errors++;
        $error("capacity: no end after %0d bundles", b);
        break;
      end
    end
    held = committed_routes;
    tightest_memory(percent, memory);
    if (percent >= 35) begin
      errors++;
      $error("capacity: no resources with %0d%% of memory %0d still free", percent, memory);
    end
    if (family) capacity_routes_v6 = held;
    else capacity_routes = held;
    $display("capacity: %0d %s routes held, memory %0d has %0d%% free", held,
             family ? "IPv6 /48" : "IPv4 /24", memory, percent);
    // the reserve lets a bundle of one delete through
    for (int unsigned i = 0; i < 8; i++) begin
      void'(pick_existing(route));
      bundle_open_task();
      delete_route(route, status);
      expect_status(status, STATUS_OK, "lone delete at capacity");
      bundle_commit();
      // refill the hole so the memories stay full
      bundle_open_task();
      add_route(route, status);
      if (status != STATUS_OK && status != STATUS_NO_RESOURCES) begin
        errors++;
        $error("refill at capacity: %s", status.name());
      end
      bundle_commit();
    end
  endtask

  // one bundle of 512 deep routes over 16 VRFs, from an empty table: the
  // child arrays of the 32 roots grow through every size up to 32 nodes
  task automatic phase_deep();
    status_e status;
    route_t route;
    int unsigned failures;
    string text;
    route_t routes[$];
    delete_all("deep start");
    use_roots(16);
    failures = 0;
    bundle_open_task();
    for (int unsigned i = 0; i < 512 && !bundle_failed; i++) begin
      route.vrf = i % 16;
      route.family = i % 3 != 0;
      route.length = route.family ? 64 : 32;
      route.prefix = {$urandom, $urandom} & prefix_mask(route.length);
      routes.push_back(route);
      add_route(route, status);
      if (status != STATUS_OK) begin
        failures++;
        $error("deep route %0d of the bundle: %s", i, status.name());
      end
    end
    text = "";
    for (int unsigned m = 0; m < MEMORIES; m++) text = {text, $sformatf(" %0d", free_of(m))};
    $display("deep: 512 adds in one bundle, %0d failed, free before the sweep:%s", failures, text);
    bundle_commit();
    text = "";
    for (int unsigned m = 0; m < MEMORIES; m++) text = {text, $sformatf(" %0d", free_of(m))};
    $display("deep: free after the sweep:%s", text);

    // a sweep of 1,024 records presented back to back takes one record at
    // least every second cycle
    if (failures == 0) begin
      bundle_open_task();
      foreach (routes[i]) begin
        delete_route(routes[i], status);
        expect_status(status, STATUS_OK, "deep delete");
        add_route(routes[i], status);
        expect_status(status, STATUS_OK, "deep add again");
      end
      walk_gaps = 1'b0;
      bundle_commit();
      walk_gaps = 1'b1;
      $display("deep: sweep of %0d records in %0d cycles", walk_records, walk_cycles);
      if (walk_cycles > 2 * walk_records + 2 * MEMORIES) begin
        errors++;
        $error("sweep of %0d records took %0d cycles", walk_records, walk_cycles);
      end
    end
  endtask

  // four /16s under every root fill level 1 with child arrays of four; lone
  // deletes then shrink an array within its size and across it
  task automatic phase_reserve();
    status_e status;
    route_t route;
    int unsigned roots_full;
    bit single;
    delete_all("reserve start");
    use_roots(LPM_VRFS);
    roots_full = 0;
    single = 1'b0;
    for (int unsigned r = 0; r < LPM_ROOTS; r++) begin
      if (!single) bundle_open_task();
      for (int unsigned c = 0; c < 4;) begin
        route.vrf = r / 2;
        route.family = r % 2;
        route.length = 16;
        route.prefix = {8'(c), 8'd1, 48'd0};
        if (single) bundle_open_task();
        add_route(route, status);
        if (single) bundle_commit();
        // near the end every add gets a bundle of its own, to fill the last nodes
        if (!single && status == STATUS_NO_RESOURCES) begin
          single = 1'b1;
          bundle_commit();
          c = 0;
        end else begin
          c++;
        end
      end
      if (!single) bundle_commit();
      if (new_set[r].num() == 4) roots_full++;
    end
    $display("reserve: %0d roots hold four /16s, %0d nodes of level 1 free", roots_full,
             free_of(1));

    for (int unsigned i = 0; i < 8; i++) begin
      int unsigned r;
      int unsigned free_before;
      do r = $urandom_range(LPM_ROOTS - 1, 0); while (new_set[r].num() != 4);
      route.vrf = r / 2;
      route.family = r % 2;
      route.length = 16;
      for (int unsigned c = 0; c < 2; c++) begin
        route.prefix = {8'(c), 8'd1, 48'd0};
        free_before = free_of(1);
        bundle_open_task();
        delete_route(route, status);
        expect_status(status, STATUS_OK, "lone delete with level 1 full");
        // with no free block of the array's new size the reserve must serve
        if (status == STATUS_OK && free_before < (c == 0 ? 4 : 2) &&
            !last_blocks.allocated_reserve[1]) begin
          errors++;
          $error("lone delete with %0d nodes free took no reserve block", free_before);
        end
        if (status == STATUS_OK && c == 1 && last_blocks.allocated_reserve[1] &&
            !last_blocks.allocated_trimmed[1]) begin
          errors++;
          $error("a child array of two placed in a reserve block of four is not trimmed");
        end
        bundle_commit();
      end
      // put the routes back, each in a bundle of its own
      for (int unsigned c = 0; c < 2; c++) begin
        route.prefix = {8'(c), 8'd1, 48'd0};
        bundle_open_task();
        add_route(route, status);
        bundle_commit();
      end
    end
    $display("reserve: %0d operations took a reserve block, %0d of them trimmed", reserve_takes,
             trimmed_takes);
  endtask

  // ------------------------------------------------------------------
  // run
  // ------------------------------------------------------------------

  // +phases takes "all" or a comma separated list of phase names
  function automatic bit has_phase(string list, string name);
    int unsigned start;
    if (list == "all") return 1'b1;
    start = 0;
    for (int unsigned i = 0; i <= list.len(); i++) begin
      if (i == list.len() || list[i] == ",") begin
        if (list.substr(start, i - 1) == name) return 1'b1;
        start = i + 1;
      end
    end
    return 1'b0;
  endfunction

  initial begin
    string phases;
    if (!$value$plusargs("test=%s", test_name)) test_name = "lpm";
    if (!$value$plusargs("phases=%s", phases)) phases = "all";
    verbose = $test$plusargs("verbose");
    $display("TEST STARTED %s", test_name);
    errors = 0;
    cycle = 0;
    lookup_slot = 0;
    generation = '0;
    owner = '0;
    bundle_open = 1'b0;
    bundle_failed = 1'b0;
    force_log_full = 1'b0;
    committed_routes = 0;
    new_routes = 0;
    lookup_enable = 1'b0;
    lookup_percent = 90;
    foreach (expect_valid[i]) expect_valid[i] = 1'b0;
    rst_n = 1'b0;
    seq_lpm_lookup_valid = 1'b0;
    seq_lpm_gen_parity = 1'b0;
    kb_lpm_key = '0;
    bundle_lpm_flag_parity = 1'b0;
    upd_lpm_start = 1'b0;
    upd_lpm_command = '0;
    upd_lpm_log_full = 1'b0;
    upd_lpm_walk_valid = 1'b0;
    upd_lpm_walk_write = '0;
    bundle_lpm_flip = 1'b0;
    bundle_lpm_discard = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    lookup_enable = 1'b1;
    use_roots(4);
    wait (lpm_init_done === 1'b1);
    @(posedge clk);
    check_free_state("reset");

    if (has_phase(phases, "directed")) phase_directed();
    if (has_phase(phases, "random")) phase_random(120, 64);
    if (has_phase(phases, "exhaust")) phase_exhaust();
    if (has_phase(phases, "churn")) phase_churn();
    if (has_phase(phases, "churn") || has_phase(phases, "deep")) phase_deep();
    // a full level 1 is where the reserve serves lone deletes
    if (has_phase(phases, "exhaust") || has_phase(phases, "reserve")) phase_reserve();
    // the fill runs long, so fewer keys are checked meanwhile
    lookup_percent = 10;
    if (has_phase(phases, "capacity") || has_phase(phases, "capacity4")) phase_capacity(1'b0);
    if (has_phase(phases, "capacity") || has_phase(phases, "capacity6")) phase_capacity(1'b1);
    lookup_percent = 90;
    if (has_phase(phases, "random")) phase_random(60, 256);

    lookup_enable = 1'b0;
    wait_cycles(PIPE + 4);
    $display("figures: %0d lookups checked (%0d hits), %0d sweeps, %0d rollbacks", lookups_checked,
             lookups_hit, sweeps, rollbacks);
    if (add_count != 0 && delete_count != 0) begin
      $display("figures: %0d adds at %0d cycles each on average, %0d deletes at %0d, longest %0d",
               add_count, add_cycles / add_count, delete_count, delete_cycles / delete_count,
               op_cycles_max);
    end
    if (capacity_routes != 0) begin
      $display("figures: capacity %0d IPv4 /24 routes, %0d IPv6 /48 routes", capacity_routes,
               capacity_routes_v6);
    end
    foreach (ops_done[status]) begin
      $display("figures: %0d operations completed with %s", ops_done[status], status.name());
    end
    if (lookups_checked == 0) begin
      errors++;
      $error("no lookup was checked");
    end
    if (errors == 0) begin
      $display("TEST PASSED %s", test_name);
    end else begin
      $display("TEST FAILED %s %0d errors", test_name, errors);
    end
    $finish;
  end

  always @(posedge clk) begin
    if (cycle == WATCHDOG_CYCLES) begin
      $display("TEST FAILED %s watchdog after %0d cycles", test_name, cycle);
      $finish;
    end
  end

endmodule
