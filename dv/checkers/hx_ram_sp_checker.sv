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

  // The RAM has no reset, so these hold in every cycle
  a_en_known :
  assert property (@(posedge clk) !$isunknown(en))
  else $error("en is unknown");

  a_access_known :
  assert property (@(posedge clk) en |-> !$isunknown(we) && !$isunknown(addr))
  else $error("we or addr unknown on an access");

  a_addr_range :
  assert property (@(posedge clk) en |-> int'(addr) < DEPTH)
  else $error("addr %0d beyond DEPTH", addr);

endmodule
