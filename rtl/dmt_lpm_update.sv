// a route command uses its header, three payload beats and the framing flag,
// and a route walk write only the flags and the block list of its entry
/* verilator lint_off UNUSEDSIGNAL */
module dmt_lpm_update
  import dmt_pkg::*;
  import dmt_lpm_pkg::*;
#(
    // managed part of each table, a power of two no larger than the default
    parameter int unsigned LEVEL0_NODES = LPM_LEVEL0_NODES,
    parameter int unsigned LEVEL_NODES  = LPM_LEVEL_NODES,
    parameter int unsigned RESULTS      = LPM_RESULTS
) (
    input logic clk,
    input logic rst_n,

    // route operation
    input  logic        upd_lpm_start,
    input  command_t    upd_lpm_command,
    input  logic        upd_lpm_log_full,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        lpm_upd_idle,
    output logic        lpm_upd_done,
    output status_e     lpm_upd_status,
    output logic        lpm_upd_log_append,
    output log_record_t lpm_upd_log_record,

    // sweep and rollback
    input  logic        upd_lpm_walk_valid,
    output logic        lpm_upd_walk_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  walk_write_t upd_lpm_walk_write,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        bundle_lpm_flip,
    input  logic        bundle_lpm_discard,
    output logic        lpm_upd_releasing,

    // node memories of the engine
    output logic          [LPM_LEVELS-1:0] upd_lpm_node_req_valid,
    input  logic          [LPM_LEVELS-1:0] lpm_upd_node_req_ready,
    output lpm_node_req_t [LPM_LEVELS-1:0] upd_lpm_node_req,
    input  logic          [LPM_LEVELS-1:0] lpm_upd_node_rsp_valid,
    input  lpm_node_t     [LPM_LEVELS-1:0] lpm_upd_node_rsp,

    // result memory of the engine
    output logic            upd_lpm_result_req_valid,
    input  logic            lpm_upd_result_req_ready,
    output lpm_result_req_t upd_lpm_result_req,
    input  logic            lpm_upd_result_rsp_valid,
    input  action_t         lpm_upd_result_rsp,

    // roots of the engine
    output lpm_root_index_t   upd_lpm_root_index,
    input  lpm_root_t         lpm_upd_root,
    output logic              upd_lpm_root_write,
    output lpm_root_pointer_t upd_lpm_root_pending,
    output logic              upd_lpm_root_flip,
    output logic              upd_lpm_root_discard,

    // status
    output logic [LPM_ROUTE_COUNT_W-1:0]                       lpm_upd_route_count,
    output logic [       LPM_LEVELS-1:0][LPM_FREE_COUNT_W-1:0] lpm_upd_free_nodes,
    output logic [ LPM_FREE_COUNT_W-1:0]                       lpm_upd_free_results
);

  localparam int unsigned VRF_W = 8;
  localparam int unsigned MEMORIES = LPM_MEMORIES;
  localparam int unsigned RESULT_MEMORY = LPM_RESULT_MEMORY;
  localparam int unsigned POSITION_W = LPM_STRIDE + 1;
  localparam table_id_t ROUTE_TABLE = TABLE_ID_W'(3);
  localparam logic [LPM_LENGTH_W-1:0] IPV4_LENGTH_MAX = LPM_LENGTH_W'(LPM_IPV4_LENGTH_MAX);
  localparam logic [LPM_LENGTH_W-1:0] IPV6_LENGTH_MAX = LPM_LENGTH_W'(LPM_IPV6_LENGTH_MAX);

  typedef enum logic [3:0] {
    UPDATE_IDLE,
    UPDATE_CHECK,
    UPDATE_WALK,
    UPDATE_JUDGE,
    UPDATE_QUERY,
    UPDATE_PLAN,
    UPDATE_ALLOCATE,
    UPDATE_ALLOCATE_WAIT,
    UPDATE_RELEASE,
    UPDATE_BUILD,
    UPDATE_WRITE,
    UPDATE_WRITE_WAIT,
    UPDATE_FINISH
  } state_e;

  typedef struct packed {
    logic [8:0]              reserved_high;
    logic [LPM_LENGTH_W-1:0] length;
    logic [6:0]              reserved_low;
    logic                    family;
    logic [VRF_W-1:0]        vrf;
  } route_argument_t;

  typedef struct packed {
    logic [AXIS_W-ACTION_PTR_W-TABLE_ID_W-1:0] reserved;
    table_id_t                                 goto_table;
    action_ptr_t                               action_ptr;
  } action_beat_1_t;

  typedef struct packed {
    metadata_t meta_mask;
    metadata_t meta_value;
  } action_beat_2_t;

  // command; reserved fields and beats past the route are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  cmd_header_t header;
  route_argument_t argument;
  action_beat_1_t action_beat_1;
  /* verilator lint_on UNUSEDSIGNAL */
  action_beat_2_t action_beat_2;
  logic command_add;
  logic command_bad;
  logic [LPM_ADDRESS_W-1:0] command_prefix;

  state_e state_q;
  status_e status_q;
  logic delete_q;
  logic bad_q;
  logic log_full_q;
  lpm_root_index_t root_index_q;
  logic [LPM_LENGTH_W-1:0] length_q;
  logic [LPM_ADDRESS_W-1:0] prefix_q;
  action_t action_q;
  logic [LPM_LEVEL_W-1:0] target;
  logic [LPM_LENGTH_W-1:0] relative;
  logic [LPM_STRIDE-1:0] target_byte;
  logic [POSITION_W-1:0] position;
  logic [LPM_LEVEL_W-1:0] target_q;
  logic [POSITION_W-1:0] position_q;

  // pending path
  logic walk_start;
  logic walk_done;
  logic copy_read;
  logic [LPM_LEVEL_W-1:0] copy_read_level;
  lpm_node_address_t copy_read_address;
  logic [LPM_LEVELS-1:0] copy_read_done;
  lpm_node_t [LPM_LEVELS-1:0] copy_read_data;
  logic [LPM_LEVELS-1:0] walk_build;
  lpm_node_t [LPM_LEVELS-1:0] node_new;
  logic [LPM_LEVELS-1:0] exists;
  lpm_node_t [LPM_LEVELS-1:0] path_node;
  lpm_node_address_t [LPM_LEVELS-1:0] array_base;
  lpm_count_t [LPM_LEVELS-1:0] array_count;
  lpm_count_t [LPM_LEVELS-1:0] array_rank;
  lpm_result_address_t result_base;
  lpm_count_t result_count;
  lpm_count_t result_rank;
  logic result_present;

  // plan
  logic [LPM_LEVELS-1:0] internal_empty;
  logic [LPM_LEVELS-1:0] external_empty;
  logic [LPM_LEVELS-1:0] plan_job;
  lpm_cow_kind_e [LPM_LEVELS-1:0] plan_job_kind;
  lpm_count_t [LPM_LEVELS-1:0] plan_job_count;
  lpm_count_t [LPM_LEVELS-1:0] plan_job_rank;
  logic [LPM_LEVELS-1:0] plan_allocate;
  lpm_order_t [LPM_LEVELS-1:0] plan_allocate_order;
  logic [LPM_LEVELS-1:0] plan_retire;
  lpm_order_t [LPM_LEVELS-1:0] plan_retire_order;
  logic [LPM_LEVELS-1:0] plan_removed;
  logic [LPM_LEVELS-1:0] plan_node_removed;
  logic plan_result_job;
  lpm_cow_kind_e plan_result_kind;
  logic plan_result_allocate;
  lpm_order_t plan_result_allocate_order;
  logic plan_result_retire;
  lpm_order_t plan_result_retire_order;
  logic plan_result_removed;

  logic [MEMORIES-1:0] job_q;
  lpm_cow_kind_e [MEMORIES-1:0] job_kind_q;
  lpm_count_t [MEMORIES-1:0] job_count_q;
  lpm_count_t [MEMORIES-1:0] job_rank_q;
  logic [MEMORIES-1:0] allocate_q;
  lpm_order_t [MEMORIES-1:0] allocate_order_q;
  logic [MEMORIES-1:0] retire_q;
  lpm_order_t [MEMORIES-1:0] retire_order_q;
  logic [MEMORIES-1:0] removed_q;
  logic [LPM_LEVELS-1:0] node_removed_q;

  // free space of every memory
  logic space_start;
  logic space_keep;
  logic space_release;
  logic [MEMORIES-1:0] space_settled;
  logic [MEMORIES-1:0] space_ok;
  logic [MEMORIES-1:0] space_ready;
  lpm_result_address_t [MEMORIES-1:0] space_base;
  lpm_order_t [MEMORIES-1:0] space_block_order;
  logic [MEMORIES-1:0] space_reserve;
  logic [MEMORIES-1:0] space_trimmed;
  logic [MEMORIES-1:0] space_private;
  logic space_query;
  lpm_result_address_t [MEMORIES-1:0] query_base;
  logic [MEMORIES-1:0] space_walk_ready;
  logic [MEMORIES-1:0] space_releasing;
  logic walk_end;

  // allocators; the bases are watched by the bound checker
  logic [MEMORIES-1:0] alloc_ready;
  logic [MEMORIES-1:0] alloc_request;
  lpm_order_t [MEMORIES-1:0] alloc_order;
  logic [MEMORIES-1:0] alloc_done;
  logic [MEMORIES-1:0] alloc_ok;
  /* verilator lint_off UNUSEDSIGNAL */
  lpm_result_address_t [MEMORIES-1:0] alloc_base;
  lpm_result_address_t [MEMORIES-1:0] alloc_free_base;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [MEMORIES-1:0] alloc_free_ready;
  logic [MEMORIES-1:0] alloc_free;
  lpm_order_t [MEMORIES-1:0] alloc_free_order;
  logic [MEMORIES-1:0][LPM_FREE_COUNT_W-1:0] free_count;

  // copies
  logic copy_start;
  logic copy_done;

  // walk records and counts
  lpm_blocks_t walk_blocks;
  logic walk_accept;
  logic walk_sweep;
  logic [MEMORIES-1:0] walk_allocated;
  lpm_order_t [MEMORIES-1:0] walk_allocated_order;
  lpm_result_address_t [MEMORIES-1:0] walk_allocated_base;
  logic [MEMORIES-1:0] walk_retired;
  lpm_order_t [MEMORIES-1:0] walk_retired_order;
  lpm_result_address_t [MEMORIES-1:0] walk_retired_base;
  lpm_blocks_t record_blocks;
  logic [LPM_ROUTE_COUNT_W-1:0] routes_committed_q;
  logic [LPM_ROUTE_COUNT_W-1:0] routes_new_q;

  // command fields
  assign header = upd_lpm_command.header;
  assign argument = route_argument_t'(header.argument);
  assign action_beat_1 = action_beat_1_t'(upd_lpm_command.payload[0]);
  assign action_beat_2 = action_beat_2_t'(upd_lpm_command.payload[1]);
  assign command_add = header.opcode == OP_ROUTE_ADD;
  assign command_prefix = (command_add ? upd_lpm_command.payload[2] : upd_lpm_command.payload[0]) &
      ~({LPM_ADDRESS_W{1'b1}} >> argument.length);

  // malformed: framing, table, opcode, length past the family, goto not later
  assign command_bad = upd_lpm_command.framing_error || header.table_id != ROUTE_TABLE ||
      (header.opcode != OP_ROUTE_ADD && header.opcode != OP_ROUTE_DELETE) ||
      argument.length > (argument.family ? IPV6_LENGTH_MAX : IPV4_LENGTH_MAX) ||
      (command_add && !(action_beat_1.goto_table > ROUTE_TABLE &&
      (action_beat_1.goto_table == TABLE_END ||
       action_beat_1.goto_table < TABLE_ID_W'(TABLE_COUNT))));

  // the root index is reset because the engine reads the root it names from
  // the first cycle on
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      root_index_q <= '0;
    end else if (state_q == UPDATE_IDLE && upd_lpm_start) begin
      root_index_q <= {argument.vrf, argument.family};
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == UPDATE_IDLE && upd_lpm_start) begin
      delete_q <= !command_add;
      bad_q <= command_bad;
      log_full_q <= upd_lpm_log_full;
      length_q <= argument.length;
      prefix_q <= command_prefix;
      action_q <= '{
          goto_table: action_beat_1.goto_table,
          meta_value: action_beat_2.meta_value,
          meta_mask: action_beat_2.meta_mask,
          action_ptr: action_beat_1.action_ptr
      };
    end
  end

  // target level and the internal bit of the prefix
  always_comb begin
    target = (length_q == '0) ? '0 : LPM_LEVEL_W'((length_q - 1'b1) >> 3);
    relative = length_q - (LPM_LENGTH_W'(target) << 3);
    target_byte = prefix_q[LPM_ADDRESS_W-1-LPM_STRIDE*target-:LPM_STRIDE];
    position = POSITION_W'((1 << relative) - 1) +
        POSITION_W'(int'(target_byte) >> (LPM_STRIDE - int'(relative)));
  end

  always_ff @(posedge clk) begin
    if (state_q == UPDATE_CHECK) begin
      target_q   <= target;
      position_q <= position;
    end
  end

  // operation steps
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q  <= UPDATE_IDLE;
      status_q <= STATUS_OK;
    end else begin
      case (state_q)
        UPDATE_IDLE: begin
          if (upd_lpm_start) begin
            state_q <= UPDATE_CHECK;
          end
        end
        UPDATE_CHECK: begin
          state_q  <= UPDATE_WALK;
          status_q <= STATUS_OK;
          if (bad_q) begin
            status_q <= STATUS_BAD_COMMAND;
            state_q  <= UPDATE_FINISH;
          end else if (log_full_q) begin
            status_q <= STATUS_LOG_FULL;
            state_q  <= UPDATE_FINISH;
          end
        end
        UPDATE_WALK: begin
          if (walk_done) begin
            state_q <= UPDATE_JUDGE;
          end
        end
        UPDATE_JUDGE: begin
          state_q <= UPDATE_QUERY;
          if (!delete_q && exists[target_q] && result_present) begin
            status_q <= STATUS_DUPLICATE;
            state_q  <= UPDATE_FINISH;
          end else if (delete_q && !(exists[target_q] && result_present)) begin
            status_q <= STATUS_NOT_FOUND;
            state_q  <= UPDATE_FINISH;
          end
        end
        UPDATE_QUERY: state_q <= UPDATE_PLAN;
        UPDATE_PLAN: state_q <= UPDATE_ALLOCATE;
        UPDATE_ALLOCATE: begin
          if (&space_ready) begin
            state_q <= UPDATE_ALLOCATE_WAIT;
          end
        end
        UPDATE_ALLOCATE_WAIT: begin
          if (&space_settled) begin
            state_q <= (&space_ok) ? UPDATE_BUILD : UPDATE_RELEASE;
          end
        end
        UPDATE_RELEASE: begin
          if (&space_ready) begin
            status_q <= STATUS_NO_RESOURCES;
            state_q  <= UPDATE_FINISH;
          end
        end
        UPDATE_BUILD: state_q <= UPDATE_WRITE;
        UPDATE_WRITE: state_q <= UPDATE_WRITE_WAIT;
        UPDATE_WRITE_WAIT: begin
          if (copy_done) begin
            state_q <= UPDATE_FINISH;
          end
        end
        default: state_q <= UPDATE_IDLE;
      endcase
    end
  end

  assign lpm_upd_idle = state_q == UPDATE_IDLE;
  assign lpm_upd_done = state_q == UPDATE_FINISH;
  assign lpm_upd_status = status_q;
  assign lpm_upd_log_append = lpm_upd_done && status_q == STATUS_OK;

  // walk of the pending path
  assign upd_lpm_root_index = root_index_q;
  assign walk_start = state_q == UPDATE_CHECK && !bad_q && !log_full_q;

  dmt_lpm_walk u_walk (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .update_walk_start         (walk_start),
      .update_walk_prefix        (prefix_q),
      .update_walk_target        (target_q),
      .update_walk_position      (position_q),
      .update_walk_root          (lpm_upd_root),
      .walk_update_done          (walk_done),
      .walk_copy_read            (copy_read),
      .walk_copy_read_level      (copy_read_level),
      .walk_copy_read_address    (copy_read_address),
      .copy_walk_read_done       (copy_read_done),
      .copy_walk_read_data       (copy_read_data),
      .update_walk_build         (walk_build),
      .update_walk_build_node    (node_new),
      .walk_update_exists        (exists),
      .walk_update_node          (path_node),
      .walk_update_array_base    (array_base),
      .walk_update_array_count   (array_count),
      .walk_update_array_rank    (array_rank),
      .walk_update_result_base   (result_base),
      .walk_update_result_count  (result_count),
      .walk_update_result_rank   (result_rank),
      .walk_update_result_present(result_present)
  );

  // plan of the blocks to copy, allocate and retire
  for (genvar k = 0; k < LPM_LEVELS; k++) begin : g_empty
    assign internal_empty[k] = path_node[k].internal == '0;
    assign external_empty[k] = path_node[k].external == '0;
  end

  dmt_lpm_plan u_plan (
      .walk_plan_delete               (delete_q),
      .walk_plan_target               (target_q),
      .walk_plan_exists               (exists),
      .walk_plan_array_count          (array_count),
      .walk_plan_array_rank           (array_rank),
      .walk_plan_array_private        (space_private[LPM_LEVELS-1:0]),
      .walk_plan_internal_empty       (internal_empty),
      .walk_plan_external_empty       (external_empty),
      .walk_plan_result_count         (result_count),
      .walk_plan_result_private       (space_private[RESULT_MEMORY]),
      .plan_walk_job                  (plan_job),
      .plan_walk_job_kind             (plan_job_kind),
      .plan_walk_job_count            (plan_job_count),
      .plan_walk_job_rank             (plan_job_rank),
      .plan_walk_allocate             (plan_allocate),
      .plan_walk_allocate_order       (plan_allocate_order),
      .plan_walk_retire               (plan_retire),
      .plan_walk_retire_order         (plan_retire_order),
      .plan_walk_removed              (plan_removed),
      .plan_walk_node_removed         (plan_node_removed),
      .plan_walk_result_job           (plan_result_job),
      .plan_walk_result_kind          (plan_result_kind),
      .plan_walk_result_allocate      (plan_result_allocate),
      .plan_walk_result_allocate_order(plan_result_allocate_order),
      .plan_walk_result_retire        (plan_result_retire),
      .plan_walk_result_retire_order  (plan_result_retire_order),
      .plan_walk_result_removed       (plan_result_removed)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_q          <= '0;
      allocate_q     <= '0;
      retire_q       <= '0;
      removed_q      <= '0;
      node_removed_q <= '0;
    end else if (state_q == UPDATE_CHECK) begin
      job_q          <= '0;
      allocate_q     <= '0;
      retire_q       <= '0;
      removed_q      <= '0;
      node_removed_q <= '0;
    end else if (state_q == UPDATE_PLAN) begin
      job_q          <= {plan_result_job, plan_job};
      allocate_q     <= {plan_result_allocate, plan_allocate};
      retire_q       <= {plan_result_retire, plan_retire};
      removed_q      <= {plan_result_removed, plan_removed};
      node_removed_q <= plan_node_removed;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == UPDATE_PLAN) begin
      job_kind_q       <= {plan_result_kind, plan_job_kind};
      job_count_q      <= {result_count, plan_job_count};
      job_rank_q       <= {result_rank, plan_job_rank};
      allocate_order_q <= {plan_result_allocate_order, plan_allocate_order};
      retire_order_q   <= {plan_result_retire_order, plan_retire_order};
    end
  end

  // allocation in every memory at once; one failure gives back every block
  assign space_start = state_q == UPDATE_ALLOCATE && (&space_ready);
  assign space_keep = state_q == UPDATE_ALLOCATE_WAIT && (&space_settled) && (&space_ok);
  assign space_release = state_q == UPDATE_ALLOCATE_WAIT && (&space_settled) && !(&space_ok);

  // private marks of the path arrays, read in two cycles for the plan
  assign space_query = state_q == UPDATE_JUDGE;

  always_comb begin
    for (int k = 0; k < LPM_LEVELS; k++) begin
      query_base[k] = LPM_RESULT_ADDRESS_W'(array_base[k]);
    end
    query_base[RESULT_MEMORY] = result_base;
  end

  // route records of the walk
  assign walk_blocks = lpm_blocks_t'(upd_lpm_walk_write.entry.key[LPM_BLOCKS_W-1:0]);
  assign walk_sweep = upd_lpm_walk_write.entry.flags.active;
  assign lpm_upd_walk_ready = state_q == UPDATE_IDLE && (&space_walk_ready);
  assign walk_accept = upd_lpm_walk_valid && lpm_upd_walk_ready &&
      upd_lpm_walk_write.kind == RECORD_ROUTE;
  assign walk_end = bundle_lpm_flip || bundle_lpm_discard;

  assign lpm_upd_releasing = |space_releasing;

  always_comb begin
    for (int k = 0; k < LPM_LEVELS; k++) begin
      walk_allocated[k] = walk_blocks.node_allocated[k].valid;
      walk_allocated_order[k] = walk_blocks.node_allocated[k].order;
      walk_allocated_base[k] = LPM_RESULT_ADDRESS_W'(walk_blocks.node_allocated[k].base);
      walk_retired[k] = walk_blocks.node_retired[k].valid;
      walk_retired_order[k] = walk_blocks.node_retired[k].order;
      walk_retired_base[k] = LPM_RESULT_ADDRESS_W'(walk_blocks.node_retired[k].base);
    end
    walk_allocated[RESULT_MEMORY] = walk_blocks.result_allocated.valid;
    walk_allocated_order[RESULT_MEMORY] = walk_blocks.result_allocated.order;
    walk_allocated_base[RESULT_MEMORY] = walk_blocks.result_allocated.base;
    walk_retired[RESULT_MEMORY] = walk_blocks.result_retired.valid;
    walk_retired_order[RESULT_MEMORY] = walk_blocks.result_retired.order;
    walk_retired_base[RESULT_MEMORY] = walk_blocks.result_retired.base;
  end

  for (genvar m = 0; m < MEMORIES; m++) begin : g_memory
    localparam int unsigned LEAVES = (m == RESULT_MEMORY) ? RESULTS :
        (m == 0) ? LEVEL0_NODES : LEVEL_NODES;
    localparam int unsigned ORDER_LIMIT = (m == RESULT_MEMORY) ? LPM_RESULT_ORDER_MAX :
        (m == 0) ? LPM_LEVEL0_ORDER_MAX : LPM_NODE_ORDER_MAX;
    localparam int unsigned ADDRESS_W = $clog2(LEAVES);

    // A reduced table drops the orders whose block is larger than the table.
    // The plan can still ask for them, and the space then fails the request.
    localparam int unsigned ORDER_MAX = (ORDER_LIMIT < ADDRESS_W) ? ORDER_LIMIT : ADDRESS_W;

    logic [ADDRESS_W-1:0] base;
    logic [ADDRESS_W-1:0] allocated_base;
    logic [ADDRESS_W-1:0] free_base;

    dmt_lpm_space #(
        .LEAVES     (LEAVES),
        .ORDER_MAX  (ORDER_MAX),
        .ORDER_LIMIT(ORDER_LIMIT),
        .RESERVE    (m != 0)
    ) u_space (
        .clk                           (clk),
        .rst_n                         (rst_n),
        .update_space_start            (space_start),
        .update_space_delete           (delete_q),
        .update_space_allocate         (allocate_q[m]),
        .update_space_order            (allocate_order_q[m]),
        .update_space_present          (retire_q[m]),
        .update_space_present_order    (retire_order_q[m]),
        .space_update_settled          (space_settled[m]),
        .space_update_ok               (space_ok[m]),
        .space_update_base             (base),
        .space_update_block_order      (space_block_order[m]),
        .space_update_reserve          (space_reserve[m]),
        .space_update_trimmed          (space_trimmed[m]),
        .update_space_keep             (space_keep),
        .update_space_release          (space_release),
        .space_update_ready            (space_ready[m]),
        .update_space_query            (space_query),
        .update_space_query_base       (query_base[m][ADDRESS_W-1:0]),
        .space_update_private          (space_private[m]),
        .update_space_walk             (walk_accept),
        .update_space_sweep            (walk_sweep),
        .update_space_allocated        (walk_allocated[m]),
        .update_space_allocated_order  (walk_allocated_order[m]),
        .update_space_allocated_base   (walk_allocated_base[m][ADDRESS_W-1:0]),
        .update_space_allocated_reserve(walk_blocks.allocated_reserve[m]),
        .update_space_allocated_trimmed(walk_blocks.allocated_trimmed[m]),
        .update_space_retired          (walk_retired[m]),
        .update_space_retired_order    (walk_retired_order[m]),
        .update_space_retired_base     (walk_retired_base[m][ADDRESS_W-1:0]),
        .space_update_walk_ready       (space_walk_ready[m]),
        .update_space_walk_end         (walk_end),
        .space_update_releasing        (space_releasing[m]),
        .alloc_space_ready             (alloc_ready[m]),
        .space_alloc_request           (alloc_request[m]),
        .space_alloc_order             (alloc_order[m]),
        .alloc_space_done              (alloc_done[m]),
        .alloc_space_ok                (alloc_ok[m]),
        .alloc_space_base              (allocated_base),
        .alloc_space_free_ready        (alloc_free_ready[m]),
        .space_alloc_free              (alloc_free[m]),
        .space_alloc_free_base         (free_base),
        .space_alloc_free_order        (alloc_free_order[m])
    );

    dmt_buddy_alloc #(
        .LEAVES   (LEAVES),
        .ORDER_MAX(ORDER_MAX)
    ) u_alloc (
        .clk                    (clk),
        .rst_n                  (rst_n),
        .alloc_update_ready     (alloc_ready[m]),
        .update_alloc_request   (alloc_request[m]),
        .update_alloc_order     (alloc_order[m]),
        .alloc_update_done      (alloc_done[m]),
        .alloc_update_ok        (alloc_ok[m]),
        .alloc_update_base      (allocated_base),
        .alloc_update_free_ready(alloc_free_ready[m]),
        .update_alloc_free      (alloc_free[m]),
        .update_alloc_free_base (free_base),
        .update_alloc_free_order(alloc_free_order[m]),
        .alloc_update_free_count(free_count[m])
    );

    if (ADDRESS_W < LPM_RESULT_ADDRESS_W) begin : g_narrow
      assign space_base[m] = LPM_RESULT_ADDRESS_W'(base);
      assign alloc_base[m] = LPM_RESULT_ADDRESS_W'(allocated_base);
      assign alloc_free_base[m] = LPM_RESULT_ADDRESS_W'(free_base);
    end else begin : g_full
      assign space_base[m] = base;
      assign alloc_base[m] = allocated_base;
      assign alloc_free_base[m] = free_base;
    end
  end

  for (genvar k = 0; k < LPM_LEVELS; k++) begin : g_free_nodes
    assign lpm_upd_free_nodes[k] = free_count[k];
  end
  assign lpm_upd_free_results = free_count[RESULT_MEMORY];

  // new nodes and copies
  assign walk_build = (state_q == UPDATE_BUILD) ? job_q[LPM_LEVELS-1:0] : '0;
  assign copy_start = state_q == UPDATE_WRITE;

  dmt_lpm_copy u_copy (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .walk_copy_read          (copy_read),
      .walk_copy_read_level    (copy_read_level),
      .walk_copy_read_address  (copy_read_address),
      .copy_walk_read_done     (copy_read_done),
      .copy_walk_read_data     (copy_read_data),
      .update_copy_delete      (delete_q),
      .update_copy_prefix      (prefix_q),
      .update_copy_target      (target_q),
      .update_copy_position    (position_q),
      .update_copy_action      (action_q),
      .update_copy_exists      (exists),
      .update_copy_node        (path_node),
      .update_copy_array_base  (array_base),
      .update_copy_result_base (result_base),
      .update_copy_job         (job_q),
      .update_copy_kind        (job_kind_q),
      .update_copy_count       (job_count_q),
      .update_copy_rank        (job_rank_q),
      .update_copy_allocate    (allocate_q),
      .update_copy_base        (space_base),
      .update_copy_removed     (removed_q),
      .update_copy_node_removed(node_removed_q),
      .copy_update_node        (node_new),
      .update_copy_start       (copy_start),
      .copy_update_done        (copy_done),
      .upd_lpm_node_req_valid  (upd_lpm_node_req_valid),
      .lpm_upd_node_req_ready  (lpm_upd_node_req_ready),
      .upd_lpm_node_req        (upd_lpm_node_req),
      .lpm_upd_node_rsp_valid  (lpm_upd_node_rsp_valid),
      .lpm_upd_node_rsp        (lpm_upd_node_rsp),
      .upd_lpm_result_req_valid(upd_lpm_result_req_valid),
      .lpm_upd_result_req_ready(lpm_upd_result_req_ready),
      .upd_lpm_result_req      (upd_lpm_result_req),
      .lpm_upd_result_rsp_valid(lpm_upd_result_rsp_valid),
      .lpm_upd_result_rsp      (lpm_upd_result_rsp),
      .upd_lpm_root_write      (upd_lpm_root_write),
      .upd_lpm_root_pending    (upd_lpm_root_pending)
  );

  // end of a sweep or a rollback
  assign upd_lpm_root_flip = bundle_lpm_flip;
  assign upd_lpm_root_discard = bundle_lpm_discard;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      routes_committed_q <= '0;
      routes_new_q       <= '0;
    end else if (bundle_lpm_flip) begin
      routes_committed_q <= routes_new_q;
    end else if (bundle_lpm_discard) begin
      routes_new_q <= routes_committed_q;
    end else if (lpm_upd_log_append) begin
      routes_new_q <= delete_q ? routes_new_q - 1'b1 : routes_new_q + 1'b1;
    end
  end

  assign lpm_upd_route_count = routes_new_q;

  // log record: the blocks this operation allocated and retired
  always_comb begin
    record_blocks = '0;
    for (int k = 0; k < LPM_LEVELS; k++) begin
      record_blocks.node_allocated[k] = '{
          valid: allocate_q[k],
          order: space_block_order[k],
          base: space_base[k][LPM_NODE_ADDRESS_W-1:0]
      };
      record_blocks.node_retired[k] = '{
          valid: retire_q[k],
          order: retire_order_q[k],
          base: array_base[k]
      };
    end
    record_blocks.result_allocated = '{
        valid: allocate_q[RESULT_MEMORY],
        order: space_block_order[RESULT_MEMORY],
        base: space_base[RESULT_MEMORY]
    };
    record_blocks.result_retired = '{
        valid: retire_q[RESULT_MEMORY],
        order: retire_order_q[RESULT_MEMORY],
        base: result_base
    };
    record_blocks.allocated_reserve = space_reserve & allocate_q;
    record_blocks.allocated_trimmed = space_trimmed & allocate_q;
  end

  always_comb begin
    lpm_upd_log_record = '0;
    lpm_upd_log_record.kind = RECORD_ROUTE;
    lpm_upd_log_record.is_delete = delete_q;
    lpm_upd_log_record.entry.key[LPM_BLOCKS_W-1:0] = record_blocks;
  end

endmodule
