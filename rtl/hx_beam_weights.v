// ============================================================================
// hx_beam_weights.v : weight banks, generator and channel table
// ============================================================================
`include "hx_defs.vh"

module hx_beam_weights #(
    parameter NUM_ANT = `HX_BUILD_NUM_ANT,
    parameter BEAMS   = `HX_NUM_BEAMS
) (
    input  wire                                                  clk,
    input  wire                                                  rst,
    input  wire                                                  win_valid,
    input  wire                                                  win_write,
    input  wire                                                  win_bank,
    input  wire [                            `HX_BEAM_IDX_W-1:0] win_beam,
    // The top antenna bit is used in the large build only
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                                 `HX_ANT_W-1:0] win_ant,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                                                  win_word,
    input  wire [                                          31:0] win_wdata,
    output wire                                                  win_done,
    output wire [                                          31:0] win_rdata,
    input  wire                                                  fill_start,
    input  wire                                                  fill_bank,
    input  wire [                        `HX_BEAM_CHANNEL_W-1:0] fill_channel,
    input  wire                                                  fill_buffer,
    output wire                                                  fill_busy,
    output wire                                                  fill_done,
    input  wire                                                  table_rd_valid,
    input  wire                                                  table_rd_buffer,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                                 `HX_ANT_W-1:0] table_rd_ant,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [`HX_NUM_BEAMS*`HX_POLS*2*`HX_BEAM_WEIGHT_W-1:0] table_rd_data
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam ANT_W = $clog2(NUM_ANT);
  localparam ENTRIES = BEAMS * NUM_ANT;
  localparam ENTRY_W = $clog2(ENTRIES);
  localparam GAIN_W = `HX_BEAM_GAIN_W;
  localparam GAINS_W = 4 * GAIN_W;
  localparam SLOPE_W = `HX_BEAM_SLOPE_W;
  localparam PART_W = `HX_BEAM_PHASOR_W;
  localparam PRODUCT_W = 2 * PART_W;
  localparam SUM_W = PRODUCT_W + 1;
  localparam WEIGHT_W = `HX_BEAM_WEIGHT_W;
  localparam ENTRY_BITS = `HX_POLS * 2 * WEIGHT_W;
  localparam TABLE_DEPTH = 2 * NUM_ANT;
  localparam CHANNEL_W = `HX_BEAM_CHANNEL_W;
  localparam CHANNEL_LOW_W = 5;
  localparam THETA_W = `HX_BEAM_THETA_W;
  localparam INDEX_W = `HX_BEAM_PHASOR_IDX_W;
  localparam ROUND_SHIFT = 7;

  localparam [31:0] LAST_BEAM_INDEX = BEAMS - 1;
  localparam [31:0] LAST_ANT_INDEX = NUM_ANT - 1;
  localparam [`HX_BEAM_IDX_W-1:0] LAST_BEAM = LAST_BEAM_INDEX[`HX_BEAM_IDX_W-1:0];
  localparam [ANT_W-1:0] LAST_ANT = LAST_ANT_INDEX[ANT_W-1:0];
  localparam [`HX_NUM_BEAMS-1:0] BEAMS_PRESENT = (1 << BEAMS) - 1;
  localparam [SUM_W-1:0] ROUND_HALF = 1 << (ROUND_SHIFT - 1);

  // --------------------------------------------------------------------------
  // Fill sequencer
  // --------------------------------------------------------------------------
  reg                             busy_reg;
  reg                             reading_reg;
  reg                             bank_reg;
  reg                             buffer_reg;
  reg  [           CHANNEL_W-1:0] channel_reg;
  reg  [      `HX_BEAM_IDX_W-1:0] read_beam_reg;
  reg  [               ANT_W-1:0] read_ant_reg;
  wire                            read_last;
  wire [`HX_BEAM_IDX_W+ANT_W-1:0] read_entry;

  assign read_last  = (read_beam_reg == LAST_BEAM) && (read_ant_reg == LAST_ANT);
  assign read_entry = {read_beam_reg, read_ant_reg};

  reg  fill_done_reg;
  reg  valid7_reg;
  wire last7;

  always @(posedge clk) begin
    if (rst) begin
      busy_reg      <= 1'b0;
      reading_reg   <= 1'b0;
      read_beam_reg <= {`HX_BEAM_IDX_W{1'b0}};
      read_ant_reg  <= {ANT_W{1'b0}};
    end else begin
      if (fill_start && !busy_reg) begin
        busy_reg      <= 1'b1;
        reading_reg   <= 1'b1;
        read_beam_reg <= {`HX_BEAM_IDX_W{1'b0}};
        read_ant_reg  <= {ANT_W{1'b0}};
      end else begin
        if (valid7_reg && last7) begin
          busy_reg <= 1'b0;
        end
        if (reading_reg) begin
          if (read_ant_reg == LAST_ANT) begin
            read_ant_reg  <= {ANT_W{1'b0}};
            read_beam_reg <= read_beam_reg + 1'b1;
          end else begin
            read_ant_reg <= read_ant_reg + 1'b1;
          end
          if (read_last) begin
            reading_reg <= 1'b0;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (fill_start && !busy_reg) begin
      bank_reg    <= fill_bank;
      buffer_reg  <= fill_buffer;
      channel_reg <= fill_channel;
    end
  end

  // --------------------------------------------------------------------------
  // Window access
  // --------------------------------------------------------------------------
  // An access waits while the fill reads its bank. The next access can only
  // be offered after win_done, so the done pulse also blocks a second issue.
  reg                             window_active_reg;
  reg                             window_write_reg;
  reg                             window_bank_reg;
  reg                             window_word_reg;
  reg                             window_present_reg;
  reg                             win_done_reg;
  reg  [                    31:0] win_rdata_reg;

  wire                            window_present;
  wire                            window_issue;
  wire [`HX_BEAM_IDX_W+ANT_W-1:0] window_entry;

  assign window_present = BEAMS_PRESENT[win_beam];
  assign window_issue   = win_valid && !window_active_reg && !win_done_reg &&
      !(reading_reg && (bank_reg == win_bank));
  assign window_entry = {win_beam, win_ant[ANT_W-1:0]};

  always @(posedge clk) begin
    if (rst) begin
      window_active_reg <= 1'b0;
      win_done_reg      <= 1'b0;
    end else begin
      window_active_reg <= window_issue;
      win_done_reg      <= window_active_reg;
    end
  end

  always @(posedge clk) begin
    if (window_issue) begin
      window_write_reg   <= win_write;
      window_bank_reg    <= win_bank;
      window_word_reg    <= win_word;
      window_present_reg <= window_present;
    end
  end

  // --------------------------------------------------------------------------
  // Banks
  // --------------------------------------------------------------------------
  // Gains and slopes are separate stores because the single-port macros have
  // no write mask.
  wire [GAINS_W-1:0] bank_gains[0:`HX_BEAM_BANKS-1];
  wire [SLOPE_W-1:0] bank_slope[0:`HX_BEAM_BANKS-1];

  genvar bank;
  generate
    for (bank = 0; bank < `HX_BEAM_BANKS; bank = bank + 1) begin : g_bank
      wire               fill_read = reading_reg && (bank_reg == bank);
      wire               window_hit = window_issue && window_present && (win_bank == bank);
      wire [ENTRY_W-1:0] address = fill_read ? read_entry[ENTRY_W-1:0] : window_entry[ENTRY_W-1:0];

      hx_ram_sp #(
          .WIDTH(GAINS_W),
          .DEPTH(ENTRIES)
      ) u_gains (
          .clk  (clk),
          .en   (fill_read || (window_hit && win_word == `HX_BEAM_WORD_GAINS)),
          .we   (!fill_read && win_write),
          .addr (address),
          .wdata(win_wdata),
          .rdata(bank_gains[bank])
      );

      hx_ram_sp #(
          .WIDTH(SLOPE_W),
          .DEPTH(ENTRIES)
      ) u_slope (
          .clk  (clk),
          .en   (fill_read || (window_hit && win_word == `HX_BEAM_WORD_SLOPE)),
          .we   (!fill_read && win_write),
          .addr (address),
          .wdata(win_wdata[SLOPE_W-1:0]),
          .rdata(bank_slope[bank])
      );
    end
  endgenerate

  // Window read data
  always @(posedge clk) begin
    if (rst) begin
      win_rdata_reg <= 32'd0;
    end else if (window_active_reg) begin
      if (window_write_reg || !window_present_reg) begin
        win_rdata_reg <= 32'd0;
      end else if (window_word_reg == `HX_BEAM_WORD_SLOPE) begin
        win_rdata_reg <= {{(32 - SLOPE_W) {1'b0}}, bank_slope[window_bank_reg]};
      end else begin
        win_rdata_reg <= bank_gains[window_bank_reg];
      end
    end
  end

  assign win_done  = win_done_reg;
  assign win_rdata = win_rdata_reg;

  // --------------------------------------------------------------------------
  // Generator pipeline
  // --------------------------------------------------------------------------
  // Tags {last, beam, antenna} follow every entry through the stages. Stage 0
  // is the cycle in which the bank output is valid.
  localparam TAG_W = 1 + `HX_BEAM_IDX_W + ANT_W;

  reg             valid0_reg;
  reg             valid1_reg;
  reg             valid2_reg;
  reg             valid3_reg;
  reg             valid4_reg;
  reg             valid5_reg;
  reg             valid6_reg;
  reg [TAG_W-1:0] tag0_reg;
  reg [TAG_W-1:0] tag1_reg;
  reg [TAG_W-1:0] tag2_reg;
  reg [TAG_W-1:0] tag3_reg;
  reg [TAG_W-1:0] tag4_reg;
  reg [TAG_W-1:0] tag5_reg;
  reg [TAG_W-1:0] tag6_reg;
  reg [TAG_W-1:0] tag7_reg;
  reg             fill_bank1_reg;

  always @(posedge clk) begin
    if (rst) begin
      valid0_reg    <= 1'b0;
      valid1_reg    <= 1'b0;
      valid2_reg    <= 1'b0;
      valid3_reg    <= 1'b0;
      valid4_reg    <= 1'b0;
      valid5_reg    <= 1'b0;
      valid6_reg    <= 1'b0;
      valid7_reg    <= 1'b0;
      fill_done_reg <= 1'b0;
    end else begin
      valid0_reg    <= reading_reg;
      valid1_reg    <= valid0_reg;
      valid2_reg    <= valid1_reg;
      valid3_reg    <= valid2_reg;
      valid4_reg    <= valid3_reg;
      valid5_reg    <= valid4_reg;
      valid6_reg    <= valid5_reg;
      valid7_reg    <= valid6_reg;
      fill_done_reg <= valid7_reg && last7;
    end
  end

  always @(posedge clk) begin
    tag0_reg       <= {read_last, read_entry};
    tag1_reg       <= tag0_reg;
    fill_bank1_reg <= bank_reg;
    tag2_reg       <= tag1_reg;
    tag3_reg       <= tag2_reg;
    tag4_reg       <= tag3_reg;
    tag5_reg       <= tag4_reg;
    tag6_reg       <= tag5_reg;
    tag7_reg       <= tag6_reg;
  end

  assign last7 = tag7_reg[TAG_W-1];

  // Stage 1: bank output
  reg [GAINS_W-1:0] gains1_reg;
  reg [SLOPE_W-1:0] slope1_reg;

  always @(posedge clk) begin
    gains1_reg <= bank_gains[fill_bank1_reg];
    slope1_reg <= bank_slope[fill_bank1_reg];
  end

  // Stage 2: theta partial products, split at channel bit 5
  reg  [              GAINS_W-1:0] gains2_reg;
  reg  [              THETA_W-1:0] theta_low2_reg;
  reg  [THETA_W-CHANNEL_LOW_W-1:0] theta_high2_reg;
  wire [              THETA_W-1:0] theta_low_product;
  wire [THETA_W-CHANNEL_LOW_W-1:0] theta_high_product;

  assign theta_low_product = slope1_reg * channel_reg[CHANNEL_LOW_W-1:0];
  assign theta_high_product = slope1_reg[THETA_W-CHANNEL_LOW_W-1:0] *
      channel_reg[CHANNEL_W-1:CHANNEL_LOW_W];

  always @(posedge clk) begin
    gains2_reg      <= gains1_reg;
    theta_low2_reg  <= theta_low_product;
    theta_high2_reg <= theta_high_product;
  end

  // Stage 3: theta and phasor index
  reg  [GAINS_W-1:0] gains3_reg;
  reg  [INDEX_W-1:0] index3_reg;
  // The six fraction bits of theta fall below the phasor index
  /* verilator lint_off UNUSEDSIGNAL */
  wire [THETA_W-1:0] theta;
  /* verilator lint_on UNUSEDSIGNAL */

  assign theta = theta_low2_reg + {theta_high2_reg, {CHANNEL_LOW_W{1'b0}}};

  always @(posedge clk) begin
    gains3_reg <= gains2_reg;
    index3_reg <= theta[THETA_W-1:THETA_W-INDEX_W];
  end

  // Stage 4: phasor lookup
  reg  [GAINS_W-1:0] gains4_reg;
  wire [ PART_W-1:0] phasor_real;
  wire [ PART_W-1:0] phasor_imag;

  hx_beam_phasor u_phasor (
      .clk     (clk),
      .rd_valid(valid3_reg),
      .rd_index(index3_reg),
      .rd_real (phasor_real),
      .rd_imag (phasor_imag)
  );

  always @(posedge clk) begin
    gains4_reg <= gains3_reg;
  end

  // Stage 5: gain by phasor products, X and Y
  reg  signed [PRODUCT_W-1:0] product5_reg[0:7];
  wire signed [   PART_W-1:0] gain_part   [0:3];

  genvar part;
  generate
    for (part = 0; part < 4; part = part + 1) begin : g_gain_part
      assign gain_part[part] = gains4_reg[part*GAIN_W+:GAIN_W];
    end
  endgenerate

  // Order per polarization p: re*re, im*im, re*im, im*re
  integer pol;
  always @(posedge clk) begin
    for (pol = 0; pol < `HX_POLS; pol = pol + 1) begin
      product5_reg[4*pol+0] <= gain_part[2*pol] * $signed(phasor_real);
      product5_reg[4*pol+1] <= gain_part[2*pol+1] * $signed(phasor_imag);
      product5_reg[4*pol+2] <= gain_part[2*pol] * $signed(phasor_imag);
      product5_reg[4*pol+3] <= gain_part[2*pol+1] * $signed(phasor_real);
    end
  end

  // Stage 6: complex sums
  reg signed [SUM_W-1:0] sum6_reg[0:3];
  integer sum_pol;

  always @(posedge clk) begin
    for (sum_pol = 0; sum_pol < `HX_POLS; sum_pol = sum_pol + 1) begin
      sum6_reg[2*sum_pol]   <= product5_reg[4*sum_pol+0] - product5_reg[4*sum_pol+1];
      sum6_reg[2*sum_pol+1] <= product5_reg[4*sum_pol+2] + product5_reg[4*sum_pol+3];
    end
  end

  // Stage 7: divide by 128, ties away from zero
  reg  [ENTRY_BITS-1:0] weights7_reg;
  wire [     SUM_W-1:0] rounded      [0:3];

  genvar sum_index;
  generate
    for (sum_index = 0; sum_index < 4; sum_index = sum_index + 1) begin : g_round
      wire signed [SUM_W-1:0] biased = sum6_reg[sum_index] + $signed(
          ROUND_HALF - {{(SUM_W - 1) {1'b0}}, sum6_reg[sum_index][SUM_W-1]}
      );
      assign rounded[sum_index] = biased >>> ROUND_SHIFT;
    end
  endgenerate

  always @(posedge clk) begin
    weights7_reg <= {
      rounded[3][WEIGHT_W-1:0],
      rounded[2][WEIGHT_W-1:0],
      rounded[1][WEIGHT_W-1:0],
      rounded[0][WEIGHT_W-1:0]
    };
  end

  // --------------------------------------------------------------------------
  // Channel table
  // --------------------------------------------------------------------------
  reg                                 table_read1_reg;
  reg  [`HX_NUM_BEAMS*ENTRY_BITS-1:0] table_rd_data_reg;
  wire [              ENTRY_BITS-1:0] table_entry       [0:`HX_NUM_BEAMS-1];

  genvar beam;
  generate
    for (beam = 0; beam < `HX_NUM_BEAMS; beam = beam + 1) begin : g_table
      if (beam < BEAMS) begin : g_present
        hx_ram_1r1w #(
            .WIDTH(ENTRY_BITS),
            .DEPTH(TABLE_DEPTH)
        ) u_table (
            .clk  (clk),
            .we   (valid7_reg && (tag7_reg[ANT_W+:`HX_BEAM_IDX_W] == beam)),
            .waddr({buffer_reg, tag7_reg[ANT_W-1:0]}),
            .wdata(weights7_reg),
            .re   (table_rd_valid),
            .raddr({table_rd_buffer, table_rd_ant[ANT_W-1:0]}),
            .rdata(table_entry[beam])
        );
      end else begin : g_absent
        assign table_entry[beam] = {ENTRY_BITS{1'b0}};
      end
    end
  endgenerate

  integer entry_beam;
  always @(posedge clk) begin
    if (rst) begin
      table_read1_reg <= 1'b0;
    end else begin
      table_read1_reg <= table_rd_valid;
    end
  end

  always @(posedge clk) begin
    if (table_read1_reg) begin
      for (entry_beam = 0; entry_beam < `HX_NUM_BEAMS; entry_beam = entry_beam + 1) begin
        table_rd_data_reg[entry_beam*ENTRY_BITS+:ENTRY_BITS] <= table_entry[entry_beam];
      end
    end
  end

  assign table_rd_data = table_rd_data_reg;
  assign fill_busy     = busy_reg;
  assign fill_done     = fill_done_reg;

endmodule
