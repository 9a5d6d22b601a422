// ============================================================================
// hx_beam_pack_binds.sv : checker bind of hx_beam_pack
// ============================================================================
`ifndef HX_BEAM_PACK_BINDS_SV
`define HX_BEAM_PACK_BINDS_SV

bind hx_beam_pack hx_beam_pack_checker #(
    .FIFO_BEATS(FIFO_BEATS),
    .COUNT_W   (COUNT_W)
) u_pack_checker (
    .clk          (clk),
    .rst          (rst),
    .pkt_request  (pkt_request),
    .pkt_grant    (pkt_grant),
    .pkt_drop     (pkt_drop),
    .request_beats(request_beats_reg),
    .grant_now    (grant_now),
    .beat_valid   (beat_valid),
    .beat_last    (beat_last),
    .header_write (header_write),
    .data_write   (data_valid),
    .sat_count    (beam_sat_count),
    .trailer_write(trailer_write),
    .fifo_write   (fifo_write),
    .writing      (writing_reg),
    .committed    (committed_reg),
    .stored       (stored_reg),
    .read_pending (read_pending_reg),
    .landing_ready(landing_ready),
    .tdata        (m_axis_beam_tdata),
    .tkeep        (m_axis_beam_tkeep),
    .tlast        (m_axis_beam_tlast),
    .tvalid       (m_axis_beam_tvalid),
    .tready       (m_axis_beam_tready)
);

`endif
