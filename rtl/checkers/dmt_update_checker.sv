module dmt_update_checker
  import dmt_pkg::*;
#(
    localparam int unsigned ACL_TABLES = 2
) (
    input logic clk,
    input logic rst_n,

    input logic        cmdrx_upd_valid,
    input logic        upd_cmdrx_ready,
    input command_t    cmdrx_upd_command,
    input logic        upd_cmdrx_idle,
    input logic        upd_cpltx_valid,
    input logic        cpltx_upd_ready,
    input completion_t upd_cpltx_completion,

    input logic            [EM_TABLES-1:0][EM_BANKS-1:0]              upd_em_req_valid,
    input logic            [EM_TABLES-1:0][EM_BANKS-1:0]              em_upd_req_ready,
    input em_maint_req_t   [EM_TABLES-1:0][EM_BANKS-1:0]              upd_em_req,
    input logic            [EM_TABLES-1:0][EM_BANKS-1:0]              em_upd_rsp_valid,
    input em_entry_t       [EM_TABLES-1:0][EM_BANKS-1:0][EM_WAYS-1:0] em_upd_rsp_entries,
    input em_stash_write_t [EM_TABLES-1:0]                            upd_em_stash_write,

    input logic                              upd_bundle_req_valid,
    input logic                              bundle_upd_req_ready,
    input bundle_request_e                   upd_bundle_req,
    input logic                              bundle_upd_req_done,
    input bundle_state_e                     bundle_upd_state,
    input logic            [LOG_COUNT_W-1:0] bundle_upd_log_count,
    input logic                              upd_bundle_log_append,
    input log_record_t                       upd_bundle_log_record,
    input logic                              upd_bundle_cancel,
    input logic              [LOG_INDEX_W-1:0] upd_bundle_cancel_index,
    input logic                              upd_bundle_policy_write,
    input logic                              bundle_upd_walk_valid,
    input logic                              upd_bundle_walk_ready,
    input logic                              upd_bundle_walk_held,
    input walk_write_t                       bundle_upd_walk_write,

    // walk skid and its unit port
    input logic        [1:0] skid_count,
    input logic              router_walk_valid,
    input logic              aclupd_walk_valid,
    input logic              lpmupd_walk_valid,
    input walk_write_t       units_walk_write,

    input logic [ EM_TABLES-1:0][EM_OCCUPANCY_W-1:0] router_occupancy,
    input logic [ EM_TABLES-1:0]                     em_init_done,
    input logic [ACL_TABLES-1:0]                     acl_init_done,
    input logic                                      lpm_init_done,
    input logic                                      upd_csr_init_done,

    // sub-unit internals
    input logic        [  EM_TABLES-1:0][EM_BANKS-1:0] emupd_select,
    input logic        [  EM_TABLES-1:0][EM_BANKS-1:0] walk_select,
    input logic        [  EM_TABLES-1:0]               emupd_stash_select,
    input logic        [  EM_TABLES-1:0]               walk_stash_select,
    input logic        [  EM_TABLES-1:0]               walk_frees,
    input logic                                        emupd_idle,
    input logic                                        emupd_move,
    input logic                                        emupd_start,
    input logic                                        emupd_log_append,
    input log_record_t                                 emupd_log_record,
    input logic                                        emupd_cancel,
    input logic        [LOG_INDEX_W-1:0]               emupd_cancel_index,
    input logic        [LOG_INDEX_W-1:0]               emupd_log_index,
    input logic                                        router_walk_ready,
    input logic                                        aclupd_start,
    input logic        [            7:0]               aclupd_opcode,
    input logic                                        aclupd_idle,
    input logic                                        aclupd_log_append,
    input log_record_t                                 aclupd_log_record,
    input logic                                        aclupd_cancel,
    input logic        [LOG_INDEX_W-1:0]               aclupd_cancel_index,
    input logic        [LOG_INDEX_W-1:0]               aclupd_log_index,
    input logic                                        aclupd_log_full,
    input logic                                        aclupd_walk_ready,
    input logic                                        lpmupd_start,
    // the header and the first payload beat decide whether a route command is legal
    // verilator lint_off UNUSEDSIGNAL
    input command_t                                    lpmupd_command,
    // verilator lint_on UNUSEDSIGNAL
    input logic                                        lpmupd_idle,
    input logic                                        lpmupd_log_append,
    input log_record_t                                 lpmupd_log_record,
    input logic                                        lpmupd_log_full,
    input logic                                        lpmupd_walk_ready,
    input logic                                        lpmupd_releasing,
    input logic                                        policy_write,
    input logic        [TABLE_COUNT-1:0]               kb_select_write,
    input logic        [ LPM_LEVELS-1:0]               upd_lpm_node_req_valid,
    input logic                                        upd_lpm_result_req_valid,
    input logic                                        upd_lpm_root_write
);

  localparam int unsigned ORDER_DEPTH = 4;
  localparam int unsigned ORDER_POINTER_W = $clog2(ORDER_DEPTH);
  localparam int unsigned SEEN_DEPTH = 128;
  localparam int unsigned SEEN_INDEX_W = $clog2(SEEN_DEPTH);
  localparam int unsigned TABLE_INDEX_W = $clog2(EM_TABLES);
  localparam table_id_t ROUTE_TABLE = TABLE_ID_W'(3);
  localparam int unsigned ROUTE_LENGTH_LSB = 16;
  localparam int unsigned ROUTE_FAMILY_BIT = 8;
  localparam int unsigned GOTO_LSB = ACTION_PTR_W;

  typedef struct packed {
    logic [7:0]  opcode;
    logic [15:0] tag;
  } order_t;

  typedef struct packed {
    logic [TABLE_INDEX_W-1:0]   table_index;
    logic                       bank;
    logic [EM_BUCKET_W_MAX-1:0] bucket;
    entry_flags_t [EM_WAYS-1:0] flags;
  } seen_bucket_t;

  logic command_accept;
  logic completion_accept;
  order_t order_q[ORDER_DEPTH];
  logic [ORDER_POINTER_W:0] order_count_q;
  logic [ORDER_POINTER_W-1:0] order_write_q;
  logic [ORDER_POINTER_W-1:0] order_read_q;
  order_t order_head;

  logic request_accept;
  logic request_open_q;

  logic [EM_TABLES-1:0][EM_BANKS-1:0] write_accept;
  logic [EM_TABLES-1:0][EM_BANKS-1:0][EM_BUCKET_W_MAX-1:0] read_bucket_1_q;
  logic [EM_TABLES-1:0][EM_BANKS-1:0][EM_BUCKET_W_MAX-1:0] read_bucket_2_q;
  seen_bucket_t seen_q[SEEN_DEPTH];
  logic [SEEN_INDEX_W:0] seen_count_q;
  logic [SEEN_INDEX_W:0] seen_next;
  logic [EM_TABLES-1:0][EM_BANKS-1:0][SEEN_INDEX_W:0] seen_position;
  logic move_target_known;
  logic move_target_pending;

  logic completion_valid_q;

  // writes taken into the walk skid, in order
  localparam int unsigned SKID_DEPTH = 2;

  logic                           walk_push;
  logic                           walk_pop;
  logic                           walk_unit_valid;
  walk_write_t [  SKID_DEPTH-1:0] skid_shadow_q;
  logic                           skid_first_q;
  logic                           skid_last_q;
  logic        [             1:0] skid_shadow_count_q;
  logic                           walk_unit_stall_q;
  walk_write_t                    units_walk_write_q;
  logic                           completion_new;
  logic                           rollback_closed;
  logic                           rollback_closed_q;

  logic                           source_append;
  log_record_t                    source_record;
  logic                           source_cancel;
  logic        [ LOG_INDEX_W-1:0] source_cancel_index;
  logic        [ LOG_COUNT_W-1:0] appended_q;

  logic        [LPM_LENGTH_W-1:0] route_length;
  logic                           route_ipv6;
  table_id_t                      route_goto;

  default clocking @(posedge clk);
  endclocking

  // assertions sample the asynchronous reset, which the design only uses as a reset
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  // command order: one completion per command, in command order
  assign command_accept = cmdrx_upd_valid && upd_cmdrx_ready;
  assign completion_accept = upd_cpltx_valid && cpltx_upd_ready;
  assign order_head = order_q[order_read_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_count_q <= '0;
      order_write_q <= '0;
      order_read_q  <= '0;
    end else begin
      if (command_accept) begin
        order_q[order_write_q] <= '{
            opcode: cmdrx_upd_command.header.opcode,
            tag: cmdrx_upd_command.header.tag
        };
        order_write_q <= order_write_q + 1'b1;
      end
      if (completion_accept) begin
        order_read_q <= order_read_q + 1'b1;
      end
      order_count_q <= order_count_q + (ORDER_POINTER_W + 1)'(command_accept) -
          (ORDER_POINTER_W + 1)'(completion_accept);
    end
  end

  a_completion_has_command :
  assert property (completion_accept |-> order_count_q != '0);

  a_completion_in_order :
  assert property (completion_accept |->
      upd_cpltx_completion.opcode == order_head.opcode &&
      upd_cpltx_completion.tag == order_head.tag);

  a_one_command_at_a_time :
  assert property (command_accept |-> order_count_q == '0);

  a_idle_nothing_outstanding :
  assert property (upd_cmdrx_idle |-> order_count_q == '0);

  a_completion_reserved_zero :
  assert property (upd_cpltx_valid |-> upd_cpltx_completion.reserved == '0);

  // command and completion handshakes
  a_command_valid_held :
  assert property (cmdrx_upd_valid && !upd_cmdrx_ready |=> cmdrx_upd_valid);

  a_command_stable :
  assert property (cmdrx_upd_valid && !upd_cmdrx_ready |=> $stable(cmdrx_upd_command));

  a_completion_valid_held :
  assert property (upd_cpltx_valid && !cpltx_upd_ready |=> upd_cpltx_valid);

  a_completion_stable :
  assert property (upd_cpltx_valid && !cpltx_upd_ready |=> $stable(upd_cpltx_completion));

  a_outputs_known :
  assert property (!$isunknown(
      {
        upd_cmdrx_ready,
        upd_cmdrx_idle,
        upd_cpltx_valid,
        upd_bundle_req_valid,
        upd_em_req_valid,
        upd_bundle_log_append,
        upd_bundle_cancel,
        upd_bundle_policy_write,
        upd_bundle_walk_ready,
        upd_bundle_walk_held,
        upd_lpm_node_req_valid,
        upd_lpm_result_req_valid,
        upd_lpm_root_write
      }
  ));

  // bundle requests: held until taken, one at a time, legal in the state
  assign request_accept = upd_bundle_req_valid && bundle_upd_req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_open_q <= 1'b0;
    end else if (request_accept && !bundle_upd_req_done) begin
      request_open_q <= 1'b1;
    end else if (bundle_upd_req_done) begin
      request_open_q <= 1'b0;
    end
  end

  a_bundle_request_held :
  assert property (upd_bundle_req_valid && !bundle_upd_req_ready |=>
      upd_bundle_req_valid && $stable(
      upd_bundle_req
  ));

  a_bundle_request_single :
  assert property (request_open_q |-> !upd_bundle_req_valid);

  a_bundle_done_expected :
  assert property (bundle_upd_req_done |-> request_open_q || request_accept);

  a_bundle_request_legal :
  assert property (upd_bundle_req_valid |->
      (upd_bundle_req == BUNDLE_REQ_OPEN && bundle_upd_state == BUNDLE_IDLE) ||
      (upd_bundle_req == BUNDLE_REQ_FAIL && bundle_upd_state == BUNDLE_OPEN) ||
      ((upd_bundle_req == BUNDLE_REQ_CLOSE || upd_bundle_req == BUNDLE_REQ_ABORT) &&
       (bundle_upd_state == BUNDLE_OPEN || bundle_upd_state == BUNDLE_FAILED)));

  // log and policy writes only inside an open bundle
  a_log_append_open :
  assert property (upd_bundle_log_append |->
      bundle_upd_state == BUNDLE_OPEN && bundle_upd_log_count < LOG_COUNT_W'(LOG_DEPTH));

  a_cancel_open :
  assert property (upd_bundle_cancel |-> bundle_upd_state == BUNDLE_OPEN);

  a_policy_open :
  assert property (upd_bundle_policy_write |-> bundle_upd_state == BUNDLE_OPEN && upd_bundle_log_append);

  // commands are taken only once every engine has cleared its memories
  a_init_done_after_engines :
  assert property (upd_csr_init_done |-> (&em_init_done) && (&acl_init_done) && lpm_init_done);

  // sub-units: one operation at a time, started only in a state that allows it
  a_one_sub_unit :
  assert property ($onehot0({emupd_start, aclupd_start, lpmupd_start}));

  a_acl_start_idle :
  assert property (aclupd_start |-> aclupd_idle && emupd_idle && lpmupd_idle);

  a_exact_start_idle :
  assert property (emupd_start |-> aclupd_idle && lpmupd_idle);

  a_route_start_idle :
  assert property (lpmupd_start |-> lpmupd_idle && emupd_idle && aclupd_idle);

  a_acl_operation_open :
  assert property (aclupd_start && (aclupd_opcode == OP_ACL_ADD || aclupd_opcode == OP_ACL_DELETE)
      |-> bundle_upd_state == BUNDLE_OPEN && bundle_upd_log_count < LOG_COUNT_W'(LOG_DEPTH));

  a_acl_layout_idle :
  assert property (aclupd_start && (aclupd_opcode == OP_ACL_MASK || aclupd_opcode == OP_ACL_OWNER)
      |-> bundle_upd_state == BUNDLE_IDLE);

  a_acl_start_opcode :
  assert property (aclupd_start |->
      aclupd_opcode inside {OP_ACL_ADD, OP_ACL_DELETE, OP_ACL_MASK, OP_ACL_OWNER});

  a_log_single_source :
  assert property ($onehot0(
      {emupd_log_append, aclupd_log_append, lpmupd_log_append, policy_write}
  ) && !(emupd_cancel && aclupd_cancel));

  // log register: every append and cancel of the sub-units reaches the
  // controller exactly one cycle later, unchanged and in order
  assign source_append = emupd_log_append || aclupd_log_append || lpmupd_log_append || policy_write;
  assign source_cancel = emupd_cancel || aclupd_cancel;

  always_comb begin
    source_record = '0;
    if (emupd_log_append) begin
      source_record = emupd_log_record;
    end else if (aclupd_log_append) begin
      source_record = aclupd_log_record;
    end else if (lpmupd_log_append) begin
      source_record = lpmupd_log_record;
    end
  end

  assign source_cancel_index = emupd_cancel ? emupd_cancel_index : aclupd_cancel_index;

  // a route record carries unknown bits in the fields of blocks it did not use
  a_log_append_passed :
  assert property (source_append |=> upd_bundle_log_append && upd_bundle_log_record === $past(
      source_record
  ));

  a_log_append_sourced :
  assert property (upd_bundle_log_append |-> $past(source_append));

  a_log_cancel_passed :
  assert property (source_cancel |=> upd_bundle_cancel && upd_bundle_cancel_index === $past(
      source_cancel_index
  ));

  a_log_cancel_sourced :
  assert property (upd_bundle_cancel |-> $past(source_cancel));

  a_log_policy_passed :
  assert property (policy_write |=> upd_bundle_policy_write);

  a_log_policy_sourced :
  assert property (upd_bundle_policy_write |-> $past(policy_write));

  // A closing or failing request starts the walk on the controller's count
  // of that cycle, and a commit is accepted only once the engine is idle, so
  // neither may meet a held append or cancel.
  a_log_held_no_request :
  assert property (request_accept |-> !upd_bundle_log_append && !upd_bundle_cancel);

  a_log_held_not_idle :
  assert property (upd_cmdrx_idle |-> !upd_bundle_log_append && !upd_bundle_cancel);

  // appends of the open bundle, counted at the sub-units
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      appended_q <= '0;
    end else if (bundle_upd_state != BUNDLE_OPEN) begin
      appended_q <= '0;
    end else if (source_append) begin
      appended_q <= appended_q + 1'b1;
    end
  end

  a_log_count_taken :
  assert property (bundle_upd_state == BUNDLE_OPEN |->
      bundle_upd_log_count + LOG_COUNT_W'(upd_bundle_log_append) == appended_q);

  a_log_index_shown :
  assert property (bundle_upd_state == BUNDLE_OPEN |->
      emupd_log_index == appended_q[LOG_INDEX_W-1:0] &&
      aclupd_log_index == appended_q[LOG_INDEX_W-1:0]);

  a_log_full_shown :
  assert property (bundle_upd_state == BUNDLE_OPEN |->
      aclupd_log_full == (appended_q >= LOG_COUNT_W'(LOG_DEPTH)) &&
      lpmupd_log_full == (appended_q >= LOG_COUNT_W'(LOG_DEPTH)));

  // a route command reaches its sub-unit only inside an open bundle with room in
  // the log, and only once the decode has found it well formed
  assign route_length = lpmupd_command.header.argument[ROUTE_LENGTH_LSB+:LPM_LENGTH_W];
  assign route_ipv6   = lpmupd_command.header.argument[ROUTE_FAMILY_BIT];
  assign route_goto   = lpmupd_command.payload[0][GOTO_LSB+:TABLE_ID_W];

  a_route_operation_open :
  assert property (lpmupd_start |->
      bundle_upd_state == BUNDLE_OPEN && bundle_upd_log_count < LOG_COUNT_W'(LOG_DEPTH));

  a_route_start_legal :
  assert property (lpmupd_start |->
      !lpmupd_command.framing_error && lpmupd_command.header.table_id == ROUTE_TABLE &&
      lpmupd_command.header.opcode inside {OP_ROUTE_ADD, OP_ROUTE_DELETE} &&
      route_length <= LPM_LENGTH_W'(route_ipv6 ? LPM_IPV6_LENGTH_MAX : LPM_IPV4_LENGTH_MAX) &&
      (lpmupd_command.header.opcode == OP_ROUTE_DELETE ||
       (route_goto > ROUTE_TABLE && (route_goto == TABLE_END ||
                                     route_goto < TABLE_ID_W'(TABLE_COUNT)))));

  // A closing request taken during the release of its own rollback is legal,
  // because the command was dispatched before the release and its completion
  // waits for it.
  a_release_no_start :
  assert property (lpmupd_releasing |->
      !emupd_start && !aclupd_start && !lpmupd_start && !upd_bundle_policy_write &&
      kb_select_write == '0 &&
      !(request_accept && upd_bundle_req inside {BUNDLE_REQ_OPEN, BUNDLE_REQ_FAIL}));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      completion_valid_q <= 1'b0;
    end else begin
      completion_valid_q <= upd_cpltx_valid;
    end
  end

  assign completion_new = upd_cpltx_valid && !completion_valid_q;
  assign rollback_closed = completion_new &&
      ((upd_cpltx_completion.opcode == OP_BUNDLE_ABORT &&
        upd_cpltx_completion.status == STATUS_OK) ||
       (upd_cpltx_completion.opcode == OP_BUNDLE_COMMIT &&
        upd_cpltx_completion.status == STATUS_BUNDLE_FAILED));

  // from the completion of a rollback to the next bundle request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rollback_closed_q <= 1'b0;
    end else if (request_accept) begin
      rollback_closed_q <= 1'b0;
    end else if (rollback_closed) begin
      rollback_closed_q <= 1'b1;
    end
  end

  a_rollback_closed_after_release :
  assert property (rollback_closed || rollback_closed_q |-> !lpmupd_releasing);

  a_close_after_release :
  assert property (completion_new &&
      upd_cpltx_completion.opcode inside {OP_BUNDLE_COMMIT, OP_BUNDLE_ABORT} |->
      !lpmupd_releasing);

  // walk writes
  assign walk_push = bundle_upd_walk_valid && upd_bundle_walk_ready;
  assign walk_pop = router_walk_ready || aclupd_walk_ready || lpmupd_walk_ready;
  assign walk_unit_valid = router_walk_valid || aclupd_walk_valid || lpmupd_walk_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_first_q        <= 1'b0;
      skid_last_q         <= 1'b0;
      skid_shadow_count_q <= '0;
      walk_unit_stall_q   <= 1'b0;
    end else begin
      if (walk_push) begin
        skid_last_q <= !skid_last_q;
      end
      if (walk_pop) begin
        skid_first_q <= !skid_first_q;
      end
      skid_shadow_count_q <= skid_shadow_count_q + 2'(walk_push) - 2'(walk_pop);
      walk_unit_stall_q   <= walk_unit_valid && !walk_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_push) begin
      skid_shadow_q[skid_last_q] <= bundle_upd_walk_write;
    end
    units_walk_write_q <= units_walk_write;
  end

  a_walk_table_legal :
  assert property (bundle_upd_walk_valid && bundle_upd_walk_write.kind == RECORD_EXACT |->
      bundle_upd_walk_write.em_table < TABLE_INDEX_W'(EM_TABLES));

  a_skid_no_overflow :
  assert property (walk_push |-> skid_shadow_count_q < 2'(SKID_DEPTH));

  a_skid_count :
  assert property (skid_count == skid_shadow_count_q);

  a_skid_ready :
  assert property (upd_bundle_walk_ready == (skid_shadow_count_q < 2'(SKID_DEPTH)));

  a_skid_held :
  assert property (upd_bundle_walk_held == (skid_shadow_count_q != '0));

  a_skid_valid_by_kind :
  assert property ((router_walk_valid == (upd_bundle_walk_held &&
      units_walk_write.kind == RECORD_EXACT)) &&
      (aclupd_walk_valid == (upd_bundle_walk_held && units_walk_write.kind == RECORD_ACL)) &&
      (lpmupd_walk_valid == (upd_bundle_walk_held && units_walk_write.kind == RECORD_ROUTE)));

  // case equality, because route entries carry unknown key bits from the log
  a_skid_order :
  assert property (upd_bundle_walk_held |-> units_walk_write === skid_shadow_q[skid_first_q]);

  a_skid_write_held :
  assert property (walk_unit_stall_q |-> walk_unit_valid && units_walk_write === units_walk_write_q);

  a_skid_reset :
  assert property ($past(
      !rst_n
  ) |-> skid_count == '0 && !upd_bundle_walk_held && !walk_unit_valid && upd_bundle_walk_ready);

  a_walk_ready_with_valid :
  assert property ((router_walk_ready |-> router_walk_valid) and
      (aclupd_walk_ready |-> aclupd_walk_valid) and (lpmupd_walk_ready |-> lpmupd_walk_valid));

  a_walk_one_taker :
  assert property ($onehot0({router_walk_ready, aclupd_walk_ready, lpmupd_walk_ready}));

  a_walk_taker_by_kind :
  assert property ((router_walk_ready |-> units_walk_write.kind == RECORD_EXACT) and
      (aclupd_walk_ready |-> units_walk_write.kind == RECORD_ACL) and
      (lpmupd_walk_ready |-> units_walk_write.kind == RECORD_ROUTE));

  a_walk_other_kinds_ignored :
  assert property (!router_walk_valid |-> walk_select == '0 && walk_stash_select == '0);

  a_walk_outside_operations :
  assert property (bundle_upd_walk_valid || upd_bundle_walk_held |->
      emupd_idle && aclupd_idle && lpmupd_idle);

  // maintenance ports
  for (genvar t = 0; t < EM_TABLES; t++) begin : g_table
    for (genvar b = 0; b < EM_BANKS; b++) begin : g_bank
      a_request_held :
      assert property (upd_em_req_valid[t][b] && !em_upd_req_ready[t][b] |=>
          upd_em_req_valid[t][b] && $stable(
          upd_em_req[t][b]
      ));

      a_one_writer_per_bank :
      assert property (!(emupd_select[t][b] && walk_select[t][b]));
    end

    a_one_writer_per_stash :
    assert property (!(emupd_stash_select[t] && walk_stash_select[t]));

    a_stash_write_known :
    assert property (!$isunknown(upd_em_stash_write[t].write));

    a_occupancy_no_underflow :
    assert property (walk_frees[t] |-> router_occupancy[t] != '0);
  end

  // buckets read in the running operation, as the engines returned them
  always_comb begin
    for (int t = 0; t < EM_TABLES; t++) begin
      for (int b = 0; b < EM_BANKS; b++) begin
        write_accept[t][b] = upd_em_req_valid[t][b] && em_upd_req_ready[t][b] &&
            upd_em_req[t][b].write;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int t = 0; t < EM_TABLES; t++) begin
      for (int b = 0; b < EM_BANKS; b++) begin
        read_bucket_1_q[t][b] <= upd_em_req[t][b].bucket;
        read_bucket_2_q[t][b] <= read_bucket_1_q[t][b];
      end
    end
  end

  // both banks can return in one cycle, so each response gets its own position
  always_comb begin
    seen_next = seen_count_q;
    for (int t = 0; t < EM_TABLES; t++) begin
      for (int b = 0; b < EM_BANKS; b++) begin
        seen_position[t][b] = seen_next;
        if (em_upd_rsp_valid[t][b]) begin
          seen_next = seen_next + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_count_q <= '0;
    end else if (emupd_idle) begin
      seen_count_q <= '0;
    end else if (seen_next <= (SEEN_INDEX_W + 1)'(SEEN_DEPTH)) begin
      seen_count_q <= seen_next;
    end
  end

  always_ff @(posedge clk) begin
    for (int t = 0; t < EM_TABLES; t++) begin
      for (int b = 0; b < EM_BANKS; b++) begin
        if (!emupd_idle && em_upd_rsp_valid[t][b] &&
            seen_position[t][b] < (SEEN_INDEX_W + 1)'(SEEN_DEPTH)) begin
          seen_q[seen_position[t][b][SEEN_INDEX_W-1:0]] <= '{
              table_index: TABLE_INDEX_W'(t),
              bank: 1'(b),
              bucket: read_bucket_2_q[t][b],
              flags: {
                em_upd_rsp_entries[t][b][3].flags,
                em_upd_rsp_entries[t][b][2].flags,
                em_upd_rsp_entries[t][b][1].flags,
                em_upd_rsp_entries[t][b][0].flags
              }
          };
        end
      end
    end
  end

  // the slot a cuckoo move overwrites, looked up among the buckets read
  always_comb begin
    move_target_known   = 1'b0;
    move_target_pending = 1'b0;
    for (int t = 0; t < EM_TABLES; t++) begin
      for (int b = 0; b < EM_BANKS; b++) begin
        if (write_accept[t][b]) begin
          for (int i = 0; i < SEEN_DEPTH; i++) begin
            if ((SEEN_INDEX_W + 1)'(i) < seen_count_q &&
                seen_q[i].table_index == TABLE_INDEX_W'(t) && seen_q[i].bank == 1'(b) &&
                seen_q[i].bucket == upd_em_req[t][b].bucket) begin
              for (int w = 0; w < EM_WAYS; w++) begin
                if (upd_em_req[t][b].way_enable[w]) begin
                  move_target_known = 1'b1;
                  move_target_pending = seen_q[i].flags[w].pending_add ||
                      seen_q[i].flags[w].pending_delete;
                end
              end
            end
          end
        end
      end
    end
  end

  a_move_target_read :
  assert property (emupd_move && |write_accept |-> move_target_known);

  a_move_target_not_pending :
  assert property (emupd_move && |write_accept |-> !move_target_pending);

  a_move_single_way :
  assert property (emupd_move && |write_accept |-> $onehot(write_accept));

endmodule

bind dmt_update_engine dmt_update_checker u_dmt_update_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .cmdrx_upd_valid         (cmdrx_upd_valid),
    .upd_cmdrx_ready         (upd_cmdrx_ready),
    .cmdrx_upd_command       (cmdrx_upd_command),
    .upd_cmdrx_idle          (upd_cmdrx_idle),
    .upd_cpltx_valid         (upd_cpltx_valid),
    .cpltx_upd_ready         (cpltx_upd_ready),
    .upd_cpltx_completion    (upd_cpltx_completion),
    .upd_em_req_valid        (upd_em_req_valid),
    .em_upd_req_ready        (em_upd_req_ready),
    .upd_em_req              (upd_em_req),
    .em_upd_rsp_valid        (em_upd_rsp_valid),
    .em_upd_rsp_entries      (em_upd_rsp_entries),
    .upd_em_stash_write      (upd_em_stash_write),
    .upd_bundle_req_valid    (upd_bundle_req_valid),
    .bundle_upd_req_ready    (bundle_upd_req_ready),
    .upd_bundle_req          (upd_bundle_req),
    .bundle_upd_req_done     (bundle_upd_req_done),
    .bundle_upd_state        (bundle_upd_state),
    .bundle_upd_log_count    (bundle_upd_log_count),
    .upd_bundle_log_append   (upd_bundle_log_append),
    .upd_bundle_log_record   (upd_bundle_log_record),
    .upd_bundle_cancel       (upd_bundle_cancel),
    .upd_bundle_cancel_index (upd_bundle_cancel_index),
    .upd_bundle_policy_write (upd_bundle_policy_write),
    .bundle_upd_walk_valid   (bundle_upd_walk_valid),
    .upd_bundle_walk_ready   (upd_bundle_walk_ready),
    .upd_bundle_walk_held    (upd_bundle_walk_held),
    .bundle_upd_walk_write   (bundle_upd_walk_write),
    .skid_count              (u_status.skid_count_q),
    .router_walk_valid       (bundle_router_walk_valid),
    .aclupd_walk_valid       (bundle_aclupd_walk_valid),
    .lpmupd_walk_valid       (bundle_lpmupd_walk_valid),
    .units_walk_write        (bundle_units_walk_write),
    .router_occupancy        (router_occupancy),
    .em_init_done            (em_init_done),
    .acl_init_done           (acl_init_done),
    .lpm_init_done           (lpm_init_done),
    .upd_csr_init_done       (upd_csr_init_done),
    .emupd_select            (u_em_maint.u_router.emupd_select),
    .walk_select             (u_em_maint.u_router.walk_select),
    .emupd_stash_select      (u_em_maint.u_router.emupd_stash_select),
    .walk_stash_select       (u_em_maint.u_router.walk_stash_select),
    .walk_frees              (u_em_maint.u_router.walk_frees),
    .emupd_idle              (u_em_maint.u_em_update.operation_idle),
    .emupd_move              (u_em_maint.u_em_update.write_move_q),
    .emupd_start             (command_emupd_start),
    .emupd_log_append        (emupd_command_log_append),
    .emupd_log_record        (emupd_command_log_record),
    .emupd_cancel            (emupd_command_cancel),
    .emupd_cancel_index      (emupd_command_cancel_index),
    .emupd_log_index         (command_emupd_log_index),
    .router_walk_ready       (router_bundle_walk_ready),
    .aclupd_start            (command_aclupd_start),
    .aclupd_opcode           (command_aclupd_command.header.opcode),
    .aclupd_idle             (u_acl_update.operation_idle),
    .aclupd_log_append       (aclupd_command_log_append),
    .aclupd_log_record       (aclupd_command_log_record),
    .aclupd_cancel           (aclupd_command_cancel),
    .aclupd_cancel_index     (aclupd_command_cancel_index),
    .aclupd_log_index        (command_aclupd_log_index),
    .aclupd_log_full         (command_aclupd_log_full),
    .aclupd_walk_ready       (bundle_aclupd_walk_valid && aclupd_bundle_walk_ready),
    .lpmupd_start            (command_lpmupd_start),
    .lpmupd_command          (command_lpmupd_command),
    .lpmupd_idle             (lpmupd_idle),
    .lpmupd_log_append       (lpmupd_command_log_append),
    .lpmupd_log_record       (lpmupd_command_log_record),
    .lpmupd_log_full         (command_lpmupd_log_full),
    .lpmupd_walk_ready       (bundle_lpmupd_walk_valid && lpmupd_walk_ready),
    .lpmupd_releasing        (lpmupd_releasing),
    .policy_write            (u_command.policy_write_q),
    .kb_select_write         (upd_kb_select_write),
    .upd_lpm_node_req_valid  (upd_lpm_node_req_valid),
    .upd_lpm_result_req_valid(upd_lpm_result_req_valid),
    .upd_lpm_root_write      (upd_lpm_root_write)
);
