// ============================================================================
// hx_tile_binds.sv : binds the tile engine checker
// ============================================================================

bind hx_tile hx_tile_checker #(
    .DIM  (DIM),
    .ACC_W(ACC_W),
    .TAG_W(TAG_W)
) u_checker (
    .clk          (clk),
    .rst          (tile_rst),
    .stage_en     (stage_en),
    .s_row_valid  (s_row_valid),
    .s_col_valid  (s_col_valid),
    .s_last       (s_last),
    .drain_tail   (drain_tail),
    .m_drain_valid(m_drain_valid),
    .m_drain_ready(m_drain_ready),
    .m_drain_re   (m_drain_re),
    .m_drain_im   (m_drain_im),
    .m_drain_cell (m_drain_cell),
    .m_drain_tag  (m_drain_tag),
    .m_drain_last (m_drain_last)
);

bind hx_tile hx_tile_power_monitor #(
    .DIM(DIM)
) power_monitor (
    .clk     (clk),
    .rst     (tile_rst),
    .stage_en(stage_en)
);
