// ============================================================================
// hx_dump_binds.sv : checker binds of hx_dump
// ============================================================================
`ifndef HX_DUMP_BINDS_SV
`define HX_DUMP_BINDS_SV

bind hx_dump hx_dump_checker #(
    .FLIGHT_W(FLIGHT_W)
) u_dump_checker (
    .clk(clk),
    .rst(rst),
    .s_tok_ready(s_tok_ready),
    .s_info_valid(s_info_valid),
    .s_info_ready(s_info_ready),
    .s_info_sub(s_info_sub),
    .s_info_region(s_info_region),
    .record_state(record_state),
    .record_opens(record_opens),
    .record_blocks({
      blocks_reg[7],
      blocks_reg[6],
      blocks_reg[5],
      blocks_reg[4],
      blocks_reg[3],
      blocks_reg[2],
      blocks_reg[1],
      blocks_reg[0]
    }),
    .record_modes({
      cfg_reg[7][`HX_CFG_MODE_LSB],
      cfg_reg[6][`HX_CFG_MODE_LSB],
      cfg_reg[5][`HX_CFG_MODE_LSB],
      cfg_reg[4][`HX_CFG_MODE_LSB],
      cfg_reg[3][`HX_CFG_MODE_LSB],
      cfg_reg[2][`HX_CFG_MODE_LSB],
      cfg_reg[1][`HX_CFG_MODE_LSB],
      cfg_reg[0][`HX_CFG_MODE_LSB]
    }),
    .record_remaining({
      remaining_reg[7],
      remaining_reg[6],
      remaining_reg[5],
      remaining_reg[4],
      remaining_reg[3],
      remaining_reg[2],
      remaining_reg[1],
      remaining_reg[0]
    }),
    .flight(flight_reg),
    .frame_done(frame_done),
    .sat_event(sat_event),
    .sat_region(sat_region),
    .sat_sub(sat_sub),
    .err_valid(err_valid),
    .err_region(err_region),
    .err_sub(err_sub),
    .m_frm_valid(m_frm_valid),
    .m_frm_halves(m_frm_halves),
    .m_frm_blocks(m_frm_blocks),
    .m_frm_walsh(m_frm_walsh),
    .record_walsh({
      walsh_reg[7],
      walsh_reg[6],
      walsh_reg[5],
      walsh_reg[4],
      walsh_reg[3],
      walsh_reg[2],
      walsh_reg[1],
      walsh_reg[0]
    }),
    .m_update_valid(m_update_valid),
    .m_record_valid(m_record_valid),
    .m_record_ready(m_record_ready),
    .m_record_sub(m_record_sub),
    .m_record_region(m_record_region),
    .record_done(record_done),
    .token_held(token_held),
    .stop_done(stop_done)
);

bind hx_dump hx_handshake_checker #(
    .WIDTH(2 * `HX_SLOT_W + `HX_GROUP_W + NUM_ANT + `HX_CFG_W + `HX_SUB_MASKS_W + 2 * `HX_NUM_SUB +
           `HX_T_W + `HX_WALSH_W + `HX_BEAM_W)
) u_frame_handshake (
    .clk(clk),
    .rst(rst),
    .valid(m_frm_valid),
    .ready(m_frm_ready),
    .data({
      m_frm_slot,
      m_frm_slot2,
      m_frm_group,
      m_frm_mask,
      m_frm_cfg,
      m_frm_blocks,
      m_frm_halves,
      m_frm_firsts,
      m_frm_t,
      m_frm_walsh,
      m_frm_beam
    })
);

bind hx_dump hx_handshake_checker #(
    .WIDTH(`HX_GROUP_W + NUM_ANT + `HX_SUB_MASKS_W + `HX_NUM_SUB)
) u_update_handshake (
    .clk  (clk),
    .rst  (rst),
    .valid(m_update_valid),
    .ready(m_update_ready),
    .data ({m_update_group, m_update_mask, m_update_blocks, m_update_regions})
);

bind hx_dump hx_handshake_checker #(
    .WIDTH(`HX_SUB_W + 1 + `HX_T_W + `HX_CFG_W + `HX_MAX_BLOCKS + 1 + `HX_WALSH_W)
) u_record_handshake (
    .clk(clk),
    .rst(rst),
    .valid(m_record_valid),
    .ready(m_record_ready),
    .data({
      m_record_sub,
      m_record_region,
      m_record_index,
      m_record_cfg,
      m_record_blocks,
      m_record_error,
      m_record_walsh
    })
);

`endif
