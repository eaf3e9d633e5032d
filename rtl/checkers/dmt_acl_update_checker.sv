module dmt_acl_update_checker
  import dmt_pkg::*;
#(
    localparam int unsigned ACL_TABLES  = 2,
    localparam int unsigned OCCUPANCY_W = 16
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
    input logic [ACL_TABLES-1:0]                   upd_acl_stash_write,
    input logic [ACL_TABLES-1:0]                   upd_acl_mask_write,
    input logic [ACL_TABLES-1:0]                   upd_acl_owner_write,

    input logic [ACL_TABLES-1:0][OCCUPANCY_W-1:0]                  acl_upd_occupancy,
    input logic [ACL_TABLES-1:0][  ACL_MASKS-1:0][OCCUPANCY_W-1:0] acl_upd_mask_occupancy,

    // internals
    input logic                                  operation_idle,
    input logic                                  operation_choose,
    input logic [ACL_MEMORIES-1:0][ACL_WAYS-1:0] way_match,
    input logic [   ACL_STASH-1:0]               stash_match
);

  localparam int unsigned SLOTS = ACL_MEMORIES * ACL_BUCKETS * ACL_WAYS + ACL_STASH;
  localparam int unsigned ACL_RULE_W = ACL_PRIORITY_W + ACL_RULE_ID_W + ACTION_W + ACL_KEY_W;
  localparam int unsigned SUM_W = OCCUPANCY_W + ACL_MASK_INDEX_W;

  logic                  busy_q;
  logic [ACL_TABLES-1:0] occupancy_sums_match;
  logic [ACL_TABLES-1:0] occupancy_in_range;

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
  end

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
    .upd_acl_stash_write   (upd_acl_stash_write),
    .upd_acl_mask_write    (upd_acl_mask_write),
    .upd_acl_owner_write   (upd_acl_owner_write),
    .acl_upd_occupancy     (acl_upd_occupancy),
    .acl_upd_mask_occupancy(acl_upd_mask_occupancy),
    .operation_idle        (operation_idle),
    .operation_choose      (operation_choose),
    .way_match             (way_match),
    .stash_match           (stash_match)
);
