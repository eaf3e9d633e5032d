module dmt_lpm_space
  import dmt_lpm_pkg::*;
#(
    parameter int unsigned LEAVES = 2048,
    parameter int unsigned ORDER_MAX = 8,
    parameter int unsigned ORDER_LIMIT = ORDER_MAX,
    parameter bit RESERVE = 1'b1,
    localparam int unsigned ADDRESS_W = $clog2(LEAVES)
) (
    input logic clk,
    input logic rst_n,

    // blocks of one operation
    input  logic                       update_space_start,
    input  logic                       update_space_delete,
    input  logic                       update_space_allocate,
    input  lpm_order_t                 update_space_order,
    input  logic                       update_space_present,
    input  lpm_order_t                 update_space_present_order,
    output logic                       space_update_settled,
    output logic                       space_update_ok,
    output logic       [ADDRESS_W-1:0] space_update_base,
    output lpm_order_t                 space_update_block_order,
    output logic                       space_update_reserve,
    output logic                       space_update_trimmed,
    input  logic                       update_space_keep,
    input  logic                       update_space_release,
    output logic                       space_update_ready,

    // private marks
    input  logic                 update_space_query,
    input  logic [ADDRESS_W-1:0] update_space_query_base,
    output logic                 space_update_private,

    // route records of a sweep or rollback
    input  logic                       update_space_walk,
    input  logic                       update_space_sweep,
    input  logic                       update_space_allocated,
    input  lpm_order_t                 update_space_allocated_order,
    input  logic       [ADDRESS_W-1:0] update_space_allocated_base,
    input  logic                       update_space_allocated_reserve,
    input  logic                       update_space_allocated_trimmed,
    input  logic                       update_space_retired,
    input  lpm_order_t                 update_space_retired_order,
    input  logic       [ADDRESS_W-1:0] update_space_retired_base,
    output logic                       space_update_walk_ready,
    input  logic                       update_space_walk_end,
    output logic                       space_update_releasing,

    // buddy allocator
    input  logic                       alloc_space_ready,
    output logic                       space_alloc_request,
    output lpm_order_t                 space_alloc_order,
    input  logic                       alloc_space_done,
    input  logic                       alloc_space_ok,
    input  logic       [ADDRESS_W-1:0] alloc_space_base,
    input  logic                       alloc_space_free_ready,
    output logic                       space_alloc_free,
    output logic       [ADDRESS_W-1:0] space_alloc_free_base,
    output lpm_order_t                 space_alloc_free_order
);

  localparam int unsigned ORDERS = ORDER_MAX + 1;
  localparam int unsigned MARK_FLOP_BITS_MAX = 4096;
  localparam int unsigned MARK_LANES = 64;
  localparam int unsigned MARK_ROWS = (LEAVES + MARK_LANES - 1) / MARK_LANES;
  localparam int unsigned MARK_ROW_W = (MARK_ROWS > 1) ? $clog2(MARK_ROWS) : 1;
  localparam int unsigned MARK_LANE_W = $clog2(MARK_LANES);

  typedef enum logic [2:0] {
    OP_IDLE,
    OP_ARRAY,
    OP_ARRAY_WAIT,
    OP_RESERVE,
    OP_RESERVE_WAIT,
    OP_UNDO,
    OP_SETTLED,
    OP_RELEASE
  } state_e;

  typedef logic [ADDRESS_W-1:0] base_t;

  state_e state_q;
  logic delete_q;
  lpm_order_t order_q;
  logic present_q;
  lpm_order_t present_order_q;
  logic need_reserve_q;
  logic ok_q;
  logic array_taken_q;
  base_t array_base_q;
  logic reserve_taken_q;
  base_t reserve_base_q;
  logic fallback_q;
  logic can_fallback;
  logic order_fits;

  lpm_slot_e [ORDERS-1:0] slot_q;
  base_t [ORDERS-1:0] slot_base_q;
  logic [ORDERS-1:0][LPM_FREE_COUNT_W-1:0] count_q;
  logic mark_set;
  logic mark_busy;

  logic op_free;
  base_t op_free_base;
  lpm_order_t op_free_order;

  lpm_slot_e [ORDERS-1:0] walk_slot;
  base_t [ORDERS-1:0] walk_slot_base;
  logic [ORDERS-1:0][LPM_FREE_COUNT_W-1:0] walk_count;
  logic [1:0] walk_free;
  base_t [1:0] walk_free_base;
  lpm_order_t [1:0] walk_free_order;
  lpm_order_t half;
  base_t upper;
  lpm_order_t counted;
  logic present_held;
  logic new_empty;
  base_t present_base;
  base_t scan_base;
  logic pending_q;
  base_t pending_base_q;
  lpm_order_t pending_order_q;
  logic scan_q;
  logic [ORDERS-1:0] unused_slot;
  logic scan_free;
  lpm_order_t scan_order;
  logic idle_free;

  // A reduced table can be asked for a block larger than itself. The request
  // is refused here because the allocator only takes orders it holds.
  assign order_fits = ORDER_MAX >= ORDER_LIMIT || int'(update_space_order) <= int'(ORDER_MAX);

  // a delete that cannot have its new block uses the reserve block of the
  // array's present order, trimmed to its lower half when the array shrinks
  assign can_fallback = RESERVE && delete_q && present_q && present_held &&
      (order_q == present_order_q || order_q + 1'b1 == present_order_q);

  // slot reads by order, as compares so that no index passes the last order
  always_comb begin
    present_held = 1'b0;
    present_base = '0;
    new_empty = 1'b0;
    for (int o = 0; o < ORDERS; o++) begin
      if (present_order_q == lpm_order_t'(o)) begin
        present_held = slot_q[o] == SLOT_HELD;
        present_base = slot_base_q[o];
      end
      if (update_space_order == lpm_order_t'(o)) begin
        new_empty = slot_q[o] == SLOT_NONE;
      end
    end
  end

  // allocation steps
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q         <= OP_IDLE;
      ok_q            <= 1'b0;
      array_taken_q   <= 1'b0;
      reserve_taken_q <= 1'b0;
      fallback_q      <= 1'b0;
    end else begin
      case (state_q)
        OP_IDLE: begin
          if (update_space_start) begin
            ok_q            <= !update_space_allocate;
            array_taken_q   <= 1'b0;
            reserve_taken_q <= 1'b0;
            fallback_q      <= 1'b0;
            state_q         <= (update_space_allocate && order_fits) ? OP_ARRAY : OP_SETTLED;
          end
        end
        OP_ARRAY: begin
          if (alloc_space_ready) begin
            state_q <= OP_ARRAY_WAIT;
          end
        end
        OP_ARRAY_WAIT: begin
          if (alloc_space_done) begin
            array_taken_q <= alloc_space_ok;
            if (alloc_space_ok && need_reserve_q) begin
              state_q <= OP_RESERVE;
            end else if (alloc_space_ok) begin
              ok_q    <= 1'b1;
              state_q <= OP_SETTLED;
            end else begin
              ok_q       <= can_fallback;
              fallback_q <= can_fallback;
              state_q    <= OP_SETTLED;
            end
          end
        end
        OP_RESERVE: begin
          if (alloc_space_ready) begin
            state_q <= OP_RESERVE_WAIT;
          end
        end
        OP_RESERVE_WAIT: begin
          if (alloc_space_done) begin
            reserve_taken_q <= alloc_space_ok;
            if (alloc_space_ok) begin
              ok_q    <= 1'b1;
              state_q <= OP_SETTLED;
            end else if (can_fallback) begin
              state_q <= OP_UNDO;
            end else begin
              state_q <= OP_SETTLED;
            end
          end
        end
        OP_UNDO: begin
          if (alloc_space_free_ready) begin
            array_taken_q <= 1'b0;
            ok_q          <= 1'b1;
            fallback_q    <= 1'b1;
            state_q       <= OP_SETTLED;
          end
        end
        OP_SETTLED: begin
          if (update_space_keep) begin
            state_q <= OP_IDLE;
          end else if (update_space_release) begin
            fallback_q <= 1'b0;
            state_q    <= OP_RELEASE;
          end
        end
        OP_RELEASE: begin
          if (alloc_space_free_ready) begin
            if (array_taken_q) begin
              array_taken_q <= 1'b0;
            end else if (reserve_taken_q) begin
              reserve_taken_q <= 1'b0;
            end else begin
              state_q <= OP_IDLE;
            end
          end
        end
        default: state_q <= OP_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == OP_IDLE && update_space_start) begin
      delete_q        <= update_space_delete;
      order_q         <= update_space_order;
      present_q       <= update_space_present;
      present_order_q <= update_space_present_order;
      need_reserve_q  <= RESERVE && new_empty;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == OP_ARRAY_WAIT && alloc_space_done) begin
      array_base_q <= alloc_space_ok ? alloc_space_base : present_base;
    end else if (state_q == OP_UNDO && alloc_space_free_ready) begin
      array_base_q <= present_base;
    end
    if (state_q == OP_RESERVE_WAIT && alloc_space_done) begin
      reserve_base_q <= alloc_space_base;
    end
  end

  assign space_alloc_request = (state_q == OP_ARRAY || state_q == OP_RESERVE) && alloc_space_ready;
  assign space_alloc_order = order_q;

  assign space_update_settled = state_q == OP_SETTLED;
  assign space_update_ok = ok_q;
  assign space_update_base = array_base_q;
  assign space_update_block_order = fallback_q ? present_order_q : order_q;
  assign space_update_reserve = fallback_q;
  assign space_update_trimmed = fallback_q && order_q != present_order_q;
  assign space_update_ready = state_q == OP_IDLE && !pending_q && !scan_q && !mark_busy &&
      alloc_space_ready;

  // blocks given back by the operation: the new block before a fallback, or
  // everything it took when another memory failed
  always_comb begin
    op_free = 1'b0;
    op_free_base = array_base_q;
    op_free_order = order_q;
    if (state_q == OP_UNDO) begin
      op_free = 1'b1;
    end else if (state_q == OP_RELEASE) begin
      op_free = array_taken_q || reserve_taken_q;
      if (!array_taken_q) begin
        op_free_base = reserve_base_q;
      end
    end
  end

  // records: a sweep counts arrays in and out and refills the reserve from
  // retired blocks, a rollback returns reserve blocks to their slots
  assign half = update_space_allocated_order - 1'b1;
  assign upper = update_space_allocated_base | (base_t'(1) << half);

  assign counted = update_space_allocated_order - lpm_order_t'(update_space_allocated_trimmed);

  always_comb begin
    walk_slot = slot_q;
    walk_slot_base = slot_base_q;
    walk_count = count_q;
    walk_free = '0;
    walk_free_base = '0;
    walk_free_order = '0;
    if (update_space_sweep) begin
      for (int o = 0; o < ORDERS; o++) begin
        if (update_space_allocated && counted == lpm_order_t'(o)) begin
          walk_count[o] = walk_count[o] + 1'b1;
        end
        if (update_space_retired && update_space_retired_order == lpm_order_t'(o)) begin
          walk_count[o] = walk_count[o] - 1'b1;
          if (RESERVE && walk_slot[o] != SLOT_HELD) begin
            walk_slot[o] = SLOT_HELD;
            walk_slot_base[o] = update_space_retired_base;
          end else begin
            walk_free[0] = 1'b1;
            walk_free_base[0] = update_space_retired_base;
            walk_free_order[0] = update_space_retired_order;
          end
        end
      end
      for (int o = 0; o < ORDERS; o++) begin
        if (update_space_allocated && update_space_allocated_trimmed &&
            half == lpm_order_t'(o)) begin
          if (walk_slot[o] != SLOT_HELD) begin
            walk_slot[o] = SLOT_HELD;
            walk_slot_base[o] = upper;
          end else begin
            walk_free[1] = 1'b1;
            walk_free_base[1] = upper;
            walk_free_order[1] = half;
          end
        end
      end
    end else if (update_space_allocated) begin
      if (update_space_allocated_reserve) begin
        for (int o = 0; o < ORDERS; o++) begin
          if (update_space_allocated_order == lpm_order_t'(o)) begin
            walk_slot[o] = SLOT_HELD;
          end
        end
      end else begin
        walk_free[0] = 1'b1;
        walk_free_base[0] = update_space_allocated_base;
        walk_free_order[0] = update_space_allocated_order;
      end
    end
  end

  assign space_update_walk_ready = state_q == OP_IDLE && alloc_space_free_ready && !pending_q &&
      !scan_q && !mark_busy;

  // a record that frees two blocks of one memory leaves the second pending
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
    end else if (update_space_walk) begin
      pending_q <= walk_free[0] && walk_free[1];
    end else if (idle_free) begin
      pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (update_space_walk) begin
      pending_base_q  <= walk_free_base[1];
      pending_order_q <= walk_free_order[1];
    end
  end

  // end of a walk: give back the reserve block of every order without arrays
  always_comb begin
    scan_free  = 1'b0;
    scan_order = '0;
    scan_base  = '0;
    for (int o = ORDERS - 1; o >= 0; o--) begin
      unused_slot[o] = slot_q[o] == SLOT_HELD && count_q[o] == '0;
      if (unused_slot[o]) begin
        scan_free  = 1'b1;
        scan_order = lpm_order_t'(o);
        scan_base  = slot_base_q[o];
      end
    end
  end

  assign idle_free = state_q == OP_IDLE && alloc_space_free_ready && (pending_q || scan_q);

  // The end pulse counts so that no command slips in before scan_q rises, and
  // a release with nothing left to free does not hold the command unit.
  assign space_update_releasing = (update_space_walk_end || scan_q) && (scan_free || pending_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_q <= 1'b0;
    end else if (update_space_walk_end) begin
      scan_q <= RESERVE;
    end else if (idle_free && !pending_q && !scan_free) begin
      scan_q <= 1'b0;
    end
  end

  // slots and counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q  <= '{default: SLOT_NONE};
      count_q <= '0;
    end else if (update_space_walk) begin
      slot_q  <= walk_slot;
      count_q <= walk_count;
    end else begin
      for (int o = 0; o < ORDERS; o++) begin
        if (state_q == OP_SETTLED && update_space_keep) begin
          if (reserve_taken_q && order_q == lpm_order_t'(o)) begin
            slot_q[o] <= SLOT_HELD;
          end
          if (fallback_q && present_order_q == lpm_order_t'(o)) begin
            slot_q[o] <= SLOT_TAKEN;
          end
        end else if (idle_free && !pending_q && scan_free && scan_order == lpm_order_t'(o)) begin
          slot_q[o] <= SLOT_NONE;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (update_space_walk) begin
      slot_base_q <= walk_slot_base;
    end else begin
      for (int o = 0; o < ORDERS; o++) begin
        if (state_q == OP_SETTLED && update_space_keep && reserve_taken_q &&
            order_q == lpm_order_t'(o)) begin
          slot_base_q[o] <= reserve_base_q;
        end
      end
    end
  end

  // frees of all sources; they never meet in one cycle
  always_comb begin
    space_alloc_free       = 1'b0;
    space_alloc_free_base  = op_free_base;
    space_alloc_free_order = op_free_order;
    if (op_free && alloc_space_free_ready) begin
      space_alloc_free = 1'b1;
    end else if (update_space_walk && (walk_free[0] || walk_free[1])) begin
      space_alloc_free       = 1'b1;
      space_alloc_free_base  = walk_free[0] ? walk_free_base[0] : walk_free_base[1];
      space_alloc_free_order = walk_free[0] ? walk_free_order[0] : walk_free_order[1];
    end else if (idle_free && pending_q) begin
      space_alloc_free       = 1'b1;
      space_alloc_free_base  = pending_base_q;
      space_alloc_free_order = pending_order_q;
    end else if (idle_free && scan_free) begin
      space_alloc_free       = 1'b1;
      space_alloc_free_base  = scan_base;
      space_alloc_free_order = scan_order;
    end
  end

  // private marks at the base of each block an operation took for an array
  assign mark_set = state_q == OP_SETTLED && update_space_keep && (array_taken_q || fallback_q);

  if (LEAVES <= MARK_FLOP_BITS_MAX) begin : g_mark_flops

    logic [LEAVES-1:0] private_q;

    assign mark_busy = 1'b0;

    /* verilator lint_off WIDTHCONCAT */
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        private_q <= '0;
      end else if (update_space_walk_end) begin
        private_q <= '0;
      end else if (mark_set) begin
        private_q[array_base_q] <= 1'b1;
      end
    end
    /* verilator lint_on WIDTHCONCAT */

    always_ff @(posedge clk) begin
      if (update_space_query) begin
        space_update_private <= private_q[update_space_query_base];
      end
    end

  end else begin : g_mark_ram

    typedef logic [MARK_ROW_W-1:0] mark_row_t;
    typedef logic [MARK_LANE_W-1:0] mark_lane_t;

    logic [MARK_ROWS-1:0] row_valid_q;
    logic set_read_q;
    logic set_write_q;
    mark_row_t set_row_q;
    mark_lane_t set_lane_q;
    mark_lane_t query_lane_q;
    logic query_valid_q;
    mark_row_t query_row;
    mark_row_t array_row;
    logic ram_request;
    logic ram_write;
    mark_row_t ram_address;
    logic [MARK_LANES-1:0] ram_write_data;
    logic [MARK_LANES-1:0] ram_read_data;

    assign query_row = mark_row_t'(update_space_query_base >> MARK_LANE_W);
    assign array_row = mark_row_t'(array_base_q >> MARK_LANE_W);

    // set: read the row, then write it back with the new bit
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        set_read_q  <= 1'b0;
        set_write_q <= 1'b0;
      end else begin
        set_read_q  <= mark_set && !update_space_walk_end;
        set_write_q <= set_read_q && !update_space_walk_end;
      end
    end

    always_ff @(posedge clk) begin
      if (mark_set) begin
        set_row_q  <= array_row;
        set_lane_q <= mark_lane_t'(array_base_q);
      end
    end

    assign mark_busy = set_read_q || set_write_q;

    // A row whose valid bit is clear reads as zero whatever the RAM holds, so
    // clearing the valid bits at the end of a walk clears every mark at once.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        row_valid_q <= '0;
      end else if (update_space_walk_end) begin
        row_valid_q <= '0;
      end else if (set_write_q) begin
        row_valid_q[set_row_q] <= 1'b1;
      end
    end

    // one port: a query, the read of a set or the write of a set
    assign ram_request = update_space_query || mark_set || set_write_q;
    assign ram_write   = set_write_q;
    assign ram_address = set_write_q ? set_row_q : mark_set ? array_row : query_row;

    always_comb begin
      ram_write_data = row_valid_q[set_row_q] ? ram_read_data : '0;
      ram_write_data[set_lane_q] = 1'b1;
    end

    dmt_ram_sp #(
        .DEPTH (MARK_ROWS),
        .LANE_W(MARK_LANES),
        .LANES (1)
    ) u_marks (
        .clk            (clk),
        .ram_request    (ram_request),
        .ram_write      (ram_write),
        .ram_address    (ram_address),
        .ram_lane_enable(1'b1),
        .ram_write_data (ram_write_data),
        .ram_read_data  (ram_read_data)
    );

    // the read data is held until the next read, so the answer stays valid
    // from two cycles after the query to the next set
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        query_valid_q <= 1'b0;
      end else if (update_space_query) begin
        query_valid_q <= row_valid_q[query_row];
      end
    end

    always_ff @(posedge clk) begin
      if (update_space_query) begin
        query_lane_q <= mark_lane_t'(update_space_query_base);
      end
    end

    assign space_update_private = query_valid_q && ram_read_data[query_lane_q];

  end

endmodule
