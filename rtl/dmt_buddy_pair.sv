module dmt_buddy_pair #(
    parameter int unsigned LOWER_BITS = 2048,
    parameter bit UPPER_INIT = 1'b0,
    localparam int unsigned WORD_W = 64,
    localparam int unsigned CODE_W = 2,
    localparam int unsigned CODES_MAX = WORD_W / CODE_W,
    localparam int unsigned CODES = (LOWER_BITS / 2 < CODES_MAX) ? LOWER_BITS / 2 : CODES_MAX,
    localparam int unsigned ROWS = (LOWER_BITS + WORD_W - 1) / WORD_W,
    localparam int unsigned ROW_ADDRESS_W = (ROWS > 1) ? $clog2(ROWS) : 1
) (
    input logic clk,
    input logic rst_n,

    input  logic [ROW_ADDRESS_W-1:0] read_address,
    output logic [       WORD_W-1:0] read_lower,
    output logic [       WORD_W-1:0] read_upper,

    input logic [ROW_ADDRESS_W-1:0] write_address,
    input logic                     write_lower_request,
    input logic [       WORD_W-1:0] write_lower,
    input logic                     write_upper_request,
    input logic [       WORD_W-1:0] write_upper,

    output logic [ROWS-1:0] lower_summary,
    output logic [ROWS-1:0] upper_summary
);

  // Each block of the upper order and its two halves are stored as one code:
  // none, lower half free, upper half free, or the whole block free. Both
  // halves are never free together, since they would have merged.
  typedef enum logic [CODE_W-1:0] {
    CODE_NONE  = 2'b00,
    CODE_LOWER = 2'b01,
    CODE_UPPER = 2'b10,
    CODE_WHOLE = 2'b11
  } code_e;

  logic [        CODES-1:0][CODE_W-1:0] rows_q                 [ROWS];
  logic [        CODES-1:0][CODE_W-1:0] selected;
  logic [        CODES-1:0][CODE_W-1:0] written;
  logic                                 write_request;
  logic [         ROWS-1:0]             lower_summary_q;
  logic [         ROWS-1:0]             upper_summary_q;
  logic                                 summary_lower_update_q;
  logic                                 summary_upper_update_q;
  logic [ROW_ADDRESS_W-1:0]             summary_address_q;
  logic [       WORD_W-1:0]             summary_lower_q;
  logic [       WORD_W-1:0]             summary_upper_q;

  // a short pair leaves the top of the words unused
  logic [       WORD_W-1:0]             unused_lower;
  logic [       WORD_W-1:0]             unused_upper;

  assign unused_lower  = write_lower;
  assign unused_upper  = write_upper;

  assign write_request = write_lower_request || write_upper_request;

  // encode
  always_comb begin
    for (int i = 0; i < CODES; i++) begin
      if (write_upper[i]) begin
        written[i] = CODE_WHOLE;
      end else if (write_lower[2*i]) begin
        written[i] = CODE_LOWER;
      end else if (write_lower[2*i+1]) begin
        written[i] = CODE_UPPER;
      end else begin
        written[i] = CODE_NONE;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int r = 0; r < ROWS; r++) begin
        rows_q[r] <= {CODES{UPPER_INIT ? CODE_WHOLE : CODE_NONE}};
      end
    end else if (write_request) begin
      for (int r = 0; r < ROWS; r++) begin
        if (write_address == ROW_ADDRESS_W'(r)) begin
          rows_q[r] <= written;
        end
      end
    end
  end

  // Summaries are updated one cycle behind the write, to keep the word
  // compare off the write path. An allocation reads them no earlier than two
  // cycles after a write.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      summary_lower_update_q <= 1'b0;
      summary_upper_update_q <= 1'b0;
    end else begin
      summary_lower_update_q <= write_lower_request;
      summary_upper_update_q <= write_upper_request;
    end
  end

  always_ff @(posedge clk) begin
    if (write_request) begin
      summary_address_q <= write_address;
      summary_lower_q   <= write_lower;
      summary_upper_q   <= write_upper;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lower_summary_q <= '0;
      upper_summary_q <= {ROWS{UPPER_INIT}};
    end else begin
      for (int r = 0; r < ROWS; r++) begin
        if (summary_address_q == ROW_ADDRESS_W'(r)) begin
          if (summary_lower_update_q) begin
            lower_summary_q[r] <= summary_lower_q != '0;
          end
          if (summary_upper_update_q) begin
            upper_summary_q[r] <= summary_upper_q != '0;
          end
        end
      end
    end
  end

  assign lower_summary = lower_summary_q;
  assign upper_summary = upper_summary_q;

  // read and decode
  always_comb begin
    selected = '0;
    for (int r = 0; r < ROWS; r++) begin
      if (read_address == ROW_ADDRESS_W'(r)) begin
        selected = rows_q[r];
      end
    end
  end

  always_comb begin
    read_lower = '0;
    read_upper = '0;
    for (int i = 0; i < CODES; i++) begin
      read_lower[2*i]   = selected[i] == CODE_LOWER;
      read_lower[2*i+1] = selected[i] == CODE_UPPER;
      read_upper[i]     = selected[i] == CODE_WHOLE;
    end
  end

endmodule
