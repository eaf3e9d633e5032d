module dmt_bundle_driver
  import dmt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // choices of the environment
    input logic                              env_request,
    input bundle_request_e                   env_request_kind,
    input logic                              env_commit,
    input logic                              env_append,
    input log_record_t                       env_record,
    input logic                              env_cancel,
    input logic            [LOG_INDEX_W-1:0] env_cancel_index,
    input logic                              env_policy_write,
    input table_id_t                         env_policy_table,
    input miss_policy_t                      env_policy,
    input logic                              env_walk_ready,

    // update engine
    output logic            engine_busy,
    output logic            commit_owed_q,
    output bundle_request_e request_q,
    output logic            request_issue,
    output logic            request_accept,
    output logic            open_accept,
    output logic            cmdrx_bundle_commit_accept,
    output logic            upd_bundle_req_valid,
    output bundle_request_e upd_bundle_req,
    output logic            upd_bundle_log_append,
    output logic            upd_bundle_cancel,
    output logic            upd_bundle_policy_write,

    // controller
    output logic                            bundle_upd_req_done,
    output bundle_state_e                   bundle_upd_state,
    output logic                            bundle_upd_committed,
    output generation_t                     bundle_upd_generation,
    output logic          [LOG_COUNT_W-1:0] bundle_upd_log_count,
    output logic                            bundle_upd_walk_valid,
    output walk_write_t                     bundle_upd_walk_write,
    output logic                            bundle_walk_is_rollback,
    output generation_t                     bundle_seq_generation,
    output logic                            bundle_flag_parity,
    output miss_policy_t  [TABLE_COUNT-1:0] bundle_seq_policy_active,
    output miss_policy_t  [TABLE_COUNT-1:0] bundle_seq_policy_pending,
    output logic          [TABLE_COUNT-1:0] bundle_seq_policy_dirty,
    output logic                            bundle_lpm_flip,
    output logic                            bundle_lpm_discard,
    output bundle_state_e                   bundle_csr_state,
    output generation_t                     bundle_csr_generation,
    output logic          [LOG_COUNT_W-1:0] bundle_csr_log_count,
    output logic                            bundle_csr_commit,
    output logic                            bundle_csr_abort,
    output logic                            bundle_csr_fail
);

  logic bundle_upd_req_ready;
  logic request_valid_q;
  logic request_wait_q;
  logic request_legal;
  logic bundle_open;
  logic engine_table_step;

  dmt_bundle_ctrl u_ctrl (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .cmdrx_bundle_commit_accept(cmdrx_bundle_commit_accept),
      .upd_bundle_req_valid      (upd_bundle_req_valid),
      .bundle_upd_req_ready      (bundle_upd_req_ready),
      .upd_bundle_req            (upd_bundle_req),
      .bundle_upd_req_done       (bundle_upd_req_done),
      .bundle_upd_state          (bundle_upd_state),
      .bundle_upd_committed      (bundle_upd_committed),
      .bundle_upd_generation     (bundle_upd_generation),
      .bundle_upd_log_count      (bundle_upd_log_count),
      .upd_bundle_log_append     (upd_bundle_log_append),
      .upd_bundle_log_record     (env_record),
      .upd_bundle_cancel         (upd_bundle_cancel),
      .upd_bundle_cancel_index   (env_cancel_index),
      .upd_bundle_policy_write   (upd_bundle_policy_write),
      .upd_bundle_policy_table   (env_policy_table),
      .upd_bundle_policy         (env_policy),
      .bundle_upd_walk_valid     (bundle_upd_walk_valid),
      .upd_bundle_walk_ready     (env_walk_ready),
      .upd_bundle_walk_held      (1'b0),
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

  // requests as the update engine sends them, judged from the state it sees
  assign engine_busy = request_valid_q || request_wait_q;
  assign bundle_open = bundle_upd_state == BUNDLE_OPEN || bundle_upd_state == BUNDLE_FAILED;

  always_comb begin
    case (env_request_kind)
      BUNDLE_REQ_OPEN:  request_legal = !commit_owed_q && bundle_upd_state == BUNDLE_IDLE;
      BUNDLE_REQ_CLOSE: request_legal = commit_owed_q && bundle_open;
      BUNDLE_REQ_ABORT: request_legal = !commit_owed_q && bundle_open;
      default:          request_legal = !commit_owed_q && bundle_upd_state == BUNDLE_OPEN;
    endcase
  end

  assign request_issue = env_request && !engine_busy && request_legal && !cmdrx_bundle_commit_accept;
  assign request_accept = upd_bundle_req_valid && bundle_upd_req_ready;
  assign open_accept = request_accept && upd_bundle_req == BUNDLE_REQ_OPEN;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_valid_q <= 1'b0;
      request_wait_q  <= 1'b0;
      request_q       <= BUNDLE_REQ_OPEN;
    end else begin
      if (request_issue) begin
        request_valid_q <= 1'b1;
        request_q       <= env_request_kind;
      end else if (request_accept) begin
        request_valid_q <= 1'b0;
      end
      if (request_accept && !bundle_upd_req_done) begin
        request_wait_q <= 1'b1;
      end else if (bundle_upd_req_done) begin
        request_wait_q <= 1'b0;
      end
    end
  end

  assign upd_bundle_req_valid = request_valid_q;
  assign upd_bundle_req = request_q;

  // A commit is taken only with the command path empty. It leaves a CLOSE
  // owed when a bundle is open, and a BAD_STATE completion otherwise.
  assign cmdrx_bundle_commit_accept = env_commit && !engine_busy && !commit_owed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_owed_q <= 1'b0;
    end else if (cmdrx_bundle_commit_accept) begin
      commit_owed_q <= bundle_open;
    end else if (request_issue && env_request_kind == BUNDLE_REQ_CLOSE) begin
      commit_owed_q <= 1'b0;
    end
  end

  // table operations of the open bundle, never beside a bundle request or a commit
  assign engine_table_step = !engine_busy && !commit_owed_q && !cmdrx_bundle_commit_accept &&
      !request_issue && bundle_upd_state == BUNDLE_OPEN;

  assign upd_bundle_log_append = env_append && engine_table_step &&
      bundle_upd_log_count < LOG_COUNT_W'(LOG_DEPTH);
  assign upd_bundle_cancel = env_cancel && engine_table_step &&
      LOG_COUNT_W'(env_cancel_index) < bundle_upd_log_count;
  assign upd_bundle_policy_write = env_policy_write && engine_table_step &&
      32'(env_policy_table) < TABLE_COUNT;

endmodule
