// the shadow of the result memory is 16,384 leaves wide
// verilator lint_off WIDTHCONCAT
module dmt_lpm_checker
  import dmt_pkg::*;
  import dmt_lpm_pkg::*;
#(
    parameter int unsigned DONE_CYCLES_MAX = 4096
) (
    input logic clk,
    input logic rst_n,

    input logic        upd_lpm_start,
    input logic        lpm_upd_done,
    input status_e     lpm_upd_status,
    input logic        lpm_upd_log_append,
    // only the kind of a record is checked here
    // verilator lint_off UNUSEDSIGNAL
    input log_record_t lpm_upd_log_record,
    // verilator lint_on UNUSEDSIGNAL
    input logic        upd_lpm_walk_valid,
    input logic        lpm_upd_walk_ready,
    input logic        bundle_lpm_flip,
    input logic        bundle_lpm_discard,

    input logic            [LPM_LEVELS-1:0] upd_lpm_node_req_valid,
    input logic            [LPM_LEVELS-1:0] lpm_upd_node_req_ready,
    input lpm_node_req_t   [LPM_LEVELS-1:0] upd_lpm_node_req,
    input logic            [LPM_LEVELS-1:0] lpm_upd_node_rsp_valid,
    input logic                             upd_lpm_result_req_valid,
    input logic                             lpm_upd_result_req_ready,
    // verilator lint_off UNUSEDSIGNAL
    input lpm_result_req_t                  upd_lpm_result_req,
    // verilator lint_on UNUSEDSIGNAL
    input logic                             lpm_upd_result_rsp_valid,
    input logic                             upd_lpm_root_write,

    input logic [      LPM_LEVELS-1:0][LPM_FREE_COUNT_W-1:0] lpm_upd_free_nodes,
    input logic [LPM_FREE_COUNT_W-1:0]                       lpm_upd_free_results,

    // allocator events inside the update unit
    input logic                [LPM_LEVELS:0] alloc_request,
    input logic                [LPM_LEVELS:0] alloc_ready,
    input logic                [LPM_LEVELS:0] alloc_done,
    input logic                [LPM_LEVELS:0] alloc_ok,
    input lpm_result_address_t [LPM_LEVELS:0] alloc_base,
    input lpm_order_t          [LPM_LEVELS:0] alloc_order,
    input logic                [LPM_LEVELS:0] alloc_free_ready,
    input logic                [LPM_LEVELS:0] alloc_free,
    input lpm_result_address_t [LPM_LEVELS:0] alloc_free_base,
    input lpm_order_t          [LPM_LEVELS:0] alloc_free_order,

    // blocks an operation keeps for its arrays, and their private marks
    input logic                               space_start,
    input logic                               space_keep,
    input logic                [LPM_LEVELS:0] job_q,
    input logic                [LPM_LEVELS:0] allocate_q,
    input logic                [LPM_LEVELS:0] retire_q,
    input lpm_result_address_t [LPM_LEVELS:0] space_base,
    input lpm_order_t          [LPM_LEVELS:0] space_block_order,
    input logic                [LPM_LEVELS:0] space_trimmed,
    input logic                [LPM_LEVELS:0] space_private,
    input lpm_result_address_t [LPM_LEVELS:0] query_base,
    input logic                               walk_end,
    input logic                [LPM_LEVELS:0] space_releasing
);

  localparam int unsigned MEMORIES = LPM_LEVELS + 1;
  localparam int unsigned RESULT_MEMORY = LPM_LEVELS;

  function automatic int unsigned memory_leaves(int unsigned memory);
    if (memory == RESULT_MEMORY) begin
      return LPM_RESULTS;
    end
    return (memory == 0) ? LPM_LEVEL0_NODES : LPM_LEVEL_NODES;
  endfunction

  // shadow of every allocator: free leaves, and leaves of the arrays the open
  // bundle placed. A free reaches the count a cycle after the shadow.
  logic                [LPM_RESULTS-1:0] shadow_free       [MEMORIES];
  logic                [LPM_RESULTS-1:0] shadow_private    [MEMORIES];
  int unsigned                           shadow_count      [MEMORIES];
  int unsigned                           freed_size_q      [MEMORIES];

  logic                [   MEMORIES-1:0] allocate_event;
  logic                [   MEMORIES-1:0] keep_event;
  logic                [   MEMORIES-1:0] private_match;
  int unsigned                           keep_size         [MEMORIES];
  logic                [   MEMORIES-1:0] allocate_clean;
  logic                [   MEMORIES-1:0] allocate_in_range;
  logic                [   MEMORIES-1:0] free_clean;
  logic                [   MEMORIES-1:0] free_in_range;
  logic                [   MEMORIES-1:0] write_event;
  lpm_result_address_t [   MEMORIES-1:0] write_address;
  logic                [   MEMORIES-1:0] write_private;
  logic                [   MEMORIES-1:0] read_event;
  logic                [   MEMORIES-1:0] response;
  logic                [   MEMORIES-1:0] count_match;
  logic                                  busy_q;
  int unsigned                           busy_cycles_q;

  assign allocate_event = alloc_done & alloc_ok;
  assign keep_event = space_keep ? allocate_q : '0;

  always_comb begin
    for (int m = 0; m < MEMORIES; m++) begin
      keep_size[m] = 1 << (space_block_order[m] - lpm_order_t'(space_trimmed[m]));
      private_match[m] = space_private[m] == shadow_private[m][query_base[m]];
    end
  end

  always_comb begin
    for (int m = 0; m < MEMORIES; m++) begin
      int unsigned size;
      allocate_clean[m] = 1'b1;
      size = 1 << alloc_order[m];
      allocate_in_range[m] = int'(alloc_base[m]) + size <= memory_leaves(m) &&
          (int'(alloc_base[m]) % size) == 0;
      for (int i = 0; i < 512; i++) begin
        if (i < size && int'(alloc_base[m]) + i < LPM_RESULTS) begin
          allocate_clean[m] &= shadow_free[m][int'(alloc_base[m])+i];
        end
      end
      free_clean[m] = 1'b1;
      size = 1 << alloc_free_order[m];
      free_in_range[m] = int'(alloc_free_base[m]) + size <= memory_leaves(m) &&
          (int'(alloc_free_base[m]) % size) == 0;
      for (int i = 0; i < 512; i++) begin
        if (i < size && int'(alloc_free_base[m]) + i < LPM_RESULTS) begin
          free_clean[m] &= !shadow_free[m][int'(alloc_free_base[m])+i];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int m = 0; m < MEMORIES; m++) begin
        shadow_free[m]    <= '1;
        shadow_private[m] <= '0;
        shadow_count[m]   <= memory_leaves(m);
        freed_size_q[m]   <= 0;
      end
    end else begin
      for (int m = 0; m < MEMORIES; m++) begin
        int unsigned count;
        count = shadow_count[m];
        if (walk_end) begin
          shadow_private[m] <= '0;
        end else if (keep_event[m]) begin
          for (int i = 0; i < keep_size[m]; i++) begin
            shadow_private[m][int'(space_base[m])+i] <= 1'b1;
          end
        end
        if (allocate_event[m]) begin
          for (int i = 0; i < (1 << alloc_order[m]); i++) begin
            shadow_free[m][int'(alloc_base[m])+i] <= 1'b0;
          end
          count = count - (1 << alloc_order[m]);
        end
        if (alloc_free[m]) begin
          for (int i = 0; i < (1 << alloc_free_order[m]); i++) begin
            shadow_free[m][int'(alloc_free_base[m])+i] <= 1'b1;
          end
          count = count + (1 << alloc_free_order[m]);
        end
        shadow_count[m] <= count;
        freed_size_q[m] <= alloc_free[m] ? 1 << alloc_free_order[m] : 0;
      end
    end
  end

  // memory writes and reads of the update unit
  always_comb begin
    for (int m = 0; m < MEMORIES; m++) begin
      if (m == RESULT_MEMORY) begin
        write_event[m] = upd_lpm_result_req_valid && lpm_upd_result_req_ready &&
            upd_lpm_result_req.write;
        read_event[m] = upd_lpm_result_req_valid && lpm_upd_result_req_ready &&
            !upd_lpm_result_req.write;
        write_address[m] = upd_lpm_result_req.address;
        response[m] = lpm_upd_result_rsp_valid;
        count_match[m] = int'(lpm_upd_free_results) == shadow_count[m] - freed_size_q[m] -
            (allocate_event[m] ? 1 << alloc_order[m] : 0);
      end else begin
        write_event[m] = upd_lpm_node_req_valid[m] && lpm_upd_node_req_ready[m] &&
            upd_lpm_node_req[m].write;
        read_event[m] = upd_lpm_node_req_valid[m] && lpm_upd_node_req_ready[m] &&
            !upd_lpm_node_req[m].write;
        write_address[m] = LPM_RESULT_ADDRESS_W'(upd_lpm_node_req[m].address);
        response[m] = lpm_upd_node_rsp_valid[m];
        count_match[m] = int'(lpm_upd_free_nodes[m]) == shadow_count[m] - freed_size_q[m] -
            (allocate_event[m] ? 1 << alloc_order[m] : 0);
      end
      write_private[m] = shadow_private[m][write_address[m]];
    end
  end

  default clocking @(posedge clk);
  endclocking

  // assertions sample the asynchronous reset, which the design only uses as a reset
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  a_outputs_known :
  assert property (!$isunknown(
      {
        lpm_upd_done,
        lpm_upd_walk_ready,
        upd_lpm_node_req_valid,
        upd_lpm_result_req_valid,
        upd_lpm_root_write
      }
  ));

  // one operation at a time, and every operation ends
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q        <= 1'b0;
      busy_cycles_q <= 0;
    end else begin
      if (upd_lpm_start) begin
        busy_q        <= 1'b1;
        busy_cycles_q <= 0;
      end else if (lpm_upd_done) begin
        busy_q <= 1'b0;
      end else if (busy_q) begin
        busy_cycles_q <= busy_cycles_q + 1;
      end
    end
  end

  a_start_when_idle :
  assert property (upd_lpm_start |-> !busy_q);

  a_done_when_busy :
  assert property (lpm_upd_done |-> busy_q);

  a_done_in_time :
  assert property (busy_q |-> busy_cycles_q < DONE_CYCLES_MAX);

  a_append_only_ok :
  assert property (
      lpm_upd_log_append |-> lpm_upd_done && lpm_upd_status == STATUS_OK &&
      lpm_upd_log_record.kind == RECORD_ROUTE);

  a_ok_appends :
  assert property (lpm_upd_done && lpm_upd_status == STATUS_OK |-> lpm_upd_log_append);

  a_walk_not_during_operation :
  assert property (busy_q |-> !lpm_upd_walk_ready);

  a_walk_alone :
  assert property (upd_lpm_walk_valid |-> !busy_q);

  a_root_write_in_operation :
  assert property (upd_lpm_root_write |-> busy_q);

  a_flip_or_discard :
  assert property (!(bundle_lpm_flip && bundle_lpm_discard));

  a_bundle_end_idle :
  assert property (bundle_lpm_flip || bundle_lpm_discard |-> !busy_q);

  // a second end of walk would restart the release and free a block twice
  a_release_not_restarted :
  assert property (walk_end |-> !$past(|space_releasing));

  a_release_outside_operation :
  assert property (upd_lpm_start || busy_q |-> !(|space_releasing));

  for (genvar m = 0; m < MEMORIES; m++) begin : g_memory
    // a block reachable from an active root was allocated before the bundle
    // opened, so every write must land in a block the open bundle allocated
    a_write_private :
    assert property (write_event[m] |-> write_private[m]);

    a_write_in_operation :
    assert property (write_event[m] |-> busy_q);

    a_allocate_free_block :
    assert property (allocate_event[m] |-> allocate_clean[m] && allocate_in_range[m]);

    a_free_once :
    assert property (alloc_free[m] |-> free_clean[m] && free_in_range[m]);

    a_request_ready :
    assert property (alloc_request[m] |-> alloc_ready[m]);

    a_free_ready :
    assert property (alloc_free[m] |-> alloc_free_ready[m]);

    a_free_not_in_allocation :
    assert property (alloc_request[m] |-> !alloc_free[m]);

    a_allocation_in_time :
    assert property (alloc_request[m] |-> ##[1:LPM_ALLOC_CYCLES] alloc_done[m]);

    a_keep_allocated :
    assert property (keep_event[m] |-> !shadow_free[m][space_base[m]]);

    // an array is edited in place exactly when this bundle placed it
    a_private_mark :
    assert property (space_start && (retire_q[m] || (job_q[m] && !allocate_q[m])) |->
        private_match[m]);

    a_edit_private :
    assert property (space_start && job_q[m] && !allocate_q[m] |-> space_private[m]);

    a_free_count :
    assert property (count_match[m]);

    a_read_latency :
    assert property (read_event[m] |-> ##MAINT_READ_CYCLES response[m]);

    a_response_requested :
    assert property (response[m] |-> $past(read_event[m], MAINT_READ_CYCLES));

    c_allocate :
    cover property (allocate_event[m]);

    c_free :
    cover property (alloc_free[m]);
  end

  c_no_resources :
  cover property (lpm_upd_done && lpm_upd_status == STATUS_NO_RESOURCES);

endmodule
// verilator lint_on WIDTHCONCAT

bind dmt_lpm_update dmt_lpm_checker u_dmt_lpm_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .upd_lpm_start           (upd_lpm_start),
    .lpm_upd_done            (lpm_upd_done),
    .lpm_upd_status          (lpm_upd_status),
    .lpm_upd_log_append      (lpm_upd_log_append),
    .lpm_upd_log_record      (lpm_upd_log_record),
    .upd_lpm_walk_valid      (upd_lpm_walk_valid),
    .lpm_upd_walk_ready      (lpm_upd_walk_ready),
    .bundle_lpm_flip         (bundle_lpm_flip),
    .bundle_lpm_discard      (bundle_lpm_discard),
    .upd_lpm_node_req_valid  (upd_lpm_node_req_valid),
    .lpm_upd_node_req_ready  (lpm_upd_node_req_ready),
    .upd_lpm_node_req        (upd_lpm_node_req),
    .lpm_upd_node_rsp_valid  (lpm_upd_node_rsp_valid),
    .upd_lpm_result_req_valid(upd_lpm_result_req_valid),
    .lpm_upd_result_req_ready(lpm_upd_result_req_ready),
    .upd_lpm_result_req      (upd_lpm_result_req),
    .lpm_upd_result_rsp_valid(lpm_upd_result_rsp_valid),
    .upd_lpm_root_write      (upd_lpm_root_write),
    .lpm_upd_free_nodes      (lpm_upd_free_nodes),
    .lpm_upd_free_results    (lpm_upd_free_results),
    .alloc_request           (alloc_request),
    .alloc_ready             (alloc_ready),
    .alloc_done              (alloc_done),
    .alloc_ok                (alloc_ok),
    .alloc_base              (alloc_base),
    .alloc_order             (alloc_order),
    .alloc_free_ready        (alloc_free_ready),
    .alloc_free              (alloc_free),
    .alloc_free_base         (alloc_free_base),
    .alloc_free_order        (alloc_free_order),
    .space_start             (space_start),
    .space_keep              (space_keep),
    .job_q                   (job_q),
    .allocate_q              (allocate_q),
    .retire_q                (retire_q),
    .space_base              (space_base),
    .space_block_order       (space_block_order),
    .space_trimmed           (space_trimmed),
    .space_private           (space_private),
    .query_base              (query_base),
    .walk_end                (walk_end),
    .space_releasing         (space_releasing)
);
