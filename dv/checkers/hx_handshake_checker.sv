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

  // State is random until a reset has been seen at two edges, because the
  // first edge of the simulation may not reach the design
  logic reset_seen;
  logic reset_last;
  logic inactive;

  initial begin
    reset_seen = 1'b0;
    reset_last = 1'b0;
  end

  always @(posedge clk) begin
    reset_last <= rst;
    if (rst && reset_last) begin
      reset_seen <= 1'b1;
    end
  end

  assign inactive = rst || !reset_seen;

  // Valid held until ready
  a_valid_held :
  assert property (@(posedge clk) disable iff (inactive) valid && !ready |=> valid)
  else $error("valid dropped before ready");

  // Data stable while stalled
  a_data_stable :
  assert property (@(posedge clk) disable iff (inactive) valid && !ready |=> $stable(data))
  else $error("data changed while valid and not ready");

  // No unknowns on a transfer
  a_valid_known :
  assert property (@(posedge clk) disable iff (inactive) !$isunknown(valid))
  else $error("valid is unknown");

  a_data_known :
  assert property (@(posedge clk) disable iff (inactive) valid |-> !$isunknown(data))
  else $error("data is unknown while valid");

endmodule
