// ============================================================================
// hx_wgt_bank.v : one weight count bank of single-port macros
// ============================================================================
`default_nettype none

module hx_wgt_bank #(
    parameter WIDTH   = 33,
    parameter SHALLOW = 3,
    parameter DEEP    = 1
) (
    input  wire                    clk,
    input  wire                    rst,
    input  wire [SHALLOW+DEEP-1:0] select,
    input  wire                    we,
    input  wire [            10:0] addr,
    input  wire [       WIDTH-1:0] wdata,
    output wire [       WIDTH-1:0] rdata
);

  localparam MACROS = SHALLOW + DEEP;
  localparam DEEP_DEPTH = 2048;
  localparam DEEP_WIDTH = 39;
  localparam DEEP_ADDR_W = 11;
  localparam SHALLOW_DEPTH = 256;
  localparam SHALLOW_WIDTH = 34;
  localparam SHALLOW_ADDR_W = 8;

  // --------------------------------------------------------------------------
  // Bank copy of the request
  // --------------------------------------------------------------------------
  // Every bank registers its own copy of the request, so no net drives the
  // pins of more than one bank.
  reg [     MACROS-1:0] enable_reg;
  reg                   we_reg;
  reg [DEEP_ADDR_W-1:0] addr_reg;
  reg [      WIDTH-1:0] wdata_reg;
  reg [     MACROS-1:0] read_select_reg;
  reg [      WIDTH-1:0] rdata_reg;

  always @(posedge clk) begin
    if (rst) begin
      enable_reg      <= {MACROS{1'b0}};
      we_reg          <= 1'b0;
      read_select_reg <= {MACROS{1'b0}};
    end else begin
      enable_reg      <= select;
      we_reg          <= we;
      read_select_reg <= enable_reg;
    end
  end

  always @(posedge clk) begin
    addr_reg  <= addr;
    wdata_reg <= wdata;
  end

  // --------------------------------------------------------------------------
  // Macros
  // --------------------------------------------------------------------------
  wire [WIDTH-1:0] macro_rdata[0:MACROS-1];

  genvar macro_index;
  generate
    for (macro_index = 0; macro_index < SHALLOW; macro_index = macro_index + 1) begin : g_shallow
      wire [SHALLOW_WIDTH-1:0] rdata_wide;

      hx_ram_sp #(
          .WIDTH(SHALLOW_WIDTH),
          .DEPTH(SHALLOW_DEPTH)
      ) u_ram (
          .clk  (clk),
          .en   (enable_reg[macro_index]),
          .we   (we_reg),
          .addr (addr_reg[SHALLOW_ADDR_W-1:0]),
          .wdata({{(SHALLOW_WIDTH - WIDTH) {1'b0}}, wdata_reg}),
          .rdata(rdata_wide)
      );

      assign macro_rdata[macro_index] = rdata_wide[WIDTH-1:0];
      wire unused_pad = &{1'b0, rdata_wide[SHALLOW_WIDTH-1:WIDTH]};
    end

    for (macro_index = SHALLOW; macro_index < MACROS; macro_index = macro_index + 1) begin : g_deep
      wire [DEEP_WIDTH-1:0] rdata_wide;

      hx_ram_sp #(
          .WIDTH(DEEP_WIDTH),
          .DEPTH(DEEP_DEPTH)
      ) u_ram (
          .clk  (clk),
          .en   (enable_reg[macro_index]),
          .we   (we_reg),
          .addr (addr_reg),
          .wdata({{(DEEP_WIDTH - WIDTH) {1'b0}}, wdata_reg}),
          .rdata(rdata_wide)
      );

      assign macro_rdata[macro_index] = rdata_wide[WIDTH-1:0];
      wire unused_pad = &{1'b0, rdata_wide[DEEP_WIDTH-1:WIDTH]};
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Read select
  // --------------------------------------------------------------------------
  // Only the macro read in the previous cycle passes the AND-OR select, which
  // is the only logic between the macro output and its register.
  reg [WIDTH-1:0] selected;
  integer macro;

  always @(*) begin
    selected = {WIDTH{1'b0}};
    for (macro = 0; macro < MACROS; macro = macro + 1) begin
      selected = selected | (macro_rdata[macro] & {WIDTH{read_select_reg[macro]}});
    end
  end

  always @(posedge clk) begin
    rdata_reg <= selected;
  end

  assign rdata = rdata_reg;

endmodule

`default_nettype wire
