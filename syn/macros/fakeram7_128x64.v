// ============================================================================
// fakeram7_128x64.v : simulation model of the ASAP7 fakeram macro
// ============================================================================
`default_nettype none

module fakeram7_128x64 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 6:0] addr_in,
    input  wire [63:0] wd_in,
    output reg  [63:0] rd_out
);

  reg [63:0] mem[0:127];

  // Read-first. The output is unknown after a cycle without ce_in, so a
  // caller that relies on a held read word fails in simulation.
  always @(posedge clk) begin
    if (ce_in) begin
      rd_out <= mem[addr_in];
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end
    end else begin
      rd_out <= {64{1'bx}};
    end
  end

endmodule

`default_nettype wire
