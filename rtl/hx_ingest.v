// ============================================================================
// hx_ingest.v : input packet checks, payload writes and frame tokens
// ============================================================================
`include "hx_defs.vh"

module hx_ingest #(
    parameter NUM_ANT = `HX_BUILD_NUM_ANT,
    parameter INDEX_W = `HX_WALSH_INDEX_W * NUM_ANT
) (
    input  wire                             clk,
    input  wire                             rst,
    input  wire [           `HX_AXIS_W-1:0] s_axis_tdata,
    input  wire [      `HX_AXIS_KEEP_W-1:0] s_axis_tkeep,
    input  wire                             s_axis_tlast,
    input  wire                             s_axis_tvalid,
    output wire                             s_axis_tready,
    // Control
    input  wire                             run_start,
    input  wire                             run_stop,
    input  wire                             commit,
    input  wire [            `HX_CFG_W-1:0] cfg_shadow,
    input  wire [              NUM_ANT-1:0] ant_enable_shadow,
    input  wire [      `HX_SUB_MASKS_W-1:0] sub_blocks_shadow,
    input  wire [  `HX_SUB_INTERVALS_W-1:0] sub_intervals_shadow,
    input  wire [          `HX_NUM_SUB-1:0] commit_subs,
    input  wire [          `HX_NUM_SUB-1:0] sk_enable_shadow,
    input  wire [     `HX_SK_WINDOWS_W-1:0] sk_windows_shadow,
    input  wire [          `HX_WALSH_W-1:0] walsh_shadow,
    input  wire [              INDEX_W-1:0] walsh_index_shadow,
    input  wire [           `HX_BEAM_W-1:0] beam_shadow,
    input  wire                             commit_timed,
    input  wire [              `HX_T_W-1:0] commit_time,
    input  wire [                     31:0] close_timeout,
    input  wire [                      7:0] ahead_limit,
    input  wire [                      6:0] quorum,
    output wire                             running,
    output wire                             commit_pending,
    output wire                             commit_done,
    output wire [            `HX_CFG_W-1:0] cfg_active,
    output wire [              NUM_ANT-1:0] ant_enable_active,
    output wire [      `HX_SUB_MASKS_W-1:0] sub_blocks_active,
    output wire [  `HX_SUB_INTERVALS_W-1:0] sub_intervals_active,
    output wire [          `HX_NUM_SUB-1:0] sk_enable_active,
    output wire [     `HX_SK_WINDOWS_W-1:0] sk_windows_active,
    output wire [          `HX_WALSH_W-1:0] walsh_active,
    output wire [              INDEX_W-1:0] walsh_index_active,
    output wire                             commit_ack,
    output wire                             commit_late,
    output wire [              `HX_T_W-1:0] commit_tc,
    output wire [           `HX_BEAM_W-1:0] beam_active,
    output wire [       `HX_BEAM_BANKS-1:0] bank_frames,
    output wire                             sk_flag,
    output wire [            `HX_ANT_W-1:0] sk_flag_ant,
    // Frame buffer
    output wire                             buf_fill_start,
    output wire [           `HX_SLOT_W-1:0] buf_fill_start_slot,
    output wire                             buf_fill_start_pair,
    output wire [           `HX_SLOT_W-1:0] buf_fill_start_slot2,
    output wire                             buf_fill_done,
    output wire [           `HX_SLOT_W-1:0] buf_fill_done_slot,
    output wire                             buf_fill_done_pair,
    output wire [           `HX_SLOT_W-1:0] buf_fill_done_slot2,
    output wire                             buf_wr_valid,
    output wire [           `HX_SLOT_W-1:0] buf_wr_slot,
    output wire [            `HX_ANT_W-1:0] buf_wr_ant,
    output wire [             `HX_CH_W-1:0] buf_wr_ch,
    output wire [          `HX_CHUNK_W-2:0] buf_wr_pair,
    output wire [           `HX_AXIS_W-1:0] buf_wr_data,
    input  wire [        `HX_NUM_SLOTS-1:0] buf_slot_free,
    output wire                             index_wr_valid,
    output wire [           `HX_SLOT_W-1:0] index_wr_slot,
    output wire [              INDEX_W-1:0] index_wr_data,
    // Frame tokens
    output wire                             m_tok_valid,
    input  wire                             m_tok_ready,
    output wire                             m_tok_stop,
    output wire [              `HX_T_W-1:0] m_tok_t,
    output wire [          `HX_GROUP_W-1:0] m_tok_group,
    output wire [           `HX_SLOT_W-1:0] m_tok_slot,
    output wire [           `HX_SLOT_W-1:0] m_tok_slot2,
    output wire [              NUM_ANT-1:0] m_tok_mask,
    output wire [            `HX_CFG_W-1:0] m_tok_cfg,
    output wire [      `HX_SUB_MASKS_W-1:0] m_tok_blocks,
    output wire [  `HX_SUB_INTERVALS_W-1:0] m_tok_intervals,
    output wire [          `HX_NUM_SUB-1:0] m_tok_epochs,
    output wire [          `HX_WALSH_W-1:0] m_tok_walsh,
    output wire [           `HX_BEAM_W-1:0] m_tok_beam,
    // Event pulses
    output wire [`HX_EV_FRAME_INCOMPLETE:0] events
);

  localparam DATA_W = `HX_AXIS_W;
  localparam ANT_W = `HX_ANT_W;
  localparam ANT_INDEX_W = $clog2(NUM_ANT);
  localparam EVENTS = `HX_EV_FRAME_INCOMPLETE + 1;
  localparam EVENT_W = 5;
  localparam BEAT_W = 6;
  localparam CFG_W = `HX_CFG_W;
  localparam SUB_CFG_W = `HX_SUB_MASKS_W + `HX_SUB_INTERVALS_W + `HX_NUM_SUB;
  localparam WALSH_W = `HX_WALSH_W;
  localparam BEAM_W = `HX_BEAM_W;
  localparam BANKS = `HX_BEAM_BANKS;
  localparam TOKEN_W = 1 + `HX_T_W + `HX_GROUP_W + 2 * `HX_SLOT_W + CFG_W + SUB_CFG_W + NUM_ANT +
      WALSH_W + BEAM_W;
  localparam TOKEN_DEPTH = 8;
  localparam NUM_SUB = `HX_NUM_SUB;
  localparam NUM_SLOTS = `HX_NUM_SLOTS;
  localparam BLOCKS = `HX_MAX_BLOCKS;
  localparam BLOCK_W = $clog2(BLOCKS);
  localparam MASKS_W = `HX_SUB_MASKS_W;
  localparam THRESH_W = `HX_SK_THRESH_W;
  localparam WINDOW_W = `HX_SK_WINDOW_W;
  localparam SK_CFG_W = `HX_SK_WINDOWS_W + NUM_SUB;
  localparam SK_PICK_W = 1 + WINDOW_W;
  localparam PAIRS = `HX_SK_PAIRS;

  localparam integer LAST4_INDEX = `HX_PAYLOAD4_BEATS - 1;
  localparam integer LAST8_INDEX = `HX_PAYLOAD8_BEATS - 1;
  localparam [BEAT_W-1:0] LAST4 = LAST4_INDEX[BEAT_W-1:0];
  localparam [BEAT_W-1:0] LAST8 = LAST8_INDEX[BEAT_W-1:0];
  localparam [BEAT_W-1:0] BEAT_ONE = 1;
  localparam [`HX_IN_LENGTH_W-1:0] LENGTH4 = `HX_PAYLOAD4_BYTES;
  localparam [`HX_IN_LENGTH_W-1:0] LENGTH8 = `HX_PAYLOAD8_BYTES;
  localparam [`HX_IN_ANT_W-1:0] ANT_LIMIT = NUM_ANT;

  assign s_axis_tready = !rst;

  // --------------------------------------------------------------------------
  // Input register
  // --------------------------------------------------------------------------
  reg                       in_valid_reg;
  reg                       in_header_reg;
  reg                       in_last_reg;
  reg [         DATA_W-1:0] in_data_reg;
  reg [`HX_AXIS_KEEP_W-1:0] in_keep_reg;
  reg                       expect_header_reg;

  // The first beat after reset and every beat after tlast is a header
  always @(posedge clk) begin
    if (rst) begin
      in_valid_reg      <= 1'b0;
      in_header_reg     <= 1'b0;
      expect_header_reg <= 1'b1;
    end else begin
      in_valid_reg  <= s_axis_tvalid;
      in_header_reg <= expect_header_reg;
      if (s_axis_tvalid) begin
        expect_header_reg <= s_axis_tlast;
      end
    end
  end

  always @(posedge clk) begin
    in_data_reg <= s_axis_tdata;
    in_keep_reg <= s_axis_tkeep;
    in_last_reg <= s_axis_tlast;
  end

  // --------------------------------------------------------------------------
  // Header checks
  // --------------------------------------------------------------------------
  // The checks run against the configurations on both sides of the commit
  // time, and the packet's t picks one.
  wire                        accepting;
  wire [  `HX_IN_MAGIC_W-1:0] field_magic;
  wire [`HX_IN_VERSION_W-1:0] field_version;
  wire [  `HX_IN_WIDTH_W-1:0] field_width;
  wire [    `HX_IN_ANT_W-1:0] field_ant;
  wire [  `HX_IN_GROUP_W-1:0] field_group;
  wire [ `HX_IN_LENGTH_W-1:0] field_length;
  wire [         `HX_T_W-1:0] field_t;
  wire                        header_after;
  wire                        header_old;
  wire [           CFG_W-1:0] low_cfg;
  wire [         NUM_ANT-1:0] low_enable;
  wire [       SUB_CFG_W-1:0] low_sub;
  wire [           CFG_W-1:0] high_cfg;
  wire [         NUM_ANT-1:0] high_enable;
  wire [       SUB_CFG_W-1:0] high_sub;
  wire [                 1:0] width_bad;
  wire [                 1:0] ant_bad;
  wire [                 1:0] group_bad;
  wire [                 1:0] length_bad;
  wire                        keep_ok;
  wire                        side;
  wire [           CFG_W-1:0] header_cfg;
  wire [         NUM_ANT-1:0] header_enable;
  wire [       SUB_CFG_W-1:0] header_sub;
  wire [        SK_CFG_W-1:0] low_sk;
  wire [        SK_CFG_W-1:0] high_sk;
  wire [       SK_PICK_W-1:0] header_sk;
  wire [         WALSH_W-1:0] low_walsh;
  wire [         WALSH_W-1:0] high_walsh;
  wire [         WALSH_W-1:0] header_walsh;
  wire [          BEAM_W-1:0] low_beam;
  wire [          BEAM_W-1:0] high_beam;
  wire [          BEAM_W-1:0] header_beam;
  reg                         reject;
  reg  [         EVENT_W-1:0] reject_event;

  assign field_magic   = in_data_reg[`HX_IN_MAGIC_LSB+:`HX_IN_MAGIC_W];
  assign field_version = in_data_reg[`HX_IN_VERSION_LSB+:`HX_IN_VERSION_W];
  assign field_width   = in_data_reg[`HX_IN_WIDTH_LSB+:`HX_IN_WIDTH_W];
  assign field_ant     = in_data_reg[`HX_IN_ANT_LSB+:`HX_IN_ANT_W];
  assign field_group   = in_data_reg[`HX_IN_GROUP_LSB+:`HX_IN_GROUP_W];
  assign field_length  = in_data_reg[`HX_IN_LENGTH_LSB+:`HX_IN_LENGTH_W];
  assign field_t       = in_data_reg[`HX_IN_T_LSB+:`HX_T_W];
  assign keep_ok       = &in_keep_reg;

  // Checks of one configuration, index 0 low and 1 high
  wire                         low_wide;
  wire                         high_wide;
  wire [`HX_GROUP_COUNT_W-1:0] low_groups;
  wire [`HX_GROUP_COUNT_W-1:0] high_groups;
  wire [   `HX_IN_GROUP_W-1:0] low_group_limit;
  wire [   `HX_IN_GROUP_W-1:0] high_group_limit;

  assign low_wide         = low_cfg[`HX_CFG_WIDTH_LSB];
  assign high_wide        = high_cfg[`HX_CFG_WIDTH_LSB];
  assign low_groups       = low_cfg[`HX_CFG_GROUPS_LSB+:`HX_GROUP_COUNT_W];
  assign high_groups      = high_cfg[`HX_CFG_GROUPS_LSB+:`HX_GROUP_COUNT_W];
  assign low_group_limit  = {{(`HX_IN_GROUP_W - `HX_GROUP_COUNT_W) {1'b0}}, low_groups};
  assign high_group_limit = {{(`HX_IN_GROUP_W - `HX_GROUP_COUNT_W) {1'b0}}, high_groups};

  assign width_bad[0]     = (field_width != {{(`HX_IN_WIDTH_W - 1) {1'b0}}, low_wide});
  assign width_bad[1]     = (field_width != {{(`HX_IN_WIDTH_W - 1) {1'b0}}, high_wide});
  assign ant_bad[0]       = !(field_ant < ANT_LIMIT) || !low_enable[field_ant[ANT_INDEX_W-1:0]];
  assign ant_bad[1]       = !(field_ant < ANT_LIMIT) || !high_enable[field_ant[ANT_INDEX_W-1:0]];
  assign group_bad[0]     = (field_group >= low_group_limit);
  assign group_bad[1]     = (field_group >= high_group_limit);
  assign length_bad[0]    = (field_length != (low_wide ? LENGTH8 : LENGTH4));
  assign length_bad[1]    = (field_length != (high_wide ? LENGTH8 : LENGTH4));

  assign side             = header_after;
  assign header_cfg       = side ? high_cfg : low_cfg;
  assign header_enable    = side ? high_enable : low_enable;
  assign header_sub       = side ? high_sub : low_sub;
  assign header_walsh     = side ? high_walsh : low_walsh;
  assign header_beam      = side ? high_beam : low_beam;

  // SK enable and window of the subarray that holds the antenna's block
  function [SK_PICK_W-1:0] sk_pick;
    input [MASKS_W-1:0] masks;
    input [SK_CFG_W-1:0] sk;
    input [BLOCK_W-1:0] block;
    reg [BLOCKS-1:0] mask;
    integer u;
    begin
      sk_pick = {SK_PICK_W{1'b0}};
      for (u = 0; u < NUM_SUB; u = u + 1) begin
        mask = masks[BLOCKS*u+:BLOCKS];
        if (mask[block]) begin
          sk_pick = sk_pick | {sk[u], sk[NUM_SUB+WINDOW_W*u+:WINDOW_W]};
        end
      end
    end
  endfunction

  wire [BLOCK_W-1:0] field_block = field_ant[ANT_W-1-:BLOCK_W];

  assign header_sk = side ? sk_pick(
      high_sub[SUB_CFG_W-1-:MASKS_W], high_sk, field_block
  ) : sk_pick(
      low_sub[SUB_CFG_W-1-:MASKS_W], low_sk, field_block
  );

  always @(*) begin
    reject       = 1'b1;
    reject_event = `HX_EV_STOPPED_PKT;
    if (!accepting) begin
      reject_event = `HX_EV_STOPPED_PKT;
    end else if (field_magic != `HX_IN_MAGIC) begin
      reject_event = `HX_EV_BAD_MAGIC;
    end else if (field_version != `HX_IN_VERSION) begin
      reject_event = `HX_EV_BAD_VERSION;
    end else if (width_bad[side] && !header_old) begin
      reject_event = `HX_EV_BAD_WIDTH;
    end else if (ant_bad[side] && !header_old) begin
      reject_event = `HX_EV_BAD_ANTENNA;
    end else if (group_bad[side] && !header_old) begin
      reject_event = `HX_EV_BAD_GROUP;
    end else if (length_bad[side] && !header_old) begin
      reject_event = `HX_EV_BAD_LENGTH;
    end else if (!keep_ok) begin
      reject_event = `HX_EV_BAD_KEEP;
    end else if (in_last_reg) begin
      reject_event = `HX_EV_TRUNCATED;
    end else if (header_old) begin
      reject_event = `HX_EV_LATE;
    end else begin
      reject = 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Beat register, the stage of the frame decision
  // --------------------------------------------------------------------------
  reg                 beat_valid_reg;
  reg                 beat_header_reg;
  reg                 beat_last_reg;
  reg                 beat_keep_ok_reg;
  reg [   DATA_W-1:0] beat_data_reg;
  reg                 beat_reject_reg;
  reg [  EVENT_W-1:0] beat_event_reg;
  reg [    ANT_W-1:0] beat_ant_reg;
  reg [    CFG_W-1:0] beat_cfg_reg;
  reg [  NUM_ANT-1:0] beat_enable_reg;
  reg [SUB_CFG_W-1:0] beat_sub_reg;
  reg [SK_PICK_W-1:0] beat_sk_reg;
  reg [  WALSH_W-1:0] beat_walsh_reg;
  reg [   BEAM_W-1:0] beat_beam_reg;

  always @(posedge clk) begin
    if (rst) begin
      beat_valid_reg  <= 1'b0;
      beat_header_reg <= 1'b0;
    end else begin
      beat_valid_reg  <= in_valid_reg;
      beat_header_reg <= in_header_reg;
    end
  end

  always @(posedge clk) begin
    beat_last_reg    <= in_last_reg;
    beat_keep_ok_reg <= keep_ok;
    beat_data_reg    <= in_data_reg;
    beat_reject_reg  <= reject;
    beat_event_reg   <= reject_event;
    beat_ant_reg     <= field_ant[ANT_W-1:0];
    beat_cfg_reg     <= header_cfg;
    beat_enable_reg  <= header_enable;
    beat_sub_reg     <= header_sub;
    beat_sk_reg      <= header_sk;
    beat_walsh_reg   <= header_walsh;
    beat_beam_reg    <= header_beam;
  end

  // --------------------------------------------------------------------------
  // Frame window
  // --------------------------------------------------------------------------
  wire                   decide;
  wire                   decide_accept;
  wire                   decide_late;
  wire                   decide_duplicate;
  wire                   decide_dropped;
  wire                   decide_unanchored;
  wire                   decide_entry;
  wire [ `HX_SLOT_W-1:0] decide_slot;
  wire [ `HX_SLOT_W-1:0] decide_slot2;
  wire                   set_valid;
  wire [            1:0] entry_open;
  wire                   push_valid;
  wire                   push_stop;
  wire [    `HX_T_W-1:0] push_t;
  wire [`HX_GROUP_W-1:0] push_group;
  wire [ `HX_SLOT_W-1:0] push_slot;
  wire [ `HX_SLOT_W-1:0] push_slot2;
  // Arrival bitmap of a leaving frame, read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [    NUM_ANT-1:0] push_mask;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [  `HX_CFG_W-1:0] push_cfg;
  wire [    NUM_ANT-1:0] push_enable;
  wire [  SUB_CFG_W-1:0] push_sub;
  wire                   anchor_valid;
  wire [    `HX_T_W-1:0] anchor_t;
  wire                   anchor_update;
  wire [    `HX_T_W-1:0] anchor_next_t;
  wire [    WALSH_W-1:0] push_walsh;
  wire [     BEAM_W-1:0] push_beam;
  wire                   frame_accepted;
  wire                   frame_dropped;
  wire                   frame_timeout;
  wire                   frame_incomplete;

  reg                    packet_live_reg;
  reg                    packet_entry_reg;
  reg  [ `HX_SLOT_W-1:0] packet_slot_reg;
  reg  [ `HX_SLOT_W-1:0] packet_slot2_reg;
  reg                    packet_wide_reg;
  reg  [      ANT_W-1:0] packet_ant_reg;
  reg  [     BEAT_W-1:0] packet_beat_reg;
  reg  [  SK_PICK_W-1:0] packet_sk_reg;

  wire                   fill_start;
  wire [ `HX_SLOT_W-1:0] fill_start_slot;
  wire                   fill_start_pair;
  wire [ `HX_SLOT_W-1:0] fill_start_slot2;
  wire                   fill_done;
  wire [ `HX_SLOT_W-1:0] fill_done_slot;
  wire                   fill_done_pair;
  wire [ `HX_SLOT_W-1:0] fill_done_slot2;

  assign decide = beat_valid_reg && beat_header_reg && !beat_reject_reg;

  hx_ingest_window #(
      .NUM_ANT(NUM_ANT)
  ) u_window (
      .clk              (clk),
      .rst              (rst),
      .run_start        (run_start),
      .run_stop         (run_stop),
      .close_timeout    (close_timeout),
      .ahead_limit      (ahead_limit),
      .quorum           (quorum),
      .accepting        (accepting),
      .running          (running),
      .anchor_valid     (anchor_valid),
      .anchor_t         (anchor_t),
      .anchor_update    (anchor_update),
      .anchor_next_t    (anchor_next_t),
      .lookup_t         (field_t),
      .lookup_group     (field_group[`HX_GROUP_W-1:0]),
      .decide           (decide),
      .decide_ant       (beat_ant_reg[ANT_INDEX_W-1:0]),
      .decide_cfg       (beat_cfg_reg),
      .decide_enable    (beat_enable_reg),
      .decide_sub       (beat_sub_reg),
      .decide_walsh     (beat_walsh_reg),
      .decide_beam      (beat_beam_reg),
      .decide_accept    (decide_accept),
      .decide_late      (decide_late),
      .decide_duplicate (decide_duplicate),
      .decide_dropped   (decide_dropped),
      .decide_unanchored(decide_unanchored),
      .decide_entry     (decide_entry),
      .decide_slot      (decide_slot),
      .decide_slot2     (decide_slot2),
      .set_valid        (set_valid),
      .set_entry        (packet_entry_reg),
      .set_ant          (packet_ant_reg[ANT_INDEX_W-1:0]),
      .entry_open       (entry_open),
      .slot_free        (buf_slot_free),
      .fill_start       (fill_start),
      .fill_start_slot  (fill_start_slot),
      .fill_start_pair  (fill_start_pair),
      .fill_start_slot2 (fill_start_slot2),
      .fill_done        (fill_done),
      .fill_done_slot   (fill_done_slot),
      .fill_done_pair   (fill_done_pair),
      .fill_done_slot2  (fill_done_slot2),
      .push_valid       (push_valid),
      .push_stop        (push_stop),
      .push_t           (push_t),
      .push_group       (push_group),
      .push_slot        (push_slot),
      .push_slot2       (push_slot2),
      .push_mask        (push_mask),
      .push_cfg         (push_cfg),
      .push_enable      (push_enable),
      .push_sub         (push_sub),
      .push_walsh       (push_walsh),
      .push_beam        (push_beam),
      .frame_accepted   (frame_accepted),
      .frame_dropped    (frame_dropped),
      .frame_timeout    (frame_timeout),
      .frame_incomplete (frame_incomplete)
  );

  // --------------------------------------------------------------------------
  // Slot requests
  // --------------------------------------------------------------------------
  // Registered to keep the frame decision and the slot state update of
  // hx_ftbuf in separate cycles. The next decision and the first payload write
  // reach the frame buffer two cycles after a decision, so both see the new
  // slot state.
  reg                  fill_start_reg;
  reg [`HX_SLOT_W-1:0] fill_start_slot_reg;
  reg                  fill_start_pair_reg;
  reg [`HX_SLOT_W-1:0] fill_start_slot2_reg;
  reg                  fill_done_reg;
  reg [`HX_SLOT_W-1:0] fill_done_slot_reg;
  reg                  fill_done_pair_reg;
  reg [`HX_SLOT_W-1:0] fill_done_slot2_reg;
  reg [   NUM_SUB-1:0] fill_start_epochs_reg;
  reg                  fill_start_bank_reg;

  always @(posedge clk) begin
    if (rst) begin
      fill_start_reg <= 1'b0;
      fill_done_reg  <= 1'b0;
    end else begin
      fill_start_reg <= fill_start;
      fill_done_reg  <= fill_done;
    end
  end

  always @(posedge clk) begin
    fill_start_slot_reg  <= fill_start_slot;
    fill_start_pair_reg  <= fill_start_pair;
    fill_start_slot2_reg <= fill_start_slot2;
    fill_done_slot_reg   <= fill_done_slot;
    fill_done_pair_reg   <= fill_done_pair;
    fill_done_slot2_reg  <= fill_done_slot2;
  end

  // Epochs of the opened frame, which pick its Walsh index entry
  always @(posedge clk) begin
    fill_start_epochs_reg <= beat_sub_reg[0+:NUM_SUB];
    fill_start_bank_reg   <= beat_beam_reg[`HX_BEAM_BANK_LSB];
  end

  assign buf_fill_start       = fill_start_reg;
  assign buf_fill_start_slot  = fill_start_slot_reg;
  assign buf_fill_done        = fill_done_reg;
  assign buf_fill_done_slot   = fill_done_slot_reg;
  assign buf_fill_start_pair  = fill_start_pair_reg;
  assign buf_fill_start_slot2 = fill_start_slot2_reg;
  assign buf_fill_done_pair   = fill_done_pair_reg;
  assign buf_fill_done_slot2  = fill_done_slot2_reg;

  // --------------------------------------------------------------------------
  // Weight banks in use
  // --------------------------------------------------------------------------
  // A frame counts from its decision, ahead of its slot leaving FREE, so a
  // window write that follows a STOP already sees the frames opened before it.
  reg  [NUM_SLOTS-1:0] slot_bank_reg;
  reg  [    BANKS-1:0] bank_frames_reg;
  wire [NUM_SLOTS-1:0] slot_held = ~buf_slot_free;
  wire                 decide_bank = beat_beam_reg[`HX_BEAM_BANK_LSB];

  always @(posedge clk) begin
    if (rst) begin
      slot_bank_reg <= {NUM_SLOTS{1'b0}};
    end else if (fill_start_reg) begin
      slot_bank_reg[fill_start_slot_reg] <= fill_start_bank_reg;
      if (fill_start_pair_reg) slot_bank_reg[fill_start_slot2_reg] <= fill_start_bank_reg;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      bank_frames_reg <= {BANKS{1'b0}};
    end else begin
      bank_frames_reg[0] <= |(slot_held & ~slot_bank_reg) ||
          (fill_start_reg && !fill_start_bank_reg) || (fill_start && !decide_bank);
      bank_frames_reg[1] <= |(slot_held & slot_bank_reg) ||
          (fill_start_reg && fill_start_bank_reg) || (fill_start && decide_bank);
    end
  end

  assign bank_frames = bank_frames_reg;

  // --------------------------------------------------------------------------
  // Payload checks
  // --------------------------------------------------------------------------
  wire payload;
  wire frame_open;
  wire last_expected;
  wire payload_late;
  wire payload_bad_keep;
  wire payload_truncated;
  wire payload_overlong;
  wire payload_done;
  wire payload_write;

  assign payload = beat_valid_reg && !beat_header_reg && packet_live_reg;
  assign frame_open = entry_open[packet_entry_reg];
  assign last_expected = (packet_beat_reg == (packet_wide_reg ? LAST8 : LAST4));

  // A frame that closes under a packet makes the packet late
  assign payload_late = payload && !frame_open;
  assign payload_bad_keep = payload && frame_open && !beat_keep_ok_reg;
  assign payload_truncated = payload && frame_open && beat_keep_ok_reg && beat_last_reg &&
      !last_expected;
  assign payload_overlong  = payload && frame_open && beat_keep_ok_reg && !beat_last_reg &&
      last_expected;
  assign payload_write = payload && frame_open && beat_keep_ok_reg;
  assign set_valid = payload_write && beat_last_reg && last_expected;
  assign payload_done      = payload_late || payload_bad_keep || payload_truncated ||
      payload_overlong || set_valid;

  always @(posedge clk) begin
    if (rst) begin
      packet_live_reg <= 1'b0;
    end else if (beat_valid_reg && beat_header_reg) begin
      packet_live_reg <= decide_accept;
    end else if (payload_done) begin
      packet_live_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (beat_valid_reg && beat_header_reg) begin
      packet_entry_reg <= decide_entry;
      packet_slot_reg  <= decide_slot;
      packet_slot2_reg <= decide_slot2;
      packet_wide_reg  <= beat_cfg_reg[`HX_CFG_WIDTH_LSB];
      packet_ant_reg   <= beat_ant_reg;
      packet_beat_reg  <= {BEAT_W{1'b0}};
      packet_sk_reg    <= beat_sk_reg;
    end else if (payload) begin
      packet_beat_reg <= packet_beat_reg + BEAT_ONE;
    end
  end

  // --------------------------------------------------------------------------
  // Frame buffer writes
  // --------------------------------------------------------------------------
  // At 8 bits the beats of a channel fill word pairs 0 to 7 of the first
  // slot and then of the second.
  reg                   write_valid_reg;
  reg [ `HX_SLOT_W-1:0] write_slot_reg;
  reg [      ANT_W-1:0] write_ant_reg;
  reg [   `HX_CH_W-1:0] write_ch_reg;
  reg [`HX_CHUNK_W-2:0] write_pair_reg;
  reg [     DATA_W-1:0] write_data_reg;

  always @(posedge clk) begin
    if (rst) begin
      write_valid_reg <= 1'b0;
    end else begin
      write_valid_reg <= payload_write;
    end
  end

  always @(posedge clk) begin
    if (packet_wide_reg) begin
      write_slot_reg <= packet_beat_reg[`HX_CHUNK_W-1] ? packet_slot2_reg : packet_slot_reg;
      write_ch_reg   <= packet_beat_reg[`HX_CHUNK_W+:`HX_CH_W];
    end else begin
      write_slot_reg <= packet_slot_reg;
      write_ch_reg   <= packet_beat_reg[`HX_CHUNK_W-1+:`HX_CH_W];
    end
    write_ant_reg  <= packet_ant_reg;
    write_pair_reg <= packet_beat_reg[`HX_CHUNK_W-2:0];
    write_data_reg <= beat_data_reg;
  end

  assign buf_wr_valid = write_valid_reg;
  assign buf_wr_slot  = write_slot_reg;
  assign buf_wr_ant   = write_ant_reg;
  assign buf_wr_ch    = write_ch_reg;
  assign buf_wr_pair  = write_pair_reg;
  assign buf_wr_data  = write_data_reg;

  // --------------------------------------------------------------------------
  // Spectral kurtosis
  // --------------------------------------------------------------------------
  wire             verdict_valid;
  wire             verdict_pass;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PAIRS-1:0] verdict_low;
  wire [PAIRS-1:0] verdict_high;
  wire [PAIRS-1:0] verdict_zero;
  /* verilator lint_on UNUSEDSIGNAL */

  hx_ingest_sk u_sk (
      .clk          (clk),
      .rst          (rst),
      .beat_valid   (payload_write),
      .beat_data    (beat_data_reg),
      .beat_index   (packet_beat_reg),
      .beat_wide    (packet_wide_reg),
      .beat_end     (set_valid),
      .judge        (packet_sk_reg[WINDOW_W]),
      .lower        (packet_sk_reg[`HX_SK_LOWER_LSB+:THRESH_W]),
      .upper        (packet_sk_reg[`HX_SK_UPPER_LSB+:THRESH_W]),
      .verdict_valid(verdict_valid),
      .verdict_pass (verdict_pass),
      .verdict_low  (verdict_low),
      .verdict_high (verdict_high),
      .verdict_zero (verdict_zero)
  );

  // Pending verdict
  reg                  verdict_pending_reg;
  reg [`HX_SLOT_W-1:0] verdict_slot_reg;
  reg [     ANT_W-1:0] verdict_ant_reg;

  always @(posedge clk) begin
    if (rst) begin
      verdict_pending_reg <= 1'b0;
    end else if (set_valid) begin
      verdict_pending_reg <= 1'b1;
    end else if (verdict_valid) begin
      verdict_pending_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (set_valid) begin
      verdict_slot_reg <= packet_slot_reg;
      verdict_ant_reg  <= packet_ant_reg;
    end
  end

  // Valid bitmap of every slot, named by the first slot of its frame. It is
  // cleared in the decision cycle, together with the window entry's arrival
  // bitmap, so the two never disagree.
  reg  [NUM_SLOTS*NUM_ANT-1:0] valid_bits_reg;
  wire [          NUM_ANT-1:0] verdict_bit;

  assign verdict_bit = {{(NUM_ANT - 1) {1'b0}}, 1'b1} << verdict_ant_reg[ANT_INDEX_W-1:0];

  integer slot;
  always @(posedge clk) begin
    for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin
      if (fill_start && fill_start_slot == slot[`HX_SLOT_W-1:0]) begin
        valid_bits_reg[NUM_ANT*slot+:NUM_ANT] <= {NUM_ANT{1'b0}};
      end else if (verdict_valid && verdict_pass && verdict_slot_reg == slot[`HX_SLOT_W-1:0]) begin
        valid_bits_reg[NUM_ANT*slot+:NUM_ANT] <= valid_bits_reg[NUM_ANT*slot+:NUM_ANT] |
            verdict_bit;
      end
    end
  end

  // Failed verdicts
  reg             sk_flag_reg;
  reg [ANT_W-1:0] sk_flag_ant_reg;

  always @(posedge clk) begin
    if (rst) begin
      sk_flag_reg <= 1'b0;
    end else begin
      sk_flag_reg <= verdict_valid && !verdict_pass;
    end
  end

  always @(posedge clk) begin
    sk_flag_ant_reg <= verdict_ant_reg;
  end

  assign sk_flag     = sk_flag_reg;
  assign sk_flag_ant = sk_flag_ant_reg;

  // --------------------------------------------------------------------------
  // Token queue
  // --------------------------------------------------------------------------
  // Every queued frame token holds a slot, so the queue holds at most
  // HX_NUM_SLOTS tokens and the stop marker.
  wire [          TOKEN_W-1:0] push_token;
  wire [          TOKEN_W-1:0] head_token;
  wire                         queue_valid;
  wire                         queue_pop_ready;
  wire                         head_stop;
  wire [       `HX_SLOT_W-1:0] head_slot;
  wire                         head_hold;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                         queue_ready;
  wire [$clog2(TOKEN_DEPTH):0] queue_count;
  wire                         queue_full;
  wire                         queue_empty;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [          NUM_ANT-1:0] head_enable;

  // The arrival bitmap stays behind, since the token takes its slot's valid
  // bitmap at the head
  assign push_token = {
    push_stop,
    push_t,
    push_group,
    push_slot,
    push_slot2,
    push_cfg,
    push_sub,
    push_walsh,
    push_beam,
    push_enable
  };

  hx_fifo #(
      .WIDTH(TOKEN_W),
      .DEPTH(TOKEN_DEPTH)
  ) u_token_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(push_valid),
      .s_ready(queue_ready),
      .s_data (push_token),
      .m_valid(queue_valid),
      .m_ready(queue_pop_ready),
      .m_data (head_token),
      .count  (queue_count),
      .full   (queue_full),
      .empty  (queue_empty)
  );

  assign {head_stop, m_tok_t, m_tok_group, head_slot, m_tok_slot2, m_tok_cfg, m_tok_blocks,
          m_tok_intervals, m_tok_epochs, m_tok_walsh, m_tok_beam, head_enable} = head_token;

  // Hold the head while its frame waits for a verdict. Both sides of the
  // compare are registers, so m_tok_ready reaches only the queue's pop.
  assign head_hold = verdict_pending_reg && !head_stop && (verdict_slot_reg == head_slot);
  assign m_tok_valid = queue_valid && !head_hold;
  assign queue_pop_ready = m_tok_ready && !head_hold;
  assign m_tok_stop = head_stop;
  assign m_tok_slot = head_slot;
  assign m_tok_mask = valid_bits_reg[NUM_ANT*head_slot+:NUM_ANT];

  // --------------------------------------------------------------------------
  // Configuration and commit
  // --------------------------------------------------------------------------
  hx_ingest_config #(
      .NUM_ANT(NUM_ANT)
  ) u_config (
      .clk                 (clk),
      .rst                 (rst),
      .run_start           (run_start),
      .run_stop            (run_stop),
      .accepting           (accepting),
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
      .decide              (decide),
      .anchor_valid        (anchor_valid),
      .anchor_t            (anchor_t),
      .anchor_update       (anchor_update),
      .anchor_next_t       (anchor_next_t),
      .header_t            (field_t),
      .header_after        (header_after),
      .header_old          (header_old),
      .low_cfg             (low_cfg),
      .low_enable          (low_enable),
      .low_sub             (low_sub),
      .high_cfg            (high_cfg),
      .high_enable         (high_enable),
      .high_sub            (high_sub),
      .low_sk              (low_sk),
      .high_sk             (high_sk),
      .low_walsh           (low_walsh),
      .high_walsh          (high_walsh),
      .low_beam            (low_beam),
      .high_beam           (high_beam),
      .open_valid          (fill_start_reg),
      .open_slot           (fill_start_slot_reg),
      .open_epochs         (fill_start_epochs_reg),
      .index_wr_valid      (index_wr_valid),
      .index_wr_slot       (index_wr_slot),
      .index_wr_data       (index_wr_data),
      .push_valid          (push_valid),
      .push_stop           (push_stop),
      .push_epochs         (push_sub[0+:`HX_NUM_SUB]),
      .queue_count         (queue_count),
      .pop_valid           (m_tok_valid && m_tok_ready),
      .pop_stop            (m_tok_stop),
      .pop_cfg             (m_tok_cfg),
      .pop_enable          (head_enable),
      .pop_sub             ({m_tok_blocks, m_tok_intervals, m_tok_epochs}),
      .pop_walsh           (m_tok_walsh),
      .pop_beam            (m_tok_beam),
      .commit_pending      (commit_pending),
      .commit_done         (commit_done),
      .cfg_active          (cfg_active),
      .ant_enable_active   (ant_enable_active),
      .sub_blocks_active   (sub_blocks_active),
      .sub_intervals_active(sub_intervals_active),
      .sk_enable_active    (sk_enable_active),
      .sk_windows_active   (sk_windows_active),
      .walsh_active        (walsh_active),
      .walsh_index_active  (walsh_index_active),
      .beam_active         (beam_active),
      .commit_ack          (commit_ack),
      .commit_late         (commit_late),
      .commit_tc           (commit_tc)
  );

  // --------------------------------------------------------------------------
  // Events
  // --------------------------------------------------------------------------
  reg [EVENTS-1:0] events_next;
  reg [EVENTS-1:0] events_reg;

  always @(*) begin
    events_next = {EVENTS{1'b0}};
    if (beat_valid_reg && beat_header_reg && beat_reject_reg) begin
      events_next[beat_event_reg] = 1'b1;
    end
    events_next[`HX_EV_PKT_ACCEPTED]     = set_valid;
    events_next[`HX_EV_LATE]             = events_next[`HX_EV_LATE] || decide_late || payload_late;
    events_next[`HX_EV_DUPLICATE]        = decide_duplicate;
    events_next[`HX_EV_UNANCHORED]       = decide_unanchored;
    events_next[`HX_EV_DROPPED_PKT]      = decide_dropped;
    events_next[`HX_EV_BAD_KEEP]         = events_next[`HX_EV_BAD_KEEP] || payload_bad_keep;
    events_next[`HX_EV_TRUNCATED]        = events_next[`HX_EV_TRUNCATED] || payload_truncated;
    events_next[`HX_EV_OVERLONG]         = payload_overlong;
    events_next[`HX_EV_FRAME_ACCEPTED]   = frame_accepted;
    events_next[`HX_EV_FRAME_DROPPED]    = frame_dropped;
    events_next[`HX_EV_FRAME_TIMEOUT]    = frame_timeout;
    events_next[`HX_EV_FRAME_INCOMPLETE] = frame_incomplete;
  end

  always @(posedge clk) begin
    if (rst) begin
      events_reg <= {EVENTS{1'b0}};
    end else begin
      events_reg <= events_next;
    end
  end

  assign events = events_reg;

endmodule
