module dmt_bundle_ctrl
  import dmt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic cmdrx_bundle_commit_accept,

    // update engine
    input  logic                              upd_bundle_req_valid,
    output logic                              bundle_upd_req_ready,
    input  bundle_request_e                   upd_bundle_req,
    output logic                              bundle_upd_req_done,
    output bundle_state_e                     bundle_upd_state,
    output logic                              bundle_upd_committed,
    output generation_t                       bundle_upd_generation,
    output logic            [LOG_COUNT_W-1:0] bundle_upd_log_count,
    input  logic                              upd_bundle_log_append,
    input  log_record_t                       upd_bundle_log_record,
    input  logic                              upd_bundle_cancel,
    input  logic            [LOG_INDEX_W-1:0] upd_bundle_cancel_index,
    input  logic                              upd_bundle_policy_write,
    input  table_id_t                         upd_bundle_policy_table,
    input  miss_policy_t                      upd_bundle_policy,
    output logic                              bundle_upd_walk_valid,
    input  logic                              upd_bundle_walk_ready,
    input  logic                              upd_bundle_walk_held,
    output walk_write_t                       bundle_upd_walk_write,
    output logic                              bundle_walk_is_rollback,

    // generation and flag owner
    output generation_t bundle_seq_generation,
    output logic        bundle_flag_parity,

    // miss policies and lpm roots
    output miss_policy_t [TABLE_COUNT-1:0] bundle_seq_policy_active,
    output miss_policy_t [TABLE_COUNT-1:0] bundle_seq_policy_pending,
    output logic         [TABLE_COUNT-1:0] bundle_seq_policy_dirty,
    output logic                           bundle_lpm_flip,
    output logic                           bundle_lpm_discard,

    // status
    output bundle_state_e                   bundle_csr_state,
    output generation_t                     bundle_csr_generation,
    output logic          [LOG_COUNT_W-1:0] bundle_csr_log_count,
    output logic                            bundle_csr_commit,
    output logic                            bundle_csr_abort,
    output logic                            bundle_csr_fail
);

  // The sequencer registers bundle_seq_generation in the cycle a key is at
  // the port, so the flop that changes at the end of cycle t + 3 tags the key
  // of cycle t + 4, with no compensation.
  localparam int unsigned COMMIT_DELAY = 3;
  localparam int unsigned DRAIN_COUNT_W = $clog2(DRAIN_CYCLES);

  function automatic miss_policy_t reset_policy(int unsigned table_index);
    miss_policy_t policy;
    policy.kind       = MISS_GOTO;
    policy.goto_table = (table_index + 1 < TABLE_COUNT) ? TABLE_ID_W'(table_index + 1) : TABLE_END;
    policy.action_ptr = '0;
    return policy;
  endfunction

  bundle_state_e                     state_q;
  bundle_state_e                     state_next;
  generation_t                       generation_q;
  logic                              owner_parity_q;
  logic          [ COMMIT_DELAY-1:0] commit_stage_q;
  logic                              commit_point;
  logic          [DRAIN_COUNT_W-1:0] drain_count_q;
  logic                              drain_end;

  logic                              request_accept;
  logic                              open_blocked;
  logic                              open_accept;
  logic                              fail_accept;
  logic                              abort_open_accept;
  logic                              closing_accept;
  logic                              request_active_q;
  logic                              request_abort_q;
  logic                              request_failed_q;
  logic                              finish_commit;
  logic                              finish_rollback;
  logic                              done_q;
  logic                              committed_q;
  logic                              close_owed_q;
  logic                              close_pending_q;

  logic                              walk_busy;
  logic                              walk_done;
  logic                              walk_start;
  logic                              sweep_end;
  logic                              rollback_end;

  logic                              bundle_open;
  logic                              log_clear;
  logic                              log_append;
  logic                              log_cancel;
  logic          [  LOG_COUNT_W-1:0] log_count;
  logic                              policy_write;

  miss_policy_t  [  TABLE_COUNT-1:0] policy_active_q;
  miss_policy_t  [  TABLE_COUNT-1:0] policy_pending_q;
  logic          [  TABLE_COUNT-1:0] policy_dirty_q;

  logic                              flip_q;
  logic                              discard_q;
  logic                              csr_commit_q;
  logic                              csr_abort_q;
  logic                              csr_fail_q;

  logic                              walk_log_read;
  logic          [  LOG_INDEX_W-1:0] walk_log_index;
  log_record_t                       log_walk_record;
  logic                              log_walk_cancel;

  // requests
  assign open_blocked = upd_bundle_req == BUNDLE_REQ_OPEN && (state_q != BUNDLE_IDLE || walk_busy);
  assign bundle_upd_req_ready = !request_active_q && !open_blocked;
  assign request_accept = upd_bundle_req_valid && bundle_upd_req_ready;

  assign open_accept = request_accept && upd_bundle_req == BUNDLE_REQ_OPEN;
  assign fail_accept = request_accept && upd_bundle_req == BUNDLE_REQ_FAIL &&
      state_q == BUNDLE_OPEN;
  assign abort_open_accept = request_accept && upd_bundle_req == BUNDLE_REQ_ABORT &&
      state_q == BUNDLE_OPEN;
  assign closing_accept = request_accept &&
      (upd_bundle_req == BUNDLE_REQ_CLOSE || upd_bundle_req == BUNDLE_REQ_ABORT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_active_q <= 1'b0;
    end else if (closing_accept) begin
      request_active_q <= 1'b1;
    end else if (finish_commit || finish_rollback) begin
      request_active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_abort_q  <= 1'b0;
      request_failed_q <= 1'b0;
    end else if (closing_accept) begin
      request_abort_q  <= upd_bundle_req == BUNDLE_REQ_ABORT;
      request_failed_q <= state_q == BUNDLE_FAILED;
    end
  end

  // A commit closes once the generation has moved, even when its request
  // arrives after the commit point. Every other closing request waits for
  // the rollback, which may have ended before the request.
  assign finish_commit = request_active_q && !request_abort_q && !request_failed_q &&
      (close_owed_q || commit_point);
  assign finish_rollback = request_active_q && (request_abort_q || request_failed_q) &&
      (rollback_end || !walk_busy);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_owed_q <= 1'b0;
    end else if (commit_point || finish_commit) begin
      close_owed_q <= commit_point && !finish_commit;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 1'b0;
    end else begin
      done_q <= open_accept || fail_accept || finish_commit || finish_rollback;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      committed_q <= 1'b0;
    end else if (finish_commit || (finish_rollback && !request_abort_q)) begin
      committed_q <= finish_commit;
    end
  end

  // The update engine dispatches a commit a few cycles after its acceptance,
  // when the state may already be DRAIN, so it is shown OPEN until the CLOSE
  // request is taken.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_pending_q <= 1'b0;
    end else if (cmdrx_bundle_commit_accept && state_q == BUNDLE_OPEN) begin
      close_pending_q <= 1'b1;
    end else if (closing_accept) begin
      close_pending_q <= 1'b0;
    end
  end

  // commit point and drain
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_stage_q <= '0;
    end else begin
      commit_stage_q <= {
        commit_stage_q[COMMIT_DELAY-2:0], cmdrx_bundle_commit_accept && state_q == BUNDLE_OPEN
      };
    end
  end

  assign commit_point = commit_stage_q[COMMIT_DELAY-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_count_q <= '0;
    end else if (commit_point) begin
      drain_count_q <= DRAIN_COUNT_W'(DRAIN_CYCLES - 1);
    end else if (state_q == BUNDLE_DRAIN && drain_count_q != '0) begin
      drain_count_q <= drain_count_q - 1'b1;
    end
  end

  assign drain_end = state_q == BUNDLE_DRAIN && drain_count_q == '0;

  // generation and flag owner
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      generation_q <= '0;
    end else if (commit_point) begin
      generation_q <= generation_q + 1'b1;
    end
  end

  // only the parity of the flag owner G + 1 is kept
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_parity_q <= 1'b0;
    end else if (open_accept) begin
      owner_parity_q <= !generation_q[0];
    end
  end

  // bundle state
  assign sweep_end    = walk_done && state_q == BUNDLE_SWEEP;
  assign rollback_end = walk_done && state_q != BUNDLE_SWEEP;

  always_comb begin
    state_next = state_q;
    case (state_q)
      BUNDLE_IDLE: begin
        if (open_accept) begin
          state_next = BUNDLE_OPEN;
        end
      end
      BUNDLE_OPEN: begin
        if (commit_point) begin
          state_next = BUNDLE_DRAIN;
        end else if (fail_accept) begin
          state_next = BUNDLE_FAILED;
        end else if (abort_open_accept) begin
          state_next = BUNDLE_ROLLBACK;
        end
      end
      BUNDLE_FAILED: begin
        if (finish_rollback) begin
          state_next = BUNDLE_IDLE;
        end
      end
      BUNDLE_ROLLBACK: begin
        if (finish_rollback) begin
          state_next = BUNDLE_IDLE;
        end
      end
      BUNDLE_DRAIN: begin
        if (drain_end) begin
          state_next = BUNDLE_SWEEP;
        end
      end
      BUNDLE_SWEEP: begin
        if (sweep_end) begin
          state_next = BUNDLE_IDLE;
        end
      end
      default: begin
        state_next = BUNDLE_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= BUNDLE_IDLE;
    end else if (state_next != state_q) begin
      state_q <= state_next;
    end
  end

  // log
  assign bundle_open = state_q == BUNDLE_OPEN;
  assign log_clear   = open_accept || sweep_end || finish_rollback;
  assign log_append  = upd_bundle_log_append && bundle_open;
  assign log_cancel  = upd_bundle_cancel && bundle_open;

  dmt_bundle_log u_log (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ctrl_log_clear       (log_clear),
      .ctrl_log_append      (log_append),
      .ctrl_log_record      (upd_bundle_log_record),
      .ctrl_log_cancel      (log_cancel),
      .ctrl_log_cancel_index(upd_bundle_cancel_index),
      .log_ctrl_count       (log_count),
      .walk_log_read        (walk_log_read),
      .walk_log_index       (walk_log_index),
      .log_walk_record      (log_walk_record),
      .log_walk_cancel      (log_walk_cancel)
  );

  // sweep and rollback
  assign walk_start = fail_accept || abort_open_accept || drain_end;

  dmt_bundle_walk u_walk (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctrl_walk_start   (walk_start),
      .ctrl_walk_rollback(!drain_end),
      .ctrl_walk_count   (log_count),
      .walk_ctrl_busy    (walk_busy),
      .walk_ctrl_done    (walk_done),
      .walk_log_read     (walk_log_read),
      .walk_log_index    (walk_log_index),
      .log_walk_record   (log_walk_record),
      .log_walk_cancel   (log_walk_cancel),
      .walk_upd_valid    (bundle_upd_walk_valid),
      .upd_walk_ready    (upd_bundle_walk_ready),
      .upd_walk_held     (upd_bundle_walk_held),
      .walk_upd_write    (bundle_upd_walk_write),
      .walk_upd_rollback (bundle_walk_is_rollback)
  );

  // miss policies: a sweep takes the dirty pending values, a rollback
  // restores them from the active ones
  assign policy_write = upd_bundle_policy_write && bundle_open;

  for (genvar t = 0; t < TABLE_COUNT; t++) begin : g_policy
    logic table_write;

    assign table_write = policy_write && upd_bundle_policy_table == TABLE_ID_W'(t);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        policy_active_q[t] <= reset_policy(t);
      end else if (sweep_end && policy_dirty_q[t]) begin
        policy_active_q[t] <= policy_pending_q[t];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        policy_pending_q[t] <= reset_policy(t);
      end else if (table_write) begin
        policy_pending_q[t] <= upd_bundle_policy;
      end else if (rollback_end && policy_dirty_q[t]) begin
        policy_pending_q[t] <= policy_active_q[t];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        policy_dirty_q[t] <= 1'b0;
      end else if (table_write || walk_done) begin
        policy_dirty_q[t] <= table_write;
      end
    end
  end

  // event pulses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flip_q       <= 1'b0;
      discard_q    <= 1'b0;
      csr_commit_q <= 1'b0;
      csr_abort_q  <= 1'b0;
      csr_fail_q   <= 1'b0;
    end else begin
      flip_q       <= sweep_end;
      discard_q    <= rollback_end;
      csr_commit_q <= commit_point;
      csr_abort_q  <= finish_rollback && request_abort_q;
      csr_fail_q   <= fail_accept;
    end
  end

  // outputs
  assign bundle_upd_req_done       = done_q;
  assign bundle_upd_state          = close_pending_q ? BUNDLE_OPEN : state_q;
  assign bundle_upd_committed      = committed_q;
  assign bundle_upd_generation     = generation_q;
  assign bundle_upd_log_count      = log_count;

  assign bundle_seq_generation     = generation_q;
  assign bundle_flag_parity        = owner_parity_q;

  assign bundle_seq_policy_active  = policy_active_q;
  assign bundle_seq_policy_pending = policy_pending_q;
  assign bundle_seq_policy_dirty   = policy_dirty_q;
  assign bundle_lpm_flip           = flip_q;
  assign bundle_lpm_discard        = discard_q;

  assign bundle_csr_state          = state_q;
  assign bundle_csr_generation     = generation_q;
  assign bundle_csr_log_count      = log_count;
  assign bundle_csr_commit         = csr_commit_q;
  assign bundle_csr_abort          = csr_abort_q;
  assign bundle_csr_fail           = csr_fail_q;

endmodule
