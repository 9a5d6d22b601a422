// ============================================================================
// hx_output_binds.sv : checker binds of hx_wgt and hx_readout
// ============================================================================
`ifndef HX_OUTPUT_BINDS_SV
`define HX_OUTPUT_BINDS_SV

bind hx_wgt hx_wgt_checker #(
    .PAIRS(PAIRS)
) u_wgt_checker (
    .clk             (clk),
    .rst             (rst),
    .update_busy     (update_busy),
    .update_remaining(update_remaining_reg),
    .update_half_map (update_half_map_reg),
    .read_busy       (read_busy),
    .read_half       (read_half_reg),
    .read_remaining  (read_remaining_reg),
    .sweep_busy      (sweep_busy),
    .s_update_ready  (s_update_ready),
    .s_read_ready    (s_read_ready),
    .m_weight_valid  (m_weight_valid),
    .queue_push      (queue_push),
    .queue_ready     (queue_ready)
);

bind hx_wgt_bank hx_wgt_bank_checker #(
    .PAIRS(PAIRS)
) u_bank_checker (
    .clk        (clk),
    .rst        (rst),
    .enable     (enable_reg),
    .we         (we_reg),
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
    .m_axis_tready (m_axis_tready),
    .m_axis_tdata  (m_axis_tdata),
    .m_axis_tlast  (m_axis_tlast),
    .m_axis_tkeep  (m_axis_tkeep),
    .m_rd_valid    (m_rd_valid),
    .m_rd_addr     (m_rd_addr),
    .m_rd_len      (m_rd_len),
    .s_rd_valid    (s_rd_valid),
    .data_ready    (data_ready),
    .credit        (credit_reg),
    .s_record_valid(s_record_valid),
    .s_record_ready(s_record_ready),
    .s_record_walsh(s_record_walsh),
    .s_weight_valid(s_weight_valid),
    .s_weight_ready(s_weight_ready),
    .s_weight_data (s_weight_data),
    .s_weight_last (s_weight_last),
    .held          (held_reg),
    .record_done   (record_done),
    .m_info_valid  (m_info_valid),
    .m_read_valid  (m_read_valid),
    .issue_idle    (issue_state_reg == 3'd0)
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
    .WIDTH(`HX_SUB_W + 1 + `HX_GROUP_W + 1)
) u_info_handshake (
    .clk  (clk),
    .rst  (rst),
    .valid(m_info_valid),
    .ready(m_info_ready),
    .data ({m_info_sub, m_info_region, m_info_group, m_info_clear})
);

bind hx_readout hx_handshake_checker #(
    .WIDTH(1 + `HX_GROUP_W + `HX_MAX_BLOCKS)
) u_weight_request_handshake (
    .clk  (clk),
    .rst  (rst),
    .valid(m_read_valid),
    .ready(m_read_ready),
    .data ({m_read_region, m_read_group, m_read_blocks})
);

`endif
