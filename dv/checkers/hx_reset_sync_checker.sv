// ============================================================================
// hx_reset_sync_checker.sv : hx_reset_sync assertion and release timing
// ============================================================================

module hx_reset_sync_checker (
    input logic clk,
    input logic rst_n,
    input logic rst
);

  // The state sampled at the first edge is the power-on state, which no
  // reset has reached yet, so the checks start from the second edge
  logic edge_seen = 1'b0;

  always_ff @(posedge clk) edge_seen <= 1'b1;

  a_assert_at_once :
  assert property (@(posedge clk) disable iff (!edge_seen) !rst_n |-> rst)
  else $error("rst low while rst_n is low");

  a_release_not_early :
  assert property (@(posedge clk) disable iff (!edge_seen) $rose(rst_n) |-> rst ##1 rst)
  else $error("rst released before two clk edges");

  a_release_not_late :
  assert property (@(posedge clk) !rst_n ##1 rst_n [* 2] |=> !rst)
  else $error("rst held past two clk edges");

endmodule
