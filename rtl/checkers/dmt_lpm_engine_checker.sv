module dmt_lpm_engine_checker
  import dmt_pkg::*;
  import dmt_lpm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic        seq_lpm_lookup_valid,
    input logic [79:0] kb_lpm_key,
    input logic        lpm_seq_hit,

    input logic [LPM_LEVELS-1:0] upd_lpm_node_req_valid,
    input logic [LPM_LEVELS-1:0] lpm_upd_node_req_ready,
    input logic [LPM_LEVELS-1:0] lpm_upd_node_rsp_valid,
    input logic                  upd_lpm_result_req_valid,
    input logic                  lpm_upd_result_req_ready,
    input logic                  lpm_upd_result_rsp_valid,
    input logic                  upd_lpm_root_flip,
    input logic                  upd_lpm_root_discard,
    input logic                  upd_lpm_root_write,

    input logic lpm_init_done,

    // only the valid and read bits of each level's walk are checked
    // verilator lint_off UNUSEDSIGNAL
    input lpm_walk_t [LPM_LEVELS:0] level_walk,
    // verilator lint_on UNUSEDSIGNAL
    input logic                     hit_s26,

    // readies of the slot arbiters behind the registered ones
    input logic [LPM_LEVELS-1:0] level_arb_ready,
    input logic                  result_arb_ready
);

  localparam int unsigned FAMILY_BIT = 8;
  localparam int unsigned ROOT_CYCLES = 2;
  localparam int unsigned LEVEL_CYCLES = 3;
  localparam int unsigned RESULT_ISSUE = ROOT_CYCLES + LEVEL_CYCLES * LPM_LEVELS;

  default clocking @(posedge clk);
  endclocking

  // assertions sample the asynchronous reset, which the design only uses as a reset
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  a_outputs_known :
  assert property (!$isunknown(
      {
        lpm_seq_hit,
        lpm_init_done,
        lpm_upd_node_req_ready,
        lpm_upd_node_rsp_valid,
        lpm_upd_result_rsp_valid
      }
  ));

  // the latencies reach back across the whole lookup pipeline on purpose
  // verilator lint_off TICKCOUNT
  a_hit_latency :
  assert property (lpm_seq_hit |-> $past(seq_lpm_lookup_valid, LPM_LOOKUP_CYCLES));

  a_result_read_latency :
  assert property (hit_s26 |-> $past(seq_lpm_lookup_valid, RESULT_ISSUE));

  a_init_done_stays :
  assert property (lpm_init_done |=> lpm_init_done);

  a_no_maintenance_before_init :
  assert property (!lpm_init_done |-> lpm_upd_node_req_ready == '0 && !lpm_upd_result_req_ready);

  a_root_commands_alone :
  assert property ($onehot0({upd_lpm_root_flip, upd_lpm_root_discard, upd_lpm_root_write}));

  a_result_response :
  assert property (lpm_upd_result_rsp_valid |-> $past(
      upd_lpm_result_req_valid && lpm_upd_result_req_ready, MAINT_READ_CYCLES
  ));

  for (genvar level = 0; level < LPM_LEVELS; level++) begin : g_level
    logic read;

    assign read = level_walk[level].valid && level_walk[level].read;

    // a level is read only for a packet that looks up, IPv6 past level 3
    a_read_by_lookup :
    assert property (read |-> $past(seq_lpm_lookup_valid, ROOT_CYCLES + LEVEL_CYCLES * level));

    if (level >= LPM_IPV4_LEVELS) begin : g_ipv6_only
      a_ipv6_only :
      assert property (read |-> $past(kb_lpm_key[FAMILY_BIT], ROOT_CYCLES + LEVEL_CYCLES * level));
    end

    a_node_response :
    assert property (lpm_upd_node_rsp_valid[level] |-> $past(
        upd_lpm_node_req_valid[level] && lpm_upd_node_req_ready[level], MAINT_READ_CYCLES
    ));

    a_maintenance_not_in_lookup_cycle :
    assert property (read |-> !lpm_upd_node_req_ready[level]);

    // registered ready
    a_ready_within_arbiter :
    assert property (lpm_upd_node_req_ready[level] |-> level_arb_ready[level]);

    a_ready_without_walk :
    assert property (lpm_init_done && !level_walk[level].valid |-> lpm_upd_node_req_ready[level]);

    a_ready_every_other_cycle :
    assert property (lpm_init_done && !lpm_upd_node_req_ready[level] |=>
                     lpm_upd_node_req_ready[level]);

    if (level >= LPM_IPV4_LEVELS) begin : g_ipv4_free
      a_ready_beside_ipv4 :
      assert property (lpm_init_done && !(level_walk[level].valid && level_walk[level].ipv6) |->
                       lpm_upd_node_req_ready[level]);
    end

    c_ready_low_without_read :
    cover property (lpm_init_done && level_walk[level].valid && !level_walk[level].read);
  end

  a_result_maintenance_not_in_lookup_cycle :
  assert property (hit_s26 |-> !lpm_upd_result_req_ready);

  a_result_ready_within_arbiter :
  assert property (lpm_upd_result_req_ready |-> result_arb_ready);

  a_result_ready_without_walk :
  assert property (lpm_init_done && !level_walk[LPM_LEVELS].valid |-> lpm_upd_result_req_ready);

  a_result_ready_every_other_cycle :
  assert property (lpm_init_done && !lpm_upd_result_req_ready |=> lpm_upd_result_req_ready);

  // verilator lint_on TICKCOUNT

endmodule

bind dmt_lpm_engine dmt_lpm_engine_checker u_dmt_lpm_engine_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .seq_lpm_lookup_valid    (seq_lpm_lookup_valid),
    .kb_lpm_key              (kb_lpm_key),
    .lpm_seq_hit             (lpm_seq_hit),
    .upd_lpm_node_req_valid  (upd_lpm_node_req_valid),
    .lpm_upd_node_req_ready  (lpm_upd_node_req_ready),
    .lpm_upd_node_rsp_valid  (lpm_upd_node_rsp_valid),
    .upd_lpm_result_req_valid(upd_lpm_result_req_valid),
    .lpm_upd_result_req_ready(lpm_upd_result_req_ready),
    .lpm_upd_result_rsp_valid(lpm_upd_result_rsp_valid),
    .upd_lpm_root_flip       (upd_lpm_root_flip),
    .upd_lpm_root_discard    (upd_lpm_root_discard),
    .upd_lpm_root_write      (upd_lpm_root_write),
    .lpm_init_done           (lpm_init_done),
    .level_walk              (level_walk),
    .hit_s26                 (u_result.hit_s26),
    .level_arb_ready         ({
      g_level[7].u_level.arb_maint_ready,
      g_level[6].u_level.arb_maint_ready,
      g_level[5].u_level.arb_maint_ready,
      g_level[4].u_level.arb_maint_ready,
      g_level[3].u_level.arb_maint_ready,
      g_level[2].u_level.arb_maint_ready,
      g_level[1].u_level.arb_maint_ready,
      g_level[0].u_level.arb_maint_ready
    }),
    .result_arb_ready        (u_result.result_arb_ready)
);
