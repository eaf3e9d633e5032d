module dmt_lpm_walk
  import dmt_pkg::*;
  import dmt_lpm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // route of the operation, held from start to the end of the operation
    input  logic                          update_walk_start,
    input  logic [     LPM_ADDRESS_W-1:0] update_walk_prefix,
    input  logic [       LPM_LEVEL_W-1:0] update_walk_target,
    input  logic [        LPM_STRIDE:0] update_walk_position,
    input  lpm_root_t                     update_walk_root,
    output logic                          walk_update_done,

    // single node reads through the copy units
    output logic                          walk_copy_read,
    output logic       [LPM_LEVEL_W-1:0]  walk_copy_read_level,
    output lpm_node_address_t             walk_copy_read_address,
    input  logic       [ LPM_LEVELS-1:0]  copy_walk_read_done,
    input  lpm_node_t  [ LPM_LEVELS-1:0]  copy_walk_read_data,

    // nodes rewritten by the operation replace the path nodes
    input logic      [LPM_LEVELS-1:0] update_walk_build,
    input lpm_node_t [LPM_LEVELS-1:0] update_walk_build_node,

    // pending path
    output logic                [LPM_LEVELS-1:0] walk_update_exists,
    output lpm_node_t           [LPM_LEVELS-1:0] walk_update_node,
    output lpm_node_address_t   [LPM_LEVELS-1:0] walk_update_array_base,
    output lpm_count_t          [LPM_LEVELS-1:0] walk_update_array_count,
    output lpm_count_t          [LPM_LEVELS-1:0] walk_update_array_rank,
    output lpm_result_address_t                  walk_update_result_base,
    output lpm_count_t                           walk_update_result_count,
    output lpm_count_t                           walk_update_result_rank,
    output logic                                 walk_update_result_present
);

  localparam int unsigned RANK_W = LPM_INTERNAL_W + 1;
  localparam int unsigned RANK_PARTS = RANK_W / LPM_CHUNK_W;
  localparam int unsigned POSITION_W = LPM_STRIDE + 1;

  typedef enum logic [2:0] {
    WALK_IDLE,
    WALK_ROOT,
    WALK_READ,
    WALK_READ_WAIT,
    WALK_RANK,
    WALK_COUNT,
    WALK_RANK_TAKE,
    WALK_DONE
  } state_e;

  state_e state_q;
  lpm_root_pointer_t root_pointer;
  logic [LPM_LEVEL_W-1:0] level_q;
  logic [LPM_STRIDE-1:0] walk_byte;

  // the rank needs only the bitmaps of the current node
  /* verilator lint_off UNUSEDSIGNAL */
  lpm_node_t current_q;
  /* verilator lint_on UNUSEDSIGNAL */
  lpm_node_t [LPM_LEVELS-1:0] node_q;
  logic [LPM_LEVELS-1:0] exists_q;
  lpm_node_address_t [LPM_LEVELS-1:0] array_base_q;
  lpm_count_t [LPM_LEVELS-1:0] array_count_q;
  lpm_count_t [LPM_LEVELS-1:0] array_rank_q;
  lpm_result_address_t result_base_q;
  lpm_count_t result_count_q;
  lpm_count_t result_rank_q;
  logic result_present_q;

  logic [RANK_W-1:0] rank_vector;
  logic [POSITION_W-1:0] rank_position;
  logic [RANK_W-1:0] rank_masked;
  logic [RANK_W-1:0] rank_vector_q;
  logic [POSITION_W-1:0] rank_position_q;
  lpm_part_t [RANK_PARTS-1:0] rank_below_q;
  lpm_part_t [RANK_PARTS-1:0] rank_all_q;
  logic rank_bit_q;
  lpm_count_t rank_below;
  lpm_count_t rank_all;
  logic at_target;

  assign root_pointer = update_walk_root.dirty ? update_walk_root.pending :
      update_walk_root.active;
  assign walk_byte = update_walk_prefix[LPM_ADDRESS_W-1-LPM_STRIDE*level_q-:LPM_STRIDE];
  assign at_target = level_q == update_walk_target;

  // steps
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= WALK_IDLE;
    end else begin
      case (state_q)
        WALK_IDLE: begin
          if (update_walk_start) begin
            state_q <= WALK_ROOT;
          end
        end
        WALK_ROOT: begin
          if (update_walk_root.ready) begin
            state_q <= root_pointer.valid ? WALK_READ : WALK_DONE;
          end
        end
        WALK_READ: state_q <= WALK_READ_WAIT;
        WALK_READ_WAIT: begin
          if (copy_walk_read_done[level_q]) begin
            state_q <= WALK_RANK;
          end
        end
        WALK_RANK: state_q <= WALK_COUNT;
        WALK_COUNT: state_q <= WALK_RANK_TAKE;
        WALK_RANK_TAKE: state_q <= (!at_target && rank_bit_q) ? WALK_READ : WALK_DONE;
        default: state_q <= WALK_IDLE;
      endcase
    end
  end

  assign walk_update_done = state_q == WALK_DONE;

  // node reads
  assign walk_copy_read = state_q == WALK_READ;
  assign walk_copy_read_level = level_q;
  assign walk_copy_read_address = array_base_q[level_q] +
      lpm_node_address_t'(array_rank_q[level_q]);

  // path registers
  always_ff @(posedge clk) begin
    case (state_q)
      WALK_IDLE: begin
        if (update_walk_start) begin
          exists_q         <= '0;
          result_count_q   <= '0;
          result_rank_q    <= '0;
          result_present_q <= 1'b0;
        end
        for (int k = 0; k < LPM_LEVELS; k++) begin
          if (update_walk_build[k]) begin
            node_q[k] <= update_walk_build_node[k];
          end
        end
      end
      WALK_ROOT: begin
        level_q          <= '0;
        array_base_q[0]  <= lpm_node_address_t'(root_pointer.node);
        array_rank_q[0]  <= '0;
        array_count_q[0] <= lpm_count_t'(root_pointer.valid);
      end
      WALK_READ_WAIT: begin
        if (copy_walk_read_done[level_q]) begin
          node_q[level_q]   <= copy_walk_read_data[level_q];
          current_q         <= copy_walk_read_data[level_q];
          exists_q[level_q] <= 1'b1;
          if (at_target) begin
            result_base_q <= copy_walk_read_data[level_q].result_base;
          end
        end
      end
      WALK_RANK_TAKE: begin
        if (at_target) begin
          result_count_q   <= rank_all;
          result_rank_q    <= rank_below;
          result_present_q <= rank_bit_q;
        end else begin
          level_q                  <= level_q + 1'b1;
          array_base_q[level_q+1]  <= current_q.child_base;
          array_count_q[level_q+1] <= rank_all;
          array_rank_q[level_q+1]  <= rank_below;
        end
      end
      default: begin
      end
    endcase
  end

  // rank in three steps: the bitmap, its chunk counts, then their sums
  assign rank_vector = at_target ? RANK_W'(current_q.internal) : RANK_W'(current_q.external);
  assign rank_position = at_target ? update_walk_position : POSITION_W'(walk_byte);

  always_ff @(posedge clk) begin
    if (state_q == WALK_RANK) begin
      rank_vector_q   <= rank_vector;
      rank_position_q <= rank_position;
    end
  end

  always_comb begin
    for (int i = 0; i < RANK_W; i++) begin
      rank_masked[i] = rank_vector_q[i] && (i < int'(rank_position_q));
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == WALK_COUNT) begin
      for (int part = 0; part < RANK_PARTS; part++) begin
        rank_below_q[part] <= count_ones(rank_masked[part*LPM_CHUNK_W+:LPM_CHUNK_W]);
        rank_all_q[part]   <= count_ones(rank_vector_q[part*LPM_CHUNK_W+:LPM_CHUNK_W]);
      end
      rank_bit_q <= rank_vector_q[rank_position_q];
    end
  end

  always_comb begin
    rank_below = '0;
    rank_all   = '0;
    for (int part = 0; part < RANK_PARTS; part++) begin
      rank_below = rank_below + lpm_count_t'(rank_below_q[part]);
      rank_all   = rank_all + lpm_count_t'(rank_all_q[part]);
    end
  end

  assign walk_update_exists = exists_q;
  assign walk_update_node = node_q;
  assign walk_update_array_base = array_base_q;
  assign walk_update_array_count = array_count_q;
  assign walk_update_array_rank = array_rank_q;
  assign walk_update_result_base = result_base_q;
  assign walk_update_result_count = result_count_q;
  assign walk_update_result_rank = result_rank_q;
  assign walk_update_result_present = result_present_q;

endmodule
