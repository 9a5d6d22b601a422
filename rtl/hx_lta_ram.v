// ============================================================================
// hx_lta_ram.v : one-write one-read RAM wrapper
// ============================================================================
`default_nettype none

module hx_lta_ram #(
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

  // Storage model of a 1R1W register file; a read of the address written in
  // the same cycle returns the old word, and the unit never does that
  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_reg;

  always @(posedge clk) begin
    if (we) begin
      mem_reg[waddr] <= wdata;
    end
  end

  always @(posedge clk) begin
    if (re) begin
      rdata_reg <= mem_reg[raddr];
    end
  end

  assign rdata = rdata_reg;

endmodule

`default_nettype wire
