module dmt_bundle_checker
  import dmt_pkg::*;
#(
    parameter int unsigned SWEEP_BOUND_BASE = 150,
    parameter int unsigned ROLLBACK_BOUND_BASE = 64,
    parameter int unsigned WALK_LATENCY = 9
) (
    input logic clk,
    input logic rst_n,

    input logic cmdrx_bundle_commit_accept,

    input logic                              upd_bundle_req_valid,
    input logic                              bundle_upd_req_ready,
    input bundle_request_e                   upd_bundle_req,
    input logic                              bundle_upd_req_done,
    input logic                              upd_bundle_log_append,
    input logic                              upd_bundle_cancel,
    input logic            [LOG_INDEX_W-1:0] upd_bundle_cancel_index,
    input logic                              upd_bundle_policy_write,
    input table_id_t                         upd_bundle_policy_table,
    input logic                              bundle_upd_walk_valid,
    input logic                              upd_bundle_walk_ready,
    input logic                              upd_bundle_walk_held,
    input walk_write_t                       bundle_upd_walk_write,
    input logic                              bundle_walk_is_rollback,

    input bundle_state_e                   state,
    input generation_t                     generation,
    input logic                            owner_parity,
    input logic          [LOG_COUNT_W-1:0] log_count,
    input logic          [            2:0] commit_stage,
    input logic                            commit_point,

    input logic walk_start,
    input logic walk_busy,
    input logic walk_done,
    input logic walk_drained,
    input logic walk_log_read,
    input logic log_append,

    input miss_policy_t [TABLE_COUNT-1:0] policy_active,
    input miss_policy_t [TABLE_COUNT-1:0] policy_pending,
    input logic         [TABLE_COUNT-1:0] policy_dirty,
    input logic                           bundle_lpm_flip,
    input logic                           bundle_lpm_discard,
    input logic                           bundle_csr_commit,
    input logic                           bundle_csr_abort,
    input logic                           bundle_csr_fail
);

  localparam int unsigned COMMIT_LAG = 4;
  localparam int unsigned CYCLE_W = 16;

  typedef logic [CYCLE_W-1:0] cycles_t;

  logic                         request_accept;
  logic                         open_accept;
  logic                         commit_in_open;
  logic                         request_pending_q;
  logic          [COMMIT_LAG:1] commit_history_q;
  generation_t                  generation_previous_q;
  generation_t                  owner_q;
  logic                         owner_parity_previous_q;
  logic                         open_accept_previous_q;
  bundle_state_e                state_previous_q;
  logic                         append_previous_q;
  logic                         sweep_end;
  logic                         rollback_end;

  logic                         walk_sweep_q;
  cycles_t                      walk_records_q;
  cycles_t                      walk_cycles_q;
  cycles_t                      walk_stalls_q;
  cycles_t                      walk_elapsed_q;
  cycles_t                      sweep_elapsed_q;
  logic                         stall_previous_q;
  logic                         long_stall_q;
  logic                         walk_stall;
  logic                         port_stall;
  logic                         skid_wait;
  logic                         skid_wait_previous_q;

  function automatic logic transition_legal(bundle_state_e from, bundle_state_e to);
    case (from)
      BUNDLE_IDLE:     return to == BUNDLE_OPEN;
      BUNDLE_OPEN:     return to inside {BUNDLE_FAILED, BUNDLE_ROLLBACK, BUNDLE_DRAIN};
      BUNDLE_FAILED:   return to == BUNDLE_IDLE;
      BUNDLE_ROLLBACK: return to == BUNDLE_IDLE;
      BUNDLE_DRAIN:    return to == BUNDLE_SWEEP;
      BUNDLE_SWEEP:    return to == BUNDLE_IDLE;
      default:         return 1'b0;
    endcase
  endfunction

  assign request_accept = upd_bundle_req_valid && bundle_upd_req_ready;
  assign open_accept = request_accept && upd_bundle_req == BUNDLE_REQ_OPEN;
  assign commit_in_open = cmdrx_bundle_commit_accept && state == BUNDLE_OPEN;
  assign sweep_end = walk_done && state == BUNDLE_SWEEP;
  assign rollback_end = walk_done && state != BUNDLE_SWEEP;
  // Once the walk has handed on every write, it waits only for the engine's
  // skid. The first such cycle is the skid's own latency, and every later one
  // is a stall of the unit.
  assign skid_wait = walk_busy && walk_drained && upd_bundle_walk_held;
  assign port_stall = bundle_upd_walk_valid && !upd_bundle_walk_ready;
  assign walk_stall = port_stall || (skid_wait && skid_wait_previous_q);

  // history
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_pending_q       <= 1'b0;
      commit_history_q        <= '0;
      generation_previous_q   <= '0;
      owner_q                 <= '0;
      owner_parity_previous_q <= 1'b0;
      open_accept_previous_q  <= 1'b0;
      state_previous_q        <= BUNDLE_IDLE;
      append_previous_q       <= 1'b0;
    end else begin
      if (request_accept || bundle_upd_req_done) begin
        request_pending_q <= request_accept;
      end
      commit_history_q        <= {commit_history_q[COMMIT_LAG-1:1], commit_in_open};
      generation_previous_q   <= generation;
      owner_parity_previous_q <= owner_parity;
      if (open_accept) begin
        owner_q <= generation + 1'b1;
      end
      open_accept_previous_q <= open_accept;
      state_previous_q       <= state;
      append_previous_q      <= log_append;
    end
  end

  // walk length, counted from the first busy cycle to the done cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_sweep_q         <= 1'b0;
      walk_records_q       <= '0;
      walk_cycles_q        <= '0;
      walk_stalls_q        <= '0;
      walk_elapsed_q       <= '0;
      stall_previous_q     <= 1'b0;
      long_stall_q         <= 1'b0;
      skid_wait_previous_q <= 1'b0;
    end else begin
      stall_previous_q <= walk_stall;
      skid_wait_previous_q <= skid_wait;
      if (walk_start) begin
        walk_sweep_q   <= state == BUNDLE_DRAIN;
        walk_records_q <= CYCLE_W'(log_count);
        walk_cycles_q  <= '0;
        walk_stalls_q  <= '0;
        walk_elapsed_q <= '0;
        long_stall_q   <= 1'b0;
      end else if (walk_busy) begin
        walk_cycles_q  <= walk_cycles_q + 1'b1;
        walk_stalls_q  <= walk_stalls_q + CYCLE_W'(walk_stall);
        walk_elapsed_q <= walk_elapsed_q + 1'b1;
        long_stall_q   <= long_stall_q || (walk_stall && stall_previous_q);
      end
    end
  end

  // sweep length from the commit point
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_elapsed_q <= '0;
    end else if (commit_point) begin
      sweep_elapsed_q <= '0;
    end else if (state == BUNDLE_DRAIN || state == BUNDLE_SWEEP) begin
      sweep_elapsed_q <= sweep_elapsed_q + 1'b1;
    end
  end

  default clocking @(posedge clk);
  endclocking

  // assertions sample the asynchronous reset, which the design only uses as a reset
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  // generation and flag owner
  a_generation_step :
  assert property (generation != generation_previous_q |->
                   generation == generation_previous_q + 1'b1);

  a_generation_at_commit :
  assert property ((generation != generation_previous_q) == commit_history_q[COMMIT_LAG]);

  // the flag owner F is rebuilt here from the opens, the design keeps its parity
  a_owner_parity :
  assert property (owner_parity == owner_q[0]);

  a_owner_at_open :
  assert property (owner_parity != owner_parity_previous_q |-> open_accept_previous_q);

  a_two_generations :
  assert property (owner_q == generation || owner_q == generation + 1'b1);

  a_commit_single :
  assert property (commit_in_open |-> commit_stage == '0);

  // bundle state
  a_state_transition :
  assert property (state != state_previous_q |-> transition_legal(state_previous_q, state));

  a_state_known :
  assert property (state inside {BUNDLE_IDLE, BUNDLE_OPEN, BUNDLE_FAILED, BUNDLE_DRAIN,
                                 BUNDLE_SWEEP, BUNDLE_ROLLBACK});

  a_open_when_idle :
  assert property (open_accept |-> state == BUNDLE_IDLE && !walk_busy);

  a_walk_state :
  assert property (walk_busy |-> state inside {BUNDLE_FAILED, BUNDLE_ROLLBACK, BUNDLE_SWEEP});

  a_walk_start_idle :
  assert property (walk_start |-> !walk_busy);

  // requests from the update engine
  a_request_held :
  assert property (upd_bundle_req_valid && !bundle_upd_req_ready |=>
                   upd_bundle_req_valid && $stable(
      upd_bundle_req
  ));

  a_request_single :
  assert property (request_accept |-> !request_pending_q);

  a_done_pending :
  assert property (bundle_upd_req_done |-> request_pending_q);

  a_fail_when_open :
  assert property (request_accept && upd_bundle_req == BUNDLE_REQ_FAIL |-> state == BUNDLE_OPEN);

  a_close_has_commit :
  assert property (request_accept && upd_bundle_req == BUNDLE_REQ_CLOSE && state == BUNDLE_OPEN |->
                   commit_stage != '0);

  // log
  a_log_count_range :
  assert property (log_count <= LOG_COUNT_W'(LOG_DEPTH));

  a_append_open :
  assert property (upd_bundle_log_append |-> state == BUNDLE_OPEN &&
                   log_count < LOG_COUNT_W'(LOG_DEPTH));

  a_cancel_open :
  assert property (upd_bundle_cancel |-> state == BUNDLE_OPEN &&
                   LOG_COUNT_W'(upd_bundle_cancel_index) < log_count);

  a_log_port_single :
  assert property (walk_log_read |-> !log_append && !append_previous_q);

  // miss policies
  a_policy_open :
  assert property (upd_bundle_policy_write |-> state == BUNDLE_OPEN &&
                   upd_bundle_policy_table < TABLE_ID_W'(TABLE_COUNT));

  a_policy_clean_idle :
  assert property (state == BUNDLE_IDLE |-> policy_dirty == '0);

  for (genvar t = 0; t < TABLE_COUNT; t++) begin : g_policy
    a_policy_pending_clean :
    assert property (!policy_dirty[t] |-> policy_pending[t] == policy_active[t]);
  end

  // walk port
  a_walk_no_open :
  assert property (bundle_upd_walk_valid |-> walk_busy && state != BUNDLE_OPEN);

  a_walk_held :
  assert property (port_stall |=> bundle_upd_walk_valid && $stable(
      bundle_upd_walk_write
  ) && $stable(
      bundle_walk_is_rollback
  ));

  a_walk_kind :
  assert property (bundle_upd_walk_valid |-> bundle_upd_walk_write.kind != RECORD_NONE);

  a_walk_direction :
  assert property (bundle_upd_walk_valid |-> bundle_walk_is_rollback == !walk_sweep_q);

  // walk bounds: one record a cycle plus the stalls at the port, and the
  // stated bounds whenever the port never stalls twice in a row
  a_walk_rate :
  assert property (walk_done |->
                   walk_cycles_q <= walk_records_q + walk_stalls_q + CYCLE_W'(WALK_LATENCY));

  // the sweep ends in the first idle cycle, counted from the commit point,
  // and the rollback in the cycle after its done, counted from its request
  a_sweep_bound :
  assert property (sweep_end && !long_stall_q |->
                   sweep_elapsed_q + 1'b1 <= 2 * walk_records_q + CYCLE_W'(SWEEP_BOUND_BASE));

  a_rollback_bound :
  assert property (rollback_end && !long_stall_q |->
                   walk_elapsed_q + CYCLE_W'(2) <=
                   2 * walk_records_q + CYCLE_W'(ROLLBACK_BOUND_BASE));

  // event pulses
  a_flip_pulse :
  assert property (bundle_lpm_flip == $past(sweep_end));

  a_discard_pulse :
  assert property (bundle_lpm_discard == $past(rollback_end));

  a_commit_pulse :
  assert property (bundle_csr_commit == commit_history_q[COMMIT_LAG]);

  a_fail_pulse :
  assert property (bundle_csr_fail |-> state == BUNDLE_FAILED && bundle_upd_req_done);

  a_abort_pulse :
  assert property (bundle_csr_abort |-> state == BUNDLE_IDLE && bundle_upd_req_done);

endmodule

bind dmt_bundle_ctrl dmt_bundle_checker u_dmt_bundle_checker (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .cmdrx_bundle_commit_accept(cmdrx_bundle_commit_accept),
    .upd_bundle_req_valid      (upd_bundle_req_valid),
    .bundle_upd_req_ready      (bundle_upd_req_ready),
    .upd_bundle_req            (upd_bundle_req),
    .bundle_upd_req_done       (bundle_upd_req_done),
    .upd_bundle_log_append     (upd_bundle_log_append),
    .upd_bundle_cancel         (upd_bundle_cancel),
    .upd_bundle_cancel_index   (upd_bundle_cancel_index),
    .upd_bundle_policy_write   (upd_bundle_policy_write),
    .upd_bundle_policy_table   (upd_bundle_policy_table),
    .bundle_upd_walk_valid     (bundle_upd_walk_valid),
    .upd_bundle_walk_ready     (upd_bundle_walk_ready),
    .upd_bundle_walk_held      (upd_bundle_walk_held),
    .bundle_upd_walk_write     (bundle_upd_walk_write),
    .bundle_walk_is_rollback   (bundle_walk_is_rollback),
    .state                     (state_q),
    .generation                (generation_q),
    .owner_parity              (owner_parity_q),
    .log_count                 (log_count),
    .commit_stage              (commit_stage_q),
    .commit_point              (commit_point),
    .walk_start                (walk_start),
    .walk_busy                 (walk_busy),
    .walk_done                 (walk_done),
    .walk_drained              (!u_walk.issue_q && u_walk.outstanding_q == '0),
    .walk_log_read             (walk_log_read),
    .log_append                (log_append),
    .policy_active             (policy_active_q),
    .policy_pending            (policy_pending_q),
    .policy_dirty              (policy_dirty_q),
    .bundle_lpm_flip           (bundle_lpm_flip),
    .bundle_lpm_discard        (bundle_lpm_discard),
    .bundle_csr_commit         (bundle_csr_commit),
    .bundle_csr_abort          (bundle_csr_abort),
    .bundle_csr_fail           (bundle_csr_fail)
);
