// ============================================================================
// hx_clock_gate.v : latch-based integrated clock gate
// ============================================================================
`default_nettype none

module hx_clock_gate (
    input  wire clk,
    input  wire en,
    input  wire test_en,
    output wire gclk
);

`ifdef HX_ASAP7

  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk),
      .ENA (en),
      .SE  (test_en),
      .GCLK(gclk)
  );

`else

  // Enable latch, transparent while clk is low
  (* hx_intended_latch *) reg enable_latch;

  always @(*) begin
    if (!clk) begin
      enable_latch = en | test_en;
    end
  end

  assign gclk = clk & enable_latch;

`endif

endmodule

`default_nettype wire
