// ============================================================================
// hx_lta_binds.sv : checker binds for the long-term accumulator
// ============================================================================

bind hx_lta hx_lta_checker #(
    .NUM_ENG(NUM_ENG)
) u_lta_checker (
    .clk             (clk),
    .rst             (rst),
    .s_drain_valid   (s_drain_valid),
    .s_drain_ready   (s_drain_ready),
    .s_drain_re      (s_drain_re),
    .s_drain_im      (s_drain_im),
    .s_drain_cell    (s_drain_cell),
    .s_drain_tag     (s_drain_tag),
    .s_drain_last    (s_drain_last),
    .drain_reserve   (drain_reserve),
    .drain_room      (drain_room),
    .frame_skip      (frame_skip),
    .frame_skip_units(frame_skip_units),
    .region0_base    (region0_base),
    .region1_base    (region1_base),
    .frame_done      (frame_done),
    .sat_event       (sat_event),
    .sat_region      (sat_region),
    .sat_sub         (sat_sub),
    .sat_group       (sat_group),
    .s_rd_valid      (s_rd_valid),
    .s_rd_ready      (s_rd_ready),
    .s_rd_addr       (s_rd_addr),
    .s_rd_len        (s_rd_len),
    .m_rd_valid      (m_rd_valid),
    .m_rd_data       (m_rd_data),
    .m_rd_last       (m_rd_last),
    .m_rd_error      (m_rd_error),
    .err_valid       (err_valid),
    .err_region      (err_region),
    .err_sub         (err_sub),
    .mem_errors      (mem_errors),
    .idle            (idle),
    .m_axi_awid      (m_axi_awid),
    .m_axi_awaddr    (m_axi_awaddr),
    .m_axi_awlen     (m_axi_awlen),
    .m_axi_awsize    (m_axi_awsize),
    .m_axi_awburst   (m_axi_awburst),
    .m_axi_awlock    (m_axi_awlock),
    .m_axi_awcache   (m_axi_awcache),
    .m_axi_awprot    (m_axi_awprot),
    .m_axi_awvalid   (m_axi_awvalid),
    .m_axi_awready   (m_axi_awready),
    .m_axi_wdata     (m_axi_wdata),
    .m_axi_wstrb     (m_axi_wstrb),
    .m_axi_wlast     (m_axi_wlast),
    .m_axi_wvalid    (m_axi_wvalid),
    .m_axi_wready    (m_axi_wready),
    .m_axi_bid       (m_axi_bid),
    .m_axi_bresp     (m_axi_bresp),
    .m_axi_bvalid    (m_axi_bvalid),
    .m_axi_bready    (m_axi_bready),
    .m_axi_arid      (m_axi_arid),
    .m_axi_araddr    (m_axi_araddr),
    .m_axi_arlen     (m_axi_arlen),
    .m_axi_arsize    (m_axi_arsize),
    .m_axi_arburst   (m_axi_arburst),
    .m_axi_arlock    (m_axi_arlock),
    .m_axi_arcache   (m_axi_arcache),
    .m_axi_arprot    (m_axi_arprot),
    .m_axi_arvalid   (m_axi_arvalid),
    .m_axi_arready   (m_axi_arready),
    .m_axi_rid       (m_axi_rid),
    .m_axi_rdata     (m_axi_rdata),
    .m_axi_rresp     (m_axi_rresp),
    .m_axi_rlast     (m_axi_rlast),
    .m_axi_rvalid    (m_axi_rvalid),
    .m_axi_rready    (m_axi_rready)
);

bind hx_lta_issue hx_lta_issue_checker #(
    .NUM_ENG      (NUM_ENG),
    .BURST_W      (BURST_W),
    .TRACK_ENTRIES(TRACK_ENTRIES),
    .RDB_BEATS    (RDB_BEATS),
    .COUNT_W      (TRACK_COUNT_W),
    .RES_W        (RES_W)
) u_issue_checker (
    .clk          (clk),
    .rst          (rst),
    .cmp_ready    (s_cmp_ready),
    .push_burst   (push_desc[BURST_LSB+:BURST_W]),
    .push_first   (push_desc[FIRST_LSB]),
    .read_fire    (m_rmw_ar_valid && m_rmw_ar_ready),
    .read_burst   (m_rmw_ar_burst),
    .write_burst  (m_write_burst),
    .issue        (issue),
    .match        (match),
    .retire       (retire),
    .write_take   (write_take),
    .track_count  (track_count_reg),
    .track_pending(track_pending_reg),
    .reserved     (reserved_reg),
    .rdb_release  (rdb_release),
    .hazard_hold  (cand_valid_reg && cand_checked_reg && cand_hit_reg)
);

bind hx_lta_datapath hx_lta_datapath_checker #(
    .RMW_BEATS     (RMW_BEATS),
    .READOUT_BEATS (READOUT_BEATS),
    .WFIFO_DEPTH   (WFIFO_DEPTH),
    .FILL_W        (RMW_COUNT_W),
    .READOUT_FILL_W(READOUT_COUNT_W),
    .WCOUNT_W      (WFIFO_COUNT_W)
) u_datapath_checker (
    .clk           (clk),
    .rst           (rst),
    .rmw_write     (rmw_write),
    .rdb_read      (rdb_read),
    .rdb_filled    (rdb_filled_reg),
    .readout_write (readout_write),
    .readout_read  (readout_read),
    .readout_filled(readout_filled_reg),
    .wfifo_push    (l1_valid_reg),
    .wfifo_count   (wfifo_count),
    .select        (select),
    .start         (start)
);

bind hx_lta_pack hx_lta_pack_checker #(
    .CB_SLOTS(CB_SLOTS),
    .COUNT_W (COUNT_W)
) u_pack_checker (
    .clk          (clk),
    .rst          (rst),
    .s_drain_valid(s_drain_valid),
    .s_drain_ready(s_drain_ready),
    .s_drain_cell (s_drain_cell),
    .allocate     (allocate),
    .cb_free      (cb_free),
    .slot_count   (slot_count_reg),
    .room         (room_reg),
    .next_cell    (next_cell_reg),
    .burst_open   (burst_open_reg),
    .frame_skip   (frame_skip),
    .skip_count   (skip_count_reg),
    .skip_step    (skip_step),
    .skip_due     (skip_pending && (units_reg == skip_head_units)),
    .frame_step   (frame_step)
);

bind hx_lta_axi hx_lta_axi_checker #(
    .READOUT_BEATS(READOUT_BEATS),
    .CREDIT_W     (CREDIT_W)
) u_axi_checker (
    .clk     (clk),
    .rst     (rst),
    .reserved(readout_reserved_reg)
);

// The completion register reloads at every completed burst without waiting
// for its ready, so a reload while it is held would lose a completion
bind hx_lta_pack hx_handshake_checker #(
    .WIDTH($bits(m_cmp_burst) + $bits(m_cmp_slot) + $bits(m_cmp_sub) + $bits(m_cmp_group) + 4)
) u_cmp_checker (
    .clk(clk),
    .rst(rst),
    .valid(m_cmp_valid),
    .ready(m_cmp_ready),
    .data({
      m_cmp_burst,
      m_cmp_first,
      m_cmp_frame_set,
      m_cmp_frame_end,
      m_cmp_slot,
      m_cmp_region,
      m_cmp_sub,
      m_cmp_group
    })
);
