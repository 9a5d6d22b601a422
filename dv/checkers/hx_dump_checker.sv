// ============================================================================
// hx_dump_checker.sv : integration record rules of hx_dump
// ============================================================================
`ifndef HX_DUMP_CHECKER_SV
`define HX_DUMP_CHECKER_SV

`include "hx_defs.vh"

module hx_dump_checker #(
    parameter FLIGHT_W = 16
) (
    input logic                                          clk,
    input logic                                          rst,
    input logic                                          s_tok_ready,
    input logic                                          s_info_valid,
    input logic                                          s_info_ready,
    input logic [                         `HX_SUB_W-1:0] s_info_sub,
    input logic                                          s_info_region,
    input logic [`HX_NUM_RECORDS*`HX_REGION_STATE_W-1:0] record_state,
    input logic [                   `HX_NUM_RECORDS-1:0] record_opens,
    input logic [    `HX_NUM_RECORDS*`HX_MAX_BLOCKS-1:0] record_blocks,
    input logic [                   `HX_NUM_RECORDS-1:0] record_modes,
    input logic [          `HX_NUM_RECORDS*FLIGHT_W-1:0] record_remaining,
    input logic [                          FLIGHT_W-1:0] flight,
    input logic                                          frame_done,
    input logic                                          sat_event,
    input logic                                          sat_region,
    input logic [                         `HX_SUB_W-1:0] sat_sub,
    input logic                                          err_valid,
    input logic                                          err_region,
    input logic [                         `HX_SUB_W-1:0] err_sub,
    input logic                                          m_frm_valid,
    input logic [                       `HX_NUM_SUB-1:0] m_frm_halves,
    input logic [                   `HX_SUB_MASKS_W-1:0] m_frm_blocks,
    input logic [                       `HX_WALSH_W-1:0] m_frm_walsh,
    input logic [       `HX_NUM_RECORDS*`HX_WALSH_W-1:0] record_walsh,
    input logic                                          m_update_valid,
    input logic                                          m_record_valid,
    input logic                                          m_record_ready,
    input logic [                         `HX_SUB_W-1:0] m_record_sub,
    input logic                                          m_record_region,
    input logic                                          record_done,
    input logic                                          token_held,
    input logic                                          stop_done
);

  localparam RECORDS = `HX_NUM_RECORDS;
  localparam STATE_W = `HX_REGION_STATE_W;
  localparam BLOCKS = `HX_MAX_BLOCKS;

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

  wire inactive = rst || !started;

  function automatic logic legal_step(logic [1:0] previous, logic [1:0] current);
    return (current == previous) ||
        (previous == `HX_REGION_FREE && current == `HX_REGION_ACCUM) ||
        (previous == `HX_REGION_ACCUM && current == `HX_REGION_CLOSING) ||
        (previous == `HX_REGION_CLOSING && current == `HX_REGION_READOUT) ||
        (previous == `HX_REGION_READOUT && current == `HX_REGION_FREE);
  endfunction

  function automatic logic [1:0] state_of(logic [`HX_RECORD_W-1:0] record);
    return record_state[record*STATE_W+:STATE_W];
  endfunction

  function automatic logic [`HX_WALSH_W-1:0] walsh_of(logic [`HX_RECORD_W-1:0] record);
    return record_walsh[record*`HX_WALSH_W+:`HX_WALSH_W];
  endfunction

  function automatic logic busy(logic [1:0] state);
    return (state == `HX_REGION_ACCUM) || (state == `HX_REGION_CLOSING);
  endfunction

  // --------------------------------------------------------------------------
  // Records taken by the readout
  // --------------------------------------------------------------------------
  logic [`HX_RECORD_W-1:0] taken_queue[0:RECORDS-1];
  logic [`HX_RECORD_W-1:0] taken_head;
  logic [`HX_RECORD_W-1:0] taken_tail;
  int taken_count;

  always @(posedge clk) begin
    if (rst) begin
      taken_head  <= '0;
      taken_tail  <= '0;
      taken_count <= 0;
    end else begin
      if (m_record_valid && m_record_ready) begin
        taken_queue[taken_tail] <= {m_record_sub, m_record_region};
        taken_tail <= taken_tail + 1'b1;
      end
      if (record_done) begin
        taken_head <= taken_head + 1'b1;
      end
      taken_count <= taken_count + int'(m_record_valid && m_record_ready) - int'(record_done);
    end
  end

  wire [`HX_RECORD_W-1:0] oldest_taken = taken_queue[taken_head];

  // Values of the last edge, kept by hand because $past inside the record
  // loop below named the wrong instance's signal in Verilator
  logic done_last;
  logic taken_last;
  logic [`HX_RECORD_W-1:0] oldest_last;
  logic [RECORDS*STATE_W-1:0] state_last;

  always @(posedge clk) begin
    done_last   <= record_done;
    taken_last  <= taken_count > 0;
    oldest_last <= oldest_taken;
    state_last  <= record_state;
  end

  // --------------------------------------------------------------------------
  // Ports in reset
  // --------------------------------------------------------------------------
  a_quiet_in_reset :
  assert property (@(posedge clk) started && rst |->
      !s_tok_ready && !s_info_ready && !m_frm_valid && !m_update_valid && !m_record_valid &&
      !token_held && !stop_done)
  else $error("valid, ready or pulse high in reset");

  // --------------------------------------------------------------------------
  // Per record
  // --------------------------------------------------------------------------
  genvar record;
  generate
    for (record = 0; record < RECORDS; record = record + 1) begin : g_record
      localparam HALF = record % 2;
      wire [1:0] state = record_state[record*STATE_W+:STATE_W];
      wire [1:0] previous = state_last[record*STATE_W+:STATE_W];
      logic opened_last;

      always @(posedge clk) opened_last <= record_opens[record];
      wire [BLOCKS-1:0] blocks = record_blocks[record*BLOCKS+:BLOCKS];

      a_step :
      assert property (@(posedge clk) disable iff (inactive) legal_step(previous, state))
      else $error("record %0d went from %0d to %0d", record, previous, state);

      a_open_free :
      assert property (@(posedge clk) disable iff (inactive)
          record_opens[record] |-> state == `HX_REGION_FREE)
      else $error("record %0d opened in state %0d", record, state);

      a_open_step :
      assert property (@(posedge clk) disable iff (inactive)
          previous == `HX_REGION_FREE && state == `HX_REGION_ACCUM |-> opened_last)
      else $error("record %0d entered ACCUM without an open", record);

      // Leaves READOUT only as the oldest taken record, at record_done
      a_leave_readout :
      assert property (@(posedge clk) disable iff (inactive)
          previous == `HX_REGION_READOUT && state != `HX_REGION_READOUT |->
          done_last && taken_last && oldest_last == record)
      else $error("record %0d left READOUT out of turn", record);

      a_readout_written :
      assert property (@(posedge clk) disable iff (inactive)
          state == `HX_REGION_READOUT |-> record_remaining[record*FLIGHT_W+:FLIGHT_W] == '0)
      else $error("record %0d in READOUT with frames in flight", record);

      // Records of one half that are not FREE share no block and one mode
      for (genvar other = record + 2; other < RECORDS; other = other + 2) begin : g_other
        wire [1:0] other_state = record_state[other*STATE_W+:STATE_W];
        wire [BLOCKS-1:0] other_blocks = record_blocks[other*BLOCKS+:BLOCKS];

        a_apart :
        assert property (@(posedge clk) disable iff (inactive)
            !(state != `HX_REGION_FREE && other_state != `HX_REGION_FREE &&
              (blocks & other_blocks) != '0))
        else $error("records %0d and %0d of half %0d share blocks", record, other, HALF);

        a_one_mode :
        assert property (@(posedge clk) disable iff (inactive)
            !(state != `HX_REGION_FREE && other_state != `HX_REGION_FREE &&
              record_modes[record] != record_modes[other]))
        else $error("records %0d and %0d of half %0d differ in mode", record, other, HALF);
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Frames, saturation and errors
  // --------------------------------------------------------------------------
  for (genvar sub = 0; sub < `HX_NUM_SUB; sub = sub + 1) begin : g_sub
    a_frame_record :
    assert property (@(posedge clk) disable iff (inactive)
        m_frm_valid && m_frm_blocks[sub*BLOCKS+:BLOCKS] != '0 |->
        state_of(
        {sub[`HX_SUB_W-1:0], m_frm_halves[sub]}
    ) == `HX_REGION_ACCUM)
    else $error("frame command names a record of subarray %0d that is not ACCUM", sub);

    // The frame is demodulated with its own Walsh fields, and the header
    // and weights of its record are formed from the record's. They must be
    // the same for every frame of a record, which the commit rules give.
    a_frame_walsh :
    assert property (@(posedge clk) disable iff (inactive)
        m_frm_valid && m_frm_blocks[sub*BLOCKS+:BLOCKS] != '0 |->
        walsh_of(
        {sub[`HX_SUB_W-1:0], m_frm_halves[sub]}
    ) == m_frm_walsh)
    else
      $error(
          "frame command of subarray %0d with Walsh fields %h, its record has %h",
          sub,
          m_frm_walsh,
          walsh_of(
              {sub[`HX_SUB_W-1:0], m_frm_halves[sub]}
          )
      );

    a_frame_no_record :
    assert property (@(posedge clk) disable iff (inactive)
        m_frm_valid && m_frm_blocks[sub*BLOCKS+:BLOCKS] == '0 |-> !m_frm_halves[sub])
    else $error("frame command gives a half to empty subarray %0d", sub);
  end

  a_frame_done_expected :
  assert property (@(posedge clk) disable iff (inactive) frame_done |-> flight != '0)
  else $error("frame_done with no frame in flight");

  a_flight_room :
  assert property (@(posedge clk) disable iff (inactive) !(&flight))
  else $error("frames in flight at the counter limit");

  a_sat_record :
  assert property (@(posedge clk) disable iff (inactive) sat_event |-> busy(
      state_of({sat_sub, sat_region})
  ))
  else $error("sat_event for record %0d neither ACCUM nor CLOSING", {sat_sub, sat_region});

  a_err_record :
  assert property (@(posedge clk) disable iff (inactive) err_valid |-> busy(
      state_of({err_sub, err_region})
  ))
  else $error("err_valid for record %0d neither ACCUM nor CLOSING", {err_sub, err_region});

  // --------------------------------------------------------------------------
  // Readout handover and information
  // --------------------------------------------------------------------------
  a_offer_readout :
  assert property (@(posedge clk) disable iff (inactive) m_record_valid |-> state_of(
      {m_record_sub, m_record_region}
  ) == `HX_REGION_READOUT)
  else $error("record offered outside READOUT");

  a_done_taken :
  assert property (@(posedge clk) disable iff (inactive) record_done |-> taken_count > 0)
  else $error("record_done with no record taken");

  a_info_requested :
  assert property (@(posedge clk) disable iff (inactive) s_info_ready |-> s_info_valid)
  else $error("info ready without a request");

  a_info_stable :
  assert property (@(posedge clk) disable iff (inactive)
      s_info_valid && !s_info_ready |=> s_info_valid && $stable(
      {s_info_sub, s_info_region}
  ))
  else $error("info request dropped or changed before its transfer");

  // --------------------------------------------------------------------------
  // Event pulses
  // --------------------------------------------------------------------------
  a_held_pulse :
  assert property (@(posedge clk) disable iff (inactive) token_held |=> !token_held)
  else $error("token_held longer than one cycle");

  a_stop_pulse :
  assert property (@(posedge clk) disable iff (inactive) stop_done |=> !stop_done)
  else $error("stop_done longer than one cycle");

  a_stop_free :
  assert property (@(posedge clk) disable iff (inactive) stop_done |-> record_state == '0)
  else $error("stop_done with a record not FREE");

endmodule

`endif
