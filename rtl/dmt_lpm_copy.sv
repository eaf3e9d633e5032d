module dmt_lpm_copy
  import dmt_pkg::*;
  import dmt_lpm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // single node reads of the walk
    input  logic                             walk_copy_read,
    input  logic              [LPM_LEVEL_W-1:0] walk_copy_read_level,
    input  lpm_node_address_t                walk_copy_read_address,
    output logic              [ LPM_LEVELS-1:0] copy_walk_read_done,
    output lpm_node_t         [ LPM_LEVELS-1:0] copy_walk_read_data,

    // route and pending path
    input logic                                 update_copy_delete,
    input logic                [LPM_ADDRESS_W-1:0] update_copy_prefix,
    input logic                [  LPM_LEVEL_W-1:0] update_copy_target,
    input logic                [     LPM_STRIDE:0] update_copy_position,
    input action_t                              update_copy_action,
    input logic                [   LPM_LEVELS-1:0] update_copy_exists,
    input lpm_node_t           [   LPM_LEVELS-1:0] update_copy_node,
    input lpm_node_address_t   [   LPM_LEVELS-1:0] update_copy_array_base,
    input lpm_result_address_t                     update_copy_result_base,

    // plan and blocks
    input logic                [LPM_MEMORIES-1:0] update_copy_job,
    input lpm_cow_kind_e       [LPM_MEMORIES-1:0] update_copy_kind,
    input lpm_count_t          [LPM_MEMORIES-1:0] update_copy_count,
    input lpm_count_t          [LPM_MEMORIES-1:0] update_copy_rank,
    input logic                [LPM_MEMORIES-1:0] update_copy_allocate,
    input lpm_result_address_t [LPM_MEMORIES-1:0] update_copy_base,
    input logic                [LPM_MEMORIES-1:0] update_copy_removed,
    input logic                [  LPM_LEVELS-1:0] update_copy_node_removed,

    // nodes as written, and the copies
    output lpm_node_t [LPM_LEVELS-1:0] copy_update_node,
    input  logic                       update_copy_start,
    output logic                       copy_update_done,

    // engine
    output logic              [LPM_LEVELS-1:0] upd_lpm_node_req_valid,
    input  logic              [LPM_LEVELS-1:0] lpm_upd_node_req_ready,
    output lpm_node_req_t     [LPM_LEVELS-1:0] upd_lpm_node_req,
    input  logic              [LPM_LEVELS-1:0] lpm_upd_node_rsp_valid,
    input  lpm_node_t         [LPM_LEVELS-1:0] lpm_upd_node_rsp,
    output logic                               upd_lpm_result_req_valid,
    input  logic                               lpm_upd_result_req_ready,
    output lpm_result_req_t                    upd_lpm_result_req,
    input  logic                               lpm_upd_result_rsp_valid,
    input  action_t                            lpm_upd_result_rsp,
    output logic                               upd_lpm_root_write,
    output lpm_root_pointer_t                  upd_lpm_root_pending
);

  lpm_node_address_t [LPM_LEVELS-1:0] base_after;
  lpm_result_address_t result_base_after;
  lpm_result_address_t [LPM_MEMORIES-1:0] source;
  lpm_result_address_t [LPM_MEMORIES-1:0] target;

  logic [LPM_MEMORIES-1:0] start_q;
  logic [LPM_MEMORIES-1:0] wait_q;
  lpm_cow_kind_e [LPM_MEMORIES-1:0] kind_q;
  lpm_result_address_t [LPM_MEMORIES-1:0] source_q;
  lpm_result_address_t [LPM_MEMORIES-1:0] target_q;
  lpm_count_t [LPM_MEMORIES-1:0] count_q;
  lpm_count_t [LPM_MEMORIES-1:0] rank_q;
  logic [LPM_MEMORIES-1:0] done;
  logic finished;
  logic done_q;
  lpm_root_pointer_t root_pending_q;

  logic [LPM_LEVELS-1:0] node_write;
  lpm_node_address_t [LPM_LEVELS-1:0] node_address;
  // the result copy never hands back a single read
  /* verilator lint_off UNUSEDSIGNAL */
  action_t result_read;
  /* verilator lint_on UNUSEDSIGNAL */
  logic result_write;
  lpm_result_address_t result_address;
  action_t result_data;

  // block bases after the allocation
  always_comb begin
    for (int k = 0; k < LPM_LEVELS; k++) begin
      base_after[k] = update_copy_allocate[k] ?
          lpm_node_address_t'(update_copy_base[k]) : update_copy_array_base[k];
    end
    result_base_after = update_copy_allocate[LPM_RESULT_MEMORY] ?
        update_copy_base[LPM_RESULT_MEMORY] : update_copy_result_base;
  end

  // nodes of the path as they are written
  always_comb begin
    for (int k = 0; k < LPM_LEVELS; k++) begin
      logic [LPM_STRIDE-1:0] key_byte;
      key_byte = update_copy_prefix[LPM_ADDRESS_W-1-LPM_STRIDE*k-:LPM_STRIDE];
      copy_update_node[k] = update_copy_exists[k] ? update_copy_node[k] : '0;
      if (k == int'(update_copy_target)) begin
        copy_update_node[k].internal[update_copy_position] = !update_copy_delete;
        copy_update_node[k].result_base = update_copy_removed[LPM_RESULT_MEMORY] ? '0 :
            result_base_after;
      end else if (k < int'(update_copy_target)) begin
        if (!update_copy_delete && !update_copy_exists[k+1]) begin
          copy_update_node[k].external[key_byte] = 1'b1;
          copy_update_node[k].child_base = base_after[k+1];
        end else if (update_copy_delete && update_copy_node_removed[k+1]) begin
          copy_update_node[k].external[key_byte] = 1'b0;
          copy_update_node[k].child_base = update_copy_removed[k+1] ? '0 : base_after[k+1];
        end else begin
          copy_update_node[k].child_base = base_after[k+1];
        end
      end
    end
  end

  // copy jobs; a job of no entries only writes the new one, at the target
  always_comb begin
    for (int m = 0; m < LPM_MEMORIES; m++) begin
      if (m == LPM_RESULT_MEMORY) begin
        target[m] = result_base_after;
        source[m] = update_copy_result_base;
      end else begin
        target[m] = LPM_RESULT_ADDRESS_W'(base_after[m]);
        source[m] = LPM_RESULT_ADDRESS_W'(update_copy_array_base[m]);
      end
      if (update_copy_count[m] == '0) begin
        source[m] = target[m];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q <= '0;
      wait_q  <= '0;
    end else begin
      start_q <= '0;
      if (walk_copy_read) begin
        start_q <= LPM_MEMORIES'(1) << walk_copy_read_level;
      end else if (update_copy_start) begin
        start_q <= update_copy_job;
        wait_q  <= update_copy_job;
      end else begin
        wait_q <= wait_q & ~done;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (walk_copy_read) begin
      kind_q[walk_copy_read_level]   <= COW_READ;
      source_q[walk_copy_read_level] <= LPM_RESULT_ADDRESS_W'(walk_copy_read_address);
    end else if (update_copy_start) begin
      kind_q   <= update_copy_kind;
      source_q <= source;
      target_q <= target;
      count_q  <= update_copy_count;
      rank_q   <= update_copy_rank;
    end
  end

  // end of the copies, with the root write when level 0 moved or went
  assign finished = wait_q != '0 && (wait_q & ~done) == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 1'b0;
    end else begin
      done_q <= finished || (update_copy_start && update_copy_job == '0);
    end
  end

  always_ff @(posedge clk) begin
    if (update_copy_start) begin
      root_pending_q.valid <= !update_copy_removed[0];
      root_pending_q.node  <= update_copy_removed[0] ? '0 :
          base_after[0][LPM_LEVEL0_ADDRESS_W-1:0];
    end
  end

  assign copy_update_done = done_q;
  assign upd_lpm_root_write = done_q && (update_copy_allocate[0] || update_copy_removed[0]);
  assign upd_lpm_root_pending = root_pending_q;

  // one copy unit per memory
  for (genvar k = 0; k < LPM_LEVELS; k++) begin : g_node
    dmt_lpm_cow #(
        .DATA_W   (LPM_NODE_W),
        .ADDRESS_W(LPM_NODE_ADDRESS_W)
    ) u_cow (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .update_cow_start      (start_q[k]),
        .update_cow_kind       (kind_q[k]),
        .update_cow_source     (source_q[k][LPM_NODE_ADDRESS_W-1:0]),
        .update_cow_target     (target_q[k][LPM_NODE_ADDRESS_W-1:0]),
        .update_cow_count      (count_q[k]),
        .update_cow_rank       (rank_q[k]),
        .update_cow_data       (update_copy_node[k]),
        .cow_update_done       (done[k]),
        .cow_update_read_data  (copy_walk_read_data[k]),
        .cow_memory_req_valid  (upd_lpm_node_req_valid[k]),
        .memory_cow_req_ready  (lpm_upd_node_req_ready[k]),
        .cow_memory_req_write  (node_write[k]),
        .cow_memory_req_address(node_address[k]),
        .cow_memory_req_data   (upd_lpm_node_req[k].node),
        .memory_cow_rsp_valid  (lpm_upd_node_rsp_valid[k]),
        .memory_cow_rsp_data   (lpm_upd_node_rsp[k])
    );

    assign upd_lpm_node_req[k].write   = node_write[k];
    assign upd_lpm_node_req[k].address = node_address[k];
  end

  assign copy_walk_read_done = done[LPM_LEVELS-1:0];

  dmt_lpm_cow #(
      .DATA_W   (ACTION_W),
      .ADDRESS_W(LPM_RESULT_ADDRESS_W)
  ) u_result_cow (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .update_cow_start      (start_q[LPM_RESULT_MEMORY]),
      .update_cow_kind       (kind_q[LPM_RESULT_MEMORY]),
      .update_cow_source     (source_q[LPM_RESULT_MEMORY]),
      .update_cow_target     (target_q[LPM_RESULT_MEMORY]),
      .update_cow_count      (count_q[LPM_RESULT_MEMORY]),
      .update_cow_rank       (rank_q[LPM_RESULT_MEMORY]),
      .update_cow_data       (update_copy_action),
      .cow_update_done       (done[LPM_RESULT_MEMORY]),
      .cow_update_read_data  (result_read),
      .cow_memory_req_valid  (upd_lpm_result_req_valid),
      .memory_cow_req_ready  (lpm_upd_result_req_ready),
      .cow_memory_req_write  (result_write),
      .cow_memory_req_address(result_address),
      .cow_memory_req_data   (result_data),
      .memory_cow_rsp_valid  (lpm_upd_result_rsp_valid),
      .memory_cow_rsp_data   (lpm_upd_result_rsp)
  );

  assign upd_lpm_result_req = '{write: result_write, address: result_address, action: result_data};

endmodule
