// ============================================================================
// hx_ram_1r1w.v : one-read one-write RAM wrapper, flops or ASAP7 macros
// ============================================================================
`default_nettype none

module hx_ram_1r1w #(
    parameter WIDTH = 512,
    parameter DEPTH = 64
) (
    input  wire                     clk,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] waddr,
    input  wire [        WIDTH-1:0] wdata,
    input  wire                     re,
    input  wire [$clog2(DEPTH)-1:0] raddr,
    output wire [        WIDTH-1:0] rdata
);

  localparam ADDR_W = $clog2(DEPTH);

  // Arrays of 4,096 bits or less stay in flops
`ifdef HX_USE_MACROS
  localparam MACRO_MIN_BITS = 4096;
  localparam USE_MACRO = (WIDTH * DEPTH > MACRO_MIN_BITS);
`else
  localparam USE_MACRO = 0;
`endif

  // --------------------------------------------------------------------------
  // Macro choice
  // --------------------------------------------------------------------------
  // Index 0..2: fakeregfile 128x64, 64x64, 32x46
  localparam NUM_MACROS = 3;

  function integer macro_depth;
    input integer index;
    begin
      case (index)
        0:       macro_depth = 128;
        1:       macro_depth = 64;
        default: macro_depth = 32;
      endcase
    end
  endfunction

  function integer macro_width;
    input integer index;
    begin
      case (index)
        0:       macro_width = 64;
        1:       macro_width = 64;
        default: macro_width = 46;
      endcase
    end
  endfunction

  `include "hx_ram_tiling.vh"

  generate
    if (USE_MACRO) begin : g_macro

      // ----------------------------------------------------------------------
      // Macro tiling
      // ----------------------------------------------------------------------
      localparam MACRO = best_macro(WIDTH, DEPTH);
      localparam MACRO_DEPTH = macro_depth(MACRO);
      localparam MACRO_WIDTH = macro_width(MACRO);
      localparam MACRO_ADDR_W = $clog2(MACRO_DEPTH);
      localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
      localparam WIDE_W = COLUMNS * MACRO_WIDTH;
      localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

      wire [      WIDE_W-1:0] wdata_wide;
      wire [MACRO_ADDR_W-1:0] macro_waddr;
      wire [MACRO_ADDR_W-1:0] macro_raddr;
      wire [       ROW_W-1:0] write_row;
      wire [       ROW_W-1:0] read_row;
      wire [      WIDE_W-1:0] row_rdata    [0:ROWS-1];
      reg  [       ROW_W-1:0] read_row_reg;

      assign wdata_wide[WIDTH-1:0] = wdata;
      if (WIDE_W > WIDTH) begin : g_pad
        assign wdata_wide[WIDE_W-1:WIDTH] = {(WIDE_W - WIDTH) {1'b0}};
      end

      if (ADDR_W >= MACRO_ADDR_W) begin : g_addr_cut
        assign macro_waddr = waddr[MACRO_ADDR_W-1:0];
        assign macro_raddr = raddr[MACRO_ADDR_W-1:0];
      end else begin : g_addr_extend
        assign macro_waddr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, waddr};
        assign macro_raddr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, raddr};
      end

      if (ROWS > 1) begin : g_row_select
        assign write_row = waddr[ADDR_W-1:MACRO_ADDR_W];
        assign read_row  = raddr[ADDR_W-1:MACRO_ADDR_W];
      end else begin : g_row_single
        assign write_row = 1'b0;
        assign read_row  = 1'b0;
      end

      // Row of the last read, for the output mux
      always @(posedge clk) begin
        if (re) begin
          read_row_reg <= read_row;
        end
      end

      genvar row_index;
      genvar column_index;
      for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin : g_row
        for (
            column_index = 0; column_index < COLUMNS; column_index = column_index + 1
        ) begin : g_column
          wire                   row_we = we && (write_row == row_index);
          wire                   row_re = re && (read_row == row_index);
          wire [MACRO_WIDTH-1:0] column_wdata = wdata_wide[column_index*MACRO_WIDTH+:MACRO_WIDTH];
          wire [MACRO_WIDTH-1:0] column_rdata;

          if (MACRO == 0) begin : g_128x64
            fakeregfile_128x64 u_ram (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (row_re),
                .wen_in   (row_we),
                .raddr_in (macro_raddr),
                .waddr_in (macro_waddr),
                .wdata_in (column_wdata),
                .wmask_in ({MACRO_WIDTH{1'b1}}),
                .rdata_out(column_rdata)
            );
          end else if (MACRO == 1) begin : g_64x64
            fakeregfile_64x64 u_ram (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (row_re),
                .wen_in   (row_we),
                .raddr_in (macro_raddr),
                .waddr_in (macro_waddr),
                .wdata_in (column_wdata),
                .wmask_in ({MACRO_WIDTH{1'b1}}),
                .rdata_out(column_rdata)
            );
          end else begin : g_32x46
            fakeregfile_32x46 u_ram (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (row_re),
                .wen_in   (row_we),
                .raddr_in (macro_raddr),
                .waddr_in (macro_waddr),
                .wdata_in (column_wdata),
                .wmask_in ({MACRO_WIDTH{1'b1}}),
                .rdata_out(column_rdata)
            );
          end

          assign row_rdata[row_index][column_index*MACRO_WIDTH+:MACRO_WIDTH] = column_rdata;
        end
      end

      // The caller registers this output before any other logic
      assign rdata = row_rdata[read_row_reg][WIDTH-1:0];

    end else begin : g_flops

      // ----------------------------------------------------------------------
      // Behavioural array
      // ----------------------------------------------------------------------
      reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (we) begin
          mem_reg[waddr] <= wdata;
        end
      end

      // A read of the word written at the same edge returns the old word
      always @(posedge clk) begin
        if (re) begin
          rdata_reg <= mem_reg[raddr];
        end
      end

      assign rdata = rdata_reg;

    end
  endgenerate

endmodule

`default_nettype wire
