// the engine and the update unit each use part of the package
/* verilator lint_off UNUSEDPARAM */
package dmt_lpm_pkg;

  import dmt_pkg::*;

  // node geometry
  localparam int unsigned LPM_STRIDE = 8;
  localparam int unsigned LPM_INTERNAL_W = 2 ** (LPM_STRIDE + 1) - 1;
  localparam int unsigned LPM_EXTERNAL_W = 2 ** LPM_STRIDE;
  localparam int unsigned LPM_NODE_ADDRESS_W = $clog2(LPM_LEVEL_NODES);
  localparam int unsigned LPM_LEVEL0_ADDRESS_W = $clog2(LPM_LEVEL0_NODES);
  localparam int unsigned LPM_RESULT_ADDRESS_W = $clog2(LPM_RESULTS);
  localparam int unsigned LPM_ROOT_INDEX_W = $clog2(LPM_ROOTS);
  localparam int unsigned LPM_IPV4_LEVELS = LPM_IPV4_LENGTH_MAX / LPM_STRIDE;
  localparam int unsigned LPM_LEVEL_W = $clog2(LPM_LEVELS);

  // a rank is summed from popcounts of 64-bit chunks
  localparam int unsigned LPM_CHUNK_W = 64;
  localparam int unsigned LPM_PART_W = $clog2(LPM_CHUNK_W + 1);
  localparam int unsigned LPM_CHILD_PARTS = LPM_EXTERNAL_W / LPM_CHUNK_W;
  localparam int unsigned LPM_RESULT_PARTS = (LPM_INTERNAL_W + LPM_CHUNK_W - 1) / LPM_CHUNK_W;

  // blocks: a child array holds up to 256 nodes, a result array up to 511 results
  localparam int unsigned LPM_ORDER_W = 4;
  localparam int unsigned LPM_NODE_ORDER_MAX = LPM_STRIDE;
  localparam int unsigned LPM_LEVEL0_ORDER_MAX = 0;
  localparam int unsigned LPM_RESULT_ORDER_MAX = LPM_STRIDE + 1;
  localparam int unsigned LPM_COUNT_W = LPM_STRIDE + 2;
  localparam int unsigned LPM_FREE_COUNT_W = 16;
  localparam int unsigned LPM_ROUTE_COUNT_W = 16;
  localparam int unsigned LPM_MEMORIES = LPM_LEVELS + 1;
  localparam int unsigned LPM_RESULT_MEMORY = LPM_LEVELS;
  localparam int unsigned LPM_ALLOC_CYCLES = 12;

  typedef logic [LPM_NODE_ADDRESS_W-1:0] lpm_node_address_t;
  typedef logic [LPM_RESULT_ADDRESS_W-1:0] lpm_result_address_t;
  typedef logic [LPM_ROOT_INDEX_W-1:0] lpm_root_index_t;
  typedef logic [LPM_ORDER_W-1:0] lpm_order_t;
  typedef logic [LPM_COUNT_W-1:0] lpm_count_t;
  typedef logic [LPM_PART_W-1:0] lpm_part_t;

  typedef struct packed {
    logic [LPM_INTERNAL_W-1:0] internal;
    logic [LPM_EXTERNAL_W-1:0] external;
    lpm_node_address_t         child_base;
    lpm_result_address_t       result_base;
  } lpm_node_t;

  localparam int unsigned LPM_NODE_W = $bits(lpm_node_t);

  // maintenance requests, a write stores a whole node or result
  typedef struct packed {
    logic              write;
    lpm_node_address_t address;
    lpm_node_t         node;
  } lpm_node_req_t;

  typedef struct packed {
    logic                write;
    lpm_result_address_t address;
    action_t             action;
  } lpm_result_req_t;

  // roots
  typedef struct packed {
    logic                            valid;
    logic [LPM_LEVEL0_ADDRESS_W-1:0] node;
  } lpm_root_pointer_t;

  // a root as the update unit reads it, ready once the read of the index
  // now presented has returned
  typedef struct packed {
    logic              ready;
    lpm_root_pointer_t active;
    lpm_root_pointer_t pending;
    logic              dirty;
  } lpm_root_t;

  // lookup state handed from one level to the next
  typedef struct packed {
    logic                             valid;
    logic                             read;
    lpm_node_address_t                node_base;
    lpm_part_t [LPM_CHILD_PARTS-1:0]  child_rank;
    logic [LPM_ADDRESS_W-1:0]         address;
    logic                             ipv6;
    logic                             match;
    lpm_result_address_t              result_base;
    lpm_part_t [LPM_RESULT_PARTS-1:0] result_rank;
    logic                             best_valid;
    lpm_result_address_t              best_index;
  } lpm_walk_t;

  // blocks named by a route record
  typedef struct packed {
    logic              valid;
    lpm_order_t        order;
    lpm_node_address_t base;
  } lpm_node_block_t;

  typedef struct packed {
    logic                valid;
    lpm_order_t          order;
    lpm_result_address_t base;
  } lpm_result_block_t;

  // reserve: whether an allocated block came from a reserve slot, and whether
  // the array fills only its lower half
  typedef struct packed {
    logic [LPM_MEMORIES-1:0]          allocated_trimmed;
    logic [LPM_MEMORIES-1:0]          allocated_reserve;
    lpm_node_block_t [LPM_LEVELS-1:0] node_allocated;
    lpm_node_block_t [LPM_LEVELS-1:0] node_retired;
    lpm_result_block_t                result_allocated;
    lpm_result_block_t                result_retired;
  } lpm_blocks_t;

  localparam int unsigned LPM_BLOCKS_W = $bits(lpm_blocks_t);

  // reserve slot of one order in one memory
  typedef enum logic [1:0] {
    SLOT_NONE  = 2'd0,
    SLOT_HELD  = 2'd1,
    SLOT_TAKEN = 2'd2
  } lpm_slot_e;

  // copy jobs of one memory
  typedef enum logic [1:0] {
    COW_READ    = 2'd0,
    COW_INSERT  = 2'd1,
    COW_REMOVE  = 2'd2,
    COW_REPLACE = 2'd3
  } lpm_cow_kind_e;

  // smallest order whose block holds count entries
  function automatic lpm_order_t block_order(lpm_count_t count);
    lpm_order_t order;
    order = '0;
    for (int unsigned m = 0; m < LPM_COUNT_W; m++) begin
      if (count > (lpm_count_t'(1) << m)) begin
        order = lpm_order_t'(m + 1);
      end
    end
    return order;
  endfunction

  function automatic lpm_part_t count_ones(logic [LPM_CHUNK_W-1:0] bits);
    logic [1:0] pairs[LPM_CHUNK_W/2];
    logic [2:0] quads[LPM_CHUNK_W/4];
    logic [3:0] octets[LPM_CHUNK_W/8];
    logic [4:0] sixteens[LPM_CHUNK_W/16];
    logic [5:0] halves[2];
    for (int i = 0; i < LPM_CHUNK_W / 2; i++) begin
      pairs[i] = 2'(bits[2*i]) + 2'(bits[2*i+1]);
    end
    for (int i = 0; i < LPM_CHUNK_W / 4; i++) begin
      quads[i] = 3'(pairs[2*i]) + 3'(pairs[2*i+1]);
    end
    for (int i = 0; i < LPM_CHUNK_W / 8; i++) begin
      octets[i] = 4'(quads[2*i]) + 4'(quads[2*i+1]);
    end
    for (int i = 0; i < LPM_CHUNK_W / 16; i++) begin
      sixteens[i] = 5'(octets[2*i]) + 5'(octets[2*i+1]);
    end
    for (int i = 0; i < 2; i++) begin
      halves[i] = 6'(sixteens[2*i]) + 6'(sixteens[2*i+1]);
    end
    return lpm_part_t'(halves[0]) + lpm_part_t'(halves[1]);
  endfunction

endpackage
/* verilator lint_on UNUSEDPARAM */
