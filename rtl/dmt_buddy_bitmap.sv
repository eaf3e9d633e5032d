module dmt_buddy_bitmap #(
    parameter int unsigned BITS = 2048,
    parameter bit IN_RAM = 1'b0,
    parameter bit INIT = 1'b0,
    localparam int unsigned WORD_W = 64,
    localparam int unsigned WORDS = (BITS + WORD_W - 1) / WORD_W,
    localparam int unsigned WORD_ADDRESS_W = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input logic clk,
    input logic rst_n,

    output logic bitmap_ready,
    output logic bitmap_idle,

    input  logic                      read_request,
    input  logic [WORD_ADDRESS_W-1:0] read_address,
    output logic [        WORD_W-1:0] read_data,

    input logic                      write_request,
    input logic [WORD_ADDRESS_W-1:0] write_address,
    input logic [        WORD_W-1:0] write_data,

    output logic [WORDS-1:0] summary
);

  localparam int unsigned USED_W = (BITS < WORD_W) ? BITS : WORD_W;

  logic [WORDS-1:0] summary_q;
  logic summary_update_q;
  logic [WORD_ADDRESS_W-1:0] written_address_q;
  logic [WORD_W-1:0] written_data_q;

  // Summary bit per word, one cycle behind the write to keep the word's
  // compare off the write path. An allocation reads the summaries no earlier
  // than two cycles after a write, so it never sees the old value. The
  // registered write also serves the RAM's hold and forwarding.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      summary_update_q <= 1'b0;
    end else begin
      summary_update_q <= write_request;
    end
  end

  always_ff @(posedge clk) begin
    if (write_request) begin
      written_address_q <= write_address;
      written_data_q    <= write_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      summary_q <= {WORDS{INIT}};
    end else if (summary_update_q) begin
      for (int w = 0; w < WORDS; w++) begin
        if (written_address_q == WORD_ADDRESS_W'(w)) begin
          summary_q[w] <= written_data_q != '0;
        end
      end
    end
  end

  assign summary = summary_q;

  if (!IN_RAM) begin : g_flops

    logic [USED_W-1:0] words_q           [WORDS];
    logic [USED_W-1:0] selected;

    // flops need no read request, and a short bitmap leaves the top of the word unused
    logic              unused_request;
    logic [WORD_W-1:0] unused_write_data;

    assign unused_request = read_request;
    assign unused_write_data = write_data;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int w = 0; w < WORDS; w++) begin
          words_q[w] <= {USED_W{INIT}};
        end
      end else if (write_request) begin
        for (int w = 0; w < WORDS; w++) begin
          if (write_address == WORD_ADDRESS_W'(w)) begin
            words_q[w] <= write_data[USED_W-1:0];
          end
        end
      end
    end

    // the read is combinational, so a write shows in the next cycle
    always_comb begin
      selected = '0;
      for (int w = 0; w < WORDS; w++) begin
        if (read_address == WORD_ADDRESS_W'(w)) begin
          selected = words_q[w];
        end
      end
    end

    always_comb begin
      read_data = '0;
      read_data[USED_W-1:0] = selected;
    end

    assign bitmap_ready = 1'b1;
    assign bitmap_idle  = 1'b1;

  end else begin : g_ram

    logic                      clear_q;
    logic [WORD_ADDRESS_W-1:0] clear_address_q;
    logic                      pending_q;
    logic                      last_valid_q;
    logic [WORD_ADDRESS_W-1:0] read_address_q;
    logic                      forward_q;

    logic                      ram_request;
    logic                      ram_write;
    logic [WORD_ADDRESS_W-1:0] ram_address;
    logic [        WORD_W-1:0] ram_write_data;
    logic [        WORD_W-1:0] ram_read_data;

    // clear after reset
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        clear_q         <= 1'b1;
        clear_address_q <= '0;
      end else if (clear_q) begin
        clear_address_q <= clear_address_q + 1'b1;
        if (clear_address_q == WORD_ADDRESS_W'(WORDS - 1)) begin
          clear_q <= 1'b0;
        end
      end
    end

    // A write that meets a read is held for one cycle and goes out in the
    // next one. Reads come at most every second cycle, so the port is then
    // free and the hold never overflows.
    always_comb begin
      ram_request    = 1'b0;
      ram_write      = 1'b0;
      ram_address    = read_address;
      ram_write_data = write_data;
      if (clear_q) begin
        ram_request    = 1'b1;
        ram_write      = 1'b1;
        ram_address    = clear_address_q;
        ram_write_data = {WORD_W{INIT}};
      end else if (read_request) begin
        ram_request = 1'b1;
      end else if (pending_q) begin
        ram_request    = 1'b1;
        ram_write      = 1'b1;
        ram_address    = written_address_q;
        ram_write_data = written_data_q;
      end else if (write_request) begin
        ram_request = 1'b1;
        ram_write   = 1'b1;
        ram_address = write_address;
      end
    end

    // last write, held for forwarding
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending_q    <= 1'b0;
        last_valid_q <= 1'b0;
      end else begin
        if (write_request) begin
          pending_q    <= read_request || pending_q;
          last_valid_q <= 1'b1;
        end else if (!read_request) begin
          pending_q <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (read_request) begin
        read_address_q <= read_address;
      end
    end

    dmt_ram_sp #(
        .DEPTH (WORDS),
        .LANE_W(WORD_W),
        .LANES (1)
    ) u_ram (
        .clk            (clk),
        .ram_request    (ram_request),
        .ram_write      (ram_write),
        .ram_address    (ram_address),
        .ram_lane_enable(1'b1),
        .ram_write_data (ram_write_data),
        .ram_read_data  (ram_read_data)
    );

    // A read sees every write issued before it. The only later write it can
    // miss is the last one, so that word is taken from the hold register. The
    // data stays until the next read and follows later writes to its word.
    // The select is registered from the next values of both addresses, to
    // keep the address compare off the read data.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        forward_q <= 1'b0;
      end else begin
        forward_q <= (write_request || last_valid_q) &&
            (write_request ? write_address : written_address_q) ==
            (read_request ? read_address : read_address_q);
      end
    end

    assign read_data = forward_q ? written_data_q : ram_read_data;
    assign bitmap_ready = !clear_q;
    assign bitmap_idle = !pending_q;

  end

endmodule
