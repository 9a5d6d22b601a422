// ============================================================================
// hx_input_harness.v : hx_ingest and hx_ftbuf for the unit tests
// ============================================================================
`include "hx_defs.vh"

module hx_input_harness #(
    parameter NUM_ANT = `HX_BUILD_NUM_ANT
) (
    input  wire                                      clk,
    input  wire                                      rst,
    input  wire [                    `HX_AXIS_W-1:0] s_axis_tdata,
    input  wire [               `HX_AXIS_KEEP_W-1:0] s_axis_tkeep,
    input  wire                                      s_axis_tlast,
    input  wire                                      s_axis_tvalid,
    output wire                                      s_axis_tready,
    input  wire                                      run_start,
    input  wire                                      run_stop,
    input  wire                                      commit,
    input  wire [                     `HX_CFG_W-1:0] cfg_shadow,
    input  wire [                       NUM_ANT-1:0] ant_enable_shadow,
    input  wire [               `HX_SUB_MASKS_W-1:0] sub_blocks_shadow,
    input  wire [           `HX_SUB_INTERVALS_W-1:0] sub_intervals_shadow,
    input  wire [                   `HX_NUM_SUB-1:0] commit_subs,
    input  wire [                   `HX_NUM_SUB-1:0] sk_enable_shadow,
    input  wire [              `HX_SK_WINDOWS_W-1:0] sk_windows_shadow,
    input  wire [                   `HX_WALSH_W-1:0] walsh_shadow,
    input  wire [     `HX_WALSH_INDEX_W*NUM_ANT-1:0] walsh_index_shadow,
    input  wire [                    `HX_BEAM_W-1:0] beam_shadow,
    input  wire                                      commit_timed,
    input  wire [                       `HX_T_W-1:0] commit_time,
    input  wire [                              31:0] close_timeout,
    input  wire [                               7:0] ahead_limit,
    input  wire [                               6:0] quorum,
    output wire                                      running,
    output wire                                      commit_pending,
    output wire                                      commit_done,
    output wire [                     `HX_CFG_W-1:0] cfg_active,
    output wire [                       NUM_ANT-1:0] ant_enable_active,
    output wire [               `HX_SUB_MASKS_W-1:0] sub_blocks_active,
    output wire [           `HX_SUB_INTERVALS_W-1:0] sub_intervals_active,
    output wire [                       `HX_T_W-1:0] commit_tc,
    output wire [                   `HX_WALSH_W-1:0] walsh_active,
    output wire [     `HX_WALSH_INDEX_W*NUM_ANT-1:0] walsh_index_active,
    output wire                                      commit_ack,
    output wire                                      commit_late,
    output wire [                    `HX_BEAM_W-1:0] beam_active,
    output wire [                `HX_BEAM_BANKS-1:0] bank_frames,
    output wire [                   `HX_NUM_SUB-1:0] sk_enable_active,
    output wire [              `HX_SK_WINDOWS_W-1:0] sk_windows_active,
    output wire                                      sk_flag,
    output wire [                     `HX_ANT_W-1:0] sk_flag_ant,
    output wire                                      m_tok_valid,
    input  wire                                      m_tok_ready,
    output wire                                      m_tok_stop,
    output wire [                       `HX_T_W-1:0] m_tok_t,
    output wire [                   `HX_GROUP_W-1:0] m_tok_group,
    output wire [                    `HX_SLOT_W-1:0] m_tok_slot,
    output wire [                    `HX_SLOT_W-1:0] m_tok_slot2,
    output wire [                       NUM_ANT-1:0] m_tok_mask,
    output wire [                     `HX_CFG_W-1:0] m_tok_cfg,
    output wire [               `HX_SUB_MASKS_W-1:0] m_tok_blocks,
    output wire [           `HX_SUB_INTERVALS_W-1:0] m_tok_intervals,
    output wire [                   `HX_NUM_SUB-1:0] m_tok_epochs,
    output wire [                   `HX_WALSH_W-1:0] m_tok_walsh,
    output wire [                    `HX_BEAM_W-1:0] m_tok_beam,
    output wire [         `HX_EV_FRAME_INCOMPLETE:0] events,
    input  wire                                      acquire,
    input  wire [                    `HX_SLOT_W-1:0] acquire_slot,
    input  wire                                      acquire_pair,
    input  wire [                    `HX_SLOT_W-1:0] acquire_slot2,
    input  wire                                      rd_valid,
    input  wire [                    `HX_SLOT_W-1:0] rd_slot,
    input  wire [                     `HX_ANT_W-3:0] rd_quad,
    input  wire [                      `HX_CH_W-1:0] rd_ch,
    input  wire [                   `HX_CHUNK_W-1:0] rd_chunk,
    output wire [`HX_READ_ANTS*`HX_FTBUF_WORD_W-1:0] rd_data,
    output wire                                      rd_data_valid,
    input  wire                                      release_valid,
    input  wire [                    `HX_SLOT_W-1:0] release_slot,
    input  wire                                      release_pair,
    input  wire [                    `HX_SLOT_W-1:0] release_slot2,
    output wire [`HX_NUM_SLOTS*`HX_SLOT_STATE_W-1:0] slot_state,
    output wire                                      ready_valid,
    output wire [                    `HX_SLOT_W-1:0] ready_head,
    output wire                                      ready_pair,
    output wire [                    `HX_SLOT_W-1:0] ready_head2,
    output wire                                      access_error,
    output wire                                      index_wr_valid,
    output wire [                    `HX_SLOT_W-1:0] index_wr_slot,
    output wire [     `HX_WALSH_INDEX_W*NUM_ANT-1:0] index_wr_data,
    input  wire                                      index_rd_valid,
    input  wire [                    `HX_SLOT_W-1:0] index_rd_slot,
    output wire [     `HX_WALSH_INDEX_W*NUM_ANT-1:0] index_rd_data,
    output wire                                      decide_debug,
    output wire                                      verdict_debug,
    output wire [                     `HX_ANT_W-1:0] verdict_ant_debug,
    output wire [                    `HX_SLOT_W-1:0] verdict_slot_debug,
    output wire [                               1:0] close_debug,
    output wire [                  2*`HX_SLOT_W-1:0] close_slots_debug,
    output wire                                      fill_start_debug,
    output wire [                    `HX_SLOT_W-1:0] fill_start_slot_debug
);

  wire                     fill_start;
  wire [   `HX_SLOT_W-1:0] fill_start_slot;
  wire                     fill_start_pair;
  wire [   `HX_SLOT_W-1:0] fill_start_slot2;
  wire                     fill_done;
  wire [   `HX_SLOT_W-1:0] fill_done_slot;
  wire                     fill_done_pair;
  wire [   `HX_SLOT_W-1:0] fill_done_slot2;
  wire                     wr_valid;
  wire [   `HX_SLOT_W-1:0] wr_slot;
  wire [    `HX_ANT_W-1:0] wr_ant;
  wire [     `HX_CH_W-1:0] wr_ch;
  wire [  `HX_CHUNK_W-2:0] wr_pair;
  wire [   `HX_AXIS_W-1:0] wr_data;
  wire [`HX_NUM_SLOTS-1:0] slot_free;

  hx_ingest #(
      .NUM_ANT(NUM_ANT)
  ) u_ingest (
      .clk                 (clk),
      .rst                 (rst),
      .s_axis_tdata        (s_axis_tdata),
      .s_axis_tkeep        (s_axis_tkeep),
      .s_axis_tlast        (s_axis_tlast),
      .s_axis_tvalid       (s_axis_tvalid),
      .s_axis_tready       (s_axis_tready),
      .run_start           (run_start),
      .run_stop            (run_stop),
      .commit              (commit),
      .cfg_shadow          (cfg_shadow),
      .ant_enable_shadow   (ant_enable_shadow),
      .sub_blocks_shadow   (sub_blocks_shadow),
      .sub_intervals_shadow(sub_intervals_shadow),
      .commit_subs         (commit_subs),
      .sk_enable_shadow    (sk_enable_shadow),
      .sk_windows_shadow   (sk_windows_shadow),
      .walsh_shadow        (walsh_shadow),
      .walsh_index_shadow  (walsh_index_shadow),
      .beam_shadow         (beam_shadow),
      .commit_timed        (commit_timed),
      .commit_time         (commit_time),
      .close_timeout       (close_timeout),
      .ahead_limit         (ahead_limit),
      .quorum              (quorum),
      .running             (running),
      .commit_pending      (commit_pending),
      .commit_done         (commit_done),
      .cfg_active          (cfg_active),
      .ant_enable_active   (ant_enable_active),
      .sub_blocks_active   (sub_blocks_active),
      .sub_intervals_active(sub_intervals_active),
      .walsh_active        (walsh_active),
      .walsh_index_active  (walsh_index_active),
      .commit_ack          (commit_ack),
      .commit_late         (commit_late),
      .commit_tc           (commit_tc),
      .beam_active         (beam_active),
      .bank_frames         (bank_frames),
      .sk_enable_active    (sk_enable_active),
      .sk_windows_active   (sk_windows_active),
      .sk_flag             (sk_flag),
      .sk_flag_ant         (sk_flag_ant),
      .buf_fill_start      (fill_start),
      .buf_fill_start_slot (fill_start_slot),
      .buf_fill_start_pair (fill_start_pair),
      .buf_fill_start_slot2(fill_start_slot2),
      .buf_fill_done       (fill_done),
      .buf_fill_done_slot  (fill_done_slot),
      .buf_fill_done_pair  (fill_done_pair),
      .buf_fill_done_slot2 (fill_done_slot2),
      .buf_wr_valid        (wr_valid),
      .buf_wr_slot         (wr_slot),
      .buf_wr_ant          (wr_ant),
      .buf_wr_ch           (wr_ch),
      .buf_wr_pair         (wr_pair),
      .buf_wr_data         (wr_data),
      .buf_slot_free       (slot_free),
      .index_wr_valid      (index_wr_valid),
      .index_wr_slot       (index_wr_slot),
      .index_wr_data       (index_wr_data),
      .m_tok_valid         (m_tok_valid),
      .m_tok_ready         (m_tok_ready),
      .m_tok_stop          (m_tok_stop),
      .m_tok_t             (m_tok_t),
      .m_tok_group         (m_tok_group),
      .m_tok_slot          (m_tok_slot),
      .m_tok_slot2         (m_tok_slot2),
      .m_tok_mask          (m_tok_mask),
      .m_tok_cfg           (m_tok_cfg),
      .m_tok_blocks        (m_tok_blocks),
      .m_tok_intervals     (m_tok_intervals),
      .m_tok_epochs        (m_tok_epochs),
      .m_tok_walsh         (m_tok_walsh),
      .m_tok_beam          (m_tok_beam),
      .events              (events)
  );

  // The beam reader is idle in these tests
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                          1:0] beam_rd_grant;
  wire [         `HX_FTBUF_WORD_W-1:0] beam_rd_data;
  wire                                 beam_rd_data_valid;
  wire [`HX_WALSH_INDEX_W*NUM_ANT-1:0] beam_index_rd_data;
  wire [            `HX_NUM_SLOTS-1:0] slot_owed;
  /* verilator lint_on UNUSEDSIGNAL */

  hx_ftbuf #(
      .NUM_ANT(NUM_ANT)
  ) u_ftbuf (
      .clk                (clk),
      .rst                (rst),
      .fill_start         (fill_start),
      .fill_start_slot    (fill_start_slot),
      .fill_start_pair    (fill_start_pair),
      .fill_start_slot2   (fill_start_slot2),
      .fill_done          (fill_done),
      .fill_done_slot     (fill_done_slot),
      .fill_done_pair     (fill_done_pair),
      .fill_done_slot2    (fill_done_slot2),
      .wr_valid           (wr_valid),
      .wr_slot            (wr_slot),
      .wr_ant             (wr_ant),
      .wr_ch              (wr_ch),
      .wr_pair            (wr_pair),
      .wr_data            (wr_data),
      .slot_free          (slot_free),
      .acquire            (acquire),
      .acquire_slot       (acquire_slot),
      .acquire_pair       (acquire_pair),
      .acquire_slot2      (acquire_slot2),
      .acquire_beam       (1'b0),
      .rd_valid           (rd_valid),
      .rd_slot            (rd_slot),
      .rd_quad            (rd_quad),
      .rd_ch              (rd_ch),
      .rd_chunk           (rd_chunk),
      .rd_data            (rd_data),
      .rd_data_valid      (rd_data_valid),
      .release_valid      (release_valid),
      .release_slot       (release_slot),
      .release_pair       (release_pair),
      .release_slot2      (release_slot2),
      .index_wr_valid     (index_wr_valid),
      .index_wr_slot      (index_wr_slot),
      .index_wr_data      (index_wr_data),
      .index_rd_valid     (index_rd_valid),
      .index_rd_slot      (index_rd_slot),
      .index_rd_data      (index_rd_data),
      .beam_rd_req        (2'b00),
      .beam_rd_slot       ({`HX_SLOT_W{1'b0}}),
      .beam_rd_ch         ({`HX_CH_W{1'b0}}),
      .beam_rd_pair       ({(`HX_CHUNK_W - 1) {1'b0}}),
      .beam_rd_ant0       ({`HX_ANT_W{1'b0}}),
      .beam_rd_ant1       ({`HX_ANT_W{1'b0}}),
      .beam_rd_prefer     (1'b0),
      .beam_rd_grant      (beam_rd_grant),
      .beam_rd_data       (beam_rd_data),
      .beam_rd_data_valid (beam_rd_data_valid),
      .beam_index_rd_valid(1'b0),
      .beam_index_rd_slot ({`HX_SLOT_W{1'b0}}),
      .beam_index_rd_data (beam_index_rd_data),
      .beam_done_valid    (1'b0),
      .beam_done_slot     ({`HX_SLOT_W{1'b0}}),
      .beam_done_pair     (1'b0),
      .beam_done_slot2    ({`HX_SLOT_W{1'b0}}),
      .slot_owed          (slot_owed),
      .slot_state         (slot_state),
      .ready_valid        (ready_valid),
      .ready_head         (ready_head),
      .ready_pair         (ready_pair),
      .ready_head2        (ready_head2),
      .access_error       (access_error)
  );

  // Slot requests that the index writes follow
  assign fill_start_debug = fill_start;
  assign fill_start_slot_debug = fill_start_slot;

  // Frame decision cycle, for tests that place a commit on it
  assign decide_debug = u_ingest.decide;

  // SK verdicts and window closes, for tests that place a verdict on a close
  wire [1:0] forced_entry = u_ingest.u_window.oldest_reg ? 2'b10 : 2'b01;

  assign verdict_debug = u_ingest.verdict_valid;
  assign verdict_ant_debug = u_ingest.verdict_ant_reg;
  assign verdict_slot_debug = u_ingest.verdict_slot_reg;
  assign close_debug = u_ingest.u_window.close_complete_now | u_ingest.u_window.close_timeout_now |
      u_ingest.u_window.close_stop_now |
      ({2{u_ingest.u_window.force_retire}} & forced_entry & ~u_ingest.u_window.closed_now);
  assign close_slots_debug = {
    u_ingest.u_window.entry_slot_reg[1], u_ingest.u_window.entry_slot_reg[0]
  };

endmodule
