module dmt_acl_update_checker
  import dmt_pkg::*;
#(
    localparam int unsigned ACL_TABLES = 2,
    localparam int unsigned TABLE_INDEX_W = $clog2(ACL_TABLES),
    localparam int unsigned STASH_INDEX_W = $clog2(ACL_STASH),
    localparam int unsigned OCCUPANCY_W = 16,
    localparam int unsigned MEMORY_OCCUPANCY_W = $clog2(ACL_BUCKETS * ACL_WAYS + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic        upd_acl_start,
    input logic        acl_upd_done,
    input status_e     acl_upd_status,
    input logic        acl_upd_log_append,
    // the record fields are checked by the testbench
    // verilator lint_off UNUSEDSIGNAL
    input log_record_t acl_upd_log_record,
    // verilator lint_on UNUSEDSIGNAL
    input logic        acl_upd_cancel,

    input logic        upd_acl_walk_valid,
    input logic        acl_upd_walk_ready,
    input walk_write_t upd_acl_walk_write,

    input logic [ACL_TABLES-1:0][ACL_MEMORIES-1:0] upd_acl_req_valid,
    input logic [ACL_TABLES-1:0][ACL_MEMORIES-1:0] acl_upd_req_ready,
    input logic [ACL_TABLES-1:0][ACL_MEMORIES-1:0] upd_acl_req_write,
    input logic [ACL_TABLES-1:0][ACL_MEMORIES-1:0][ACL_BUCKET_W-1:0] upd_acl_req_bucket,
    input logic [ACL_TABLES-1:0][ACL_MEMORIES-1:0][ACL_WAYS-1:0] upd_acl_req_way_enable,
    input acl_entry_t [ACL_TABLES-1:0][ACL_MEMORIES-1:0] upd_acl_req_entry,
    input logic [ACL_TABLES-1:0] upd_acl_stash_write,
    input logic [ACL_TABLES-1:0][STASH_INDEX_W-1:0] upd_acl_stash_index,
    input logic [ACL_TABLES-1:0][ACL_MASK_INDEX_W-1:0] upd_acl_stash_mask,
    input acl_entry_t [ACL_TABLES-1:0] upd_acl_stash_entry,
    input logic [ACL_TABLES-1:0][ACL_STASH-1:0][ACL_MASK_INDEX_W-1:0] acl_upd_stash_mask,
    input acl_owner_t [ACL_TABLES-1:0][ACL_MEMORIES-1:0] acl_upd_owners,
    input logic [ACL_TABLES-1:0] upd_acl_mask_write,
    input logic [ACL_TABLES-1:0] upd_acl_owner_write,

    input logic [ACL_TABLES-1:0][OCCUPANCY_W-1:0]                  acl_upd_occupancy,
    input logic [ACL_TABLES-1:0][  ACL_MASKS-1:0][OCCUPANCY_W-1:0] acl_upd_mask_occupancy,

    // internals
    input logic                                                              operation_idle,
    input logic                                                              operation_choose,
    input logic [ACL_MEMORIES-1:0][    ACL_WAYS-1:0]                         way_match,
    input logic [   ACL_STASH-1:0]                                           stash_match,
    input logic                                                              walk_buffer_empty,
    input logic [  ACL_TABLES-1:0][ACL_MEMORIES-1:0]                         walk_load,
    input logic [  ACL_TABLES-1:0]                                           walk_stash_load,
    input logic [  ACL_TABLES-1:0][ACL_MEMORIES-1:0][MEMORY_OCCUPANCY_W-1:0] memory_occupancy
);

  localparam int unsigned SLOTS = ACL_MEMORIES * ACL_BUCKETS * ACL_WAYS + ACL_STASH;
  localparam int unsigned ACL_RULE_W = ACL_PRIORITY_W + ACL_RULE_ID_W + ACTION_W + ACL_KEY_W;
  localparam int unsigned SUM_W = OCCUPANCY_W + ACL_MASK_INDEX_W;

  logic busy_q;
  logic [ACL_TABLES-1:0] occupancy_sums_match;
  logic [ACL_TABLES-1:0] occupancy_in_range;

  // shadow of the walk buffer
  logic walk_take;
  logic walk_move;
  logic walk_held_q;
  // verilator lint_off UNUSEDSIGNAL
  walk_write_t walk_held_write_q;
  // verilator lint_on UNUSEDSIGNAL
  logic [TABLE_INDEX_W-1:0] held_table;
  logic [ACL_MEMORY_INDEX_W-1:0] held_memory;
  logic [TABLE_INDEX_W-1:0] taken_table;
  logic [ACL_MEMORY_INDEX_W-1:0] taken_memory;
  logic [ACL_MASK_INDEX_W-1:0] taken_free_mask;
  logic taken_free;
  acl_entry_t held_entry;
  logic held_free;
  logic operation_idle_q;
  logic count_window;
  logic [ACL_TABLES-1:0][ACL_MEMORIES-1:0] expected_load;
  logic [ACL_TABLES-1:0] expected_stash_load;
  logic [ACL_TABLES-1:0] expected_table_free;
  logic [ACL_TABLES-1:0][ACL_MASKS-1:0] expected_mask_free;
  logic [ACL_TABLES-1:0][ACL_MEMORIES-1:0] expected_memory_free;

  // counts before a take and the frees it must add
  logic [1:0] count_check_q;
  logic [ACL_TABLES-1:0][OCCUPANCY_W-1:0] occupancy_before_q;
  logic [ACL_TABLES-1:0][ACL_MASKS-1:0][OCCUPANCY_W-1:0] mask_occupancy_before_q;
  logic [ACL_TABLES-1:0][ACL_MEMORIES-1:0][MEMORY_OCCUPANCY_W-1:0] memory_occupancy_before_q;
  logic [ACL_TABLES-1:0] table_free_q;
  logic [ACL_TABLES-1:0][ACL_MASKS-1:0] mask_free_q;
  logic [ACL_TABLES-1:0][ACL_MEMORIES-1:0] memory_free_q;

  // one operation at a time
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
    end else if (upd_acl_start) begin
      busy_q <= 1'b1;
    end else if (acl_upd_done) begin
      busy_q <= 1'b0;
    end
  end

  always_comb begin
    for (int t = 0; t < ACL_TABLES; t++) begin
      logic [SUM_W-1:0] sum;
      sum = '0;
      for (int m = 0; m < ACL_MASKS; m++) begin
        sum = sum + SUM_W'(acl_upd_mask_occupancy[t][m]);
      end
      occupancy_sums_match[t] = sum == SUM_W'(acl_upd_occupancy[t]);
      occupancy_in_range[t]   = acl_upd_occupancy[t] <= OCCUPANCY_W'(SLOTS);
    end
  end

  // A write is taken while the walk ready is high and leaves the buffer when
  // it loads into a request or stash register.
  assign walk_take = upd_acl_walk_valid && acl_upd_walk_ready;
  assign walk_move = walk_load != '0 || walk_stash_load != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_held_q <= 1'b0;
    end else if (walk_take) begin
      walk_held_q <= 1'b1;
    end else if (walk_move) begin
      walk_held_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_take) begin
      walk_held_write_q <= upd_acl_walk_write;
    end
  end

  // the held write as the router must present it
  assign held_table = TABLE_INDEX_W'(walk_held_write_q.em_table);
  assign held_memory = walk_held_write_q.bucket[ACL_BUCKET_W+:ACL_MEMORY_INDEX_W];
  assign held_free = walk_held_write_q.entry == '0;

  // the write being taken, whose freed slot the counts follow
  assign taken_table = TABLE_INDEX_W'(upd_acl_walk_write.em_table);
  assign taken_memory = upd_acl_walk_write.bucket[ACL_BUCKET_W+:ACL_MEMORY_INDEX_W];
  assign taken_free = upd_acl_walk_write.entry == '0;
  assign taken_free_mask = upd_acl_walk_write.in_stash ?
      acl_upd_stash_mask[taken_table][upd_acl_walk_write.slot] :
      acl_upd_owners[taken_table][taken_memory].mask;

  always_comb begin
    held_entry = '0;
    if (!held_free) begin
      held_entry[ACL_RULE_W-1:0] = walk_held_write_q.entry[ACL_RULE_W-1:0];
      held_entry.flags = FLAGS_ACTIVE;
    end
  end

  always_comb begin
    expected_load = '0;
    expected_stash_load = '0;
    expected_table_free = '0;
    expected_mask_free = '0;
    expected_memory_free = '0;
    if (walk_held_write_q.in_stash) begin
      expected_stash_load[held_table] = 1'b1;
    end else begin
      expected_load[held_table][held_memory] = 1'b1;
    end
    if (!upd_acl_walk_write.in_stash) begin
      expected_memory_free[taken_table][taken_memory] = taken_free;
    end
    expected_table_free[taken_table] = taken_free;
    expected_mask_free[taken_table][taken_free_mask] = taken_free;
  end

  // The counts follow a take two cycles later, before the write leaves the
  // buffer. No operation is running, so nothing else changes them in between.
  assign count_window = walk_take && operation_idle && operation_idle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      operation_idle_q <= 1'b0;
      count_check_q    <= '0;
    end else begin
      operation_idle_q <= operation_idle;
      count_check_q    <= {count_check_q[0], count_window};
    end
  end

  always_ff @(posedge clk) begin
    if (count_window) begin
      occupancy_before_q        <= acl_upd_occupancy;
      mask_occupancy_before_q   <= acl_upd_mask_occupancy;
      memory_occupancy_before_q <= memory_occupancy;
      table_free_q              <= expected_table_free;
      mask_free_q               <= expected_mask_free;
      memory_free_q             <= expected_memory_free;
    end
  end

  default clocking @(posedge clk);
  endclocking

  // assertions sample the asynchronous reset, which the design only uses as a reset
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  // operation handshake
  a_start_when_idle :
  assert property (upd_acl_start |-> !busy_q && operation_idle);

  a_done_when_busy :
  assert property (acl_upd_done |-> busy_q);

  a_done_is_pulse :
  assert property (acl_upd_done |=> !acl_upd_done);

  a_done_known :
  assert property (!$isunknown(
      {acl_upd_done, acl_upd_log_append, acl_upd_cancel, acl_upd_walk_ready}
  ));

  a_status_known :
  assert property (acl_upd_done |-> !$isunknown(acl_upd_status));

  // log
  a_append_on_ok :
  assert property (acl_upd_log_append |-> acl_upd_done && acl_upd_status == STATUS_OK);

  a_record_kind :
  assert property (acl_upd_log_append |->
      acl_upd_log_record.kind == RECORD_ACL || acl_upd_log_record.kind == RECORD_NONE);

  a_cancel_with_empty_record :
  assert property (acl_upd_cancel |-> acl_upd_log_append && acl_upd_log_record.kind == RECORD_NONE);

  // fields that an ACL record does not use are zero
  assert property (acl_upd_log_append && acl_upd_log_record.kind == RECORD_ACL |->
      acl_upd_log_record.bank == 1'b0 &&
      acl_upd_log_record.entry[$bits(em_entry_t)-1:ACL_RULE_W] == '0);
  assert property (acl_upd_log_append && acl_upd_log_record.kind == RECORD_ACL &&
      acl_upd_log_record.in_stash |->
      acl_upd_log_record.bucket[EM_BUCKET_W_MAX-1:ACL_MASK_INDEX_W] == '0);

  // at most one rule per mask and masked key under the new generation
  a_one_match :
  assert property (operation_choose |-> $countones(way_match) + $countones(stash_match) <= 1);

  // walk
  a_walk_kind :
  assert property (upd_acl_walk_valid |-> upd_acl_walk_write.kind == RECORD_ACL);

  a_walk_apart_from_operations :
  assert property (upd_acl_walk_valid |-> operation_idle);

  a_walk_holds :
  assert property (upd_acl_walk_valid && !acl_upd_walk_ready |=> upd_acl_walk_valid && $stable(
      upd_acl_walk_write
  ));

  // the walk ready follows from the takes and moves of earlier cycles alone
  a_walk_ready_registered :
  assert property (acl_upd_walk_ready == !walk_held_q);

  a_walk_buffer_reset :
  assert property ($past(!rst_n) |-> acl_upd_walk_ready && !walk_move);

  a_walk_take_when_empty :
  assert property (walk_take |-> walk_buffer_empty);

  a_walk_buffer_matches :
  assert property (walk_buffer_empty == !walk_held_q);

  a_walk_move_when_held :
  assert property (walk_move |-> walk_held_q);

  a_walk_move_to_its_place :
  assert property (walk_move |-> walk_load == expected_load &&
      walk_stash_load == expected_stash_load);

  a_walk_buffer_apart_from_operations :
  assert property (!walk_buffer_empty |-> operation_idle);

  c_walk_move_at_once :
  cover property (walk_take ##1 walk_move);

  c_walk_move_waits :
  cover property (walk_take ##1 !walk_move);

  // layout
  a_layout_one_write :
  assert property ($onehot0({upd_acl_mask_write, upd_acl_owner_write}));

  a_layout_when_done :
  assert property ((upd_acl_mask_write | upd_acl_owner_write) != '0 |-> acl_upd_done);

  // occupancy
  for (genvar t = 0; t < ACL_TABLES; t++) begin : g_table
    a_mask_occupancy_adds_up :
    assert property (occupancy_sums_match[t]);

    a_occupancy_in_range :
    assert property (occupancy_in_range[t]);

    a_one_stash_write :
    assert property (  upd_acl_stash_write[t] |-> (upd_acl_req_valid[t] & upd_acl_req_write[t]) == '0);

    c_write_waits :
    cover property ((upd_acl_req_valid[t] & upd_acl_req_write[t] & ~acl_upd_req_ready[t]) != '0);

    // A moved walk write is presented unchanged in the next cycle, in which
    // the shadow still holds it because the buffer was full. A slot that a
    // taken write empties is counted once, in its table, mask and memory.
    a_walk_stash_data :
    assert property (walk_stash_load[t] |=> upd_acl_stash_write[t] &&
        upd_acl_stash_index[t] == walk_held_write_q.slot &&
        upd_acl_stash_mask[t] == walk_held_write_q.bucket[ACL_MASK_INDEX_W-1:0] &&
        upd_acl_stash_entry[t] == held_entry);

    a_walk_table_count :
    assert property (count_check_q[1] |->
        acl_upd_occupancy[t] == occupancy_before_q[t] - OCCUPANCY_W'(table_free_q[t]));

    for (genvar m = 0; m < ACL_MASKS; m++) begin : g_mask
      a_walk_mask_count :
      assert property (count_check_q[1] |-> acl_upd_mask_occupancy[t][m] ==
          mask_occupancy_before_q[t][m] - OCCUPANCY_W'(mask_free_q[t][m]));
    end

    for (genvar j = 0; j < ACL_MEMORIES; j++) begin : g_memory
      a_walk_memory_data :
      assert property (walk_load[t][j] |=> upd_acl_req_valid[t][j] && upd_acl_req_write[t][j] &&
          upd_acl_req_bucket[t][j] == walk_held_write_q.bucket[ACL_BUCKET_W-1:0] &&
          upd_acl_req_way_enable[t][j] == ACL_WAYS'(1) << walk_held_write_q.slot[1:0] &&
          upd_acl_req_entry[t][j] == held_entry);

      a_walk_memory_count :
      assert property (count_check_q[1] |-> memory_occupancy[t][j] ==
          memory_occupancy_before_q[t][j] - MEMORY_OCCUPANCY_W'(memory_free_q[t][j]));
    end
  end

  c_walk_stash_move :
  cover property (walk_stash_load != '0);

  c_cancel :
  cover property (acl_upd_cancel);

  c_stash_record :
  cover property (acl_upd_log_append && acl_upd_log_record.in_stash);

  c_busy :
  cover property (acl_upd_done && acl_upd_status == STATUS_BUSY);

endmodule

bind dmt_acl_update dmt_acl_update_checker u_dmt_acl_update_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .upd_acl_start         (upd_acl_start),
    .acl_upd_done          (acl_upd_done),
    .acl_upd_status        (acl_upd_status),
    .acl_upd_log_append    (acl_upd_log_append),
    .acl_upd_log_record    (acl_upd_log_record),
    .acl_upd_cancel        (acl_upd_cancel),
    .upd_acl_walk_valid    (upd_acl_walk_valid),
    .acl_upd_walk_ready    (acl_upd_walk_ready),
    .upd_acl_walk_write    (upd_acl_walk_write),
    .upd_acl_req_valid     (upd_acl_req_valid),
    .acl_upd_req_ready     (acl_upd_req_ready),
    .upd_acl_req_write     (upd_acl_req_write),
    .upd_acl_req_bucket    (upd_acl_req_bucket),
    .upd_acl_req_way_enable(upd_acl_req_way_enable),
    .upd_acl_req_entry     (upd_acl_req_entry),
    .upd_acl_stash_write   (upd_acl_stash_write),
    .upd_acl_stash_index   (upd_acl_stash_index),
    .upd_acl_stash_mask    (upd_acl_stash_mask),
    .upd_acl_stash_entry   (upd_acl_stash_entry),
    .acl_upd_stash_mask    (acl_upd_stash_mask),
    .acl_upd_owners        (acl_upd_owners),
    .upd_acl_mask_write    (upd_acl_mask_write),
    .upd_acl_owner_write   (upd_acl_owner_write),
    .acl_upd_occupancy     (acl_upd_occupancy),
    .acl_upd_mask_occupancy(acl_upd_mask_occupancy),
    .operation_idle        (operation_idle),
    .operation_choose      (operation_choose),
    .way_match             (way_match),
    .stash_match           (stash_match),
    .walk_buffer_empty     (u_router.walk_buffer_empty_q),
    .walk_load             (u_router.walk_load),
    .walk_stash_load       (u_router.walk_stash_load),
    .memory_occupancy      (u_router.memory_occupancy_q)
);
