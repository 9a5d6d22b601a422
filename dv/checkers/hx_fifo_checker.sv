// ============================================================================
// hx_fifo_checker.sv : hx_fifo occupancy and flag rules
// ============================================================================

module hx_fifo_checker #(
    parameter WIDTH   = 32,
    parameter DEPTH   = 16,
    parameter USE_RAM = 0
) (
    input logic                   clk,
    input logic                   rst,
    input logic                   s_valid,
    input logic                   s_ready,
    input logic [      WIDTH-1:0] s_data,
    input logic                   m_valid,
    input logic                   m_ready,
    input logic [      WIDTH-1:0] m_data,
    input logic [$clog2(DEPTH):0] count,
    input logic                   full,
    input logic                   empty
);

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

  logic push;
  logic pop;

  assign push = s_valid && s_ready;
  assign pop  = m_valid && m_ready;

  // Parameters
  initial begin
    assert (DEPTH >= 2 && (DEPTH & (DEPTH - 1)) == 0)
    else $error("DEPTH must be a power of two of at least 2");
    assert (USE_RAM == 0 || DEPTH >= 4)
    else $error("RAM storage needs DEPTH of at least 4");
  end

  // Count bounds
  a_count_bound :
  assert property (@(posedge clk) disable iff (inactive) count <= DEPTH)
  else $error("count %0d above DEPTH", count);

  a_count_step :
  assert property (@(posedge clk) disable iff (inactive) 1 |=> count == $past(
      count
  ) + $past(
      push
  ) - $past(
      pop
  ))
  else $error("count does not follow push and pop");

  // Flags
  a_full_flag :
  assert property (@(posedge clk) disable iff (inactive) full == (count == DEPTH))
  else $error("full flag disagrees with count");

  a_empty_flag :
  assert property (@(posedge clk) disable iff (inactive) empty == (count == 0))
  else $error("empty flag disagrees with count");

  // No overflow or underflow
  a_no_overflow :
  assert property (@(posedge clk) disable iff (inactive) s_ready == !full)
  else $error("s_ready high while full");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (inactive) m_valid == !empty)
  else $error("m_valid disagrees with empty");

  // Contents in order, none lost or repeated
  logic [WIDTH-1:0] contents[$];

  always @(posedge clk) begin
    if (inactive) begin
      contents.delete();
    end else begin
      if (pop) begin
        a_pop_order :
        assert (contents.size() != 0 && m_data == contents[0])
        else $error("m_data %h is not the oldest entry", m_data);
        if (contents.size() != 0) begin
          void'(contents.pop_front());
        end
      end
      if (push) begin
        contents.push_back(s_data);
      end
    end
  end

  a_count_contents :
  assert property (@(posedge clk) disable iff (inactive) 32'(count) == contents.size())
  else $error("count %0d with %0d entries held", count, contents.size());

  // Empty after a reset held over two edges, so that the first edge
  // of the simulation is not taken as a reset
  a_reset_empty :
  assert property (@(posedge clk) rst ##1 rst |=> empty && count == 0)
  else $error("not empty after reset");

endmodule
