// ============================================================================
// hx_output_checker.sv : hx_wgt and hx_readout rules
// ============================================================================
`ifndef HX_OUTPUT_CHECKER_SV
`define HX_OUTPUT_CHECKER_SV

`include "hx_defs.vh"

// ----------------------------------------------------------------------------
// Weights
// ----------------------------------------------------------------------------
module hx_wgt_checker #(
    parameter PAIRS = 36
) (
    input logic             clk,
    input logic             rst,
    input logic             update_busy,
    input logic [PAIRS-1:0] update_remaining,
    input logic [PAIRS-1:0] update_half_map,
    input logic             read_busy,
    input logic             read_half,
    input logic [PAIRS-1:0] read_remaining,
    input logic             sweep_busy,
    input logic             s_update_ready,
    input logic             s_read_ready,
    input logic             m_weight_valid,
    input logic             queue_push,
    input logic             queue_ready
);

  // Edges can come before the testbench drives reset, and a registered copy
  // of the reset is itself random at the first edges, so checking starts
  // once reset has been high at two edges in a row.
  logic started = 1'b0;
  logic reset_last = 1'b0;

  always @(posedge clk) begin
    reset_last <= rst;
    if (rst && reset_last) begin
      started <= 1'b1;
    end
  end

  logic [PAIRS-1:0] update_here;
  assign update_here = update_remaining & (read_half ? update_half_map : ~update_half_map);

  // An update never reaches a row that a read of the same half still has to read
  a_rows_apart :
  assert property (@(posedge clk) disable iff (rst || !started)
      update_busy && read_busy |-> (update_here & read_remaining) == '0)
  else $error("weight update and read share rows %h", update_here & read_remaining);

  a_queue_room :
  assert property (@(posedge clk) disable iff (rst || !started) queue_push |-> queue_ready)
  else $error("weight row queue overflow");

  a_idle_in_sweep :
  assert property (@(posedge clk) started && (sweep_busy || rst) |-> !s_update_ready && !s_read_ready)
  else $error("weight request taken during the sweep or reset");

  a_no_beat_in_reset :
  assert property (@(posedge clk) started && rst |-> !m_weight_valid)
  else $error("weight beat offered in reset");

endmodule

// ----------------------------------------------------------------------------
// Weight bank
// ----------------------------------------------------------------------------
module hx_wgt_bank_checker #(
    parameter PAIRS = 36
) (
    input logic             clk,
    input logic             rst,
    input logic [PAIRS-1:0] enable,
    input logic             we,
    input logic [PAIRS-1:0] read_select
);

  // Edges can come before the testbench drives reset, and a registered copy
  // of the reset is itself random at the first edges, so checking starts
  // once reset has been high at two edges in a row.
  logic started = 1'b0;
  logic reset_last = 1'b0;

  always @(posedge clk) begin
    reset_last <= rst;
    if (rst && reset_last) begin
      started <= 1'b1;
    end
  end

  // Only the sweep writes more than one macro at once
  a_one_macro :
  assert property (@(posedge clk) disable iff (rst || !started) $onehot0(enable) || (we && &enable))
  else $error("weight bank enables %b not one-hot", enable);

  a_enable_known :
  assert property (@(posedge clk) disable iff (rst || !started) !$isunknown(enable))
  else $error("weight bank enables unknown");

  a_select_follows :
  assert property (@(posedge clk) disable iff (rst || !started) read_select == ($past(
      we
  ) ? '0 : $past(
      enable
  )))
  else $error("weight bank read select is not the read enable of the last cycle");

endmodule

// ----------------------------------------------------------------------------
// Readout
// ----------------------------------------------------------------------------
module hx_readout_checker #(
    parameter CREDIT_W   = 10,
    parameter DATA_DEPTH = 512
) (
    input logic                       clk,
    input logic                       rst,
    input logic                       m_axis_tvalid,
    input logic [`HX_AXIS_KEEP_W-1:0] m_axis_tkeep,
    input logic                       m_rd_valid,
    input logic [ `HX_AXI_ADDR_W-1:0] m_rd_addr,
    input logic [                7:0] m_rd_len,
    input logic                       s_rd_valid,
    input logic                       data_ready,
    input logic [       CREDIT_W-1:0] credit,
    input logic                       s_record_ready,
    input logic [                1:0] held,
    input logic                       record_done,
    input logic                       m_info_valid,
    input logic                       m_read_valid,
    input logic                       issue_idle
);

  // Edges can come before the testbench drives reset, and a registered copy
  // of the reset is itself random at the first edges, so checking starts
  // once reset has been high at two edges in a row.
  logic started = 1'b0;
  logic reset_last = 1'b0;

  always @(posedge clk) begin
    reset_last <= rst;
    if (rst && reset_last) begin
      started <= 1'b1;
    end
  end

  localparam BURST_BYTES = `HX_READOUT_BURST_BEATS * `HX_BEAT_BYTES;

  a_quiet_in_reset :
  assert property (@(posedge clk) started && rst |->
      !m_axis_tvalid && !m_rd_valid && !m_info_valid && !m_read_valid && !s_record_ready)
  else $error("readout valid or ready in reset");

  a_keep :
  assert property (@(posedge clk) disable iff (rst || !started) m_axis_tvalid |-> &m_axis_tkeep)
  else $error("tkeep not all ones");

  // Read data is never refused
  a_read_room :
  assert property (@(posedge clk) disable iff (rst || !started) s_rd_valid |-> data_ready)
  else $error("read data arrived with the data queue full");

  a_credit_range :
  assert property (@(posedge clk) disable iff (rst || !started) credit <= DATA_DEPTH)
  else $error("read credit %0d above the queue depth", credit);

  a_burst_shape :
  assert property (@(posedge clk) disable iff (rst || !started)
      m_rd_valid |-> (m_rd_len == `HX_READOUT_BURST_BEATS - 1) &&
      (m_rd_addr % BURST_BYTES == 0))
  else $error("read burst %h len %0d not an aligned 8-beat burst", m_rd_addr, m_rd_len);

  // Reads and requests only while a record is held
  a_read_held :
  assert property (@(posedge clk) disable iff (rst || !started)
      (m_rd_valid || m_info_valid || m_read_valid) |-> held != 2'b00)
  else $error("readout request with no record held");

  a_done_held :
  assert property (@(posedge clk) disable iff (rst || !started) record_done |-> $past(
      held
  ) != 2'b00)
  else $error("record_done with no record held");

  a_done_pulse :
  assert property (@(posedge clk) disable iff (rst || !started) record_done |=> !record_done)
  else $error("record_done longer than one cycle");

  a_issue_idle_empty :
  assert property (@(posedge clk) disable iff (rst || !started) held == 2'b00 |-> issue_idle)
  else $error("read issue busy with no record held");

endmodule

`endif
