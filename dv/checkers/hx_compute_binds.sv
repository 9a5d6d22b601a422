// ============================================================================
// hx_compute_binds.sv : binds the scheduler and operand network checkers
// ============================================================================

bind hx_tsched hx_tsched_checker #(
    .NUM_ANT(NUM_ANT),
    .NUM_ENG(NUM_ENG)
) u_checker (
    .clk           (clk),
    .rst           (rst),
    .acquire       (acquire),
    .acquire_slot  (acquire_slot),
    .acquire_pair  (acquire_pair),
    .acquire_slot2 (acquire_slot2),
    .acquire_beam  (acquire_beam),
    .beam_frm_valid(beam_frm_valid),
    .beam_frm_slot (beam_frm_slot),
    .beam_frm_slot2(beam_frm_slot2),
    .release_valid (release_valid),
    .release_slot  (release_slot),
    .release_pair  (release_pair),
    .release_slot2 (release_slot2),
    .rd_valid      (rd_valid),
    .rd_slot       (rd_slot),
    .rd_final      (rd_final),
    .frame_mode    (frame_mode_reg),
    .m_chunk_valid (m_chunk_valid),
    .m_chunk_ready (m_chunk_ready),
    .m_chunk_slot  (m_chunk_slot),
    .frame_skip    (frame_skip),
    .lane_sample   (lane_sample),
    .stage_en      (stage_en),
    .drain_tail    (drain_tail),
    .drain_room    (drain_room),
    .drain_reserve (drain_reserve),
    .engine_busy   (engine_busy)
);

bind hx_opnet hx_opnet_checker #(
    .NUM_ANT(NUM_ANT),
    .NUM_ENG(NUM_ENG)
) u_checker (
    .clk          (clk),
    .rst          (rst),
    .flow         (flow),
    .vector_valid (vector_valid_reg),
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

bind hx_compute_harness hx_drain_reserve_checker #(
    .NUM_ENG(NUM_ENG)
) u_reserve_checker (
    .clk          (clk),
    .rst          (core_rst),
    .drain_reserve(drain_reserve),
    .drain_valid  (drain_valid),
    .drain_ready  (drain_ready),
    .drain_last   (drain_last)
);

bind hx_xeng hx_drain_reserve_checker #(
    .NUM_ENG(NUM_ENG)
) u_reserve_checker (
    .clk          (clk),
    .rst          (rst),
    .drain_reserve(drain_reserve),
    .drain_valid  (drain_valid),
    .drain_ready  (drain_ready),
    .drain_last   (drain_last)
);

bind hx_opnet hx_opnet_walsh_checker #(
    .NUM_ANT(NUM_ANT),
    .NUM_ENG(NUM_ENG)
) u_walsh_checker (
    .clk               (clk),
    .rst               (rst),
    .s_chunk_valid     (s_chunk_valid),
    .s_chunk_ready     (s_chunk_ready),
    .s_chunk_start     (s_chunk_start),
    .rd_valid          (rd_valid),
    .rd_slot           (rd_slot),
    .index_rd_valid    (index_rd_valid),
    .index_rd_slot     (index_rd_slot),
    .vector_load       (vector_load),
    .vector_valid      (vector_valid_reg),
    .vector_width      (vector_width_reg),
    .vector_active     (vector_active_reg),
    .vector_row_present(vector_row_present_reg),
    .vector_col_present(vector_col_present_reg),
    .walsh_enable      (u_walsh.enable_reg),
    .walsh_step        (u_walsh.step_reg),
    .walsh_blank       (u_walsh.blank_count_reg),
    .walsh_phase       (u_walsh.phase_reg),
    .row_re            (row_re),
    .row_im            (row_im),
    .col_re            (col_re),
    .col_im            (col_im),
    .row_valid         (row_valid),
    .col_valid         (col_valid),
    .shift             (shift)
);
