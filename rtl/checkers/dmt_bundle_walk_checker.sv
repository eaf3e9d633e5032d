module dmt_bundle_walk_checker
  import dmt_pkg::*;
#(
    parameter int unsigned SKID_DEPTH = 4,
    parameter int unsigned OUTSTANDING_W = 3
) (
    input logic clk,
    input logic rst_n,

    input logic                          ctrl_walk_start,
    input logic        [LOG_COUNT_W-1:0] ctrl_walk_count,
    input logic                          busy,
    input logic                          done,
    input logic                          issue,
    input logic                          issue_pending,
    input logic        [LOG_INDEX_W-1:0] issue_index,
    input logic                          read_valid,
    input logic                          record_valid,
    input logic                          push,
    input logic                          drop,
    input walk_write_t                   record_write,

    input logic [OUTSTANDING_W-1:0] outstanding,
    input logic [OUTSTANDING_W-1:0] held,
    input logic [   SKID_DEPTH-1:0] head,
    input logic [   SKID_DEPTH-1:0] tail,

    input logic        walk_upd_valid,
    input logic        upd_walk_ready,
    input logic        upd_walk_held,
    input walk_write_t walk_upd_write,
    input logic        walk_upd_rollback
);

  localparam int unsigned SLOT_W = $clog2(SKID_DEPTH);

  logic        [OUTSTANDING_W-1:0] occupied;
  logic                            pop;
  logic        [  LOG_COUNT_W-1:0] walk_count_q;

  // read index beside the read latency
  logic        [  LOG_INDEX_W-1:0] read_index_q;
  logic        [  LOG_INDEX_W-1:0] record_index_q;
  logic        [  LOG_COUNT_W-1:0] taken_q;

  // shadow queue of the writes, in push order
  walk_write_t [   SKID_DEPTH-1:0] shadow_write_q;
  logic        [  LOG_INDEX_W-1:0] shadow_index   [SKID_DEPTH];
  logic        [       SLOT_W-1:0] shadow_first_q;
  logic        [       SLOT_W-1:0] shadow_last_q;
  logic        [OUTSTANDING_W-1:0] shadow_count_q;
  logic        [  LOG_COUNT_W-1:0] pushed_q;
  logic        [  LOG_COUNT_W-1:0] popped_q;
  logic                            popped_any_q;
  logic        [  LOG_INDEX_W-1:0] popped_index_q;

  assign pop = walk_upd_valid && upd_walk_ready;

  always_comb begin
    occupied = OUTSTANDING_W'(read_valid) + OUTSTANDING_W'(record_valid) + held;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_count_q <= '0;
    end else if (ctrl_walk_start) begin
      walk_count_q <= ctrl_walk_count;
    end
  end

  always_ff @(posedge clk) begin
    read_index_q   <= issue_index;
    record_index_q <= read_index_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q <= '0;
    end else if (ctrl_walk_start) begin
      taken_q <= '0;
    end else if (push || drop) begin
      taken_q <= taken_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_first_q <= '0;
      shadow_last_q  <= '0;
      shadow_count_q <= '0;
      pushed_q       <= '0;
      popped_q       <= '0;
      popped_any_q   <= 1'b0;
      popped_index_q <= '0;
    end else begin
      if (ctrl_walk_start) begin
        pushed_q     <= '0;
        popped_q     <= '0;
        popped_any_q <= 1'b0;
      end else begin
        pushed_q <= pushed_q + LOG_COUNT_W'(push);
        popped_q <= popped_q + LOG_COUNT_W'(pop);
      end
      if (push) begin
        shadow_last_q <= SLOT_W'((32'(shadow_last_q) + 1) % SKID_DEPTH);
      end
      if (pop) begin
        shadow_first_q <= SLOT_W'((32'(shadow_first_q) + 1) % SKID_DEPTH);
        popped_any_q   <= 1'b1;
        popped_index_q <= shadow_index[shadow_first_q];
      end
      shadow_count_q <= shadow_count_q + OUTSTANDING_W'(push) - OUTSTANDING_W'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      shadow_write_q[shadow_last_q] <= record_write;
      shadow_index[shadow_last_q]   <= record_index_q;
    end
  end

  default clocking @(posedge clk);
  endclocking

  // assertions sample the asynchronous reset, which the design only uses as a reset
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  a_start_idle :
  assert property (ctrl_walk_start |-> !busy);

  a_read_busy :
  assert property (issue |-> busy && issue_pending);

  a_idle_empty :
  assert property (!busy |-> !issue_pending && !read_valid && !record_valid && held == '0);

  a_done_single :
  assert property (done |=> !busy);

  // records leave the log in index order, each once
  a_record_in_order :
  assert property (push || drop |-> LOG_COUNT_W'(record_index_q) == taken_q);

  a_done_every_record :
  assert property (done |-> taken_q == walk_count_q && pushed_q == popped_q);

  // engine skid
  a_done_not_held :
  assert property (done |-> !upd_walk_held);

  a_held_in_walk :
  assert property (upd_walk_held |-> busy);

  // skid ring
  a_outstanding_range :
  assert property (outstanding <= OUTSTANDING_W'(SKID_DEPTH));

  a_outstanding_count :
  assert property (outstanding == occupied);

  a_head_one_hot :
  assert property ($onehot(head));

  a_tail_one_hot :
  assert property ($onehot(tail));

  a_tail_after_head :
  assert property (tail == SKID_DEPTH'((({head, head} << held) >> SKID_DEPTH)));

  a_push_free_entry :
  assert property (push |-> held < OUTSTANDING_W'(SKID_DEPTH));

  a_held_shadow :
  assert property (held == shadow_count_q);

  // update engine port
  a_valid_while_held :
  assert property (walk_upd_valid == (shadow_count_q != '0));

  a_write_held :
  assert property (walk_upd_valid && !upd_walk_ready |=> walk_upd_valid && $stable(
      walk_upd_write
  ) && $stable(
      walk_upd_rollback
  ));

  // case equality, because route entries carry unknown key bits from the log
  a_write_order :
  assert property (walk_upd_valid |-> walk_upd_write === shadow_write_q[shadow_first_q]);

  a_index_rising :
  assert property (pop && popped_any_q |-> shadow_index[shadow_first_q] > popped_index_q);

endmodule

bind dmt_bundle_walk dmt_bundle_walk_checker #(
    .SKID_DEPTH   (SKID_DEPTH),
    .OUTSTANDING_W(OUTSTANDING_W)
) u_dmt_bundle_walk_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .ctrl_walk_start  (ctrl_walk_start),
    .ctrl_walk_count  (ctrl_walk_count),
    .busy             (busy_q),
    .done             (walk_ctrl_done),
    .issue            (issue),
    .issue_pending    (issue_q),
    .issue_index      (index_q),
    .read_valid       (read_valid_q),
    .record_valid     (record_valid_q),
    .push             (push),
    .drop             (drop),
    .record_write     (record_write),
    .outstanding      (outstanding_q),
    .held             (held_q),
    .head             (head_q),
    .tail             (tail_q),
    .walk_upd_valid   (walk_upd_valid),
    .upd_walk_ready   (upd_walk_ready),
    .upd_walk_held    (upd_walk_held),
    .walk_upd_write   (walk_upd_write),
    .walk_upd_rollback(walk_upd_rollback)
);
