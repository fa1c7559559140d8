// Two-port SRAM wrapper on ASAP7 fakeregfile macros

module ism_sram_1r1w #(
    parameter  int DEPTH  = 64,
    parameter  int WIDTH  = 64,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_read_enable,
    input  logic [ADDR_W-1:0] i_read_addr,
    output logic [ WIDTH-1:0] o_read_data,
    input  logic              i_write_enable,
    input  logic [ADDR_W-1:0] i_write_addr,
    input  logic [ WIDTH-1:0] i_write_data
);

  localparam int FLOP_LIMIT = 4096;

  // Macro shapes of the platform, area in 0.001 um2
  localparam int NUM_SHAPES = 3;
  localparam int SHAPE_128X64 = 0;
  localparam int SHAPE_64X64 = 1;
  localparam int SHAPE_32X46 = 2;

  function automatic int shape_depth(input int shape);
    case (shape)
      SHAPE_128X64: return 128;
      SHAPE_64X64:  return 64;
      default:      return 32;
    endcase
  endfunction

  function automatic int shape_width(input int shape);
    return (shape == SHAPE_32X46) ? 46 : 64;
  endfunction

  function automatic longint shape_area(input int shape);
    case (shape)
      SHAPE_128X64: return 275188;
      SHAPE_64X64:  return 229324;
      default:      return 82413;
    endcase
  endfunction

  function automatic longint grid_macros(input int shape, input int depth, input int width);
    return longint'((depth + shape_depth(shape) - 1) / shape_depth(shape)) *
        longint'((width + shape_width(shape) - 1) / shape_width(shape));
  endfunction

  // Pick the shape whose grid covers the array in the least area
  function automatic int best_shape(input int depth, input int width);
    longint best_area;
    longint area;
    int     best;
    best      = SHAPE_128X64;
    best_area = -1;
    for (int shape = 0; shape < NUM_SHAPES; shape++) begin
      area = grid_macros(shape, depth, width) * shape_area(shape);
      if (best_area < 0 || area < best_area) begin
        best      = shape;
        best_area = area;
      end
    end
    return best;
  endfunction

  // Map an array over the flop limit to macros, and a smaller one only where it fills more than
  // half of the bits of its grid, so that no macro is placed mostly empty
  function automatic bit use_macros(input int depth, input int width);
    int     shape;
    longint grid_bits;
    shape = best_shape(depth, width);
    grid_bits = grid_macros(shape, depth, width) * longint'(shape_depth(shape) * shape_width(shape));
    return (depth * width > FLOP_LIMIT) || (2 * longint'(depth * width) > grid_bits);
  endfunction

  if (!use_macros(DEPTH, WIDTH)) begin : g_flops
    logic [WIDTH-1:0] mem[2 ** ADDR_W];
    logic [WIDTH-1:0] rdata_r;
    logic             write_in_range;

    // Size the array to the address range and drop writes past the depth, so that a read past it
    // stays inside the array, and synthesis removes the words never written
    if (DEPTH < 2 ** ADDR_W) begin : g_partial
      assign write_in_range = (i_write_addr < ADDR_W'(DEPTH));
    end else begin : g_whole
      assign write_in_range = 1'b1;
    end

    always_ff @(posedge i_clk) begin
      if (i_read_enable) begin
        rdata_r <= mem[i_read_addr];
      end
      if (i_write_enable && write_in_range) begin
        mem[i_write_addr] <= i_write_data;
      end
    end

    assign o_read_data = rdata_r;
  end else begin : g_macros
    localparam int SHAPE = best_shape(DEPTH, WIDTH);
    localparam int MACRO_DEPTH = shape_depth(SHAPE);
    localparam int MACRO_WIDTH = shape_width(SHAPE);
    localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;
    localparam int WIDE_W = COLUMNS * MACRO_WIDTH;

    logic [      WIDE_W-1:0]             write_wide;
    logic [        ROWS-1:0][WIDE_W-1:0] read_rows;
    logic [MACRO_ADDR_W-1:0]             read_word;
    logic [MACRO_ADDR_W-1:0]             write_word;
    logic [       ROW_W-1:0]             read_row;
    logic [       ROW_W-1:0]             write_row;
    logic [       ROW_W-1:0]             read_row_r;

    assign write_wide = WIDE_W'(i_write_data);

    // Split each address into macro row and word
    if (ROWS > 1) begin : g_rows
      assign read_row   = ROW_W'(i_read_addr >> MACRO_ADDR_W);
      assign write_row  = ROW_W'(i_write_addr >> MACRO_ADDR_W);
      assign read_word  = i_read_addr[MACRO_ADDR_W-1:0];
      assign write_word = i_write_addr[MACRO_ADDR_W-1:0];
    end else begin : g_row
      assign read_row   = '0;
      assign write_row  = '0;
      assign read_word  = MACRO_ADDR_W'(i_read_addr);
      assign write_word = MACRO_ADDR_W'(i_write_addr);
    end

    // Hold the row of the last read for the output select
    always_ff @(posedge i_clk) begin
      if (i_read_enable) begin
        read_row_r <= read_row;
      end
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row_macros
      logic read_here;
      logic write_here;

      assign read_here  = i_read_enable && (read_row == ROW_W'(row));
      assign write_here = i_write_enable && (write_row == ROW_W'(row));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        if (SHAPE == SHAPE_128X64) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (i_clk),
              .ren_in   (read_here),
              .raddr_in (read_word),
              .rdata_out(read_rows[row][column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (i_clk),
              .wen_in   (write_here),
              .waddr_in (write_word),
              .wdata_in (write_wide[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end else if (SHAPE == SHAPE_64X64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (i_clk),
              .ren_in   (read_here),
              .raddr_in (read_word),
              .rdata_out(read_rows[row][column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (i_clk),
              .wen_in   (write_here),
              .waddr_in (write_word),
              .wdata_in (write_wide[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (i_clk),
              .ren_in   (read_here),
              .raddr_in (read_word),
              .rdata_out(read_rows[row][column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (i_clk),
              .wen_in   (write_here),
              .waddr_in (write_word),
              .wdata_in (write_wide[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end
      end
    end

    if (ROWS > 1) begin : g_select
      assign o_read_data = read_rows[read_row_r][WIDTH-1:0];
    end else begin : g_single
      assign o_read_data = read_rows[0][WIDTH-1:0];
    end
  end

endmodule
