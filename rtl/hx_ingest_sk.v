// ============================================================================
// hx_ingest_sk.v : spectral-kurtosis sums, thresholds and packet verdict
// ============================================================================
`include "hx_defs.vh"

module hx_ingest_sk (
    input  wire                       clk,
    input  wire                       rst,
    // Payload beats
    input  wire                       beat_valid,
    input  wire [     `HX_AXIS_W-1:0] beat_data,
    input  wire [                5:0] beat_index,
    input  wire                       beat_wide,
    input  wire                       beat_end,
    input  wire                       judge,
    input  wire [`HX_SK_THRESH_W-1:0] lower,
    input  wire [`HX_SK_THRESH_W-1:0] upper,
    // Verdict
    output wire                       verdict_valid,
    output wire                       verdict_pass,
    output wire [   `HX_SK_PAIRS-1:0] verdict_low,
    output wire [   `HX_SK_PAIRS-1:0] verdict_high,
    output wire [   `HX_SK_PAIRS-1:0] verdict_zero
);

  localparam DATA_W = `HX_AXIS_W;
  localparam THRESH_W = `HX_SK_THRESH_W;
  localparam PAIRS = `HX_SK_PAIRS;
  localparam SHIFT = `HX_SK_SHIFT;
  localparam POWER4_W = `HX_SK_POWER4_W;
  localparam POWER8_W = `HX_SK_POWER8_W;
  localparam S1_W = `HX_SK_S1_W;
  localparam S2_W = `HX_SK_S2_W;
  localparam PRODUCT_W = `HX_SK_PRODUCT_W;

  localparam PHASE4_W = $clog2(`HX_BEATS4_PER_CH);
  localparam PHASE8_W = $clog2(`HX_BEATS8_PER_CH);
  localparam CHAN_W = $clog2(`HX_PAYLOAD4_BEATS / `HX_BEATS4_PER_CH);

  localparam BYTES = DATA_W / 8;
  localparam FIELDS = DATA_W / POWER8_W;
  localparam LEAVES = FIELDS / 2;
  localparam COMPONENT_W = 15;
  localparam IMAG_W = 7;
  localparam SQUARE4_W = 2 * POWER4_W - 1;
  localparam SQUARE8_W = 2 * POWER8_W - 1;
  localparam ENTRY1_W = POWER8_W;
  localparam ENTRY2_W = SQUARE8_W;
  localparam BEAT1_W = ENTRY1_W + 4;
  localparam BEAT2_W = ENTRY2_W + 4;
  localparam HALF_W = S1_W / 2;
  localparam SQ_W = 2 * S1_W;
  localparam CROSS_W = S1_W + HALF_W + 2;
  localparam PART_W = 2 * THRESH_W;
  localparam SUM_W = 3 * THRESH_W + 1;
  localparam WORD_W = PRODUCT_W / 2;
  localparam TARGET_PAD = PRODUCT_W - S2_W - SHIFT;

  // Beat stages: input, power, entries, four tree levels
  localparam BEAT_STAGES = 7;
  localparam SUM_STAGE = 6;

  // Cycles from beat_end to the last pair's compare stage
  localparam DONE_CYCLE = 16;
  localparam VALID_DELAY = `HX_SK_LATENCY - DONE_CYCLE;

  localparam EVAL_STAGES = 7;

  // Tag fields of the beat stages
  localparam TAG_W = 5;
  localparam TAG_FIRST = 0;
  localparam TAG_LAST = 1;
  localparam TAG_END = 2;
  localparam TAG_CHAN = 3;

  // Tag fields of the evaluation stages
  localparam EVAL_TAG_W = 6;
  localparam EVAL_POL = 0;
  localparam EVAL_CHAN = 1;
  localparam EVAL_END = 3;
  localparam EVAL_JUDGE = 4;
  localparam EVAL_ZERO = 5;

  genvar i;
  genvar p;
  genvar r;
  integer stage;
  integer pol;
  integer step;

  // --------------------------------------------------------------------------
  // Beat control
  // --------------------------------------------------------------------------
  wire [PHASE8_W-1:0] phase8 = beat_index[PHASE8_W-1:0];
  wire [PHASE4_W-1:0] phase4 = beat_index[PHASE4_W-1:0];
  wire in_first = beat_wide ? (phase8 == {PHASE8_W{1'b0}}) : (phase4 == {PHASE4_W{1'b0}});
  wire in_last = beat_wide ? (phase8 == {PHASE8_W{1'b1}}) : (phase4 == {PHASE4_W{1'b1}});
  wire [CHAN_W-1:0] in_chan = beat_wide ? beat_index[PHASE8_W+:CHAN_W] : beat_index[PHASE4_W+:CHAN_W];

  reg [BEAT_STAGES-1:0] stage_valid_reg;
  reg [TAG_W-1:0] stage_tag_reg[0:BEAT_STAGES-1];

  always @(posedge clk) begin
    if (rst) begin
      stage_valid_reg <= {BEAT_STAGES{1'b0}};
    end else begin
      stage_valid_reg <= {stage_valid_reg[BEAT_STAGES-2:0], beat_valid};
    end
  end

  always @(posedge clk) begin
    stage_tag_reg[0] <= {in_chan, beat_end, in_last, in_first};
    for (stage = 1; stage < BEAT_STAGES; stage = stage + 1) begin
      stage_tag_reg[stage] <= stage_tag_reg[stage-1];
    end
  end

  // Packet values, taken at each channel's last beat. The channel hold copies
  // them eight cycles later, at the edge where the next channel's capture can
  // land at the earliest, so the copy still sees this channel's values.
  reg                judge_reg;
  reg [THRESH_W-1:0] lower_reg;
  reg [THRESH_W-1:0] upper_reg;

  always @(posedge clk) begin
    if (beat_valid && (in_last || beat_end)) begin
      judge_reg <= judge;
      lower_reg <= lower;
      upper_reg <= upper;
    end
  end

  // --------------------------------------------------------------------------
  // Input register
  // --------------------------------------------------------------------------
  reg [DATA_W-1:0] data_reg;
  reg              data_wide_reg;
  reg              power_wide_reg;

  always @(posedge clk) begin
    data_reg       <= beat_data;
    data_wide_reg  <= beat_wide;
    power_wide_reg <= data_wide_reg;
  end

  // --------------------------------------------------------------------------
  // Sample power
  // --------------------------------------------------------------------------
  // The real-part squarers serve both widths, with a 4-bit part sign-extended.
  wire                   power_wide = data_wide_reg;
  wire [COMPONENT_W-1:0] component_square           [0:BYTES-1];
  wire [   POWER4_W-1:0] power4                     [0:BYTES-1];
  reg  [     DATA_W-1:0] power_reg;

  generate
    for (i = 0; i < BYTES; i = i + 1) begin : g_component
      wire [7:0] byte_value = data_reg[8*i+:8];
      wire signed [7:0] operand = power_wide ? byte_value : {{4{byte_value[7]}}, byte_value[7:4]};
      wire signed [3:0] imag = byte_value[3:0];
      wire [IMAG_W-1:0] imag_square = imag * imag;

      assign component_square[i] = operand * operand;
      assign power4[i] = component_square[i][POWER4_W-1:0] + {1'b0, imag_square};
    end

    for (i = 0; i < FIELDS; i = i + 1) begin : g_power
      wire [POWER8_W-1:0] power8 = {1'b0, component_square[2*i]} + {1'b0, component_square[2*i+1]};

      always @(posedge clk) begin
        power_reg[POWER8_W*i+:POWER8_W] <= power_wide ? power8 : {power4[2*i+1], power4[2*i]};
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Power squares
  // --------------------------------------------------------------------------
  // Entry j holds polarization j mod 2. At 4 bits it pairs samples 4q+p and
  // 4q+2+p (q = j / 2), at 8 bits it is sample j.
  wire                entry_wide = power_wide_reg;
  reg  [ENTRY1_W-1:0] entry1_reg                  [0:FIELDS-1];
  reg  [ENTRY2_W-1:0] entry2_reg                  [0:FIELDS-1];

  generate
    for (i = 0; i < FIELDS; i = i + 1) begin : g_entry
      localparam FIRST = 4 * (i / 2) + (i % 2);
      localparam SECOND = FIRST + 2;

      wire [POWER8_W-1:0] power8 = power_reg[POWER8_W*i+:POWER8_W];
      wire [POWER4_W-1:0] power_first = power_reg[POWER4_W*FIRST+:POWER4_W];
      wire [POWER4_W-1:0] power_second = power_reg[POWER4_W*SECOND+:POWER4_W];

      wire [SQUARE8_W-1:0] square8 =
          {{(SQUARE8_W - POWER8_W) {1'b0}}, power8} * {{(SQUARE8_W - POWER8_W) {1'b0}}, power8};
      wire [SQUARE4_W-1:0] square_first =
          {{(SQUARE4_W - POWER4_W) {1'b0}}, power_first} *
          {{(SQUARE4_W - POWER4_W) {1'b0}}, power_first};
      wire [SQUARE4_W-1:0] square_second =
          {{(SQUARE4_W - POWER4_W) {1'b0}}, power_second} *
          {{(SQUARE4_W - POWER4_W) {1'b0}}, power_second};
      wire [POWER4_W:0] sum4 = {1'b0, power_first} + {1'b0, power_second};
      wire [SQUARE4_W:0] square_sum4 = {1'b0, square_first} + {1'b0, square_second};

      always @(posedge clk) begin
        entry1_reg[i] <= entry_wide ? power8 : {{(ENTRY1_W - POWER4_W - 1) {1'b0}}, sum4};
        entry2_reg[i] <= entry_wide ? square8 : {{(ENTRY2_W - SQUARE4_W - 1) {1'b0}}, square_sum4};
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Adder trees
  // --------------------------------------------------------------------------
  // One level per stage, polarization p in the upper or lower half of a level
  reg [ENTRY1_W:0] level1_s1_reg[0:LEAVES-1];
  reg [ENTRY2_W:0] level1_s2_reg[0:LEAVES-1];
  reg [ENTRY1_W+1:0] level2_s1_reg[0:LEAVES/2-1];
  reg [ENTRY2_W+1:0] level2_s2_reg[0:LEAVES/2-1];
  reg [ENTRY1_W+2:0] level3_s1_reg[0:LEAVES/4-1];
  reg [ENTRY2_W+2:0] level3_s2_reg[0:LEAVES/4-1];
  reg [BEAT1_W-1:0] beat_s1_reg[0:1];
  reg [BEAT2_W-1:0] beat_s2_reg[0:1];

  generate
    for (p = 0; p < 2; p = p + 1) begin : g_tree
      for (r = 0; r < LEAVES / 2; r = r + 1) begin : g_level1
        always @(posedge clk) begin
          level1_s1_reg[p*LEAVES/2+r] <= {1'b0, entry1_reg[4*r+p]} + {1'b0, entry1_reg[4*r+2+p]};
          level1_s2_reg[p*LEAVES/2+r] <= {1'b0, entry2_reg[4*r+p]} + {1'b0, entry2_reg[4*r+2+p]};
        end
      end

      for (r = 0; r < LEAVES / 4; r = r + 1) begin : g_level2
        localparam BASE = p * LEAVES / 2 + 2 * r;
        always @(posedge clk) begin
          level2_s1_reg[p*LEAVES/4+r] <= {1'b0, level1_s1_reg[BASE]} + {1'b0, level1_s1_reg[BASE+1]};
          level2_s2_reg[p*LEAVES/4+r] <= {1'b0, level1_s2_reg[BASE]} + {1'b0, level1_s2_reg[BASE+1]};
        end
      end

      for (r = 0; r < LEAVES / 8; r = r + 1) begin : g_level3
        localparam BASE = p * LEAVES / 4 + 2 * r;
        always @(posedge clk) begin
          level3_s1_reg[p*LEAVES/8+r] <= {1'b0, level2_s1_reg[BASE]} + {1'b0, level2_s1_reg[BASE+1]};
          level3_s2_reg[p*LEAVES/8+r] <= {1'b0, level2_s2_reg[BASE]} + {1'b0, level2_s2_reg[BASE+1]};
        end
      end

      always @(posedge clk) begin
        beat_s1_reg[p] <= {1'b0, level3_s1_reg[2*p]} + {1'b0, level3_s1_reg[2*p+1]};
        beat_s2_reg[p] <= {1'b0, level3_s2_reg[2*p]} + {1'b0, level3_s2_reg[2*p+1]};
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Channel sums
  // --------------------------------------------------------------------------
  wire              sum_valid = stage_valid_reg[SUM_STAGE];
  wire [ TAG_W-1:0] sum_tag = stage_tag_reg[SUM_STAGE];

  reg  [  S1_W-1:0] s1_reg                                 [0:1];
  reg  [  S2_W-1:0] s2_reg                                 [0:1];
  reg               channel_done_reg;
  reg  [CHAN_W-1:0] channel_reg;
  reg               channel_end_reg;

  always @(posedge clk) begin
    if (rst) begin
      channel_done_reg <= 1'b0;
    end else begin
      channel_done_reg <= sum_valid && (sum_tag[TAG_LAST] || sum_tag[TAG_END]);
    end
  end

  always @(posedge clk) begin
    if (sum_valid) begin
      for (pol = 0; pol < 2; pol = pol + 1) begin
        if (sum_tag[TAG_FIRST]) begin
          s1_reg[pol] <= {{(S1_W - BEAT1_W) {1'b0}}, beat_s1_reg[pol]};
          s2_reg[pol] <= {{(S2_W - BEAT2_W) {1'b0}}, beat_s2_reg[pol]};
        end else begin
          s1_reg[pol] <= s1_reg[pol] + {{(S1_W - BEAT1_W) {1'b0}}, beat_s1_reg[pol]};
          s2_reg[pol] <= s2_reg[pol] + {{(S2_W - BEAT2_W) {1'b0}}, beat_s2_reg[pol]};
        end
      end
      channel_reg     <= sum_tag[TAG_CHAN+:CHAN_W];
      channel_end_reg <= sum_tag[TAG_END];
    end
  end

  // Channel hold. Polarization 0 enters the evaluation straight from the sums
  // and polarization 1 one cycle later from here. The hold is read until the
  // compare of polarization 1, six cycles after it is loaded, and the next
  // channel cannot reload it sooner than eight cycles after.
  reg                hold_pending_reg;
  reg [    S1_W-1:0] hold_s1_reg;
  reg [    S2_W-1:0] hold_s2_reg      [0:1];
  reg [  CHAN_W-1:0] hold_channel_reg;
  reg                hold_end_reg;
  reg                hold_judge_reg;
  reg [THRESH_W-1:0] hold_lower_reg;
  reg [THRESH_W-1:0] hold_upper_reg;

  always @(posedge clk) begin
    if (rst) begin
      hold_pending_reg <= 1'b0;
    end else begin
      hold_pending_reg <= channel_done_reg;
    end
  end

  always @(posedge clk) begin
    if (channel_done_reg) begin
      hold_s1_reg      <= s1_reg[1];
      hold_s2_reg[0]   <= s2_reg[0];
      hold_s2_reg[1]   <= s2_reg[1];
      hold_channel_reg <= channel_reg;
      hold_end_reg     <= channel_end_reg;
      hold_judge_reg   <= judge_reg;
      hold_lower_reg   <= lower_reg;
      hold_upper_reg   <= upper_reg;
    end
  end

  // --------------------------------------------------------------------------
  // Evaluation, one polarization per cycle
  // --------------------------------------------------------------------------
  wire issue_valid = channel_done_reg || hold_pending_reg;
  wire [S1_W-1:0] issue_s1 = channel_done_reg ? s1_reg[0] : hold_s1_reg;
  wire [EVAL_TAG_W-1:0] issue_tag = channel_done_reg ?
      {(s1_reg[0] == {S1_W{1'b0}}), judge_reg, channel_end_reg, channel_reg, 1'b0} :
      {(hold_s1_reg == {S1_W{1'b0}}), hold_judge_reg, hold_end_reg, hold_channel_reg, 1'b1};

  reg [EVAL_STAGES-1:0] eval_valid_reg;
  reg [EVAL_TAG_W-1:0] eval_tag_reg[0:EVAL_STAGES-1];

  always @(posedge clk) begin
    if (rst) begin
      eval_valid_reg <= {EVAL_STAGES{1'b0}};
    end else begin
      eval_valid_reg <= {eval_valid_reg[EVAL_STAGES-2:0], issue_valid};
    end
  end

  always @(posedge clk) begin
    eval_tag_reg[0] <= issue_tag;
    for (step = 1; step < EVAL_STAGES; step = step + 1) begin
      eval_tag_reg[step] <= eval_tag_reg[step-1];
    end
  end

  // S1 squared from three 12 by 12 partial products
  wire [HALF_W-1:0] s1_high = issue_s1[S1_W-1:HALF_W];
  wire [HALF_W-1:0] s1_low = issue_s1[HALF_W-1:0];

  reg  [  S1_W-1:0] high_high_reg;
  reg  [  S1_W-1:0] high_low_reg;
  reg  [  S1_W-1:0] low_low_reg;

  always @(posedge clk) begin
    high_high_reg <= {{HALF_W{1'b0}}, s1_high} * {{HALF_W{1'b0}}, s1_high};
    high_low_reg  <= {{HALF_W{1'b0}}, s1_high} * {{HALF_W{1'b0}}, s1_low};
    low_low_reg   <= {{HALF_W{1'b0}}, s1_low} * {{HALF_W{1'b0}}, s1_low};
  end

  // Cross term: 2 * high * low * 2^12 + low^2
  reg [S1_W-1:0] high_high2_reg;
  reg [CROSS_W-1:0] cross_reg;

  always @(posedge clk) begin
    high_high2_reg <= high_high_reg;
    cross_reg <= {
      {1'b0, high_low_reg} + {{(HALF_W + 2) {1'b0}}, low_low_reg[S1_W-1:HALF_W+1]},
      low_low_reg[HALF_W:0]
    };
  end

  reg [SQ_W-1:0] square_reg;

  always @(posedge clk) begin
    square_reg <= {
      high_high2_reg + {{(SQ_W - CROSS_W) {1'b0}}, cross_reg[CROSS_W-1:S1_W]}, cross_reg[S1_W-1:0]
    };
  end

  // Threshold products from three 16 by 16 partial products each
  wire [THRESH_W-1:0] square_part[0:2];
  reg [PART_W-1:0] lower_part_reg[0:2];
  reg [PART_W-1:0] upper_part_reg[0:2];

  generate
    for (i = 0; i < 3; i = i + 1) begin : g_part
      assign square_part[i] = square_reg[THRESH_W*i+:THRESH_W];

      always @(posedge clk) begin
        lower_part_reg[i] <= {{THRESH_W{1'b0}}, hold_lower_reg} * {{THRESH_W{1'b0}}, square_part[i]};
        upper_part_reg[i] <= {{THRESH_W{1'b0}}, hold_upper_reg} * {{THRESH_W{1'b0}}, square_part[i]};
      end
    end
  endgenerate

  reg [ SUM_W-1:0] lower_sum_reg;
  reg [ SUM_W-1:0] upper_sum_reg;
  reg [PART_W-1:0] lower_top_reg;
  reg [PART_W-1:0] upper_top_reg;

  always @(posedge clk) begin
    lower_sum_reg <= {
      {1'b0, lower_part_reg[1]} + {{(THRESH_W + 1) {1'b0}}, lower_part_reg[0][PART_W-1:THRESH_W]},
      lower_part_reg[0][THRESH_W-1:0]
    };
    upper_sum_reg <= {
      {1'b0, upper_part_reg[1]} + {{(THRESH_W + 1) {1'b0}}, upper_part_reg[0][PART_W-1:THRESH_W]},
      upper_part_reg[0][THRESH_W-1:0]
    };
    lower_top_reg <= lower_part_reg[2];
    upper_top_reg <= upper_part_reg[2];
  end

  reg [PRODUCT_W-1:0] lower_product_reg;
  reg [PRODUCT_W-1:0] upper_product_reg;

  always @(posedge clk) begin
    lower_product_reg <= {
      lower_top_reg + {{(PRODUCT_W - SUM_W) {1'b0}}, lower_sum_reg[SUM_W-1:WORD_W]},
      lower_sum_reg[WORD_W-1:0]
    };
    upper_product_reg <= {
      upper_top_reg + {{(PRODUCT_W - SUM_W) {1'b0}}, upper_sum_reg[SUM_W-1:WORD_W]},
      upper_sum_reg[WORD_W-1:0]
    };
  end

  // Compares in 32-bit halves
  wire                 compare_pol = eval_tag_reg[EVAL_STAGES-2][EVAL_POL];
  wire [PRODUCT_W-1:0] target = {{TARGET_PAD{1'b0}}, hold_s2_reg[compare_pol], {SHIFT{1'b0}}};

  wire [   WORD_W-1:0] target_high = target[PRODUCT_W-1:WORD_W];
  wire [   WORD_W-1:0] target_low = target[WORD_W-1:0];
  wire [   WORD_W-1:0] lower_high = lower_product_reg[PRODUCT_W-1:WORD_W];
  wire [   WORD_W-1:0] lower_low = lower_product_reg[WORD_W-1:0];
  wire [   WORD_W-1:0] upper_high = upper_product_reg[PRODUCT_W-1:WORD_W];
  wire [   WORD_W-1:0] upper_low = upper_product_reg[WORD_W-1:0];

  reg                  lower_high_above_reg;
  reg                  lower_high_equal_reg;
  reg                  lower_low_above_reg;
  reg                  upper_high_below_reg;
  reg                  upper_high_equal_reg;
  reg                  upper_low_below_reg;

  always @(posedge clk) begin
    lower_high_above_reg <= lower_high > target_high;
    lower_high_equal_reg <= lower_high == target_high;
    lower_low_above_reg  <= lower_low > target_low;
    upper_high_below_reg <= upper_high < target_high;
    upper_high_equal_reg <= upper_high == target_high;
    upper_low_below_reg  <= upper_low < target_low;
  end

  // --------------------------------------------------------------------------
  // Verdict
  // --------------------------------------------------------------------------
  wire pair_valid = eval_valid_reg[EVAL_STAGES-1];
  wire [EVAL_TAG_W-1:0] pair_tag = eval_tag_reg[EVAL_STAGES-1];
  wire [CHAN_W:0] pair_index = {pair_tag[EVAL_CHAN+:CHAN_W], pair_tag[EVAL_POL]};
  wire pair_low = lower_high_above_reg || (lower_high_equal_reg && lower_low_above_reg);
  wire pair_high = upper_high_below_reg || (upper_high_equal_reg && upper_low_below_reg);
  wire pair_zero = pair_tag[EVAL_ZERO];
  wire pair_done = pair_valid && pair_tag[EVAL_POL] && pair_tag[EVAL_END];

  reg [PAIRS-1:0] low_reg;
  reg [PAIRS-1:0] high_reg;
  reg [PAIRS-1:0] zero_reg;
  reg [PAIRS-1:0] low_next;
  reg [PAIRS-1:0] high_next;
  reg [PAIRS-1:0] zero_next;

  always @(*) begin
    low_next              = low_reg;
    high_next             = high_reg;
    zero_next             = zero_reg;
    low_next[pair_index]  = pair_low;
    high_next[pair_index] = pair_high;
    zero_next[pair_index] = pair_zero;
  end

  always @(posedge clk) begin
    if (pair_valid) begin
      low_reg  <= low_next;
      high_reg <= high_next;
      zero_reg <= zero_next;
    end
  end

  // The pair vectors and the pass bit are loaded early and held, and only the
  // valid pulse is delayed to the specified latency.
  reg                   verdict_pass_reg;
  reg [      PAIRS-1:0] verdict_low_reg;
  reg [      PAIRS-1:0] verdict_high_reg;
  reg [      PAIRS-1:0] verdict_zero_reg;
  reg [VALID_DELAY-1:0] verdict_delay_reg;

  always @(posedge clk) begin
    if (pair_done) begin
      verdict_pass_reg <= !pair_tag[EVAL_JUDGE] || !(|{low_next, high_next, zero_next});
      verdict_low_reg  <= low_next;
      verdict_high_reg <= high_next;
      verdict_zero_reg <= zero_next;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      verdict_delay_reg <= {VALID_DELAY{1'b0}};
    end else begin
      verdict_delay_reg <= {verdict_delay_reg[VALID_DELAY-2:0], pair_done};
    end
  end

  assign verdict_valid = verdict_delay_reg[VALID_DELAY-1];
  assign verdict_pass  = verdict_pass_reg;
  assign verdict_low   = verdict_low_reg;
  assign verdict_high  = verdict_high_reg;
  assign verdict_zero  = verdict_zero_reg;

endmodule
