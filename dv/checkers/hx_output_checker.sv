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

  // The select register is cleared by reset, so the cycle after a reset
  // cycle has no enable to follow
  a_select_follows :
  assert property (@(posedge clk) disable iff (rst || !started) $past(
      rst
  ) || read_select == ($past(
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
    input logic                       m_axis_tready,
    input logic [     `HX_AXIS_W-1:0] m_axis_tdata,
    input logic                       m_axis_tlast,
    input logic [`HX_AXIS_KEEP_W-1:0] m_axis_tkeep,
    input logic                       m_rd_valid,
    input logic [ `HX_AXI_ADDR_W-1:0] m_rd_addr,
    input logic [                7:0] m_rd_len,
    input logic                       s_rd_valid,
    input logic                       data_ready,
    input logic [       CREDIT_W-1:0] credit,
    input logic                       s_record_valid,
    input logic                       s_record_ready,
    input logic [    `HX_WALSH_W-1:0] s_record_walsh,
    input logic                       s_weight_valid,
    input logic                       s_weight_ready,
    input logic [     `HX_AXIS_W-1:0] s_weight_data,
    input logic                       s_weight_last,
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

  // --------------------------------------------------------------------------
  // Records held, by their Walsh fields
  // --------------------------------------------------------------------------
  localparam WEIGHTS = `HX_WEIGHTS_PER_BEAT;
  localparam FIELD_W = `HX_WEIGHT_W;
  localparam COUNT_W = `HX_FRAME_COUNT_W;
  localparam FACTOR_W = `HX_WALSH_K_W;
  localparam SHIFT = 10;

  // Two records at most, freed in the order taken
  logic [`HX_WALSH_W-1:0] walsh_queue[0:1];
  logic [1:0] walsh_count;
  logic walsh_head;

  always @(posedge clk) begin
    if (rst) begin
      walsh_count <= '0;
      walsh_head  <= 1'b0;
    end else begin
      if (s_record_valid && s_record_ready) begin
        walsh_queue[walsh_head^walsh_count[0]] <= s_record_walsh;
      end
      walsh_count <= walsh_count + 2'(s_record_valid && s_record_ready) - 2'(record_done);
      if (record_done) begin
        walsh_head <= !walsh_head;
      end
    end
  end

  wire [`HX_WALSH_W-1:0] walsh = walsh_queue[walsh_head];
  wire walsh_enable = walsh[`HX_WALSH_ENABLE_LSB];
  wire [`HX_WALSH_STEP_W-1:0] walsh_step = walsh[`HX_WALSH_STEP_LSB+:`HX_WALSH_STEP_W];
  wire [`HX_WALSH_BLANK_W-1:0] walsh_blank = walsh[`HX_WALSH_BLANK_LSB+:`HX_WALSH_BLANK_W];

  // K = 1024 - (B << (10 - p)) with demodulation on, 1,024 otherwise
  function automatic int unsigned factor_of(logic enable, int unsigned step, int unsigned blank);
    if (!enable) return 1024;
    return 1024 - ((blank << SHIFT) >> step);
  endfunction

  wire [31:0] factor = factor_of(walsh_enable, walsh_step, walsh_blank);

  // --------------------------------------------------------------------------
  // Headers
  // --------------------------------------------------------------------------
  logic in_packet;
  logic weight_packet;
  wire sent = m_axis_tvalid && m_axis_tready;
  wire header_sent = sent && !in_packet;
  wire weight_sent = sent && in_packet && weight_packet;

  always @(posedge clk) begin
    if (rst) begin
      in_packet     <= 1'b0;
      weight_packet <= 1'b0;
    end else if (sent) begin
      in_packet <= !m_axis_tlast;
      if (!in_packet) begin
        weight_packet <= (m_axis_tdata[`HX_OUT_TYPE_LSB+:`HX_OUT_TYPE_W] == `HX_OUT_TYPE_WEIGHT);
      end
    end
  end

  a_header_record :
  assert property (@(posedge clk) disable iff (rst || !started) header_sent |-> walsh_count != 0)
  else $error("packet header sent with no record held");

  a_header_version :
  assert property (@(posedge clk) disable iff (rst || !started)
      header_sent |-> m_axis_tdata[`HX_OUT_MAGIC_LSB+:`HX_OUT_MAGIC_W] == `HX_OUT_MAGIC &&
      m_axis_tdata[`HX_OUT_VERSION_LSB+:`HX_OUT_VERSION_W] == `HX_OUT_VERSION)
  else $error("header magic or version %h", m_axis_tdata[63:0]);

  a_header_walsh :
  assert property (@(posedge clk) disable iff (rst || !started)
      header_sent |-> m_axis_tdata[`HX_OUT_WALSH_LSB] == walsh_enable &&
      m_axis_tdata[`HX_OUT_STEP_LSB+:`HX_OUT_STEP_W] == walsh_step &&
      m_axis_tdata[`HX_OUT_BLANK_LSB+:`HX_OUT_BLANK_W] == walsh_blank)
  else
    $error(
        "header Walsh fields %b %h %h, record %b %h %h",
        m_axis_tdata[`HX_OUT_WALSH_LSB],
        m_axis_tdata[`HX_OUT_STEP_LSB+:`HX_OUT_STEP_W],
        m_axis_tdata[`HX_OUT_BLANK_LSB+:`HX_OUT_BLANK_W],
        walsh_enable,
        walsh_step,
        walsh_blank
    );

  // --------------------------------------------------------------------------
  // Weight beats
  // --------------------------------------------------------------------------
  // Every beat taken from hx_wgt leaves m_axis once, in order, with each
  // count scaled by K. Four beats fit between the two: two pipeline stages
  // and the two places of the output slice.
  localparam DEPTH = 8;
  localparam FLIGHT = 4;

  logic [`HX_AXIS_W:0] beat_queue[0:DEPTH-1];
  logic [$clog2(DEPTH):0] beat_count;
  logic [$clog2(DEPTH)-1:0] beat_head;

  wire beat_taken = s_weight_valid && s_weight_ready;

  always @(posedge clk) begin
    if (rst) begin
      beat_count <= '0;
      beat_head  <= '0;
    end else begin
      if (beat_taken) begin
        beat_queue[beat_head+beat_count[$clog2(DEPTH)-1:0]] <= {s_weight_last, s_weight_data};
      end
      beat_count <= beat_count + ($clog2(
          DEPTH
      ) + 1)'(beat_taken) - ($clog2(
          DEPTH
      ) + 1)'(weight_sent);
      if (weight_sent) begin
        beat_head <= beat_head + 1'b1;
      end
    end
  end

  function automatic logic [`HX_AXIS_W-1:0] scaled(logic [`HX_AXIS_W-1:0] beat, int unsigned k);
    logic [`HX_AXIS_W-1:0] result;
    for (int index = 0; index < WEIGHTS; index++) begin
      result[index*FIELD_W+:FIELD_W] = FIELD_W'((beat[index*FIELD_W+:FIELD_W] >> SHIFT) * k);
    end
    return result;
  endfunction

  function automatic logic shaped(logic [`HX_AXIS_W-1:0] beat);
    logic good = 1'b1;
    for (int index = 0; index < WEIGHTS; index++) begin
      if ((beat[index*FIELD_W+:FIELD_W] & ~(((1 << COUNT_W) - 1) << SHIFT)) != 0) good = 1'b0;
    end
    return good;
  endfunction

  wire [`HX_AXIS_W:0] expected_beat = beat_queue[beat_head];

  a_weight_shape :
  assert property (@(posedge clk) disable iff (rst || !started) beat_taken |-> shaped(
      s_weight_data
  ))
  else $error("weight field from hx_wgt not an 11-bit count times 1,024");

  a_weight_not_invented :
  assert property (@(posedge clk) disable iff (rst || !started) weight_sent |-> beat_count != 0)
  else $error("weight beat sent that hx_wgt never gave");

  a_weight_in_flight :
  assert property (@(posedge clk) disable iff (rst || !started) beat_count <= FLIGHT)
  else $error("%0d weight beats between hx_wgt and m_axis", beat_count);

  a_weight_value :
  assert property (@(posedge clk) disable iff (rst || !started)
      weight_sent && beat_count != 0 |->
      m_axis_tdata == scaled(
      expected_beat[`HX_AXIS_W-1:0], factor
  ) && m_axis_tlast == expected_beat[`HX_AXIS_W])
  else $error("weight beat differs from the count times K = %0d", factor);

  a_weight_drained :
  assert property (@(posedge clk) disable iff (rst || !started) record_done |-> beat_count == 0)
  else $error("record done with %0d weight beats not sent", beat_count);

  // Weight packets scaled below 1,024, and a full weight pipeline
  c_weight_scaled :
  cover property (@(posedge clk) disable iff (rst || !started) weight_sent && factor < 1024);

  c_weight_stalled :
  cover property (@(posedge clk) disable iff (rst || !started)
      beat_count == FLIGHT && !m_axis_tready);

endmodule

`endif
