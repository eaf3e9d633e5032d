module dmt_buddy_alloc
  import dmt_lpm_pkg::*;
#(
    parameter int unsigned LEAVES = 2048,
    parameter int unsigned ORDER_MAX = 8,
    localparam int unsigned ADDRESS_W = $clog2(LEAVES)
) (
    input logic clk,
    input logic rst_n,

    // allocation
    output logic                       alloc_update_ready,
    input  logic                       update_alloc_request,
    input  lpm_order_t                 update_alloc_order,
    output logic                       alloc_update_done,
    output logic                       alloc_update_ok,
    output logic       [ADDRESS_W-1:0] alloc_update_base,

    // free
    output logic                       alloc_update_free_ready,
    input  logic                       update_alloc_free,
    input  logic       [ADDRESS_W-1:0] update_alloc_free_base,
    input  lpm_order_t                 update_alloc_free_order,

    output logic [LPM_FREE_COUNT_W-1:0] alloc_update_free_count
);

  localparam int unsigned ORDERS = ORDER_MAX + 1;
  localparam int unsigned WORD_W = 64;
  localparam int unsigned BIT_INDEX_W = $clog2(WORD_W);
  localparam int unsigned WORDS_MAX = (LEAVES + WORD_W - 1) / WORD_W;
  localparam int unsigned WORD_ADDRESS_W = (WORDS_MAX > 1) ? $clog2(WORDS_MAX) : 1;

  // same limit as the RAM wrapper, below which it builds flops
  localparam int unsigned FLOP_BITS_MAX = 4096;

  function automatic bit order_in_ram(int unsigned order);
    return (LEAVES >> order) > FLOP_BITS_MAX;
  endfunction

  // orders 0 to RAM_ORDERS-1 sit in RAM
  function automatic int unsigned ram_orders();
    int unsigned count;
    count = 0;
    for (int unsigned m = 0; m < ORDERS; m++) begin
      if (order_in_ram(m)) begin
        count = m + 1;
      end
    end
    return count;
  endfunction

  localparam int unsigned RAM_ORDERS = ram_orders();
  localparam bit HAS_RAM = RAM_ORDERS > 0;

  // Orders in flops are stored in pairs from the first of them up, which
  // saves a third of their registers. The upper order of a pair has 32
  // blocks to a word, so that a word of each order covers the same leaves.
  function automatic bit pair_lower(int order);
    return order >= int'(RAM_ORDERS) && (order - int'(RAM_ORDERS)) % 2 == 0 &&
        order < int'(ORDER_MAX);
  endfunction

  function automatic bit pair_upper(int order);
    return order > int'(RAM_ORDERS) && (order - int'(RAM_ORDERS)) % 2 == 1;
  endfunction

  localparam int unsigned UPPER_SHIFT = BIT_INDEX_W - 1;

  function automatic int unsigned word_shift(int order);
    return pair_upper(order) ? UPPER_SHIFT : BIT_INDEX_W;
  endfunction

  // word address and bit of the block at an order that holds a base
  function automatic logic [ADDRESS_W-1:0] block_word(logic [ADDRESS_W-1:0] base, int order);
    return (base >> order) >> word_shift(order);
  endfunction

  function automatic logic [BIT_INDEX_W-1:0] block_bit(logic [ADDRESS_W-1:0] base, int order);
    return BIT_INDEX_W'(base >> order) & BIT_INDEX_W'((1 << word_shift(order)) - 1);
  endfunction

  // a RAM read takes two cycles, so frees spend two more cycles in the pipeline
  localparam int unsigned FREE_STAGES = HAS_RAM ? 3 : 1;

  typedef enum logic [3:0] {
    ALLOC_IDLE,
    ALLOC_WAIT,
    ALLOC_ORDER,
    ALLOC_WORD,
    ALLOC_READ,
    ALLOC_READ_WAIT,
    ALLOC_FIND,
    ALLOC_PREPARE,
    ALLOC_COMMIT
  } alloc_state_e;

  function automatic logic [WORD_ADDRESS_W-1:0] lowest_word(logic [WORDS_MAX-1:0] bits);
    logic [WORDS_MAX-1:0] any;
    logic [WORDS_MAX-1:0][WORD_ADDRESS_W-1:0] index;
    for (int i = 0; i < WORDS_MAX; i++) begin
      any[i]   = bits[i];
      index[i] = WORD_ADDRESS_W'(i);
    end
    for (int width = WORDS_MAX; width > 1; width = width >> 1) begin
      for (int i = 0; i < width / 2; i++) begin
        index[i] = any[2*i] ? index[2*i] : index[2*i+1];
        any[i]   = any[2*i] || any[2*i+1];
      end
    end
    return index[0];
  endfunction

  function automatic logic [BIT_INDEX_W-1:0] lowest_bit(logic [WORD_W-1:0] bits);
    logic [WORD_W-1:0] any;
    logic [WORD_W-1:0][BIT_INDEX_W-1:0] index;
    for (int i = 0; i < WORD_W; i++) begin
      any[i]   = bits[i];
      index[i] = BIT_INDEX_W'(i);
    end
    for (int width = WORD_W; width > 1; width = width >> 1) begin
      for (int i = 0; i < width / 2; i++) begin
        index[i] = any[2*i] ? index[2*i] : index[2*i+1];
        any[i]   = any[2*i] || any[2*i+1];
      end
    end
    return index[0];
  endfunction

  // bitmaps
  logic         [          ORDERS-1:0]                bitmap_ready;
  logic         [          ORDERS-1:0]                bitmap_idle;
  logic         [          ORDERS-1:0]                bitmap_read_request;
  logic         [          ORDERS-1:0]                bitmap_write_request;
  logic         [          ORDERS-1:0]                write_request;
  logic         [          ORDERS-1:0]                write_request_q;
  logic         [          ORDERS-1:0][   WORD_W-1:0] bitmap_read_data;
  logic         [          ORDERS-1:0][WORDS_MAX-1:0] bitmap_summary;
  logic                                               init_done;

  // free pipeline
  logic         [     FREE_STAGES-1:0]                free_valid_q;
  logic         [     FREE_STAGES-1:0][ADDRESS_W-1:0] free_base_q;
  lpm_order_t   [     FREE_STAGES-1:0]                free_order_q;
  logic                                               free_busy;
  logic                                               free_ram_read;
  logic                                               compute_valid;
  logic         [       ADDRESS_W-1:0]                compute_base;
  lpm_order_t                                         compute_order;
  logic         [          ORDERS-1:0]                compute_buddy_free;
  logic         [          ORDERS-1:0]                compute_write;
  logic         [          ORDERS-1:0][   WORD_W-1:0] compute_word;
  logic                                               free_write_q;

  // allocation
  alloc_state_e                                       alloc_state_q;
  lpm_order_t                                         alloc_order_q;
  lpm_order_t                                         alloc_pick_q;
  logic         [  WORD_ADDRESS_W-1:0]                alloc_word_q;
  logic         [  WORD_ADDRESS_W-1:0]                pick_word_address;
  logic                                               find_next;
  logic                                               prepare_next;
  logic         [       ADDRESS_W-1:0]                free_next_base;
  logic         [       ADDRESS_W-1:0]                alloc_base_q;
  logic                                               alloc_done_q;
  logic                                               alloc_ok_q;
  logic         [          ORDERS-1:0]                order_any;
  logic                                               pick_found;
  lpm_order_t                                         pick_order;
  logic         [       WORDS_MAX-1:0]                pick_summary;
  logic         [          WORD_W-1:0]                pick_word;
  logic         [     BIT_INDEX_W-1:0]                pick_bit;
  logic         [       ADDRESS_W-1:0]                pick_base;
  logic                                               alloc_find;
  logic                                               alloc_prepare;
  logic                                               alloc_commit;
  logic                                               alloc_find_q;
  logic                                               alloc_prepare_q;
  logic                                               alloc_commit_q;
  logic         [          ORDERS-1:0]                alloc_taken_q;
  logic         [          ORDERS-1:0]                alloc_split_q;

  logic         [LPM_FREE_COUNT_W-1:0]                free_count_q;

  assign init_done = bitmap_ready == '1;

  // free pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_valid_q <= '0;
    end else begin
      free_valid_q <= FREE_STAGES'({free_valid_q, update_alloc_free});
    end
  end

  always_ff @(posedge clk) begin
    free_base_q[0]  <= update_alloc_free_base;
    free_order_q[0] <= update_alloc_free_order;
    for (int s = 1; s < FREE_STAGES; s++) begin
      free_base_q[s]  <= free_base_q[s-1];
      free_order_q[s] <= free_order_q[s-1];
    end
  end

  assign compute_valid = free_valid_q[FREE_STAGES-1];
  assign compute_base = free_base_q[FREE_STAGES-1];
  assign compute_order = free_order_q[FREE_STAGES-1];
  assign free_busy = free_valid_q != '0 || free_write_q || bitmap_idle != '1;

  // write stage, shared with the commit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_write_q    <= 1'b0;
      write_request_q <= '0;
    end else begin
      free_write_q    <= compute_valid;
      write_request_q <= write_request;
    end
  end

  // RAM reads must be two cycles apart, so no free is taken while one is issued
  assign free_ram_read = bitmap_read_request != '0;

  // Merge up to the first order whose buddy is taken. Each order takes the
  // AND of the buddies below it rather than a carry through the orders, which
  // kept the free's write a chain of every order long.
  always_comb begin
    for (int m = 0; m < ORDERS; m++) begin
      logic reach;
      reach = lpm_order_t'(m) >= compute_order;
      for (int j = 0; j < m; j++) begin
        reach = reach && (lpm_order_t'(j) < compute_order || compute_buddy_free[j]);
      end
      compute_write[m] = compute_valid && reach;
    end
  end

  // allocation steps
  always_comb begin
    for (int m = 0; m < ORDERS; m++) begin
      order_any[m] = bitmap_summary[m] != '0;
    end
  end

  always_comb begin
    pick_found = 1'b0;
    pick_order = '0;
    for (int m = ORDERS - 1; m >= 0; m--) begin
      if (order_any[m] && m >= int'(alloc_order_q)) begin
        pick_found = 1'b1;
        pick_order = lpm_order_t'(m);
      end
    end
  end

  always_comb begin
    pick_summary = '0;
    pick_word = '0;
    for (int m = 0; m < ORDERS; m++) begin
      if (alloc_pick_q == lpm_order_t'(m)) begin
        pick_summary = bitmap_summary[m];
        pick_word = bitmap_read_data[m];
      end
    end
  end

  assign pick_bit = lowest_bit(pick_word);

  always_comb begin
    pick_base = '0;
    for (int m = 0; m < ORDERS; m++) begin
      if (alloc_pick_q == lpm_order_t'(m)) begin
        pick_base = ((ADDRESS_W'(alloc_word_q) << word_shift(m)) | ADDRESS_W'(pick_bit)) << m;
      end
    end
  end

  // The find, prepare and commit steps drive every bitmap, so each has a
  // flop of its own instead of a decode of the state.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_find_q    <= 1'b0;
      alloc_prepare_q <= 1'b0;
      alloc_commit_q  <= 1'b0;
    end else begin
      alloc_find_q    <= find_next;
      alloc_prepare_q <= prepare_next;
      alloc_commit_q <= alloc_state_q == ALLOC_PREPARE;
    end
  end

  assign find_next = (alloc_state_q == ALLOC_WORD && !HAS_RAM) || alloc_state_q == ALLOC_READ_WAIT;
  assign prepare_next = alloc_state_q == ALLOC_FIND;
  assign alloc_find = alloc_find_q;
  assign alloc_prepare = alloc_prepare_q;
  assign alloc_commit = alloc_commit_q;

  // orders taken and split by the commit
  always_ff @(posedge clk) begin
    if (alloc_find) begin
      for (int m = 0; m < ORDERS; m++) begin
        alloc_taken_q[m] <= alloc_pick_q == lpm_order_t'(m);
        alloc_split_q[m] <= lpm_order_t'(m) >= alloc_order_q && lpm_order_t'(m) < alloc_pick_q;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_state_q <= ALLOC_IDLE;
      alloc_done_q  <= 1'b0;
      alloc_ok_q    <= 1'b0;
    end else begin
      alloc_done_q <= 1'b0;
      alloc_ok_q   <= 1'b0;
      case (alloc_state_q)
        ALLOC_IDLE: begin
          if (update_alloc_request) begin
            alloc_state_q <= update_alloc_free ? ALLOC_WAIT : ALLOC_ORDER;
          end
        end
        ALLOC_WAIT: begin
          if (!free_busy) begin
            alloc_state_q <= ALLOC_ORDER;
          end
        end
        ALLOC_ORDER: begin
          if (pick_found) begin
            alloc_state_q <= ALLOC_WORD;
          end else begin
            alloc_state_q <= ALLOC_IDLE;
            alloc_done_q  <= 1'b1;
          end
        end
        ALLOC_WORD: alloc_state_q <= HAS_RAM ? ALLOC_READ : ALLOC_FIND;
        ALLOC_READ: alloc_state_q <= ALLOC_READ_WAIT;
        ALLOC_READ_WAIT: alloc_state_q <= ALLOC_FIND;
        ALLOC_FIND: alloc_state_q <= ALLOC_PREPARE;
        ALLOC_PREPARE: alloc_state_q <= ALLOC_COMMIT;
        default: begin
          alloc_state_q <= ALLOC_IDLE;
          alloc_done_q  <= 1'b1;
          alloc_ok_q    <= 1'b1;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_state_q == ALLOC_IDLE) begin
      alloc_order_q <= update_alloc_order;
    end
    if (alloc_state_q == ALLOC_ORDER) begin
      alloc_pick_q <= pick_order;
    end
    if (alloc_state_q == ALLOC_WORD) begin
      alloc_word_q <= pick_word_address;
    end
    if (alloc_find) begin
      alloc_base_q <= pick_base;
    end
  end

  assign pick_word_address = lowest_word(pick_summary);

  // the base of the free that reaches the last stage in the next cycle
  if (FREE_STAGES > 1) begin : g_free_next
    assign free_next_base = free_base_q[FREE_STAGES-2];
  end else begin : g_free_next_input
    assign free_next_base = update_alloc_free_base;
  end

  assign alloc_update_ready = init_done && alloc_state_q == ALLOC_IDLE && !free_busy;
  assign alloc_update_done = alloc_done_q;
  assign alloc_update_ok = alloc_ok_q;
  assign alloc_update_base = alloc_base_q;
  assign alloc_update_free_ready = init_done && alloc_state_q == ALLOC_IDLE && !free_ram_read;

  // A free is counted from its first pipeline register, a cycle after the
  // request. The request waits on the ready of every memory, which left no
  // time for the add in the same cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_count_q <= LPM_FREE_COUNT_W'(LEAVES);
    end else if (alloc_commit || free_valid_q[0]) begin
      free_count_q <= free_count_q -
          (alloc_commit ? LPM_FREE_COUNT_W'(1) << alloc_order_q : '0) +
          (free_valid_q[0] ? LPM_FREE_COUNT_W'(1) << free_order_q[0] : '0);
    end
  end

  assign alloc_update_free_count = free_count_q;

  // one bitmap per order
  for (genvar m = 0; m < ORDERS; m++) begin : g_order
    localparam int unsigned BITS = LEAVES >> m;
    localparam int unsigned SHIFT = word_shift(m);
    localparam int unsigned WORDS = ((BITS - 1) >> SHIFT) + 1;
    localparam int unsigned BANK_ADDRESS_W = (WORDS > 1) ? $clog2(WORDS) : 1;
    localparam bit IN_RAM = order_in_ram(m);
    localparam int unsigned PARTNER = pair_lower(m) ? m + 1 : pair_upper(m) ? m - 1 : m;

    logic [BANK_ADDRESS_W-1:0] free_address;
    logic [   BIT_INDEX_W-1:0] free_position;
    logic                      free_merge;
    logic [        WORD_W-1:0] free_data;
    logic [BANK_ADDRESS_W-1:0] base_address;
    logic [   BIT_INDEX_W-1:0] base_position;
    logic [        WORD_W-1:0] prepare_data;
    logic [BANK_ADDRESS_W-1:0] read_address;
    logic [BANK_ADDRESS_W-1:0] write_address_q;
    logic [        WORD_W-1:0] write_data_q;
    logic                      forward_q;

    // the block at this order that holds the freed block
    assign free_address = BANK_ADDRESS_W'(block_word(compute_base, m));
    assign free_position = block_bit(compute_base, m);

    // the block at this order that holds the allocated block
    assign base_address = BANK_ADDRESS_W'(block_word(alloc_base_q, m));
    assign base_position = block_bit(alloc_base_q, m);

    if (IN_RAM) begin : g_ram_read
      logic [BANK_ADDRESS_W-1:0] find_address;

      assign find_address = alloc_word_q[BANK_ADDRESS_W-1:0];
      assign bitmap_read_request[m] = (alloc_state_q == ALLOC_READ && alloc_pick_q == lpm_order_t'(m)) ||
          (free_valid_q[0] && free_order_q[0] <= lpm_order_t'(m));
      assign read_address = (alloc_state_q == ALLOC_READ) ?
          find_address : BANK_ADDRESS_W'(block_word(free_base_q[0], m));
    end else begin : g_flop_read
      logic [     ADDRESS_W-1:0] next_base;
      logic [BANK_ADDRESS_W-1:0] read_address_q;

      // Flops are read in the cycle that uses the word. The address is chosen
      // a cycle ahead and registered, to keep its select off the read.
      assign next_base = prepare_next ? pick_base : free_next_base;

      always_ff @(posedge clk) begin
        if (find_next) begin
          read_address_q <= (alloc_state_q == ALLOC_WORD) ?
              pick_word_address[BANK_ADDRESS_W-1:0] : alloc_word_q[BANK_ADDRESS_W-1:0];
        end else begin
          read_address_q <= BANK_ADDRESS_W'(block_word(next_base, m));
        end
      end

      assign bitmap_read_request[m] = 1'b0;
      assign read_address = read_address_q;
    end

    // The word in the write stage has not reached the bitmap, so a free right
    // behind it takes that word instead. A pair writes both words of its row.
    // The select is registered with the write, from the address of the free
    // that comes next; a commit is never followed by a free in this stage.
    always_ff @(posedge clk) begin
      forward_q <= (compute_write[m] || compute_write[PARTNER]) &&
          free_address == BANK_ADDRESS_W'(block_word(free_next_base, m));
    end

    assign compute_word[m] = forward_q ? write_data_q : bitmap_read_data[m];
    assign compute_buddy_free[m] = m < ORDER_MAX && compute_word[m][free_position^BIT_INDEX_W'(1)];

    // A free writes back one changed bit: the merged buddy is cleared, or the
    // freed block is set. The bit positions come from the registered base, so
    // only the merge decision is late.
    assign free_merge = compute_write[m] && compute_buddy_free[m];

    always_comb begin
      for (int i = 0; i < WORD_W; i++) begin
        if (free_merge) begin
          free_data[i] = compute_word[m][i] && BIT_INDEX_W'(i) != (free_position ^ BIT_INDEX_W'(1));
        end else if (BIT_INDEX_W'(i) == free_position) begin
          free_data[i] = compute_write[m];
        end else begin
          free_data[i] = compute_word[m][i];
        end
      end
    end

    // The taken order clears its block in the word that the find step read (a
    // RAM word is held since then). A split order has no free block, so its
    // word is the upper half alone and is not read. Any other order keeps the
    // word read here, which a pair needs when only its partner order is written.
    always_comb begin
      prepare_data = bitmap_read_data[m];
      if (alloc_split_q[m]) begin
        prepare_data = '0;
        prepare_data[base_position^BIT_INDEX_W'(1)] = 1'b1;
      end else if (alloc_taken_q[m]) begin
        prepare_data[base_position] = 1'b0;
      end
    end

    // the bitmaps see registered writes only
    assign write_request[m] = (alloc_prepare && (alloc_taken_q[m] || alloc_split_q[m])) ||
        compute_write[m];

    always_ff @(posedge clk) begin
      if (alloc_prepare || compute_valid) begin
        write_address_q <= alloc_prepare ? base_address : free_address;
        write_data_q    <= alloc_prepare ? prepare_data : free_data;
      end
    end

    assign bitmap_write_request[m] = write_request_q[m];

    if (pair_lower(m)) begin : g_pair
      logic [    WORDS-1:0] lower_summary;
      logic [    WORDS-1:0] upper_summary;
      logic [WORDS_MAX-1:0] padded_lower_summary;
      logic [WORDS_MAX-1:0] padded_upper_summary;

      dmt_buddy_pair #(
          .LOWER_BITS(BITS),
          .UPPER_INIT(m + 1 == ORDER_MAX)
      ) u_pair (
          .clk                (clk),
          .rst_n              (rst_n),
          .read_address       (read_address),
          .read_lower         (bitmap_read_data[m]),
          .read_upper         (bitmap_read_data[m+1]),
          .write_address      (write_address_q),
          .write_lower_request(bitmap_write_request[m]),
          .write_lower        (write_data_q),
          .write_upper_request(bitmap_write_request[m+1]),
          .write_upper        (g_order[m+1].write_data_q),
          .lower_summary      (lower_summary),
          .upper_summary      (upper_summary)
      );

      always_comb begin
        padded_lower_summary = '0;
        padded_upper_summary = '0;
        padded_lower_summary[WORDS-1:0] = lower_summary;
        padded_upper_summary[WORDS-1:0] = upper_summary;
      end

      assign bitmap_summary[m]   = padded_lower_summary;
      assign bitmap_summary[m+1] = padded_upper_summary;
      assign bitmap_ready[m+1:m] = '1;
      assign bitmap_idle[m+1:m]  = '1;

    end else if (pair_upper(m)) begin : g_pair_upper
      // the row address is the same for both orders of a pair, and the lower one drives it
      logic [BANK_ADDRESS_W-1:0] unused_read_address;
      logic [BANK_ADDRESS_W-1:0] unused_write_address;

      assign unused_read_address  = read_address;
      assign unused_write_address = write_address_q;

    end else begin : g_single
      logic [    WORDS-1:0] summary;
      logic [WORDS_MAX-1:0] padded_summary;

      dmt_buddy_bitmap #(
          .BITS  (BITS),
          .IN_RAM(IN_RAM),
          .INIT  (m == ORDER_MAX)
      ) u_bitmap (
          .clk          (clk),
          .rst_n        (rst_n),
          .bitmap_ready (bitmap_ready[m]),
          .bitmap_idle  (bitmap_idle[m]),
          .read_request (bitmap_read_request[m]),
          .read_address (read_address),
          .read_data    (bitmap_read_data[m]),
          .write_request(bitmap_write_request[m]),
          .write_address(write_address_q),
          .write_data   (write_data_q),
          .summary      (summary)
      );

      always_comb begin
        padded_summary = '0;
        padded_summary[WORDS-1:0] = summary;
      end

      assign bitmap_summary[m] = padded_summary;
    end
  end

endmodule
