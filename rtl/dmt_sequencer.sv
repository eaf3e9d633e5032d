module dmt_sequencer
  import dmt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic             hv_valid,
    input logic [TAG_W-1:0] hv_tag,
    input logic [ HV_W-1:0] hv_data,

    input generation_t                    bundle_seq_generation,
    input logic                           bundle_seq_flag_parity,
    input miss_policy_t [TABLE_COUNT-1:0] bundle_seq_policy_active,
    input miss_policy_t [TABLE_COUNT-1:0] bundle_seq_policy_pending,
    input logic         [TABLE_COUNT-1:0] bundle_seq_policy_dirty,

    output logic      [TABLE_COUNT-1:0]           seq_kb_valid,
    output logic      [TABLE_COUNT-1:0][HV_W-1:0] seq_kb_header,
    output metadata_t [TABLE_COUNT-1:0]           seq_kb_metadata,

    output logic [TABLE_COUNT-1:0] seq_engine_lookup_valid,
    output logic [TABLE_COUNT-1:0] seq_engine_gen_parity,

    input logic    [TABLE_COUNT-1:0] engine_seq_hit,
    input action_t [TABLE_COUNT-1:0] engine_seq_action,

    output logic    result_valid,
    output result_t result,

    output logic                   seq_csr_overrun,
    output logic [TABLE_COUNT-1:0] seq_csr_lookup,
    output logic [TABLE_COUNT-1:0] seq_csr_hit,
    output logic                   seq_csr_result,
    output logic                   seq_csr_drop,
    output logic                   seq_csr_punt
);

  localparam int unsigned OUTPUT_DELAY = LATENCY - OUTPUT_STAGE;

  // context at the first stage of slot b, b == TABLE_COUNT is the output stage
  logic                                             slot_valid         [TABLE_COUNT+1];
  logic         [      TAG_W-1:0]                   slot_tag           [TABLE_COUNT+1];
  generation_t                                      slot_generation    [TABLE_COUNT+1];
  logic         [       HV_W-1:0]                   slot_header        [TABLE_COUNT+1];
  metadata_t                                        slot_metadata      [TABLE_COUNT+1];
  table_id_t                                        slot_next_table    [TABLE_COUNT+1];
  disposition_e                                     slot_disposition   [TABLE_COUNT+1];
  table_id_t                                        slot_deciding_table[TABLE_COUNT+1];
  logic         [TABLE_COUNT-1:0]                   slot_executed      [TABLE_COUNT+1];
  logic         [TABLE_COUNT-1:0]                   slot_hit           [TABLE_COUNT+1];
  logic         [TABLE_COUNT-1:0][ACTION_PTR_W-1:0] slot_action_ptr    [TABLE_COUNT+1];

  logic                                             hv_accept_input;
  logic                                             valid_entry;
  logic         [      TAG_W-1:0]                   tag_entry;
  generation_t                                      generation_entry;
  logic         [       HV_W-1:0]                   header_entry;

  result_t                                          result_output;
  logic                                             valid_delay        [ OUTPUT_DELAY];
  result_t                                          result_delay       [ OUTPUT_DELAY];

  function automatic int unsigned engine_cycles(table_kind_e kind);
    case (kind)
      KIND_ACL: return ACL_LOOKUP_CYCLES;
      KIND_LPM: return LPM_LOOKUP_CYCLES;
      default:  return EM_LOOKUP_CYCLES;
    endcase
  endfunction

  // input stage, a vector right behind an accepted one is an overrun
  assign hv_accept_input = hv_valid && !valid_entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_entry     <= 1'b0;
      seq_csr_overrun <= 1'b0;
    end else begin
      valid_entry     <= hv_accept_input;
      seq_csr_overrun <= hv_valid && valid_entry;
    end
  end

  always_ff @(posedge clk) begin
    if (hv_accept_input) begin
      tag_entry        <= hv_tag;
      generation_entry <= bundle_seq_generation;
      header_entry     <= hv_data;
    end
  end

  assign slot_valid[0]          = valid_entry;
  assign slot_tag[0]            = tag_entry;
  assign slot_generation[0]     = generation_entry;
  assign slot_header[0]         = header_entry;
  assign slot_metadata[0]       = header_entry[META_W-1:0];
  assign slot_next_table[0]     = '0;
  assign slot_disposition[0]    = DISP_FORWARD;
  assign slot_deciding_table[0] = '0;
  assign slot_executed[0]       = '0;
  assign slot_hit[0]            = '0;
  assign slot_action_ptr[0]     = '0;

  // the slots must chain from the input stage to the output stage
  if (SLOT_START[0] != 1) begin : g_bad_first_slot
    $error("slot 0 must start right after the input stage");
  end

  for (genvar t = 0; t < TABLE_COUNT; t++) begin : g_layout
    if (t + 1 < TABLE_COUNT) begin : g_inner
      if (SLOT_START[t] + SLOT_CYCLES[t] != SLOT_START[t+1]) begin : g_bad_slot
        $error("slot %0d does not end where slot %0d starts", t, t + 1);
      end
    end else begin : g_last
      if (SLOT_START[t] + SLOT_CYCLES[t] != OUTPUT_STAGE) begin : g_bad_slot
        $error("the last slot does not end at the output stage");
      end
    end
  end

  // table slots
  for (genvar t = 0; t < TABLE_COUNT; t++) begin : g_slot
    dmt_seq_slot #(
        .TABLE_INDEX  (t),
        .SLOT_LENGTH  (SLOT_CYCLES[t]),
        .ENGINE_CYCLES(engine_cycles(TABLE_KIND[t])),
        .CARRY_HEADER (t < TABLE_COUNT - 1)
    ) u_slot (
        .clk                      (clk),
        .rst_n                    (rst_n),
        .seq_slot_valid           (slot_valid[t]),
        .seq_slot_tag             (slot_tag[t]),
        .seq_slot_generation      (slot_generation[t]),
        .seq_slot_header          (slot_header[t]),
        .seq_slot_metadata        (slot_metadata[t]),
        .seq_slot_next_table      (slot_next_table[t]),
        .seq_slot_disposition     (slot_disposition[t]),
        .seq_slot_deciding_table  (slot_deciding_table[t]),
        .seq_slot_executed        (slot_executed[t]),
        .seq_slot_hit             (slot_hit[t]),
        .seq_slot_action_ptr      (slot_action_ptr[t]),
        .slot_seq_valid           (slot_valid[t+1]),
        .slot_seq_tag             (slot_tag[t+1]),
        .slot_seq_generation      (slot_generation[t+1]),
        .slot_seq_header          (slot_header[t+1]),
        .slot_seq_metadata        (slot_metadata[t+1]),
        .slot_seq_next_table      (slot_next_table[t+1]),
        .slot_seq_disposition     (slot_disposition[t+1]),
        .slot_seq_deciding_table  (slot_deciding_table[t+1]),
        .slot_seq_executed        (slot_executed[t+1]),
        .slot_seq_hit             (slot_hit[t+1]),
        .slot_seq_action_ptr      (slot_action_ptr[t+1]),
        .seq_kb_valid             (seq_kb_valid[t]),
        .seq_kb_header            (seq_kb_header[t]),
        .seq_kb_metadata          (seq_kb_metadata[t]),
        .seq_engine_lookup_valid  (seq_engine_lookup_valid[t]),
        .seq_engine_gen_parity    (seq_engine_gen_parity[t]),
        .engine_seq_hit           (engine_seq_hit[t]),
        .engine_seq_action        (engine_seq_action[t]),
        .bundle_seq_flag_parity   (bundle_seq_flag_parity),
        .bundle_seq_policy_active (bundle_seq_policy_active[t]),
        .bundle_seq_policy_pending(bundle_seq_policy_pending[t]),
        .bundle_seq_policy_dirty  (bundle_seq_policy_dirty[t])
    );
  end

  // output stage
  always_comb begin
    result_output.tag            = slot_tag[TABLE_COUNT];
    result_output.action_ptr     = slot_action_ptr[TABLE_COUNT];
    result_output.executed       = slot_executed[TABLE_COUNT];
    result_output.hit            = slot_hit[TABLE_COUNT];
    result_output.metadata       = slot_metadata[TABLE_COUNT];
    result_output.generation     = slot_generation[TABLE_COUNT];
    result_output.disposition    = slot_disposition[TABLE_COUNT];
    result_output.deciding_table = slot_deciding_table[TABLE_COUNT];
  end

  // delay line to the fixed latency, the last register drives the port
  for (genvar k = 0; k < OUTPUT_DELAY; k++) begin : g_delay
    logic    valid_previous;
    result_t result_previous;

    if (k == 0) begin : g_first
      assign valid_previous  = slot_valid[TABLE_COUNT];
      assign result_previous = result_output;
    end else begin : g_next
      assign valid_previous  = valid_delay[k-1];
      assign result_previous = result_delay[k-1];
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_delay[k] <= 1'b0;
      end else begin
        valid_delay[k] <= valid_previous;
      end
    end

    always_ff @(posedge clk) begin
      if (valid_previous) begin
        result_delay[k] <= result_previous;
      end
    end
  end

  assign result_valid = valid_delay[OUTPUT_DELAY-1];
  assign result       = result_delay[OUTPUT_DELAY-1];

  // result events, in the cycle after the result is at the port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_csr_result <= 1'b0;
      seq_csr_drop   <= 1'b0;
      seq_csr_punt   <= 1'b0;
      seq_csr_lookup <= '0;
      seq_csr_hit    <= '0;
    end else begin
      seq_csr_result <= result_valid;
      seq_csr_drop   <= result_valid && result.disposition == DISP_DROP;
      seq_csr_punt   <= result_valid && result.disposition == DISP_PUNT;
      seq_csr_lookup <= result_valid ? result.executed : '0;
      seq_csr_hit    <= result_valid ? result.executed & result.hit : '0;
    end
  end

endmodule
