// ============================================================================
// hx_reg_slice_checker.sv : hx_reg_slice occupancy and order rules
// ============================================================================

module hx_reg_slice_checker #(
    parameter WIDTH = 32
) (
    input logic             clk,
    input logic             rst,
    input logic             s_valid,
    input logic             s_ready,
    input logic [WIDTH-1:0] s_data,
    input logic             m_valid,
    input logic             m_ready,
    input logic [WIDTH-1:0] m_data
);

  // Skid entry only behind a full output
  a_skid_behind_output :
  assert property (@(posedge clk) disable iff (rst) !s_ready |-> m_valid)
  else $error("s_ready low with the output empty");

  // A stalled skid entry frees the input on the next transfer
  a_ready_returns :
  assert property (@(posedge clk) disable iff (rst) !s_ready && m_ready |=> s_ready)
  else $error("s_ready not restored after an output transfer");

  // Accepted word appears next when the output was free
  a_pass_through :
  assert property (@(posedge clk) disable iff (rst)
      s_valid && s_ready && (!m_valid || m_ready) |=> m_valid && m_data == $past(
      s_data
  ))
  else $error("accepted word not on the output");

  // Idle after reset
  a_reset_idle :
  assert property (@(posedge clk) $fell(rst) |-> !m_valid && s_ready)
  else $error("not idle after reset");

endmodule
