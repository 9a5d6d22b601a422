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
    input  wire                              s_frm_region,
    input  wire                              s_frm_first,
    // Frame buffer slots
    output wire                              acquire,
    output wire [            `HX_SLOT_W-1:0] acquire_slot,
    output wire                              acquire_pair,
    output wire [            `HX_SLOT_W-1:0] acquire_slot2,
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
    output wire [               NUM_ENG-1:0] engine_busy
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam NUM_BLOCKS = 2 * NUM_ANT / `HX_SIG_PER_BLOCK;
  localparam HALF_BLOCKS = NUM_ANT / `HX_SIG_PER_BLOCK;
  localparam TILES_FULL = NUM_BLOCKS * (NUM_BLOCKS + 1) / 2;
  localparam TILES_PARALLEL = HALF_BLOCKS * (HALF_BLOCKS + 1);
  localparam ROUNDS_FULL = (TILES_FULL + NUM_ENG - 1) / NUM_ENG;
  localparam ROUNDS_PARALLEL = (TILES_PARALLEL + NUM_ENG - 1) / NUM_ENG;

  localparam integer CH_PER_FRAME = `HX_CH_PER_FRAME;
  localparam integer CHUNKS_PER_CH = `HX_CHUNKS_PER_CH;
  localparam integer CHUNKS8_PER_CH = `HX_CHUNKS8_PER_CH;
  localparam CHUNK_W = `HX_CHUNK8_W;

  localparam [ROUND_W-1:0] FINAL_ROUND_FULL = ROUNDS_FULL[ROUND_W-1:0] - 1'b1;
  localparam [ROUND_W-1:0] FINAL_ROUND_PARALLEL = ROUNDS_PARALLEL[ROUND_W-1:0] - 1'b1;
  localparam [`HX_CH_W-1:0] FINAL_CH = CH_PER_FRAME[`HX_CH_W-1:0] - 1'b1;
  localparam [CHUNK_W-1:0] FINAL_CHUNK4 = CHUNKS_PER_CH[CHUNK_W-1:0] - 1'b1;
  localparam [CHUNK_W-1:0] FINAL_CHUNK8 = CHUNKS8_PER_CH[CHUNK_W-1:0] - 1'b1;

  localparam STAGES = `HX_NUM_STAGES;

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
  reg                    next_valid_reg;
  reg  [ `HX_SLOT_W-1:0] next_slot_reg;
  reg  [ `HX_SLOT_W-1:0] next_slot2_reg;
  reg                    next_width_reg;
  reg  [`HX_GROUP_W-1:0] next_group_reg;
  reg  [    NUM_ANT-1:0] next_mask_reg;
  reg                    next_mode_reg;
  reg                    next_region_reg;
  reg                    next_first_reg;

  reg                    frame_valid_reg;
  wire                   frame_take = next_valid_reg & ~frame_valid_reg;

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
      next_region_reg <= s_frm_region;
      next_first_reg  <= s_frm_first;
    end
  end

  // --------------------------------------------------------------------------
  // Current frame and position
  // --------------------------------------------------------------------------
  reg  [ `HX_SLOT_W-1:0] frame_slot_reg;
  reg  [ `HX_SLOT_W-1:0] frame_slot2_reg;
  reg                    frame_width_reg;
  reg  [`HX_GROUP_W-1:0] frame_group_reg;
  reg  [    NUM_ANT-1:0] frame_mask_reg;
  reg                    frame_mode_reg;
  reg                    frame_region_reg;
  reg                    frame_first_reg;
  reg                    frame_started_reg;

  reg  [    ROUND_W-1:0] round_reg;
  reg  [   `HX_CH_W-1:0] ch_reg;
  reg  [    CHUNK_W-1:0] chunk_reg;

  reg                    cmd_valid_reg;
  wire                   cmd_load = frame_valid_reg & (~cmd_valid_reg | m_chunk_ready);

  wire [    ROUND_W-1:0] final_round = frame_mode_reg ? FINAL_ROUND_PARALLEL : FINAL_ROUND_FULL;
  wire [    CHUNK_W-1:0] final_chunk = frame_width_reg ? FINAL_CHUNK8 : FINAL_CHUNK4;
  wire [    CHUNK_W-1:0] hold_chunk = frame_width_reg ? HOLD_CHUNK8 : HOLD_CHUNK4;
  wire                   chunk_wrap = (chunk_reg == final_chunk);

  // 8-bit chunks 16 to 31 live in the second slot
  wire                   chunk_upper = frame_width_reg & chunk_reg[CHUNK_W-1];
  wire                   ch_wrap = chunk_wrap & (ch_reg == FINAL_CH);
  wire                   frame_end = ch_wrap & (round_reg == final_round);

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
      frame_region_reg <= next_region_reg;
      frame_first_reg  <= next_first_reg;
    end
  end

  // --------------------------------------------------------------------------
  // Tile table
  // --------------------------------------------------------------------------
  wire [           NUM_ENG-1:0] round_active;
  wire [           NUM_ENG-1:0] round_final;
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
      .active     (round_active),
      .final_round(round_final),
      .tile       (round_tile),
      .row_select (round_row_select),
      .col_select (round_col_select)
  );

  // Unit tag of each engine
  reg [NUM_ENG*`HX_UTAG_W-1:0] round_tag;

  integer e;
  always @(*) begin
    round_tag = {NUM_ENG * `HX_UTAG_W{1'b0}};
    for (e = 0; e < NUM_ENG; e = e + 1) begin
      round_tag[e*`HX_UTAG_W+`HX_UTAG_CH_LSB+:`HX_CH_W] = ch_reg;
      round_tag[e*`HX_UTAG_W+`HX_UTAG_TILE_LSB+:`HX_TILE_W] = round_tile[e*`HX_TILE_W+:`HX_TILE_W];
      round_tag[e*`HX_UTAG_W+`HX_UTAG_GROUP_LSB+:`HX_GROUP_W] = frame_group_reg;
      round_tag[e*`HX_UTAG_W+`HX_UTAG_REGION_LSB] = frame_region_reg;
      round_tag[e*`HX_UTAG_W+`HX_UTAG_FIRST_LSB] = frame_first_reg;
      round_tag[e*`HX_UTAG_W+`HX_UTAG_FRAME_LAST_LSB] = round_final[e] & (ch_reg == FINAL_CH);
      round_tag[e*`HX_UTAG_W+`HX_UTAG_MODE_LSB] = frame_mode_reg;
    end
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

  // --------------------------------------------------------------------------
  // Slot acquire and release
  // --------------------------------------------------------------------------
  // The slots of a frame are acquired with its first command and released in
  // the cycle after the read that carries rd_final. That read is in the
  // second slot of an 8-bit frame, and the first comes back as rd_partner.
  reg                  acquire_reg;
  reg [`HX_SLOT_W-1:0] acquire_slot_reg;
  reg                  acquire_pair_reg;
  reg [`HX_SLOT_W-1:0] acquire_slot2_reg;
  reg                  release_reg;
  reg [`HX_SLOT_W-1:0] release_slot_reg;
  reg                  release_pair_reg;
  reg [`HX_SLOT_W-1:0] release_slot2_reg;

  always @(posedge clk) begin
    if (rst) begin
      acquire_reg <= 1'b0;
      release_reg <= 1'b0;
    end else begin
      acquire_reg <= cmd_load & ~frame_started_reg;
      release_reg <= rd_valid & rd_final;
    end
  end

  always @(posedge clk) begin
    if (cmd_load & ~frame_started_reg) begin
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
  // Head flow control
  // --------------------------------------------------------------------------
  // Both flags come from flops in hx_tile and hx_lta. They reach only the
  // head of the operand network, never a stage enable.
  assign head_open     = drain_tail & drain_room;
  assign drain_reserve = head_reserve;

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
