module dmt_lpm_root_env
  import dmt_pkg::*;
  import dmt_lpm_pkg::*;
  import dmt_formal_pkg::*;
#(
    parameter int unsigned ROOTS_USED = 2,
    localparam int unsigned ROOT_W = (ROOTS_USED > 1) ? $clog2(ROOTS_USED) : 1,
    localparam int unsigned KEY_W = KEY_BYTES[3] * 8
) (
    input logic clk,
    input logic rst_n,

    // choices of the environment, free in the proof and random in simulation
    input logic              [       2:0] env_event,
    input logic                           env_write,
    input logic              [ROOT_W-1:0] env_write_root,
    input lpm_root_pointer_t              env_write_pointer,
    input logic                           env_lookup,
    input logic              [ROOT_W-1:0] env_lookup_root,
    input logic                           env_lookup_old
);

  localparam int unsigned FAMILY_BIT = 8;
  localparam int unsigned ROOT_CYCLES = 2;

  // engine
  logic                                                          seq_lpm_lookup_valid;
  logic                                                          seq_lpm_gen_parity;
  logic              [                 KEY_W-1:0]                kb_lpm_key;
  logic                                                          lpm_seq_hit;
  action_t                                                       lpm_seq_action;
  logic              [            LPM_LEVELS-1:0]                upd_lpm_node_req_valid;
  logic              [            LPM_LEVELS-1:0]                lpm_upd_node_req_ready;
  lpm_node_req_t     [            LPM_LEVELS-1:0]                upd_lpm_node_req;
  logic              [            LPM_LEVELS-1:0]                lpm_upd_node_rsp_valid;
  lpm_node_t         [            LPM_LEVELS-1:0]                lpm_upd_node_rsp;
  logic                                                          lpm_upd_result_req_ready;
  logic                                                          lpm_upd_result_rsp_valid;
  action_t                                                       lpm_upd_result_rsp;
  lpm_root_t                                                     lpm_upd_root;
  logic                                                          upd_lpm_root_write;
  logic                                                          lpm_init_done;

  // bundle side of the environment
  bundle_event_e                                                 bundle_event;
  phase_e                                                        phase_q;
  logic                                                          gen_parity_q;
  logic                                                          owner_parity_q;
  logic                                                          event_legal;
  logic                                                          event_fire;
  logic                                                          flip_q;
  logic                                                          discard_q;
  logic                                                          write_fire;

  // pointer of every used root as each generation parity sees it
  lpm_root_pointer_t [                       1:0][ROOTS_USED-1:0] shadow_q;

  // lookups in the root stages
  logic                                                          lookup_valid;
  logic                                                          lookup_parity;
  lpm_root_pointer_t                                             expect_pointer;
  logic              [           ROOT_CYCLES:1]                  expect_valid_q;
  logic              [           ROOT_CYCLES:1]                  expect_parity_q;
  logic              [           ROOT_CYCLES:1][    ROOT_W-1:0] expect_root_q;
  lpm_root_pointer_t [           ROOT_CYCLES:1]                  expect_pointer_q;
  logic                                                          old_in_flight;
  logic                                                          pointer_ok;

  // root RAM of the used roots as written through its port, and the read
  // data it must give
  lpm_root_pointer_t [ROOTS_USED-1:0][1:0]                       ram_q;
  logic                                                          ram_read_issued_q;
  logic                                                          ram_read_seen_q;
  lpm_root_pointer_t [                       1:0]                ram_read_issued_data_q;
  lpm_root_pointer_t [                       1:0]                ram_read_expected_q;
  logic                                                          ram_read_in_range;
  logic                                                          ram_read_ok;
  logic                                                          lookup_last_q;
  logic                                                          write_last_q;

  // roots as stored
  lpm_root_t         [            ROOTS_USED-1:0]                root;
  logic              [                       1:0][ROOTS_USED-1:0] view_ok;
  logic                                                          views_match_shadow;
  logic                                                          live_old;

  function automatic lpm_root_pointer_t view(lpm_root_t entry, logic parity, logic owner);
    return (entry.dirty && parity == owner) ? entry.pending : entry.active;
  endfunction

  dmt_lpm_engine u_engine (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .seq_lpm_lookup_valid    (seq_lpm_lookup_valid),
      .seq_lpm_gen_parity      (seq_lpm_gen_parity),
      .kb_lpm_key              (kb_lpm_key),
      .bundle_lpm_flag_parity  (owner_parity_q),
      .lpm_seq_hit             (lpm_seq_hit),
      .lpm_seq_action          (lpm_seq_action),
      .upd_lpm_node_req_valid  (upd_lpm_node_req_valid),
      .lpm_upd_node_req_ready  (lpm_upd_node_req_ready),
      .upd_lpm_node_req        (upd_lpm_node_req),
      .lpm_upd_node_rsp_valid  (lpm_upd_node_rsp_valid),
      .lpm_upd_node_rsp        (lpm_upd_node_rsp),
      .upd_lpm_result_req_valid(1'b0),
      .lpm_upd_result_req_ready(lpm_upd_result_req_ready),
      .upd_lpm_result_req      ('0),
      .lpm_upd_result_rsp_valid(lpm_upd_result_rsp_valid),
      .lpm_upd_result_rsp      (lpm_upd_result_rsp),
      .upd_lpm_root_index      (lpm_root_index_t'(env_write_root)),
      .lpm_upd_root            (lpm_upd_root),
      .upd_lpm_root_write      (upd_lpm_root_write),
      .upd_lpm_root_pending    (env_write_pointer),
      .upd_lpm_root_flip       (flip_q),
      .upd_lpm_root_discard    (discard_q),
      .lpm_init_done           (lpm_init_done)
  );

  assign upd_lpm_node_req_valid = '0;
  assign upd_lpm_node_req = '0;

  // The RAM keeps both pointers of a root, one per lane, and the engine keeps
  // the dirty bit and the lane of the active pointer.
  always_ff @(posedge clk) begin
    if (u_engine.u_root.root_ram_request && u_engine.u_root.root_ram_write &&
        u_engine.u_root.root_ram_address < lpm_root_index_t'(ROOTS_USED)) begin
      for (int lane = 0; lane < 2; lane++) begin
        if (u_engine.u_root.root_ram_lane_enable[lane]) begin
          ram_q[ROOT_W'(u_engine.u_root.root_ram_address)][lane] <=
              u_engine.u_root.root_ram_write_data[lane];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_read_issued_q <= 1'b0;
      ram_read_seen_q   <= 1'b0;
    end else begin
      ram_read_issued_q <= u_engine.u_root.root_ram_request &&
          !u_engine.u_root.root_ram_write;
      ram_read_seen_q   <= ram_read_seen_q || ram_read_issued_q;
    end
  end

  always_ff @(posedge clk) begin
    ram_read_issued_data_q <= ram_q[ROOT_W'(u_engine.u_root.root_ram_address)];
    if (ram_read_issued_q) begin
      ram_read_expected_q <= ram_read_issued_data_q;
    end
  end

  assign ram_read_in_range =
      !(u_engine.u_root.root_ram_request && !u_engine.u_root.root_ram_write) ||
      u_engine.u_root.root_ram_address < lpm_root_index_t'(ROOTS_USED);
  assign ram_read_ok = !ram_read_seen_q || u_engine.u_root.root_read_data == ram_read_expected_q;

  // a write held for a lookup counts as written
  for (genvar index = 0; index < ROOTS_USED; index++) begin : g_peek
    logic held;

    assign held = u_engine.u_root.root_write_held_q &&
        u_engine.u_root.root_write_index_q == lpm_root_index_t'(index);
    assign root[index] = '{
        ready: 1'b1,
        active: ram_q[index][u_engine.u_root.root_lane_q[index]],
        pending: held ? u_engine.u_root.root_write_pointer_q :
            ram_q[index][!u_engine.u_root.root_lane_q[index]],
        dirty: u_engine.u_root.root_dirty_q[index] || held
    };
  end

  // bundle events
  assign bundle_event = bundle_event_e'(env_event);

  always_comb begin
    case (bundle_event)
      EVENT_OPEN:              event_legal = phase_q == PHASE_IDLE;
      EVENT_COMMIT, EVENT_ABORT: event_legal = phase_q == PHASE_OPEN;
      EVENT_DRAIN_END:         event_legal = phase_q == PHASE_DRAIN && !old_in_flight;
      EVENT_WALK_END:          event_legal = phase_q == PHASE_SWEEP || phase_q == PHASE_ROLLBACK;
      default:                 event_legal = 1'b0;
    endcase
  end

  assign event_fire = event_legal;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q        <= PHASE_IDLE;
      gen_parity_q   <= 1'b0;
      owner_parity_q <= 1'b0;
    end else if (event_fire) begin
      case (bundle_event)
        EVENT_OPEN: begin
          phase_q        <= PHASE_OPEN;
          owner_parity_q <= !gen_parity_q;
        end
        EVENT_COMMIT: begin
          phase_q      <= PHASE_DRAIN;
          gen_parity_q <= !gen_parity_q;
        end
        EVENT_ABORT: begin
          phase_q <= PHASE_ROLLBACK;
        end
        EVENT_DRAIN_END: begin
          phase_q <= PHASE_SWEEP;
        end
        default: begin
          phase_q <= PHASE_IDLE;
        end
      endcase
    end
  end

  // The flip and the discard follow the end of the walk by one cycle, as
  // the bundle controller registers them, so a next open can meet them.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flip_q    <= 1'b0;
      discard_q <= 1'b0;
    end else begin
      flip_q    <= event_fire && bundle_event == EVENT_WALK_END && phase_q == PHASE_SWEEP;
      discard_q <= event_fire && bundle_event == EVENT_WALK_END && phase_q == PHASE_ROLLBACK;
    end
  end

  // root writes of the open bundle once the table is open, never in two
  // cycles in a row, as one operation makes at most one
  assign write_fire = env_write && phase_q == PHASE_OPEN && lpm_init_done && !write_last_q;
  assign upd_lpm_root_write = write_fire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q <= '0;
    end else if (event_fire && bundle_event == EVENT_OPEN) begin
      shadow_q[!gen_parity_q] <= shadow_q[gen_parity_q];
    end else if (write_fire) begin
      shadow_q[owner_parity_q][env_write_root] <= env_write_pointer;
    end
  end

  // lookups once the node memories are clear, at most every second cycle,
  // the old generation only while draining
  assign lookup_valid = env_lookup && lpm_init_done && !lookup_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_last_q <= 1'b0;
      write_last_q  <= 1'b0;
    end else begin
      lookup_last_q <= lookup_valid;
      write_last_q  <= write_fire;
    end
  end
  assign lookup_parity = (phase_q == PHASE_DRAIN && env_lookup_old) ? !gen_parity_q : gen_parity_q;
  assign seq_lpm_lookup_valid = lookup_valid;
  assign seq_lpm_gen_parity = lookup_parity;
  assign expect_pointer = shadow_q[lookup_parity][env_lookup_root];

  always_comb begin
    kb_lpm_key = '0;
    kb_lpm_key[FAMILY_BIT] = env_lookup_root[0];
    if (ROOT_W > 1) begin
      kb_lpm_key[FAMILY_BIT-1:0] = 8'(env_lookup_root >> 1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_valid_q <= '0;
    end else begin
      expect_valid_q <= {expect_valid_q[ROOT_CYCLES-1:1], lookup_valid};
    end
  end

  always_ff @(posedge clk) begin
    expect_parity_q  <= {expect_parity_q[ROOT_CYCLES-1:1], lookup_parity};
    expect_root_q    <= {expect_root_q[ROOT_CYCLES-1:1], env_lookup_root};
    expect_pointer_q <= {expect_pointer_q[ROOT_CYCLES-1:1], expect_pointer};
  end

  always_comb begin
    old_in_flight = 1'b0;
    for (int stage = 1; stage <= ROOT_CYCLES; stage++) begin
      old_in_flight = old_in_flight || (expect_valid_q[stage] && expect_parity_q[stage] != gen_parity_q);
    end
  end

  // the first level reads the node that the packet's own view names
  assign pointer_ok = !expect_valid_q[ROOT_CYCLES] ||
      (u_engine.u_root.walk_s2.valid &&
       u_engine.u_root.walk_s2.read == expect_pointer_q[ROOT_CYCLES].valid &&
       (!u_engine.u_root.walk_s2.read ||
        u_engine.u_root.walk_s2.node_base ==
            LPM_NODE_ADDRESS_W'(expect_pointer_q[ROOT_CYCLES].node)));

  // views of the roots under every generation in use, once the clear has
  // written the RAM
  assign live_old = phase_q == PHASE_OPEN || phase_q == PHASE_DRAIN;

  always_comb begin
    views_match_shadow = 1'b1;
    for (int parity = 0; parity < 2; parity++) begin
      for (int index = 0; index < ROOTS_USED; index++) begin
        view_ok[parity][index] = !lpm_init_done || (1'(parity) != gen_parity_q && !live_old) ||
            view(root[index], 1'(parity), owner_parity_q) == shadow_q[parity][index];
        views_match_shadow = views_match_shadow && view_ok[parity][index];
      end
    end
  end

`ifdef FORMAL
  logic owner_ok;
  logic init_done_q;
  logic clear_state_ok;

  // The RAM read data is cut, and is taken to be the pointers of the root
  // read as they stood in the read cycle. The clear is cut as well, and must
  // have written every used root before the table opens.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= u_engine.u_root.init_done;
    end
  end

  always_comb begin
    if (rst_n) begin
      m_init_done_stays : assume (!init_done_q || u_engine.u_root.init_done);
      m_clear_covers_roots :
      assume (init_done_q || !u_engine.u_root.init_done ||
              u_engine.u_root.clear_address >= LPM_NODE_ADDRESS_W'(ROOTS_USED));
      m_read_data : assume (ram_read_ok);
    end
  end

  logic pending_clean;
  logic stages_ok;

  // the owner F is G + 1 from the open to the commit or through the rollback
  always_comb begin
    case (phase_q)
      PHASE_OPEN, PHASE_ROLLBACK: owner_ok = owner_parity_q != gen_parity_q;
      PHASE_DRAIN, PHASE_SWEEP:   owner_ok = owner_parity_q == gen_parity_q;
      default:                    owner_ok = 1'b1;
    endcase
  end

  // no root stays dirty past its flip or discard
  always_comb begin
    pending_clean = 1'b1;
    for (int index = 0; index < ROOTS_USED; index++) begin
      if (phase_q == PHASE_IDLE && !flip_q && !discard_q) begin
        pending_clean = pending_clean && !root[index].dirty;
      end
    end
  end

  // before the table opens no root is written or dirty, and the clear has
  // zeroed every used root once it has passed them
  always_comb begin
    clear_state_ok = lpm_init_done || (shadow_q == '0 && !u_engine.u_root.root_write_held_q &&
        (u_engine.u_root.clear_address < LPM_NODE_ADDRESS_W'(ROOTS_USED) || ram_q == '0));
    for (int index = 0; index < ROOTS_USED; index++) begin
      clear_state_ok = clear_state_ok && (lpm_init_done || !root[index].dirty);
    end
  end

  // the engine's root stages hold the lookups the environment sent
  assign stages_ok = u_engine.u_root.lookup_valid_s1 == expect_valid_q[1] &&
      u_engine.u_root.walk_valid_s2 == expect_valid_q[2] &&
      (!expect_valid_q[1] ||
       (u_engine.u_root.lookup_parity_s1 == expect_parity_q[1] &&
        u_engine.u_root.root_index_s1 == lpm_root_index_t'(expect_root_q[1])));

  always_comb begin
    if (rst_n) begin
      a_pointer_of_generation : assert (pointer_ok);
      a_views_match_shadow : assert (views_match_shadow);
      a_owner_generation : assert (owner_ok);
      a_pending_clean : assert (pending_clean);
      a_stages : assert (stages_ok);
      a_read_in_range : assert (ram_read_in_range);
      a_clear_state : assert (clear_state_ok);
      a_write_held_after_lookup :
      assert (!u_engine.u_root.root_write_held_q || (write_last_q && lookup_last_q));
    end
  end

  // reachability
  always_comb begin
    if (rst_n) begin
      c_new_lookup_uses_pending :
      cover (expect_valid_q[1] && expect_parity_q[1] == owner_parity_q &&
             root[expect_root_q[1]].dirty && root[expect_root_q[1]].pending !=
             root[expect_root_q[1]].active);
      c_old_lookup_uses_active :
      cover (expect_valid_q[1] && expect_parity_q[1] != gen_parity_q &&
             root[expect_root_q[1]].dirty && root[expect_root_q[1]].pending !=
             root[expect_root_q[1]].active);
      c_lookup_across_flip :
      cover (flip_q && expect_valid_q[1] && root[expect_root_q[1]].dirty &&
             root[expect_root_q[1]].pending != root[expect_root_q[1]].active);
      c_lookup_across_discard :
      cover (discard_q && expect_valid_q[1] && root[expect_root_q[1]].dirty &&
             root[expect_root_q[1]].pending != root[expect_root_q[1]].active);
      c_open_meets_flip : cover (flip_q && event_fire && bundle_event == EVENT_OPEN && lookup_valid);
      c_write_held_for_lookup : cover (u_engine.u_root.root_write_held_q && expect_valid_q[1]);
      c_write_during_lookup :
      cover (write_fire && expect_valid_q[1] && env_write_root == expect_root_q[1]);
    end
  end
`else
  // the macro models give the data that the proof takes for granted
  always @(posedge clk) begin
    if (rst_n && !ram_read_ok) begin
      $error("root RAM read data differs from the pointers written");
    end
  end
`endif

endmodule
