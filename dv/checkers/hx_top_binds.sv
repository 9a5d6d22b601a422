// ============================================================================
// hx_top_binds.sv : checker and monitor binds on the top level
// ============================================================================

bind hx_xeng hx_port_reset_checker u_port_reset_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .rst               (rst),
    .csr_rst           (csr_rst),
    .tpg_rst           (tpg_rst),
    .ingest_rst        (ingest_rst),
    .lta_rst           (lta_rst),
    .readout_rst       (readout_rst),
    .beam_rst          (beam_rst),
    .s_axis_tready     (s_axis_tready),
    .m_axis_tvalid     (m_axis_tvalid),
    .m_axis_beam_tvalid(m_axis_beam_tvalid),
    .m_axi_awvalid     (m_axi_awvalid),
    .m_axi_wvalid      (m_axi_wvalid),
    .m_axi_bready      (m_axi_bready),
    .m_axi_arvalid     (m_axi_arvalid),
    .m_axi_rready      (m_axi_rready),
    .s_axil_awready    (s_axil_awready),
    .s_axil_wready     (s_axil_wready),
    .s_axil_bvalid     (s_axil_bvalid),
    .s_axil_arready    (s_axil_arready),
    .s_axil_rvalid     (s_axil_rvalid),
    .irq               (irq)
);

bind hx_xeng hx_beam_top_checker #(
    .NUM_ANT(NUM_ANT)
) u_beam_top_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .rst               (rst | ingest_rst | dump_rst | tsched_rst | ftbuf_rst | beam_rst),
    .tok_valid         (tok_valid),
    .tok_ready         (tok_ready),
    .tok_stop          (tok_stop),
    .tok_t             (tok_t),
    .tok_group         (tok_group),
    .tok_slot          (tok_slot),
    .tok_slot2         (tok_slot2),
    .tok_mask          (tok_mask),
    .tok_cfg           (tok_cfg),
    .tok_walsh         (tok_walsh),
    .tok_beam          (tok_beam),
    .acquire           (acquire),
    .acquire_slot      (acquire_slot),
    .acquire_pair      (acquire_pair),
    .acquire_slot2     (acquire_slot2),
    .acquire_beam      (acquire_beam),
    .beam_frm_valid    (beam_frm_valid),
    .beam_frm_slot     (beam_frm_slot),
    .beam_frm_slot2    (beam_frm_slot2),
    .beam_frm_t        (beam_frm_t),
    .beam_frm_group    (beam_frm_group),
    .beam_frm_mask     (beam_frm_mask),
    .beam_frm_width    (beam_frm_width),
    .beam_frm_walsh    (beam_frm_walsh),
    .beam_frm_beam     (beam_frm_beam),
    .beam_done_valid   (beam_done_valid),
    .beam_done_slot    (beam_done_slot),
    .beam_done_pair    (beam_done_pair),
    .beam_done_slot2   (beam_done_slot2),
    .slot_state        (slot_state),
    .slot_owed         (slot_owed),
    .m_axis_beam_tdata (m_axis_beam_tdata),
    .m_axis_beam_tkeep (m_axis_beam_tkeep),
    .m_axis_beam_tlast (m_axis_beam_tlast),
    .m_axis_beam_tvalid(m_axis_beam_tvalid),
    .m_axis_beam_tready(m_axis_beam_tready)
);

bind hx_xeng hx_beam_monitor #(
    .NUM_ANT(NUM_ANT)
) u_beam_monitor (
    .clk            (clk),
    .rst            (rst | tsched_rst | ftbuf_rst | beam_rst),
    .beam_frm_valid (beam_frm_valid),
    .beam_frm_slot  (beam_frm_slot),
    .beam_frm_width (beam_frm_width),
    .beam_done_valid(beam_done_valid),
    .beam_done_slot (beam_done_slot),
    .release_valid  (release_valid),
    .release_slot   (release_slot),
    .beam_rd_req    (beam_rd_req),
    .beam_rd_grant  (beam_rd_grant),
    .beam_rd_slot   (beam_rd_slot),
    .beam_rd_ant0   (beam_rd_ant0),
    .beam_rd_ant1   (beam_rd_ant1),
    .rd_valid       (rd_valid),
    .rd_slot        (rd_slot),
    .rd_quad        (rd_quad),
    .rd_chunk       (rd_chunk)
);
