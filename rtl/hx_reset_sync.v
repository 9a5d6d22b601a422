// ============================================================================
// hx_reset_sync.v : reset synchronizer, async assert, sync release
// ============================================================================
`default_nettype none

module hx_reset_sync (
    input  wire clk,
    input  wire rst_n,
    output wire rst
);

  // Asserted at once from the pin, released through two flops so that the
  // release edge is clean at clk.
  reg [1:0] sync_reg;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_reg <= 2'b11;
    end else begin
      sync_reg <= {sync_reg[0], 1'b0};
    end
  end

  assign rst = sync_reg[1];

endmodule

`default_nettype wire
