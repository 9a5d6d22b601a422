// ============================================================================
// hx_beam_weights_binds.sv : checker bind of hx_beam_weights
// ============================================================================
`ifndef HX_BEAM_WEIGHTS_BINDS_SV
`define HX_BEAM_WEIGHTS_BINDS_SV

bind hx_beam_weights hx_beam_weights_checker #(
    .NUM_ANT(NUM_ANT),
    .BEAMS  (BEAMS)
) u_weights_checker (
    .clk            (clk),
    .rst            (rst),
    .win_valid      (win_valid),
    .win_write      (win_write),
    .win_bank       (win_bank),
    .win_beam       (win_beam),
    .win_ant        (win_ant),
    .win_word       (win_word),
    .win_wdata      (win_wdata),
    .win_done       (win_done),
    .win_rdata      (win_rdata),
    .fill_start     (fill_start),
    .fill_buffer    (fill_buffer),
    .fill_busy      (fill_busy),
    .fill_done      (fill_done),
    .table_rd_valid (table_rd_valid),
    .table_rd_buffer(table_rd_buffer)
);

`endif
