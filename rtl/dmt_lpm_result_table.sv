module dmt_lpm_result_table
  import dmt_pkg::*;
  import dmt_lpm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic root_result_init_done,
    input logic root_result_clear_next,

    // lookup
    // the last level hands on no child, only its match and the best one
    /* verilator lint_off UNUSEDSIGNAL */
    input  lpm_walk_t level_result_walk_s26,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      level_result_read_next,
    output logic      lpm_seq_hit,
    output action_t   lpm_seq_action,

    // result memory
    input  logic            upd_lpm_result_req_valid,
    output logic            lpm_upd_result_req_ready,
    input  lpm_result_req_t upd_lpm_result_req,
    output logic            lpm_upd_result_rsp_valid,
    output action_t         lpm_upd_result_rsp
);

  lpm_result_address_t                result_sum_s26;
  logic                               hit_s26;
  lpm_result_address_t                result_index_s26;
  logic                               hit_s27;
  // read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                               result_arb_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                               result_ready_q;
  logic                               result_ram_request;
  logic                               result_ram_write;
  lpm_result_address_t                result_ram_address;
  logic                               result_ram_lane_enable;
  logic                [ACTION_W-1:0] result_ram_write_data;
  logic                [ACTION_W-1:0] result_read_data;

  // result read issue: the last level's match is resolved here
  always_comb begin
    result_sum_s26 = level_result_walk_s26.result_base;
    for (int i = 0; i < LPM_RESULT_PARTS; i++) begin
      result_sum_s26 = result_sum_s26 + LPM_RESULT_ADDRESS_W'(level_result_walk_s26.result_rank[i]);
    end
  end

  assign hit_s26 = level_result_walk_s26.valid &&
      (level_result_walk_s26.match || level_result_walk_s26.best_valid);
  assign result_index_s26 = level_result_walk_s26.match ? result_sum_s26 :
      level_result_walk_s26.best_index;

  dmt_slot_arbiter #(
      .ADDRESS_W  (LPM_RESULT_ADDRESS_W),
      .LANES      (1),
      .LANE_W     (ACTION_W),
      .READ_CYCLES(MAINT_READ_CYCLES)
  ) u_result_arbiter (
      .clk                  (clk),
      .rst_n                (rst_n),
      .init_arb_clear       (!root_result_init_done),
      .lookup_arb_read      (hit_s26),
      .lookup_arb_address   (result_index_s26),
      .maint_arb_valid      (upd_lpm_result_req_valid && result_ready_q),
      .arb_maint_ready      (result_arb_ready),
      .maint_arb_write      (upd_lpm_result_req.write),
      .maint_arb_address    (upd_lpm_result_req.address),
      .maint_arb_lane_enable(1'b1),
      .maint_arb_write_data (upd_lpm_result_req.action),
      .arb_maint_rsp_valid  (lpm_upd_result_rsp_valid),
      .arb_ram_request      (result_ram_request),
      .arb_ram_write        (result_ram_write),
      .arb_ram_address      (result_ram_address),
      .arb_ram_lane_enable  (result_ram_lane_enable),
      .arb_ram_write_data   (result_ram_write_data)
  );

  // Ready is registered from the clear and the walk of the next cycle. It is
  // also low for a walk that read a node of the last level and misses, because
  // that match is found too late.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_ready_q <= 1'b0;
    end else begin
      result_ready_q <= !root_result_clear_next && !level_result_read_next;
    end
  end

  assign lpm_upd_result_req_ready = result_ready_q;

  dmt_ram_sp #(
      .DEPTH (LPM_RESULTS),
      .LANE_W(ACTION_W),
      .LANES (1)
  ) u_result_ram (
      .clk            (clk),
      .ram_request    (result_ram_request),
      .ram_write      (result_ram_write),
      .ram_address    (result_ram_address),
      .ram_lane_enable(result_ram_lane_enable),
      .ram_write_data (result_ram_write_data),
      .ram_read_data  (result_read_data)
  );

  assign lpm_upd_result_rsp = action_t'(result_read_data);

  // hit and action, the action straight from the memory output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_s27     <= 1'b0;
      lpm_seq_hit <= 1'b0;
    end else begin
      hit_s27     <= hit_s26;
      lpm_seq_hit <= hit_s27;
    end
  end

  assign lpm_seq_action = lpm_seq_hit ? action_t'(result_read_data) : '0;

endmodule
