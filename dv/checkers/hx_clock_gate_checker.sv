// ============================================================================
// hx_clock_gate_checker.sv : gated clock follows the latched enable
// ============================================================================

module hx_clock_gate_checker (
    input logic clk,
    input logic en,
    input logic test_en,
    input logic gclk
);

  logic enable_at_rise;
  logic started = 1'b0;

  always @(posedge clk) begin
    enable_at_rise <= en | test_en;
  end

  // The latch holds a known value only after its first low phase
  always @(negedge clk) begin
    started <= 1'b1;
  end

  // Sampled just before the falling edge, gclk shows the high phase
  a_high_phase :
  assert property (@(negedge clk) disable iff (!started) gclk == enable_at_rise)
  else $error("gated clock high phase does not match the enable");

endmodule
