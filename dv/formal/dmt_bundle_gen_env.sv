module dmt_bundle_gen_env
  import dmt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // choices of the environment, free in the proof and random in simulation
    input logic                              env_request,
    input bundle_request_e                   env_request_kind,
    input logic                              env_commit,
    input logic                              env_append,
    input record_kind_e                      env_record_kind,
    input logic                              env_record_delete,
    input logic                              env_cancel,
    input logic            [LOG_INDEX_W-1:0] env_cancel_index,
    input logic                              env_policy_write,
    input logic                              env_walk_ready
);

  localparam int unsigned COMMIT_LAG = 4;
  localparam int unsigned SINCE_W = 8;
  localparam logic [SINCE_W-1:0] SINCE_MAX = '1;

  // update engine and controller
  logic                              engine_busy;
  logic                              commit_owed_q;
  bundle_request_e                   request_q;
  logic                              request_issue;
  logic                              request_accept;
  logic                              open_accept;
  logic                              cmdrx_bundle_commit_accept;
  logic                              upd_bundle_req_valid;
  bundle_request_e                   upd_bundle_req;
  logic                              upd_bundle_log_append;
  log_record_t                       upd_bundle_log_record;
  logic                              upd_bundle_cancel;
  logic                              upd_bundle_policy_write;
  logic                              upd_bundle_walk_ready;
  logic                              bundle_upd_req_done;
  bundle_state_e                     bundle_upd_state;
  logic                              bundle_upd_committed;
  generation_t                       bundle_upd_generation;
  logic            [LOG_COUNT_W-1:0] bundle_upd_log_count;
  logic                              bundle_upd_walk_valid;
  walk_write_t                       bundle_upd_walk_write;
  logic                              bundle_walk_is_rollback;
  generation_t                       bundle_seq_generation;
  logic                              bundle_flag_parity;
  miss_policy_t    [TABLE_COUNT-1:0] bundle_seq_policy_active;
  miss_policy_t    [TABLE_COUNT-1:0] bundle_seq_policy_pending;
  logic            [TABLE_COUNT-1:0] bundle_seq_policy_dirty;
  logic                              bundle_lpm_flip;
  logic                              bundle_lpm_discard;
  bundle_state_e                     bundle_csr_state;
  generation_t                       bundle_csr_generation;
  logic            [LOG_COUNT_W-1:0] bundle_csr_log_count;
  logic                              bundle_csr_commit;
  logic                              bundle_csr_abort;
  logic                              bundle_csr_fail;

  // history for the properties
  logic                              commit_in_open;
  logic            [   COMMIT_LAG:1] commit_history_q;
  generation_t                       generation_previous_q;
  logic                              owner_previous_q;
  logic                              open_previous_q;
  logic            [    SINCE_W-1:0] since_commit_q;
  logic            [    SINCE_W-1:0] since_commit;
  logic                              generation_changed;

  always_comb begin
    upd_bundle_log_record = '0;
    upd_bundle_log_record.kind = env_record_kind;
    upd_bundle_log_record.is_delete = env_record_delete;
  end

  assign upd_bundle_walk_ready = env_walk_ready;

  dmt_bundle_driver u_driver (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .env_request               (env_request),
      .env_request_kind          (env_request_kind),
      .env_commit                (env_commit),
      .env_append                (env_append),
      .env_record                (upd_bundle_log_record),
      .env_cancel                (env_cancel),
      .env_cancel_index          (env_cancel_index),
      .env_policy_write          (env_policy_write),
      .env_policy_table          ('0),
      .env_policy                ('0),
      .env_walk_ready            (env_walk_ready),
      .engine_busy               (engine_busy),
      .commit_owed_q             (commit_owed_q),
      .request_q                 (request_q),
      .request_issue             (request_issue),
      .request_accept            (request_accept),
      .open_accept               (open_accept),
      .cmdrx_bundle_commit_accept(cmdrx_bundle_commit_accept),
      .upd_bundle_req_valid      (upd_bundle_req_valid),
      .upd_bundle_req            (upd_bundle_req),
      .upd_bundle_log_append     (upd_bundle_log_append),
      .upd_bundle_cancel         (upd_bundle_cancel),
      .upd_bundle_policy_write   (upd_bundle_policy_write),
      .bundle_upd_req_done       (bundle_upd_req_done),
      .bundle_upd_state          (bundle_upd_state),
      .bundle_upd_committed      (bundle_upd_committed),
      .bundle_upd_generation     (bundle_upd_generation),
      .bundle_upd_log_count      (bundle_upd_log_count),
      .bundle_upd_walk_valid     (bundle_upd_walk_valid),
      .bundle_upd_walk_write     (bundle_upd_walk_write),
      .bundle_walk_is_rollback   (bundle_walk_is_rollback),
      .bundle_seq_generation     (bundle_seq_generation),
      .bundle_flag_parity        (bundle_flag_parity),
      .bundle_seq_policy_active  (bundle_seq_policy_active),
      .bundle_seq_policy_pending (bundle_seq_policy_pending),
      .bundle_seq_policy_dirty   (bundle_seq_policy_dirty),
      .bundle_lpm_flip           (bundle_lpm_flip),
      .bundle_lpm_discard        (bundle_lpm_discard),
      .bundle_csr_state          (bundle_csr_state),
      .bundle_csr_generation     (bundle_csr_generation),
      .bundle_csr_log_count      (bundle_csr_log_count),
      .bundle_csr_commit         (bundle_csr_commit),
      .bundle_csr_abort          (bundle_csr_abort),
      .bundle_csr_fail           (bundle_csr_fail)
  );

  // history
  assign commit_in_open = cmdrx_bundle_commit_accept && bundle_csr_state == BUNDLE_OPEN;
  assign generation_changed = bundle_seq_generation != generation_previous_q;
  assign since_commit = generation_changed ? '0 : since_commit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_history_q      <= '0;
      generation_previous_q <= '0;
      owner_previous_q      <= 1'b0;
      open_previous_q       <= 1'b0;
      since_commit_q        <= SINCE_MAX;
    end else begin
      commit_history_q      <= {commit_history_q[COMMIT_LAG-1:1], commit_in_open};
      generation_previous_q <= bundle_seq_generation;
      owner_previous_q      <= bundle_flag_parity;
      open_previous_q       <= open_accept;
      if (since_commit != SINCE_MAX) begin
        since_commit_q <= since_commit + 1'b1;
      end else begin
        since_commit_q <= since_commit;
      end
    end
  end

`ifdef FORMAL
  logic generation_at_commit;
  logic generation_step;
  logic owner_at_open;
  logic owner_after_open;
  logic owner_generation;
  logic sweep_after_drain;
  logic walk_state;
  logic open_without_walk;
  logic drain_bounded;

  assign generation_at_commit = generation_changed == commit_history_q[COMMIT_LAG];
  assign generation_step = !generation_changed ||
      bundle_seq_generation == generation_previous_q + 1'b1;
  assign owner_at_open = bundle_flag_parity == owner_previous_q || open_previous_q;
  assign owner_after_open = !open_previous_q || bundle_flag_parity != bundle_seq_generation[0];
  assign sweep_after_drain = !bundle_upd_walk_valid || bundle_walk_is_rollback ||
      since_commit >= SINCE_W'(DRAIN_CYCLES);
  assign walk_state = !bundle_upd_walk_valid ||
      (bundle_walk_is_rollback ?
       (bundle_csr_state == BUNDLE_ROLLBACK || bundle_csr_state == BUNDLE_FAILED) :
       bundle_csr_state == BUNDLE_SWEEP);
  assign open_without_walk = !open_accept ||
      (bundle_csr_state == BUNDLE_IDLE && !bundle_upd_walk_valid);
  assign drain_bounded = bundle_csr_state != BUNDLE_DRAIN || since_commit < SINCE_W'(DRAIN_CYCLES);

  always_comb begin
    case (bundle_csr_state)
      BUNDLE_OPEN, BUNDLE_FAILED, BUNDLE_ROLLBACK:
      owner_generation = bundle_flag_parity != bundle_seq_generation[0];
      BUNDLE_DRAIN, BUNDLE_SWEEP: owner_generation = bundle_flag_parity == bundle_seq_generation[0];
      default: owner_generation = 1'b1;
    endcase
  end

  always_comb begin
    if (rst_n) begin
      a_generation_at_commit : assert (generation_at_commit);
      a_generation_step : assert (generation_step);
      a_owner_at_open : assert (owner_at_open);
      a_owner_after_open : assert (owner_after_open);
      a_owner_generation : assert (owner_generation);
      a_sweep_after_drain : assert (sweep_after_drain);
      a_walk_state : assert (walk_state);
      a_open_without_walk : assert (open_without_walk);
      a_drain_bounded : assert (drain_bounded);
    end
  end

  // Induction strengthening on the controller's own registers. Only the
  // unbounded proof reads them, so that a bounded run reports the property a
  // fault breaks rather than the first register that drifts.
`ifdef FORMAL_INDUCTION
  logic history_matches;
  logic drain_in_step;
  logic sweep_late;
  logic walk_owned;
  logic close_follows_commit;

  assign history_matches = commit_history_q[COMMIT_LAG-1:1] == u_driver.u_ctrl.commit_stage_q;
  assign drain_in_step = u_driver.u_ctrl.state_q != BUNDLE_DRAIN ||
      32'(since_commit) + 32'(u_driver.u_ctrl.drain_count_q) == DRAIN_CYCLES - 1;
  assign sweep_late = u_driver.u_ctrl.state_q != BUNDLE_SWEEP || since_commit >= SINCE_W'(DRAIN_CYCLES);
  assign walk_owned = (u_driver.u_ctrl.u_walk.busy_q ||
      !(u_driver.u_ctrl.u_walk.issue_q || u_driver.u_ctrl.u_walk.read_valid_q || u_driver.u_ctrl.u_walk.record_valid_q ||
        u_driver.u_ctrl.u_walk.held_q != '0)) &&
      (!u_driver.u_ctrl.u_walk.busy_q ||
       (u_driver.u_ctrl.u_walk.rollback_q ?
        (u_driver.u_ctrl.state_q == BUNDLE_ROLLBACK || u_driver.u_ctrl.state_q == BUNDLE_FAILED) :
        u_driver.u_ctrl.state_q == BUNDLE_SWEEP)) &&
      (u_driver.u_ctrl.state_q != BUNDLE_SWEEP || u_driver.u_ctrl.u_walk.busy_q);
  assign close_follows_commit = u_driver.u_ctrl.commit_stage_q == '0 || commit_owed_q ||
      (engine_busy && request_q == BUNDLE_REQ_CLOSE);

  always_comb begin
    if (rst_n) begin
      a_history_matches : assert (history_matches);
      a_drain_in_step : assert (drain_in_step);
      a_sweep_late : assert (sweep_late);
      a_walk_owned : assert (walk_owned);
      a_close_follows_commit : assert (close_follows_commit);
    end
  end
`endif

  // A sweep write, and an open after a commit, lie past the 100-cycle drain
  // and are left to the bounded fault run and to simulation.
  always_comb begin
    if (rst_n) begin
      c_commit_point : cover (generation_changed);
      c_rollback_in_failed :
      cover (bundle_upd_walk_valid && bundle_walk_is_rollback && bundle_csr_state == BUNDLE_FAILED);
      c_rollback_after_abort : cover (bundle_upd_walk_valid && bundle_csr_state == BUNDLE_ROLLBACK);
      c_close_after_commit_point :
      cover (request_accept && upd_bundle_req == BUNDLE_REQ_CLOSE &&
                                          bundle_csr_state == BUNDLE_DRAIN);
    end
  end
`endif

endmodule
