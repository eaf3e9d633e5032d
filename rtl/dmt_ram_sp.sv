module dmt_ram_sp #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned LANE_W = 32,
    parameter int unsigned LANES = 1,
    parameter bit OUTPUT_REGISTER = 1'b1,
    localparam int unsigned ADDRESS_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned DATA_W = LANES * LANE_W
) (
    input  logic                 clk,
    input  logic                 ram_request,
    input  logic                 ram_write,
    input  logic [ADDRESS_W-1:0] ram_address,
    input  logic [    LANES-1:0] ram_lane_enable,
    input  logic [   DATA_W-1:0] ram_write_data,
    output logic [   DATA_W-1:0] ram_read_data
);

  localparam int unsigned FLOP_BITS_MAX = 4096;

  typedef enum logic [3:0] {
    MACRO_FLOPS,
    MACRO_2048X39,
    MACRO_256X256,
    MACRO_256X128,
    MACRO_256X64,
    MACRO_256X34,
    MACRO_256X32,
    MACRO_128X64,
    MACRO_64X256
  } macro_kind_e;

  function automatic int unsigned macro_depth(macro_kind_e kind);
    case (kind)
      MACRO_2048X39: return 2048;
      MACRO_128X64:  return 128;
      MACRO_64X256:  return 64;
      default:       return 256;
    endcase
  endfunction

  function automatic int unsigned macro_width(macro_kind_e kind);
    case (kind)
      MACRO_2048X39: return 39;
      MACRO_256X256: return 256;
      MACRO_256X128: return 128;
      MACRO_256X64:  return 64;
      MACRO_256X34:  return 34;
      MACRO_256X32:  return 32;
      MACRO_128X64:  return 64;
      default:       return 256;
    endcase
  endfunction

  function automatic int unsigned lane_columns(macro_kind_e kind, int unsigned lane_w);
    return (lane_w + macro_width(kind) - 1) / macro_width(kind);
  endfunction

  // Macros are picked by depth: 2048x39 from 2048 rows up, the 128- and
  // 64-deep macros for short arrays, a 256-deep macro otherwise. Macro area
  // on this platform is close to proportional to its bits, so among the
  // 256-deep macros the one that holds a lane in the fewest bits wins, and
  // the wider one on a tie.
  function automatic macro_kind_e select_macro(int unsigned depth, int unsigned lane_w,
                                               int unsigned lanes);
    macro_kind_e candidates[5] = '{
        MACRO_256X256,
        MACRO_256X128,
        MACRO_256X64,
        MACRO_256X34,
        MACRO_256X32
    };
    macro_kind_e best = MACRO_256X256;
    if (depth * lane_w * lanes <= FLOP_BITS_MAX) begin
      return MACRO_FLOPS;
    end
    if (depth >= 2048) begin
      return MACRO_2048X39;
    end
    if (depth <= 64) begin
      return MACRO_64X256;
    end
    if (depth <= 128) begin
      return MACRO_128X64;
    end
    foreach (candidates[i]) begin
      if (lane_columns(
              candidates[i], lane_w
          ) * macro_width(
              candidates[i]
          ) < lane_columns(
              best, lane_w
          ) * macro_width(
              best
          )) begin
        best = candidates[i];
      end
    end
    return best;
  endfunction

  localparam macro_kind_e MACRO = select_macro(DEPTH, LANE_W, LANES);

  logic read_request;
  // unused without the output register
  /* verilator lint_off UNUSEDSIGNAL */
  logic read_pending;
  /* verilator lint_on UNUSEDSIGNAL */

  assign read_request = ram_request && !ram_write;

  // the pending flag needs no reset: the user holds reads off while it is in reset
  always_ff @(posedge clk) begin
    read_pending <= read_request;
  end

  if (MACRO == MACRO_FLOPS) begin : g_flops

    logic [LANES-1:0][LANE_W-1:0] memory     [DEPTH];
    logic [LANES-1:0][LANE_W-1:0] read_stage;

    // storage
    always_ff @(posedge clk) begin
      if (ram_request && ram_write) begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (ram_lane_enable[lane]) begin
            memory[ram_address][lane] <= ram_write_data[lane*LANE_W+:LANE_W];
          end
        end
      end
    end

    // first read cycle
    always_ff @(posedge clk) begin
      if (read_request) begin
        read_stage <= memory[ram_address];
      end
    end

    // output register
    if (OUTPUT_REGISTER) begin : g_output
      always_ff @(posedge clk) begin
        if (read_pending) begin
          ram_read_data <= read_stage;
        end
      end
    end else begin : g_direct
      assign ram_read_data = read_stage;
    end

  end else begin : g_macros

    localparam int unsigned MACRO_DEPTH = macro_depth(MACRO);
    localparam int unsigned MACRO_W = macro_width(MACRO);
    localparam int unsigned MACRO_ADDRESS_W = $clog2(MACRO_DEPTH);
    localparam int unsigned COLUMNS = lane_columns(MACRO, LANE_W);
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned PADDED_LANE_W = COLUMNS * MACRO_W;

    logic [          ROW_W-1:0]                                 request_row;
    logic [          ROW_W-1:0]                                 read_row;
    logic [MACRO_ADDRESS_W-1:0]                                 macro_address;
    logic [          LANES-1:0][PADDED_LANE_W-1:0]              padded_write_data;
    logic [          LANES-1:0][      COLUMNS-1:0][MACRO_W-1:0] tile_read_data     [ROWS];
    logic [          LANES-1:0][PADDED_LANE_W-1:0]              selected_read_data;

    // address split
    if (ROWS > 1) begin : g_rows
      assign request_row   = ram_address[ADDRESS_W-1:MACRO_ADDRESS_W];
      assign macro_address = ram_address[MACRO_ADDRESS_W-1:0];
    end else if (ADDRESS_W < MACRO_ADDRESS_W) begin : g_short
      assign request_row   = '0;
      assign macro_address = MACRO_ADDRESS_W'(ram_address);
    end else begin : g_single_row
      assign request_row   = '0;
      assign macro_address = ram_address;
    end

    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      if (PADDED_LANE_W > LANE_W) begin : g_pad
        assign padded_write_data[lane] = {
          {(PADDED_LANE_W - LANE_W) {1'b0}}, ram_write_data[lane*LANE_W+:LANE_W]
        };
      end else begin : g_exact
        assign padded_write_data[lane] = ram_write_data[lane*LANE_W+:LANE_W];
      end

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        for (genvar row = 0; row < ROWS; row++) begin : g_row
          logic               tile_enable;
          logic               tile_write;
          logic [MACRO_W-1:0] tile_write_data;

          // a write reaches only the enabled lanes, a read every lane of the row
          assign tile_enable = ram_request && (request_row == ROW_W'(row)) &&
              (!ram_write || ram_lane_enable[lane]);
          assign tile_write = ram_write;
          assign tile_write_data = padded_write_data[lane][column*MACRO_W+:MACRO_W];

          case (MACRO)
            MACRO_2048X39: begin : g_2048x39
              fakeram7_2048x39 u_macro (
                  .clk    (clk),
                  .ce_in  (tile_enable),
                  .we_in  (tile_write),
                  .addr_in(macro_address),
                  .wd_in  (tile_write_data),
                  .rd_out (tile_read_data[row][lane][column])
              );
            end
            MACRO_256X256: begin : g_256x256
              fakeram7_256x256 u_macro (
                  .clk    (clk),
                  .ce_in  (tile_enable),
                  .we_in  (tile_write),
                  .addr_in(macro_address),
                  .wd_in  (tile_write_data),
                  .rd_out (tile_read_data[row][lane][column])
              );
            end
            MACRO_256X128: begin : g_256x128
              fakeram_256x128 u_macro (
                  .clk    (clk),
                  .ce_in  (tile_enable),
                  .we_in  (tile_write),
                  .addr_in(macro_address),
                  .wd_in  (tile_write_data),
                  .rd_out (tile_read_data[row][lane][column])
              );
            end
            MACRO_256X64: begin : g_256x64
              fakeram_256x64 u_macro (
                  .clk    (clk),
                  .ce_in  (tile_enable),
                  .we_in  (tile_write),
                  .addr_in(macro_address),
                  .wd_in  (tile_write_data),
                  .rd_out (tile_read_data[row][lane][column])
              );
            end
            MACRO_256X34: begin : g_256x34
              fakeram7_256x34 u_macro (
                  .clk    (clk),
                  .ce_in  (tile_enable),
                  .we_in  (tile_write),
                  .addr_in(macro_address),
                  .wd_in  (tile_write_data),
                  .rd_out (tile_read_data[row][lane][column])
              );
            end
            MACRO_256X32: begin : g_256x32
              fakeram7_256x32 u_macro (
                  .clk    (clk),
                  .ce_in  (tile_enable),
                  .we_in  (tile_write),
                  .addr_in(macro_address),
                  .wd_in  (tile_write_data),
                  .rd_out (tile_read_data[row][lane][column])
              );
            end
            MACRO_128X64: begin : g_128x64
              fakeram7_128x64 u_macro (
                  .clk    (clk),
                  .ce_in  (tile_enable),
                  .we_in  (tile_write),
                  .addr_in(macro_address),
                  .wd_in  (tile_write_data),
                  .rd_out (tile_read_data[row][lane][column])
              );
            end
            default:
            begin : g_64x256
              fakeram7_64x256 u_macro (
                  .clk    (clk),
                  .ce_in  (tile_enable),
                  .we_in  (tile_write),
                  .addr_in(macro_address),
                  .wd_in  (tile_write_data),
                  .rd_out (tile_read_data[row][lane][column])
              );
            end
          endcase
        end
      end
    end

    // second read cycle: row select and output register; without the
    // register the data is valid in the cycle after the read alone
    always_ff @(posedge clk) begin
      if (read_request) begin
        read_row <= request_row;
      end
    end

    always_comb begin
      selected_read_data = '0;
      for (int row = 0; row < ROWS; row++) begin
        if (read_row == ROW_W'(row)) begin
          selected_read_data = selected_read_data | tile_read_data[row];
        end
      end
    end

    if (OUTPUT_REGISTER) begin : g_output
      always_ff @(posedge clk) begin
        if (read_pending) begin
          for (int lane = 0; lane < LANES; lane++) begin
            ram_read_data[lane*LANE_W+:LANE_W] <= selected_read_data[lane][LANE_W-1:0];
          end
        end
      end
    end else begin : g_direct
      for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_data
        assign ram_read_data[lane*LANE_W+:LANE_W] = selected_read_data[lane][LANE_W-1:0];
      end
    end

  end

endmodule
