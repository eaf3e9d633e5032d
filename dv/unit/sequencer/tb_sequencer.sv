module tb_sequencer;

  import dmt_pkg::*;

  localparam int unsigned RULE_COUNT = 16;
  localparam int unsigned HISTORY = 256;
  localparam int unsigned RESPONSE_SLOTS = 64;
  localparam int unsigned CAPTURE_SLOTS = 8;
  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned ERROR_PRINT_LIMIT = 20;
  localparam longint NEVER = -1000;

  typedef struct packed {
    logic    hit;
    action_t action;
  } rule_t;

  typedef struct {
    metadata_t                                metadata;
    table_id_t                                next_table;
    logic [TABLE_COUNT-1:0]                   executed;
    logic [TABLE_COUNT-1:0]                   hit;
    logic [TABLE_COUNT-1:0][ACTION_PTR_W-1:0] action_ptr;
    disposition_e                             disposition;
    table_id_t                                deciding_table;
    logic                                     pending_differs;
    logic [TABLE_COUNT-1:0]                   skipped;
  } walk_t;

  typedef enum int {
    TRAFFIC_ALTERNATE,
    TRAFFIC_RANDOM,
    TRAFFIC_BURST
  } traffic_e;

  typedef enum int {
    GOTO_NEXT,
    GOTO_FORWARD
  } goto_e;

  // design ports
  logic clk;
  logic rst_n;
  logic hv_valid;
  logic [TAG_W-1:0] hv_tag;
  logic [HV_W-1:0] hv_data;
  generation_t bundle_seq_generation;
  logic bundle_seq_flag_parity;
  miss_policy_t [TABLE_COUNT-1:0] bundle_seq_policy_active;
  miss_policy_t [TABLE_COUNT-1:0] bundle_seq_policy_pending;
  logic [TABLE_COUNT-1:0] bundle_seq_policy_dirty;
  logic [TABLE_COUNT-1:0] seq_kb_valid;
  logic [TABLE_COUNT-1:0][HV_W-1:0] seq_kb_header;
  metadata_t [TABLE_COUNT-1:0] seq_kb_metadata;
  logic [TABLE_COUNT-1:0] seq_engine_lookup_valid;
  logic [TABLE_COUNT-1:0] seq_engine_gen_parity;
  logic [TABLE_COUNT-1:0] engine_seq_hit;
  action_t [TABLE_COUNT-1:0] engine_seq_action;
  logic result_valid;
  result_t result;
  logic seq_csr_overrun;
  logic [TABLE_COUNT-1:0] seq_csr_lookup;
  logic [TABLE_COUNT-1:0] seq_csr_hit;
  logic seq_csr_result;
  logic seq_csr_drop;
  logic seq_csr_punt;

  // engine rule tables, keyed by one header byte and the metadata
  rule_t rules[TABLE_COUNT][RULE_COUNT];

  // per-cycle record of what the design saw
  logic history_reset[HISTORY];
  logic history_accept[HISTORY];
  logic [TAG_W-1:0] history_tag[HISTORY];
  logic [HV_W-1:0] history_header[HISTORY];
  generation_t history_generation[HISTORY];
  logic history_flag_parity[HISTORY];
  miss_policy_t [TABLE_COUNT-1:0] history_active[HISTORY];
  miss_policy_t [TABLE_COUNT-1:0] history_pending[HISTORY];
  logic [TABLE_COUNT-1:0] history_dirty[HISTORY];

  // engine model state
  longint capture_cycle[TABLE_COUNT][CAPTURE_SLOTS];
  logic [HV_W-1:0] capture_header[TABLE_COUNT][CAPTURE_SLOTS];
  metadata_t capture_metadata[TABLE_COUNT][CAPTURE_SLOTS];
  longint response_cycle[TABLE_COUNT][RESPONSE_SLOTS];
  rule_t response_rule[TABLE_COUNT][RESPONSE_SLOTS];

  longint cycle;
  longint last_reset_cycle;
  logic accept_previous;
  logic overrun_expected;
  logic result_event_expected;
  disposition_e result_event_disposition;
  logic [TABLE_COUNT-1:0] result_event_executed;
  logic [TABLE_COUNT-1:0] result_event_hit;
  int unsigned error_count;
  string test_name;
  int unsigned seed;

  // stimulus knobs
  traffic_e traffic_mode;
  int unsigned traffic_enable;
  int unsigned policy_change_percent;

  // coverage of the run
  int unsigned count_accepted;
  int unsigned count_overrun;
  int unsigned count_results;
  int unsigned count_killed;
  int unsigned count_disposition[3];
  int unsigned count_executed[TABLE_COUNT];
  int unsigned count_hit[TABLE_COUNT];
  int unsigned count_skipped[TABLE_COUNT];
  int unsigned count_pending_differs;
  int unsigned count_metadata_changed;
  int unsigned count_resets;

  dmt_sequencer u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .hv_valid                 (hv_valid),
      .hv_tag                   (hv_tag),
      .hv_data                  (hv_data),
      .bundle_seq_generation    (bundle_seq_generation),
      .bundle_seq_flag_parity   (bundle_seq_flag_parity),
      .bundle_seq_policy_active (bundle_seq_policy_active),
      .bundle_seq_policy_pending(bundle_seq_policy_pending),
      .bundle_seq_policy_dirty  (bundle_seq_policy_dirty),
      .seq_kb_valid             (seq_kb_valid),
      .seq_kb_header            (seq_kb_header),
      .seq_kb_metadata          (seq_kb_metadata),
      .seq_engine_lookup_valid  (seq_engine_lookup_valid),
      .seq_engine_gen_parity    (seq_engine_gen_parity),
      .engine_seq_hit           (engine_seq_hit),
      .engine_seq_action        (engine_seq_action),
      .result_valid             (result_valid),
      .result                   (result),
      .seq_csr_overrun          (seq_csr_overrun),
      .seq_csr_lookup           (seq_csr_lookup),
      .seq_csr_hit              (seq_csr_hit),
      .seq_csr_result           (seq_csr_result),
      .seq_csr_drop             (seq_csr_drop),
      .seq_csr_punt             (seq_csr_punt)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic int unsigned engine_cycles(int unsigned table_index);
    case (TABLE_KIND[table_index])
      KIND_ACL: return ACL_LOOKUP_CYCLES;
      KIND_LPM: return LPM_LOOKUP_CYCLES;
      default:  return EM_LOOKUP_CYCLES;
    endcase
  endfunction

  // cycle of the key at the engine, and of its answer
  function automatic longint key_cycle(longint entry_cycle, int unsigned table_index);
    return entry_cycle + SLOT_START[table_index] + KEY_BUILD_CYCLES;
  endfunction

  function automatic longint answer_cycle(longint entry_cycle, int unsigned table_index);
    return key_cycle(entry_cycle, table_index) + engine_cycles(table_index);
  endfunction

  function automatic int unsigned ring(longint at_cycle, int unsigned size);
    return int'(at_cycle % size);
  endfunction

  function automatic void fail(string message);
    error_count++;
    if (error_count <= ERROR_PRINT_LIMIT) begin
      $error("cycle %0d: %s", cycle, message);
    end
  endfunction

  function automatic table_id_t random_forward(int unsigned table_index);
    int unsigned choices;
    int unsigned pick;
    choices = TABLE_COUNT - 1 - table_index;
    pick    = $urandom_range(choices);
    if (pick == choices) begin
      return TABLE_END;
    end
    return TABLE_ID_W'(table_index + 1 + pick);
  endfunction

  function automatic metadata_t random_mask();
    case ($urandom_range(
        3
    ))
      0: return '0;
      1: return '1;
      2: return metadata_t'(32'hff) << (8 * $urandom_range(3));
      default: return $urandom;
    endcase
  endfunction

  function automatic miss_policy_t random_policy(int unsigned table_index);
    miss_policy_t policy;
    int unsigned  pick;
    pick              = $urandom_range(99);
    policy.kind       = pick < 20 ? MISS_DROP : (pick < 35 ? MISS_PUNT : MISS_GOTO);
    policy.goto_table = random_forward(table_index);
    policy.action_ptr = ACTION_PTR_W'($urandom);
    return policy;
  endfunction

  function automatic logic [HV_W-1:0] random_header();
    logic [HV_W-1:0] header;
    for (int w = 0; w < HV_W / 32; w++) begin
      header[32*w+:32] = $urandom;
    end
    return header;
  endfunction

  function automatic void fill_rules(int unsigned hit_percent, goto_e goto_mode);
    for (int t = 0; t < TABLE_COUNT; t++) begin
      for (int r = 0; r < RULE_COUNT; r++) begin
        rules[t][r].hit = $urandom_range(99) < hit_percent;
        rules[t][r].action.goto_table = goto_mode == GOTO_NEXT ?
            (t == TABLE_COUNT - 1 ? TABLE_END : TABLE_ID_W'(t + 1)) : random_forward(t);
        rules[t][r].action.meta_mask = random_mask();
        rules[t][r].action.meta_value = $urandom;
        rules[t][r].action.action_ptr = ACTION_PTR_W'($urandom);
      end
    end
  endfunction

  function automatic rule_t lookup(int unsigned table_index, logic [HV_W-1:0] header,
                                   metadata_t metadata);
    logic [7:0] key;
    key = header[8*(8+table_index)+:8] ^ metadata[8*(table_index%META_BYTES)+:8];
    return rules[table_index][key%RULE_COUNT];
  endfunction

  // reference walk of one packet over the tables below upto
  function automatic walk_t walk(longint entry_cycle, int unsigned upto);
    walk_t                   state;
    logic         [HV_W-1:0] header;
    rule_t                   rule;
    miss_policy_t            policy;
    int unsigned             entry_index;
    int unsigned             answer_index;
    logic                    use_pending;

    entry_index           = ring(entry_cycle, HISTORY);
    header                = history_header[entry_index];
    state.metadata        = header[META_W-1:0];
    state.next_table      = '0;
    state.executed        = '0;
    state.hit             = '0;
    state.action_ptr      = '0;
    state.disposition     = DISP_FORWARD;
    state.deciding_table  = '0;
    state.pending_differs = 1'b0;
    state.skipped         = '0;

    for (int unsigned t = 0; t < upto; t++) begin
      if (state.next_table != TABLE_ID_W'(t)) begin
        state.skipped[t] = state.next_table != TABLE_END;
        continue;
      end
      state.executed[t] = 1'b1;
      rule = lookup(t, header, state.metadata);
      if (rule.hit) begin
        state.hit[t] = 1'b1;
        state.action_ptr[t] = rule.action.action_ptr;
        state.metadata      = (state.metadata & ~rule.action.meta_mask) |
                              (rule.action.meta_value & rule.action.meta_mask);
        state.next_table = rule.action.goto_table;
        if (rule.action.goto_table == TABLE_END) begin
          state.disposition    = DISP_FORWARD;
          state.deciding_table = TABLE_ID_W'(t);
        end
      end else begin
        answer_index = ring(answer_cycle(entry_cycle, t), HISTORY);
        use_pending  = history_dirty[answer_index][t] &&
                       history_generation[entry_index][0] == history_flag_parity[answer_index];
        policy = use_pending ? history_pending[answer_index][t] : history_active[answer_index][t];
        if (policy != history_active[answer_index][t]) begin
          state.pending_differs = 1'b1;
        end
        state.action_ptr[t] = policy.action_ptr;
        case (policy.kind)
          MISS_GOTO: begin
            state.next_table = policy.goto_table;
            if (policy.goto_table == TABLE_END) begin
              state.disposition    = DISP_FORWARD;
              state.deciding_table = TABLE_ID_W'(t);
            end
          end
          MISS_PUNT: begin
            state.next_table     = TABLE_END;
            state.disposition    = DISP_PUNT;
            state.deciding_table = TABLE_ID_W'(t);
          end
          default: begin
            state.next_table     = TABLE_END;
            state.disposition    = DISP_DROP;
            state.deciding_table = TABLE_ID_W'(t);
          end
        endcase
      end
    end
    return state;
  endfunction

  function automatic logic packet_alive(longint entry_cycle);
    if (entry_cycle < 0 || entry_cycle <= last_reset_cycle) begin
      return 1'b0;
    end
    return history_accept[ring(entry_cycle, HISTORY)];
  endfunction

  // per-cycle model and checks
  always @(posedge clk) begin
    int unsigned index;
    logic        accept;
    longint      entry_cycle;
    walk_t       state;
    logic        expected;
    int unsigned slot;
    rule_t       answer;
    result_t     expected_result;

    index                      = ring(cycle, HISTORY);
    history_reset[index]       = !rst_n;
    history_tag[index]         = hv_tag;
    history_header[index]      = hv_data;
    history_generation[index]  = bundle_seq_generation;
    history_flag_parity[index] = bundle_seq_flag_parity;
    history_active[index]      = bundle_seq_policy_active;
    history_pending[index]     = bundle_seq_policy_pending;
    history_dirty[index]       = bundle_seq_policy_dirty;

    // acceptance, reset kills everything in flight
    if (!rst_n) begin
      if (last_reset_cycle != cycle - 1) begin
        count_resets++;
      end
      last_reset_cycle = cycle;
      accept           = 1'b0;
      for (int t = 0; t < TABLE_COUNT; t++) begin
        for (int s = 0; s < RESPONSE_SLOTS; s++) begin
          response_cycle[t][s] = NEVER;
        end
      end
    end else begin
      accept = hv_valid && !accept_previous;
    end
    history_accept[index] = accept;
    accept_previous       = accept;
    if (accept) begin
      count_accepted++;
    end
    if (rst_n && hv_valid && !accept) begin
      count_overrun++;
    end

    // an event due in a reset cycle is lost with the flop
    overrun_expected = overrun_expected && rst_n;
    if (seq_csr_overrun !== overrun_expected) begin
      fail($sformatf("overrun event %b, expected %b", seq_csr_overrun, overrun_expected));
    end
    overrun_expected = rst_n && hv_valid && !accept;

    for (int unsigned t = 0; t < TABLE_COUNT; t++) begin
      // key build request at the slot's first stage
      entry_cycle = cycle - SLOT_START[t];
      expected    = 1'b0;
      if (packet_alive(entry_cycle)) begin
        state    = walk(entry_cycle, t);
        expected = state.next_table == TABLE_ID_W'(t);
        if (expected && seq_kb_valid[t] === 1'b1) begin
          if (seq_kb_header[t] !== history_header[ring(entry_cycle, HISTORY)]) begin
            fail($sformatf("table %0d key header differs", t));
          end
          if (seq_kb_metadata[t] !== state.metadata) begin
            fail($sformatf(
                 "table %0d key metadata %h, expected %h", t, seq_kb_metadata[t], state.metadata));
          end
        end
      end
      if (seq_kb_valid[t] !== expected) begin
        fail($sformatf("table %0d key valid %b, expected %b", t, seq_kb_valid[t], expected));
      end
      slot                      = ring(cycle, CAPTURE_SLOTS);
      capture_cycle[t][slot]    = seq_kb_valid[t] === 1'b1 ? cycle : NEVER;
      capture_header[t][slot]   = seq_kb_header[t];
      capture_metadata[t][slot] = seq_kb_metadata[t];

      // lookup at the key stage, answered by the engine model
      entry_cycle               = cycle - SLOT_START[t] - KEY_BUILD_CYCLES;
      expected                  = 1'b0;
      if (packet_alive(entry_cycle)) begin
        state    = walk(entry_cycle, t);
        expected = state.next_table == TABLE_ID_W'(t);
      end
      if (seq_engine_lookup_valid[t] !== expected) begin
        fail($sformatf(
             "table %0d lookup valid %b, expected %b", t, seq_engine_lookup_valid[t], expected));
      end
      if (seq_engine_lookup_valid[t] === 1'b1) begin
        if (expected && seq_engine_gen_parity[t] !== history_generation[ring(
                entry_cycle, HISTORY
            )][0]) begin
          fail($sformatf("table %0d generation parity", t));
        end
        slot = ring(cycle - KEY_BUILD_CYCLES, CAPTURE_SLOTS);
        if (capture_cycle[t][slot] != cycle - KEY_BUILD_CYCLES) begin
          fail($sformatf("table %0d lookup without key request", t));
        end
        answer = lookup(t, capture_header[t][slot], capture_metadata[t][slot]);
        slot = ring(cycle + engine_cycles(t), RESPONSE_SLOTS);
        response_cycle[t][slot] = cycle + engine_cycles(t);
        response_rule[t][slot] = answer;
      end

    end

    // result
    entry_cycle = cycle - LATENCY;
    expected    = packet_alive(entry_cycle);
    if (result_valid !== expected) begin
      fail($sformatf("result valid %b, expected %b", result_valid, expected));
    end
    if (!expected && entry_cycle >= 0 && history_accept[ring(entry_cycle, HISTORY)]) begin
      count_killed++;
    end
    if (expected) begin
      state                          = walk(entry_cycle, TABLE_COUNT);
      expected_result.tag            = history_tag[ring(entry_cycle, HISTORY)];
      expected_result.action_ptr     = state.action_ptr;
      expected_result.executed       = state.executed;
      expected_result.hit            = state.hit;
      expected_result.metadata       = state.metadata;
      expected_result.generation     = history_generation[ring(entry_cycle, HISTORY)];
      expected_result.disposition    = state.disposition;
      expected_result.deciding_table = state.deciding_table;
      if (state.next_table != TABLE_END) begin
        fail("reference walk did not end");
      end
      if (result !== expected_result) begin
        fail($sformatf("result %p, expected %p", result, expected_result));
      end
      count_results++;
      count_disposition[state.disposition]++;
      if (state.pending_differs) begin
        count_pending_differs++;
      end
      if (state.metadata != history_header[ring(entry_cycle, HISTORY)][META_W-1:0]) begin
        count_metadata_changed++;
      end
      for (int t = 0; t < TABLE_COUNT; t++) begin
        if (state.executed[t]) begin
          count_executed[t]++;
        end
        if (state.hit[t]) begin
          count_hit[t]++;
        end
        if (state.skipped[t]) begin
          count_skipped[t]++;
        end
      end
    end
    // result events follow one cycle after the result
    result_event_expected = result_event_expected && rst_n;
    if (seq_csr_result !== result_event_expected ||
        seq_csr_drop !== (result_event_expected && result_event_disposition == DISP_DROP) ||
        seq_csr_punt !== (result_event_expected && result_event_disposition == DISP_PUNT)) begin
      fail($sformatf("result events %b%b%b", seq_csr_result, seq_csr_drop, seq_csr_punt));
    end
    if (seq_csr_lookup !== (result_event_expected ? result_event_executed : '0) ||
        seq_csr_hit !== (result_event_expected ? result_event_executed & result_event_hit : '0)) begin
      fail($sformatf("table events %b %b", seq_csr_lookup, seq_csr_hit));
    end
    result_event_expected = rst_n && expected;
    result_event_disposition = state.disposition;
    result_event_executed = state.executed;
    result_event_hit = state.hit;

    // engine answers for the next cycle, garbage when none is due
    for (int t = 0; t < TABLE_COUNT; t++) begin
      slot = ring(cycle + 1, RESPONSE_SLOTS);
      if (response_cycle[t][slot] == cycle + 1) begin
        engine_seq_hit[t]    <= response_rule[t][slot].hit;
        engine_seq_action[t] <= response_rule[t][slot].action;
      end else begin
        engine_seq_hit[t]    <= 1'($urandom);
        engine_seq_action[t] <= ACTION_W'({$urandom, $urandom, $urandom});
      end
    end

    cycle = cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      fail("watchdog expired");
      $display("TEST FAILED %s (watchdog)", test_name);
      $finish;
    end
  end

  // header vectors
  logic hv_valid_previous;

  always @(posedge clk) begin
    logic send;
    case (traffic_mode)
      TRAFFIC_ALTERNATE: send = !hv_valid_previous;
      TRAFFIC_RANDOM:    send = $urandom_range(1) == 1;
      default:           send = $urandom_range(9) < 8;
    endcase
    send = send && traffic_enable != 0;
    hv_valid_previous = send;
    hv_valid <= send;
    hv_tag   <= hv_tag + TAG_W'(send);
    hv_data  <= send ? random_header() : {16{$urandom}};
  end

  // bundle state, policies and flag owner parity moving under traffic
  always @(posedge clk) begin
    for (int t = 0; t < TABLE_COUNT; t++) begin
      if ($urandom_range(99) < policy_change_percent) begin
        bundle_seq_policy_active[t] <= random_policy(t);
      end
      if ($urandom_range(99) < policy_change_percent) begin
        bundle_seq_policy_pending[t] <= random_policy(t);
      end
      if ($urandom_range(99) < policy_change_percent) begin
        bundle_seq_policy_dirty[t] <= !bundle_seq_policy_dirty[t];
      end
    end
    if ($urandom_range(15) == 0) begin
      bundle_seq_flag_parity <= !bundle_seq_flag_parity;
    end
    if ($urandom_range(31) == 0) begin
      bundle_seq_generation <= bundle_seq_generation + 1'b1;
    end
  end

  task automatic idle(int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic drain();
    traffic_enable = 0;
    idle(LATENCY + 8);
  endtask

  task automatic run_phase(string name, int unsigned hit_percent, goto_e goto_mode, traffic_e mode,
                           int unsigned cycles, int unsigned resets);
    fill_rules(hit_percent, goto_mode);
    traffic_mode   = mode;
    traffic_enable = 1;
    for (int r = 0; r <= resets; r++) begin
      idle(cycles / (resets + 1));
      if (r < resets) begin
        rst_n <= 1'b0;
        idle($urandom_range(1, 4));
        rst_n <= 1'b1;
      end
    end
    drain();
    $display("phase %s done at cycle %0d, errors %0d", name, cycle, error_count);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "sequencer";
    end
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    $display("TEST STARTED %s", test_name);

    // The bench changes miss policies at random in any cycle, outside the
    // bundle protocol that these checks take for granted, and checks the
    // policy each packet saw against its own history instead.
    $assertoff(0, u_dut.u_dmt_sequencer_checker.g_policy[0].a_policy_view_held);
    $assertoff(0, u_dut.u_dmt_sequencer_checker.g_policy[1].a_policy_view_held);
    $assertoff(0, u_dut.u_dmt_sequencer_checker.g_policy[2].a_policy_view_held);
    $assertoff(0, u_dut.u_dmt_sequencer_checker.g_policy[3].a_policy_view_held);
    $assertoff(0, u_dut.u_dmt_sequencer_checker.g_policy[4].a_policy_view_held);
    $assertoff(0, u_dut.u_dmt_sequencer_checker.g_policy[5].a_policy_view_held);

    for (int t = 0; t < TABLE_COUNT; t++) begin
      for (int s = 0; s < RESPONSE_SLOTS; s++) begin
        response_cycle[t][s] = NEVER;
      end
      for (int s = 0; s < CAPTURE_SLOTS; s++) begin
        capture_cycle[t][s] = NEVER;
      end
    end
    rst_n                   = 1'b1;
    hv_valid                = 1'b0;
    hv_tag                  = '0;
    hv_data                 = '0;
    hv_valid_previous       = 1'b0;
    bundle_seq_generation   = '0;
    bundle_seq_flag_parity  = 1'b0;
    bundle_seq_policy_dirty = '0;
    engine_seq_hit          = '0;
    engine_seq_action       = '0;
    for (int t = 0; t < TABLE_COUNT; t++) begin
      bundle_seq_policy_active[t]  = random_policy(t);
      bundle_seq_policy_pending[t] = random_policy(t);
    end
    cycle                 = 0;
    last_reset_cycle      = -1;
    accept_previous       = 1'b0;
    overrun_expected      = 1'b0;
    result_event_expected = 1'b0;
    error_count           = 0;
    traffic_mode          = TRAFFIC_ALTERNATE;
    traffic_enable        = 0;
    policy_change_percent = 2;
    fill_rules(0, GOTO_NEXT);

    // a real falling edge, so the asynchronous reset acts on a random start state
    #1 rst_n = 1'b0;

    idle(4);
    rst_n <= 1'b1;
    idle(4);

    run_phase("chain", 100, GOTO_NEXT, TRAFFIC_ALTERNATE, 2000, 0);
    run_phase("skip", 100, GOTO_FORWARD, TRAFFIC_ALTERNATE, 4000, 0);
    run_phase("miss", 0, GOTO_FORWARD, TRAFFIC_ALTERNATE, 6000, 0);
    run_phase("mixed", 50, GOTO_FORWARD, TRAFFIC_ALTERNATE, 8000, 0);
    policy_change_percent = 10;
    run_phase("policy churn", 30, GOTO_FORWARD, TRAFFIC_ALTERNATE, 6000, 0);
    policy_change_percent = 2;
    run_phase("overrun", 60, GOTO_FORWARD, TRAFFIC_RANDOM, 6000, 0);
    run_phase("burst", 70, GOTO_NEXT, TRAFFIC_BURST, 4000, 0);
    run_phase("reset", 50, GOTO_FORWARD, TRAFFIC_RANDOM, 6000, 5);

    $display("accepted %0d, results %0d, killed by reset %0d, overruns %0d, resets %0d",
             count_accepted, count_results, count_killed, count_overrun, count_resets);
    $display("forward %0d, drop %0d, punt %0d, pending policy used %0d, metadata changed %0d",
             count_disposition[DISP_FORWARD], count_disposition[DISP_DROP],
             count_disposition[DISP_PUNT], count_pending_differs, count_metadata_changed);
    for (int t = 0; t < TABLE_COUNT; t++) begin
      $display("table %0d: executed %0d, hit %0d, bypassed %0d", t, count_executed[t],
               count_hit[t], count_skipped[t]);
    end

    // the run must have exercised what it claims to check
    if (count_results < 5000 || count_killed == 0 || count_overrun == 0 || count_resets < 5 ||
        count_disposition[DISP_FORWARD] == 0 || count_disposition[DISP_DROP] == 0 ||
        count_disposition[DISP_PUNT] == 0 || count_pending_differs == 0 ||
        count_metadata_changed == 0) begin
      fail("coverage of the run is short");
    end
    for (int t = 0; t < TABLE_COUNT; t++) begin
      if (count_executed[t] == 0 || count_hit[t] == 0 || count_hit[t] == count_executed[t] ||
          (t > 0 && t < TABLE_COUNT - 1 && count_skipped[t] == 0)) begin
        fail($sformatf("table %0d not exercised", t));
      end
    end

    if (error_count == 0) begin
      $display("TEST PASSED %s", test_name);
    end else begin
      $display("TEST FAILED %s (%0d errors)", test_name, error_count);
    end
    $finish;
  end

endmodule
