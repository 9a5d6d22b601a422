// ============================================================================
// hx_tsched.v : tile scheduler, rounds and stage clock enables
// ============================================================================
`include "hx_defs.vh"

module hx_tsched #(
    parameter NUM_ANT  = `HX_BUILD_NUM_ANT,
    parameter NUM_ENG  = `HX_BUILD_NUM_ENG,
    parameter ROUND_W  = 4,
    parameter SELECT_W = $clog2(2 * NUM_ANT / `HX_SIG_PER_BLOCK)
) (
    input  wire                              clk,
    input  wire                              rst,
    // Frame command
    input  wire                              s_frm_valid,
    output wire                              s_frm_ready,
    input  wire [            `HX_SLOT_W-1:0] s_frm_slot,
    input  wire [            `HX_SLOT_W-1:0] s_frm_slot2,
    input  wire [           `HX_GROUP_W-1:0] s_frm_group,
    input  wire [               NUM_ANT-1:0] s_frm_mask,
    // Only the mode and width bits are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [             `HX_CFG_W-1:0] s_frm_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [       `HX_SUB_MASKS_W-1:0] s_frm_blocks,
    input  wire [           `HX_NUM_SUB-1:0] s_frm_halves,
    input  wire [           `HX_NUM_SUB-1:0] s_frm_firsts,
    input  wire [               `HX_T_W-1:0] s_frm_t,
    input  wire [           `HX_WALSH_W-1:0] s_frm_walsh,
    input  wire [            `HX_BEAM_W-1:0] s_frm_beam,
    // Frame buffer slots
    output wire                              acquire,
    output wire [            `HX_SLOT_W-1:0] acquire_slot,
    output wire                              acquire_pair,
    output wire [            `HX_SLOT_W-1:0] acquire_slot2,
    output wire                              acquire_beam,
    output wire                              release_valid,
    output wire [            `HX_SLOT_W-1:0] release_slot,
    output wire                              release_pair,
    output wire [            `HX_SLOT_W-1:0] release_slot2,
    input  wire                              rd_valid,
    input  wire [            `HX_SLOT_W-1:0] rd_slot,
    input  wire                              rd_final,
    input  wire                              rd_pair,
    input  wire [            `HX_SLOT_W-1:0] rd_partner,
    // Chunk commands
    output wire                              m_chunk_valid,
    input  wire                              m_chunk_ready,
    output wire [            `HX_SLOT_W-1:0] m_chunk_slot,
    output wire [              `HX_CH_W-1:0] m_chunk_ch,
    output wire [           `HX_CHUNK_W-1:0] m_chunk_index,
    output wire                              m_chunk_first,
    output wire                              m_chunk_last,
    output wire                              m_chunk_final,
    output wire                              m_chunk_hold,
    output wire [          `HX_CHUNK8_W-1:0] m_chunk_hold_time,
    output wire                              m_chunk_mode,
    output wire                              m_chunk_width,
    output wire [            `HX_SLOT_W-1:0] m_chunk_partner,
    output wire [           `HX_SHIFT_W-1:0] m_chunk_shift,
    output wire [               NUM_ANT-1:0] m_chunk_mask,
    output wire [               NUM_ENG-1:0] m_chunk_active,
    output wire [      NUM_ENG*SELECT_W-1:0] m_chunk_row_select,
    output wire [      NUM_ENG*SELECT_W-1:0] m_chunk_col_select,
    output wire [    NUM_ENG*`HX_UTAG_W-1:0] m_chunk_tag,
    output wire                              m_chunk_start,
    output wire [           `HX_WALSH_W-1:0] m_chunk_walsh,
    // Head of the pass stream in the operand network
    output wire [               NUM_ENG-1:0] head_open,
    input  wire [               NUM_ENG-1:0] head_reserve,
    // Lane stage
    input  wire [               NUM_ENG-1:0] lane_sample,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                              lane_last,
    /* verilator lint_on UNUSEDSIGNAL */
    // Engines and drain reservations
    output wire [NUM_ENG*`HX_NUM_STAGES-1:0] stage_en,
    input  wire [               NUM_ENG-1:0] drain_tail,
    input  wire [               NUM_ENG-1:0] drain_room,
    output wire [               NUM_ENG-1:0] drain_reserve,
    // Engines without a unit in a frame
    output wire [               NUM_ENG-1:0] frame_skip,
    output wire [             2*NUM_ENG-1:0] frame_skip_units,
    output wire [               NUM_ENG-1:0] engine_busy,
    // Beam frame hand-off
    output wire                              beam_frm_valid,
    output wire [            `HX_SLOT_W-1:0] beam_frm_slot,
    output wire [            `HX_SLOT_W-1:0] beam_frm_slot2,
    output wire [               `HX_T_W-1:0] beam_frm_t,
    output wire [           `HX_GROUP_W-1:0] beam_frm_group,
    output wire [               NUM_ANT-1:0] beam_frm_mask,
    output wire                              beam_frm_width,
    output wire [           `HX_WALSH_W-1:0] beam_frm_walsh,
    output wire [            `HX_BEAM_W-1:0] beam_frm_beam
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam TABLE_DEPTH = 1 << ROUND_W;
  localparam ENTRIES = TABLE_DEPTH * NUM_ENG;

  localparam integer CH_PER_FRAME = `HX_CH_PER_FRAME;
  localparam integer CHUNKS_PER_CH = `HX_CHUNKS_PER_CH;
  localparam integer CHUNKS8_PER_CH = `HX_CHUNKS8_PER_CH;
  localparam CHUNK_W = `HX_CHUNK8_W;

  localparam [`HX_CH_W-1:0] FINAL_CH = CH_PER_FRAME[`HX_CH_W-1:0] - 1'b1;
  localparam [CHUNK_W-1:0] FINAL_CHUNK4 = CHUNKS_PER_CH[CHUNK_W-1:0] - 1'b1;
  localparam [CHUNK_W-1:0] FINAL_CHUNK8 = CHUNKS8_PER_CH[CHUNK_W-1:0] - 1'b1;

  localparam STAGES = `HX_NUM_STAGES;
  localparam PHASE_W = `HX_WALSH_PHASE_W;
  localparam TIME_W = `HX_TIME_W;

  // The head holds the pass HEAD_LEAD passes before a unit's last one, so
  // that the last pass reaches the shadow bank at least HEAD_LEAD + 6 cycles
  // after the reservation (chunk buffer read to accumulate is 6 cycles). That
  // must cover HX_DRAIN_TAIL cells at one per cycle plus two cycles of ready
  // latency in hx_lta, less the one cell that the output register holds.
  // A 4-bit chunk has 16 passes and an 8-bit chunk 32 (8 times of 4 passes).
  localparam integer HEAD_LEAD = `HX_DRAIN_TAIL - 6;
  localparam integer STEPS4 = `HX_CHUNK_TIMES;
  localparam integer STEPS8 = `HX_CHUNK8_TIMES * `HX_PASSES_8BIT;
  localparam integer HOLD_PASS4 = STEPS4 * CHUNKS_PER_CH - 1 - HEAD_LEAD;
  localparam integer HOLD_PASS8 = STEPS8 * CHUNKS8_PER_CH - 1 - HEAD_LEAD;
  localparam integer HOLD_CHUNK4_INT = HOLD_PASS4 / STEPS4;
  localparam integer HOLD_CHUNK8_INT = HOLD_PASS8 / STEPS8;
  localparam integer HOLD_STEP4_INT = HOLD_PASS4 % STEPS4;
  localparam integer HOLD_STEP8_INT = HOLD_PASS8 % STEPS8;
  localparam [CHUNK_W-1:0] HOLD_CHUNK4 = HOLD_CHUNK4_INT[CHUNK_W-1:0];
  localparam [CHUNK_W-1:0] HOLD_CHUNK8 = HOLD_CHUNK8_INT[CHUNK_W-1:0];
  localparam [CHUNK_W-1:0] HOLD_STEP4 = HOLD_STEP4_INT[CHUNK_W-1:0];
  localparam [CHUNK_W-1:0] HOLD_STEP8 = HOLD_STEP8_INT[CHUNK_W-1:0];

  // --------------------------------------------------------------------------
  // Next frame
  // --------------------------------------------------------------------------
  reg                          next_valid_reg;
  reg  [       `HX_SLOT_W-1:0] next_slot_reg;
  reg  [       `HX_SLOT_W-1:0] next_slot2_reg;
  reg                          next_width_reg;
  reg  [      `HX_GROUP_W-1:0] next_group_reg;
  reg  [          NUM_ANT-1:0] next_mask_reg;
  reg                          next_mode_reg;
  reg  [      `HX_NUM_SUB-1:0] next_halves_reg;
  reg  [      `HX_NUM_SUB-1:0] next_firsts_reg;
  reg  [          ENTRIES-1:0] next_member_reg;
  reg  [ENTRIES*`HX_SUB_W-1:0] next_sub_reg;
  reg  [`HX_WALSH_PHASE_W-1:0] next_phase_reg;
  reg  [      `HX_WALSH_W-1:0] next_walsh_reg;
  reg  [          `HX_T_W-1:0] next_t_reg;
  reg  [       `HX_BEAM_W-1:0] next_beam_reg;

  wire [          ENTRIES-1:0] command_member;
  wire [ENTRIES*`HX_SUB_W-1:0] command_sub;

  // Walsh phase of time 0 of the frame, (256 t + offset) mod 2^16
  wire [          PHASE_W-1:0] frame_offset = s_frm_walsh[`HX_WALSH_OFFSET_LSB+:PHASE_W];
  wire [          PHASE_W-1:0] frame_phase = {s_frm_t[TIME_W-1:0], {TIME_W{1'b0}}} + frame_offset;

  reg                          frame_valid_reg;
  wire                         frame_take = next_valid_reg & ~frame_valid_reg;

  assign s_frm_ready = ~next_valid_reg & ~rst;

  always @(posedge clk) begin
    if (rst) begin
      next_valid_reg <= 1'b0;
    end else if (s_frm_valid & s_frm_ready) begin
      next_valid_reg <= 1'b1;
    end else if (frame_take) begin
      next_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (s_frm_valid & s_frm_ready) begin
      next_slot_reg   <= s_frm_slot;
      next_slot2_reg  <= s_frm_slot2;
      next_width_reg  <= s_frm_cfg[`HX_CFG_WIDTH_LSB];
      next_group_reg  <= s_frm_group;
      next_mask_reg   <= s_frm_mask;
      next_mode_reg   <= s_frm_cfg[`HX_CFG_MODE_LSB];
      next_halves_reg <= s_frm_halves;
      next_firsts_reg <= s_frm_firsts;
      next_member_reg <= command_member;
      next_sub_reg    <= command_sub;
      next_phase_reg  <= frame_phase;
      next_walsh_reg  <= s_frm_walsh;
      next_t_reg      <= s_frm_t;
      next_beam_reg   <= s_frm_beam;
    end
  end

  // --------------------------------------------------------------------------
  // Current frame and position
  // --------------------------------------------------------------------------
  reg [`HX_SLOT_W-1:0] frame_slot_reg;
  reg [`HX_SLOT_W-1:0] frame_slot2_reg;
  reg frame_width_reg;
  reg [`HX_GROUP_W-1:0] frame_group_reg;
  reg [NUM_ANT-1:0] frame_mask_reg;
  reg frame_mode_reg;
  reg [`HX_NUM_SUB-1:0] frame_halves_reg;
  reg [`HX_NUM_SUB-1:0] frame_firsts_reg;
  reg frame_started_reg;
  reg [PHASE_W-1:0] frame_phase_reg;
  reg [`HX_WALSH_W-1:0] frame_walsh_reg;
  reg [`HX_T_W-1:0] frame_t_reg;
  reg [`HX_BEAM_W-1:0] frame_beam_reg;

  reg [ROUND_W-1:0] round_reg;
  reg [`HX_CH_W-1:0] ch_reg;
  reg [CHUNK_W-1:0] chunk_reg;

  // Rounds still to walk, the current one in the low entries. They shift
  // down by a round at every round step, so no lookup by round is needed.
  reg [ENTRIES-1:0] walk_member_reg;
  reg [ENTRIES*`HX_SUB_W-1:0] walk_sub_reg;
  reg [ENTRIES-1:0] walk_final_reg;
  reg [TABLE_DEPTH-1:0] walk_issue_reg;

  wire round_issue = walk_issue_reg[0];
  wire round_skip = frame_valid_reg & ~round_issue;
  wire later_rounds = |walk_issue_reg[TABLE_DEPTH-1:1];

  reg cmd_valid_reg;
  wire cmd_load = frame_valid_reg & round_issue & (~cmd_valid_reg | m_chunk_ready);
  wire [CHUNK_W-1:0] final_chunk = frame_width_reg ? FINAL_CHUNK8 : FINAL_CHUNK4;
  wire [CHUNK_W-1:0] hold_chunk = frame_width_reg ? HOLD_CHUNK8 : HOLD_CHUNK4;
  wire chunk_wrap = (chunk_reg == final_chunk);

  // 8-bit chunks 16 to 31 live in the second slot
  wire chunk_upper = frame_width_reg & chunk_reg[CHUNK_W-1];
  wire ch_wrap = chunk_wrap & (ch_reg == FINAL_CH);
  wire frame_end = ch_wrap & ~later_rounds;
  wire round_step = round_skip | (cmd_load & ch_wrap);

  always @(posedge clk) begin
    if (rst) begin
      frame_valid_reg   <= 1'b0;
      frame_started_reg <= 1'b0;
      round_reg         <= {ROUND_W{1'b0}};
      ch_reg            <= {`HX_CH_W{1'b0}};
      chunk_reg         <= {CHUNK_W{1'b0}};
    end else if (frame_take) begin
      frame_valid_reg   <= 1'b1;
      frame_started_reg <= 1'b0;
      round_reg         <= {ROUND_W{1'b0}};
      ch_reg            <= {`HX_CH_W{1'b0}};
      chunk_reg         <= {CHUNK_W{1'b0}};
    end else if (round_skip) begin
      round_reg <= round_reg + 1'b1;
    end else if (cmd_load) begin
      frame_started_reg <= 1'b1;
      chunk_reg         <= chunk_reg + 1'b1;
      if (chunk_wrap) begin
        chunk_reg <= {CHUNK_W{1'b0}};
        ch_reg    <= ch_reg + 1'b1;
      end
      if (ch_wrap) begin
        round_reg <= round_reg + 1'b1;
      end
      if (frame_end) begin
        frame_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (frame_take) begin
      frame_slot_reg   <= next_slot_reg;
      frame_slot2_reg  <= next_slot2_reg;
      frame_width_reg  <= next_width_reg;
      frame_group_reg  <= next_group_reg;
      frame_mask_reg   <= next_mask_reg;
      frame_mode_reg   <= next_mode_reg;
      frame_halves_reg <= next_halves_reg;
      frame_firsts_reg <= next_firsts_reg;
      frame_phase_reg  <= next_phase_reg;
      frame_walsh_reg  <= next_walsh_reg;
      frame_t_reg      <= next_t_reg;
      frame_beam_reg   <= next_beam_reg;
    end
  end

  // --------------------------------------------------------------------------
  // Membership walk
  // --------------------------------------------------------------------------
  // Membership comes from the command registers, so the block masks never
  // reach the stage enables in the cycle they arrive. A round with no member
  // is passed over in one cycle without a command, except the first round of
  // a frame with no member at all, which still reads and releases its slot.
  reg [TABLE_DEPTH-1:0] next_round_any;
  reg [TABLE_DEPTH-1:0] next_issue;
  reg [    ENTRIES-1:0] next_final;
  reg [    NUM_ENG-1:0] next_engine_any;
  reg [    NUM_ENG-1:0] later_member;

  integer r, k;
  always @(*) begin
    for (r = 0; r < TABLE_DEPTH; r = r + 1) begin
      next_round_any[r] = |next_member_reg[r*NUM_ENG+:NUM_ENG];
    end

    next_issue = next_round_any;
    if (~|next_round_any) begin
      next_issue[0] = 1'b1;
    end

    later_member = {NUM_ENG{1'b0}};
    for (r = TABLE_DEPTH - 1; r >= 0; r = r - 1) begin
      for (k = 0; k < NUM_ENG; k = k + 1) begin
        next_final[r*NUM_ENG+k] = next_member_reg[r*NUM_ENG+k] & ~later_member[k];
      end
      later_member = later_member | next_member_reg[r*NUM_ENG+:NUM_ENG];
    end
    next_engine_any = later_member;
  end

  always @(posedge clk) begin
    if (rst) begin
      walk_issue_reg <= {TABLE_DEPTH{1'b0}};
    end else if (frame_take) begin
      walk_issue_reg <= next_issue;
    end else if (round_step) begin
      walk_issue_reg <= walk_issue_reg >> 1;
    end
  end

  always @(posedge clk) begin
    if (frame_take) begin
      walk_member_reg <= next_member_reg;
      walk_sub_reg    <= next_sub_reg;
      walk_final_reg  <= next_final;
    end else if (round_step) begin
      walk_member_reg <= walk_member_reg >> NUM_ENG;
      walk_sub_reg    <= walk_sub_reg >> (NUM_ENG * `HX_SUB_W);
      walk_final_reg  <= walk_final_reg >> NUM_ENG;
    end
  end

  wire    [          NUM_ENG-1:0] round_active = walk_member_reg[NUM_ENG-1:0];
  wire    [          NUM_ENG-1:0] round_final = walk_final_reg[NUM_ENG-1:0];
  wire    [NUM_ENG*`HX_SUB_W-1:0] round_sub = walk_sub_reg[NUM_ENG*`HX_SUB_W-1:0];

  // --------------------------------------------------------------------------
  // Frame skips
  // --------------------------------------------------------------------------
  // Units issued per engine, counted at the first command of each unit. A
  // skip is pulsed when its frame is taken, after every command of the frame
  // before, and carries the count so that hx_lta can place it behind them.
  reg     [        2*NUM_ENG-1:0] units_reg;
  reg     [          NUM_ENG-1:0] skip_reg;
  reg     [        2*NUM_ENG-1:0] skip_units_reg;

  integer                         unit_engine;

  always @(posedge clk) begin
    if (rst) begin
      units_reg      <= {2 * NUM_ENG{1'b0}};
      skip_reg       <= {NUM_ENG{1'b0}};
      skip_units_reg <= {2 * NUM_ENG{1'b0}};
    end else begin
      skip_reg <= {NUM_ENG{frame_take}} & ~next_engine_any;
      if (frame_take) begin
        skip_units_reg <= units_reg;
      end
      for (unit_engine = 0; unit_engine < NUM_ENG; unit_engine = unit_engine + 1) begin
        if (cmd_load & (chunk_reg == {CHUNK_W{1'b0}}) & round_active[unit_engine]) begin
          units_reg[2*unit_engine+:2] <= units_reg[2*unit_engine+:2] + 2'd1;
        end
      end
    end
  end

  assign frame_skip       = skip_reg;
  assign frame_skip_units = skip_units_reg;

  // --------------------------------------------------------------------------
  // Tile table
  // --------------------------------------------------------------------------
  wire [NUM_ENG*`HX_TILE_W-1:0] round_tile;
  wire [  NUM_ENG*SELECT_W-1:0] round_row_select;
  wire [  NUM_ENG*SELECT_W-1:0] round_col_select;

  hx_tsched_tiles #(
      .NUM_ANT (NUM_ANT),
      .NUM_ENG (NUM_ENG),
      .ROUND_W (ROUND_W),
      .SELECT_W(SELECT_W)
  ) u_tiles (
      .mode       (frame_mode_reg),
      .round      (round_reg),
      .tile       (round_tile),
      .row_select (round_row_select),
      .col_select (round_col_select),
      .member_mode(s_frm_cfg[`HX_CFG_MODE_LSB]),
      .blocks     (s_frm_blocks),
      .member     (command_member),
      .member_sub (command_sub)
  );

  // Unit tag of each engine
  reg [NUM_ENG*`HX_UTAG_W-1:0] round_tag;

  reg [`HX_SUB_W-1:0] tag_sub;

  integer e;
  always @(*) begin
    round_tag = {NUM_ENG * `HX_UTAG_W{1'b0}};
    for (e = 0; e < NUM_ENG; e = e + 1) begin
      tag_sub = round_sub[e*`HX_SUB_W+:`HX_SUB_W];
      round_tag[e*`HX_UTAG_W+`HX_UTAG_CH_LSB+:`HX_CH_W] = ch_reg;
      round_tag[e*`HX_UTAG_W+`HX_UTAG_TILE_LSB+:`HX_TILE_W] = round_tile[e*`HX_TILE_W+:`HX_TILE_W];
      round_tag[e*`HX_UTAG_W+`HX_UTAG_GROUP_LSB+:`HX_GROUP_W] = frame_group_reg;
      round_tag[e*`HX_UTAG_W+`HX_UTAG_REGION_LSB] = frame_halves_reg[tag_sub];
      round_tag[e*`HX_UTAG_W+`HX_UTAG_FIRST_LSB] = frame_firsts_reg[tag_sub];
      round_tag[e*`HX_UTAG_W+`HX_UTAG_FRAME_LAST_LSB] = round_final[e] & (ch_reg == FINAL_CH);
      round_tag[e*`HX_UTAG_W+`HX_UTAG_MODE_LSB] = frame_mode_reg;
      round_tag[e*`HX_UTAG_W+`HX_UTAG_SUB_LSB+:`HX_SUB_W] = tag_sub;
    end
  end

  // Walsh fields of a chunk: the phase of its first time, 16 times per chunk at
  // 4 bits and 8 at 8 bits, in place of the offset
  wire [TIME_W-1:0] chunk_time = frame_width_reg ? {chunk_reg, 3'b000} :
      {chunk_reg[`HX_CHUNK_W-1:0], 4'b0000};
  wire [PHASE_W-1:0] chunk_phase = frame_phase_reg + {{(PHASE_W - TIME_W) {1'b0}}, chunk_time};

  reg [`HX_WALSH_W-1:0] chunk_walsh;

  always @(*) begin
    chunk_walsh = frame_walsh_reg;
    chunk_walsh[`HX_WALSH_OFFSET_LSB+:PHASE_W] = chunk_phase;
  end

  // --------------------------------------------------------------------------
  // Chunk command register
  // --------------------------------------------------------------------------
  reg [        `HX_SLOT_W-1:0] cmd_slot_reg;
  reg [          `HX_CH_W-1:0] cmd_ch_reg;
  reg [       `HX_CHUNK_W-1:0] cmd_index_reg;
  reg                          cmd_first_reg;
  reg                          cmd_last_reg;
  reg                          cmd_final_reg;
  reg                          cmd_hold_reg;
  reg [           CHUNK_W-1:0] cmd_hold_time_reg;
  reg                          cmd_mode_reg;
  reg                          cmd_width_reg;
  reg [        `HX_SLOT_W-1:0] cmd_partner_reg;
  reg [           NUM_ANT-1:0] cmd_mask_reg;
  reg [           NUM_ENG-1:0] cmd_active_reg;
  reg [  NUM_ENG*SELECT_W-1:0] cmd_row_select_reg;
  reg [  NUM_ENG*SELECT_W-1:0] cmd_col_select_reg;
  reg [NUM_ENG*`HX_UTAG_W-1:0] cmd_tag_reg;
  reg                          cmd_start_reg;
  reg [       `HX_WALSH_W-1:0] cmd_walsh_reg;

  always @(posedge clk) begin
    if (rst) begin
      cmd_valid_reg <= 1'b0;
    end else if (cmd_load) begin
      cmd_valid_reg <= 1'b1;
    end else if (m_chunk_ready) begin
      cmd_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (cmd_load) begin
      cmd_slot_reg       <= chunk_upper ? frame_slot2_reg : frame_slot_reg;
      cmd_ch_reg         <= ch_reg;
      cmd_index_reg      <= chunk_reg[`HX_CHUNK_W-1:0];
      cmd_first_reg      <= (chunk_reg == {CHUNK_W{1'b0}});
      cmd_last_reg       <= chunk_wrap;
      cmd_final_reg      <= frame_end;
      cmd_hold_reg       <= (chunk_reg == hold_chunk);
      cmd_hold_time_reg  <= frame_width_reg ? HOLD_STEP8 : HOLD_STEP4;
      cmd_mode_reg       <= frame_mode_reg;
      cmd_width_reg      <= frame_width_reg;
      cmd_partner_reg    <= frame_slot_reg;
      cmd_mask_reg       <= frame_mask_reg;
      cmd_active_reg     <= round_active;
      cmd_row_select_reg <= round_row_select;
      cmd_col_select_reg <= round_col_select;
      cmd_tag_reg        <= round_tag;
      cmd_start_reg      <= ~frame_started_reg;
      cmd_walsh_reg      <= chunk_walsh;
    end
  end

  assign m_chunk_valid      = cmd_valid_reg;
  assign m_chunk_slot       = cmd_slot_reg;
  assign m_chunk_ch         = cmd_ch_reg;
  assign m_chunk_index      = cmd_index_reg;
  assign m_chunk_first      = cmd_first_reg;
  assign m_chunk_last       = cmd_last_reg;
  assign m_chunk_final      = cmd_final_reg;
  assign m_chunk_hold       = cmd_hold_reg;
  assign m_chunk_hold_time  = cmd_hold_time_reg;
  assign m_chunk_mode       = cmd_mode_reg;
  assign m_chunk_width      = cmd_width_reg;
  assign m_chunk_partner    = cmd_partner_reg;
  assign m_chunk_shift      = `HX_SHIFT_0;
  assign m_chunk_mask       = cmd_mask_reg;
  assign m_chunk_active     = cmd_active_reg;
  assign m_chunk_row_select = cmd_row_select_reg;
  assign m_chunk_col_select = cmd_col_select_reg;
  assign m_chunk_tag        = cmd_tag_reg;
  assign m_chunk_start      = cmd_start_reg;
  assign m_chunk_walsh      = cmd_walsh_reg;

  // --------------------------------------------------------------------------
  // Slot acquire and release
  // --------------------------------------------------------------------------
  // The slots of a frame are acquired with its first command and released in
  // the cycle after the read that carries rd_final. That read is in the
  // second slot of an 8-bit frame, and the first comes back as rd_partner.
  reg                   acquire_reg;
  reg  [`HX_SLOT_W-1:0] acquire_slot_reg;
  reg                   acquire_pair_reg;
  reg  [`HX_SLOT_W-1:0] acquire_slot2_reg;
  reg                   release_reg;
  reg  [`HX_SLOT_W-1:0] release_slot_reg;
  reg                   release_pair_reg;
  reg  [`HX_SLOT_W-1:0] release_slot2_reg;

  wire                  frame_acquire = cmd_load & ~frame_started_reg;

  always @(posedge clk) begin
    if (rst) begin
      acquire_reg <= 1'b0;
      release_reg <= 1'b0;
    end else begin
      acquire_reg <= frame_acquire;
      release_reg <= rd_valid & rd_final;
    end
  end

  always @(posedge clk) begin
    if (frame_acquire) begin
      acquire_slot_reg  <= frame_slot_reg;
      acquire_pair_reg  <= frame_width_reg;
      acquire_slot2_reg <= frame_width_reg ? frame_slot2_reg : frame_slot_reg;
    end
    if (rd_valid & rd_final) begin
      release_slot_reg  <= rd_pair ? rd_partner : rd_slot;
      release_pair_reg  <= rd_pair;
      release_slot2_reg <= rd_slot;
    end
  end

  assign acquire       = acquire_reg;
  assign acquire_slot  = acquire_slot_reg;
  assign release_valid = release_reg;
  assign release_slot  = release_slot_reg;

  assign acquire_pair  = acquire_pair_reg;
  assign acquire_slot2 = acquire_slot2_reg;
  assign release_pair  = release_pair_reg;
  assign release_slot2 = release_slot2_reg;

  // --------------------------------------------------------------------------
  // Beam frame hand-off
  // --------------------------------------------------------------------------
  // A frame that enables a beam is handed to hx_beam with its acquire. A frame
  // whose tiles are all skipped still walks its first round and is acquired
  // here, so hx_beam sees every such frame.
  wire                   frame_beams = |frame_beam_reg[`HX_BEAM_ENABLE_LSB+:`HX_NUM_BEAMS];

  reg                    beam_valid_reg;
  reg  [ `HX_SLOT_W-1:0] beam_slot_reg;
  reg  [ `HX_SLOT_W-1:0] beam_slot2_reg;
  reg  [    `HX_T_W-1:0] beam_t_reg;
  reg  [`HX_GROUP_W-1:0] beam_group_reg;
  reg  [    NUM_ANT-1:0] beam_mask_reg;
  reg                    beam_width_reg;
  reg  [`HX_WALSH_W-1:0] beam_walsh_reg;
  reg  [ `HX_BEAM_W-1:0] beam_fields_reg;

  always @(posedge clk) begin
    if (rst) begin
      beam_valid_reg <= 1'b0;
    end else begin
      beam_valid_reg <= frame_acquire & frame_beams;
    end
  end

  always @(posedge clk) begin
    if (frame_acquire) begin
      beam_slot_reg   <= frame_slot_reg;
      beam_slot2_reg  <= frame_width_reg ? frame_slot2_reg : frame_slot_reg;
      beam_t_reg      <= frame_t_reg;
      beam_group_reg  <= frame_group_reg;
      beam_mask_reg   <= frame_mask_reg;
      beam_width_reg  <= frame_width_reg;
      beam_walsh_reg  <= frame_walsh_reg;
      beam_fields_reg <= frame_beam_reg;
    end
  end

  assign acquire_beam   = beam_valid_reg;
  assign beam_frm_valid = beam_valid_reg;
  assign beam_frm_slot  = beam_slot_reg;
  assign beam_frm_slot2 = beam_slot2_reg;
  assign beam_frm_t     = beam_t_reg;
  assign beam_frm_group = beam_group_reg;
  assign beam_frm_mask  = beam_mask_reg;
  assign beam_frm_width = beam_width_reg;
  assign beam_frm_walsh = beam_walsh_reg;
  assign beam_frm_beam  = beam_fields_reg;

  // --------------------------------------------------------------------------
  // Head flow control
  // --------------------------------------------------------------------------
  // Both flags come from flops in hx_tile and hx_lta. They reach only the
  // head of the operand network, never a stage enable.
  assign head_open      = drain_tail & drain_room;
  assign drain_reserve  = head_reserve;

  // --------------------------------------------------------------------------
  // Stage enables
  // --------------------------------------------------------------------------
  // waiting_reg[s] marks a sample that left stage s-1 in the previous cycle.
  // The lane stage is fed from the operand network's output registers, and
  // every later stage takes the sample exactly one cycle after the stage
  // before it. The enables are not masked by rst. Each engine enters reset
  // one edge after this unit, so the passes in flight must keep moving for
  // that edge, and the engine clears whatever they leave.
  reg [NUM_ENG-1:0] waiting_reg[1:STAGES-1];
  wire [NUM_ENG-1:0] waiting[0:STAGES-1];

  assign waiting[0] = lane_sample;

  genvar s, g;
  generate
    for (s = 1; s < STAGES; s = s + 1) begin : gen_waiting
      assign waiting[s] = waiting_reg[s];

      always @(posedge clk) begin
        if (rst) begin
          waiting_reg[s] <= {NUM_ENG{1'b0}};
        end else begin
          waiting_reg[s] <= waiting[s-1];
        end
      end
    end

    for (g = 0; g < NUM_ENG; g = g + 1) begin : gen_engine
      for (s = 0; s < STAGES; s = s + 1) begin : gen_stage
        assign stage_en[g*STAGES+s] = waiting[s][g];
      end
      assign engine_busy[g] = stage_en[g*STAGES+`HX_STAGE_LANE];
    end
  endgenerate

endmodule
