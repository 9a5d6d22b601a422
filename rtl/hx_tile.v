// ============================================================================
// hx_tile.v : tile engine, 16x16 complex MAC array
// ============================================================================
`include "hx_defs.vh"
`default_nettype none

module hx_tile #(
    parameter DIM   = `HX_TILE_DIM,
    parameter ACC_W = `HX_ACC_W,
    parameter TAG_W = `HX_UTAG_W
) (
    input  wire                         clk,
    input  wire                         rst,
    input  wire [   `HX_NUM_STAGES-1:0] stage_en,
    input  wire [DIM*`HX_OPERAND_W-1:0] s_row_re,
    input  wire [DIM*`HX_OPERAND_W-1:0] s_row_im,
    input  wire [DIM*`HX_OPERAND_W-1:0] s_col_re,
    input  wire [DIM*`HX_OPERAND_W-1:0] s_col_im,
    input  wire [              DIM-1:0] s_row_valid,
    input  wire [              DIM-1:0] s_col_valid,
    input  wire                         s_first,
    input  wire                         s_last,
    input  wire [      `HX_SHIFT_W-1:0] s_shift,
    input  wire [            TAG_W-1:0] s_tag,
    output wire                         drain_tail,
    output wire                         m_drain_valid,
    input  wire                         m_drain_ready,
    output wire [        `HX_LTA_W-1:0] m_drain_re,
    output wire [        `HX_LTA_W-1:0] m_drain_im,
    output wire [    2*$clog2(DIM)-1:0] m_drain_cell,
    output wire [            TAG_W-1:0] m_drain_tag,
    output wire                         m_drain_last
);

  localparam LANES_W = DIM * `HX_OPERAND_W;
  localparam SUMS_W = DIM * DIM * ACC_W;

  // --------------------------------------------------------------------------
  // Local reset
  // --------------------------------------------------------------------------
  // One registered copy for the stage control and the drain, and one per row
  // of cells, so that no reset net spans the whole array.
  wire           tile_rst;
  wire [DIM-1:0] row_rst;

  hx_reset_copy #(
      .COPIES(DIM + 1)
  ) u_reset_copy (
      .clk    (clk),
      .rst_in (rst),
      .rst_out({row_rst, tile_rst})
  );

  // --------------------------------------------------------------------------
  // Stage clocks
  // --------------------------------------------------------------------------
  // Every stage clock also runs during reset, so that the stage control
  // flops clear without waiting for the scheduler.
  wire [`HX_NUM_STAGES-1:0] stage_clk;

  genvar s;
  generate
    for (s = 0; s < `HX_NUM_STAGES; s = s + 1) begin : gen_stage
      hx_clock_gate u_stage_gate (
          .clk    (clk),
          .en     (stage_en[s] | tile_rst),
          .test_en(1'b0),
          .gclk   (stage_clk[s])
      );
    end
  endgenerate

  wire                   lane_clk = stage_clk[`HX_STAGE_LANE];
  wire                   operand_clk = stage_clk[`HX_STAGE_OPERAND];
  wire                   multiply_clk = stage_clk[`HX_STAGE_MULTIPLY];
  wire                   combine_clk = stage_clk[`HX_STAGE_COMBINE];
  wire                   accumulate_clk = stage_clk[`HX_STAGE_ACCUMULATE];

  // --------------------------------------------------------------------------
  // Lane stage
  // --------------------------------------------------------------------------
  reg  [    LANES_W-1:0] row_re_reg;
  reg  [    LANES_W-1:0] row_im_reg;
  reg  [    LANES_W-1:0] col_re_reg;
  reg  [    LANES_W-1:0] col_im_reg;
  reg  [        DIM-1:0] row_valid_reg;
  reg  [        DIM-1:0] col_valid_reg;
  reg                    lane_first_reg;
  reg                    lane_last_reg;
  reg  [`HX_SHIFT_W-1:0] lane_shift_reg;
  reg  [      TAG_W-1:0] lane_tag_reg;

  always @(posedge lane_clk) begin
    row_re_reg     <= s_row_re;
    row_im_reg     <= s_row_im;
    col_re_reg     <= s_col_re;
    col_im_reg     <= s_col_im;
    lane_shift_reg <= s_shift;
    lane_tag_reg   <= s_tag;
  end

  always @(posedge lane_clk) begin
    if (tile_rst) begin
      row_valid_reg  <= {DIM{1'b0}};
      col_valid_reg  <= {DIM{1'b0}};
      lane_first_reg <= 1'b0;
      lane_last_reg  <= 1'b0;
    end else begin
      row_valid_reg  <= s_row_valid;
      col_valid_reg  <= s_col_valid;
      lane_first_reg <= s_first;
      lane_last_reg  <= s_last;
    end
  end

  // --------------------------------------------------------------------------
  // Operand stage control
  // --------------------------------------------------------------------------
  wire [        DIM-1:0] row_load = row_valid_reg & {DIM{stage_en[`HX_STAGE_OPERAND]}};

  reg                    operand_first_reg;
  reg                    operand_last_reg;
  reg  [`HX_SHIFT_W-1:0] operand_shift_reg;
  reg  [      TAG_W-1:0] operand_tag_reg;

  always @(posedge operand_clk) begin
    operand_shift_reg <= lane_shift_reg;
    operand_tag_reg   <= lane_tag_reg;
  end

  always @(posedge operand_clk) begin
    if (tile_rst) begin
      operand_first_reg <= 1'b0;
      operand_last_reg  <= 1'b0;
    end else begin
      operand_first_reg <= lane_first_reg;
      operand_last_reg  <= lane_last_reg;
    end
  end

  // --------------------------------------------------------------------------
  // Multiply stage control
  // --------------------------------------------------------------------------
  // Every cell registers the shift and the first flag itself in the next
  // stage, so these flops drive only flop inputs of the cells.
  reg             multiply_first_reg;
  reg             multiply_last_reg;
  reg [TAG_W-1:0] multiply_tag_reg;

  always @(posedge multiply_clk) begin
    multiply_tag_reg <= operand_tag_reg;
  end

  always @(posedge multiply_clk) begin
    if (tile_rst) begin
      multiply_first_reg <= 1'b0;
      multiply_last_reg  <= 1'b0;
    end else begin
      multiply_first_reg <= operand_first_reg;
      multiply_last_reg  <= operand_last_reg;
    end
  end

  // --------------------------------------------------------------------------
  // Combine stage control
  // --------------------------------------------------------------------------
  reg             combine_last_reg;
  reg [TAG_W-1:0] combine_tag_reg;

  always @(posedge combine_clk) begin
    combine_tag_reg <= multiply_tag_reg;
  end

  always @(posedge combine_clk) begin
    if (tile_rst) begin
      combine_last_reg <= 1'b0;
    end else begin
      combine_last_reg <= multiply_last_reg;
    end
  end

  // The last sample of a unit moves to the shadow bank in its accumulate cycle
  wire shadow_load = stage_en[`HX_STAGE_ACCUMULATE] & combine_last_reg;

  // --------------------------------------------------------------------------
  // Cell array
  // --------------------------------------------------------------------------
  wire [SUMS_W-1:0] sum_re;
  wire [SUMS_W-1:0] sum_im;

  genvar r, c;
  generate
    for (r = 0; r < DIM; r = r + 1) begin : gen_row
      for (c = 0; c < DIM; c = c + 1) begin : gen_col
        hx_tile_cell #(
            .ACC_W(ACC_W)
        ) u_cell (
            .operand_clk   (operand_clk),
            .multiply_clk  (multiply_clk),
            .combine_clk   (combine_clk),
            .accumulate_clk(accumulate_clk),
            .rst           (row_rst[r]),
            .row_load      (row_load[r]),
            .col_valid     (col_valid_reg[c]),
            .row_re        (row_re_reg[r*`HX_OPERAND_W+:`HX_OPERAND_W]),
            .row_im        (row_im_reg[r*`HX_OPERAND_W+:`HX_OPERAND_W]),
            .col_re        (col_re_reg[c*`HX_OPERAND_W+:`HX_OPERAND_W]),
            .col_im        (col_im_reg[c*`HX_OPERAND_W+:`HX_OPERAND_W]),
            .operand_shift (operand_shift_reg),
            .multiply_first(multiply_first_reg),
            .sum_re        (sum_re[(r*DIM+c)*ACC_W+:ACC_W]),
            .sum_im        (sum_im[(r*DIM+c)*ACC_W+:ACC_W])
        );
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Shadow bank and drain
  // --------------------------------------------------------------------------
  hx_tile_drain #(
      .DIM  (DIM),
      .ACC_W(ACC_W),
      .TAG_W(TAG_W)
  ) u_drain (
      .clk          (clk),
      .rst          (tile_rst),
      .transfer     (shadow_load),
      .sum_re       (sum_re),
      .sum_im       (sum_im),
      .tag          (combine_tag_reg),
      .drain_tail   (drain_tail),
      .m_drain_valid(m_drain_valid),
      .m_drain_ready(m_drain_ready),
      .m_drain_re   (m_drain_re),
      .m_drain_im   (m_drain_im),
      .m_drain_cell (m_drain_cell),
      .m_drain_tag  (m_drain_tag),
      .m_drain_last (m_drain_last)
  );

endmodule

`default_nettype wire
