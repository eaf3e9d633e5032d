module dmt_sequencer_checker
  import dmt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic             hv_valid,
    input logic [TAG_W-1:0] hv_tag,

    input logic [TABLE_COUNT-1:0] seq_kb_valid,
    input logic [TABLE_COUNT-1:0] seq_engine_lookup_valid,

    input logic                        slot_valid     [TABLE_COUNT+1],
    input table_id_t                   slot_next_table[TABLE_COUNT+1],
    input logic      [TABLE_COUNT-1:0] slot_executed  [TABLE_COUNT+1],
    input logic      [TABLE_COUNT-1:0] slot_hit       [TABLE_COUNT+1],

    input logic    seq_csr_overrun,
    input logic    result_valid,
    // metadata and generation are left to the testbench
    // verilator lint_off UNUSEDSIGNAL
    input result_t result,
    // verilator lint_on UNUSEDSIGNAL

    // only the parity of the generation decides the policy copy
    // verilator lint_off UNUSEDSIGNAL
    input generation_t                    bundle_seq_generation,
    // verilator lint_on UNUSEDSIGNAL
    input logic                           bundle_seq_flag_parity,
    input miss_policy_t [TABLE_COUNT-1:0] bundle_seq_policy_active,
    input miss_policy_t [TABLE_COUNT-1:0] bundle_seq_policy_pending,
    input logic         [TABLE_COUNT-1:0] bundle_seq_policy_dirty,
    input miss_policy_t [TABLE_COUNT-1:0] slot_policy_engine
);

  logic             accepted_previous;
  logic             hv_accept;
  logic             accept_history    [LATENCY+1];
  logic             overrun_history   [LATENCY+1];
  logic [TAG_W-1:0] tag_history       [LATENCY+1];

  // own view of acceptance
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted_previous <= 1'b0;
    end else begin
      accepted_previous <= hv_accept;
    end
  end

  assign hv_accept          = hv_valid && !accepted_previous;
  assign accept_history[0]  = hv_accept;
  assign overrun_history[0] = hv_valid && !hv_accept;
  assign tag_history[0]     = hv_tag;

  // history kept in flops because a deep $past is slow in simulation
  for (genvar k = 1; k <= LATENCY; k++) begin : g_entry_history
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        accept_history[k]  <= 1'b0;
        overrun_history[k] <= 1'b0;
      end else begin
        accept_history[k]  <= accept_history[k-1];
        overrun_history[k] <= overrun_history[k-1];
      end
    end

    always_ff @(posedge clk) begin
      tag_history[k] <= tag_history[k-1];
    end
  end

  default clocking @(posedge clk);
  endclocking

  // assertions sample the asynchronous reset, which the design only uses as a reset
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  // fixed latency, one result per accepted vector
  a_result_latency :
  assert property (accept_history[LATENCY] |-> result_valid && result.tag == tag_history[LATENCY]);

  a_result_accepted :
  assert property (result_valid |-> accept_history[LATENCY]);

  a_overrun_no_result :
  assert property (overrun_history[LATENCY] |-> !result_valid);

  a_overrun_event :
  assert property (seq_csr_overrun == overrun_history[1]);

  // slot walk
  for (genvar t = 0; t < TABLE_COUNT; t++) begin : g_slot
    localparam table_id_t THIS_TABLE = TABLE_ID_W'(t);
    localparam int unsigned DEPTH = SLOT_CYCLES[t];

    logic                        request_history   [KEY_BUILD_CYCLES+1];
    logic                        valid_history     [           DEPTH+1];
    table_id_t                   next_table_history[           DEPTH+1];
    logic      [TABLE_COUNT-1:0] executed_history  [           DEPTH+1];
    logic      [TABLE_COUNT-1:0] hit_history       [           DEPTH+1];
    logic                        entry_valid;
    table_id_t                   entry_next_table;
    logic      [TABLE_COUNT-1:0] entry_executed;
    logic      [TABLE_COUNT-1:0] entry_hit;
    logic      [TABLE_COUNT-1:0] executed_change;
    logic      [TABLE_COUNT-1:0] hit_change;

    assign valid_history[0]      = slot_valid[t];
    assign next_table_history[0] = slot_next_table[t];
    assign executed_history[0]   = slot_executed[t];
    assign hit_history[0]        = slot_hit[t];

    assign request_history[0]    = seq_kb_valid[t];

    for (genvar k = 1; k <= KEY_BUILD_CYCLES; k++) begin : g_request
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          request_history[k] <= 1'b0;
        end else begin
          request_history[k] <= request_history[k-1];
        end
      end
    end

    for (genvar k = 1; k <= DEPTH; k++) begin : g_slot_history
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_history[k] <= 1'b0;
        end else begin
          valid_history[k] <= valid_history[k-1];
        end
      end

      always_ff @(posedge clk) begin
        next_table_history[k] <= next_table_history[k-1];
        executed_history[k]   <= executed_history[k-1];
        hit_history[k]        <= hit_history[k-1];
      end
    end

    // the same packet at the slot's first stage
    assign entry_valid      = valid_history[DEPTH];
    assign entry_next_table = next_table_history[DEPTH];
    assign entry_executed   = executed_history[DEPTH];
    assign entry_hit        = hit_history[DEPTH];
    assign executed_change  = slot_executed[t+1] ^ entry_executed;
    assign hit_change       = slot_hit[t+1] ^ entry_hit;

    a_valid_carried :
    assert property (slot_valid[t+1] == entry_valid);

    a_key_request :
    assert property (seq_kb_valid[t] == (slot_valid[t] && slot_next_table[t] == THIS_TABLE));

    a_lookup_issue :
    assert property (seq_engine_lookup_valid[t] == request_history[KEY_BUILD_CYCLES]);

    a_goto_forward :
    assert property (slot_valid[t+1] |-> slot_next_table[t+1] >= entry_next_table);

    a_executed_moves_on :
    assert property (slot_valid[t+1] && slot_executed[t+1][t] |->
                     slot_next_table[t+1] > THIS_TABLE);

    a_executed_when_next :
    assert property (slot_valid[t+1] |-> slot_executed[t+1][t] == (entry_next_table == THIS_TABLE));

    a_only_own_bits :
    assert property (slot_valid[t+1] |->
                     (executed_change >> t) <= 1 && (hit_change >> t) <= 1 &&
                     (executed_change & ((1 << t) - 1)) == '0 &&
                     (hit_change & ((1 << t) - 1)) == '0);

    a_later_bits_clear :
    assert property (slot_valid[t] |-> (slot_executed[t] >> t) == '0 && (slot_hit[t] >> t) == '0);
  end

  // every packet has ended by the output stage
  a_ended :
  assert property (slot_valid[TABLE_COUNT] |-> slot_next_table[TABLE_COUNT] == TABLE_END);

  // result consistent with its bitmaps
  a_deciding_executed :
  assert property (result_valid |->
                   result.deciding_table < TABLE_ID_W'(TABLE_COUNT) &&
                   result.executed[result.deciding_table]);

  a_deciding_last :
  assert property (result_valid |-> (result.executed >> result.deciding_table) == 1);

  a_hit_executed :
  assert property (result_valid |-> (result.hit & ~result.executed) == '0);

  a_disposition_legal :
  assert property (result_valid |-> result.disposition inside {DISP_FORWARD, DISP_DROP, DISP_PUNT});

  a_end_on_miss :
  assert property (result_valid && result.disposition != DISP_FORWARD |->
                   !result.hit[result.deciding_table]);

  for (genvar t = 0; t < TABLE_COUNT; t++) begin : g_pointer
    a_pointer_zero :
    assert property (result_valid && !result.executed[t] |-> result.action_ptr[t] == '0);
  end

  // miss policy of each generation, as a packet sees it when it is accepted
  miss_policy_t [TABLE_COUNT-1:0] entry_policy_view;
  miss_policy_t [TABLE_COUNT-1:0] policy_view_history[LATENCY+1];

  always_comb begin
    for (int t = 0; t < TABLE_COUNT; t++) begin
      entry_policy_view[t] = (bundle_seq_policy_dirty[t] &&
                              bundle_seq_generation[0] == bundle_seq_flag_parity) ?
          bundle_seq_policy_pending[t] : bundle_seq_policy_active[t];
    end
  end

  assign policy_view_history[0] = entry_policy_view;

  for (genvar k = 1; k <= LATENCY; k++) begin : g_policy_history
    always_ff @(posedge clk) begin
      policy_view_history[k] <= policy_view_history[k-1];
    end
  end

  // No policy write, flip, discard or open may change the miss policy that a
  // packet's own generation sees between its acceptance and its engine stage.
  for (genvar t = 0; t < TABLE_COUNT; t++) begin : g_policy
    localparam int unsigned ENGINE_CYCLES = (TABLE_KIND[t] == KIND_ACL) ? ACL_LOOKUP_CYCLES :
        (TABLE_KIND[t] == KIND_LPM) ? LPM_LOOKUP_CYCLES : EM_LOOKUP_CYCLES;
    localparam int unsigned POLICY_DELAY = SLOT_START[t] + KEY_BUILD_CYCLES + ENGINE_CYCLES;

    a_policy_view_held :
    assert property (accept_history[POLICY_DELAY] |->
                     slot_policy_engine[t] == policy_view_history[POLICY_DELAY][t]);

    c_policy_pending_view :
    cover property (hv_accept && bundle_seq_policy_dirty[t] &&
                    bundle_seq_generation[0] == bundle_seq_flag_parity &&
                    bundle_seq_policy_pending[t] != bundle_seq_policy_active[t]);
  end

endmodule

bind dmt_sequencer dmt_sequencer_checker u_dmt_sequencer_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .hv_valid               (hv_valid),
    .hv_tag                 (hv_tag),
    .seq_kb_valid           (seq_kb_valid),
    .seq_engine_lookup_valid(seq_engine_lookup_valid),
    .slot_valid             (slot_valid),
    .slot_next_table        (slot_next_table),
    .slot_executed          (slot_executed),
    .slot_hit               (slot_hit),
    .seq_csr_overrun        (seq_csr_overrun),
    .result_valid           (result_valid),
    .result                 (result),
    .bundle_seq_generation  (bundle_seq_generation),
    .bundle_seq_flag_parity (bundle_seq_flag_parity),
    .bundle_seq_policy_active (bundle_seq_policy_active),
    .bundle_seq_policy_pending(bundle_seq_policy_pending),
    .bundle_seq_policy_dirty  (bundle_seq_policy_dirty),
    .slot_policy_engine({
      g_slot[5].u_slot.policy_engine,
      g_slot[4].u_slot.policy_engine,
      g_slot[3].u_slot.policy_engine,
      g_slot[2].u_slot.policy_engine,
      g_slot[1].u_slot.policy_engine,
      g_slot[0].u_slot.policy_engine
    })
);
