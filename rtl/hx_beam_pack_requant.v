// ============================================================================
// hx_beam_pack_requant.v : beam sum shift, rounding and saturation
// ============================================================================
`include "hx_defs.vh"

module hx_beam_pack_requant (
    input  wire                                       clk,
    input  wire                                       rst,
    input  wire                                       beat_valid,
    input  wire [                 `HX_BEAM_IDX_W-1:0] beat_beam,
    input  wire                                       beat_last,
    input  wire [2*`HX_BEAM_LANES*`HX_BEAM_ACC_W-1:0] beat_sums,
    input  wire [ `HX_NUM_BEAMS*`HX_BEAM_SHIFT_W-1:0] shifts,
    output wire                                       out_valid,
    output wire                                       out_last,
    output wire [                 `HX_BEAM_IDX_W-1:0] out_beam,
    output wire [2*`HX_BEAM_LANES*`HX_BEAM_OUT_W-1:0] out_data,
    output wire [           `HX_BEAM_SAT_COUNT_W-1:0] out_sat_count
);

  localparam COMPONENTS = 2 * `HX_BEAM_LANES;
  localparam ACC_W = `HX_BEAM_ACC_W;
  localparam BIASED_W = ACC_W + 1;
  localparam SHIFT_W = `HX_BEAM_SHIFT_W;
  localparam OUT_W = `HX_BEAM_OUT_W;
  localparam COUNT_W = `HX_BEAM_SAT_COUNT_W;

  localparam signed [BIASED_W-1:0] OUT_MAX = `HX_BEAM_OUT_MAX;
  localparam signed [BIASED_W-1:0] OUT_MIN = -`HX_BEAM_OUT_MAX;

  // --------------------------------------------------------------------------
  // Stage 1: input beat and its beam's shift
  // --------------------------------------------------------------------------
  reg                        valid1_reg;
  reg                        last1_reg;
  reg [  `HX_BEAM_IDX_W-1:0] beam1_reg;
  reg [         SHIFT_W-1:0] shift1_reg;
  reg [COMPONENTS*ACC_W-1:0] sums1_reg;

  always @(posedge clk) begin
    if (rst) begin
      valid1_reg <= 1'b0;
    end else begin
      valid1_reg <= beat_valid;
    end
  end

  always @(posedge clk) begin
    last1_reg  <= beat_last;
    beam1_reg  <= beat_beam;
    shift1_reg <= shifts[beat_beam*SHIFT_W+:SHIFT_W];
    sums1_reg  <= beat_sums;
  end

  // --------------------------------------------------------------------------
  // Stage 2: rounding bias
  // --------------------------------------------------------------------------
  // Adding half an output step, less one for a negative sum, and then
  // shifting arithmetically rounds the magnitude with ties away from zero.
  reg                            valid2_reg;
  reg                            last2_reg;
  reg  [     `HX_BEAM_IDX_W-1:0] beam2_reg;
  reg  [            SHIFT_W-1:0] shift2_reg;
  reg  [COMPONENTS*BIASED_W-1:0] biased2_reg;

  wire [           BIASED_W-1:0] half_step;

  assign half_step = (shift1_reg == {SHIFT_W{1'b0}}) ? {BIASED_W{1'b0}} :
      ({{(BIASED_W - 1) {1'b0}}, 1'b1} << (shift1_reg - 1'b1));

  genvar component;
  generate
    for (component = 0; component < COMPONENTS; component = component + 1) begin : g_bias
      wire signed [ACC_W-1:0] sum = sums1_reg[component*ACC_W+:ACC_W];
      wire negative = sum[ACC_W-1];
      wire        [BIASED_W-1:0] bias = (negative && shift1_reg != {SHIFT_W{1'b0}}) ?
          half_step - 1'b1 : half_step;

      always @(posedge clk) begin
        biased2_reg[component*BIASED_W+:BIASED_W] <= {sum[ACC_W-1], sum} + bias;
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      valid2_reg <= 1'b0;
    end else begin
      valid2_reg <= valid1_reg;
    end
  end

  always @(posedge clk) begin
    last2_reg  <= last1_reg;
    beam2_reg  <= beam1_reg;
    shift2_reg <= shift1_reg;
  end

  // --------------------------------------------------------------------------
  // Stage 3: shift and saturate
  // --------------------------------------------------------------------------
  reg                        valid3_reg;
  reg                        last3_reg;
  reg [  `HX_BEAM_IDX_W-1:0] beam3_reg;
  reg [COMPONENTS*OUT_W-1:0] data3_reg;
  reg [      COMPONENTS-1:0] saturated3_reg;

  generate
    for (component = 0; component < COMPONENTS; component = component + 1) begin : g_saturate
      wire signed [BIASED_W-1:0] biased = biased2_reg[component*BIASED_W+:BIASED_W];
      wire signed [BIASED_W-1:0] shifted = biased >>> shift2_reg;
      wire                       high = (shifted > OUT_MAX);
      wire                       low = (shifted < OUT_MIN);

      always @(posedge clk) begin
        if (high) begin
          data3_reg[component*OUT_W+:OUT_W] <= OUT_MAX[OUT_W-1:0];
        end else if (low) begin
          data3_reg[component*OUT_W+:OUT_W] <= OUT_MIN[OUT_W-1:0];
        end else begin
          data3_reg[component*OUT_W+:OUT_W] <= shifted[OUT_W-1:0];
        end
        saturated3_reg[component] <= high || low;
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      valid3_reg <= 1'b0;
    end else begin
      valid3_reg <= valid2_reg;
    end
  end

  always @(posedge clk) begin
    last3_reg <= last2_reg;
    beam3_reg <= beam2_reg;
  end

  // --------------------------------------------------------------------------
  // Stage 4: saturation count
  // --------------------------------------------------------------------------
  reg                         valid4_reg;
  reg                         last4_reg;
  reg  [  `HX_BEAM_IDX_W-1:0] beam4_reg;
  reg  [COMPONENTS*OUT_W-1:0] data4_reg;
  reg  [         COUNT_W-1:0] count4_reg;
  wire [         COUNT_W-1:0] count;

  // Adder tree in heap order, leaves last
  wire [         COUNT_W-1:0] count_node [0:2*COMPONENTS-2];

  genvar node;
  generate
    for (node = 0; node < COMPONENTS; node = node + 1) begin : g_count_leaf
      assign count_node[COMPONENTS-1+node] = {{(COUNT_W - 1) {1'b0}}, saturated3_reg[node]};
    end
    for (node = 0; node < COMPONENTS - 1; node = node + 1) begin : g_count_sum
      assign count_node[node] = count_node[2*node+1] + count_node[2*node+2];
    end
  endgenerate

  assign count = count_node[0];

  always @(posedge clk) begin
    if (rst) begin
      valid4_reg <= 1'b0;
      count4_reg <= {COUNT_W{1'b0}};
    end else begin
      valid4_reg <= valid3_reg;
      count4_reg <= valid3_reg ? count : {COUNT_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    last4_reg <= last3_reg;
    beam4_reg <= beam3_reg;
    data4_reg <= data3_reg;
  end

  assign out_valid     = valid4_reg;
  assign out_last      = last4_reg;
  assign out_beam      = beam4_reg;
  assign out_data      = data4_reg;
  assign out_sat_count = count4_reg;

endmodule
