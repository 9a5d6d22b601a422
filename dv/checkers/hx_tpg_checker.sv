// ============================================================================
// hx_tpg_checker.sv : pattern source port and framing rules
// ============================================================================

module hx_tpg_checker (
    input logic clk,
    input logic rst,
    input logic select,
    input logic running,
    input logic s_axis_tready,
    input logic m_axis_tvalid,
    input logic m_axis_tready,
    input logic m_axis_tlast,
    input logic [63:0] m_axis_tkeep,
    input logic [511:0] m_axis_tdata,
    input logic wide
);

  // State is random until a reset has been seen at two edges
  logic       reset_seen;
  logic       reset_last;
  logic       inactive;
  logic       in_packet;
  logic [6:0] beats;
  logic [6:0] last_beat;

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

  // Components at the negative limit of their width
  logic [127:0] nibble_at_limit;
  logic [ 63:0] byte_at_limit;

  always_comb begin
    for (int n = 0; n < 128; n++) nibble_at_limit[n] = (m_axis_tdata[4*n+:4] == 4'h8);
    for (int n = 0; n < 64; n++) byte_at_limit[n] = (m_axis_tdata[8*n+:8] == 8'h80);
  end

  // Pattern packet framing
  always @(posedge clk) begin
    if (rst) begin
      in_packet <= 1'b0;
      beats     <= 7'd0;
      last_beat <= 7'd32;
    end else if (select && m_axis_tvalid) begin
      in_packet <= !m_axis_tlast;
      beats     <= in_packet ? beats + 7'd1 : 7'd1;
      if (!in_packet) last_beat <= wide ? 7'd64 : 7'd32;
    end
  end

  // Quiet in reset
  a_reset_quiet :
  assert property (@(posedge clk) disable iff (!reset_seen) rst |-> !m_axis_tvalid && !s_axis_tready)
  else $error("port active in reset");

  // Input never held while the pattern runs
  a_input_ready :
  assert property (@(posedge clk) disable iff (inactive) select |-> s_axis_tready)
  else $error("s_axis_tready low while the pattern source is selected");

  // The source does not stall, so ingest must take every beat
  a_sink_ready :
  assert property (@(posedge clk) disable iff (inactive) select && m_axis_tvalid |-> m_axis_tready)
  else $error("pattern beat offered while ingest is not ready");

  a_keep :
  assert property (@(posedge clk) disable iff (inactive) select && m_axis_tvalid |-> &m_axis_tkeep)
  else $error("pattern beat without all keep bits");

  // Headers only while running, payload beats back to back
  a_header_running :
  assert property (@(posedge clk) disable iff (inactive)
      select && m_axis_tvalid && !in_packet |-> running)
  else $error("pattern header while not running");

  a_no_gap :
  assert property (@(posedge clk) disable iff (inactive) select && in_packet |-> m_axis_tvalid)
  else $error("gap inside a pattern packet");

  a_length :
  assert property (@(posedge clk) disable iff (inactive)
      select && m_axis_tvalid && in_packet |-> m_axis_tlast == (beats == last_beat))
  else $error("pattern packet of the wrong length");

  // The clamp keeps every component within -7..7 or -127..127, so the Walsh
  // negation after it cannot overflow
  a_component_range :
  assert property (@(posedge clk) disable iff (inactive)
      select && m_axis_tvalid && in_packet |-> (wide ? byte_at_limit == '0 : nibble_at_limit == '0))
  else $error("pattern component at the negative limit");

  a_header_not_last :
  assert property (@(posedge clk) disable iff (inactive)
      select && m_axis_tvalid && !in_packet |-> !m_axis_tlast)
  else $error("tlast on a pattern header");

endmodule
