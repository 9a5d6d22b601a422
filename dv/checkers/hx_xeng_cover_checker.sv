// ============================================================================
// hx_xeng_cover_checker.sv : cover points of the top-level test plan
// ============================================================================
`ifndef HX_XENG_COVER_CHECKER_SV
`define HX_XENG_COVER_CHECKER_SV

`include "hx_defs.vh"

module hx_xeng_cover_checker #(
    parameter NUM_ANT  = 64,
    parameter NUM_ENG  = 4,
    parameter SELECT_W = 3
) (
    input logic                                      clk,
    input logic                                      rst,
    input logic [                `HX_NUM_EVENTS-1:0] events,
    input logic                                      s_axis_tvalid,
    input logic                                      s_axis_tready,
    input logic                                      s_axis_tlast,
    input logic                                      m_axi_awvalid,
    input logic                                      m_axi_awready,
    input logic                                      m_axi_wvalid,
    input logic                                      m_axi_wready,
    input logic                                      m_axi_bvalid,
    input logic [                               1:0] m_axi_bresp,
    input logic                                      m_axi_bready,
    input logic                                      m_axi_arvalid,
    input logic                                      m_axi_arready,
    input logic [                  `HX_AXI_ID_W-1:0] m_axi_arid,
    input logic [                  `HX_AXI_ID_W-1:0] m_axi_rid,
    input logic [                               1:0] m_axi_rresp,
    input logic                                      m_axi_rvalid,
    input logic                                      m_axi_rready,
    input logic                                      lta_idle,
    input logic [                               1:0] close_complete,
    input logic [                               1:0] close_timeout,
    input logic [                               1:0] close_stop,
    input logic                                      close_forced,
    input logic                                      commit_done,
    input logic                                      commit_refused,
    input logic                                      counted_commit_refused,
    input logic                                      commit_pending,
    input logic                                      start_refused,
    input logic [                               9:0] rules_broken,
    input logic                                      commit_busy,
    input logic                                      timed_commit,
    input logic                                      ingest_accept,
    input logic                                      ingest_refuse,
    input logic                                      acquire,
    input logic                                      acquire_pair,
    input logic                                      frm_valid,
    input logic                                      frm_ready,
    input logic [                   `HX_NUM_SUB-1:0] frm_halves,
    input logic [               `HX_SUB_MASKS_W-1:0] frm_blocks,
    input logic [                     `HX_CFG_W-1:0] frm_cfg,
    input logic                                      sat_event,
    input logic                                      sat_region,
    input logic [                     `HX_SUB_W-1:0] sat_sub,
    input logic [             2*`HX_NUM_RECORDS-1:0] record_state,
    input logic [               `HX_NUM_RECORDS-1:0] record_opens,
    input logic [`HX_NUM_RECORDS*`HX_MAX_BLOCKS-1:0] record_blocks,
    input logic [               `HX_NUM_RECORDS-1:0] record_modes,
    input logic [                   `HX_NUM_SUB-1:0] dump_opening,
    input logic [                   `HX_NUM_SUB-1:0] dump_had,
    input logic [                   `HX_NUM_SUB-1:0] dump_had_half,
    input logic                                      dump_deciding,
    input logic                                      dump_go,
    input logic [               `HX_SUB_MASKS_W-1:0] token_blocks,
    input logic                                      token_mode,
    input logic                                      record_valid,
    input logic                                      record_ready,
    input logic                                      record_region,
    input logic [                       `HX_T_W-1:0] record_index,
    input logic [                     `HX_CFG_W-1:0] record_cfg,
    input logic                                      info_valid,
    input logic                                      info_ready,
    input logic [             `HX_FRAME_COUNT_W-1:0] info_frames,
    input logic                                      info_saturated,
    input logic                                      chunk_valid,
    input logic                                      chunk_ready,
    input logic                                      chunk_first,
    input logic                                      chunk_mode,
    input logic                                      round_skip,
    input logic [                       NUM_ENG-1:0] frame_skip,
    input logic [                       NUM_ENG-1:0] chunk_active,
    input logic [              NUM_ENG*SELECT_W-1:0] chunk_row_select,
    input logic [              NUM_ENG*SELECT_W-1:0] chunk_col_select,
    input logic [            NUM_ENG*`HX_UTAG_W-1:0] chunk_tag,
    input logic [                       NUM_ENG-1:0] drain_valid,
    input logic [                       NUM_ENG-1:0] drain_ready,
    input logic [             NUM_ENG*`HX_LTA_W-1:0] drain_re,
    input logic [             NUM_ENG*`HX_LTA_W-1:0] drain_im,
    input logic [        NUM_ENG*`HX_CELL_IDX_W-1:0] drain_cell,
    input logic [            NUM_ENG*`HX_UTAG_W-1:0] drain_tag,
    input logic                                      tok_valid,
    input logic                                      tok_ready,
    input logic                                      tok_stop,
    input logic [                    `HX_BEAM_W-1:0] tok_beam,
    input logic                                      beam_frm_valid,
    input logic                                      beam_frm_width,
    input logic [                    `HX_BEAM_W-1:0] beam_frm_beam,
    input logic                                      counted_window_refused,
    input logic [                               1:0] beam_rd_req,
    input logic [                               1:0] beam_rd_grant,
    input logic                                      rd_valid
);

  localparam TILE_W = 6;
  localparam HALF_CELL_W = `HX_CELL_IDX_W / 2;
  localparam HELD_CYCLES = 256;
  localparam RESPONSE_WAIT_CYCLES = 1024;
  localparam LONG_INTERVAL = 8;

  // State is random until the first reset, so every point waits for one
  logic reset_seen;
  wire  inactive = rst || !reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  // ==========================================================================
  // Configuration fields
  // ==========================================================================
  function automatic logic cfg_mode(input logic [`HX_CFG_W-1:0] cfg);
    return cfg[`HX_CFG_MODE_LSB];
  endfunction

  function automatic logic cfg_width(input logic [`HX_CFG_W-1:0] cfg);
    return cfg[`HX_CFG_WIDTH_LSB];
  endfunction

  function automatic logic [3:0] cfg_interval(input logic [`HX_CFG_W-1:0] cfg);
    return cfg[`HX_CFG_INTERVAL_LSB+:4];
  endfunction

  function automatic logic [8:0] cfg_groups(input logic [`HX_CFG_W-1:0] cfg);
    return cfg[`HX_CFG_GROUPS_LSB+:9];
  endfunction

  // ==========================================================================
  // Packet outcomes and event counters
  // ==========================================================================
  c_event_pkt_accepted :
  cover property (@(posedge clk) disable iff (inactive) events[`HX_EV_PKT_ACCEPTED]);
  c_event_bad_magic :
  cover property (@(posedge clk) disable iff (inactive) events[`HX_EV_BAD_MAGIC]);
  c_event_bad_version :
  cover property (@(posedge clk) disable iff (inactive) events[`HX_EV_BAD_VERSION]);
  c_event_bad_width :
  cover property (@(posedge clk) disable iff (inactive) events[`HX_EV_BAD_WIDTH]);
  c_event_bad_antenna :
  cover property (@(posedge clk) disable iff (inactive) events[`HX_EV_BAD_ANTENNA]);
  c_event_bad_group :
  cover property (@(posedge clk) disable iff (inactive) events[`HX_EV_BAD_GROUP]);
  c_event_bad_length :
  cover property (@(posedge clk) disable iff (inactive) events[`HX_EV_BAD_LENGTH]);
  c_event_bad_keep :
  cover property (@(posedge clk) disable iff (inactive) events[`HX_EV_BAD_KEEP]);
  c_event_truncated :
  cover property (@(posedge clk) disable iff (inactive) events[`HX_EV_TRUNCATED]);
  c_event_overlong :
  cover property (@(posedge clk) disable iff (inactive) events[`HX_EV_OVERLONG]);
  c_event_late :
  cover property (@(posedge clk) disable iff (inactive) events[`HX_EV_LATE]);
  c_event_duplicate :
  cover property (@(posedge clk) disable iff (inactive) events[`HX_EV_DUPLICATE]);
  c_event_unanchored :
  cover property (@(posedge clk) disable iff (inactive) events[`HX_EV_UNANCHORED]);
  c_event_dropped_pkt :
  cover property (@(posedge clk) disable iff (inactive) events[`HX_EV_DROPPED_PKT]);
  c_event_stopped_pkt :
  cover property (@(posedge clk) disable iff (inactive) events[`HX_EV_STOPPED_PKT]);
  c_event_frame_accepted :
  cover property (@(posedge clk) disable iff (inactive) events[`HX_EV_FRAME_ACCEPTED]);
  c_event_frame_dropped :
  cover property (@(posedge clk) disable iff (inactive) events[`HX_EV_FRAME_DROPPED]);
  c_event_frame_timeout :
  cover property (@(posedge clk) disable iff (inactive) events[`HX_EV_FRAME_TIMEOUT]);
  c_event_frame_incomplete :
  cover property (@(posedge clk) disable iff (inactive) events[`HX_EV_FRAME_INCOMPLETE]);
  c_event_saturation :
  cover property (@(posedge clk) disable iff (inactive) events[`HX_EV_SATURATION]);
  c_event_integration_sent :
  cover property (@(posedge clk) disable iff (inactive) events[`HX_EV_INTEGRATION_SENT]);
  c_event_token_held :
  cover property (@(posedge clk) disable iff (inactive) events[`HX_EV_TOKEN_HELD]);
  c_event_ext_discarded :
  cover property (@(posedge clk) disable iff (inactive) events[`HX_EV_EXT_DISCARDED]);
  c_event_sk_flagged :
  cover property (@(posedge clk) disable iff (inactive) events[`HX_EV_SK_FLAGGED]);

  // A memory error event counts only after an error response of its kind
  // at the port, so that a stray event bit cannot hit it
  logic write_error_seen;
  logic rmw_error_seen;
  logic read_error_seen;
  wire  read_error = m_axi_rvalid && m_axi_rready && m_axi_rresp[1];

  always @(posedge clk) begin
    if (rst) begin
      write_error_seen <= 1'b0;
      rmw_error_seen   <= 1'b0;
      read_error_seen  <= 1'b0;
    end else begin
      if (m_axi_bvalid && m_axi_bready && m_axi_bresp[1]) write_error_seen <= 1'b1;
      if (read_error && m_axi_rid == 0) rmw_error_seen <= 1'b1;
      if (read_error && m_axi_rid != 0) read_error_seen <= 1'b1;
    end
  end

  c_event_mem_write_error :
  cover property (@(posedge clk) disable iff (inactive) write_error_seen && events[`HX_EV_MEM_WRITE_ERROR]);
  c_event_mem_rmw_error :
  cover property (@(posedge clk) disable iff (inactive) rmw_error_seen && events[`HX_EV_MEM_RMW_ERROR]);
  c_event_mem_read_error :
  cover property (@(posedge clk) disable iff (inactive) read_error_seen && events[`HX_EV_MEM_READ_ERROR]);

  // ==========================================================================
  // Frame closes
  // ==========================================================================
  // A timeout close is taken only while an antenna is still missing
  c_close_complete :
  cover property (@(posedge clk) disable iff (inactive) |close_complete);
  c_close_timeout_missing_antenna :
  cover property (@(posedge clk) disable iff (inactive) |close_timeout);
  c_close_forced_by_third_frame :
  cover property (@(posedge clk) disable iff (inactive) close_forced);
  c_close_stop :
  cover property (@(posedge clk) disable iff (inactive) |close_stop);

  logic timeout_seen;

  always @(posedge clk) begin
    if (rst) timeout_seen <= 1'b0;
    else if (|close_timeout) timeout_seen <= 1'b1;
  end

  c_late_after_timeout :
  cover property (@(posedge clk) disable iff (inactive) timeout_seen && events[`HX_EV_LATE]);

  // ==========================================================================
  // Integrations in readout
  // ==========================================================================
  logic                 region_seen;
  logic [  `HX_T_W-1:0] previous_index;
  logic [`HX_CFG_W-1:0] previous_cfg;
  logic                 commit_seen;
  wire                  region_enter = record_valid && record_ready;

  always @(posedge clk) begin
    if (rst) begin
      region_seen <= 1'b0;
      commit_seen <= 1'b0;
    end else begin
      if (commit_done) commit_seen <= 1'b1;
      if (region_enter) begin
        region_seen    <= 1'b1;
        previous_index <= record_index;
        previous_cfg   <= record_cfg;
      end
    end
  end

  c_interval_0 :
  cover property (@(posedge clk) disable iff (inactive) region_enter && cfg_interval(
      record_cfg
  ) == 4'd0);
  c_interval_1 :
  cover property (@(posedge clk) disable iff (inactive) region_enter && cfg_interval(
      record_cfg
  ) == 4'd1);
  c_interval_2 :
  cover property (@(posedge clk) disable iff (inactive) region_enter && cfg_interval(
      record_cfg
  ) == 4'd2);
  c_groups_1 :
  cover property (@(posedge clk) disable iff (inactive) region_enter && cfg_groups(
      record_cfg
  ) == 9'd1);
  c_groups_2 :
  cover property (@(posedge clk) disable iff (inactive) region_enter && cfg_groups(
      record_cfg
  ) == 9'd2);
  c_groups_3 :
  cover property (@(posedge clk) disable iff (inactive) region_enter && cfg_groups(
      record_cfg
  ) == 9'd3);
  c_region_0 :
  cover property (@(posedge clk) disable iff (inactive) region_enter && record_region == 1'b0);
  c_region_1 :
  cover property (@(posedge clk) disable iff (inactive) region_enter && record_region == 1'b1);
  c_index_wrap :
  cover property (@(posedge clk) disable iff (inactive) region_enter && region_seen && record_index < previous_index);

  // Consecutive integrations differ, with a commit applied since reset
  c_mode_change_at_boundary :
  cover property (@(posedge clk) disable iff (inactive)
      region_enter && region_seen && commit_seen && cfg_mode(
      record_cfg
  ) != cfg_mode(
      previous_cfg
  ));
  c_interval_change_at_boundary :
  cover property (@(posedge clk) disable iff (inactive)
      region_enter && region_seen && commit_seen && cfg_interval(
      record_cfg
  ) != cfg_interval(
      previous_cfg
  ));
  c_commit_refused_while_pending :
  cover property (@(posedge clk) disable iff (inactive) commit_refused && commit_pending);

  wire info_take = info_valid && info_ready;
  wire [`HX_FRAME_COUNT_W-1:0] full_frames = `HX_FRAME_COUNT_W'(1) << cfg_interval(record_cfg);

  c_integration_full :
  cover property (@(posedge clk) disable iff (inactive) info_take && info_frames == full_frames);
  c_integration_partial :
  cover property (@(posedge clk) disable iff (inactive)
      info_take && info_frames != 0 && info_frames < full_frames);
  c_group_without_frames :
  cover property (@(posedge clk) disable iff (inactive) info_take && info_frames == 0);
  c_group_saturated :
  cover property (@(posedge clk) disable iff (inactive) info_take && info_saturated);

  // ==========================================================================
  // Saturation of a long 8-bit integration
  // ==========================================================================
  logic [`HX_CFG_W-1:0] open_cfg[0:1];

  always @(posedge clk) begin
    if (frm_valid && frm_ready) open_cfg[frm_halves[0]] <= frm_cfg;
  end

  c_saturation_8bit_long :
  cover property (@(posedge clk) disable iff (inactive) sat_event && sat_sub == 0 && cfg_width(
      open_cfg[sat_region]
  ) == `HX_WIDTH_8BIT && cfg_interval(
      open_cfg[sat_region]
  ) >= LONG_INTERVAL);

  c_frame_in_two_slots :
  cover property (@(posedge clk) disable iff (inactive) acquire && acquire_pair);

  // ==========================================================================
  // Memory held while frames arrive
  // ==========================================================================
  // The memory counts as held when hx_lta has work and no AXI channel moves
  logic [15:0] quiet_cycles;
  logic frames_while_held;
  wire memory_moves = (m_axi_awvalid && m_axi_awready) || (m_axi_wvalid && m_axi_wready) ||
      (m_axi_bvalid && m_axi_bready) || (m_axi_arvalid && m_axi_arready) ||
      (m_axi_rvalid && m_axi_rready);
  wire memory_held = quiet_cycles >= HELD_CYCLES;

  always @(posedge clk) begin
    if (rst) begin
      quiet_cycles      <= '0;
      frames_while_held <= 1'b0;
    end else begin
      if (memory_moves || lta_idle) quiet_cycles <= '0;
      else if (quiet_cycles != '1) quiet_cycles <= quiet_cycles + 1'b1;
      if (lta_idle) frames_while_held <= 1'b0;
      else if (memory_held && events[`HX_EV_FRAME_ACCEPTED]) frames_while_held <= 1'b1;
    end
  end

  c_memory_held_frames_arrive :
  cover property (@(posedge clk) disable iff (inactive) memory_held && events[`HX_EV_FRAME_ACCEPTED]);
  c_memory_held_frame_dropped :
  cover property (@(posedge clk) disable iff (inactive) frames_while_held && events[`HX_EV_FRAME_DROPPED]);

  // ==========================================================================
  // Write responses held past an RMW read
  // ==========================================================================
  logic [15:0] writes_open;
  logic [15:0] response_wait;
  wire write_issue = m_axi_awvalid && m_axi_awready;
  wire write_answer = m_axi_bvalid && m_axi_bready;

  always @(posedge clk) begin
    if (rst) begin
      writes_open   <= '0;
      response_wait <= '0;
    end else begin
      writes_open <= writes_open + write_issue - write_answer;
      if (write_answer || writes_open == 0) response_wait <= '0;
      else if (response_wait != '1) response_wait <= response_wait + 1'b1;
    end
  end

  c_write_responses_held :
  cover property (@(posedge clk) disable iff (inactive)
      m_axi_arvalid && m_axi_arready && m_axi_arid == 0 && response_wait >= RESPONSE_WAIT_CYCLES);

  // ==========================================================================
  // Resets in traffic and in readout
  // ==========================================================================
  logic in_packet;
  logic readout_any;

  always_comb begin
    readout_any = 1'b0;
    for (int r = 0; r < `HX_NUM_RECORDS; r++) begin
      if (record_state[2*r+:2] == `HX_REGION_READOUT) readout_any = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) in_packet <= 1'b0;
    else if (s_axis_tvalid && s_axis_tready) in_packet <= !s_axis_tlast;
  end

  c_reset_in_packet :
  cover property (@(posedge clk) reset_seen && !rst && in_packet && !lta_idle ##1 rst);
  c_reset_in_readout :
  cover property (@(posedge clk) reset_seen && !rst && readout_any ##1 rst);

  // ==========================================================================
  // Diagonal tiles and real autocorrelations
  // ==========================================================================
  logic [(1<<TILE_W)-1:0] diagonal_tile;
  logic [    NUM_ENG-1:0] chunk_diagonal;
  logic [    NUM_ENG-1:0] drain_real_auto;

  always_comb begin
    for (int e = 0; e < NUM_ENG; e++) begin
      logic [TILE_W-1:0] drain_tile;
      logic [`HX_CELL_IDX_W-1:0] drain_index;
      chunk_diagonal[e] = chunk_active[e] &&
          chunk_row_select[e*SELECT_W+:SELECT_W] == chunk_col_select[e*SELECT_W+:SELECT_W];
      drain_tile = drain_tag[e*`HX_UTAG_W+`HX_UTAG_TILE_LSB+:TILE_W];
      drain_index = drain_cell[e*`HX_CELL_IDX_W+:`HX_CELL_IDX_W];
      drain_real_auto[e] = drain_valid[e] && drain_ready[e] && diagonal_tile[drain_tile] &&
          drain_index[HALF_CELL_W+:HALF_CELL_W] == drain_index[0+:HALF_CELL_W] &&
          drain_im[e*`HX_LTA_W+:`HX_LTA_W] == 0 && drain_re[e*`HX_LTA_W+:`HX_LTA_W] != 0;
    end
  end

  always @(posedge clk) begin
    if (chunk_valid && chunk_ready) begin
      for (int e = 0; e < NUM_ENG; e++) begin
        if (chunk_active[e]) begin
          diagonal_tile[chunk_tag[e*`HX_UTAG_W+`HX_UTAG_TILE_LSB+:TILE_W]] <= chunk_diagonal[e];
        end
      end
    end
  end

  c_diagonal_tile :
  cover property (@(posedge clk) disable iff (inactive) chunk_valid && chunk_ready && |chunk_diagonal);
  c_real_autocorrelation :
  cover property (@(posedge clk) disable iff (inactive) |drain_real_auto);

  // ==========================================================================
  // Event 26 and refusals by rule
  // ==========================================================================
  // hx_csr adds its own refusals to event 26 after the event inputs
  c_event_commit_refused :
  cover property (@(posedge clk) disable iff (inactive) counted_commit_refused);

  // Each rule point wants that rule alone, with no commit pending or awaiting
  // the ack of hx_ingest
  c_commit_refused_rule_1 :
  cover property (@(posedge clk) disable iff (inactive)
      commit_refused && !commit_busy && rules_broken == 10'd1);
  c_commit_refused_rule_2 :
  cover property (@(posedge clk) disable iff (inactive)
      commit_refused && !commit_busy && rules_broken == 10'd2);
  c_commit_refused_rule_3 :
  cover property (@(posedge clk) disable iff (inactive)
      commit_refused && !commit_busy && rules_broken == 10'd4);
  c_commit_refused_rule_4 :
  cover property (@(posedge clk) disable iff (inactive)
      commit_refused && !commit_busy && rules_broken == 10'd8);
  c_commit_refused_rule_5 :
  cover property (@(posedge clk) disable iff (inactive)
      commit_refused && !commit_busy && rules_broken == 10'd16);
  c_commit_refused_rule_6 :
  cover property (@(posedge clk) disable iff (inactive)
      commit_refused && !commit_busy && rules_broken == 10'd32);
  c_commit_refused_rule_7 :
  cover property (@(posedge clk) disable iff (inactive)
      commit_refused && !commit_busy && rules_broken == 10'd64);
  c_commit_refused_rule_8 :
  cover property (@(posedge clk) disable iff (inactive)
      commit_refused && !commit_busy && rules_broken == 10'd128);
  c_commit_refused_rule_9 :
  cover property (@(posedge clk) disable iff (inactive)
      commit_refused && !commit_busy && rules_broken == 10'd256);
  c_commit_refused_rule_10 :
  cover property (@(posedge clk) disable iff (inactive)
      commit_refused && !commit_busy && rules_broken == 10'd512);
  c_start_refused_masks :
  cover property (@(posedge clk) disable iff (inactive) start_refused && |rules_broken[3:0]);
  c_start_refused_walsh_step :
  cover property (@(posedge clk) disable iff (inactive) start_refused && rules_broken[6]);

  // Timed commits, decided by hx_ingest
  c_timed_commit_accepted :
  cover property (@(posedge clk) disable iff (inactive) ingest_accept && timed_commit);
  c_commit_refused_rule_11 :
  cover property (@(posedge clk) disable iff (inactive) ingest_refuse);

  // ==========================================================================
  // Record state changes
  // ==========================================================================
  // Counted over all eight records. A cycle in or just after reset is left
  // out, so that the return to FREE at a reset is not taken for a readout.
  logic [2*`HX_NUM_RECORDS-1:0] state_last;
  logic                         state_last_valid;
  logic [                  3:0] steps;

  always @(posedge clk) begin
    state_last       <= record_state;
    state_last_valid <= !inactive;
  end

  always_comb begin
    steps = 4'b0000;
    for (int r = 0; r < `HX_NUM_RECORDS; r++) begin
      logic [1:0] state_from;
      logic [1:0] state_to;
      state_from = state_last[2*r+:2];
      state_to   = record_state[2*r+:2];
      if (state_from == `HX_REGION_FREE && state_to == `HX_REGION_ACCUM) steps[0] = 1'b1;
      if (state_from == `HX_REGION_ACCUM && state_to == `HX_REGION_CLOSING) steps[1] = 1'b1;
      if (state_from == `HX_REGION_CLOSING && state_to == `HX_REGION_READOUT) steps[2] = 1'b1;
      if (state_from == `HX_REGION_READOUT && state_to == `HX_REGION_FREE) steps[3] = 1'b1;
    end
  end

  c_record_free_to_accum :
  cover property (@(posedge clk) disable iff (inactive) state_last_valid && steps[0]);
  c_record_accum_to_closing :
  cover property (@(posedge clk) disable iff (inactive) state_last_valid && steps[1]);
  c_record_closing_to_readout :
  cover property (@(posedge clk) disable iff (inactive) state_last_valid && steps[2]);
  c_record_readout_to_free :
  cover property (@(posedge clk) disable iff (inactive) state_last_valid && steps[3]);

  // ==========================================================================
  // Halves of new records and held tokens
  // ==========================================================================
  logic [1:0] new_half;

  always_comb begin
    new_half = 2'b00;
    for (int s = 0; s < `HX_NUM_SUB; s++) begin
      if (!dump_had[s] && record_opens[2*s]) new_half[0] = 1'b1;
      if (!dump_had[s] && record_opens[2*s+1]) new_half[1] = 1'b1;
    end
  end

  c_new_subarray_half_0 :
  cover property (@(posedge clk) disable iff (inactive) new_half[0]);
  c_new_subarray_half_1 :
  cover property (@(posedge clk) disable iff (inactive) new_half[1]);

  // Why each opening waits, from the open rule of a record, worked out in
  // the evaluate cycle and looked at in the decide cycle that follows it
  localparam BLOCKS = `HX_MAX_BLOCKS;

  logic [2:0] wait_reason;
  logic       wait_new;
  logic [2:0] wait_reason_last;
  logic       wait_new_last;

  always_comb begin
    wait_reason = 3'b000;
    wait_new    = 1'b0;
    for (int s = 0; s < `HX_NUM_SUB; s++) begin
      logic [1:0] busy;
      logic [1:0] meet;
      logic [1:0] other_mode;
      logic [1:0] blocked;
      logic [1:0] target;
      logic       waits;
      for (int h = 0; h < 2; h++) begin
        busy[h] = record_state[2*(2*s+h)+:2] != `HX_REGION_FREE;
        meet[h] = 1'b0;
        other_mode[h] = 1'b0;
        for (int u = 0; u < `HX_NUM_SUB; u++) begin
          if (u != s && record_state[2*(2*u+h)+:2] != `HX_REGION_FREE) begin
            if ((record_blocks[(2*u+h)*BLOCKS+:BLOCKS] & token_blocks[s*BLOCKS+:BLOCKS]) != 0)
              meet[h] = 1'b1;
            if (record_modes[2*u+h] != token_mode) other_mode[h] = 1'b1;
          end
        end
        blocked[h] = busy[h] || meet[h] || other_mode[h];
      end
      target = dump_had[s] ? (dump_had_half[s] ? 2'b01 : 2'b10) : 2'b11;
      waits  = dump_opening[s] && ((blocked & target) == target);
      if (waits) begin
        if (|(busy & target)) wait_reason[0] = 1'b1;
        if (|(meet & target)) wait_reason[1] = 1'b1;
        if (|(other_mode & target)) wait_reason[2] = 1'b1;
        if (!dump_had[s]) wait_new = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    wait_reason_last <= wait_reason;
    wait_new_last    <= wait_new;
  end

  wire token_holds = dump_deciding && !dump_go;

  c_token_held_record_not_free :
  cover property (@(posedge clk) disable iff (inactive) token_holds && wait_reason_last[0]);
  c_token_held_blocks_meet :
  cover property (@(posedge clk) disable iff (inactive) token_holds && wait_reason_last[1]);
  c_token_held_other_mode :
  cover property (@(posedge clk) disable iff (inactive) token_holds && wait_reason_last[2]);
  c_token_held_new_subarray :
  cover property (@(posedge clk) disable iff (inactive) token_holds && wait_new_last);

  // ==========================================================================
  // Skipped tiles
  // ==========================================================================
  localparam NUM_BLOCKS = NUM_ANT / `HX_ANT_PER_BLOCK;
  localparam HALF_BLOCKS = NUM_BLOCKS / 2;
  localparam TILES_FULL = NUM_BLOCKS * (NUM_BLOCKS + 1) / 2;
  localparam TILES_PARALLEL = HALF_BLOCKS * (HALF_BLOCKS + 1);
  localparam [BLOCKS-1:0] BUILD_BLOCKS = (1 << NUM_BLOCKS) - 1;

  // Table entry k = round * NUM_ENG + engine, and tiles of the table only
  logic [NUM_ENG-1:0] idle_on_tile;
  logic [NUM_ENG-1:0] last_before_skip;

  always_comb begin
    int   tiles;
    int   round;
    logic found;
    tiles = (chunk_mode == `HX_MODE_PARALLEL) ? TILES_PARALLEL : TILES_FULL;
    round = 0;
    found = 1'b0;
    for (int e = 0; e < NUM_ENG; e++) begin
      if (chunk_active[e] && !found) begin
        round = int'(chunk_tag[e*`HX_UTAG_W+`HX_UTAG_TILE_LSB+:TILE_W]) / NUM_ENG;
        found = 1'b1;
      end
    end
    for (int e = 0; e < NUM_ENG; e++) begin
      idle_on_tile[e] = found && !chunk_active[e] && (round * NUM_ENG + e < tiles);
      last_before_skip[e] = chunk_active[e] && chunk_tag[e*`HX_UTAG_W+`HX_UTAG_FRAME_LAST_LSB] &&
          (int'(chunk_tag[e*`HX_UTAG_W+`HX_UTAG_TILE_LSB+:TILE_W]) + NUM_ENG < tiles);
    end
  end

  wire unit_issue = chunk_valid && chunk_ready && chunk_first;

  c_skip_engine_idle_in_round :
  cover property (@(posedge clk) disable iff (inactive) unit_issue && |idle_on_tile);
  c_skip_round_left_out :
  cover property (@(posedge clk) disable iff (inactive) round_skip);
  c_skip_last_units_of_frame :
  cover property (@(posedge clk) disable iff (inactive) unit_issue && |last_before_skip);
  c_skip_engine_whole_frame :
  cover property (@(posedge clk) disable iff (inactive) |frame_skip);

  // Tiles of two subarrays and tiles with a block of no subarray, per frame
  logic [2:0] masks_filled;
  logic [BLOCKS-1:0] owned;

  always_comb begin
    masks_filled = 3'd0;
    owned = '0;
    for (int s = 0; s < `HX_NUM_SUB; s++) begin
      if (|frm_blocks[s*BLOCKS+:BLOCKS]) masks_filled = masks_filled + 3'd1;
      owned = owned | frm_blocks[s*BLOCKS+:BLOCKS];
    end
  end

  wire frame_issue = frm_valid && frm_ready;

  c_skip_tiles_between_subarrays :
  cover property (@(posedge clk) disable iff (inactive) frame_issue && masks_filled >= 2);
  c_skip_tiles_of_no_subarray :
  cover property (@(posedge clk) disable iff (inactive) frame_issue && owned != BUILD_BLOCKS);

  // ==========================================================================
  // Tied-array beams
  // ==========================================================================
  wire [2:0] handoff_beams = 3'($countones(beam_frm_beam[`HX_BEAM_ENABLE_LSB+:`HX_NUM_BEAMS]));

  c_beam_handoff_1_beam :
  cover property (@(posedge clk) disable iff (inactive) beam_frm_valid && handoff_beams == 3'd1);
  c_beam_handoff_2_beams :
  cover property (@(posedge clk) disable iff (inactive) beam_frm_valid && handoff_beams == 3'd2);
  c_beam_handoff_3_beams :
  cover property (@(posedge clk) disable iff (inactive) beam_frm_valid && handoff_beams == 3'd3);
  c_beam_handoff_4_beams :
  cover property (@(posedge clk) disable iff (inactive) beam_frm_valid && handoff_beams == 3'd4);
  c_beam_handoff_4bit :
  cover property (@(posedge clk) disable iff (inactive)
      beam_frm_valid && beam_frm_width == `HX_WIDTH_4BIT);
  c_beam_handoff_8bit :
  cover property (@(posedge clk) disable iff (inactive)
      beam_frm_valid && beam_frm_width == `HX_WIDTH_8BIT);
  c_beam_dropped :
  cover property (@(posedge clk) disable iff (inactive) events[`HX_EV_BEAM_DROPPED]);

  // hx_csr adds refused window writes to event 31 after the event inputs
  c_beam_window_refused :
  cover property (@(posedge clk) disable iff (inactive) counted_window_refused);

  // A bank swap shows as a token whose bank differs from the previous token's
  logic token_seen;
  logic token_bank;
  wire  token_take = tok_valid && tok_ready && !tok_stop;

  always @(posedge clk) begin
    if (rst) begin
      token_seen <= 1'b0;
    end else if (token_take) begin
      token_seen <= 1'b1;
      token_bank <= tok_beam[`HX_BEAM_BANK_LSB];
    end
  end

  c_beam_bank_swap :
  cover property (@(posedge clk) disable iff (inactive)
      token_take && token_seen && tok_beam[`HX_BEAM_BANK_LSB] != token_bank);

  // A request is refused only when it meets a compute read of its macro
  c_beam_grant_refused_conflict :
  cover property (@(posedge clk) disable iff (inactive)
      rd_valid && beam_rd_req != 2'b00 && beam_rd_grant == 2'b00);

endmodule

`endif
