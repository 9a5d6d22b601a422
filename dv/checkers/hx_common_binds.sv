// ============================================================================
// hx_common_binds.sv : checker binds for the common cells
// ============================================================================

bind hx_fifo hx_fifo_checker #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .USE_RAM(USE_RAM)
) u_fifo_checker (
    .clk    (clk),
    .rst    (rst),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data),
    .count  (count),
    .full   (full),
    .empty  (empty)
);

bind hx_fifo hx_handshake_checker #(
    .WIDTH(WIDTH)
) u_output_checker (
    .clk  (clk),
    .rst  (rst),
    .valid(m_valid),
    .ready(m_ready),
    .data (m_data)
);

bind hx_reg_slice hx_reg_slice_checker #(
    .WIDTH(WIDTH)
) u_reg_slice_checker (
    .clk    (clk),
    .rst    (rst),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data)
);

bind hx_reg_slice hx_handshake_checker #(
    .WIDTH(WIDTH)
) u_output_checker (
    .clk  (clk),
    .rst  (rst),
    .valid(m_valid),
    .ready(m_ready),
    .data (m_data)
);

bind hx_ram_sp hx_ram_sp_checker #(
    .DEPTH(DEPTH)
) u_ram_checker (
    .clk (clk),
    .en  (en),
    .we  (we),
    .addr(addr)
);

bind hx_reset_sync hx_reset_sync_checker u_reset_sync_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .rst  (rst)
);

bind hx_clock_gate hx_clock_gate_checker u_clock_gate_checker (
    .clk    (clk),
    .en     (en),
    .test_en(test_en),
    .gclk   (gclk)
);
