// ============================================================================
// hx_tile_drain.v : tile shadow bank and cell drain
// ============================================================================
`include "hx_defs.vh"
`default_nettype none

module hx_tile_drain #(
    parameter DIM   = `HX_TILE_DIM,
    parameter ACC_W = `HX_ACC_W,
    parameter TAG_W = `HX_UTAG_W,
    parameter TAIL  = `HX_DRAIN_TAIL
) (
    input  wire                     clk,
    input  wire                     rst,
    input  wire                     transfer,
    input  wire [DIM*DIM*ACC_W-1:0] sum_re,
    input  wire [DIM*DIM*ACC_W-1:0] sum_im,
    input  wire [        TAG_W-1:0] tag,
    output wire                     drain_tail,
    output wire                     m_drain_valid,
    input  wire                     m_drain_ready,
    output wire [    `HX_LTA_W-1:0] m_drain_re,
    output wire [    `HX_LTA_W-1:0] m_drain_im,
    output wire [2*$clog2(DIM)-1:0] m_drain_cell,
    output wire [        TAG_W-1:0] m_drain_tag,
    output wire                     m_drain_last
);

  localparam NUM_CELLS = DIM * DIM;
  localparam CELL_INDEX_W = 2 * $clog2(DIM);
  localparam ROW_W = DIM * ACC_W;
  localparam COUNT_W = CELL_INDEX_W + 2;
  localparam [CELL_INDEX_W-1:0] FINAL_CELL = NUM_CELLS[CELL_INDEX_W-1:0] - 1'b1;
  localparam [COUNT_W-1:0] CELLS = NUM_CELLS[COUNT_W-1:0];
  localparam [COUNT_W-1:0] TAIL_CELLS = TAIL[COUNT_W-1:0];

  // --------------------------------------------------------------------------
  // Shadow bank
  // --------------------------------------------------------------------------
  // One register group per row (2 x DIM x ACC_W bits, 800 at DIM = 16), each
  // behind the transfer clock gate. The whole bank loads in one cycle from
  // every accumulator at once, which a RAM cannot do.
  wire shadow_clk;

  hx_clock_gate u_shadow_gate (
      .clk    (clk),
      .en     (transfer),
      .test_en(1'b0),
      .gclk   (shadow_clk)
  );

  wire [ROW_W-1:0] row_re[0:DIM-1];
  wire [ROW_W-1:0] row_im[0:DIM-1];
  reg [TAG_W-1:0] shadow_tag_reg;

  genvar r;
  generate
    for (r = 0; r < DIM; r = r + 1) begin : gen_row
      reg [ROW_W-1:0] shadow_re_reg;
      reg [ROW_W-1:0] shadow_im_reg;

      always @(posedge shadow_clk) begin
        shadow_re_reg <= sum_re[r*ROW_W+:ROW_W];
        shadow_im_reg <= sum_im[r*ROW_W+:ROW_W];
      end

      assign row_re[r] = shadow_re_reg;
      assign row_im[r] = shadow_im_reg;
    end
  endgenerate

  always @(posedge shadow_clk) begin
    shadow_tag_reg <= tag;
  end

  // --------------------------------------------------------------------------
  // Read pointer
  // --------------------------------------------------------------------------
  reg                     shadow_full_reg;
  reg                     shadow_final_reg;
  reg  [CELL_INDEX_W-1:0] read_cell_reg;
  reg                     out_valid_reg;

  wire                    read = shadow_full_reg & (~out_valid_reg | m_drain_ready);
  wire                    final_read = read & shadow_final_reg;

  reg                     shadow_full_next;
  reg  [CELL_INDEX_W-1:0] read_cell_next;
  reg                     out_valid_next;

  always @(*) begin
    shadow_full_next = shadow_full_reg;
    if (transfer) begin
      shadow_full_next = 1'b1;
    end else if (final_read) begin
      shadow_full_next = 1'b0;
    end
  end

  always @(*) begin
    read_cell_next = read_cell_reg;
    if (final_read) begin
      read_cell_next = {CELL_INDEX_W{1'b0}};
    end else if (read) begin
      read_cell_next = read_cell_reg + 1'b1;
    end
  end

  always @(*) begin
    out_valid_next = out_valid_reg;
    if (read) begin
      out_valid_next = 1'b1;
    end else if (m_drain_ready) begin
      out_valid_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      shadow_full_reg  <= 1'b0;
      shadow_final_reg <= 1'b0;
      read_cell_reg    <= {CELL_INDEX_W{1'b0}};
      out_valid_reg    <= 1'b0;
    end else begin
      shadow_full_reg  <= shadow_full_next;
      shadow_final_reg <= shadow_full_next & (read_cell_next == FINAL_CELL);
      read_cell_reg    <= read_cell_next;
      out_valid_reg    <= out_valid_next;
    end
  end

  // --------------------------------------------------------------------------
  // Drain tail flag
  // --------------------------------------------------------------------------
  // Cells not yet accepted, counted from the next state so that the flag
  // shows the count at the start of its own cycle.
  wire [COUNT_W-1:0] shadow_left_next = shadow_full_next ?
      CELLS - {2'b00, read_cell_next} : {COUNT_W{1'b0}};
  wire [COUNT_W-1:0] undrained_next = shadow_left_next + {{(COUNT_W - 1) {1'b0}}, out_valid_next};

  reg drain_tail_reg;

  always @(posedge clk) begin
    if (rst) begin
      drain_tail_reg <= 1'b1;
    end else begin
      drain_tail_reg <= (undrained_next <= TAIL_CELLS);
    end
  end

  // --------------------------------------------------------------------------
  // Output register
  // --------------------------------------------------------------------------
  // The row select and then the cell select are taken in one cycle into the
  // output register, which splits the wide select from the consumer's logic.
  localparam ROW_INDEX_W = $clog2(DIM);

  wire [ ROW_INDEX_W-1:0] read_row = read_cell_reg[CELL_INDEX_W-1:ROW_INDEX_W];
  wire [ ROW_INDEX_W-1:0] read_col = read_cell_reg[ROW_INDEX_W-1:0];
  wire [       ROW_W-1:0] read_row_re = row_re[read_row];
  wire [       ROW_W-1:0] read_row_im = row_im[read_row];

  reg  [       ACC_W-1:0] out_re_reg;
  reg  [       ACC_W-1:0] out_im_reg;
  reg  [CELL_INDEX_W-1:0] out_cell_reg;
  reg  [       TAG_W-1:0] out_tag_reg;
  reg                     out_last_reg;

  always @(posedge clk) begin
    if (read) begin
      out_re_reg   <= read_row_re[read_col*ACC_W+:ACC_W];
      out_im_reg   <= read_row_im[read_col*ACC_W+:ACC_W];
      out_cell_reg <= read_cell_reg;
      out_tag_reg  <= shadow_tag_reg;
      out_last_reg <= shadow_final_reg;
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  // The valid comes straight from its flop. It clears at the first reset
  // edge, so it may still be high in the first cycle of reset, when the
  // consumer is in reset too.
  assign drain_tail    = drain_tail_reg;
  assign m_drain_valid = out_valid_reg;
  assign m_drain_re    = {{(`HX_LTA_W - ACC_W) {out_re_reg[ACC_W-1]}}, out_re_reg};
  assign m_drain_im    = {{(`HX_LTA_W - ACC_W) {out_im_reg[ACC_W-1]}}, out_im_reg};
  assign m_drain_cell  = out_cell_reg;
  assign m_drain_tag   = out_tag_reg;
  assign m_drain_last  = out_last_reg;

endmodule

`default_nettype wire
