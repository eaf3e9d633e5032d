task dmt_test::test_completion_backpressure();
  dmt_command commands[$];
  int accepted_blocked;
  int completions_before;
  longint stalled_from;
  start();
  parser.start(1'b0);
  host.gap_percent = 0;
  host.ready_hold_low = 1'b1;
  completions_before = board.completions_checked;
  commands.push_back(send(make_control(OP_BUNDLE_OPEN), 1'b1));
  for (int i = 0; i < 400; i++) begin
    if (i % 3 == 0) commands.push_back(send(random_policy(i % 6), 1'b1));
    else commands.push_back(send(make_add(random_rule(0, dmt_layout::random_key(0))), 1'b1));
  end
  commands.push_back(send(make_control(OP_BUNDLE_COMMIT), 1'b1));
  cycles(3000);
  accepted_blocked = board.outstanding.size();
  stalled_from = env.cycle;
  cycles(2000);
  if (board.outstanding.size() != accepted_blocked)
    dmt_report::error("commands kept being taken while no completion was taken");
  if (host.commands_idle()) dmt_report::error("the command stream never stalled");
  if (board.completions_checked != completions_before)
    dmt_report::error("a completion was transferred while tready was low");
  $display("MEASURE commands_taken_while_completions_blocked=%0d", accepted_blocked);
  host.ready_hold_low = 1'b0;
  host.ready_percent  = 20;
  wait_commands();
  foreach (commands[i]) expect_status(commands[i], STATUS_OK, "command behind backpressure");
  host.ready_percent = 100;

  // pulsed backpressure with random bundles
  for (int b = 0; b < 12; b++) begin
    host.ready_hold_low = 1'b1;
    random_bundle($urandom_range(20, 80), b % 5 == 2, b % 4 == 1, 1'b1);
    cycles($urandom_range(50, 800));
    host.ready_hold_low = 1'b0;
    host.ready_percent  = $urandom_range(5, 100);
    wait_commands();
  end
  quiesce();
  check_all_registers();
endtask

// reset with everything under way, then accesses at the edges of the reset window
task dmt_test::release_with_accesses(int key_edges, output dmt_axil_request read_request,
                                     output dmt_axil_request write_request,
                                     output longint third_edge);
  longint edge_now;
  @(posedge vif.clk);
  @(negedge vif.clk);
  edge_now = env.cycle;
  // the edges after the release are edge_now + 1 (first), + 2 (second) and + 3 (open)
  if (key_edges[0]) parser.schedule[edge_now+1] = hv_for(0, dmt_layout::random_key(0));
  if (key_edges[1]) parser.schedule[edge_now+2] = hv_for(0, dmt_layout::random_key(0));
  parser.schedule[edge_now+3] = hv_for(0, dmt_layout::random_key(0));
  read_request = new();
  read_request.address = 16'h000;
  write_request = new();
  write_request.write = 1'b1;
  write_request.address = 16'h014;
  write_request.data = 32'h0000_0010;
  write_request.strobe = 4'hf;
  host.reads.push_back(read_request);
  host.writes.push_back(write_request);
  env.host.ready_percent = 100;
  void'(send(make_control(OP_BUNDLE_OPEN), 1'b1));
  vif.rst_n  = 1'b1;
  third_edge = edge_now + 3;
  release_drive();
endtask

// the drivers hold back while rst_n is low; this drives the first edge after the release
function void dmt_test::release_drive();
  host.register_drive(env.cycle, 1'b0);
  host.command_drive(env.cycle, 1'b0);
  parser.drive(env.cycle, 1'b0);
endfunction

task dmt_test::test_reset();
  dmt_axil_request read_request;
  dmt_axil_request write_request;
  longint third_edge;
  dmt_command command;
  int failed;
  start();
  policies_goto_next();
  host.ready_percent = 70;
  fill(2, 300, 300, 1'b0, failed);

  for (int round = 0; round < 4; round++) begin
    // traffic, a bundle under way and a command in transfer
    parser.start(round[0]);
    void'(send(make_control(OP_BUNDLE_OPEN)));
    for (int i = 0; i < 40; i++) void'(send(make_add(random_rule(2, dmt_layout::random_key(2)))));
    if (round == 1) void'(send(make_control(OP_BUNDLE_COMMIT)));
    cycles($urandom_range(60, 400));
    if (host.commands_idle())
      for (int i = 0; i < 4; i++) void'(send(make_add(random_rule(2, dmt_layout::random_key(2)))));
    while (!host.presenting) @(posedge vif.clk);
    @(negedge vif.clk);
    vif.rst_n = 1'b0;
    parser.enable = 1'b0;
    cycles($urandom_range(2, 6));
    release_with_accesses(round == 0 ? 2'b01 : (round == 1 ? 2'b10 : 2'b11), read_request,
                          write_request, third_edge);
    while (!read_request.done || !write_request.done) @(posedge vif.clk);

    // keys during memory initialization miss in every table
    if (round != 0) parser.start(round == 2);
    $display("MEASURE reset_round=%0d read_taken_at_edge=%0d write_taken_at_edges=%0d,%0d", round,
             read_request.address_cycle - (third_edge - 3),
             write_request.address_cycle - (third_edge - 3),
             write_request.data_cycle - (third_edge - 3));
    if (read_request.address_cycle != third_edge)
      dmt_report::error($sformatf(
                        "read after reset taken at cycle %0d, expected %0d (first cycle out of reset)",
                        read_request.address_cycle,
                        third_edge
                        ));
    if (write_request.address_cycle != third_edge || write_request.data_cycle != third_edge)
      dmt_report::error($sformatf(
                        "write after reset taken at cycles %0d/%0d, expected %0d",
                        write_request.address_cycle,
                        write_request.data_cycle,
                        third_edge
                        ));
    if (read_request.read_data !== 32'h444d_5431 || read_request.response !== 2'b00)
      dmt_report::error($sformatf(
                        "ID read after reset gave %08h response %0d",
                        read_request.read_data,
                        read_request.response
                        ));
    model.int_enable = 6'b010000;
    if (round == 3) begin
      // a second reset during memory initialization
      cycles(1000);
      reset_pulse(3);
    end
    wait_init();
    wait_commands();

    // key selects are back at zero: one entry of key 0 in table 0 catches every key
    parser.start(1'b1);
    begin
      dmt_rule rule = random_rule(0, '0);
      rule.goto_table = 1;
      if (model.state != BUNDLE_OPEN) void'(send(make_control(OP_BUNDLE_OPEN)));
      void'(send(make_add(rule)));
      void'(send(make_control(OP_BUNDLE_COMMIT)));
      command = send(dmt_command::key_select(0, 0, 1, '{7'd4}, host.tag()));
      wait_commands();
      expect_status(command, STATUS_BUSY, "key select of a table that holds an entry after reset");
      expect_lookup(hv_for(0, dmt_layout::random_key(0)), 0, 1'b1, rule.action_ptr,
                    "reset key selects");
    end
    cycles(400);
    quiesce();
    check_all_registers();
    void'(send(make_control(OP_BUNDLE_OPEN)));
    void'(send(make_delete(0, '0)));
    void'(send(make_control(OP_BUNDLE_COMMIT)));
    wait_commands();
    quiesce();
    setup_layout();
  end
  parser.start(1'b1);
  random_bundle(50, 1'b0, 1'b0, 1'b0);
  wait_commands();
  quiesce();
  check_all_registers();
endtask

task dmt_test::test_registers();
  logic [31:0] data;
  logic [1:0] response;
  longint accepted;
  dmt_command command;
  int same_cycle = 0;
  logic [15:0] unmapped[$] = '{16'h018, 16'h01c, 16'h03c, 16'h10c, 16'h208, 16'h3a4, 16'hfffc};
  logic [15:0] read_only[$] = '{
      16'h000,
      16'h004,
      16'h008,
      16'h00c,
      16'h020,
      16'h030,
      16'h100,
      16'h200
  };
  start();
  quiesce();
  check_all_registers();

  // unmapped offsets and writes to read-only registers
  for (int i = 0; i < 40; i++) check_register(model.random_register_address(1'b0));
  foreach (unmapped[i]) check_register(unmapped[i]);
  for (int i = 0; i < 10; i++) begin
    logic [15:0] address = model.random_register_address(1'b0);
    write_register(address, $urandom(), 4'hf, response);
    if (response !== 2'b10)
      dmt_report::error($sformatf("write to unmapped %04h: response %0d", address, response));
  end
  foreach (read_only[i]) begin
    logic [15:0] address = read_only[i];
    write_register(address, $urandom(), 4'hf, response);
    if (response !== 2'b00)
      dmt_report::error($sformatf("write to read-only %04h: response %0d", address, response));
    check_register(address);
  end
  // address bits 1:0 are ignored
  check_register(16'h001);
  check_register(16'h006);

  // INT_ENABLE with strobes, unlisted bits zero
  write_register(16'h014, 32'hffff_ffff, 4'hf, response);
  check_register(16'h014);
  write_register(16'h014, 32'h0000_0000, 4'he, response);
  check_register(16'h014);
  write_register(16'h014, 32'h0000_0000, 4'h1, response);
  check_register(16'h014);

  // events: COMMAND_ERROR and FRAMING, BUNDLE_FAIL, COMMIT, OVERRUN
  command = new();
  command.beats.push_back(dmt_command::header(OP_BUNDLE_OPEN, 0, host.tag(), '0));
  command.beats.push_back('0);
  command.note = "two-beat OPEN";
  run_command(command);
  expect_status(command, STATUS_BAD_COMMAND, "framing error");
  quiesce();
  check_register(16'h010);
  check_all_registers();
  void'(send(make_control(OP_BUNDLE_OPEN)));
  void'(send(make_delete(0, dmt_layout::random_key(0))));
  void'(send(make_control(OP_BUNDLE_ABORT)));
  void'(send(make_control(OP_BUNDLE_OPEN)));
  void'(send(random_policy(1)));
  void'(send(make_control(OP_BUNDLE_COMMIT)));
  wait_commands();
  present(hv_for(0, '0));
  parser.schedule[last_scheduled+1] = hv_for(0, '0);
  last_scheduled++;
  quiesce();
  check_register(16'h010);
  check_register(16'h020);

  // write one to clear, lane by lane
  write_register(16'h010, 32'hffff_ffff, 4'h0, response);
  check_register(16'h010);
  write_register(16'h010, 32'hffff_ffff, 4'he, response);
  check_register(16'h010);
  write_register(16'h010, 32'h0000_0001, 4'h1, response);
  check_register(16'h010);
  for (int b = 0; b < 6; b++) begin
    write_register(16'h014, 32'(1 << b), 4'h1, response);
    check_irq();
  end
  write_register(16'h014, 32'h3f, 4'h1, response);
  check_irq();
  write_register(16'h010, 32'h0000_0006, 4'h1, response);
  check_register(16'h010);
  check_irq();
  write_register(16'h010, 32'h0000_003f, 4'h1, response);
  check_register(16'h010);
  check_irq();

  // traffic with drops and punts, then every counter
  void'(send(make_control(OP_BUNDLE_OPEN)));
  for (int i = 0; i < 30; i++) void'(send(make_add(random_rule(0, dmt_layout::random_key(0)))));
  for (int i = 0; i < 30; i++) void'(send(make_add(random_rule(4, dmt_layout::random_key(4)))));
  void'(send(make_policy(2, 0, 7, 20'h00222)));
  void'(send(make_policy(3, 2, 7, 20'h00333)));
  void'(send(make_control(OP_BUNDLE_COMMIT)));
  wait_commands();
  parser.start(1'b0);
  cycles(3000);
  quiesce();
  check_all_registers();

  // a read and a write of one register in the same cycle: the read returns the old value
  for (int i = 0; i < 16; i++) begin
    dmt_axil_request read_request = new();
    dmt_axil_request write_request = new();
    logic [5:0] old_enable = model.int_enable;
    logic [31:0] value = 32'($urandom_range(0, 63));
    longint start_cycle = env.cycle + 2;
    read_request.address = 16'h014;
    read_request.not_before = start_cycle;
    write_request.write = 1'b1;
    write_request.address = 16'h014;
    write_request.data = value;
    write_request.strobe = 4'hf;
    write_request.not_before = start_cycle;
    write_request.address_delay = i % 2;
    host.reads.push_back(read_request);
    host.writes.push_back(write_request);
    while (!read_request.done || !write_request.done) @(posedge vif.clk);
    model_write(16'h014, value, 4'hf);
    begin
      longint write_cycle = write_request.address_cycle > write_request.data_cycle ?
          write_request.address_cycle : write_request.data_cycle;
      if (read_request.address_cycle <= write_cycle) begin
        if (read_request.address_cycle == write_cycle) same_cycle++;
        if (read_request.read_data[5:0] !== old_enable)
          dmt_report::error($sformatf(
                            "read of INT_ENABLE with a write in the same cycle gave %02h, old value %02h",
                            read_request.read_data[5:0],
                            old_enable
                            ));
      end
    end
  end
  $display("MEASURE read_write_same_cycle=%0d", same_cycle);
  if (same_cycle == 0) dmt_report::error("no read and write of one register met in one cycle");
  check_all_registers();
endtask

// a counter read under traffic: exact for counters of keys and results, bounded for table
// counters, which count as the packet executes the table
task dmt_test::check_live_counter(logic [15:0] address, longint not_before, output bit checked,
                                  output longint accepted);
  logic [31:0] data;
  logic [1:0] response;
  dmt_axil_request request = new();
  longint limit = env.cycle + 2000;
  int unsigned low;
  int unsigned high;
  int unsigned in_flight;
  int offset = int'(address);
  int index;
  longint last_event = -1;
  checked = 1'b0;
  request.address = address;
  request.address_delay = not_before > 0 ? 0 : $urandom_range(0, 2);
  request.not_before = not_before;
  host.reads.push_back(request);
  while (!request.done && !request.lost && env.cycle < limit) @(posedge vif.clk);
  if (!request.done) return;
  accepted = request.address_cycle;
  data = request.read_data;
  in_flight = request.snapshot[LIVE_KEYS] - request.snapshot[LIVE_RESULTS];

  // A read taken in cycle r counts a key or result of cycle r - COUNT_FIRST_READ or earlier and
  // none later. snapshot_older comes from the history of live counts that the env shifts every
  // cycle, and its depth does not follow that constant, so the two must be changed together.
  case (offset)
    'h020:   index = LIVE_OVERRUNS;
    'h030:   index = LIVE_RESULTS;
    'h034:   index = LIVE_DROPS;
    'h038:   index = LIVE_PUNTS;
    default: index = -1;
  endcase
  if (index >= 0) begin
    low = request.snapshot_older[index];
    high = low;
    last_event = request.snapshot_last[index];
  end else begin
    int t = (offset - 'h100) / 16;
    if (offset[3:0] == 4'h0) begin
      low  = request.snapshot_older[LIVE_LOOKUPS+t];
      high = request.snapshot[LIVE_LOOKUPS+t] + in_flight;
    end else if (offset[3:0] == 4'h4) begin
      low  = request.snapshot_older[LIVE_HITS+t];
      high = request.snapshot[LIVE_HITS+t] + in_flight;
    end else begin
      low  = request.snapshot_older[LIVE_LOOKUPS+t] - request.snapshot_older[LIVE_HITS+t];
      high = request.snapshot[LIVE_LOOKUPS+t] - request.snapshot[LIVE_HITS+t] + in_flight;
    end
  end
  checked = 1'b1;
  if (request.response !== 2'b00 || data < low || data > high)
    dmt_report::error($sformatf(
                      "register %04h read %0d at cycle %0d under traffic, expected %0d..%0d (last event of the port counter at cycle %0d)",
                      address,
                      data,
                      request.address_cycle,
                      low,
                      high,
                      last_event
                      ));
endtask

// the register of a probed counter, the keys it counts at table t, and the model's count
function logic [15:0] dmt_test::probe_register(counter_probe_e probe, int t);
  case (probe)
    PROBE_LOOKUP: return 16'('h100 + 16 * t);
    PROBE_HIT:    return 16'('h104 + 16 * t);
    PROBE_MISS:   return 16'('h108 + 16 * t);
    PROBE_DROP:   return 16'h034;
    default:      return 16'h038;
  endcase
endfunction

function bit dmt_test::probe_counts_key(counter_probe_e probe, int t, dmt_result predicted);
  case (probe)
    PROBE_LOOKUP: return predicted.executed[t];
    PROBE_HIT:    return predicted.executed[t] && predicted.hit[t];
    PROBE_MISS:   return predicted.executed[t] && !predicted.hit[t];
    PROBE_DROP:   return predicted.disposition == DISP_DROP && int'(predicted.deciding_table) == t;
    default:      return predicted.disposition == DISP_PUNT && int'(predicted.deciding_table) == t;
  endcase
endfunction

function int unsigned dmt_test::probe_model_count(counter_probe_e probe, int t);
  case (probe)
    PROBE_LOOKUP: return model.lookup_count[t];
    PROBE_HIT:    return model.hit_count[t];
    PROBE_MISS:   return model.miss_count[t];
    PROBE_DROP:   return model.drop_count;
    default:      return model.punt_count;
  endcase
endfunction

// Keys two cycles apart that the probed counter counts at table t, then one read of the counter
// at the offset from the last key's result. With check set, the read must count exactly the keys
// whose result is COUNT_FIRST_READ or more cycles before it.
task dmt_test::read_probe_after_keys(counter_probe_e probe, int t, string label, int keys,
                                     int offset, bit check, output int counted, output bit failed);
  dmt_axil_request request = new();
  hv_t keys_found[$];
  longint key_cycle;
  longint read_cycle;
  longint limit;
  int unsigned count_before;
  int unsigned count_after;
  int unsigned expected;
  counted = -1;
  failed = 1'b0;

  for (int i = 0; i < keys; i++) begin
    bit found = 1'b0;
    for (int tries = 0; tries < 20000 && !found; tries++) begin
      hv_t hv = parser.make_hv();
      found = probe_counts_key(probe, t, model.predict(hv, '0, model.epoch));
      if (found) keys_found.push_back(hv);
    end
    if (!found) begin
      dmt_report::error($sformatf("no key found for %s", label));
      failed = 1'b1;
      return;
    end
  end

  // expected count from the model
  count_before = probe_model_count(probe, t);
  key_cycle = env.cycle + 8;
  if (key_cycle < last_scheduled + 3) key_cycle = last_scheduled + 3;
  foreach (keys_found[i]) parser.schedule[key_cycle+2*i] = keys_found[i];
  last_scheduled = key_cycle + 2 * (keys - 1);
  read_cycle = last_scheduled + longint'(LATENCY) + longint'(offset);
  expected = count_before;
  foreach (keys_found[i])
    if (key_cycle + 2 * i + longint'(LATENCY) + longint'(COUNT_FIRST_READ) <= read_cycle)
      expected++;

  request.address = probe_register(probe, t);
  request.not_before = read_cycle;
  host.reads.push_back(request);
  limit = read_cycle + 2000;
  while (!request.done && !request.lost && env.cycle < limit) @(posedge vif.clk);
  quiesce();

  count_after = probe_model_count(probe, t);
  if (count_after != count_before + keys)
    dmt_report::error($sformatf(
                      "the model counted %0d in %s for the key(s) from cycle %0d, %0d intended",
                      count_after - count_before,
                      label,
                      key_cycle,
                      keys
                      ));
  if (!request.done || request.address_cycle != read_cycle || request.response !== 2'b00 ||
      $isunknown(request.read_data) || request.read_data < count_before ||
      request.read_data > count_before + keys) begin
    dmt_report::error($sformatf(
                      "read of %s for %0d key(s) from cycle %0d: done %0b, taken at cycle %0d for %0d, response %0d, data %0d, %0d before the keys",
                      label,
                      keys,
                      key_cycle,
                      request.done,
                      request.address_cycle,
                      read_cycle,
                      request.response,
                      request.read_data,
                      count_before
                      ));
    failed = 1'b1;
    return;
  end
  counted = int'(request.read_data - count_before);
  if (check && request.read_data != expected)
    dmt_report::error($sformatf(
                      "%s read %0d in cycle %0d, %0d cycle(s) from the result of the last of %0d key(s) two cycles apart from cycle %0d, expected %0d (%0d before the keys)",
                      label,
                      request.read_data,
                      request.address_cycle,
                      offset,
                      keys,
                      key_cycle,
                      expected,
                      count_before
                      ));
endtask

// Lone keys read first_checked to last_checked cycles after their result, each read checked,
// and one read limit cycles after it. The first read that includes a lone key is then found by
// bisection and printed.
task dmt_test::search_first_read(counter_probe_e probe, int t, string label, int first_checked,
                                 int last_checked, int limit, inout int checked);
  int excluded = -int'(LATENCY) - 1;
  int included = limit + 1;
  int queued[$];
  bit failed = 1'b0;
  for (int offset = first_checked; offset <= last_checked; offset++) queued.push_back(offset);
  queued.push_back(limit);

  while (!failed && (queued.size() > 0 || (included <= limit && included - excluded > 1))) begin
    int offset;
    int counted;
    bit check = 1'b0;
    if (queued.size() > 0) begin
      offset = queued.pop_front();
      check  = offset <= last_checked;
    end else offset = (excluded + included) / 2;
    read_probe_after_keys(probe, t, label, 1, offset, check, counted, failed);
    if (failed) continue;
    if (check) checked++;
    if (counted == 1) begin
      if (offset < included) included = offset;
    end else if (offset > excluded) excluded = offset;
  end
  if (!failed && included <= limit)
    $display("MEASURE counters %s first_read_including_at_result_plus=%0d", label, included);
  else if (!failed)
    $display("MEASURE counters %s not included by a read at the result plus %0d", label, limit);
endtask

// random traffic over every table with drops, punts, overruns, failures and aborts, then every
// counter, occupancy and interrupt bit against the model
task dmt_test::test_counters();
  logic [ACL_KEY_W-1:0] masks[8];
  int memories[8] = '{3, 3, 3, 3, 0, 0, 0, 0};
  int vrfs[$] = '{1, 2, 7};
  int bundles = 30;
  int live_reads = 0;
  bit reading = 1'b1;
  logic [15:0] live_addresses[$] = '{16'h020, 16'h030, 16'h034, 16'h038};
  logic [1:0] response;
  void'($value$plusargs("bundles=%d", bundles));
  start();
  for (int t = 0; t < 6; t++)
    for (int k = 0; k < 3; k++) live_addresses.push_back(16'('h100 + 16 * t + 4 * k));
  masks[0] = byte_mask(2, 5);
  masks[1] = byte_mask(2, 9);
  masks[2] = byte_mask(14, 15);
  masks[3] = byte_mask(2, 39);
  for (int m = 4; m < 8; m++) masks[m] = '0;
  if (model.acl_built) begin
    acl_layout_setup(1, masks, memories);
    acl_layout_setup(5, masks, memories);
  end
  if (model.route_built) begin
    setup_vrfs(vrfs);
    parser.route_percent = 30;
  end
  write_register(16'h014, 32'($urandom_range(0, 63)), 4'h1, response);
  void'(send(make_control(OP_BUNDLE_OPEN)));
  void'(send(make_policy(4, 0, 7, 20'h00d04)));
  void'(send(make_policy(5, 2, 7, 20'h00d05)));
  void'(send(make_control(OP_BUNDLE_COMMIT)));
  wait_commands();
  parser.hit_percent = '{50, 60, 40, 0, 40, 60};
  parser.start(1'b0);

  // counter reads under traffic, in the background
  fork
    while (reading) begin
      bit checked;
      longint accepted;
      check_live_counter(live_addresses[$urandom_range(0, live_addresses.size()-1)], 0, checked,
                         accepted);
      if (checked) live_reads++;
      cycles($urandom_range(0, 20));
    end
  join_none

  for (int b = 0; b < bundles; b++) begin
    int kind = b % 3;
    bit abort_bundle = b % 5 == 3;
    bit inject_failure = b % 4 == 2;
    parser.start(b % 2 == 0);
    host.ready_percent = $urandom_range(30, 100);
    if (kind == 0 || (kind == 1 && !model.acl_built) || (kind == 2 && !model.route_built))
      random_bundle($urandom_range(5, 60), abort_bundle, inject_failure, b % 4 == 0);
    else if (kind == 1) acl_bundle($urandom_range(5, 60), abort_bundle, inject_failure);
    else begin
      void'(send(make_control(OP_BUNDLE_OPEN)));
      for (int i = 0; i < 30; i++) begin
        dmt_rule rule = model.store[3].random_rule();
        if (rule != null && i % 3 == 2) void'(send(make_route_delete(rule)));
        else void'(send(make_route_add(random_route(vrfs[i%3], i % 2))));
      end
      if (inject_failure) void'(send(make_route_delete(random_route(vrfs[0], 1))));
      if (b % 2 == 0) void'(send(random_policy(3)));
      void'(send(make_control(abort_bundle ? OP_BUNDLE_ABORT : OP_BUNDLE_COMMIT)));
    end
    wait_commands();

    // a burst of keys one cycle apart: every second one is dropped
    if (b % 3 == 1) begin
      longint target = env.cycle + 4;
      int length = $urandom_range(2, 6);
      if (target < last_scheduled + 2) target = last_scheduled + 2;
      for (int i = 0; i < length; i++) parser.schedule[target+i] = parser.make_hv();
      last_scheduled = target + length;
    end
    if (b % 10 == 9) begin
      write_register(16'h014, 32'($urandom_range(0, 63)), 4'h1, response);
      write_register(16'h010, 32'($urandom_range(0, 63)), 4'h1, response);
    end
  end
  reading = 1'b0;
  cycles(100);
  quiesce();

  // reads in the cycle of a dropped key or a result and one cycle after it do not count it, and
  // a read two cycles after it does
  for (int k = 0; k < 3; k++) begin
    for (int which = 0; which < 2; which++) begin
      longint event_cycle = env.cycle + 8;
      longint accepted;
      bit checked;
      if (event_cycle < last_scheduled + 3) event_cycle = last_scheduled + 3;
      if (which == 0) begin
        parser.schedule[event_cycle-1] = parser.make_hv();
        parser.schedule[event_cycle] = parser.make_hv();
        last_scheduled = event_cycle;
      end else begin
        parser.schedule[event_cycle] = parser.make_hv();
        last_scheduled = event_cycle;
        event_cycle += LATENCY;
      end
      check_live_counter(which == 0 ? 16'h020 : 16'h030, event_cycle + k, checked, accepted);
      $display("MEASURE counters %s read_at_event_plus=%0d",
               which == 0 ? "OVERRUN_COUNT" : "RESULT_COUNT", accepted - event_cycle);
      if (accepted != event_cycle + k)
        dmt_report::error(
            $sformatf("counter read taken at cycle %0d, wanted %0d", accepted, event_cycle + k));
    end
  end
  quiesce();

  // INT_STATUS.OVERRUN cleared in the cycle of a dropped key stays set, and one cycle later
  // it clears
  for (int k = 0; k < 3; k++) begin
    dmt_axil_request request = new();
    longint event_cycle = env.cycle + 8;
    longint limit = env.cycle + 400;
    if (event_cycle < last_scheduled + 3) event_cycle = last_scheduled + 3;
    parser.schedule[event_cycle-1] = parser.make_hv();
    parser.schedule[event_cycle] = parser.make_hv();
    last_scheduled = event_cycle;
    request.write = 1'b1;
    request.address = 16'h010;
    request.data = 32'h1;
    request.strobe = 4'h1;
    request.not_before = event_cycle + k;
    host.writes.push_back(request);
    while (!request.done && env.cycle < limit) @(posedge vif.clk);
    cycles(4);
    model.int_status[0] = k == 0;
    $display("MEASURE counters INT_STATUS_clear_at_overrun_plus=%0d,%0d",
             request.address_cycle - event_cycle, request.data_cycle - event_cycle);
    if (request.address_cycle != event_cycle + k || request.data_cycle != event_cycle + k)
      dmt_report::error($sformatf(
                        "INT_STATUS write taken at cycles %0d/%0d, wanted %0d",
                        request.address_cycle,
                        request.data_cycle,
                        event_cycle + k
                        ));
    check_register(16'h010);
  end
  quiesce();

  // Table counters around the result of a lone key, a fresh key per read. The reads one cycle
  // before the first that must include the key and in that cycle are checked, and the first
  // read that includes the key is then searched for and printed.
  if (name == "counter_cycle") begin
    string names[3] = '{"LOOKUP_COUNT", "HIT_COUNT", "MISS_COUNT"};
    counter_probe_e probes[3] = '{PROBE_LOOKUP, PROBE_HIT, PROBE_MISS};
    int checked = 0;

    // every miss policy goto the next table, so that a key reaches a table by missing before it
    void'(send(make_control(OP_BUNDLE_OPEN)));
    for (int t = 0; t < int'(TABLE_COUNT); t++)
      void'(send(make_policy(t, 1, t == 5 ? 7 : t + 1, action_ptr_t'(20'h10 + t))));
    void'(send(make_control(OP_BUNDLE_COMMIT)));
    wait_commands();
    quiesce();
    for (int t = 0; t < int'(TABLE_COUNT); t++)
      for (int counter = 0; counter < 3; counter++)
        search_first_read(probes[counter], t, $sformatf("%s(%0d)", names[counter], t),
                          COUNT_FIRST_READ - 1, COUNT_FIRST_READ, COUNT_FIRST_READ + 2, checked);
    $display("MEASURE counters table_counter_checks=%0d", checked);
    if (checked != 36) dmt_report::error($sformatf("%0d of 36 table counter reads checked", checked));
  end

  // DROP_COUNT and PUNT_COUNT around the results of keys that a drop or punt policy ends at each
  // table in turn, fresh keys for every read. Pairs of keys two cycles apart are read 0 to
  // COUNT_FIRST_READ cycles after the second result, and lone keys from one cycle before their
  // result to one cycle after the first read that must count them. The first read that includes
  // a lone key is then searched for and printed.
  if (name == "counter_disposition") begin
    string names[2] = '{"DROP_COUNT", "PUNT_COUNT"};
    counter_probe_e probes[2] = '{PROBE_DROP, PROBE_PUNT};
    int checked = 0;
    int wanted = 2 * int'(TABLE_COUNT) * (COUNT_FIRST_READ + 6);
    for (int t = 0; t < int'(TABLE_COUNT); t++)
      for (int counter = 0; counter < 2; counter++) begin
        string label = $sformatf("%s at table %0d", names[counter], t);
        bit failed = 1'b0;

        // a miss in table t drops or punts, every other miss goes to the next table
        void'(send(make_control(OP_BUNDLE_OPEN)));
        for (int u = 0; u < int'(TABLE_COUNT); u++)
          void'(send(make_policy(u, u == t ? (counter == 0 ? 0 : 2) : 1, u == 5 ? 7 : u + 1,
                                 action_ptr_t'(20'h20 + 2 * u + counter))));
        void'(send(make_control(OP_BUNDLE_COMMIT)));
        wait_commands();
        quiesce();

        // pairs
        for (int offset = 0; offset <= COUNT_FIRST_READ && !failed; offset++) begin
          int counted;
          read_probe_after_keys(probes[counter], t, label, 2, offset, 1'b1, counted, failed);
          if (!failed) checked++;
        end

        // lone keys
        if (!failed)
          search_first_read(probes[counter], t, label, COUNT_FIRST_READ - 3, COUNT_FIRST_READ + 1,
                            COUNT_FIRST_READ + 3, checked);
      end
    $display("MEASURE counters disposition_counter_checks=%0d", checked);
    if (checked != wanted)
      dmt_report::error($sformatf("%0d of %0d drop and punt counter reads checked", checked, wanted));
  end
  $display(
      "MEASURE counters live_reads=%0d results=%0d drops=%0d punts=%0d overruns=%0d commits=%0d aborts=%0d fails=%0d",
      live_reads, model.result_count, model.drop_count, model.punt_count, model.overrun_count,
      model.commit_count, model.abort_count, model.fail_count);
  if (live_reads < 50)
    dmt_report::error($sformatf("only %0d counter reads under traffic", live_reads));
  if (model.drop_count == 0 || model.punt_count == 0 || model.overrun_count == 0 ||
      model.abort_count == 0 || model.fail_count == 0)
    dmt_report::error("some counter never moved");
  check_all_registers();

  // every interrupt bit enabled alone, then cleared one by one
  for (int bit_index = 0; bit_index < 6; bit_index++) begin
    write_register(16'h014, 32'(1 << bit_index), 4'h1, response);
    check_register(16'h010);
    check_irq();
  end
  write_register(16'h014, 32'h3f, 4'h1, response);
  for (int bit_index = 0; bit_index < 6; bit_index++) begin
    write_register(16'h010, 32'(1 << bit_index), 4'h1, response);
    check_register(16'h010);
    check_irq();
  end
  check_all_registers();
endtask
