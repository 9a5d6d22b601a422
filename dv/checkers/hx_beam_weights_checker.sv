// ============================================================================
// hx_beam_weights_checker.sv : weight window, fill and table rules
// ============================================================================

module hx_beam_weights_checker #(
    parameter NUM_ANT = 64,
    parameter BEAMS   = 4
) (
    input logic        clk,
    input logic        rst,
    input logic        win_valid,
    input logic        win_write,
    input logic        win_bank,
    input logic [ 1:0] win_beam,
    input logic [ 5:0] win_ant,
    input logic        win_word,
    input logic [31:0] win_wdata,
    input logic        win_done,
    input logic [31:0] win_rdata,
    input logic        fill_start,
    input logic        fill_buffer,
    input logic        fill_busy,
    input logic        fill_done,
    input logic        table_rd_valid,
    input logic        table_rd_buffer
);

  // A fill reads one bank entry per cycle and ends at most 16 cycles after its
  // last read. A window access that meets the read phase of its bank waits for
  // it, then takes two cycles.
  localparam int ENTRIES = BEAMS * NUM_ANT;
  localparam int FILL_LATENCY = 16;
  localparam int FILL_LIMIT = ENTRIES + FILL_LATENCY;
  localparam int WINDOW_LIMIT = ENTRIES + 2;

  // State is random until a reset has been seen at two edges, because the
  // first edge of the simulation may not reach the design
  logic reset_seen;
  logic reset_last;
  logic inactive;

  initial begin
    reset_seen = 1'b0;
    reset_last = 1'b0;
  end

  always @(posedge clk) begin
    reset_last <= rst;
    if (rst && reset_last) begin
      reset_seen <= 1'b1;
    end
  end

  assign inactive = rst || !reset_seen;

  // --------------------------------------------------------------------------
  // Shadow state
  // --------------------------------------------------------------------------
  logic win_valid_last;
  logic win_done_last;
  logic win_write_last;
  int   win_age;
  logic fill_open;
  logic fill_buffer_held;
  int   fill_age;
  logic buffer_filling;

  always @(posedge clk) begin
    if (inactive) begin
      win_valid_last   <= 1'b0;
      win_done_last    <= 1'b0;
      win_write_last   <= 1'b0;
      win_age          <= 0;
      fill_open        <= 1'b0;
      fill_buffer_held <= 1'b0;
      fill_age         <= 0;
    end else begin
      // Window access
      win_valid_last <= win_valid;
      win_done_last  <= win_done;
      win_write_last <= win_write;
      win_age        <= (win_valid && !win_done) ? win_age + 1 : 0;

      // Fill in progress, from its start to its fill_done
      if (fill_start) begin
        fill_open        <= 1'b1;
        fill_buffer_held <= fill_buffer;
        fill_age         <= 1;
      end else if (fill_done) begin
        fill_open <= 1'b0;
        fill_age  <= 0;
      end else if (fill_open) begin
        fill_age <= fill_age + 1;
      end
    end
  end

  function automatic logic buffer_in_fill(input logic buffer);
    return (fill_start && (fill_buffer == buffer)) ||
        (fill_open && !fill_done && (fill_buffer_held == buffer));
  endfunction

  assign buffer_filling = table_rd_valid && buffer_in_fill(table_rd_buffer);

  // --------------------------------------------------------------------------
  // Window port
  // --------------------------------------------------------------------------
  // An access is held up to its win_done. Its valid and fields are free in
  // the cycle of win_done, and the next access starts at the earliest in the
  // cycle after it.
  a_win_valid_held :
  assert property (@(posedge clk) disable iff (inactive)
      win_valid && !win_done |=> win_valid || win_done)
  else $error("win_valid dropped before win_done");

  a_win_fields_held :
  assert property (@(posedge clk) disable iff (inactive)
      win_valid && !win_done |=> !win_valid || $stable(
      {win_write, win_bank, win_beam, win_ant, win_word, win_wdata}
  ))
  else $error("window access fields changed before win_done");

  // win_done is registered, so it answers an access offered in the cycle
  // before and not yet answered
  a_win_done_once :
  assert property (@(posedge clk) disable iff (inactive) win_done |-> win_valid_last && !win_done_last)
  else $error("win_done without an unanswered access in the cycle before");

  a_win_write_rdata :
  assert property (@(posedge clk) disable iff (inactive) win_done && win_write_last |-> win_rdata == 0)
  else $error("win_rdata %h with the win_done of a write", win_rdata);

  a_win_latency :
  assert property (@(posedge clk) disable iff (inactive) win_valid |-> win_age <= WINDOW_LIMIT)
  else $error("window access unanswered after %0d cycles", win_age);

  // --------------------------------------------------------------------------
  // Fill
  // --------------------------------------------------------------------------
  a_fill_start_idle :
  assert property (@(posedge clk) disable iff (inactive) fill_start |-> !fill_busy)
  else $error("fill_start while fill_busy");

  a_fill_one_open :
  assert property (@(posedge clk) disable iff (inactive) fill_start |-> !fill_open || fill_done)
  else $error("fill_start before the previous fill_done");

  a_fill_done_started :
  assert property (@(posedge clk) disable iff (inactive) fill_done |-> fill_open)
  else $error("fill_done without a fill");

  a_fill_busy_span :
  assert property (@(posedge clk) disable iff (inactive) fill_busy == (fill_open && !fill_done))
  else $error("fill_busy %0d, fill open %0d, fill_done %0d", fill_busy, fill_open, fill_done);

  a_fill_latency :
  assert property (@(posedge clk) disable iff (inactive) fill_open |-> fill_age <= FILL_LIMIT)
  else $error("no fill_done %0d cycles after fill_start", fill_age);

  // --------------------------------------------------------------------------
  // Channel table
  // --------------------------------------------------------------------------
  a_table_read_outside_fill :
  assert property (@(posedge clk) disable iff (inactive) !buffer_filling)
  else $error("table read of buffer %0d during its own fill", table_rd_buffer);

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------
  // The outputs are flops, so they are quiet from the cycle after a reset edge
  a_quiet_after_reset :
  assert property (@(posedge clk) reset_seen && reset_last |-> !win_done && !fill_busy && !fill_done)
  else $error("win_done, fill_busy or fill_done high after a reset edge");

  a_outputs_known :
  assert property (@(posedge clk) disable iff (inactive) !$isunknown(
      {win_done, fill_busy, fill_done}
  ))
  else $error("win_done, fill_busy or fill_done is unknown");

endmodule
