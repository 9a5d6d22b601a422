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

  // Skid entry only behind a full output
  a_skid_behind_output :
  assert property (@(posedge clk) disable iff (inactive) !s_ready |-> m_valid)
  else $error("s_ready low with the output empty");

  // A stalled skid entry frees the input on the next transfer
  a_ready_returns :
  assert property (@(posedge clk) disable iff (inactive) !s_ready && m_ready |=> s_ready)
  else $error("s_ready not restored after an output transfer");

  // Accepted word appears next when the output was free
  a_pass_through :
  assert property (@(posedge clk) disable iff (inactive)
      s_valid && s_ready && (!m_valid || m_ready) |=> m_valid && m_data == $past(
      s_data
  ))
  else $error("accepted word not on the output");

  // Words in order, none lost or repeated
  logic [WIDTH-1:0] contents[$];

  always @(posedge clk) begin
    if (inactive) begin
      contents.delete();
    end else begin
      if (m_valid && m_ready) begin
        a_output_order :
        assert (contents.size() != 0 && m_data == contents[0])
        else $error("m_data %h is not the oldest word", m_data);
        if (contents.size() != 0) begin
          void'(contents.pop_front());
        end
      end
      if (s_valid && s_ready) begin
        contents.push_back(s_data);
      end
    end
  end

  a_held_words :
  assert property (@(posedge clk) disable iff (inactive) contents.size() == 32'(m_valid) + 32'(!s_ready))
  else $error("%0d words held, flags show otherwise", contents.size());

  // Idle after reset
  a_reset_idle :
  assert property (@(posedge clk) rst ##1 rst ##1 !rst |-> !m_valid && s_ready)
  else $error("not idle after reset");

endmodule
