module dmt_policy_env
  import dmt_pkg::*;
#(
    parameter int unsigned TABLE_INDEX = 1,
    parameter int unsigned SLOT_LENGTH = 12,
    parameter int unsigned ENGINE_CYCLES = 7
) (
    input logic clk,
    input logic rst_n,

    // choices of the environment, free in the proof and random in simulation
    input logic                              env_request,
    input bundle_request_e                   env_request_kind,
    input logic                              env_commit,
    input logic                              env_append,
    input logic                              env_policy_write,
    input table_id_t                         env_policy_table,
    input miss_policy_t                      env_policy,
    input logic                              env_walk_ready,
    input logic                              env_packet,
    input logic                              env_packet_old,
    input logic                              env_packet_hit
);

  localparam int unsigned KEY_STAGE = KEY_BUILD_CYCLES;
  localparam int unsigned ENGINE_STAGE = KEY_STAGE + ENGINE_CYCLES;
  localparam int unsigned COMMIT_LAG = 4;
  localparam int unsigned SINCE_W = 8;
  localparam logic [SINCE_W-1:0] SINCE_MAX = '1;
  localparam table_id_t THIS_TABLE = TABLE_ID_W'(TABLE_INDEX);

  function automatic miss_policy_t reset_policy(int unsigned table_index);
    miss_policy_t policy;
    policy.kind       = MISS_GOTO;
    policy.goto_table = (table_index + 1 < TABLE_COUNT) ? TABLE_ID_W'(table_index + 1) : TABLE_END;
    policy.action_ptr = '0;
    return policy;
  endfunction

  function automatic miss_policy_t view(miss_policy_t active, miss_policy_t pending, logic dirty,
                                        logic parity, logic owner);
    return (dirty && parity == owner) ? pending : active;
  endfunction

  // update engine and controller
  logic                                                 engine_busy;
  logic                                                 commit_owed_q;
  bundle_request_e                                      request_q;
  logic                                                 request_issue;
  logic                                                 request_accept;
  logic                                                 open_accept;
  logic                                                 cmdrx_bundle_commit_accept;
  logic                                                 upd_bundle_req_valid;
  bundle_request_e                                      upd_bundle_req;
  logic                                                 upd_bundle_log_append;
  log_record_t                                          upd_bundle_log_record;
  logic                                                 upd_bundle_cancel;
  logic                                                 upd_bundle_policy_write;
  logic                                                 policy_fire;
  logic                                                 bundle_upd_req_done;
  bundle_state_e                                        bundle_upd_state;
  logic                                                 bundle_upd_committed;
  generation_t                                          bundle_upd_generation;
  logic            [   LOG_COUNT_W-1:0]                 bundle_upd_log_count;
  logic                                                 bundle_upd_walk_valid;
  walk_write_t                                          bundle_upd_walk_write;
  logic                                                 bundle_walk_is_rollback;
  generation_t                                          bundle_seq_generation;
  logic                                                 bundle_flag_parity;
  miss_policy_t    [   TABLE_COUNT-1:0]                 bundle_seq_policy_active;
  miss_policy_t    [   TABLE_COUNT-1:0]                 bundle_seq_policy_pending;
  logic            [   TABLE_COUNT-1:0]                 bundle_seq_policy_dirty;
  logic                                                 bundle_lpm_flip;
  logic                                                 bundle_lpm_discard;
  bundle_state_e                                        bundle_csr_state;
  generation_t                                          bundle_csr_generation;
  logic            [   LOG_COUNT_W-1:0]                 bundle_csr_log_count;
  logic                                                 bundle_csr_commit;
  logic                                                 bundle_csr_abort;
  logic                                                 bundle_csr_fail;

  // commit point and the previous generation's packets
  logic                                                 commit_in_open;
  logic            [      COMMIT_LAG:1]                 commit_history_q;
  generation_t                                          generation_previous_q;
  logic                                                 generation_changed;
  logic            [       SINCE_W-1:0]                 since_commit_q;
  logic            [       SINCE_W-1:0]                 since_commit;
  logic                                                 old_allowed;
  logic                                                 old_live;

  // policies as each generation parity sees them
  miss_policy_t    [               1:0][TABLE_COUNT-1:0] shadow_q;
  logic            [               1:0]                 live;
  logic            [               1:0][TABLE_COUNT-1:0] view_ok;
  logic                                                 views_match_shadow;

  // slot
  logic                                                 packet_valid;
  generation_t                                          packet_generation;
  miss_policy_t                                         packet_expect;
  logic            [      ENGINE_STAGE:1]               expect_valid_q;
  miss_policy_t    [      ENGINE_STAGE:1]               expect_policy_q;
  logic                                                 policy_ok;
  logic                                                 slot_seq_valid;
  logic            [         TAG_W-1:0]                 slot_seq_tag;
  generation_t                                          slot_seq_generation;
  logic            [          HV_W-1:0]                 slot_seq_header;
  metadata_t                                            slot_seq_metadata;
  table_id_t                                            slot_seq_next_table;
  disposition_e                                         slot_seq_disposition;
  table_id_t                                            slot_seq_deciding_table;
  logic            [   TABLE_COUNT-1:0]                 slot_seq_executed;
  logic            [   TABLE_COUNT-1:0]                 slot_seq_hit;
  logic            [   TABLE_COUNT-1:0][ACTION_PTR_W-1:0] slot_seq_action_ptr;
  logic                                                 seq_kb_valid;
  logic            [          HV_W-1:0]                 seq_kb_header;
  metadata_t                                            seq_kb_metadata;
  logic                                                 seq_engine_lookup_valid;
  logic                                                 seq_engine_gen_parity;

  always_comb begin
    upd_bundle_log_record      = '0;
    upd_bundle_log_record.kind = RECORD_EXACT;
  end

  dmt_bundle_driver u_driver (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .env_request               (env_request),
      .env_request_kind          (env_request_kind),
      .env_commit                (env_commit),
      .env_append                (env_append),
      .env_record                (upd_bundle_log_record),
      .env_cancel                (1'b0),
      .env_cancel_index          ('0),
      .env_policy_write          (env_policy_write),
      .env_policy_table          (env_policy_table),
      .env_policy                (env_policy),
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

  assign policy_fire = upd_bundle_policy_write && bundle_csr_state == BUNDLE_OPEN;

  // rule sets by generation parity
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < TABLE_COUNT; t++) begin
        shadow_q[0][t] <= reset_policy(t);
        shadow_q[1][t] <= reset_policy(t);
      end
    end else if (open_accept) begin
      shadow_q[!bundle_seq_generation[0]] <= shadow_q[bundle_seq_generation[0]];
    end else if (policy_fire) begin
      shadow_q[bundle_flag_parity][env_policy_table] <= env_policy;
    end
  end

  // packets of the previous generation reach the slot until the pipeline has emptied
  assign commit_in_open = cmdrx_bundle_commit_accept && bundle_csr_state == BUNDLE_OPEN;
  assign generation_changed = bundle_seq_generation != generation_previous_q;
  assign since_commit = generation_changed ? '0 : since_commit_q;
  assign old_allowed = since_commit < SINCE_W'(LATENCY - ENGINE_STAGE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_history_q      <= '0;
      generation_previous_q <= '0;
      since_commit_q        <= SINCE_MAX;
    end else begin
      commit_history_q      <= {commit_history_q[COMMIT_LAG-1:1], commit_in_open};
      generation_previous_q <= bundle_seq_generation;
      if (since_commit != SINCE_MAX) begin
        since_commit_q <= since_commit + 1'b1;
      end else begin
        since_commit_q <= since_commit;
      end
    end
  end

  // packets, at most one every second cycle as the sequencer sends them
  assign packet_valid = env_packet && !(expect_valid_q[1]);
  assign packet_generation = (env_packet_old && old_allowed) ? bundle_seq_generation - 1'b1 :
      bundle_seq_generation;
  assign packet_expect = shadow_q[packet_generation[0]][TABLE_INDEX];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_valid_q <= '0;
    end else begin
      expect_valid_q <= {expect_valid_q[ENGINE_STAGE-1:1], packet_valid};
    end
  end

  always_ff @(posedge clk) begin
    expect_policy_q <= {expect_policy_q[ENGINE_STAGE-1:1], packet_expect};
  end

  dmt_seq_slot #(
      .TABLE_INDEX  (TABLE_INDEX),
      .SLOT_LENGTH  (SLOT_LENGTH),
      .ENGINE_CYCLES(ENGINE_CYCLES),
      .CARRY_HEADER (1'b0)
  ) u_slot (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .seq_slot_valid           (packet_valid),
      .seq_slot_tag             ('0),
      .seq_slot_generation      (packet_generation),
      .seq_slot_header          ('0),
      .seq_slot_metadata        ('0),
      .seq_slot_next_table      (THIS_TABLE),
      .seq_slot_disposition     (DISP_FORWARD),
      .seq_slot_deciding_table  (TABLE_END),
      .seq_slot_executed        ('0),
      .seq_slot_hit             ('0),
      .seq_slot_action_ptr      ('0),
      .slot_seq_valid           (slot_seq_valid),
      .slot_seq_tag             (slot_seq_tag),
      .slot_seq_generation      (slot_seq_generation),
      .slot_seq_header          (slot_seq_header),
      .slot_seq_metadata        (slot_seq_metadata),
      .slot_seq_next_table      (slot_seq_next_table),
      .slot_seq_disposition     (slot_seq_disposition),
      .slot_seq_deciding_table  (slot_seq_deciding_table),
      .slot_seq_executed        (slot_seq_executed),
      .slot_seq_hit             (slot_seq_hit),
      .slot_seq_action_ptr      (slot_seq_action_ptr),
      .seq_kb_valid             (seq_kb_valid),
      .seq_kb_header            (seq_kb_header),
      .seq_kb_metadata          (seq_kb_metadata),
      .seq_engine_lookup_valid  (seq_engine_lookup_valid),
      .seq_engine_gen_parity    (seq_engine_gen_parity),
      .engine_seq_hit           (env_packet_hit),
      .engine_seq_action        ('0),
      .bundle_seq_flag_parity   (bundle_flag_parity),
      .bundle_seq_policy_active (bundle_seq_policy_active[TABLE_INDEX]),
      .bundle_seq_policy_pending(bundle_seq_policy_pending[TABLE_INDEX]),
      .bundle_seq_policy_dirty  (bundle_seq_policy_dirty[TABLE_INDEX])
  );

  // the policy the resolve stage holds is the one of the packet's own generation
  assign policy_ok = !expect_valid_q[ENGINE_STAGE] ||
      u_slot.policy_engine == expect_policy_q[ENGINE_STAGE];

  // views of the policies under each generation in use
  assign old_live = since_commit < SINCE_W'(LATENCY);
  assign live[0] = !bundle_seq_generation[0] || bundle_csr_state == BUNDLE_OPEN || old_live;
  assign live[1] = bundle_seq_generation[0] || bundle_csr_state == BUNDLE_OPEN || old_live;

  always_comb begin
    views_match_shadow = 1'b1;
    for (int parity = 0; parity < 2; parity++) begin
      for (int t = 0; t < TABLE_COUNT; t++) begin
        view_ok[parity][t] = !live[parity] ||
            view(bundle_seq_policy_active[t], bundle_seq_policy_pending[t],
                 bundle_seq_policy_dirty[t], 1'(parity), bundle_flag_parity) == shadow_q[parity][t];
        views_match_shadow = views_match_shadow && view_ok[parity][t];
      end
    end
  end

`ifdef FORMAL
  logic owner_generation;
  logic idle_clean;

  always_comb begin
    case (bundle_csr_state)
      BUNDLE_OPEN, BUNDLE_FAILED, BUNDLE_ROLLBACK:
      owner_generation = bundle_flag_parity != bundle_seq_generation[0];
      BUNDLE_DRAIN, BUNDLE_SWEEP: owner_generation = bundle_flag_parity == bundle_seq_generation[0];
      default: owner_generation = 1'b1;
    endcase
  end

  assign idle_clean = bundle_csr_state != BUNDLE_IDLE || bundle_seq_policy_dirty == '0;

  always_comb begin
    if (rst_n) begin
      a_policy_of_generation : assert (policy_ok);
      a_views_match_shadow : assert (views_match_shadow);
      a_owner_generation : assert (owner_generation);
      a_idle_clean : assert (idle_clean);
    end
  end

  // Induction strengthening on the controller's registers and the slot's
  // stages, read by the unbounded proof only.
`ifdef FORMAL_INDUCTION
  logic history_matches;
  logic drain_in_step;
  logic sweep_late;
  logic walk_owned;
  logic close_follows_commit;
  logic stages_match;
  logic rollback_clean;

  assign history_matches = commit_history_q[COMMIT_LAG-1:1] == u_driver.u_ctrl.commit_stage_q;
  assign drain_in_step = u_driver.u_ctrl.state_q != BUNDLE_DRAIN ||
      32'(since_commit) + 32'(u_driver.u_ctrl.drain_count_q) == DRAIN_CYCLES - 1;
  assign sweep_late = u_driver.u_ctrl.state_q == BUNDLE_DRAIN || since_commit >= SINCE_W'(DRAIN_CYCLES);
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

  assign rollback_clean = !(u_driver.u_ctrl.state_q == BUNDLE_FAILED || u_driver.u_ctrl.state_q == BUNDLE_ROLLBACK) ||
      u_driver.u_ctrl.u_walk.busy_q || u_driver.u_ctrl.policy_dirty_q == '0;

  always_comb begin
    stages_match = 1'b1;
    for (int k = 1; k <= ENGINE_STAGE; k++) begin
      stages_match = stages_match && u_slot.valid_stage[k] == expect_valid_q[k] &&
          u_slot.execute_stage[k] == expect_valid_q[k];
      if (expect_valid_q[k]) begin
        stages_match = stages_match &&
            expect_policy_q[k] == shadow_q[u_slot.generation_stage[k][0]][TABLE_INDEX] &&
            (u_slot.generation_stage[k] == bundle_seq_generation ||
             (u_slot.generation_stage[k] == bundle_seq_generation - 1'b1 &&
              32'(since_commit) < LATENCY - ENGINE_STAGE + 32'(k)));
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      a_history_matches : assert (history_matches);
      a_drain_in_step : assert (drain_in_step);
      a_sweep_late : assert (sweep_late);
      a_walk_owned : assert (walk_owned);
      a_close_follows_commit : assert (close_follows_commit);
      a_stages_match : assert (stages_match);
      a_rollback_clean : assert (rollback_clean);
    end
  end
`endif

  // reachability
  logic packet_in_flight;

  always_comb begin
    packet_in_flight = 1'b0;
    for (int k = 1; k < ENGINE_STAGE; k++) begin
      packet_in_flight = packet_in_flight || expect_valid_q[k];
    end
  end

  always_comb begin
    if (rst_n) begin
      c_new_packet_uses_pending :
      cover (policy_ok && expect_valid_q[ENGINE_STAGE] && bundle_seq_policy_dirty[TABLE_INDEX] &&
             bundle_seq_policy_pending[TABLE_INDEX] != bundle_seq_policy_active[TABLE_INDEX] &&
             u_slot.generation_stage[ENGINE_STAGE][0] == bundle_flag_parity);
      c_old_packet_uses_active :
      cover (expect_valid_q[ENGINE_STAGE] && bundle_seq_policy_dirty[TABLE_INDEX] &&
             bundle_seq_policy_pending[TABLE_INDEX] != bundle_seq_policy_active[TABLE_INDEX] &&
             u_slot.generation_stage[ENGINE_STAGE] != bundle_seq_generation);
      c_packet_across_discard :
      cover (u_driver.u_ctrl.rollback_end && packet_in_flight && bundle_seq_policy_dirty[TABLE_INDEX] &&
             bundle_seq_policy_pending[TABLE_INDEX] != bundle_seq_policy_active[TABLE_INDEX]);
      c_write_with_packet : cover (policy_fire && env_policy_table == THIS_TABLE && packet_in_flight);
      c_packet_across_flip :
      cover (u_driver.u_ctrl.sweep_end && packet_in_flight && bundle_seq_policy_dirty[TABLE_INDEX] &&
             bundle_seq_policy_pending[TABLE_INDEX] != bundle_seq_policy_active[TABLE_INDEX]);
    end
  end
`endif

endmodule
