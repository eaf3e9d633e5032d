module dmt_lpm_level
  import dmt_pkg::*;
  import dmt_lpm_pkg::*;
#(
    parameter int unsigned LEVEL = 0,
    parameter int unsigned NODES = LPM_LEVEL_NODES,
    localparam int unsigned ADDRESS_W = $clog2(NODES)
) (
    input logic clk,
    input logic rst_n,

    // memory clear after reset
    input logic                 engine_level_clear,
    input logic                 engine_level_clear_next,
    input logic [ADDRESS_W-1:0] engine_level_clear_address,

    // lookup, in at the read issue stage and out three cycles later
    input  lpm_walk_t upstream_level_walk_c0,
    output lpm_walk_t level_downstream_walk_c3,

    // a walk of the next cycle that may read, here and in the memory below
    input  logic upstream_level_read_next,
    output logic level_downstream_read_next,

    // maintenance port
    input  logic          upd_level_req_valid,
    output logic          level_upd_req_ready,
    input  lpm_node_req_t upd_level_req,
    output logic          level_upd_rsp_valid,
    output lpm_node_t     level_upd_rsp_node
);

  localparam bit HAS_CHILDREN = LEVEL + 1 < LPM_LEVELS;
  localparam bit HAS_DEFAULT = LEVEL == 0;
  localparam int unsigned FIRST_LENGTH = HAS_DEFAULT ? 0 : 1;
  localparam int unsigned LENGTHS = LPM_STRIDE + 1;
  localparam int unsigned BYTE_HIGH = LPM_ADDRESS_W - 1 - LPM_STRIDE * LEVEL;
  localparam int unsigned RESULT_RANK_W = LPM_RESULT_PARTS * LPM_CHUNK_W;
  localparam int unsigned NODE_STORE_W = HAS_CHILDREN ? LPM_NODE_W :
      LPM_INTERNAL_W + LPM_RESULT_ADDRESS_W;

  // bits of one chunk that hold prefixes of one length
  function automatic logic [LPM_CHUNK_W-1:0] length_bits(int unsigned part, int unsigned length);
    logic [LPM_CHUNK_W-1:0] bits;
    for (int unsigned i = 0; i < LPM_CHUNK_W; i++) begin
      bits[i] = part * LPM_CHUNK_W + i >= (1 << length) - 1 &&
          part * LPM_CHUNK_W + i < (1 << (length + 1)) - 1;
    end
    return bits;
  endfunction

  typedef struct packed {
    logic                     read;
    logic [LPM_ADDRESS_W-1:0] address;
    logic                     ipv6;
    logic                     best_valid;
    lpm_result_address_t      best_index;
  } carry_t;

  logic                                         valid_c1;
  logic                                         valid_c2;
  carry_t                                       carry_c0;
  carry_t                                       carry_c1;
  carry_t                                       carry_c2;
  logic                                         read_c0;
  logic                [         ADDRESS_W-1:0] node_address_c0;
  logic                [LPM_NODE_ADDRESS_W-1:0] child_sum_c0;
  logic                                         best_valid_c0;
  lpm_result_address_t                          best_index_c0;
  lpm_result_address_t                          result_sum_c0;

  logic                                         arb_ram_request;
  logic                                         arb_ram_write;
  logic                [         ADDRESS_W-1:0] arb_ram_address;
  logic                                         arb_ram_lane_enable;
  logic                [      NODE_STORE_W-1:0] arb_ram_write_data;
  logic                [      NODE_STORE_W-1:0] ram_read_data;
  logic                                         maint_arb_valid;
  logic                                         maint_arb_write;
  logic                [         ADDRESS_W-1:0] maint_arb_address;
  logic                [      NODE_STORE_W-1:0] maint_arb_write_data;
  logic                [      NODE_STORE_W-1:0] request_store;
  // read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                         arb_maint_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                         maint_ready_q;

  lpm_node_t                                    node_c2;
  logic                [        LPM_STRIDE-1:0] key_byte_c2;
  logic                [    LPM_EXTERNAL_W-1:0] child_below_c2;
  logic                                         child_present_c2;
  logic                [           LENGTHS-1:0] length_match_c2;
  logic                [           LENGTHS-1:0] length_longest_c2;
  logic                [     RESULT_RANK_W-1:0] result_bits_c2;
  logic                [     RESULT_RANK_W-1:0] key_left_c2;
  lpm_part_t           [   LPM_CHILD_PARTS-1:0] child_rank_c2;
  lpm_part_t           [  LPM_RESULT_PARTS-1:0] result_rank_c2;
  lpm_walk_t                                    walk_next_c2;
  logic                                         downstream_valid_q;
  // the valid bit is registered on its own, with reset
  /* verilator lint_off UNUSEDSIGNAL */
  lpm_walk_t                                    downstream_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // read issue: node address and the previous level's result index
  always_comb begin
    child_sum_c0 = upstream_level_walk_c0.node_base;
    for (int i = 0; i < LPM_CHILD_PARTS; i++) begin
      child_sum_c0 = child_sum_c0 + LPM_NODE_ADDRESS_W'(upstream_level_walk_c0.child_rank[i]);
    end
  end

  always_comb begin
    result_sum_c0 = upstream_level_walk_c0.result_base;
    for (int i = 0; i < LPM_RESULT_PARTS; i++) begin
      result_sum_c0 = result_sum_c0 + LPM_RESULT_ADDRESS_W'(upstream_level_walk_c0.result_rank[i]);
    end
  end

  assign node_address_c0 = child_sum_c0[ADDRESS_W-1:0];
  assign read_c0 = upstream_level_walk_c0.valid && upstream_level_walk_c0.read;
  assign best_valid_c0 = upstream_level_walk_c0.best_valid || upstream_level_walk_c0.match;
  assign best_index_c0 = upstream_level_walk_c0.match ? result_sum_c0 :
      upstream_level_walk_c0.best_index;

  // carry the walk over the memory read
  assign carry_c0 = '{
          read: read_c0,
          address: upstream_level_walk_c0.address,
          ipv6: upstream_level_walk_c0.ipv6,
          best_valid: best_valid_c0,
          best_index: best_index_c0
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c1 <= 1'b0;
      valid_c2 <= 1'b0;
    end else begin
      valid_c1 <= upstream_level_walk_c0.valid;
      valid_c2 <= valid_c1;
    end
  end

  always_ff @(posedge clk) begin
    if (upstream_level_walk_c0.valid) begin
      carry_c1 <= carry_c0;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_c1) begin
      carry_c2 <= carry_c1;
    end
  end

  // node memory: the clear owns the maintenance side until it ends
  always_comb begin
    if (engine_level_clear) begin
      maint_arb_valid      = 1'b1;
      maint_arb_write      = 1'b1;
      maint_arb_address    = engine_level_clear_address;
      maint_arb_write_data = '0;
    end else begin
      maint_arb_valid      = upd_level_req_valid && maint_ready_q;
      maint_arb_write      = upd_level_req.write;
      maint_arb_address    = ADDRESS_W'(upd_level_req.address);
      maint_arb_write_data = request_store;
    end
  end

  // The ready leaves the unit from a register, set from the clear and the
  // walk of the next cycle. Whether that walk reads here depends on the node
  // of the level above, which comes too late, so ready is also low for a walk
  // that ended there.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      maint_ready_q <= 1'b0;
    end else begin
      maint_ready_q <= !engine_level_clear_next && !upstream_level_read_next;
    end
  end

  assign level_upd_req_ready = maint_ready_q;

  dmt_slot_arbiter #(
      .ADDRESS_W  (ADDRESS_W),
      .LANES      (1),
      .LANE_W     (NODE_STORE_W),
      .READ_CYCLES(MAINT_READ_CYCLES)
  ) u_arbiter (
      .clk                  (clk),
      .rst_n                (rst_n),
      .init_arb_clear       (engine_level_clear),
      .lookup_arb_read      (read_c0),
      .lookup_arb_address   (node_address_c0),
      .maint_arb_valid      (maint_arb_valid),
      .arb_maint_ready      (arb_maint_ready),
      .maint_arb_write      (maint_arb_write),
      .maint_arb_address    (maint_arb_address),
      .maint_arb_lane_enable(1'b1),
      .maint_arb_write_data (maint_arb_write_data),
      .arb_maint_rsp_valid  (level_upd_rsp_valid),
      .arb_ram_request      (arb_ram_request),
      .arb_ram_write        (arb_ram_write),
      .arb_ram_address      (arb_ram_address),
      .arb_ram_lane_enable  (arb_ram_lane_enable),
      .arb_ram_write_data   (arb_ram_write_data)
  );

  dmt_ram_sp #(
      .DEPTH (NODES),
      .LANE_W(NODE_STORE_W),
      .LANES (1)
  ) u_ram (
      .clk            (clk),
      .ram_request    (arb_ram_request),
      .ram_write      (arb_ram_write),
      .ram_address    (arb_ram_address),
      .ram_lane_enable(arb_ram_lane_enable),
      .ram_write_data (arb_ram_write_data),
      .ram_read_data  (ram_read_data)
  );

  // the last level keeps no external bitmap and no child base
  if (HAS_CHILDREN) begin : g_full_node
    assign request_store = upd_level_req.node;
    assign node_c2 = ram_read_data;
  end else begin : g_short_node
    assign request_store = {upd_level_req.node.internal, upd_level_req.node.result_base};
    always_comb begin
      node_c2             = '0;
      node_c2.internal    = ram_read_data[NODE_STORE_W-1-:LPM_INTERNAL_W];
      node_c2.result_base = ram_read_data[LPM_RESULT_ADDRESS_W-1:0];
    end
  end

  assign level_upd_rsp_node = node_c2;

  // node step: the key byte is known early, only the node arrives late
  assign key_byte_c2 = carry_c2.address[BYTE_HIGH-:LPM_STRIDE];

  always_comb begin
    for (int i = 0; i < LPM_EXTERNAL_W; i++) begin
      child_below_c2[i] = node_c2.external[i] && (i < int'(key_byte_c2));
    end
  end

  assign child_present_c2 = HAS_CHILDREN && node_c2.external[key_byte_c2];

  for (genvar part = 0; part < LPM_CHILD_PARTS; part++) begin : g_child_rank
    assign child_rank_c2[part] = count_ones(child_below_c2[part*LPM_CHUNK_W+:LPM_CHUNK_W]);
  end

  // longest matching length in this node
  always_comb begin
    length_match_c2 = '0;
    for (int unsigned length = FIRST_LENGTH; length < LENGTHS; length++) begin
      for (int unsigned offset = 0; offset < (1 << length); offset++) begin
        if (offset == (int'(key_byte_c2) >> (LPM_STRIDE - length))) begin
          length_match_c2[length] = node_c2.internal[(1<<length)-1+offset];
        end
      end
    end
  end

  always_comb begin
    length_longest_c2 = '0;
    for (int unsigned length = 0; length < LENGTHS; length++) begin
      length_longest_c2[length] = length_match_c2[length] &&
          (length_match_c2 >> (length + 1)) == '0;
    end
  end

  // result rank
  // Each chunk is counted per length, whole and left of the key, and summed
  // for every length that could be the longest match, while the match is still
  // being found; the match then only picks one sum. Masking the bits by the
  // match before the count missed the clock.
  always_comb begin
    key_left_c2 = '0;
    for (int unsigned length = 0; length < LENGTHS; length++) begin
      for (int unsigned offset = 0; offset < (1 << length); offset++) begin
        key_left_c2[(1<<length)-1+offset] = offset < (int'(key_byte_c2) >> (LPM_STRIDE - length));
      end
    end
  end

  assign result_bits_c2 = RESULT_RANK_W'(node_c2.internal);

  for (genvar part = 0; part < LPM_RESULT_PARTS; part++) begin : g_result_rank
    logic      [LPM_CHUNK_W-1:0] chunk_bits;
    logic      [LPM_CHUNK_W-1:0] chunk_left;
    lpm_part_t [    LENGTHS-1:0] whole_count;
    lpm_part_t [    LENGTHS-1:0] left_count;
    lpm_part_t [    LENGTHS-1:0] candidate_count;

    assign chunk_bits = result_bits_c2[part*LPM_CHUNK_W+:LPM_CHUNK_W];
    assign chunk_left = chunk_bits & key_left_c2[part*LPM_CHUNK_W+:LPM_CHUNK_W];

    for (genvar length = 0; length < LENGTHS; length++) begin : g_length
      localparam logic [LPM_CHUNK_W-1:0] LENGTH_BITS = length_bits(part, length);

      assign whole_count[length] = count_ones(chunk_bits & LENGTH_BITS);
      assign left_count[length]  = count_ones(chunk_left & LENGTH_BITS);
    end

    // every shorter length counts whole, the longest one left of the key
    for (genvar length = 0; length < LENGTHS; length++) begin : g_candidate
      always_comb begin
        candidate_count[length] = left_count[length];
        for (int shorter = 0; shorter < length; shorter++) begin
          candidate_count[length] = candidate_count[length] + whole_count[shorter];
        end
      end
    end

    always_comb begin
      result_rank_c2[part] = '0;
      for (int unsigned length = 0; length < LENGTHS; length++) begin
        if (length_longest_c2[length]) begin
          result_rank_c2[part] = candidate_count[length];
        end
      end
    end
  end

  // hand over to the next level
  always_comb begin
    walk_next_c2 = '0;
    walk_next_c2.valid = valid_c2;
    walk_next_c2.read        = carry_c2.read && child_present_c2 &&
        (carry_c2.ipv6 || LEVEL + 1 < LPM_IPV4_LEVELS);
    walk_next_c2.address = carry_c2.address;
    walk_next_c2.ipv6 = carry_c2.ipv6;
    walk_next_c2.match = carry_c2.read && (length_match_c2 != '0);
    walk_next_c2.best_valid = carry_c2.best_valid;
    walk_next_c2.best_index = carry_c2.best_index;
    if (carry_c2.read) begin
      walk_next_c2.node_base   = node_c2.child_base;
      walk_next_c2.child_rank  = child_rank_c2;
      walk_next_c2.result_base = node_c2.result_base;
      walk_next_c2.result_rank = result_rank_c2;
    end
  end

  // a read below needs a read or a match here, so it is known before the node
  if (HAS_CHILDREN) begin : g_node_below
    assign level_downstream_read_next = valid_c2 && carry_c2.read &&
        (carry_c2.ipv6 || LEVEL + 1 < LPM_IPV4_LEVELS);
  end else begin : g_result_below
    assign level_downstream_read_next = valid_c2 && (carry_c2.read || carry_c2.best_valid);
  end

  // a walk that read no node hands on zeros, so no unread data travels
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      downstream_valid_q <= 1'b0;
    end else begin
      downstream_valid_q <= valid_c2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_c2) begin
      downstream_q <= walk_next_c2;
    end
  end

  always_comb begin
    level_downstream_walk_c3       = downstream_q;
    level_downstream_walk_c3.valid = downstream_valid_q;
  end

endmodule
