// ============================================================================
// hx_top_binds.sv : checker binds on the top level
// ============================================================================

bind hx_xeng hx_port_reset_checker u_port_reset_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .rst           (rst),
    .csr_rst       (csr_rst),
    .tpg_rst       (tpg_rst),
    .ingest_rst    (ingest_rst),
    .lta_rst       (lta_rst),
    .readout_rst   (readout_rst),
    .s_axis_tready (s_axis_tready),
    .m_axis_tvalid (m_axis_tvalid),
    .m_axi_awvalid (m_axi_awvalid),
    .m_axi_wvalid  (m_axi_wvalid),
    .m_axi_bready  (m_axi_bready),
    .m_axi_arvalid (m_axi_arvalid),
    .m_axi_rready  (m_axi_rready),
    .s_axil_awready(s_axil_awready),
    .s_axil_wready (s_axil_wready),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rvalid (s_axil_rvalid),
    .irq           (irq)
);
