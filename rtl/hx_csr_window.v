// ============================================================================
// hx_csr_window.v : weight window queue, shadow bank and refusal
// ============================================================================
`include "hx_defs.vh"

module hx_csr_window (
    input  wire                              clk,
    input  wire                              rst,
    // window accesses from the register channels
    input  wire                              wr_request,
    input  wire [`HX_BEAM_IDX_W+`HX_ANT_W:0] wr_sel,
    input  wire [       `HX_AXIL_DATA_W-1:0] wr_data,
    output wire                              wr_refuse,
    output wire                              wr_forward,
    output wire                              wr_wait,
    output wire                              wr_done,
    input  wire                              rd_request,
    input  wire [`HX_BEAM_IDX_W+`HX_ANT_W:0] rd_sel,
    output wire                              rd_wait,
    output wire                              rd_done,
    output wire [       `HX_AXIL_DATA_W-1:0] rd_data,
    // weight bank state
    input  wire                              applied_bank,
    input  wire                              commit_accept,
    input  wire                              commit_swap,
    input  wire                              swap_cancel,
    input  wire                              commit_busy,
    input  wire [        `HX_BEAM_BANKS-1:0] bank_frames,
    output wire                              shadow_bank,
    output wire                              shadow_busy,
    output wire                              refused,
    // weight window port
    output wire                              win_valid,
    output wire                              win_write,
    output wire                              win_bank,
    output wire [        `HX_BEAM_IDX_W-1:0] win_beam,
    output wire [             `HX_ANT_W-1:0] win_ant,
    output wire                              win_word,
    output wire [       `HX_AXIL_DATA_W-1:0] win_wdata,
    input  wire                              win_done,
    input  wire [       `HX_AXIL_DATA_W-1:0] win_rdata
);

  localparam DATA_W = `HX_AXIL_DATA_W;
  localparam WIN_SEL_W = `HX_BEAM_IDX_W + `HX_ANT_W + 1;

  // --------------------------------------------------------------------------
  // Shadow bank
  // --------------------------------------------------------------------------
  // The shadow bank is in use while a swap COMMIT waits for its ack or is
  // pending, or while a frame of that bank holds a slot.
  reg swap_commit_reg;

  always @(posedge clk) begin
    if (rst) begin
      swap_commit_reg <= 1'b0;
    end else if (commit_accept) begin
      swap_commit_reg <= commit_swap;
    end else if (swap_cancel) begin
      swap_commit_reg <= 1'b0;
    end
  end

  assign shadow_bank = !applied_bank;
  assign shadow_busy = (swap_commit_reg && commit_busy) || bank_frames[shadow_bank];

  // --------------------------------------------------------------------------
  // Refusal decision
  // --------------------------------------------------------------------------
  reg refused_reg;

  assign wr_refuse  = wr_request && shadow_busy;
  assign wr_forward = wr_request && !shadow_busy;

  always @(posedge clk) begin
    if (rst) begin
      refused_reg <= 1'b0;
    end else begin
      refused_reg <= wr_refuse;
    end
  end

  assign refused = refused_reg;

  // --------------------------------------------------------------------------
  // Access queue
  // --------------------------------------------------------------------------
  // Accesses wait in their channel until hx_beam answers, so at most one
  // write and one read are queued. The write goes first.
  reg                  wr_wait_reg;
  reg                  wr_queued_reg;
  reg                  wr_bank_reg;
  reg  [WIN_SEL_W-1:0] wr_sel_reg;
  reg  [   DATA_W-1:0] wr_data_reg;
  reg                  rd_wait_reg;
  reg                  rd_queued_reg;
  reg                  rd_bank_reg;
  reg  [WIN_SEL_W-1:0] rd_sel_reg;
  reg                  win_valid_reg;
  reg                  win_write_reg;
  reg                  win_bank_reg;
  reg  [WIN_SEL_W-1:0] win_sel_reg;
  reg  [   DATA_W-1:0] win_wdata_reg;

  wire                 win_answer = win_valid_reg && win_done;
  wire                 wr_start = wr_queued_reg && !win_valid_reg;
  wire                 rd_start = rd_queued_reg && !win_valid_reg && !wr_queued_reg;

  assign wr_done = win_answer && win_write_reg;
  assign rd_done = win_answer && !win_write_reg;
  assign wr_wait = wr_wait_reg;
  assign rd_wait = rd_wait_reg;

  // Bits 31:16 of a slope word are not stored
  localparam [DATA_W-1:0] SLOPE_MASK = (1 << `HX_BEAM_SLOPE_W) - 1;

  function [DATA_W-1:0] window_word;
    input [DATA_W-1:0] value;
    input slope;
    begin
      window_word = slope ? (value & SLOPE_MASK) : value;
    end
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      wr_wait_reg   <= 1'b0;
      wr_queued_reg <= 1'b0;
      rd_wait_reg   <= 1'b0;
      rd_queued_reg <= 1'b0;
      win_valid_reg <= 1'b0;
      win_write_reg <= 1'b0;
    end else begin
      if (wr_forward) begin
        wr_wait_reg   <= 1'b1;
        wr_queued_reg <= 1'b1;
      end else if (wr_start) begin
        wr_queued_reg <= 1'b0;
      end else if (wr_done) begin
        wr_wait_reg <= 1'b0;
      end

      if (rd_request) begin
        rd_wait_reg   <= 1'b1;
        rd_queued_reg <= 1'b1;
      end else if (rd_start) begin
        rd_queued_reg <= 1'b0;
      end else if (rd_done) begin
        rd_wait_reg <= 1'b0;
      end

      if (wr_start || rd_start) begin
        win_valid_reg <= 1'b1;
        win_write_reg <= wr_start;
      end else if (win_answer) begin
        win_valid_reg <= 1'b0;
      end
    end
  end

  // Byte enables do not apply, since the banks take whole words
  always @(posedge clk) begin
    if (wr_forward) begin
      wr_bank_reg <= shadow_bank;
      wr_sel_reg  <= wr_sel;
      wr_data_reg <= window_word(wr_data, wr_sel[0]);
    end
    if (rd_request) begin
      rd_bank_reg <= shadow_bank;
      rd_sel_reg  <= rd_sel;
    end
    if (wr_start) begin
      win_bank_reg  <= wr_bank_reg;
      win_sel_reg   <= wr_sel_reg;
      win_wdata_reg <= wr_data_reg;
    end else if (rd_start) begin
      win_bank_reg  <= rd_bank_reg;
      win_sel_reg   <= rd_sel_reg;
      win_wdata_reg <= {DATA_W{1'b0}};
    end
  end

  assign rd_data   = window_word(win_rdata, win_sel_reg[0]);

  assign win_valid = win_valid_reg;
  assign win_write = win_write_reg;
  assign win_bank  = win_bank_reg;
  assign win_beam  = win_sel_reg[1+`HX_ANT_W+:`HX_BEAM_IDX_W];
  assign win_ant   = win_sel_reg[1+:`HX_ANT_W];
  assign win_word  = win_sel_reg[0];
  assign win_wdata = win_wdata_reg;

endmodule
