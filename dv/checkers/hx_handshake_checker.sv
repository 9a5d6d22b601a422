// ============================================================================
// hx_handshake_checker.sv : valid/ready source rules
// ============================================================================

module hx_handshake_checker #(
    parameter WIDTH = 1
) (
    input logic             clk,
    input logic             rst,
    input logic             valid,
    input logic             ready,
    input logic [WIDTH-1:0] data
);

  // Valid held until ready
  a_valid_held :
  assert property (@(posedge clk) disable iff (rst) valid && !ready |=> valid)
  else $error("valid dropped before ready");

  // Data stable while stalled
  a_data_stable :
  assert property (@(posedge clk) disable iff (rst) valid && !ready |=> $stable(data))
  else $error("data changed while valid and not ready");

  // No unknowns on a transfer
  a_valid_known :
  assert property (@(posedge clk) disable iff (rst) !$isunknown(valid))
  else $error("valid is unknown");

  a_data_known :
  assert property (@(posedge clk) disable iff (rst) valid |-> !$isunknown(data))
  else $error("data is unknown while valid");

endmodule
