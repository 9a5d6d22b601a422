// ============================================================================
// hx_ram_macro.v : one ASAP7 fakeram macro by size
// ============================================================================
`default_nettype none

module hx_ram_macro #(
    parameter WIDTH = 256,
    parameter DEPTH = 256
) (
    input  wire                     clk,
    input  wire                     en,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata
);

  generate
    if (DEPTH == 256 && WIDTH == 256) begin : g_256x256
      fakeram7_256x256 u_ram (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (DEPTH == 64 && WIDTH == 256) begin : g_64x256
      fakeram7_64x256 u_ram (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (DEPTH == 2048 && WIDTH == 39) begin : g_2048x39
      fakeram7_2048x39 u_ram (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (DEPTH == 256 && WIDTH == 32) begin : g_256x32
      fakeram7_256x32 u_ram (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (DEPTH == 256 && WIDTH == 34) begin : g_256x34
      fakeram7_256x34 u_ram (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (DEPTH == 128 && WIDTH == 64) begin : g_128x64
      fakeram7_128x64 u_ram (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else begin : g_no_macro
      // An unknown size has no macro, so elaboration stops here
      hx_ram_macro_size_not_available u_missing ();
    end
  endgenerate

endmodule

`default_nettype wire
