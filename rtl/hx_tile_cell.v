// ============================================================================
// hx_tile_cell.v : one complex multiply-accumulate cell
// ============================================================================
`include "hx_defs.vh"
`default_nettype none

// Kept as its own module in synthesis, so that abc maps the cell once and not
// once per instance.
(* keep_hierarchy *)
module hx_tile_cell #(
    parameter ACC_W = `HX_ACC_W
) (
    input  wire                     operand_clk,
    input  wire                     multiply_clk,
    input  wire                     combine_clk,
    input  wire                     accumulate_clk,
    input  wire                     rst,
    input  wire                     row_load,
    input  wire                     col_valid,
    input  wire [`HX_OPERAND_W-1:0] row_re,
    input  wire [`HX_OPERAND_W-1:0] row_im,
    input  wire [`HX_OPERAND_W-1:0] col_re,
    input  wire [`HX_OPERAND_W-1:0] col_im,
    input  wire [  `HX_SHIFT_W-1:0] operand_shift,
    input  wire                     multiply_first,
    output wire [        ACC_W-1:0] sum_re,
    output wire [        ACC_W-1:0] sum_im
);

  // --------------------------------------------------------------------------
  // Widths
  // --------------------------------------------------------------------------
  localparam PRODUCT_W = 2 * `HX_OPERAND_W;
  localparam PAIR_W = PRODUCT_W + 1;
  localparam MAX_SHIFT = 2 * `HX_NIBBLE_W;
  localparam TERM_W = PAIR_W + MAX_SHIFT;

  // --------------------------------------------------------------------------
  // Operand stage
  // --------------------------------------------------------------------------
  // Both operand pairs hold unless both lanes carry a valid sample, so the
  // multiplier inputs stay quiet while either lane is flagged. row_load
  // already includes the operand stage enable.
  wire                           load = row_load & col_valid;

  reg signed [`HX_OPERAND_W-1:0] row_re_reg;
  reg signed [`HX_OPERAND_W-1:0] row_im_reg;
  reg signed [`HX_OPERAND_W-1:0] col_re_reg;
  reg signed [`HX_OPERAND_W-1:0] col_im_reg;
  reg                            operand_valid_reg;

  always @(posedge operand_clk) begin
    if (load) begin
      row_re_reg <= row_re;
      row_im_reg <= row_im;
      col_re_reg <= col_re;
      col_im_reg <= col_im;
    end
  end

  always @(posedge operand_clk) begin
    if (rst) begin
      operand_valid_reg <= 1'b0;
    end else begin
      operand_valid_reg <= load;
    end
  end

  // --------------------------------------------------------------------------
  // Multiply stage
  // --------------------------------------------------------------------------
  reg signed [  PRODUCT_W-1:0] re_re_reg;
  reg signed [  PRODUCT_W-1:0] im_im_reg;
  reg signed [  PRODUCT_W-1:0] im_re_reg;
  reg signed [  PRODUCT_W-1:0] re_im_reg;
  reg                          multiply_valid_reg;
  reg        [`HX_SHIFT_W-1:0] multiply_shift_reg;

  always @(posedge multiply_clk) begin
    re_re_reg          <= row_re_reg * col_re_reg;
    im_im_reg          <= row_im_reg * col_im_reg;
    im_re_reg          <= row_im_reg * col_re_reg;
    re_im_reg          <= row_re_reg * col_im_reg;
    multiply_shift_reg <= operand_shift;
  end

  always @(posedge multiply_clk) begin
    if (rst) begin
      multiply_valid_reg <= 1'b0;
    end else begin
      multiply_valid_reg <= operand_valid_reg;
    end
  end

  // --------------------------------------------------------------------------
  // Combine stage
  // --------------------------------------------------------------------------
  wire signed [PAIR_W-1:0] pair_re = re_re_reg + im_im_reg;
  wire signed [PAIR_W-1:0] pair_im = im_re_reg - re_im_reg;
  wire signed [TERM_W-1:0] wide_re = {{MAX_SHIFT{pair_re[PAIR_W-1]}}, pair_re};
  wire signed [TERM_W-1:0] wide_im = {{MAX_SHIFT{pair_im[PAIR_W-1]}}, pair_im};
  reg signed  [TERM_W-1:0] shifted_re;
  reg signed  [TERM_W-1:0] shifted_im;

  always @(*) begin
    case (multiply_shift_reg)
      `HX_SHIFT_4: begin
        shifted_re = wide_re <<< `HX_NIBBLE_W;
        shifted_im = wide_im <<< `HX_NIBBLE_W;
      end
      `HX_SHIFT_8: begin
        shifted_re = wide_re <<< MAX_SHIFT;
        shifted_im = wide_im <<< MAX_SHIFT;
      end
      default: begin
        shifted_re = wide_re;
        shifted_im = wide_im;
      end
    endcase
  end

  reg signed [TERM_W-1:0] term_re_reg;
  reg signed [TERM_W-1:0] term_im_reg;
  reg                     combine_first_reg;

  always @(posedge combine_clk) begin
    if (multiply_valid_reg) begin
      term_re_reg <= shifted_re;
      term_im_reg <= shifted_im;
    end else begin
      term_re_reg <= {TERM_W{1'b0}};
      term_im_reg <= {TERM_W{1'b0}};
    end
  end

  always @(posedge combine_clk) begin
    if (rst) begin
      combine_first_reg <= 1'b0;
    end else begin
      combine_first_reg <= multiply_first;
    end
  end

  // --------------------------------------------------------------------------
  // Accumulate stage
  // --------------------------------------------------------------------------
  // The first sample of a unit reloads the accumulator, and the sum feeds the
  // shadow bank directly so the last sample needs no extra cycle. The first
  // flag and the shift are registered in every cell, because one flop driving
  // the accumulator select of all cells misses the clock.
  reg signed  [ACC_W-1:0] acc_re_reg;
  reg signed  [ACC_W-1:0] acc_im_reg;
  wire signed [ACC_W-1:0] term_re = {{(ACC_W - TERM_W) {term_re_reg[TERM_W-1]}}, term_re_reg};
  wire signed [ACC_W-1:0] term_im = {{(ACC_W - TERM_W) {term_im_reg[TERM_W-1]}}, term_im_reg};
  wire signed [ACC_W-1:0] base_re = combine_first_reg ? {ACC_W{1'b0}} : acc_re_reg;
  wire signed [ACC_W-1:0] base_im = combine_first_reg ? {ACC_W{1'b0}} : acc_im_reg;

  assign sum_re = base_re + term_re;
  assign sum_im = base_im + term_im;

  always @(posedge accumulate_clk) begin
    acc_re_reg <= sum_re;
    acc_im_reg <= sum_im;
  end

endmodule

`default_nettype wire
