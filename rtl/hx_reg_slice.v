// ============================================================================
// hx_reg_slice.v : full-throughput valid/ready register slice
// ============================================================================
`default_nettype none

module hx_reg_slice #(
    parameter WIDTH = 32
) (
    input  wire             clk,
    input  wire             rst,
    input  wire             s_valid,
    output wire             s_ready,
    input  wire [WIDTH-1:0] s_data,
    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data
);

  reg              m_valid_reg;
  reg  [WIDTH-1:0] m_data_reg;
  reg              skid_valid_reg;
  reg  [WIDTH-1:0] skid_data_reg;

  wire             accept;
  wire             output_free;

  // No transfer is accepted or offered while in reset
  assign s_ready     = !skid_valid_reg && !rst;
  assign accept      = s_valid && s_ready;
  assign output_free = m_ready || !m_valid_reg;

  // Control
  always @(posedge clk) begin
    if (rst) begin
      m_valid_reg    <= 1'b0;
      skid_valid_reg <= 1'b0;
    end else if (output_free) begin
      m_valid_reg    <= skid_valid_reg || accept;
      skid_valid_reg <= 1'b0;
    end else if (accept) begin
      skid_valid_reg <= 1'b1;
    end
  end

  // Data
  always @(posedge clk) begin
    if (output_free) begin
      if (skid_valid_reg) begin
        m_data_reg <= skid_data_reg;
      end else if (accept) begin
        m_data_reg <= s_data;
      end
    end else if (accept) begin
      skid_data_reg <= s_data;
    end
  end

  assign m_valid = m_valid_reg && !rst;
  assign m_data  = m_data_reg;

endmodule

`default_nettype wire
