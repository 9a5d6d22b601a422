// ============================================================================
// hx_opnet_walsh.v : Walsh phase, signs and index copies
// ============================================================================
`include "hx_defs.vh"

module hx_opnet_walsh #(
    parameter NUM_ANT = `HX_BUILD_NUM_ANT,
    parameter NUM_ENG = `HX_BUILD_NUM_ENG,
    parameter INDEX_W = `HX_WALSH_INDEX_W * NUM_ANT
) (
    input  wire                   clk,
    input  wire                   rst,
    // Index copies, written once per chunk
    input  wire                   copy_valid,
    input  wire                   copy_buffer,
    input  wire                   copy_from_table,
    input  wire [    INDEX_W-1:0] index_rd_data,
    // Consumer position
    input  wire                   start,
    input  wire [`HX_WALSH_W-1:0] start_walsh,
    input  wire                   advance,
    input  wire                   consume_buffer,
    // Vector stage
    input  wire                   vector_load,
    output wire [    NUM_ANT-1:0] sign,
    output wire [    NUM_ENG-1:0] blank
);

  localparam PHASE_W = `HX_WALSH_PHASE_W;
  localparam STEP_W = `HX_WALSH_STEP_W;
  localparam BLANK_W = `HX_WALSH_BLANK_W;
  localparam INDEX_BITS = `HX_WALSH_INDEX_W;

  // --------------------------------------------------------------------------
  // Index copies
  // --------------------------------------------------------------------------
  // One copy per chunk buffer. A frame's first chunk takes the table entry
  // read with its last quad, and every later chunk copies the entry of the
  // chunk before it. The write follows the chunk's last quad read, after the
  // chunk that used the buffer before was last read and before this chunk is
  // read.
  wire [INDEX_W-1:0] copy_word[0:1];

  genvar b;
  generate
    for (b = 0; b < 2; b = b + 1) begin : gen_copy
      wire               copy_clk;
      reg  [INDEX_W-1:0] index_reg;

      hx_clock_gate u_gate (
          .clk    (clk),
          .en     (copy_valid & (copy_buffer == b)),
          .test_en(1'b0),
          .gclk   (copy_clk)
      );

      always @(posedge copy_clk) begin
        index_reg <= copy_from_table ? index_rd_data : copy_word[1-b];
      end

      assign copy_word[b] = index_reg;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Phase stage
  // --------------------------------------------------------------------------
  // These registers change with the consumer's time counter, so they always
  // describe the sample that the consumer reads next. The step is forced to
  // zero with demodulation off, where every Walsh function is +1.
  reg enable_reg;
  reg [STEP_W-1:0] step_reg;
  reg [BLANK_W-1:0] blank_count_reg;
  reg [PHASE_W-1:0] phase_reg;
  reg [INDEX_BITS-1:0] walsh_step_reg;
  reg blank_reg;

  wire start_enable = start_walsh[`HX_WALSH_ENABLE_LSB];
  wire [STEP_W-1:0] start_step = start_walsh[`HX_WALSH_STEP_LSB+:STEP_W];
  wire [BLANK_W-1:0] start_blank = start_walsh[`HX_WALSH_BLANK_LSB+:BLANK_W];
  wire [PHASE_W-1:0] start_phase = start_walsh[`HX_WALSH_OFFSET_LSB+:PHASE_W];

  wire next_enable = start ? start_enable : enable_reg;
  wire [STEP_W-1:0] next_step = start ? start_step : step_reg;
  wire [BLANK_W-1:0] next_blank = start ? start_blank : blank_count_reg;
  wire [PHASE_W-1:0] next_phase = start ? start_phase : phase_reg + 1'b1;

  // The step index is the shifted phase modulo 128
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PHASE_W-1:0] shifted = next_phase >> next_step;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PHASE_W-1:0] step_offset = next_phase & ~({PHASE_W{1'b1}} << next_step);
  wire next_blanked = next_enable & (step_offset < {{(PHASE_W - BLANK_W) {1'b0}}, next_blank});

  always @(posedge clk) begin
    if (rst) begin
      enable_reg <= 1'b0;
    end else if (start) begin
      enable_reg <= start_enable;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      step_reg        <= start_step;
      blank_count_reg <= start_blank;
    end
    if (start | advance) begin
      phase_reg      <= next_phase;
      walsh_step_reg <= next_enable ? shifted[INDEX_BITS-1:0] : {INDEX_BITS{1'b0}};
      blank_reg      <= next_blanked;
    end
  end

  // --------------------------------------------------------------------------
  // Sign stage
  // --------------------------------------------------------------------------
  // Loaded with the vector register, from the copy of the buffer being read
  reg [NUM_ANT-1:0] sign_reg;
  reg [NUM_ENG-1:0] blank_copy_reg;

  wire [INDEX_W-1:0] read_copy = copy_word[consume_buffer];

  integer a;
  always @(posedge clk) begin
    if (vector_load) begin
      for (a = 0; a < NUM_ANT; a = a + 1) begin
        sign_reg[a] <= ^(read_copy[a*INDEX_BITS+:INDEX_BITS] & walsh_step_reg);
      end
      blank_copy_reg <= {NUM_ENG{blank_reg}};
    end
  end

  assign sign  = sign_reg;
  assign blank = blank_copy_reg;

endmodule
