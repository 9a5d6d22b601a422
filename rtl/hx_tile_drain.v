// ============================================================================
// hx_tile_drain.v : tile shadow bank and cell drain
// ============================================================================
`include "hx_defs.vh"
`default_nettype none

module hx_tile_drain #(
    parameter DIM   = `HX_TILE_DIM,
    parameter ACC_W = `HX_ACC_W,
    parameter TAG_W = `HX_UTAG_W
) (
    input  wire                     clk,
    input  wire                     rst,
    input  wire                     transfer,
    input  wire [DIM*DIM*ACC_W-1:0] sum_re,
    input  wire [DIM*DIM*ACC_W-1:0] sum_im,
    input  wire [        TAG_W-1:0] tag,
    output wire                     shadow_free,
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
  localparam [CELL_INDEX_W-1:0] FINAL_CELL = NUM_CELLS[CELL_INDEX_W-1:0] - 1'b1;

  // --------------------------------------------------------------------------
  // Shadow bank
  // --------------------------------------------------------------------------
  // The bank has its own gated clock, enabled only in the cycle of a unit
  // transfer, so its flops hold without a feedback mux.
  wire shadow_clk;

  hx_clock_gate u_shadow_gate (
      .clk    (clk),
      .en     (transfer),
      .test_en(1'b0),
      .gclk   (shadow_clk)
  );

  reg [NUM_CELLS*ACC_W-1:0] shadow_re_reg;
  reg [NUM_CELLS*ACC_W-1:0] shadow_im_reg;
  reg [          TAG_W-1:0] shadow_tag_reg;

  always @(posedge shadow_clk) begin
    shadow_re_reg  <= sum_re;
    shadow_im_reg  <= sum_im;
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

  always @(posedge clk) begin
    if (rst) begin
      shadow_full_reg  <= 1'b0;
      shadow_final_reg <= 1'b0;
      read_cell_reg    <= {CELL_INDEX_W{1'b0}};
    end else begin
      shadow_full_reg  <= shadow_full_next;
      shadow_final_reg <= shadow_full_next & (read_cell_next == FINAL_CELL);
      read_cell_reg    <= read_cell_next;
    end
  end

  // --------------------------------------------------------------------------
  // Output register
  // --------------------------------------------------------------------------
  // The cell select is registered here, which splits the wide select from
  // the consumer's logic.
  reg [       ACC_W-1:0] out_re_reg;
  reg [       ACC_W-1:0] out_im_reg;
  reg [CELL_INDEX_W-1:0] out_cell_reg;
  reg [       TAG_W-1:0] out_tag_reg;
  reg                    out_last_reg;

  always @(posedge clk) begin
    if (rst) begin
      out_valid_reg <= 1'b0;
    end else if (read) begin
      out_valid_reg <= 1'b1;
    end else if (m_drain_ready) begin
      out_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (read) begin
      out_re_reg   <= shadow_re_reg[read_cell_reg*ACC_W+:ACC_W];
      out_im_reg   <= shadow_im_reg[read_cell_reg*ACC_W+:ACC_W];
      out_cell_reg <= read_cell_reg;
      out_tag_reg  <= shadow_tag_reg;
      out_last_reg <= shadow_final_reg;
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  // shadow_free is used combinationally by the scheduler, so the ready term
  // passes through one AND-OR only. Both outputs are held low during reset,
  // including its first cycle.
  wire free_now = ~rst & (~shadow_full_reg | (shadow_final_reg & ~out_valid_reg));

  assign shadow_free   = free_now | (shadow_final_reg & m_drain_ready & ~rst);

  assign m_drain_valid = out_valid_reg & ~rst;
  assign m_drain_re    = {{(`HX_LTA_W - ACC_W) {out_re_reg[ACC_W-1]}}, out_re_reg};
  assign m_drain_im    = {{(`HX_LTA_W - ACC_W) {out_im_reg[ACC_W-1]}}, out_im_reg};
  assign m_drain_cell  = out_cell_reg;
  assign m_drain_tag   = out_tag_reg;
  assign m_drain_last  = out_last_reg;

endmodule

`default_nettype wire
