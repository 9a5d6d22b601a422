// ============================================================================
// hx_reset_copy.v : replicated registered copies of a reset
// ============================================================================
`default_nettype none

module hx_reset_copy #(
    parameter COPIES = 1
) (
    input  wire              clk,
    input  wire              rst_in,
    output wire [COPIES-1:0] rst_out
);

  // Each copy is its own kept flop, because synthesis would otherwise merge
  // flops with one D input back into a single driver of every load.
  genvar i;
  generate
    for (i = 0; i < COPIES; i = i + 1) begin : g_copy
      reg copy_reg;

      (* keep *)
      always @(posedge clk) begin
        copy_reg <= rst_in;
      end

      assign rst_out[i] = copy_reg;
    end
  endgenerate

endmodule

`default_nettype wire
