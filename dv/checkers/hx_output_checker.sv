// ============================================================================
// hx_output_checker.sv : hx_dump, hx_wgt and hx_readout rules
// ============================================================================
`ifndef HX_OUTPUT_CHECKER_SV
`define HX_OUTPUT_CHECKER_SV

`include "hx_defs.vh"

// ----------------------------------------------------------------------------
// Integration control
// ----------------------------------------------------------------------------
module hx_dump_checker #(
    parameter PENDING_W = 19
) (
    input logic                            clk,
    input logic                            rst,
    input logic                            s_tok_ready,
    input logic [2*`HX_REGION_STATE_W-1:0] region_state,
    input logic [           PENDING_W-1:0] pending0,
    input logic [           PENDING_W-1:0] pending1,
    input logic                            frame_done,
    input logic                            sat_event,
    input logic                            sat_region,
    input logic                            err_valid,
    input logic                            err_region,
    input logic                            m_frm_valid,
    input logic                            m_frm_region,
    input logic                            s_info_valid,
    input logic                            s_info_ready,
    input logic                            m_region_valid,
    input logic                            token_held,
    input logic                            stop_done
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

  logic [`HX_REGION_STATE_W-1:0] state0;
  logic [`HX_REGION_STATE_W-1:0] state1;

  assign state0 = region_state[0+:`HX_REGION_STATE_W];
  assign state1 = region_state[`HX_REGION_STATE_W+:`HX_REGION_STATE_W];

  function automatic logic legal_step(logic [1:0] previous, logic [1:0] current);
    return (current == previous) ||
        (previous == `HX_REGION_FREE && current == `HX_REGION_ACCUM) ||
        (previous == `HX_REGION_ACCUM && current == `HX_REGION_CLOSING) ||
        (previous == `HX_REGION_CLOSING && current == `HX_REGION_READOUT) ||
        (previous == `HX_REGION_READOUT && current == `HX_REGION_FREE);
  endfunction

  function automatic logic [1:0] state_of(logic region, logic [1:0] first, logic [1:0] second);
    return region ? second : first;
  endfunction

  // No token taken in reset
  a_no_token_in_reset :
  assert property (@(posedge clk) started && rst |-> !s_tok_ready)
  else $error("token accepted in reset");

  // Region order
  a_region0_step :
  assert property (@(posedge clk) disable iff (rst || !started) legal_step($past(state0), state0))
  else $error("region 0 went from %0d to %0d", $past(state0), state0);

  a_region1_step :
  assert property (@(posedge clk) disable iff (rst || !started) legal_step($past(state1), state1))
  else $error("region 1 went from %0d to %0d", $past(state1), state1);

  a_one_accumulating :
  assert property (@(posedge clk) disable iff (rst || !started)
      !(state0 == `HX_REGION_ACCUM && state1 == `HX_REGION_ACCUM))
  else $error("both regions accumulating");

  a_one_readout :
  assert property (@(posedge clk) disable iff (rst || !started)
      !(state0 == `HX_REGION_READOUT && state1 == `HX_REGION_READOUT))
  else $error("both regions in readout");

  // Frames go to the accumulating region only
  a_frame_region :
  assert property (@(posedge clk) disable iff (rst || !started) m_frm_valid |-> state_of(
      m_frm_region, state0, state1
  ) == `HX_REGION_ACCUM)
  else $error("frame command for a region that is not ACCUM");

  // Frame completions match frames in flight
  a_frame_done_expected :
  assert property (@(posedge clk) disable iff (rst || !started)
      frame_done |-> (pending0 != '0) || (pending1 != '0))
  else $error("frame_done with no frame in flight");

  a_handover_written :
  assert property (@(posedge clk) disable iff (rst || !started)
      (state0 == `HX_REGION_READOUT) |-> (pending0 == '0))
  else $error("region 0 in readout with frames in flight");

  a_handover_written1 :
  assert property (@(posedge clk) disable iff (rst || !started)
      (state1 == `HX_REGION_READOUT) |-> (pending1 == '0))
  else $error("region 1 in readout with frames in flight");

  // Saturation can only come from writes of an open or closing region
  a_sat_region :
  assert property (@(posedge clk) disable iff (rst || !started) sat_event |-> (state_of(
      sat_region, state0, state1
  ) == `HX_REGION_ACCUM) || (state_of(
      sat_region, state0, state1
  ) == `HX_REGION_CLOSING))
  else $error("sat_event for a region neither ACCUM nor CLOSING");

  // Memory errors likewise, so a region's flag is final at READOUT
  a_err_region :
  assert property (@(posedge clk) disable iff (rst || !started) err_valid |-> (state_of(
      err_region, state0, state1
  ) == `HX_REGION_ACCUM) || (state_of(
      err_region, state0, state1
  ) == `HX_REGION_CLOSING))
  else $error("err_valid for a region neither ACCUM nor CLOSING");

  // Group information only for the region in readout
  a_info_in_readout :
  assert property (@(posedge clk) disable iff (rst || !started) s_info_ready |-> s_info_valid && m_region_valid)
  else $error("group information served outside readout");

  // Event pulses last one cycle
  a_held_pulse :
  assert property (@(posedge clk) disable iff (rst || !started) token_held |=> !token_held)
  else $error("token_held longer than one cycle");

  a_stop_pulse :
  assert property (@(posedge clk) disable iff (rst || !started) stop_done |=> !stop_done)
  else $error("stop_done longer than one cycle");

endmodule

// ----------------------------------------------------------------------------
// Weights
// ----------------------------------------------------------------------------
module hx_wgt_checker (
    input logic clk,
    input logic rst,
    input logic update_busy,
    input logic update_region,
    input logic read_busy,
    input logic read_region,
    input logic sweep_busy,
    input logic s_update_ready,
    input logic s_read_ready,
    input logic queue_push,
    input logic queue_ready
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

  a_regions_apart :
  assert property (@(posedge clk) disable iff (rst || !started)
      update_busy && read_busy |-> update_region != read_region)
  else $error("weight update and read on region %0d at once", read_region);

  a_queue_room :
  assert property (@(posedge clk) disable iff (rst || !started) queue_push |-> queue_ready)
  else $error("weight word queue overflow");

  a_idle_in_sweep :
  assert property (@(posedge clk) started && (sweep_busy || rst) |-> !s_update_ready && !s_read_ready)
  else $error("weight request taken during the sweep or reset");

endmodule

// ----------------------------------------------------------------------------
// Weight bank
// ----------------------------------------------------------------------------
module hx_wgt_bank_checker #(
    parameter MACROS = 4
) (
    input logic              clk,
    input logic              rst,
    input logic [MACROS-1:0] enable,
    input logic [MACROS-1:0] read_select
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

  a_one_macro :
  assert property (@(posedge clk) disable iff (rst || !started) $onehot0(enable))
  else $error("weight bank enables %b not one-hot", enable);

  a_enable_known :
  assert property (@(posedge clk) disable iff (rst || !started) !$isunknown(enable))
  else $error("weight bank enables unknown");

  a_select_follows :
  assert property (@(posedge clk) disable iff (rst || !started) read_select == $past(enable))
  else $error("weight bank read select is not the enable of the last cycle");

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
    input logic                       s_region_valid,
    input logic                       s_region_id,
    input logic                       region_id,
    input logic                       active,
    input logic                       m_info_valid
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

  a_no_valid_in_reset :
  assert property (@(posedge clk) started && rst |-> !m_axis_tvalid)
  else $error("m_axis_tvalid in reset");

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

  // Reads and requests only for the region hx_dump has in readout
  a_read_in_readout :
  assert property (@(posedge clk) disable iff (rst || !started)
      m_rd_valid |-> active && s_region_valid && s_region_id == region_id)
  else $error("read issued for a region that is not in readout");

  a_info_in_readout :
  assert property (@(posedge clk) disable iff (rst || !started)
      m_info_valid |-> active && s_region_valid && s_region_id == region_id)
  else $error("group information requested outside readout");

endmodule

`endif
