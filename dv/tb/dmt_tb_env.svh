// pairs every key with its result and every command with its completion
class dmt_scoreboard;
  dmt_model model;
  dmt_coverage coverage;

  dmt_key in_flight[$];
  dmt_key waiting[$];
  dmt_command outstanding[$];

  int keys_accepted;
  int keys_dropped;
  int results_checked;
  int results_hit;
  int completions_checked;
  int status_count[int];
  longint now;

  // commit points seen by nearby keys
  longint commit_cycle[$];
  int commit_epoch[$];
  int offset_keys[int];
  int offset_witness[int];
  int hold_epoch;

  covergroup result_cover with function sample (int disposition, int deciding, int hits);
    disposition_point: coverpoint disposition {
      bins forward = {0}; bins drop = {1}; bins punt = {2};
    }
    deciding_point: coverpoint deciding {bins table_index[] = {[0 : 5]};}
    hits_point: coverpoint hits {bins none = {0}; bins one = {1}; bins several = {[2 : 6]};}
    disposition_deciding: cross disposition_point, deciding_point;
  endgroup

  covergroup completion_cover with function sample (int opcode, int status);
    opcode_point: coverpoint opcode {
      bins open = {1};
      bins commit = {2};
      bins abort = {3};
      bins add = {'h10};
      bins delete = {'h11};
      bins policy = {'h40};
      bins key_select = {'h50};
      bins other = default;
    }
    status_point: coverpoint status {bins status_code[] = {[0 : 9]};}
    opcode_status: cross opcode_point, status_point;
  endgroup

  bit trace;

  function new(dmt_model model);
    this.model = model;
    trace = $test$plusargs("trace");
    hold_epoch = -1;
    result_cover = new();
    completion_cover = new();
    coverage = new(model);
  endfunction

  function void drop_all();
    foreach (outstanding[i]) outstanding[i].lost = 1'b1;
    outstanding.delete();
    in_flight.delete();
    waiting.delete();
    commit_cycle.delete();
    commit_epoch.delete();
  endfunction

  function void key(longint cycle, logic [TAG_W-1:0] tag, hv_t hv);
    dmt_key item;
    if (!model.key_arrives(cycle)) begin
      keys_dropped++;
      return;
    end
    item = new();
    item.cycle = cycle;
    item.tag = tag;
    item.hv = hv;
    in_flight.push_back(item);
    keys_accepted++;
  endfunction

  function void result(longint cycle, dmt_result observed);
    dmt_key item;
    while (in_flight.size() > 0 && in_flight[0].cycle + LATENCY < cycle) begin
      item = in_flight.pop_front();
      dmt_report::error(
          $sformatf(
          "cycle %0d: no result for the key of cycle %0d tag %04h", cycle, item.cycle, item.tag));
    end
    if (in_flight.size() == 0 || in_flight[0].cycle + LATENCY != cycle) begin
      dmt_report::error(
          $sformatf("cycle %0d: result with no key 96 cycles before: %s", cycle, observed.sprint()
          ));
      return;
    end
    item = in_flight.pop_front();
    item.observed = observed;
    item.result_cycle = cycle;
    waiting.push_back(item);
  endfunction

  function void tick(longint cycle);
    now = cycle;
    coverage.now = cycle;
    while (in_flight.size() > 0 && in_flight[0].cycle + LATENCY <= cycle) begin
      dmt_key item = in_flight.pop_front();
      dmt_report::error(
          $sformatf(
          "cycle %0d: no result for the key of cycle %0d tag %04h", cycle, item.cycle, item.tag));
    end
    resolve();
  endfunction

  function void resolve();
    int oldest;
    while (waiting.size() > 0 && model.resolvable(waiting[0].cycle)) check(waiting.pop_front());
    oldest = model.epoch_at(now);
    if (in_flight.size() > 0) oldest = model.epoch_at(in_flight[0].cycle);
    if (waiting.size() > 0) oldest = model.epoch_at(waiting[0].cycle);
    if (hold_epoch >= 0 && hold_epoch < oldest) oldest = hold_epoch;
    if (oldest - 2 > 0) model.forget_before(oldest - 2);
  endfunction

  function void check(dmt_key item);
    int e = model.epoch_at(item.cycle);
    dmt_result expected;
    model.counting = 1'b1;
    expected = model.predict(item.hv, item.tag, e);
    model.counting = 1'b0;
    model.account(expected);
    results_checked++;
    if (expected.hit != 0) results_hit++;
    result_cover.sample(int'(expected.disposition), int'(expected.deciding_table), $countones(
                        expected.hit));
    coverage.result(expected, item.hv, e);
    if (!expected.same(item.observed)) begin
      dmt_report::error($sformatf(
                        "result of the key of cycle %0d (generation %0d)\n  expected %s\n  observed %s\n  header %h",
                        item.cycle,
                        e,
                        expected.sprint(),
                        item.observed.sprint(),
                        item.hv
                        ));
    end
    foreach (commit_cycle[i]) begin
      longint offset = item.cycle - commit_cycle[i];
      if (offset >= -2 && offset <= 6) begin
        dmt_result old_walk = model.predict(item.hv, item.tag, commit_epoch[i] - 1);
        dmt_result new_walk = model.predict(item.hv, item.tag, commit_epoch[i]);
        offset_keys[int'(offset)]++;
        if (!old_walk.same_walk(new_walk)) offset_witness[int'(offset)]++;
        coverage.commit_offset(int'(offset), !old_walk.same_walk(new_walk));
      end
    end
  endfunction

  function void command_accepted(dmt_command command);
    model.command_accepted(command);
    coverage.command_accepted(command, outstanding);
    outstanding.push_back(command);
    if (trace)
      $display(
          "TRACE cycle %0d: taken %s (header at %0d)",
          command.last_cycle,
          command.sprint(),
          command.first_cycle
      );
  endfunction

  function void completion(logic [63:0] data, bit last, longint cycle);
    dmt_command command;
    logic [7:0] expected;
    string allowed;
    bit match;
    if (outstanding.size() == 0) begin
      dmt_report::error($sformatf(
                        "cycle %0d: completion %h with no command outstanding", cycle, data));
      return;
    end
    command = outstanding.pop_front();
    command.completion = data;
    command.completion_cycle = cycle;
    coverage.completion(command, data[15:8]);
    match = model.execute(command, data[15:8], expected, allowed);
    completions_checked++;
    status_count[int'(data[15:8])]++;
    completion_cover.sample(int'(command.opcode()), int'(expected));
    if (!match)
      dmt_report::error($sformatf(
                        "cycle %0d: %s completed %s, expected %s",
                        cycle,
                        command.sprint(),
                        status_name(
                            data[15:8]
                        ),
                        allowed
                        ));
    if (data[7:0] !== command.opcode() || data[31:16] !== command.tag() || data[63:48] !== '0 ||
        last !== 1'b1)
      dmt_report::error(
          $sformatf(
          "cycle %0d: %s completion fields %h last %b", cycle, command.sprint(), data, last));
    if (data[47:32] !== model.generation())
      dmt_report::error($sformatf(
                        "cycle %0d: %s completion generation %0d, expected %0d",
                        cycle,
                        command.sprint(),
                        data[47:32],
                        model.generation()
                        ));
    if (command.opcode() == OP_BUNDLE_COMMIT && expected == STATUS_OK) begin
      commit_cycle.push_back(command.last_cycle);
      commit_epoch.push_back(model.epoch);
      if (commit_cycle.size() > 4) begin
        void'(commit_cycle.pop_front());
        void'(commit_epoch.pop_front());
      end
    end
    command.done = 1'b1;
    if (trace)
      $display(
          "TRACE cycle %0d: completed %s status %s generation %0d",
          cycle,
          command.sprint(),
          status_name(
              data[15:8]
          ),
          data[47:32]
      );
    resolve();
  endfunction

  function bit idle();
    return in_flight.size() == 0 && waiting.size() == 0 && outstanding.size() == 0;
  endfunction
endclass

// the cycle loop: samples every port at the clock edge and drives the next cycle
class dmt_env;
  virtual dmt_tb_if vif;
  dmt_model model;
  dmt_parser parser;
  dmt_editor editor;
  dmt_host host;
  dmt_scoreboard board;

  longint cycle;
  int release_edges;
  longint release_cycle;
  int resets;
  bit in_reset;
  bit window;
  longint last_key_cycle;
  longint init_not_done_cycle;

  function new(virtual dmt_tb_if vif);
    this.vif = vif;
    model = new();
    parser = new(vif, model);
    editor = new(vif);
    host = new(vif);
    board = new(model);
    init_not_done_cycle = -1;
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      tick();
    end
  endtask

  function void enter_reset();
    in_reset = 1'b1;
    resets++;
    host.drop_all();
    board.drop_all();
    foreach (host.live_counts[i]) begin
      host.live_counts[i] = 0;
      host.live_counts_started[i] = 0;
      host.live_counts_older[i] = 0;
    end
    model.reset();
    parser.schedule.delete();
    init_not_done_cycle = -1;
  endfunction

  function void check_outputs_in_reset();
    string text = "";
    if (vif.s_axil_awready !== 1'b0) text = {text, " awready"};
    if (vif.s_axil_wready !== 1'b0) text = {text, " wready"};
    if (vif.s_axil_arready !== 1'b0) text = {text, " arready"};
    if (vif.s_axil_bvalid !== 1'b0) text = {text, " bvalid"};
    if (vif.s_axil_rvalid !== 1'b0) text = {text, " rvalid"};
    if (vif.s_axis_cmd_tready !== 1'b0) text = {text, " s_axis_cmd_tready"};
    if (vif.m_axis_cpl_tvalid !== 1'b0) text = {text, " m_axis_cpl_tvalid"};
    if (vif.result_valid !== 1'b0) text = {text, " result_valid"};
    if (vif.irq !== 1'b0) text = {text, " irq"};
    if (text != "")
      dmt_report::error(
          $sformatf(
          "cycle %0d (edge %0d after rst_n rose): not low in reset:%s", cycle, release_edges, text
          ));
  endfunction

  function void tick();
    dmt_command command;
    dmt_result result;
    dmt_axil_request read;
    logic [63:0] data;
    bit last;
    cycle++;
    host.live_counts_older   = host.live_counts_started;
    host.live_counts_started = host.live_counts;
    if (vif.rst_n !== 1'b1) begin
      if (!in_reset) enter_reset();
      release_edges = 0;
    end else if (release_edges < 100) begin
      release_edges++;
      if (release_edges == 2) release_cycle = cycle;
    end
    window = vif.rst_n !== 1'b1 || release_edges <= 2;

    if (window) check_outputs_in_reset();
    else begin
      in_reset = 1'b0;
      if (vif.result_valid !== 1'b0 && vif.result_valid !== 1'b1)
        dmt_report::error($sformatf("cycle %0d: result_valid is %b", cycle, vif.result_valid));
      if (vif.m_axis_cpl_tvalid !== 1'b0 && vif.m_axis_cpl_tvalid !== 1'b1)
        dmt_report::error($sformatf(
                          "cycle %0d: m_axis_cpl_tvalid is %b", cycle, vif.m_axis_cpl_tvalid));
      if (vif.s_axis_cmd_tready !== 1'b0 && vif.s_axis_cmd_tready !== 1'b1)
        dmt_report::error($sformatf(
                          "cycle %0d: s_axis_cmd_tready is %b", cycle, vif.s_axis_cmd_tready));
    end

    // observe
    command = host.command_observe(cycle);
    if (command != null) begin
      if (init_not_done_cycle >= 0 && command.first_cycle <= init_not_done_cycle)
        dmt_report::error($sformatf(
                          "cycle %0d: command taken before INIT_DONE (read at %0d)",
                          command.first_cycle,
                          init_not_done_cycle
                          ));
      board.command_accepted(command);
    end
    if (host.completion_observe(data, last)) board.completion(data, last, cycle);
    read = host.read_now;
    host.register_observe(cycle);
    if (read != null && read.done && !window)
      board.coverage.register_read(read.address, read.read_data);
    if (!window && vif.hv_valid === 1'b1) begin
      int dropped = board.keys_dropped;
      board.key(cycle, vif.hv_tag, vif.hv_data);
      last_key_cycle = cycle;
      if (board.keys_dropped != dropped) begin
        host.live_counts[LIVE_OVERRUNS]++;
        host.live_last_cycle[LIVE_OVERRUNS] = cycle;
      end else host.live_counts[LIVE_KEYS]++;
    end
    result = editor.observe();
    if (result != null && !window) begin
      board.result(cycle, result);
      host.live_counts[LIVE_RESULTS]++;
      host.live_last_cycle[LIVE_RESULTS] = cycle;
      if (result.disposition == DISP_DROP) begin
        host.live_counts[LIVE_DROPS]++;
        host.live_last_cycle[LIVE_DROPS] = cycle;
      end
      if (result.disposition == DISP_PUNT) begin
        host.live_counts[LIVE_PUNTS]++;
        host.live_last_cycle[LIVE_PUNTS] = cycle;
      end
      for (int t = 0; t < int'(TABLE_COUNT); t++) begin
        if (result.executed[t] === 1'b1) host.live_counts[LIVE_LOOKUPS+t]++;
        if (result.hit[t] === 1'b1) host.live_counts[LIVE_HITS+t]++;
      end
    end
    board.tick(cycle);

    // drive
    parser.drive(cycle, vif.rst_n !== 1'b1);
    host.command_drive(cycle, vif.rst_n !== 1'b1);
    host.completion_drive();
    host.register_drive(cycle, vif.rst_n !== 1'b1);
  endfunction
endclass
