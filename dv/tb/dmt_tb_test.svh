// the top-level tests, chosen by +test=NAME
class dmt_test;
  virtual dmt_tb_if vif;
  dmt_env env;
  dmt_model model;
  dmt_host host;
  dmt_parser parser;
  dmt_scoreboard board;

  string name;
  longint max_cycles;
  bit timed_out;
  longint last_scheduled;
  int fill_table_choice;

  // rules from before a reset, looked up again after it
  dmt_rule probe_routes[$];
  dmt_rule probe_acl[$];
  logic [ACL_KEY_W-1:0] probe_masks[8];
  int probe_memories[8];

  // ACL rules whose keys a forked loop presents while watching is set
  bit watching;
  dmt_rule watched[$];
  logic [ACL_KEY_W-1:0] watched_masks[8];

  function new(virtual dmt_tb_if vif);
    this.vif = vif;
    env = new(vif);
    model = env.model;
    host = env.host;
    parser = env.parser;
    board = env.board;
    last_scheduled = -10;
  endfunction

  // running

  task run();
    bit done = 1'b0;
    if (!$value$plusargs("test=%s", name)) name = "smoke";
    $display("TEST STARTED %s", name);
    max_cycles = default_cycles(name);
    void'($value$plusargs("max_cycles=%d", max_cycles));
    power_up();
    fork
      env.run();
    join_none
    fork
      begin
        body();
        done = 1'b1;
      end
      begin
        while (env.cycle < max_cycles) @(posedge vif.clk);
        timed_out = 1'b1;
      end
    join_any
    finish(done);
  endtask

  // A flop whose asynchronous reset is already low at time zero sees no reset edge, which a
  // random start state behind the reset synchronizer can give. So rst_n is held high for two
  // edges with the checkers off, then falls, and the checkers come on while it is low.
  task power_up();
    $assertoff;
    vif.rst_n = 1'b1;
    vif.hv_valid = 1'b0;
    vif.s_axis_cmd_tvalid = 1'b0;
    vif.m_axis_cpl_tready = 1'b0;
    vif.s_axil_awvalid = 1'b0;
    vif.s_axil_wvalid = 1'b0;
    vif.s_axil_arvalid = 1'b0;
    vif.s_axil_bready = 1'b0;
    vif.s_axil_rready = 1'b0;
    repeat (2) @(posedge vif.clk);
    @(negedge vif.clk);
    vif.rst_n = 1'b0;
    @(posedge vif.clk);
    $asserton;
  endtask

  function longint default_cycles(string test);
    case (test)
      "smoke": return 60_000;
      "registers", "overrun": return 80_000;
      "fill": return 4_000_000;
      "generation_wrap": return 20_000_000;
      "route_exhaust": return 4_000_000;
      "walk_pace": return 3_000_000;
      "random_traffic", "full_rate", "failed_bundles", "replacement_bound", "commit_timing",
          "walk_mix":
      return 1_500_000;
      default: return 800_000;
    endcase
  endfunction

  task body();
    case (name)
      "smoke": test_smoke();
      "random_traffic": test_random_traffic();
      "commit_timing": test_commit_timing();
      "delete_readd": test_delete_readd();
      "replacement_bound": test_replacement_bound();
      "failed_bundles": test_failed_bundles();
      "reopen": test_reopen();
      "full_rate": test_full_rate();
      "completion_backpressure": test_completion_backpressure();
      "reset": test_reset();
      "fill": test_fill();
      "registers": test_registers();
      "overrun": test_overrun();
      "acl": test_acl();
      "layout": test_layout();
      "churn": test_churn();
      "generation_wrap": test_generation_wrap();
      "sweep_reopen": test_sweep_reopen();
      "reset_walks": test_reset_walks();
      "route_mix": test_route_mix();
      "acl_mix": test_acl_mix();
      "counters", "counter_cycle", "counter_disposition": test_counters();
      "acl_capacity": test_acl_capacity();
      "acl_layout": test_acl_layout();
      "route_cover": test_route_cover();
      "route_exhaust": test_route_exhaust();
      "route_timing": test_route_timing();
      "trie_level_full", "trie_grow_abort", "trie_shrink_regrow", "trie_all_roots",
          "trie_failed_first_order", "trie_history", "trie_reopen",
          "trie_release_race":
      test_trie(name);
      "commit_point": test_commit_point();
      "stash_overflow": test_stash_overflow();
      "reopen_acl": test_reopen_acl();
      "layout_sweep_end": test_layout_sweep_end();
      "layout_back_to_back": test_layout_back_to_back();
      "acl_stash_full": test_acl_stash_full();
      "route_pressure": test_route_pressure();
      "cuckoo_path": test_cuckoo_path();
      "walk_mix": test_walk_mix();
      "walk_pace": test_walk_pace();
      default: dmt_report::error($sformatf("no test named %s", name));
    endcase
  endtask

  task finish(bit done);
    longint limit;
    if (timed_out)
      dmt_report::error($sformatf("watchdog: test still running at cycle %0d", env.cycle));
    else begin
      parser.enable = 1'b0;
      limit = env.cycle + 50_000;
      while (!(board.idle() && host.commands_idle()) && env.cycle < limit) @(posedge vif.clk);
      if (!board.idle() || !host.commands_idle())
        dmt_report::error($sformatf(
                          "end of test: %0d keys, %0d results and %0d commands still outstanding",
                          board.in_flight.size(),
                          board.waiting.size(),
                          board.outstanding.size() + host.queue.size()
                          ));
    end
    $display("MEASURE keys_accepted=%0d keys_dropped=%0d results_checked=%0d results_with_hit=%0d",
             board.keys_accepted, board.keys_dropped, board.results_checked, board.results_hit);
    $display("MEASURE completions_checked=%0d commits=%0d cycles=%0d", board.completions_checked,
             model.commit_count, env.cycle);
    $display("MEASURE table_lookups=%0d,%0d,%0d,%0d,%0d,%0d table_hits=%0d,%0d,%0d,%0d,%0d,%0d",
             model.lookup_count[0], model.lookup_count[1], model.lookup_count[2],
             model.lookup_count[3], model.lookup_count[4], model.lookup_count[5],
             model.hit_count[0], model.hit_count[1], model.hit_count[2], model.hit_count[3],
             model.hit_count[4], model.hit_count[5]);
    if (model.acl_multiple_matches > 0 || model.acl_table_full[0] + model.acl_table_full[1] > 0)
      $display(
          "MEASURE acl_lookups_with_several_matches=%0d priority_ties=%0d rule_id_ties=%0d table_full=%0d,%0d placement_predicted=%0d,%0d",
          model.acl_multiple_matches,
          model.acl_priority_ties,
          model.acl_rule_id_ties,
          model.acl_table_full[0],
          model.acl_table_full[1],
          model.acl_exact[0],
          model.acl_exact[1]
      );
    foreach (board.status_count[s])
      $display("MEASURE completions_%s=%0d", status_name(8'(s)), board.status_count[s]);
    if (dmt_report::errors == 0 && done && !timed_out) $display("TEST PASSED %s", name);
    else $display("TEST FAILED %s (%0d errors)", name, dmt_report::errors);
    $finish;
  endtask

  // clock and reset

  task cycles(int count);
    repeat (count) @(posedge vif.clk);
  endtask

  task reset_pulse(int low_cycles);
    @(negedge vif.clk);
    vif.rst_n = 1'b0;
    repeat (low_cycles) @(posedge vif.clk);
    @(negedge vif.clk);
    vif.rst_n = 1'b1;
  endtask

  task start();
    host.ready_percent = 100;
    reset_pulse(4);
    wait_init();
    setup_layout();
  endtask

  // polls STATUS until INIT_DONE, checking the initialization bound
  task wait_init();
    logic [31:0] data;
    logic [1:0] response;
    longint accepted;
    while (env.release_edges < 2) @(posedge vif.clk);
    forever begin
      read_register(16'h008, data, response, accepted);
      if (data[0]) break;
      env.init_not_done_cycle = accepted;
      if (accepted > env.release_cycle + 8400) begin
        dmt_report::error($sformatf(
                          "INIT_DONE still clear at cycle %0d, %0d cycles after reset",
                          accepted,
                          accepted - env.release_cycle
                          ));
        break;
      end
    end
    $display("MEASURE init_cycles_at_most=%0d", accepted - env.release_cycle);
    model.init_seen = 1'b1;
    model.int_status[5] = 1'b1;
  endtask

  // registers

  task read_register(logic [15:0] address, output logic [31:0] data, output logic [1:0] response,
                     output longint accepted);
    dmt_axil_request request = new();
    longint limit = env.cycle + 2000;
    request.address = address;
    request.address_delay = $urandom_range(0, 2);
    host.reads.push_back(request);
    while (!request.done && !request.lost && env.cycle < limit) @(posedge vif.clk);
    if (!request.done && !request.lost)
      dmt_report::error($sformatf("read of %04h not answered in 2000 cycles", address));
    data = request.read_data;
    response = request.response;
    accepted = request.address_cycle;
  endtask

  task write_register(logic [15:0] address, logic [31:0] data, logic [3:0] strobe,
                      output logic [1:0] response);
    dmt_axil_request request = new();
    longint limit = env.cycle + 2000;
    request.write = 1'b1;
    request.address = address;
    request.data = data;
    request.strobe = strobe;
    request.address_delay = $urandom_range(0, 3);
    request.data_delay = $urandom_range(0, 3);
    host.writes.push_back(request);
    while (!request.done && !request.lost && env.cycle < limit) @(posedge vif.clk);
    if (!request.done && !request.lost)
      dmt_report::error($sformatf("write of %04h not answered in 2000 cycles", address));
    response = request.response;
    if (request.done) model_write(address, data, strobe);
  endtask

  function void model_write(logic [15:0] address, logic [31:0] data, logic [3:0] strobe);
    logic [31:0] value;
    logic [31:0] compare;
    if (!model.register_expected(address, value, compare)) return;
    if (!strobe[0]) return;
    if ({address[15:2], 2'b00} == 16'h010) model.int_status &= ~data[5:0];
    if ({address[15:2], 2'b00} == 16'h014) model.int_enable = data[5:0];
  endfunction

  task check_register(logic [15:0] address);
    logic [31:0] data;
    logic [31:0] value;
    logic [31:0] compare;
    logic [1:0] response;
    longint accepted;
    bit mapped = model.register_expected(address, value, compare);
    read_register(address, data, response, accepted);
    if (!mapped) begin
      if (response !== 2'b10 || data !== '0)
        dmt_report::error($sformatf(
                          "read of unmapped %04h: response %0d data %08h, expected SLVERR and 0",
                          address,
                          response,
                          data
                          ));
      return;
    end
    if (response !== 2'b00)
      dmt_report::error($sformatf("read of %04h: response %0d", address, response));
    if (((data ^ value) & compare) !== '0)
      dmt_report::error($sformatf(
                        "register %04h read %08h, expected %08h (compared bits %08h)",
                        address,
                        data,
                        value,
                        compare
                        ));
    if ((address & 16'hff8c) == 16'h0204 && data[4:0] > 5'd16)
      dmt_report::error($sformatf("STASH_USED at %04h reads %0d", address, data[4:0]));
  endtask

  task check_all_registers();
    logic [15:0] addresses[$];
    for (int a = 0; a <= 'h14; a += 4) addresses.push_back(16'(a));
    for (int a = 'h20; a <= 'h38; a += 4) addresses.push_back(16'(a));
    for (int t = 0; t < 6; t++) begin
      for (int k = 0; k < 3; k++) addresses.push_back(16'('h100 + 16 * t + 4 * k));
      for (int k = 0; k < 2; k++) addresses.push_back(16'('h200 + 16 * t + 4 * k));
    end
    for (int a = 'h300; a < 'h340; a += 4) addresses.push_back(16'(a));
    for (int a = 'h380; a <= 'h3a0; a += 4) addresses.push_back(16'(a));
    foreach (addresses[i]) check_register(addresses[i]);
    check_irq();
  endtask

  task check_irq();
    logic [5:0] pending = model.int_status & model.int_enable;
    if (model.framing_unsure && pending == 6'b000010) return;
    @(posedge vif.clk);
    if (vif.irq !== (pending != 0))
      dmt_report::error($sformatf(
                        "irq is %b with INT_STATUS %06b and INT_ENABLE %06b",
                        vif.irq,
                        model.int_status,
                        model.int_enable
                        ));
  endtask

  // waits until no key, command or bundle work is outstanding
  task quiesce();
    longint limit = env.cycle + 200_000;
    logic [31:0] data;
    logic [1:0] response;
    longint accepted;
    parser.enable = 1'b0;
    while (!(board.idle() && host.commands_idle()) && env.cycle < limit) @(posedge vif.clk);
    if (!board.idle() || !host.commands_idle())
      dmt_report::error("quiesce: traffic or commands still outstanding after 200000 cycles");
    cycles(4);
    forever begin
      read_register(16'h008, data, response, accepted);
      if (!(data[6:4] inside {BUNDLE_DRAIN, BUNDLE_SWEEP, BUNDLE_ROLLBACK})) break;
      if (env.cycle > limit) begin
        dmt_report::error($sformatf("quiesce: bundle state %0d does not settle", data[6:4]));
        break;
      end
    end
  endtask

  // commands

  function dmt_command make_control(logic [7:0] opcode);
    return dmt_command::control(opcode, host.tag());
  endfunction

  function dmt_rule random_rule(int t, key_t key);
    dmt_rule rule = new();
    int choice;
    rule.kind = KIND_EXACT;
    rule.table_index = t;
    rule.key = key_trim(t, key);
    rule.action_ptr = action_ptr_t'($urandom_range(1, (1 << ACTION_PTR_W) - 1));
    rule.goto_table = random_goto(t);
    rule.meta_value = $urandom();
    rule.meta_value[15:8] = 8'($urandom_range(0, 3));
    rule.meta_value[23:16] = 8'($urandom_range(0, 3));
    choice = $urandom_range(0, 4);
    case (choice)
      0: rule.meta_mask = '0;
      1: rule.meta_mask = '1;
      2: rule.meta_mask = 32'h0000_ff00;
      3: rule.meta_mask = 32'h00ff_0000;
      default: rule.meta_mask = $urandom();
    endcase
    return rule;
  endfunction

  function table_id_t random_goto(int t);
    int choices[$];
    if ($urandom_range(0, 99) < 50)
      return t + 1 < int'(TABLE_COUNT) ? table_id_t'(t + 1) : TABLE_END;
    for (int g = t + 1; g < int'(TABLE_COUNT); g++) choices.push_back(g);
    choices.push_back(int'(TABLE_END));
    return table_id_t'(choices[$urandom_range(0, choices.size()-1)]);
  endfunction

  function dmt_command make_add(dmt_rule rule);
    return dmt_command::em_add(rule, host.tag());
  endfunction

  function dmt_command make_delete(int t, key_t key);
    return dmt_command::em_delete(t, key, host.tag());
  endfunction

  function dmt_command make_policy(int t, int kind, int goto_table, action_ptr_t pointer);
    return dmt_command::miss_policy(t, kind, goto_table, pointer, host.tag());
  endfunction

  function dmt_command random_policy(int t);
    int roll = $urandom_range(0, 99);
    int kind = roll < 15 ? 0 : (roll < 30 ? 2 : 1);
    return make_policy(t, kind, int'(random_goto(t)), action_ptr_t'($urandom()));
  endfunction

  function dmt_command send(dmt_command command, bit back_to_back = 1'b0);
    command.back_to_back = back_to_back;
    host.send(command);
    return command;
  endfunction

  task wait_command(dmt_command command, int limit = 400_000);
    longint end_cycle = env.cycle + limit;
    while (!command.done && !command.lost && env.cycle < end_cycle) @(posedge vif.clk);
    if (!command.done && !command.lost)
      dmt_report::error($sformatf("%s: no completion in %0d cycles", command.sprint(), limit));
  endtask

  task wait_commands(int limit = 800_000);
    longint end_cycle = env.cycle + limit;
    while (!(host.commands_idle() && board.outstanding.size() == 0) && env.cycle < end_cycle)
      @(posedge vif.clk);
    if (!(host.commands_idle() && board.outstanding.size() == 0))
      dmt_report::error($sformatf("commands still outstanding after %0d cycles", limit));
  endtask

  task run_command(dmt_command command);
    void'(send(command));
    wait_command(command);
  endtask

  // a check of what the test meant to provoke, on top of the model's own check
  function void expect_status(dmt_command command, logic [7:0] status, string what);
    if (!command.done) return;
    if (command.status() !== status)
      dmt_report::error($sformatf(
                        "%s: %s completed %s, the test needs %s",
                        what,
                        command.sprint(),
                        status_name(
                            command.status()
                        ),
                        status_name(
                            status
                        )
                        ));
  endfunction

  task setup_layout();
    dmt_command last;
    for (int t = 0; t < int'(TABLE_COUNT); t++) begin
      for (int first = 0; first < int'(KEY_BYTES[t]); first += 8) begin
        int count = int'(KEY_BYTES[t]) - first < 8 ? int'(KEY_BYTES[t]) - first : 8;
        key_sel_t selects[] = new[count];
        for (int i = 0; i < count; i++) selects[i] = dmt_layout::select_of(t, first + i);
        last = send(dmt_command::key_select(t, first, count, selects, host.tag()));
      end
    end
    wait_commands();
    for (int t = 0; t < int'(TABLE_COUNT); t++)
      for (int j = 0; j < int'(KEY_BYTES[t]); j++)
        if (model.key_select[t][j] !== dmt_layout::select_of(t, j))
          dmt_report::error($sformatf("key select %0d of table %0d not taken", j, t));
  endtask

  // directed keys

  function hv_t hv_for(int t, key_t key);
    hv_t hv;
    for (int w = 0; w < int'(HV_W) / 32; w++) hv[32*w+:32] = $urandom();
    hv[8*1+:8] = 8'($urandom_range(0, 3));
    hv[8*2+:8] = 8'($urandom_range(0, 3));
    return dmt_layout::place(t, key, hv);
  endfunction

  function void present(hv_t hv);
    longint target = env.cycle + 3;
    if (target < last_scheduled + 2) target = last_scheduled + 2;
    parser.schedule[target] = hv;
    last_scheduled = target;
  endfunction

  // intent: what the committed set gives for a header now
  function void expect_lookup(hv_t hv, int t, bit hit, action_ptr_t pointer, string what);
    dmt_result result = model.predict(hv, '0, model.epoch);
    if (!result.executed[t] || result.hit[t] !== hit || (hit && result.action_ptr[t] !== pointer))
      dmt_report::error($sformatf(
                        "%s: the model gives %s for table %0d, the test needs hit=%0b ptr=%05h",
                        what,
                        result.sprint(),
                        t,
                        hit,
                        pointer
                        ));
  endfunction

  // bundles

  task fill(int t, int target, int bundle_size, bit back_to_back, output int failed);
    int added = model.store[t].count();
    failed = 0;
    while (added < target) begin
      int count = target - added < bundle_size ? target - added : bundle_size;
      dmt_command commands[$];
      dmt_command closing;
      void'(send(make_control(OP_BUNDLE_OPEN), back_to_back));
      for (int i = 0; i < count; i++) begin
        commands.push_back(send(make_add(random_rule(t, dmt_layout::random_key(t))), back_to_back));
      end
      closing = send(make_control(OP_BUNDLE_COMMIT), back_to_back);
      wait_commands();
      foreach (commands[i]) if (commands[i].status() != STATUS_OK) failed++;
      if (closing.status() != STATUS_OK || failed > 0) begin
        dmt_report::error(
            $sformatf(
            "fill of table %0d: bundle failed at %0d entries (%0d adds failed)", t, added, failed));
        return;
      end
      added = model.store[t].count();
    end
  endtask

  // a bundle of random operations; the outcome is judged by the model
  task random_bundle(int operations, bit abort_bundle, bit inject_failure, bit back_to_back);
    bit deleted[string];
    key_t added[TABLE_COUNT][$];
    int fail_at = inject_failure ? $urandom_range(0, operations - 1) : -1;
    int tables[3] = '{0, 2, 4};
    void'(send(make_control(OP_BUNDLE_OPEN), back_to_back));
    for (int i = 0; i < operations; i++) begin
      int t = tables[$urandom_range(0, 2)];
      int roll = $urandom_range(0, 99);
      if (i == fail_at) begin
        case ($urandom_range(
            0, 3
        ))
          0: begin
            dmt_rule rule = model.store[t].random_rule();
            key_t key = rule != null ? rule.key :
                (added[t].size() > 0 ? added[t][0] : dmt_layout::random_key(
                t
            ));
            void'(send(make_add(random_rule(t, key)), back_to_back));
          end
          1: void'(send(make_delete(t, dmt_layout::random_key(t)), back_to_back));
          2: begin
            dmt_rule rule = random_rule(t, dmt_layout::random_key(t));
            dmt_command command;
            command = make_add(rule);
            command.beats[1][22:20] = 3'(t);
            command.note = "goto to its own table";
            void'(send(command, back_to_back));
          end
          default: begin
            dmt_command command = make_policy(t, 3, 7, '0);
            command.note = "miss policy kind 3";
            void'(send(command, back_to_back));
          end
        endcase
      end else if (roll < 55 || model.store[t].count() + added[t].size() == 0) begin
        key_t key = dmt_layout::random_key(t);
        void'(send(make_add(random_rule(t, key)), back_to_back));
        added[t].push_back(key);
      end else if (roll < 80) begin
        dmt_rule rule = model.store[t].random_rule();
        if (rule != null && !deleted.exists(rule.id()) && (added[t].size() == 0 || roll < 72)) begin
          void'(send(make_delete(t, rule.key), back_to_back));
          deleted[rule.id()] = 1'b1;
        end else if (added[t].size() > 0) begin
          int index = $urandom_range(0, added[t].size() - 1);
          void'(send(make_delete(t, added[t][index]), back_to_back));
          added[t].delete(index);
        end else void'(send(random_policy(t), back_to_back));
      end else if (roll < 90) begin
        void'(send(random_policy($urandom_range(0, 5)), back_to_back));
      end else begin
        dmt_rule rule = model.store[t].random_rule();
        if (rule != null && !deleted.exists(rule.id())) begin
          void'(send(make_delete(t, rule.key), back_to_back));
          void'(send(make_add(random_rule(t, rule.key)), back_to_back));
          added[t].push_back(rule.key);
          deleted[rule.id()] = 1'b1;
          i++;
        end else void'(send(random_policy(t), back_to_back));
      end
    end
    void'(send(make_control(abort_bundle ? OP_BUNDLE_ABORT : OP_BUNDLE_COMMIT), back_to_back));
  endtask

  task policies_goto_next();
    for (int t = 0; t < int'(TABLE_COUNT); t++)
      void'(send(make_policy(t, 1, t == 5 ? 7 : t + 1, action_ptr_t'(20'h10 + t))));
  endtask

  // tests and their helpers, defined in the files that follow the class
  extern task test_smoke();
  extern task test_random_traffic();
  extern task test_commit_timing();
  extern task test_delete_readd();
  extern task test_replacement_bound();
  extern function bit find_rule(dmt_rule rules[$], dmt_rule rule);
  extern task recover(string what);
  extern task check_absent(key_t keys[$], int t[$], string what);
  extern task test_failed_bundles();
  extern task test_reopen();
  extern task test_full_rate();
  extern task test_completion_backpressure();
  extern task release_with_accesses(int key_edges, output dmt_axil_request read_request,
                                    output dmt_axil_request write_request,
                                    output longint third_edge);
  extern function void release_drive();
  extern task test_reset();
  extern task test_fill();
  extern task test_registers();
  extern function dmt_rule random_acl_rule(int t, int mask_index);
  extern function dmt_command make_acl_add(dmt_rule rule, bit noise);
  extern task acl_bundle(int operations, bit abort_bundle, bit inject_failure);
  extern task test_acl();
  extern task test_layout();
  extern task test_churn();
  extern task test_generation_wrap();
  extern task test_overrun();
  extern function void bucket_mates(int t, key_t key, int count, output key_t mates[$]);
  extern function key_t crowded_key(int t, int tries);
  extern task test_sweep_reopen();
  extern function bit has_word(string list, string word);
  extern task reset_now(string what);
  extern task after_reset(key_t keys[$], int tables[$], string what);
  extern task test_reset_walks();
  extern task route_copy_reset(inout key_t keys[$], inout int tables[$]);
  extern function dmt_rule make_route(int vrf, int family, int length, logic [63:0] prefix);
  extern function dmt_rule random_route(int vrf, int family);
  extern function dmt_command make_route_add(dmt_rule rule);
  extern function dmt_command make_route_delete(dmt_rule rule);
  extern task setup_vrfs(int vrfs[$]);
  extern function hv_t route_hv(int vrf, int family, logic [63:0] address);
  extern function bit route_present(dmt_rule rule);
  extern task route_probe(output bit built);
  extern task test_route_mix();
  extern task test_route_cover();
  extern task read_lpm_free(output logic [15:0] free[9]);
  extern function string lpm_free_text(logic [15:0] free[9]);
  extern task test_route_exhaust();
  extern function logic [ACL_KEY_W-1:0] byte_mask(int first, int last);
  extern task acl_layout_setup(int t, logic [ACL_KEY_W-1:0] masks[8], int memories[8]);
  extern function dmt_rule tied_acl_rule(int t, int mask_index, key_t base);
  extern task test_acl_mix();
  extern task check_live_counter(logic [15:0] address, longint not_before, output bit checked,
                                 output longint accepted);
  extern function logic [15:0] probe_register(counter_probe_e probe, int t);
  extern function bit probe_counts_key(counter_probe_e probe, int t, dmt_result predicted);
  extern function int unsigned probe_model_count(counter_probe_e probe, int t);
  extern task read_probe_after_keys(counter_probe_e probe, int t, string label, int keys,
                                    int offset, bit check, output int counted, output bit failed);
  extern task search_first_read(counter_probe_e probe, int t, string label, int first_checked,
                                int last_checked, int limit, inout int checked);
  extern task test_counters();
  extern task test_acl_capacity();
  extern task test_acl_layout();
  extern task test_route_timing();
  extern task test_trie(string which);
  extern task test_commit_point();
  extern function void pair_mates(int t, key_t key, int count, output key_t mates[$]);
  extern task test_stash_overflow();
  extern task test_reopen_acl();
  extern task test_layout_sweep_end();
  extern function dmt_rule acl_rule_under(int t, int mask_index, logic [ACL_KEY_W-1:0] mask);
  extern function void send_acl_adds(int t, int mask_index, logic [ACL_KEY_W-1:0] mask, int count,
                                     inout dmt_rule rules[$], inout dmt_command adds[$]);
  extern task present_acl_hits(int t, dmt_rule rules[$], logic [ACL_KEY_W-1:0] masks[8],
                               string what);
  extern function logic [ACL_KEY_W-1:0] random_byte_mask();
  extern task test_layout_back_to_back();
  extern function void acl_mates(int t, int mask_index, key_t base, int count,
                                 output key_t mates[$]);
  extern task watch_start();
  extern task watch_settle();
  extern task test_acl_stash_full();
  extern task test_route_pressure();
  extern function key_t key_in_buckets(int bucket_0, int bucket_1);
  extern task test_cuckoo_path();
  extern task test_walk_mix();
  extern task test_walk_pace();
endclass
