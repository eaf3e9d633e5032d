module dmt_seq_slot #(
    parameter int unsigned TABLE_INDEX   = 0,
    parameter int unsigned SLOT_LENGTH   = 10,
    parameter int unsigned ENGINE_CYCLES = 5,
    parameter bit          CARRY_HEADER  = 1'b1
) (
    input logic clk,
    input logic rst_n,

    input logic seq_slot_valid,
    input logic [dmt_pkg::TAG_W-1:0] seq_slot_tag,
    input dmt_pkg::generation_t seq_slot_generation,
    input logic [dmt_pkg::HV_W-1:0] seq_slot_header,
    input dmt_pkg::metadata_t seq_slot_metadata,
    input dmt_pkg::table_id_t seq_slot_next_table,
    input dmt_pkg::disposition_e seq_slot_disposition,
    input dmt_pkg::table_id_t seq_slot_deciding_table,
    input logic [dmt_pkg::TABLE_COUNT-1:0] seq_slot_executed,
    input logic [dmt_pkg::TABLE_COUNT-1:0] seq_slot_hit,
    input logic [dmt_pkg::TABLE_COUNT-1:0][dmt_pkg::ACTION_PTR_W-1:0] seq_slot_action_ptr,

    output logic slot_seq_valid,
    output logic [dmt_pkg::TAG_W-1:0] slot_seq_tag,
    output dmt_pkg::generation_t slot_seq_generation,
    output logic [dmt_pkg::HV_W-1:0] slot_seq_header,
    output dmt_pkg::metadata_t slot_seq_metadata,
    output dmt_pkg::table_id_t slot_seq_next_table,
    output dmt_pkg::disposition_e slot_seq_disposition,
    output dmt_pkg::table_id_t slot_seq_deciding_table,
    output logic [dmt_pkg::TABLE_COUNT-1:0] slot_seq_executed,
    output logic [dmt_pkg::TABLE_COUNT-1:0] slot_seq_hit,
    output logic [dmt_pkg::TABLE_COUNT-1:0][dmt_pkg::ACTION_PTR_W-1:0] slot_seq_action_ptr,

    output logic                                   seq_kb_valid,
    output logic               [dmt_pkg::HV_W-1:0] seq_kb_header,
    output dmt_pkg::metadata_t                     seq_kb_metadata,

    output logic seq_engine_lookup_valid,
    output logic seq_engine_gen_parity,

    input logic             engine_seq_hit,
    input dmt_pkg::action_t engine_seq_action,

    input logic                  bundle_seq_flag_parity,
    input dmt_pkg::miss_policy_t bundle_seq_policy_active,
    input dmt_pkg::miss_policy_t bundle_seq_policy_pending,
    input logic                  bundle_seq_policy_dirty
);

  import dmt_pkg::*;

  localparam int unsigned KEY_STAGE = KEY_BUILD_CYCLES;
  localparam int unsigned ENGINE_STAGE = KEY_STAGE + ENGINE_CYCLES;
  localparam int unsigned RESOLVE_STAGE = ENGINE_STAGE + RESOLVE_CYCLES;
  localparam table_id_t THIS_TABLE = TABLE_ID_W'(TABLE_INDEX);

  if (RESOLVE_STAGE > SLOT_LENGTH) begin : g_bad_length
    $error("slot %0d is too short for its engine", TABLE_INDEX);
  end

  // stage k holds the packet k cycles after the slot's first stage
  logic                     valid_stage            [SLOT_LENGTH+1];
  logic                     execute_stage          [RESOLVE_STAGE];
  logic         [TAG_W-1:0] tag_stage              [SLOT_LENGTH+1];
  generation_t              generation_stage       [SLOT_LENGTH+1];
  metadata_t                metadata_stage         [SLOT_LENGTH+1];
  table_id_t                next_table_stage       [SLOT_LENGTH+1];
  disposition_e             disposition_stage      [SLOT_LENGTH+1];
  table_id_t                deciding_table_stage   [SLOT_LENGTH+1];

  logic                     engine_hit_resolve;
  action_t                  engine_action_resolve;
  miss_policy_t             policy_resolve;
  miss_policy_t             policy_engine;

  metadata_t                metadata_resolve;
  table_id_t                next_table_resolve;
  disposition_e             disposition_resolve;
  table_id_t                deciding_table_resolve;
  action_ptr_t              action_ptr_resolve;

  // slot input
  assign valid_stage[0]          = seq_slot_valid;
  assign tag_stage[0]            = seq_slot_tag;
  assign generation_stage[0]     = seq_slot_generation;
  assign metadata_stage[0]       = seq_slot_metadata;
  assign next_table_stage[0]     = seq_slot_next_table;
  assign disposition_stage[0]    = seq_slot_disposition;
  assign deciding_table_stage[0] = seq_slot_deciding_table;

  assign execute_stage[0]        = seq_slot_valid && seq_slot_next_table == THIS_TABLE;

  // key build request
  assign seq_kb_valid            = execute_stage[0];
  assign seq_kb_header           = seq_slot_header;
  assign seq_kb_metadata         = seq_slot_metadata;

  // control pipeline
  for (genvar k = 1; k <= SLOT_LENGTH; k++) begin : g_valid
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_stage[k] <= 1'b0;
      end else begin
        valid_stage[k] <= valid_stage[k-1];
      end
    end
  end

  for (genvar k = 1; k < RESOLVE_STAGE; k++) begin : g_execute
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        execute_stage[k] <= 1'b0;
      end else begin
        execute_stage[k] <= execute_stage[k-1];
      end
    end
  end

  // lookup at the key stage
  assign seq_engine_lookup_valid = execute_stage[KEY_STAGE];
  assign seq_engine_gen_parity = generation_stage[KEY_STAGE][0];

  // miss policy at engine output, pending copy for the generation that owns the flags
  assign policy_engine = (bundle_seq_policy_dirty &&
                          generation_stage[ENGINE_STAGE][0] == bundle_seq_flag_parity) ?
      bundle_seq_policy_pending : bundle_seq_policy_active;

  always_ff @(posedge clk) begin
    if (execute_stage[ENGINE_STAGE]) begin
      engine_hit_resolve    <= engine_seq_hit;
      engine_action_resolve <= engine_seq_action;
      policy_resolve        <= policy_engine;
    end
  end

  // resolve
  always_comb begin
    metadata_resolve       = metadata_stage[RESOLVE_STAGE-1];
    next_table_resolve     = next_table_stage[RESOLVE_STAGE-1];
    disposition_resolve    = disposition_stage[RESOLVE_STAGE-1];
    deciding_table_resolve = deciding_table_stage[RESOLVE_STAGE-1];
    action_ptr_resolve     = '0;
    if (execute_stage[RESOLVE_STAGE-1]) begin
      if (engine_hit_resolve) begin
        action_ptr_resolve = engine_action_resolve.action_ptr;
        metadata_resolve   = (metadata_stage[RESOLVE_STAGE-1] & ~engine_action_resolve.meta_mask) |
                             (engine_action_resolve.meta_value & engine_action_resolve.meta_mask);
        next_table_resolve = engine_action_resolve.goto_table;
        if (engine_action_resolve.goto_table == TABLE_END) begin
          disposition_resolve    = DISP_FORWARD;
          deciding_table_resolve = THIS_TABLE;
        end
      end else begin
        action_ptr_resolve = policy_resolve.action_ptr;
        case (policy_resolve.kind)
          MISS_GOTO: begin
            next_table_resolve = policy_resolve.goto_table;
            if (policy_resolve.goto_table == TABLE_END) begin
              disposition_resolve    = DISP_FORWARD;
              deciding_table_resolve = THIS_TABLE;
            end
          end
          MISS_PUNT: begin
            next_table_resolve     = TABLE_END;
            disposition_resolve    = DISP_PUNT;
            deciding_table_resolve = THIS_TABLE;
          end
          // the unused encoding drops, like MISS_DROP
          default: begin
            next_table_resolve     = TABLE_END;
            disposition_resolve    = DISP_DROP;
            deciding_table_resolve = THIS_TABLE;
          end
        endcase
      end
    end
  end

  // packet context
  for (genvar k = 1; k <= SLOT_LENGTH; k++) begin : g_context
    always_ff @(posedge clk) begin
      if (valid_stage[k-1]) begin
        tag_stage[k]        <= tag_stage[k-1];
        generation_stage[k] <= generation_stage[k-1];
        if (k == RESOLVE_STAGE) begin
          metadata_stage[k]       <= metadata_resolve;
          next_table_stage[k]     <= next_table_resolve;
          disposition_stage[k]    <= disposition_resolve;
          deciding_table_stage[k] <= deciding_table_resolve;
        end else begin
          metadata_stage[k]       <= metadata_stage[k-1];
          next_table_stage[k]     <= next_table_stage[k-1];
          disposition_stage[k]    <= disposition_stage[k-1];
          deciding_table_stage[k] <= deciding_table_stage[k-1];
        end
      end
    end
  end

  // header, dropped after the last slot
  if (CARRY_HEADER) begin : g_header
    logic [HV_W-1:0] header_stage[SLOT_LENGTH+1];

    assign header_stage[0] = seq_slot_header;

    for (genvar k = 1; k <= SLOT_LENGTH; k++) begin : g_stage
      always_ff @(posedge clk) begin
        if (valid_stage[k-1]) begin
          header_stage[k] <= header_stage[k-1];
        end
      end
    end

    assign slot_seq_header = header_stage[SLOT_LENGTH];
  end else begin : g_no_header
    assign slot_seq_header = '0;
  end

  // per-table results, earlier tables carried, later ones still zero
  for (genvar i = 0; i < TABLE_COUNT; i++) begin : g_table
    if (i < TABLE_INDEX) begin : g_earlier
      logic        executed_stage  [SLOT_LENGTH+1];
      logic        hit_stage       [SLOT_LENGTH+1];
      action_ptr_t action_ptr_stage[SLOT_LENGTH+1];

      assign executed_stage[0]   = seq_slot_executed[i];
      assign hit_stage[0]        = seq_slot_hit[i];
      assign action_ptr_stage[0] = seq_slot_action_ptr[i];

      for (genvar k = 1; k <= SLOT_LENGTH; k++) begin : g_stage
        always_ff @(posedge clk) begin
          if (valid_stage[k-1]) begin
            executed_stage[k]   <= executed_stage[k-1];
            hit_stage[k]        <= hit_stage[k-1];
            action_ptr_stage[k] <= action_ptr_stage[k-1];
          end
        end
      end

      assign slot_seq_executed[i]   = executed_stage[SLOT_LENGTH];
      assign slot_seq_hit[i]        = hit_stage[SLOT_LENGTH];
      assign slot_seq_action_ptr[i] = action_ptr_stage[SLOT_LENGTH];
    end else if (i == TABLE_INDEX) begin : g_this
      // the context of this table arrives zero, so the input is dropped
      // verilator lint_off UNUSEDSIGNAL
      logic unused_input;
      // verilator lint_on UNUSEDSIGNAL

      assign unused_input = ^{seq_slot_executed[i], seq_slot_hit[i], seq_slot_action_ptr[i]};

      logic        executed_stage  [RESOLVE_STAGE:SLOT_LENGTH];
      logic        hit_stage       [RESOLVE_STAGE:SLOT_LENGTH];
      action_ptr_t action_ptr_stage[RESOLVE_STAGE:SLOT_LENGTH];

      always_ff @(posedge clk) begin
        if (valid_stage[RESOLVE_STAGE-1]) begin
          executed_stage[RESOLVE_STAGE]   <= execute_stage[RESOLVE_STAGE-1];
          hit_stage[RESOLVE_STAGE]        <= execute_stage[RESOLVE_STAGE-1] && engine_hit_resolve;
          action_ptr_stage[RESOLVE_STAGE] <= action_ptr_resolve;
        end
      end

      for (genvar k = RESOLVE_STAGE + 1; k <= SLOT_LENGTH; k++) begin : g_stage
        always_ff @(posedge clk) begin
          if (valid_stage[k-1]) begin
            executed_stage[k]   <= executed_stage[k-1];
            hit_stage[k]        <= hit_stage[k-1];
            action_ptr_stage[k] <= action_ptr_stage[k-1];
          end
        end
      end

      assign slot_seq_executed[i]   = executed_stage[SLOT_LENGTH];
      assign slot_seq_hit[i]        = hit_stage[SLOT_LENGTH];
      assign slot_seq_action_ptr[i] = action_ptr_stage[SLOT_LENGTH];
    end else begin : g_later
      // verilator lint_off UNUSEDSIGNAL
      logic unused_input;
      // verilator lint_on UNUSEDSIGNAL

      assign unused_input = ^{seq_slot_executed[i], seq_slot_hit[i], seq_slot_action_ptr[i]};

      assign slot_seq_executed[i] = 1'b0;
      assign slot_seq_hit[i] = 1'b0;
      assign slot_seq_action_ptr[i] = '0;
    end
  end

  // slot output
  assign slot_seq_valid          = valid_stage[SLOT_LENGTH];
  assign slot_seq_tag            = tag_stage[SLOT_LENGTH];
  assign slot_seq_generation     = generation_stage[SLOT_LENGTH];
  assign slot_seq_metadata       = metadata_stage[SLOT_LENGTH];
  assign slot_seq_next_table     = next_table_stage[SLOT_LENGTH];
  assign slot_seq_disposition    = disposition_stage[SLOT_LENGTH];
  assign slot_seq_deciding_table = deciding_table_stage[SLOT_LENGTH];

endmodule
