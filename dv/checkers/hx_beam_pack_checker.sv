// ============================================================================
// hx_beam_pack_checker.sv : beam packet, FIFO and m_axis_beam rules
// ============================================================================

module hx_beam_pack_checker #(
    parameter FIFO_BEATS = 516,
    parameter COUNT_W    = 11
) (
    input logic               clk,
    input logic               rst,
    input logic               pkt_request,
    input logic               pkt_grant,
    input logic               pkt_drop,
    input logic [COUNT_W-1:0] request_beats,
    input logic               grant_now,
    input logic               beat_valid,
    input logic               beat_last,
    input logic               header_write,
    input logic               data_write,
    input logic [        6:0] sat_count,
    input logic               trailer_write,
    input logic               fifo_write,
    input logic               writing,
    input logic [COUNT_W-1:0] committed,
    input logic [COUNT_W-1:0] stored,
    input logic               read_pending,
    input logic               landing_ready,
    input logic [      511:0] tdata,
    input logic [       63:0] tkeep,
    input logic               tlast,
    input logic               tvalid,
    input logic               tready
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

  // --------------------------------------------------------------------------
  // Shadow state
  // --------------------------------------------------------------------------
  localparam int MAGIC = 32'h4858_4246;
  localparam int BEATS_LSB = 144;

  logic request_open;
  int   request_age;
  logic beats_open;
  int   beats_expected;
  int   beats_sent;
  int   room;
  int   pending_beats;
  int   write_expected;
  int   write_count;
  logic write_open;
  int   port_count;
  int   port_expected;

  always @(posedge clk) begin
    if (inactive) begin
      request_open   <= 1'b0;
      request_age    <= 0;
      beats_open     <= 1'b0;
      beats_expected <= 0;
      beats_sent     <= 0;
      room           <= 0;
      pending_beats  <= 0;
      write_expected <= 0;
      write_count    <= 0;
      write_open     <= 1'b0;
      port_count     <= 0;
      port_expected  <= 0;
    end else begin
      // Requests and answers
      if (pkt_request) begin
        request_open <= 1'b1;
        request_age  <= 1;
      end else if (pkt_grant || pkt_drop) begin
        request_open <= 1'b0;
        request_age  <= 0;
      end else if (request_open) begin
        request_age <= request_age + 1;
      end

      // Data beats of the granted packet
      if (grant_now) begin
        beats_expected <= int'(request_beats) - 2;
        beats_sent     <= 0;
        beats_open     <= (int'(request_beats) > 2);
        pending_beats  <= int'(request_beats);
      end
      if (beat_valid) begin
        beats_sent <= beats_sent + 1;
        if (beat_last) begin
          beats_open <= 1'b0;
        end
      end

      // Reserved room and the writes of one packet
      room <= room + (grant_now ? int'(request_beats) : 0) - (fifo_write ? 1 : 0);
      if (header_write) begin
        write_open     <= 1'b1;
        write_count    <= 1;
        write_expected <= pending_beats;
      end else if (fifo_write) begin
        write_count <= write_count + 1;
        if (trailer_write) begin
          write_open <= 1'b0;
        end
      end

      // Beats of one packet on the port
      if (tvalid && tready) begin
        if (port_count == 0) begin
          port_expected <= int'(tdata[BEATS_LSB+:16]);
        end
        port_count <= tlast ? 0 : port_count + 1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Requests and answers
  // --------------------------------------------------------------------------
  a_one_request :
  assert property (@(posedge clk) disable iff (inactive)
      pkt_request |-> !request_open || pkt_grant || pkt_drop)
  else $error("pkt_request while a request is unanswered");

  a_request_after_beats :
  assert property (@(posedge clk) disable iff (inactive) pkt_request |-> !beats_open)
  else $error("pkt_request before the granted packet's last beat");

  a_answer_one :
  assert property (@(posedge clk) disable iff (inactive) !(pkt_grant && pkt_drop))
  else $error("pkt_grant and pkt_drop together");

  a_answer_requested :
  assert property (@(posedge clk) disable iff (inactive) (pkt_grant || pkt_drop) |-> request_open)
  else $error("answer without a request");

  a_answer_latency :
  assert property (@(posedge clk) disable iff (inactive) request_open |-> request_age <= 4)
  else $error("request unanswered after four cycles");

  // --------------------------------------------------------------------------
  // Beats from hx_beam
  // --------------------------------------------------------------------------
  a_beat_in_packet :
  assert property (@(posedge clk) disable iff (inactive) beat_valid |-> beats_open)
  else $error("beat_valid while no granted packet is open");

  a_beat_count :
  assert property (@(posedge clk) disable iff (inactive)
      beat_valid |-> (beats_sent < beats_expected) && (beat_last == (beats_sent == beats_expected - 1)))
  else $error("beat %0d of %0d, beat_last %0d", beats_sent, beats_expected, beat_last);

  // --------------------------------------------------------------------------
  // FIFO
  // --------------------------------------------------------------------------
  a_write_reserved :
  assert property (@(posedge clk) disable iff (inactive) fifo_write |-> room > 0)
  else $error("FIFO write beyond the reserved room");

  a_committed_bound :
  assert property (@(posedge clk) disable iff (inactive) committed <= FIFO_BEATS && stored <= committed)
  else $error("committed %0d, stored %0d", committed, stored);

  a_write_sources :
  assert property (@(posedge clk) disable iff (inactive) $onehot0(
      {header_write, data_write, trailer_write}
  ))
  else $error("two sources write the FIFO in one cycle");

  a_data_in_packet :
  assert property (@(posedge clk) disable iff (inactive) data_write |-> writing && write_open)
  else $error("data beat written outside its packet");

  a_sat_count_at_write :
  assert property (@(posedge clk) disable iff (inactive) sat_count != 0 |-> data_write)
  else $error("beam_sat_count outside the cycle of a data beat's write");

  a_header_after_trailer :
  assert property (@(posedge clk) disable iff (inactive) header_write |-> !write_open)
  else $error("header written before the previous trailer");

  a_packet_whole :
  assert property (@(posedge clk) disable iff (inactive)
      trailer_write |-> write_open && write_count == write_expected - 1)
  else $error("trailer after %0d beats of a %0d-beat packet", write_count, write_expected);

  a_packet_not_long :
  assert property (@(posedge clk) disable iff (inactive)
      data_write |-> write_count < write_expected - 1)
  else $error("data beat %0d beyond a %0d-beat packet", write_count, write_expected);

  a_landing_room :
  assert property (@(posedge clk) disable iff (inactive) read_pending |-> landing_ready)
  else $error("a FIFO word arrived at a full landing queue");

  // --------------------------------------------------------------------------
  // m_axis_beam
  // --------------------------------------------------------------------------
  a_valid_held :
  assert property (@(posedge clk) disable iff (inactive) tvalid && !tready |=> tvalid)
  else $error("m_axis_beam_tvalid dropped before tready");

  a_data_stable :
  assert property (@(posedge clk) disable iff (inactive) tvalid && !tready |=> $stable(
      tdata
  ) && $stable(
      tlast
  ))
  else $error("m_axis_beam beat changed while stalled");

  a_keep_ones :
  assert property (@(posedge clk) disable iff (inactive) tvalid |-> tkeep == '1)
  else $error("m_axis_beam_tkeep not all ones");

  a_valid_known :
  assert property (@(posedge clk) disable iff (inactive) !$isunknown(tvalid))
  else $error("m_axis_beam_tvalid is unknown");

  a_beat_known :
  assert property (@(posedge clk) disable iff (inactive) tvalid |-> !$isunknown({tlast, tdata}))
  else $error("m_axis_beam beat is unknown");

  a_header_magic :
  assert property (@(posedge clk) disable iff (inactive)
      tvalid && port_count == 0 |-> tdata[31:0] == MAGIC && !tlast)
  else $error("first beat of a packet is not a header");

  a_tlast_position :
  assert property (@(posedge clk) disable iff (inactive)
      tvalid && port_count != 0 |-> tlast == (port_count == port_expected - 1))
  else $error("tlast at beat %0d of a %0d-beat packet", port_count, port_expected);

  a_no_valid_in_reset :
  assert property (@(posedge clk) rst |-> !tvalid)
  else $error("m_axis_beam_tvalid during reset");

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  c_drop :
  cover property (@(posedge clk) disable iff (inactive) pkt_drop);
  c_fifo_full :
  cover property (@(posedge clk) disable iff (inactive) committed == FIFO_BEATS);
  c_request_at_answer :
  cover property (@(posedge clk) disable iff (inactive) pkt_request && (pkt_grant || pkt_drop));
  c_answer_after_header_wait :
  cover property (@(posedge clk) disable iff (inactive) (pkt_grant || pkt_drop) && request_age > 2);
  c_packet_without_data :
  cover property (@(posedge clk) disable iff (inactive) grant_now && request_beats == 2);
  c_port_stall :
  cover property (@(posedge clk) disable iff (inactive) tvalid && !tready);
  c_landing_full :
  cover property (@(posedge clk) disable iff (inactive) !landing_ready);

endmodule
