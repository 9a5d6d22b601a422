// ============================================================================
// hx_input_binds.sv : checker binds for hx_ingest and hx_ftbuf
// ============================================================================
`include "hx_defs.vh"

bind hx_ftbuf hx_ftbuf_checker u_ftbuf_checker (
    .clk             (clk),
    .rst             (rst),
    .fill_start      (fill_start),
    .fill_start_slot (fill_start_slot),
    .fill_start_pair (fill_start_pair),
    .fill_start_slot2(fill_start_slot2),
    .fill_done       (fill_done),
    .fill_done_slot  (fill_done_slot),
    .fill_done_pair  (fill_done_pair),
    .fill_done_slot2 (fill_done_slot2),
    .acquire         (acquire),
    .acquire_slot    (acquire_slot),
    .acquire_pair    (acquire_pair),
    .acquire_slot2   (acquire_slot2),
    .release_valid   (release_valid),
    .release_slot    (release_slot),
    .release_pair    (release_pair),
    .release_slot2   (release_slot2),
    .wr_valid        (wr_valid),
    .wr_slot         (wr_slot),
    .rd_valid        (rd_valid),
    .rd_slot         (rd_slot),
    .rd_data_valid   (rd_data_valid),
    .slot_write      (slot_write),
    .slot_read       (slot_read),
    .slot_state      (slot_state),
    .queue           (queue_reg),
    .queue_count     (queue_count_reg),
    .design_paired   (paired_reg),
    .design_partner  (partner_flat),
    .access_error    (access_error)
);

bind hx_ingest hx_ingest_checker #(
    .NUM_ANT(NUM_ANT)
) u_ingest_checker (
    .clk             (clk),
    .rst             (rst),
    .s_axis_tready   (s_axis_tready),
    .push_valid      (push_valid),
    .queue_ready     (queue_ready),
    .decide          (decide),
    .fill_start      (buf_fill_start),
    .fill_start_slot (buf_fill_start_slot),
    .fill_start_pair (buf_fill_start_pair),
    .fill_start_slot2(buf_fill_start_slot2),
    .slot_free       (buf_slot_free),
    .entry_valid     (u_window.valid_reg),
    .entry_t0        (u_window.entry_t_reg[0]),
    .entry_t1        (u_window.entry_t_reg[1]),
    .entry_group0    (u_window.entry_group_reg[0]),
    .entry_group1    (u_window.entry_group_reg[1]),
    .running         (running),
    .tok_valid       (m_tok_valid),
    .tok_ready       (m_tok_ready),
    .tok_stop        (m_tok_stop),
    .tok_t           (m_tok_t),
    .tok_group       (m_tok_group),
    .tok_cfg         (m_tok_cfg),
    .tok_blocks      (m_tok_blocks),
    .tok_intervals   (m_tok_intervals),
    .tok_epochs      (m_tok_epochs),
    .commit          (commit),
    .commit_subs     (commit_subs),
    .commit_pending  (commit_pending),
    .commit_done     (commit_done),
    .events          (events)
);

bind hx_ingest hx_handshake_checker #(
    .WIDTH(1 + `HX_T_W + `HX_GROUP_W + 2 * `HX_SLOT_W + NUM_ANT + `HX_CFG_W + `HX_SUB_MASKS_W +
           `HX_SUB_INTERVALS_W + `HX_NUM_SUB)
) u_token_checker (
    .clk(clk),
    .rst(rst),
    .valid(m_tok_valid),
    .ready(m_tok_ready),
    .data({
      m_tok_stop,
      m_tok_t,
      m_tok_group,
      m_tok_slot,
      m_tok_slot2,
      m_tok_mask,
      m_tok_cfg,
      m_tok_blocks,
      m_tok_intervals,
      m_tok_epochs
    })
);
