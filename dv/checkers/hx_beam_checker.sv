// ============================================================================
// hx_beam_checker.sv : frame queue, pass and read port rules of hx_beam
// ============================================================================
`ifndef HX_BEAM_CHECKER_SV
`define HX_BEAM_CHECKER_SV

`include "hx_defs.vh"

module hx_beam_checker #(
    parameter NUM_ANT = `HX_BUILD_NUM_ANT
) (
    input logic                  clk,
    input logic                  rst,
    input logic                  beam_frm_valid,
    input logic [`HX_SLOT_W-1:0] beam_frm_slot,
    input logic [`HX_SLOT_W-1:0] beam_frm_slot2,
    input logic                  beam_frm_width,
    input logic [`HX_SLOT_W-1:0] queue_count,
    input logic                  pkt_request,
    input logic                  pkt_grant,
    input logic                  pkt_drop,
    input logic                  no_beats,
    input logic                  beat_valid,
    input logic                  beat_last,
    input logic                  reads_done,
    input logic [           1:0] beam_rd_req,
    input logic [           1:0] beam_rd_grant,
    input logic [`HX_SLOT_W-1:0] beam_rd_slot,
    input logic                  beam_rd_data_valid,
    input logic                  tag_data_valid,
    input logic                  beam_index_rd_valid,
    input logic [`HX_SLOT_W-1:0] beam_index_rd_slot,
    input logic                  beam_done_valid,
    input logic [`HX_SLOT_W-1:0] beam_done_slot,
    input logic                  beam_done_pair,
    input logic [`HX_SLOT_W-1:0] beam_done_slot2
);

  localparam SLOTS = `HX_NUM_SLOTS;
  localparam int BUDGET4 = (NUM_ANT == `HX_LARGE_NUM_ANT) ? 4864 : 2688;
  localparam int BUDGET8 = (NUM_ANT == `HX_LARGE_NUM_ANT) ? 10496 : 6272;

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

  // --------------------------------------------------------------------------
  // Hand-off order
  // --------------------------------------------------------------------------
  // The checker's own copy of the queue, popped at each pass start, one
  // cycle after hx_beam takes the frame from its queue
  logic [2*`HX_SLOT_W:0] order[0:SLOTS-1];
  int order_head;
  int order_tail;
  int order_count;

  // The frame of the pass in progress
  logic pass_open;
  logic packet_open;
  logic answered;
  logic [`HX_SLOT_W-1:0] pass_slot;
  logic [`HX_SLOT_W-1:0] pass_slot2;
  logic pass_width;
  int pass_cycles;

  wire [2*`HX_SLOT_W:0] head_entry = order[order_head];

  always @(posedge clk) begin
    if (rst) begin
      order_head  <= 0;
      order_tail  <= 0;
      order_count <= 0;
      pass_open   <= 1'b0;
      packet_open <= 1'b0;
      answered    <= 1'b0;
      pass_cycles <= 0;
    end else begin
      if (beam_frm_valid && order_count < SLOTS) begin
        order[order_tail] <= {beam_frm_width, beam_frm_slot2, beam_frm_slot};
        order_tail <= (order_tail + 1) % SLOTS;
      end
      if (pkt_request) begin
        order_head <= (order_head + 1) % SLOTS;
        pass_open <= 1'b1;
        answered <= 1'b0;
        pass_slot <= head_entry[`HX_SLOT_W-1:0];
        pass_slot2 <= head_entry[2*`HX_SLOT_W-1:`HX_SLOT_W];
        pass_width <= head_entry[2*`HX_SLOT_W];
        pass_cycles <= 0;
      end else if (pass_open) begin
        pass_cycles <= pass_cycles + 1;
      end
      order_count <= order_count + int'(beam_frm_valid && order_count < SLOTS) - int'(pkt_request);
      if (pkt_grant || pkt_drop) begin
        answered <= 1'b1;
      end
      if (pkt_grant && !no_beats) begin
        packet_open <= 1'b1;
      end
      if (beat_valid && beat_last) begin
        packet_open <= 1'b0;
      end
      if (beam_done_valid) begin
        pass_open <= 1'b0;
      end
    end
  end

  a_queue_overflow :
  assert property (@(posedge clk) disable iff (inactive) beam_frm_valid |-> queue_count < SLOTS)
  else $error("frame hand-off into a full queue");

  a_queue_count :
  assert property (@(posedge clk) disable iff (inactive)
      32'(queue_count) + int'(pkt_request) == order_count)
  else $error("queue holds %0d frames, %0d handed off and not started", queue_count, order_count);

  a_pass_order :
  assert property (@(posedge clk) disable iff (inactive) pkt_request |->
      order_count > 0 && !pass_open)
  else $error("pass started with no queued frame or while a pass runs");

  // --------------------------------------------------------------------------
  // Packet answers and beats
  // --------------------------------------------------------------------------
  a_one_answer :
  assert property (@(posedge clk) disable iff (inactive) (pkt_grant || pkt_drop) |->
      pass_open && !answered && !(pkt_grant && pkt_drop))
  else $error("packet answer outside a pass or twice");

  a_beat_granted :
  assert property (@(posedge clk) disable iff (inactive) beat_valid |-> packet_open)
  else $error("beat sent while no packet is granted");

  a_last_after_reads :
  assert property (@(posedge clk) disable iff (inactive) beat_valid && beat_last |-> reads_done)
  else $error("last beat before every read of the pass was granted");

  // --------------------------------------------------------------------------
  // Read port
  // --------------------------------------------------------------------------
  a_grant_onehot :
  assert property (@(posedge clk) disable iff (inactive) $onehot0(beam_rd_grant))
  else $error("beam_rd_grant %b is not one-hot", beam_rd_grant);

  a_grant_requested :
  assert property (@(posedge clk) disable iff (inactive) (beam_rd_grant & ~beam_rd_req) == 2'b00)
  else $error("grant %b of a chunk not requested (%b)", beam_rd_grant, beam_rd_req);

  a_read_own_slot :
  assert property (@(posedge clk) disable iff (inactive) beam_rd_req != 2'b00 |->
      packet_open && (beam_rd_slot == pass_slot || (pass_width && beam_rd_slot == pass_slot2)))
  else $error("read request of slot %0d outside the pass's frame", beam_rd_slot);

  a_index_own_slot :
  assert property (@(posedge clk) disable iff (inactive) beam_index_rd_valid |->
      pkt_request && beam_index_rd_slot == head_entry[`HX_SLOT_W-1:0])
  else $error("index read of slot %0d outside the pass's frame", beam_index_rd_slot);

  a_data_tagged :
  assert property (@(posedge clk) disable iff (inactive) beam_rd_data_valid == tag_data_valid)
  else $error("read data valid %b, tag pipeline %b", beam_rd_data_valid, tag_data_valid);

  // --------------------------------------------------------------------------
  // Release
  // --------------------------------------------------------------------------
  a_done_once :
  assert property (@(posedge clk) disable iff (inactive) beam_done_valid |->
      pass_open && (answered || pkt_grant || pkt_drop))
  else $error("slots released outside a pass or twice");

  a_done_after_last :
  assert property (@(posedge clk) disable iff (inactive) beam_done_valid |-> !packet_open)
  else $error("slots released while the packet has beats to send");

  a_done_slots :
  assert property (@(posedge clk) disable iff (inactive) beam_done_valid |->
      beam_done_slot == pass_slot && beam_done_pair == pass_width &&
      (!pass_width || beam_done_slot2 == pass_slot2))
  else
    $error(
        "release names slot %0d pair %b slot2 %0d, the frame has %0d %b %0d",
        beam_done_slot,
        beam_done_pair,
        beam_done_slot2,
        pass_slot,
        pass_width,
        pass_slot2
    );

  a_pass_budget :
  assert property (@(posedge clk) disable iff (inactive) pass_open |->
      pass_cycles < (pass_width ? BUDGET8 : BUDGET4))
  else $error("pass longer than %0d cycles", pass_width ? BUDGET8 : BUDGET4);

  a_ports_quiet_in_reset :
  assert property (@(posedge clk) started && rst |->
      beam_rd_req == 2'b00 && !beam_done_valid && !beam_index_rd_valid)
  else $error("read request or release in reset");

  // The packet interface inside the unit is registered, so it is quiet from
  // the second reset edge
  a_packet_quiet_in_reset :
  assert property (@(posedge clk) started && rst && reset_last |-> !pkt_request && !beat_valid)
  else $error("packet request or beat in reset");

endmodule

`endif
