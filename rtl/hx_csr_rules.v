// ============================================================================
// hx_csr_rules.v : commit refusal rules and the applied values
// ============================================================================
`include "hx_defs.vh"

module hx_csr_rules #(
    parameter NUM_ANT = `HX_BUILD_NUM_ANT
) (
    input  wire                                 clk,
    input  wire                                 rst,
    // Values a START or COMMIT would apply
    input  wire [              `HX_NUM_SUB-1:0] named,
    input  wire [          `HX_SUB_MASKS_W-1:0] shadow_blocks,
    input  wire [                `HX_CFG_W-1:0] shadow_cfg,
    input  wire [                  NUM_ANT-1:0] shadow_enable,
    input  wire [              `HX_WALSH_W-1:0] shadow_walsh,
    input  wire [`HX_WALSH_INDEX_W*NUM_ANT-1:0] shadow_index,
    input  wire                                 tpg_enable,
    input  wire [        `HX_BEAM_BANK_LSB-1:0] shadow_beam,
    input  wire                                 swap,
    // Copies held from the last accepted START or COMMIT
    input  wire [              `HX_NUM_SUB-1:0] held_named,
    input  wire [          `HX_SUB_MASKS_W-1:0] held_blocks,
    input  wire [                `HX_CFG_W-1:0] held_cfg,
    input  wire [                  NUM_ANT-1:0] held_enable,
    input  wire [              `HX_WALSH_W-1:0] held_walsh,
    input  wire [`HX_WALSH_INDEX_W*NUM_ANT-1:0] held_index,
    input  wire [               `HX_BEAM_W-1:0] held_beam,
    // The held copies take force
    input  wire                                 apply,
    // Weight bank in force
    output wire                                 applied_bank,
    // Broken rules 1 to 10 in bits 0 to 9 and rule 12 in bit 10, since
    // hx_ingest decides rule 11
    output wire [                         10:0] broken
);

  localparam NUM_SUB = `HX_NUM_SUB;
  localparam BLOCKS = `HX_MAX_BLOCKS;
  localparam NUM_BLOCKS = NUM_ANT / `HX_ANT_PER_BLOCK;
  localparam PAIRS = BLOCKS / 2;
  localparam MASKS_W = `HX_SUB_MASKS_W;
  localparam GLOBAL_W = `HX_CFG_W - `HX_INTERVAL_W;
  localparam WALSH_W = `HX_WALSH_W;
  localparam INDEX_W = `HX_WALSH_INDEX_W;
  localparam INDICES_W = INDEX_W * NUM_ANT;
  localparam STEP_W = `HX_WALSH_STEP_W;
  localparam BLANK_W = `HX_WALSH_BLANK_W;
  localparam BEAM_CTRL_W = `HX_BEAM_BANK_LSB;

  localparam [BLOCKS-1:0] BUILD_BLOCKS = (1 << NUM_BLOCKS) - 1;
  localparam [MASKS_W-1:0] BLOCKS_RESET = {{(MASKS_W - BLOCKS) {1'b0}}, BUILD_BLOCKS};
  localparam [`HX_GROUP_COUNT_W-1:0] GROUPS_RESET = 1;
  localparam [STEP_W-1:0] MAX_STEP = `HX_WALSH_MAX_STEP;

  // Global fields without the interval, which belongs to subarray 0
  wire [GLOBAL_W-1:0] shadow_global = {
    shadow_cfg[`HX_CFG_GROUPS_LSB+:`HX_GROUP_COUNT_W],
    shadow_cfg[`HX_CFG_WIDTH_LSB],
    shadow_cfg[`HX_CFG_MODE_LSB]
  };
  wire [GLOBAL_W-1:0] held_global = {
    held_cfg[`HX_CFG_GROUPS_LSB+:`HX_GROUP_COUNT_W],
    held_cfg[`HX_CFG_WIDTH_LSB],
    held_cfg[`HX_CFG_MODE_LSB]
  };

  // --------------------------------------------------------------------------
  // Values in force
  // --------------------------------------------------------------------------
  // Kept here rather than taken from hx_ingest, whose values in force trail a
  // pending commit until its first token leaves.
  reg [MASKS_W-1:0] applied_blocks_reg;
  reg [GLOBAL_W-1:0] applied_global_reg;
  reg [NUM_ANT-1:0] applied_enable_reg;
  reg [WALSH_W-1:0] applied_walsh_reg;
  reg [INDICES_W-1:0] applied_index_reg;
  reg [BEAM_CTRL_W-1:0] applied_beam_reg;
  reg applied_bank_reg;

  wire [MASKS_W-1:0] held_result;

  genvar s;
  generate
    for (s = 0; s < NUM_SUB; s = s + 1) begin : g_held
      assign held_result[BLOCKS*s+:BLOCKS] = held_named[s] ? held_blocks[BLOCKS*s+:BLOCKS] :
          applied_blocks_reg[BLOCKS*s+:BLOCKS];
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      applied_blocks_reg <= BLOCKS_RESET;
      applied_global_reg <= {GROUPS_RESET, `HX_WIDTH_4BIT, `HX_MODE_FULL};
      applied_enable_reg <= {NUM_ANT{1'b1}};
      applied_walsh_reg  <= {WALSH_W{1'b0}};
      applied_index_reg  <= {INDICES_W{1'b0}};
      applied_beam_reg   <= {BEAM_CTRL_W{1'b0}};
      applied_bank_reg   <= 1'b0;
    end else if (apply) begin
      applied_blocks_reg <= held_result;
      applied_global_reg <= held_global;
      applied_enable_reg <= held_enable;
      applied_walsh_reg  <= held_walsh;
      applied_index_reg  <= held_index;
      applied_beam_reg   <= held_beam[BEAM_CTRL_W-1:0];
      applied_bank_reg   <= held_beam[`HX_BEAM_BANK_LSB];
    end
  end

  assign applied_bank = applied_bank_reg;

  // --------------------------------------------------------------------------
  // Masks after the commit
  // --------------------------------------------------------------------------
  wire [ BLOCKS-1:0] result      [0:NUM_SUB-1];
  wire [ BLOCKS-1:0] even_blocks [0:NUM_SUB-1];
  wire [ BLOCKS-1:0] odd_blocks  [0:NUM_SUB-1];
  wire [NUM_SUB-1:0] split_pair;
  wire [NUM_SUB-1:0] missing;
  wire [NUM_SUB-1:0] filled;
  wire [ BLOCKS-1:0] kept_blocks;

  generate
    for (s = 0; s < NUM_SUB; s = s + 1) begin : g_sub
      assign result[s] = named[s] ? shadow_blocks[BLOCKS*s+:BLOCKS] :
          applied_blocks_reg[BLOCKS*s+:BLOCKS];

      // Pair m is blocks 2m and 2m+1
      assign even_blocks[s] = result[s] & {PAIRS{2'b01}};
      assign odd_blocks[s] = (result[s] >> 1) & {PAIRS{2'b01}};
      assign split_pair[s] = (even_blocks[s] != odd_blocks[s]);

      assign missing[s] = |(result[s] & ~BUILD_BLOCKS);
      assign filled[s] = |result[s];
    end
  endgenerate

  // Blocks of the subarrays the commit leaves alone
  assign kept_blocks = (named[0] ? {BLOCKS{1'b0}} : applied_blocks_reg[0+:BLOCKS]) |
      (named[1] ? {BLOCKS{1'b0}} : applied_blocks_reg[BLOCKS+:BLOCKS]) |
      (named[2] ? {BLOCKS{1'b0}} : applied_blocks_reg[2*BLOCKS+:BLOCKS]) |
      (named[3] ? {BLOCKS{1'b0}} : applied_blocks_reg[3*BLOCKS+:BLOCKS]);

  // --------------------------------------------------------------------------
  // Walsh comparisons
  // --------------------------------------------------------------------------
  wire [ STEP_W-1:0] shadow_step = shadow_walsh[`HX_WALSH_STEP_LSB+:STEP_W];
  wire [BLANK_W-1:0] shadow_blank = shadow_walsh[`HX_WALSH_BLANK_LSB+:BLANK_W];
  wire               walsh_changed = (shadow_walsh != applied_walsh_reg);
  wire [NUM_ANT-1:0] index_changed;

  // --------------------------------------------------------------------------
  // Rules
  // --------------------------------------------------------------------------
  wire [NUM_ANT-1:0] kept_antennas;
  wire [NUM_ANT-1:0] enable_changed;

  genvar a;
  generate
    for (a = 0; a < NUM_ANT; a = a + 1) begin : g_antenna
      assign kept_antennas[a] = kept_blocks[a/`HX_ANT_PER_BLOCK];
      assign index_changed[a] = (shadow_index[INDEX_W*a+:INDEX_W] !=
                                 applied_index_reg[INDEX_W*a+:INDEX_W]);
    end
  endgenerate

  assign enable_changed = shadow_enable ^ applied_enable_reg;

  assign broken[0] = |((result[0] & result[1]) | (result[0] & result[2]) |
                       (result[0] & result[3]) | (result[1] & result[2]) |
                       (result[1] & result[3]) | (result[2] & result[3]));
  assign broken[1] = (shadow_cfg[`HX_CFG_MODE_LSB] == `HX_MODE_PARALLEL) && |split_pair;
  assign broken[2] = |missing;
  assign broken[3] = !(|filled);
  assign broken[4] = (shadow_global != applied_global_reg) && |kept_blocks;
  assign broken[5] = |(enable_changed & kept_antennas);
  assign broken[6] = shadow_walsh[`HX_WALSH_ENABLE_LSB] &&
      ((shadow_step > MAX_STEP) || ((shadow_blank >> shadow_step) != {BLANK_W{1'b0}}));
  assign broken[7] = walsh_changed && |kept_blocks;
  assign broken[8] = |(index_changed & kept_antennas);
  assign broken[9] = tpg_enable && (walsh_changed || |index_changed);
  assign broken[10] = ((shadow_beam != applied_beam_reg) || swap) && |kept_blocks;

  // Intervals take no part in the rules
  wire unused_interval = ^{
    shadow_cfg[`HX_CFG_INTERVAL_LSB+:`HX_INTERVAL_W], held_cfg[`HX_CFG_INTERVAL_LSB+:`HX_INTERVAL_W]
  };

endmodule
