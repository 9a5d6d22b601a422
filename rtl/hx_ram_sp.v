// ============================================================================
// hx_ram_sp.v : single-port RAM wrapper, flops or ASAP7 macros
// ============================================================================
`default_nettype none

module hx_ram_sp #(
    parameter WIDTH = 32,
    parameter DEPTH = 256
) (
    input  wire                     clk,
    input  wire                     en,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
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
  // Index 0..5: 256x256, 64x256, 2048x39, 256x32, 256x34, 128x64
  localparam NUM_MACROS = 6;

  function integer macro_depth;
    input integer index;
    begin
      case (index)
        0:       macro_depth = 256;
        1:       macro_depth = 64;
        2:       macro_depth = 2048;
        3:       macro_depth = 256;
        4:       macro_depth = 256;
        default: macro_depth = 128;
      endcase
    end
  endfunction

  function integer macro_width;
    input integer index;
    begin
      case (index)
        0:       macro_width = 256;
        1:       macro_width = 256;
        2:       macro_width = 39;
        3:       macro_width = 32;
        4:       macro_width = 34;
        default: macro_width = 64;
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
      wire [MACRO_ADDR_W-1:0] macro_addr;
      wire [       ROW_W-1:0] row;
      wire [      WIDE_W-1:0] row_rdata  [0:ROWS-1];
      reg  [       ROW_W-1:0] row_reg;

      assign wdata_wide[WIDTH-1:0] = wdata;
      if (WIDE_W > WIDTH) begin : g_pad
        assign wdata_wide[WIDE_W-1:WIDTH] = {(WIDE_W - WIDTH) {1'b0}};
      end

      if (ADDR_W >= MACRO_ADDR_W) begin : g_addr_cut
        assign macro_addr = addr[MACRO_ADDR_W-1:0];
      end else begin : g_addr_extend
        assign macro_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, addr};
      end

      if (ROWS > 1) begin : g_row_select
        assign row = addr[ADDR_W-1:MACRO_ADDR_W];
      end else begin : g_row_single
        assign row = 1'b0;
      end

      // Row of the last access, for the read mux
      always @(posedge clk) begin
        if (en) begin
          row_reg <= row;
        end
      end

      genvar row_index;
      genvar column_index;
      for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin : g_row
        for (
            column_index = 0; column_index < COLUMNS; column_index = column_index + 1
        ) begin : g_column
          hx_ram_macro #(
              .WIDTH(MACRO_WIDTH),
              .DEPTH(MACRO_DEPTH)
          ) u_macro (
              .clk  (clk),
              .en   (en && (row == row_index)),
              .we   (we),
              .addr (macro_addr),
              .wdata(wdata_wide[column_index*MACRO_WIDTH+:MACRO_WIDTH]),
              .rdata(row_rdata[row_index][column_index*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end

      assign rdata = row_rdata[row_reg][WIDTH-1:0];

    end else begin : g_flops

      // ----------------------------------------------------------------------
      // Behavioural array
      // ----------------------------------------------------------------------
      reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      // Read-first: a write returns the old word
      always @(posedge clk) begin
        if (en) begin
          rdata_reg <= mem_reg[addr];
          if (we) begin
            mem_reg[addr] <= wdata;
          end
        end
      end

      assign rdata = rdata_reg;

    end
  endgenerate

endmodule

`default_nettype wire
