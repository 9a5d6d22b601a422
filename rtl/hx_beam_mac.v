// ============================================================================
// hx_beam_mac.v : beam lanes, products, accumulators and beats
// ============================================================================
`include "hx_defs.vh"

module hx_beam_mac #(
    parameter BEAMS = `HX_NUM_BEAMS
) (
    input  wire                                                  clk,
    input  wire                                                  rst,
    // Pass constants
    input  wire                                                  width,
    input  wire [                             `HX_NUM_BEAMS-1:0] enable,
    // Words
    input  wire                                                  word_valid,
    input  wire                                                  word_set,
    input  wire                                                  word_first,
    input  wire                                                  word_last,
    input  wire                                                  word_final,
    input  wire                                                  word_present,
    input  wire [                          `HX_FTBUF_WORD_W-1:0] word_data,
    input  wire [                           `HX_CHUNK_TIMES-1:0] word_sign,
    input  wire [                           `HX_CHUNK_TIMES-1:0] word_blank,
    input  wire [`HX_NUM_BEAMS*`HX_POLS*2*`HX_BEAM_WEIGHT_W-1:0] word_weights,
    // Beats
    output wire                                                  beat_valid,
    output wire [                            `HX_BEAM_IDX_W-1:0] beat_beam,
    output wire                                                  beat_last,
    output wire [           2*`HX_BEAM_LANES*`HX_BEAM_ACC_W-1:0] beat_sums
);

  localparam LANES = `HX_BEAM_LANES;
  localparam OP_W = `HX_OPERAND_W;
  localparam WEIGHT_W = `HX_BEAM_WEIGHT_W;
  localparam PRODUCT_W = OP_W + WEIGHT_W;
  localparam COMBINED_W = PRODUCT_W + 1;
  localparam ACC_W = `HX_BEAM_ACC_W;
  localparam SUMS_W = 2 * LANES * ACC_W;
  localparam BEAM_WEIGHTS_W = `HX_POLS * 2 * WEIGHT_W;
  localparam WEIGHTS_W = `HX_NUM_BEAMS * BEAM_WEIGHTS_W;

  // --------------------------------------------------------------------------
  // Operand stage
  // --------------------------------------------------------------------------
  // At 4 bits lane l is byte l (time l / 2, polarization l % 2). At 8 bits
  // lane l = 2 (2m + p) + n is the high (n = 0) or low (n = 1) nibble of time
  // m, polarization p, from bytes 4m + 2p (real) and 4m + 2p + 1 (imaginary).
  // A lane loads only with a word of a present antenna, so the operands of
  // absent antennas hold.
  reg                  op_valid_reg;
  reg                  op_set_reg;
  reg                  op_first_reg;
  reg                  op_last_reg;
  reg                  op_final_reg;
  reg                  op_present_reg;
  reg  [WEIGHTS_W-1:0] weight_reg;

  wire                 load = word_valid & word_present;

  always @(posedge clk) begin
    if (rst) begin
      op_valid_reg <= 1'b0;
    end else begin
      op_valid_reg <= word_valid;
    end
  end

  always @(posedge clk) begin
    if (word_valid) begin
      op_set_reg     <= word_set;
      op_first_reg   <= word_first;
      op_last_reg    <= word_last;
      op_final_reg   <= word_final;
      op_present_reg <= word_present;
    end
    if (load) begin
      weight_reg <= word_weights;
    end
  end

  // Negated exactly as the engines' operands: -8 becomes +8, and at 8 bits
  // each nibble is negated on its own, so -x = 16 (-h) + (-l).
  function automatic [OP_W-1:0] demodulate;
    input [OP_W-1:0] part;
    input negate;
    input blanked;
    begin
      if (blanked) begin
        demodulate = {OP_W{1'b0}};
      end else begin
        demodulate = (part ^ {OP_W{negate}}) + {{(OP_W - 1) {1'b0}}, negate};
      end
    end
  endfunction

  wire [LANES*OP_W-1:0] op_re;
  wire [LANES*OP_W-1:0] op_im;

  genvar l;
  genvar b;
  genvar s;
  generate
    for (l = 0; l < LANES; l = l + 1) begin : gen_operand
      localparam TIME4 = l / 2;
      localparam TIME8 = l / 4;
      localparam PAIR8 = l / 2;
      localparam LOW = l % 2;

      wire [7:0] byte4 = word_data[8*l+:8];
      wire [7:0] real8 = word_data[16*PAIR8+:8];
      wire [7:0] imag8 = word_data[16*PAIR8+8+:8];
      wire [OP_W-1:0] real8_part = (LOW != 0) ? {1'b0, real8[3:0]} : {real8[7], real8[7:4]};
      wire [OP_W-1:0] imag8_part = (LOW != 0) ? {1'b0, imag8[3:0]} : {imag8[7], imag8[7:4]};
      wire [OP_W-1:0] real_part = width ? real8_part : {byte4[7], byte4[7:4]};
      wire [OP_W-1:0] imag_part = width ? imag8_part : {byte4[3], byte4[3:0]};
      wire negate = width ? word_sign[TIME8] : word_sign[TIME4];
      wire blanked = width ? word_blank[TIME8] : word_blank[TIME4];

      wire [OP_W-1:0] real_operand = demodulate(real_part, negate, blanked);
      wire [OP_W-1:0] imag_operand = demodulate(imag_part, negate, blanked);

      reg [OP_W-1:0] re_reg;
      reg [OP_W-1:0] im_reg;

      always @(posedge clk) begin
        if (load) begin
          re_reg <= real_operand;
          im_reg <= imag_operand;
        end
      end

      assign op_re[l*OP_W+:OP_W] = re_reg;
      assign op_im[l*OP_W+:OP_W] = im_reg;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Tags of the multiply, combine and accumulate stages
  // --------------------------------------------------------------------------
  reg mul_valid_reg;
  reg mul_set_reg;
  reg mul_first_reg;
  reg mul_last_reg;
  reg mul_final_reg;
  reg mul_present_reg;
  reg sum_valid_reg;
  reg sum_set_reg;
  reg sum_first_reg;
  reg sum_last_reg;
  reg sum_final_reg;
  reg sum_present_reg;
  reg acc_last_reg;
  reg acc_set_reg;
  reg acc_final_reg;

  always @(posedge clk) begin
    if (rst) begin
      mul_valid_reg <= 1'b0;
      sum_valid_reg <= 1'b0;
      acc_last_reg  <= 1'b0;
    end else begin
      mul_valid_reg <= op_valid_reg;
      sum_valid_reg <= mul_valid_reg;
      acc_last_reg  <= sum_valid_reg & sum_last_reg;
    end
  end

  always @(posedge clk) begin
    if (op_valid_reg) begin
      mul_set_reg     <= op_set_reg;
      mul_first_reg   <= op_first_reg;
      mul_last_reg    <= op_last_reg;
      mul_final_reg   <= op_final_reg;
      mul_present_reg <= op_present_reg;
    end
    if (mul_valid_reg) begin
      sum_set_reg     <= mul_set_reg;
      sum_first_reg   <= mul_first_reg;
      sum_last_reg    <= mul_last_reg;
      sum_final_reg   <= mul_final_reg;
      sum_present_reg <= mul_present_reg;
    end
    if (sum_valid_reg) begin
      acc_set_reg   <= sum_set_reg;
      acc_final_reg <= sum_final_reg;
    end
  end

  wire mul_load = op_valid_reg & op_present_reg;
  wire sum_load = mul_valid_reg & mul_present_reg;

  // --------------------------------------------------------------------------
  // Products and accumulators
  // --------------------------------------------------------------------------
  // Component q = 2 l + r of a beam's sums is lane l, part r. The first word
  // of a chunk loads its set, so a set needs no clearing between pairs.
  wire [2*`HX_NUM_BEAMS*SUMS_W-1:0] acc_sums;

  generate
    for (b = 0; b < `HX_NUM_BEAMS; b = b + 1) begin : gen_beam
      if (b < BEAMS) begin : gen_used
        for (l = 0; l < LANES; l = l + 1) begin : gen_lane
          // Polarization of the lane at 4 and at 8 bits
          localparam POL4 = l % 2;
          localparam POL8 = (l / 2) % 2;

          localparam WEIGHT4 = b * BEAM_WEIGHTS_W + POL4 * 2 * WEIGHT_W;
          localparam WEIGHT8 = b * BEAM_WEIGHTS_W + POL8 * 2 * WEIGHT_W;

          wire [2*WEIGHT_W-1:0] weight4 = weight_reg[WEIGHT4+:2*WEIGHT_W];
          wire [2*WEIGHT_W-1:0] weight8 = weight_reg[WEIGHT8+:2*WEIGHT_W];
          wire [2*WEIGHT_W-1:0] weight = width ? weight8 : weight4;
          wire signed [WEIGHT_W-1:0] weight_re = weight[WEIGHT_W-1:0];
          wire signed [WEIGHT_W-1:0] weight_im = weight[2*WEIGHT_W-1:WEIGHT_W];
          wire signed [OP_W-1:0] x_re = op_re[l*OP_W+:OP_W];
          wire signed [OP_W-1:0] x_im = op_im[l*OP_W+:OP_W];

          // Multiply
          reg signed [PRODUCT_W-1:0] re_re_reg;
          reg signed [PRODUCT_W-1:0] im_im_reg;
          reg signed [PRODUCT_W-1:0] re_im_reg;
          reg signed [PRODUCT_W-1:0] im_re_reg;

          always @(posedge clk) begin
            if (mul_load) begin
              re_re_reg <= x_re * weight_re;
              im_im_reg <= x_im * weight_im;
              re_im_reg <= x_re * weight_im;
              im_re_reg <= x_im * weight_re;
            end
          end

          // Complex combine
          reg signed [COMBINED_W-1:0] sum_re_reg;
          reg signed [COMBINED_W-1:0] sum_im_reg;

          always @(posedge clk) begin
            if (sum_load) begin
              sum_re_reg <= re_re_reg - im_im_reg;
              sum_im_reg <= re_im_reg + im_re_reg;
            end
          end

          wire [ACC_W-1:0] add_re = {{(ACC_W - COMBINED_W) {sum_re_reg[COMBINED_W-1]}}, sum_re_reg};
          wire [ACC_W-1:0] add_im = {{(ACC_W - COMBINED_W) {sum_im_reg[COMBINED_W-1]}}, sum_im_reg};

          // Accumulate
          for (s = 0; s < 2; s = s + 1) begin : gen_set
            reg [ACC_W-1:0] acc_re_reg;
            reg [ACC_W-1:0] acc_im_reg;

            wire hit = sum_valid_reg & (sum_set_reg == s) & (sum_first_reg | sum_present_reg);
            wire [ACC_W-1:0] base_re = sum_first_reg ? {ACC_W{1'b0}} : acc_re_reg;
            wire [ACC_W-1:0] base_im = sum_first_reg ? {ACC_W{1'b0}} : acc_im_reg;

            always @(posedge clk) begin
              if (hit) begin
                acc_re_reg <= base_re + (sum_present_reg ? add_re : {ACC_W{1'b0}});
                acc_im_reg <= base_im + (sum_present_reg ? add_im : {ACC_W{1'b0}});
              end
            end

            assign acc_sums[(s*`HX_NUM_BEAMS+b)*SUMS_W+2*l*ACC_W+:2*ACC_W] = {
              acc_im_reg, acc_re_reg
            };
          end
        end
      end else begin : gen_unused
        assign acc_sums[b*SUMS_W+:SUMS_W] = {SUMS_W{1'b0}};
        assign acc_sums[(`HX_NUM_BEAMS+b)*SUMS_W+:SUMS_W] = {SUMS_W{1'b0}};
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Holding registers
  // --------------------------------------------------------------------------
  // A set's sums are copied here in the cycle after its last word, because
  // the next pair's first words reach the accumulators before the finished
  // pair's beats have left. At 8 bits the copy combines the nibble lanes,
  // component 2j + r = 16 lane 2j + lane 2j + 1, j = 2m + p.
  reg  [                       1:0] hold_full_reg;
  reg                               hold_final_reg;
  wire [2*`HX_NUM_BEAMS*SUMS_W-1:0] hold_sums;

  generate
    for (s = 0; s < 2; s = s + 1) begin : gen_hold_set
      for (b = 0; b < `HX_NUM_BEAMS; b = b + 1) begin : gen_hold_beam
        if (b < BEAMS) begin : gen_used
          wire [SUMS_W-1:0] sums = acc_sums[(s*`HX_NUM_BEAMS+b)*SUMS_W+:SUMS_W];
          wire [SUMS_W-1:0] combined;
          reg  [SUMS_W-1:0] hold_reg;

          genvar q;
          for (q = 0; q < LANES; q = q + 1) begin : gen_component
            localparam PART = q % 2;
            localparam HIGH = 2 * (q - PART) + PART;
            localparam LOW = HIGH + 2;

            assign combined[q*ACC_W+:ACC_W] = {sums[HIGH*ACC_W+:ACC_W-4], 4'b0000} +
                sums[LOW*ACC_W+:ACC_W];
          end
          assign combined[SUMS_W-1:LANES*ACC_W] = {(SUMS_W - LANES * ACC_W) {1'b0}};

          always @(posedge clk) begin
            if (acc_last_reg & (acc_set_reg == s)) begin
              hold_reg <= width ? combined : sums;
            end
          end

          assign hold_sums[(s*`HX_NUM_BEAMS+b)*SUMS_W+:SUMS_W] = hold_reg;
        end else begin : gen_unused
          assign hold_sums[(s*`HX_NUM_BEAMS+b)*SUMS_W+:SUMS_W] = {SUMS_W{1'b0}};
        end
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Beats
  // --------------------------------------------------------------------------
  // Once both sets of a pair are held, the beats leave one per cycle: at 4
  // bits the enabled beams of chunk 2m, then those of chunk 2m + 1, and at
  // 8 bits one beat per enabled beam holding both chunks.
  reg                          emit_reg;
  reg                          emit_set_reg;
  reg     [ `HX_NUM_BEAMS-1:0] emit_left_reg;
  reg                          beat_valid_reg;
  reg     [`HX_BEAM_IDX_W-1:0] beat_beam_reg;
  reg                          beat_last_reg;
  reg     [        SUMS_W-1:0] beat_sums_reg;

  // Lowest beam left, and whether it is the last of its chunk
  reg     [`HX_BEAM_IDX_W-1:0] emit_beam;
  integer                      k;
  always @(*) begin
    emit_beam = {`HX_BEAM_IDX_W{1'b0}};
    for (k = `HX_NUM_BEAMS - 1; k >= 0; k = k - 1) begin
      if (emit_left_reg[k]) begin
        emit_beam = k[`HX_BEAM_IDX_W-1:0];
      end
    end
  end

  wire [`HX_NUM_BEAMS-1:0] left_after = emit_left_reg & ~({{(`HX_NUM_BEAMS - 1) {1'b0}}, 1'b1} << emit_beam);
  wire chunk_done = (left_after == {`HX_NUM_BEAMS{1'b0}});
  wire pair_done = chunk_done & (width | emit_set_reg);
  wire emit_start = ~emit_reg & (hold_full_reg == 2'b11);

  always @(posedge clk) begin
    if (rst) begin
      hold_full_reg  <= 2'b00;
      emit_reg       <= 1'b0;
      beat_valid_reg <= 1'b0;
      beat_last_reg  <= 1'b0;
    end else begin
      if (acc_last_reg) begin
        hold_full_reg[acc_set_reg] <= 1'b1;
      end
      if (emit_reg & pair_done) begin
        hold_full_reg <= 2'b00;
      end

      if (emit_start) begin
        emit_reg <= 1'b1;
      end else if (emit_reg & pair_done) begin
        emit_reg <= 1'b0;
      end

      beat_valid_reg <= emit_reg;
      beat_last_reg  <= emit_reg & pair_done & hold_final_reg;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      hold_final_reg <= 1'b0;
    end else if (acc_last_reg) begin
      hold_final_reg <= acc_final_reg;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      emit_set_reg  <= 1'b0;
      emit_left_reg <= {`HX_NUM_BEAMS{1'b0}};
    end else if (emit_start) begin
      emit_set_reg  <= 1'b0;
      emit_left_reg <= enable;
    end else if (emit_reg) begin
      if (chunk_done) begin
        emit_set_reg  <= 1'b1;
        emit_left_reg <= enable;
      end else begin
        emit_left_reg <= left_after;
      end
    end
  end

  always @(posedge clk) begin
    if (emit_reg) begin
      beat_beam_reg <= emit_beam;
      if (width) begin
        beat_sums_reg <= {
          hold_sums[({1'b1, emit_beam})*SUMS_W+:SUMS_W/2],
          hold_sums[({1'b0, emit_beam})*SUMS_W+:SUMS_W/2]
        };
      end else begin
        beat_sums_reg <= hold_sums[({emit_set_reg, emit_beam})*SUMS_W+:SUMS_W];
      end
    end
  end

  assign beat_valid = beat_valid_reg;
  assign beat_beam  = beat_beam_reg;
  assign beat_last  = beat_last_reg;
  assign beat_sums  = beat_sums_reg;

endmodule
