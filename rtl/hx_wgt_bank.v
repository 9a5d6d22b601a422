// ============================================================================
// hx_wgt_bank.v : one weight count bank, one macro per block pair
// ============================================================================
`default_nettype none

module hx_wgt_bank #(
    parameter WIDTH = 253,
    parameter PAIRS = 36
) (
    input  wire             clk,
    input  wire             rst,
    input  wire [PAIRS-1:0] select,
    input  wire             we,
    input  wire [      7:0] addr,
    input  wire [WIDTH-1:0] wdata,
    output wire [WIDTH-1:0] rdata
);

  // Every RAM is padded to the width of one 256x256 macro, because the
  // wrapper would otherwise stack 256x34 macros for the narrower last bank.
  localparam DEPTH = 256;
  localparam RAM_W = 256;

  // --------------------------------------------------------------------------
  // Bank copy of the request
  // --------------------------------------------------------------------------
  // Every bank registers its own copy of the request, so no net drives the
  // pins of more than one bank.
  reg [PAIRS-1:0] enable_reg;
  reg             we_reg;
  reg [      7:0] addr_reg;
  reg [WIDTH-1:0] wdata_reg;
  reg [PAIRS-1:0] read_select_reg;
  reg [WIDTH-1:0] rdata_reg;

  always @(posedge clk) begin
    if (rst) begin
      enable_reg      <= {PAIRS{1'b0}};
      we_reg          <= 1'b0;
      read_select_reg <= {PAIRS{1'b0}};
    end else begin
      enable_reg      <= select;
      we_reg          <= we;
      read_select_reg <= we_reg ? {PAIRS{1'b0}} : enable_reg;
    end
  end

  always @(posedge clk) begin
    addr_reg  <= addr;
    wdata_reg <= wdata;
  end

  // --------------------------------------------------------------------------
  // Macros
  // --------------------------------------------------------------------------
  wire [WIDTH-1:0] macro_rdata[0:PAIRS-1];

  genvar pair;
  generate
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_pair
      wire [RAM_W-1:0] rdata_wide;

      hx_ram_sp #(
          .WIDTH(RAM_W),
          .DEPTH(DEPTH)
      ) u_ram (
          .clk  (clk),
          .en   (enable_reg[pair]),
          .we   (we_reg),
          .addr (addr_reg),
          .wdata({{(RAM_W - WIDTH) {1'b0}}, wdata_reg}),
          .rdata(rdata_wide)
      );

      assign macro_rdata[pair] = rdata_wide[WIDTH-1:0];
      wire unused_pad = &{1'b0, rdata_wide[RAM_W-1:WIDTH]};
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Read select
  // --------------------------------------------------------------------------
  // Only the macro read in the previous cycle passes the AND-OR select, which
  // is the only logic between the macro output and its register.
  reg     [WIDTH-1:0] selected;
  integer             macro;

  always @(*) begin
    selected = {WIDTH{1'b0}};
    for (macro = 0; macro < PAIRS; macro = macro + 1) begin
      selected = selected | (macro_rdata[macro] & {WIDTH{read_select_reg[macro]}});
    end
  end

  always @(posedge clk) begin
    rdata_reg <= selected;
  end

  assign rdata = rdata_reg;

endmodule

`default_nettype wire
