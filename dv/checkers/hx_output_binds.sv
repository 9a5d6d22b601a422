// ============================================================================
// hx_output_binds.sv : checker binds of hx_dump, hx_wgt and hx_readout
// ============================================================================
`ifndef HX_OUTPUT_BINDS_SV
`define HX_OUTPUT_BINDS_SV

bind hx_dump hx_dump_checker #(
    .PENDING_W(PENDING_W)
) u_dump_checker (
    .clk           (clk),
    .rst           (rst),
    .s_tok_ready   (s_tok_ready),
    .region_state  (region_state),
    .pending0      (pending_reg[0]),
    .pending1      (pending_reg[1]),
    .frame_done    (frame_done),
    .sat_event     (sat_event),
    .sat_region    (sat_region),
    .err_valid     (err_valid),
    .err_region    (err_region),
    .m_frm_valid   (m_frm_valid),
    .m_frm_region  (m_frm_region),
    .s_info_valid  (s_info_valid),
    .s_info_ready  (s_info_ready),
    .m_region_valid(m_region_valid),
    .token_held    (token_held),
    .stop_done     (stop_done)
);

bind hx_dump hx_handshake_checker #(
    .WIDTH(2 * `HX_SLOT_W + `HX_GROUP_W + NUM_ANT + `HX_CFG_W + 2)
) u_frame_handshake (
    .clk  (clk),
    .rst  (rst),
    .valid(m_frm_valid),
    .ready(m_frm_ready),
    .data ({m_frm_slot, m_frm_slot2, m_frm_group, m_frm_mask, m_frm_cfg, m_frm_region, m_frm_first})
);

bind hx_dump hx_handshake_checker #(
    .WIDTH(1 + `HX_GROUP_W + NUM_ANT)
) u_update_handshake (
    .clk  (clk),
    .rst  (rst),
    .valid(m_update_valid),
    .ready(m_update_ready),
    .data ({m_update_region, m_update_group, m_update_mask})
);

bind hx_wgt hx_wgt_checker u_wgt_checker (
    .clk           (clk),
    .rst           (rst),
    .update_busy   (update_busy),
    .update_region (update_region_reg),
    .read_busy     (read_busy),
    .read_region   (read_region_reg),
    .sweep_busy    (sweep_busy),
    .s_update_ready(s_update_ready),
    .s_read_ready  (s_read_ready),
    .queue_push    (queue_push),
    .queue_ready   (queue_ready)
);

bind hx_wgt_bank hx_wgt_bank_checker #(
    .MACROS(MACROS)
) u_bank_checker (
    .clk        (clk),
    .rst        (rst),
    .enable     (enable_reg),
    .read_select(read_select_reg)
);

bind hx_wgt hx_handshake_checker #(
    .WIDTH(`HX_AXIS_W + 1)
) u_weight_handshake (
    .clk  (clk),
    .rst  (rst),
    .valid(m_weight_valid),
    .ready(m_weight_ready),
    .data ({m_weight_last, m_weight_data})
);

bind hx_readout hx_readout_checker #(
    .CREDIT_W  (CREDIT_W),
    .DATA_DEPTH(DATA_DEPTH)
) u_readout_checker (
    .clk           (clk),
    .rst           (rst),
    .m_axis_tvalid (m_axis_tvalid),
    .m_axis_tkeep  (m_axis_tkeep),
    .m_rd_valid    (m_rd_valid),
    .m_rd_addr     (m_rd_addr),
    .m_rd_len      (m_rd_len),
    .s_rd_valid    (s_rd_valid),
    .data_ready    (data_ready),
    .credit        (credit_reg),
    .s_region_valid(s_region_valid),
    .s_region_id   (s_region_id),
    .region_id     (region_id_reg),
    .active        (active_reg),
    .m_info_valid  (m_info_valid)
);

bind hx_readout hx_handshake_checker #(
    .WIDTH(`HX_AXIS_W + 1)
) u_axis_handshake (
    .clk  (clk),
    .rst  (rst),
    .valid(m_axis_tvalid),
    .ready(m_axis_tready),
    .data ({m_axis_tlast, m_axis_tdata})
);

bind hx_readout hx_handshake_checker #(
    .WIDTH(`HX_AXI_ADDR_W + 8)
) u_read_handshake (
    .clk  (clk),
    .rst  (rst),
    .valid(m_rd_valid),
    .ready(m_rd_ready),
    .data ({m_rd_addr, m_rd_len})
);

bind hx_readout hx_handshake_checker #(
    .WIDTH(1 + `HX_GROUP_W)
) u_weight_request_handshake (
    .clk  (clk),
    .rst  (rst),
    .valid(m_read_valid),
    .ready(m_read_ready),
    .data ({m_read_region, m_read_group})
);

`endif
