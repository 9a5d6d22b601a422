// ============================================================================
// hx_ram_sp_checker.sv : hx_ram_sp access rules
// ============================================================================

module hx_ram_sp_checker #(
    parameter DEPTH = 256
) (
    input logic                     clk,
    input logic                     en,
    input logic                     we,
    input logic [$clog2(DEPTH)-1:0] addr
);

  initial begin
    assert (DEPTH >= 2)
    else $error("DEPTH must be at least 2");
  end

  // The RAM has no reset port. Its caller holds random state until the
  // first clock edge of its own reset, so checks start at the third edge.
  logic [1:0] edges;
  logic       settled;

  initial edges = 2'd0;

  always @(posedge clk) begin
    if (edges != 2'd3) begin
      edges <= edges + 2'd1;
    end
  end

  assign settled = (edges >= 2'd2);

  a_en_known :
  assert property (@(posedge clk) disable iff (!settled) !$isunknown(en))
  else $error("en is unknown");

  a_access_known :
  assert property (@(posedge clk) disable iff (!settled) en |-> !$isunknown(
      we
  ) && !$isunknown(
      addr
  ))
  else $error("we or addr unknown on an access");

  a_addr_range :
  assert property (@(posedge clk) disable iff (!settled) en |-> int'(addr) < DEPTH)
  else $error("addr %0d beyond DEPTH", addr);

endmodule
