module dmt_upd_command
  import dmt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic init_done,

    // commands and completions
    input  logic        cmdrx_upd_valid,
    output logic        upd_cmdrx_ready,
    input  command_t    cmdrx_upd_command,
    output logic        upd_cmdrx_idle,
    output logic        upd_cpltx_valid,
    input  logic        cpltx_upd_ready,
    output completion_t upd_cpltx_completion,

    // key selects
    output logic     [                  TABLE_COUNT-1:0] upd_kb_select_write,
    output logic     [             KEY_BYTE_INDEX_W-1:0] upd_kb_select_first,
    output logic     [$clog2(KEY_SEL_PER_COMMAND+1)-1:0] upd_kb_select_count,
    output key_sel_t [          KEY_SEL_PER_COMMAND-1:0] upd_kb_select_values,

    // bundle controller
    output logic                              upd_bundle_req_valid,
    input  logic                              bundle_upd_req_ready,
    output bundle_request_e                   upd_bundle_req,
    input  logic                              bundle_upd_req_done,
    input  bundle_state_e                     bundle_upd_state,
    input  logic                              bundle_upd_committed,
    input  generation_t                       bundle_upd_generation,
    input  logic            [LOG_COUNT_W-1:0] bundle_upd_log_count,
    output logic                              upd_bundle_log_append,
    output log_record_t                       upd_bundle_log_record,
    output logic                              upd_bundle_cancel,
    output logic            [LOG_INDEX_W-1:0] upd_bundle_cancel_index,
    output logic                              upd_bundle_policy_write,
    output table_id_t                         upd_bundle_policy_table,
    output miss_policy_t                      upd_bundle_policy,

    // exact-match sub-unit
    output logic                                command_emupd_start,
    output logic                                command_emupd_delete,
    output logic        [$clog2(EM_TABLES)-1:0] command_emupd_table,
    output logic        [     EM_KEY_W_MAX-1:0] command_emupd_key,
    output action_t                             command_emupd_action,
    output logic        [      LOG_INDEX_W-1:0] command_emupd_log_index,
    input  logic                                emupd_command_done,
    input  status_e                             emupd_command_status,
    input  logic                                emupd_command_log_append,
    input  log_record_t                         emupd_command_log_record,
    input  logic                                emupd_command_cancel,
    input  logic        [      LOG_INDEX_W-1:0] emupd_command_cancel_index,

    // acl sub-unit, tables 1 and 5
    output logic                          command_aclupd_start,
    output command_t                      command_aclupd_command,
    output logic                          command_aclupd_log_full,
    output logic        [LOG_INDEX_W-1:0] command_aclupd_log_index,
    input  logic                          aclupd_command_done,
    input  status_e                       aclupd_command_status,
    input  logic                          aclupd_command_log_append,
    input  log_record_t                   aclupd_command_log_record,
    input  logic                          aclupd_command_cancel,
    input  logic        [LOG_INDEX_W-1:0] aclupd_command_cancel_index,

    // route sub-unit, table 3
    output logic        command_lpmupd_start,
    output command_t    command_lpmupd_command,
    output logic        command_lpmupd_log_full,
    input  logic        lpmupd_command_done,
    input  status_e     lpmupd_command_status,
    input  logic        lpmupd_command_log_append,
    input  log_record_t lpmupd_command_log_record,
    input  logic        lpmupd_command_releasing,

    // fill of every table, pending entries included, for the layout check
    input logic [TABLE_COUNT-1:0][EM_OCCUPANCY_W-1:0] upd_command_occupancy,

    output logic upd_csr_command_error
);

  localparam int unsigned TABLE_SLOTS = 2 ** TABLE_ID_W;
  localparam int unsigned EM_INDEX_W = $clog2(EM_TABLES);
  localparam int unsigned SELECT_COUNT_W = $clog2(KEY_SEL_PER_COMMAND + 1);
  localparam int unsigned KEY_LIMIT_W = KEY_BYTE_INDEX_W + 1;
  localparam int unsigned ADD_KEY_BEAT = 2;
  localparam int unsigned KEY_BEATS_MAX = (EM_KEY_W_MAX + AXIS_W - 1) / AXIS_W;
  localparam logic [KEY_SEL_W-1:0] KEY_SEL_META_LAST = KEY_SEL_META_BASE + KEY_SEL_W'(META_BYTES - 1);
  localparam logic [1:0] MISS_KIND_BAD = 2'd3;
  localparam int unsigned RECORD_W = $bits(log_record_t);
  localparam logic [LPM_LENGTH_W-1:0] IPV4_LENGTH_MAX = LPM_LENGTH_W'(LPM_IPV4_LENGTH_MAX);
  localparam logic [LPM_LENGTH_W-1:0] IPV6_LENGTH_MAX = LPM_LENGTH_W'(LPM_IPV6_LENGTH_MAX);

  typedef logic [EM_INDEX_W-1:0] em_index_t;
  typedef logic [KEY_LIMIT_W-1:0] key_limit_t;

  // header argument fields
  typedef struct packed {
    logic [5:0]  reserved_high;
    logic [1:0]  kind;
    logic        reserved_goto;
    table_id_t   goto_table;
    action_ptr_t action_ptr;
  } policy_argument_t;

  typedef struct packed {
    logic [19:0]                 reserved_high;
    logic [SELECT_COUNT_W-1:0]   count;
    logic [7-KEY_BYTE_INDEX_W:0] reserved_low;
    logic [KEY_BYTE_INDEX_W-1:0] first;
  } select_argument_t;

  typedef struct packed {
    logic [8:0]              reserved_high;
    logic [LPM_LENGTH_W-1:0] length;
    logic [6:0]              reserved_low;
    logic                    family;
    logic [7:0]              vrf;
  } route_argument_t;

  // action beats
  typedef struct packed {
    logic [AXIS_W-ACTION_PTR_W-TABLE_ID_W-1:0] reserved;
    table_id_t                                 goto_table;
    action_ptr_t                               action_ptr;
  } action_beat_1_t;

  typedef struct packed {
    metadata_t meta_mask;
    metadata_t meta_value;
  } action_beat_2_t;

  typedef enum logic [3:0] {
    CLASS_BAD,
    CLASS_OPEN,
    CLASS_COMMIT,
    CLASS_ABORT,
    CLASS_EXACT,
    CLASS_ACL,
    CLASS_ROUTE,
    CLASS_POLICY,
    CLASS_SELECT,
    CLASS_ACL_LAYOUT
  } command_class_e;

  typedef enum logic [3:0] {
    COMMAND_IDLE,
    COMMAND_DECODE,
    COMMAND_DISPATCH,
    COMMAND_WAIT_WALK,
    COMMAND_REQUEST,
    COMMAND_REQUEST_WAIT,
    COMMAND_SETTLE,
    COMMAND_TABLE,
    COMMAND_FINISH
  } state_e;

  function automatic logic [TABLE_SLOTS-1:0] tables_of_kind(table_kind_e kind);
    logic [TABLE_SLOTS-1:0] mask;
    mask = '0;
    for (int unsigned t = 0; t < TABLE_COUNT; t++) begin
      mask[t] = TABLE_KIND[t] == kind;
    end
    return mask;
  endfunction

  function automatic logic [TABLE_SLOTS-1:0][KEY_LIMIT_W-1:0] key_byte_limits();
    logic [TABLE_SLOTS-1:0][KEY_LIMIT_W-1:0] limits;
    limits = '0;
    for (int unsigned t = 0; t < TABLE_COUNT; t++) begin
      limits[t] = KEY_LIMIT_W'(KEY_BYTES[t]);
    end
    return limits;
  endfunction

  function automatic logic [TABLE_SLOTS-1:0][EM_INDEX_W-1:0] exact_indices();
    logic [TABLE_SLOTS-1:0][EM_INDEX_W-1:0] indices;
    indices = '0;
    for (int unsigned e = 0; e < EM_TABLES; e++) begin
      indices[EM_TABLE_ID[e]] = EM_INDEX_W'(e);
    end
    return indices;
  endfunction

  // a later table or the end of the pipeline
  function automatic logic goto_legal(table_id_t goto_table, table_id_t table_id);
    return goto_table > table_id && (goto_table == TABLE_END || goto_table < TABLE_ID_W'(TABLE_COUNT));
  endfunction

  function automatic logic select_legal(key_sel_t value);
    return value <= KEY_SEL_META_LAST || value == KEY_SEL_ZERO;
  endfunction

  localparam logic [TABLE_SLOTS-1:0] EXACT_TABLES = tables_of_kind(KIND_EXACT);
  localparam logic [TABLE_SLOTS-1:0] ACL_TABLE_SET = tables_of_kind(KIND_ACL);
  localparam logic [TABLE_SLOTS-1:0] ROUTE_TABLE_SET = tables_of_kind(KIND_LPM);
  localparam logic [TABLE_SLOTS-1:0] BUILT_TABLES = TABLE_SLOTS'((1 << TABLE_COUNT) - 1);
  localparam logic [TABLE_SLOTS-1:0][KEY_LIMIT_W-1:0] KEY_BYTE_LIMIT = key_byte_limits();
  localparam logic [TABLE_SLOTS-1:0][EM_INDEX_W-1:0] EXACT_INDEX = exact_indices();

  state_e                                      state_q;
  // reserved fields, key bits past the widest key and the beat count are
  // ignored, because the receiver has already judged the framing
  /* verilator lint_off UNUSEDSIGNAL */
  command_t                                    command_q;
  cmd_header_t                                 header;
  policy_argument_t                            policy_argument;
  select_argument_t                            select_argument;
  route_argument_t                             route_argument;
  action_beat_1_t                              action_beat_1;
  logic             [KEY_BEATS_MAX*AXIS_W-1:0] key_words;
  /* verilator lint_on UNUSEDSIGNAL */
  action_beat_2_t                              action_beat_2;
  logic                                        command_accept;

  command_class_e                              decode_class;
  logic                                        select_bad;
  logic                                        route_length_bad;
  command_class_e                              class_q;
  logic                                        delete_q;

  status_e                                     status_q;
  bundle_request_e                             request_q;
  logic                                        close_q;
  logic                                        closing;
  logic                                        request_accept;
  logic                                        log_full;
  logic                                        table_occupied;

  logic                                        policy_write_q;
  logic                                        kb_write_q;
  logic                                        emupd_start_q;
  logic                                        aclupd_start_q;
  logic                                        lpmupd_start_q;
  logic                                        table_done;
  status_e                                     table_status;

  logic                                        completion_valid_q;
  completion_t                                 completion_q;
  logic                                        command_error_q;

  logic                                        log_append;
  log_record_t                                 log_record;
  logic                                        log_cancel;
  logic                                        log_append_q;
  log_record_t                                 log_record_q;
  logic                                        log_cancel_q;
  logic             [         LOG_INDEX_W-1:0] log_cancel_index_q;
  logic                                        policy_held_q;
  logic             [         LOG_COUNT_W-1:0] log_count_next_q;
  logic             [         LOG_COUNT_W-1:0] log_count;

  // command register
  assign command_accept = cmdrx_upd_valid && upd_cmdrx_ready;

  always_ff @(posedge clk) begin
    if (command_accept) begin
      command_q <= cmdrx_upd_command;
    end
  end

  assign header = command_q.header;
  assign policy_argument = policy_argument_t'(header.argument);
  assign select_argument = select_argument_t'(header.argument);
  assign route_argument = route_argument_t'(header.argument);
  assign action_beat_1 = action_beat_1_t'(command_q.payload[0]);
  assign action_beat_2 = action_beat_2_t'(command_q.payload[1]);

  // decode
  always_comb begin
    select_bad = !BUILT_TABLES[header.table_id] || select_argument.count == '0 ||
        select_argument.count > SELECT_COUNT_W'(KEY_SEL_PER_COMMAND) ||
        key_limit_t'(select_argument.first) + key_limit_t'(select_argument.count) >
        KEY_BYTE_LIMIT[header.table_id];
    for (int i = 0; i < KEY_SEL_PER_COMMAND; i++) begin
      if (SELECT_COUNT_W'(i) < select_argument.count && !select_legal(
              command_q.payload[0][8*i+:KEY_SEL_W]
          )) begin
        select_bad = 1'b1;
      end
    end
  end

  assign route_length_bad = route_argument.length >
      (route_argument.family ? IPV6_LENGTH_MAX : IPV4_LENGTH_MAX);

  always_comb begin
    decode_class = CLASS_BAD;
    case (header.opcode)
      OP_BUNDLE_OPEN: decode_class = CLASS_OPEN;
      OP_BUNDLE_COMMIT: decode_class = CLASS_COMMIT;
      OP_BUNDLE_ABORT: decode_class = CLASS_ABORT;
      OP_EM_ADD: begin
        if (EXACT_TABLES[header.table_id] && goto_legal(
                action_beat_1.goto_table, header.table_id
            )) begin
          decode_class = CLASS_EXACT;
        end
      end
      OP_EM_DELETE: begin
        if (EXACT_TABLES[header.table_id]) begin
          decode_class = CLASS_EXACT;
        end
      end
      OP_ACL_ADD: begin
        if (ACL_TABLE_SET[header.table_id] && goto_legal(
                action_beat_1.goto_table, header.table_id
            )) begin
          decode_class = CLASS_ACL;
        end
      end
      OP_ACL_DELETE: begin
        if (ACL_TABLE_SET[header.table_id]) begin
          decode_class = CLASS_ACL;
        end
      end
      OP_ROUTE_ADD: begin
        if (ROUTE_TABLE_SET[header.table_id] && !route_length_bad && goto_legal(
                action_beat_1.goto_table, header.table_id
            )) begin
          decode_class = CLASS_ROUTE;
        end
      end
      OP_ROUTE_DELETE: begin
        if (ROUTE_TABLE_SET[header.table_id] && !route_length_bad) begin
          decode_class = CLASS_ROUTE;
        end
      end
      OP_ACL_MASK, OP_ACL_OWNER: begin
        if (ACL_TABLE_SET[header.table_id]) begin
          decode_class = CLASS_ACL_LAYOUT;
        end
      end
      OP_MISS_POLICY: begin
        if (BUILT_TABLES[header.table_id] && policy_argument.kind != MISS_KIND_BAD &&
            (policy_argument.kind != MISS_GOTO ||
             goto_legal(
                policy_argument.goto_table, header.table_id
            ))) begin
          decode_class = CLASS_POLICY;
        end
      end
      OP_KEY_SELECT: begin
        if (!select_bad) begin
          decode_class = CLASS_SELECT;
        end
      end
      default: decode_class = CLASS_BAD;
    endcase
    if (command_q.framing_error) begin
      decode_class = CLASS_BAD;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == COMMAND_DECODE) begin
      class_q  <= decode_class;
      delete_q <= header.opcode == OP_EM_DELETE;
    end
  end

  // dispatch
  // While an append is held, the count it will give the controller is shown in
  // place of the controller's own. That count is registered with the append,
  // so no adder lies between the controller and the update units.
  assign log_count = log_append_q ? log_count_next_q : bundle_upd_log_count;
  assign log_full  = log_count >= LOG_COUNT_W'(LOG_DEPTH);

  always_comb begin
    table_occupied = 1'b0;
    for (int t = 0; t < TABLE_COUNT; t++) begin
      if (header.table_id == TABLE_ID_W'(t) && upd_command_occupancy[t] != '0) begin
        table_occupied = 1'b1;
      end
    end
  end

  // outcome of the sub-unit that runs the command
  always_comb begin
    case (class_q)
      CLASS_ACL, CLASS_ACL_LAYOUT: begin
        table_done   = aclupd_command_done;
        table_status = aclupd_command_status;
      end
      CLASS_ROUTE: begin
        table_done   = lpmupd_command_done;
        table_status = lpmupd_command_status;
      end
      default: begin
        table_done   = emupd_command_done;
        table_status = emupd_command_status;
      end
    endcase
  end

  assign request_accept = upd_bundle_req_valid && bundle_upd_req_ready;
  assign closing = class_q == CLASS_COMMIT || class_q == CLASS_ABORT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= COMMAND_IDLE;
      status_q       <= STATUS_OK;
      request_q      <= BUNDLE_REQ_OPEN;
      close_q        <= 1'b0;
      policy_write_q <= 1'b0;
      kb_write_q     <= 1'b0;
      emupd_start_q  <= 1'b0;
      aclupd_start_q <= 1'b0;
      lpmupd_start_q <= 1'b0;
    end else begin
      policy_write_q <= 1'b0;
      kb_write_q     <= 1'b0;
      emupd_start_q  <= 1'b0;
      aclupd_start_q <= 1'b0;
      lpmupd_start_q <= 1'b0;
      case (state_q)
        COMMAND_IDLE: begin
          if (command_accept) begin
            state_q <= COMMAND_DECODE;
          end
        end
        COMMAND_DECODE: begin
          status_q <= STATUS_OK;
          close_q  <= 1'b0;
          state_q  <= COMMAND_DISPATCH;
        end
        // commands wait for the route unit to give back its reserve blocks
        COMMAND_DISPATCH: begin
          if (lpmupd_command_releasing) begin
            state_q <= COMMAND_DISPATCH;
          end else begin
            state_q <= COMMAND_FINISH;
            case (class_q)
              CLASS_BAD: begin
                status_q <= STATUS_BAD_COMMAND;
                if (bundle_upd_state == BUNDLE_OPEN) begin
                  request_q <= BUNDLE_REQ_FAIL;
                  state_q   <= COMMAND_REQUEST;
                end
              end
              CLASS_OPEN: begin
                if (bundle_upd_state == BUNDLE_OPEN || bundle_upd_state == BUNDLE_FAILED) begin
                  status_q <= STATUS_BAD_STATE;
                end else if (bundle_upd_state != BUNDLE_IDLE) begin
                  state_q <= COMMAND_WAIT_WALK;
                end else begin
                  request_q <= BUNDLE_REQ_OPEN;
                  state_q   <= COMMAND_REQUEST;
                end
              end
              CLASS_COMMIT: begin
                if (bundle_upd_state == BUNDLE_OPEN || bundle_upd_state == BUNDLE_FAILED) begin
                  request_q <= BUNDLE_REQ_CLOSE;
                  close_q   <= 1'b1;
                  state_q   <= COMMAND_REQUEST;
                end else begin
                  status_q <= STATUS_BAD_STATE;
                end
              end
              CLASS_ABORT: begin
                if (bundle_upd_state == BUNDLE_OPEN || bundle_upd_state == BUNDLE_FAILED) begin
                  request_q <= BUNDLE_REQ_ABORT;
                  state_q   <= COMMAND_REQUEST;
                end else begin
                  status_q <= STATUS_BAD_STATE;
                end
              end
              CLASS_EXACT, CLASS_ACL, CLASS_ROUTE, CLASS_POLICY: begin
                if (bundle_upd_state == BUNDLE_FAILED) begin
                  status_q <= STATUS_BUNDLE_FAILED;
                end else if (bundle_upd_state != BUNDLE_OPEN) begin
                  status_q <= STATUS_BAD_STATE;
                end else if (log_full) begin
                  status_q  <= STATUS_LOG_FULL;
                  request_q <= BUNDLE_REQ_FAIL;
                  state_q   <= COMMAND_REQUEST;
                end else if (class_q == CLASS_POLICY) begin
                  policy_write_q <= 1'b1;
                end else if (class_q == CLASS_ACL) begin
                  aclupd_start_q <= 1'b1;
                  state_q        <= COMMAND_TABLE;
                end else if (class_q == CLASS_ROUTE) begin
                  lpmupd_start_q <= 1'b1;
                  state_q        <= COMMAND_TABLE;
                end else begin
                  emupd_start_q <= 1'b1;
                  state_q       <= COMMAND_TABLE;
                end
              end
              CLASS_SELECT: begin
                if (bundle_upd_state == BUNDLE_OPEN || bundle_upd_state == BUNDLE_FAILED) begin
                  status_q <= STATUS_BAD_STATE;
                end else if (bundle_upd_state != BUNDLE_IDLE) begin
                  state_q <= COMMAND_WAIT_WALK;
                end else if (table_occupied) begin
                  status_q <= STATUS_BUSY;
                end else begin
                  kb_write_q <= 1'b1;
                end
              end
              // the acl sub-unit judges BUSY from its own mask and memory fill
              CLASS_ACL_LAYOUT: begin
                if (bundle_upd_state == BUNDLE_OPEN || bundle_upd_state == BUNDLE_FAILED) begin
                  status_q <= STATUS_BAD_STATE;
                end else if (bundle_upd_state != BUNDLE_IDLE) begin
                  state_q <= COMMAND_WAIT_WALK;
                end else begin
                  aclupd_start_q <= 1'b1;
                  state_q        <= COMMAND_TABLE;
                end
              end
              default: begin
                status_q <= STATUS_BAD_COMMAND;
              end
            endcase
          end
        end
        COMMAND_WAIT_WALK: begin
          // one cycle after IDLE so that the last walk write is in the occupancy
          if (bundle_upd_state == BUNDLE_IDLE) begin
            state_q <= COMMAND_DISPATCH;
          end
        end
        COMMAND_REQUEST: begin
          if (request_accept && bundle_upd_req_done) begin
            state_q <= closing ? COMMAND_SETTLE : COMMAND_FINISH;
          end else if (request_accept) begin
            state_q <= COMMAND_REQUEST_WAIT;
          end
        end
        COMMAND_REQUEST_WAIT: begin
          if (bundle_upd_req_done) begin
            state_q <= closing ? COMMAND_SETTLE : COMMAND_FINISH;
          end
        end
        // The discard of a rollback comes no later than the done of its closing
        // request, so the release is already under way when this state is entered.
        COMMAND_SETTLE: begin
          if (!lpmupd_command_releasing) begin
            state_q <= COMMAND_FINISH;
          end
        end
        // a layout command has no bundle to fail
        COMMAND_TABLE: begin
          if (table_done) begin
            status_q <= table_status;
            if (table_status == STATUS_OK || class_q == CLASS_ACL_LAYOUT) begin
              state_q <= COMMAND_FINISH;
            end else begin
              request_q <= BUNDLE_REQ_FAIL;
              state_q   <= COMMAND_REQUEST;
            end
          end
        end
        COMMAND_FINISH: begin
          state_q <= COMMAND_IDLE;
        end
        default: begin
          state_q <= COMMAND_IDLE;
        end
      endcase
    end
  end

  // completion, taken from the bundle controller one cycle after its done pulse
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      completion_valid_q <= 1'b0;
    end else if (state_q == COMMAND_FINISH) begin
      completion_valid_q <= 1'b1;
    end else if (cpltx_upd_ready) begin
      completion_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == COMMAND_FINISH) begin
      completion_q.reserved <= '0;
      completion_q.generation <= bundle_upd_generation;
      completion_q.tag <= header.tag;
      completion_q.status <= (close_q && !bundle_upd_committed) ? STATUS_BUNDLE_FAILED : status_q;
      completion_q.opcode <= header.opcode;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_error_q <= 1'b0;
    end else begin
      command_error_q <= upd_cpltx_valid && cpltx_upd_ready && completion_q.status != STATUS_OK;
    end
  end

  assign upd_cmdrx_ready = init_done && state_q == COMMAND_IDLE && !completion_valid_q;
  assign upd_cmdrx_idle = state_q == COMMAND_IDLE && !completion_valid_q;
  assign upd_cpltx_valid = completion_valid_q;
  assign upd_cpltx_completion = completion_q;
  assign upd_csr_command_error = command_error_q;

  // bundle controller
  // The controller starts a rollback walk on the count it holds in the cycle it
  // takes FAIL or ABORT, so a request waits until the log register is empty.
  assign upd_bundle_req_valid = state_q == COMMAND_REQUEST && !log_append_q && !log_cancel_q;
  assign upd_bundle_req = request_q;

  assign upd_bundle_policy_table = header.table_id;
  assign upd_bundle_policy = '{
          kind: miss_kind_e'(policy_argument.kind),
          goto_table: policy_argument.goto_table,
          action_ptr: policy_argument.action_ptr
      };

  // The sub-units run one at a time, so their log signals are merged by an
  // or, each record gated by its own append. The policy record stays zero and
  // only keeps the operation count.
  assign log_append = emupd_command_log_append || aclupd_command_log_append ||
      lpmupd_command_log_append || policy_write_q;
  assign log_record = ({RECORD_W{emupd_command_log_append}} & emupd_command_log_record) |
      ({RECORD_W{aclupd_command_log_append}} & aclupd_command_log_record) |
      ({RECORD_W{lpmupd_command_log_append}} & lpmupd_command_log_record);
  assign log_cancel = emupd_command_cancel || aclupd_command_cancel;

  // log register toward the controller
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_append_q  <= 1'b0;
      log_cancel_q  <= 1'b0;
      policy_held_q <= 1'b0;
    end else begin
      log_append_q  <= log_append;
      log_cancel_q  <= log_cancel;
      policy_held_q <= policy_write_q;
    end
  end

  always_ff @(posedge clk) begin
    if (log_append) begin
      log_record_q     <= log_record;
      log_count_next_q <= log_count + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (log_cancel) begin
      log_cancel_index_q <= ({LOG_INDEX_W{emupd_command_cancel}} & emupd_command_cancel_index) |
          ({LOG_INDEX_W{aclupd_command_cancel}} & aclupd_command_cancel_index);
    end
  end

  assign upd_bundle_log_append = log_append_q;
  assign upd_bundle_log_record = log_record_q;
  assign upd_bundle_cancel = log_cancel_q;
  assign upd_bundle_cancel_index = log_cancel_index_q;
  assign upd_bundle_policy_write = policy_held_q;

  // key selects
  always_comb begin
    upd_kb_select_write = '0;
    for (int t = 0; t < TABLE_COUNT; t++) begin
      upd_kb_select_write[t] = kb_write_q && header.table_id == TABLE_ID_W'(t);
    end
  end

  assign upd_kb_select_first = select_argument.first;
  assign upd_kb_select_count = select_argument.count;

  for (genvar i = 0; i < KEY_SEL_PER_COMMAND; i++) begin : g_select
    assign upd_kb_select_values[i] = command_q.payload[0][8*i+:KEY_SEL_W];
  end

  // exact-match operation
  assign key_words = delete_q ? command_q.payload[KEY_BEATS_MAX-1:0] :
      command_q.payload[ADD_KEY_BEAT+KEY_BEATS_MAX-1:ADD_KEY_BEAT];

  assign command_emupd_start = emupd_start_q;
  assign command_emupd_delete = delete_q;
  assign command_emupd_table = EXACT_INDEX[header.table_id];
  assign command_emupd_key = key_words[EM_KEY_W_MAX-1:0];
  assign command_emupd_log_index = log_count[LOG_INDEX_W-1:0];
  assign command_emupd_action = '{
          goto_table: action_beat_1.goto_table,
          meta_value: action_beat_2.meta_value,
          meta_mask: action_beat_2.meta_mask,
          action_ptr: action_beat_1.action_ptr
      };

  // acl operation and layout command
  assign command_aclupd_start = aclupd_start_q;
  assign command_aclupd_command = command_q;
  assign command_aclupd_log_full = log_full;
  assign command_aclupd_log_index = log_count[LOG_INDEX_W-1:0];

  // route operation
  assign command_lpmupd_start = lpmupd_start_q;
  assign command_lpmupd_command = command_q;
  assign command_lpmupd_log_full = log_full;

endmodule
