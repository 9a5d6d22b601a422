// ============================================================================
// hx_compute_binds.sv : binds the scheduler and operand network checkers
// ============================================================================

bind hx_tsched hx_tsched_checker #(
    .NUM_ANT(NUM_ANT),
    .NUM_ENG(NUM_ENG)
) u_checker (
    .clk          (clk),
    .rst          (rst),
    .acquire      (acquire),
    .acquire_slot (acquire_slot),
    .release_valid(release_valid),
    .release_slot (release_slot),
    .rd_valid     (rd_valid),
    .rd_slot      (rd_slot),
    .rd_final     (rd_final),
    .frame_mode   (frame_mode_reg),
    .m_chunk_valid(m_chunk_valid),
    .m_chunk_ready(m_chunk_ready),
    .lane_sample  (lane_sample),
    .lane_last    (lane_last),
    .advance      (advance),
    .stage_en     (stage_en),
    .shadow_free  (shadow_free),
    .engine_busy  (engine_busy)
);

bind hx_opnet hx_opnet_checker #(
    .NUM_ANT(NUM_ANT),
    .NUM_ENG(NUM_ENG)
) u_checker (
    .clk          (clk),
    .rst          (rst),
    .advance      (advance),
    .rd_valid     (rd_valid),
    .rd_data_valid(rd_data_valid),
    .return_ready (return_ready),
    .return_valid (return_valid),
    .pop          (pop),
    .lane_sample  (lane_sample),
    .row_re       (row_re),
    .row_im       (row_im),
    .col_re       (col_re),
    .col_im       (col_im),
    .row_valid    (row_valid),
    .col_valid    (col_valid)
);
