// ============================================================================
// hx_beam_binds.sv : checker binds of hx_beam
// ============================================================================
`ifndef HX_BEAM_BINDS_SV
`define HX_BEAM_BINDS_SV

bind hx_beam hx_beam_checker #(
    .NUM_ANT(NUM_ANT)
) u_beam_checker (
    .clk                (clk),
    .rst                (rst),
    .beam_frm_valid     (beam_frm_valid),
    .beam_frm_slot      (beam_frm_slot),
    .beam_frm_slot2     (beam_frm_slot2),
    .beam_frm_width     (beam_frm_width),
    .queue_count        (queue_count_reg),
    .pkt_request        (request_reg),
    .pkt_grant          (pkt_grant),
    .pkt_drop           (pkt_drop),
    .no_beats           (no_beats),
    .beat_valid         (beat_valid),
    .beat_last          (beat_last),
    .reads_done         (reads_done),
    .beam_rd_req        (beam_rd_req),
    .beam_rd_grant      (beam_rd_grant),
    .beam_rd_slot       (beam_rd_slot),
    .beam_rd_data_valid (beam_rd_data_valid),
    .tag_data_valid     (u_reader.tag2_valid_reg),
    .beam_index_rd_valid(beam_index_rd_valid),
    .beam_index_rd_slot (beam_index_rd_slot),
    .beam_done_valid    (beam_done_valid),
    .beam_done_slot     (beam_done_slot),
    .beam_done_pair     (beam_done_pair),
    .beam_done_slot2    (beam_done_slot2)
);

`endif
