// ============================================================================
// hx_tpg_binds.sv : checker binds for hx_tpg
// ============================================================================
`include "hx_defs.vh"

bind hx_tpg hx_tpg_checker u_tpg_checker (
    .clk          (clk),
    .rst          (rst),
    .select       (select_reg),
    .running      (running),
    .s_axis_tready(s_axis_tready),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tlast (m_axis_tlast),
    .m_axis_tkeep (m_axis_tkeep),
    .m_axis_tdata (m_axis_tdata),
    .wide         (wide_reg)
);

bind hx_tpg hx_handshake_checker #(
    .WIDTH(`HX_AXIS_W + `HX_AXIS_KEEP_W + 1)
) u_tpg_stream_checker (
    .clk  (clk),
    .rst  (rst),
    .valid(m_axis_tvalid),
    .ready(m_axis_tready),
    .data ({m_axis_tdata, m_axis_tkeep, m_axis_tlast})
);
