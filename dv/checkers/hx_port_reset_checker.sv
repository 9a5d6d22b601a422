// ============================================================================
// hx_port_reset_checker.sv : hx_xeng ports quiet in reset
// ============================================================================

module hx_port_reset_checker (
    input logic clk,
    input logic rst_n,
    input logic rst,
    input logic csr_rst,
    input logic tpg_rst,
    input logic ingest_rst,
    input logic lta_rst,
    input logic readout_rst,
    input logic beam_rst,
    input logic s_axis_tready,
    input logic m_axis_tvalid,
    input logic m_axis_beam_tvalid,
    input logic m_axi_awvalid,
    input logic m_axi_wvalid,
    input logic m_axi_bready,
    input logic m_axi_arvalid,
    input logic m_axi_rready,
    input logic s_axil_awready,
    input logic s_axil_wready,
    input logic s_axil_bvalid,
    input logic s_axil_arready,
    input logic s_axil_rvalid,
    input logic irq
);

  // --------------------------------------------------------------------------
  // Port groups
  // --------------------------------------------------------------------------
  logic input_active;
  logic output_active;
  logic beam_active;
  logic memory_active;
  logic register_active;
  logic any_active;

  assign input_active = s_axis_tready;
  assign output_active = m_axis_tvalid;
  assign beam_active = m_axis_beam_tvalid;
  assign memory_active = m_axi_awvalid | m_axi_wvalid | m_axi_bready | m_axi_arvalid | m_axi_rready;
  assign register_active = s_axil_awready | s_axil_wready | s_axil_bvalid | s_axil_arready |
      s_axil_rvalid | irq;
  assign any_active = input_active | output_active | beam_active | memory_active | register_active;

  // --------------------------------------------------------------------------
  // rst_n low
  // --------------------------------------------------------------------------
  // Checked without a clock as well as at both edges, because the ports must
  // be quiet from time 0 and at once when rst_n falls. No check waits for a
  // first edge, so random power-on state is covered.
  always_comb begin
    if (!rst_n) begin
      a_quiet_while_low :
      assert (!any_active)
      else $error("port valid, ready or irq high while rst_n is low");
    end
  end

  a_quiet_low_rise :
  assert property (@(posedge clk) !rst_n |-> !any_active)
  else $error("port active at a rising edge while rst_n is low");

  a_quiet_low_fall :
  assert property (@(negedge clk) !rst_n |-> !any_active)
  else $error("port active at a falling edge while rst_n is low");

  // --------------------------------------------------------------------------
  // Synchronizer and unit copies
  // --------------------------------------------------------------------------
  a_quiet_sync :
  assert property (@(posedge clk) rst |-> !any_active)
  else $error("port active while the synchronizer output is high");

  a_quiet_input :
  assert property (@(posedge clk) tpg_rst || ingest_rst |-> !input_active)
  else $error("s_axis_tready high while hx_tpg or hx_ingest is in reset");

  a_quiet_output :
  assert property (@(posedge clk) readout_rst |-> !output_active)
  else $error("m_axis_tvalid high while hx_readout is in reset");

  a_quiet_beam :
  assert property (@(posedge clk) beam_rst |-> !beam_active)
  else $error("m_axis_beam_tvalid high while hx_beam is in reset");

  a_quiet_memory :
  assert property (@(posedge clk) lta_rst |-> !memory_active)
  else $error("m_axi valid or ready high while hx_lta is in reset");

  a_quiet_register :
  assert property (@(posedge clk) csr_rst |-> !register_active)
  else $error("s_axil ready, valid or irq high while hx_csr is in reset");

  // --------------------------------------------------------------------------
  // Release latency
  // --------------------------------------------------------------------------
  // s_axis_tready is high in every cycle outside reset, so it shows the edge
  // at which the ports open exactly: the 4th rising edge after rst_n rises.
  a_input_closed_at_third :
  assert property (@(posedge clk) !rst_n ##1 rst_n [* 3] |-> !s_axis_tready)
  else $error("s_axis_tready high at the 3rd edge after rst_n rose");

  a_input_open_at_fourth :
  assert property (@(posedge clk) !rst_n ##1 rst_n [* 4] |-> s_axis_tready)
  else $error("s_axis_tready low at the 4th edge after rst_n rose");

endmodule
