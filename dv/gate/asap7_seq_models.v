// ============================================================================
// asap7_seq_models.v : ASAP7 sequential cells for Verilator
// ============================================================================
// The PDK models of these cells are built on UDP tables, which Verilator
// turns into several kilobytes of C++ per flop. These models follow the
// cell functions of the PDK models and are used only by make gate-test.
// make gate-reset runs the PDK models themselves in Icarus.
`default_nettype none

// ----------------------------------------------------------------------------
// Flops
// ----------------------------------------------------------------------------
module DFFHQNx1_ASAP7_75t_R (
    output reg  QN,
    input  wire D,
    input  wire CLK
);

  always @(posedge CLK) begin
    QN <= ~D;
  end

endmodule

module DFFHQNx2_ASAP7_75t_R (
    output reg  QN,
    input  wire D,
    input  wire CLK
);

  always @(posedge CLK) begin
    QN <= ~D;
  end

endmodule

module DFFHQNx3_ASAP7_75t_R (
    output reg  QN,
    input  wire D,
    input  wire CLK
);

  always @(posedge CLK) begin
    QN <= ~D;
  end

endmodule

module DFFHQx4_ASAP7_75t_R (
    output reg  Q,
    input  wire D,
    input  wire CLK
);

  always @(posedge CLK) begin
    Q <= D;
  end

endmodule

module DFFASRHQNx1_ASAP7_75t_R (
    output reg  QN,
    input  wire D,
    input  wire RESETN,
    input  wire SETN,
    input  wire CLK
);

  // SETN wins when both are low, as in the PDK model. Releasing SETN while
  // RESETN is still low leaves QN at 0 here, where the PDK model sets it to
  // 1, so the model holds only while the two are never low together (the
  // reset synchronizer ties RESETN high).
  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) begin
      QN <= 1'b0;
    end else if (!RESETN) begin
      QN <= 1'b1;
    end else begin
      QN <= ~D;
    end
  end

endmodule

module DFFLQNx1_ASAP7_75t_R (
    output reg  QN,
    input  wire D,
    input  wire CLK
);

  always @(negedge CLK) begin
    QN <= ~D;
  end

endmodule

module DFFLQNx2_ASAP7_75t_R (
    output reg  QN,
    input  wire D,
    input  wire CLK
);

  always @(negedge CLK) begin
    QN <= ~D;
  end

endmodule

module DFFLQNx3_ASAP7_75t_R (
    output reg  QN,
    input  wire D,
    input  wire CLK
);

  always @(negedge CLK) begin
    QN <= ~D;
  end

endmodule

module DFFLQx4_ASAP7_75t_R (
    output reg  Q,
    input  wire D,
    input  wire CLK
);

  always @(negedge CLK) begin
    Q <= D;
  end

endmodule

// ----------------------------------------------------------------------------
// Latches
// ----------------------------------------------------------------------------
module DHLx1_ASAP7_75t_R (
    output reg  Q,
    input  wire D,
    input  wire CLK
);

  always @(*) begin
    if (CLK) begin
      Q = D;
    end
  end

endmodule

module DHLx2_ASAP7_75t_R (
    output reg  Q,
    input  wire D,
    input  wire CLK
);

  always @(*) begin
    if (CLK) begin
      Q = D;
    end
  end

endmodule

module DHLx3_ASAP7_75t_R (
    output reg  Q,
    input  wire D,
    input  wire CLK
);

  always @(*) begin
    if (CLK) begin
      Q = D;
    end
  end

endmodule

module DLLx1_ASAP7_75t_R (
    output reg  Q,
    input  wire D,
    input  wire CLK
);

  always @(*) begin
    if (!CLK) begin
      Q = D;
    end
  end

endmodule

module DLLx2_ASAP7_75t_R (
    output reg  Q,
    input  wire D,
    input  wire CLK
);

  always @(*) begin
    if (!CLK) begin
      Q = D;
    end
  end

endmodule

module DLLx3_ASAP7_75t_R (
    output reg  Q,
    input  wire D,
    input  wire CLK
);

  always @(*) begin
    if (!CLK) begin
      Q = D;
    end
  end

endmodule

// ----------------------------------------------------------------------------
// Clock gates
// ----------------------------------------------------------------------------
module ICGx1_ASAP7_75t_R (
    output wire GCLK,
    input  wire ENA,
    input  wire SE,
    input  wire CLK
);

  reg enable;

  always @(*) begin
    if (!CLK) begin
      enable = ENA | SE;
    end
  end

  assign GCLK = CLK & enable;

endmodule

module ICGx2_ASAP7_75t_R (
    output wire GCLK,
    input  wire ENA,
    input  wire SE,
    input  wire CLK
);

  reg enable;

  always @(*) begin
    if (!CLK) begin
      enable = ENA | SE;
    end
  end

  assign GCLK = CLK & enable;

endmodule

module ICGx2p67DC_ASAP7_75t_R (
    output wire GCLK,
    input  wire ENA,
    input  wire SE,
    input  wire CLK
);

  reg enable;

  always @(*) begin
    if (!CLK) begin
      enable = ENA | SE;
    end
  end

  assign GCLK = CLK & enable;

endmodule

module ICGx3_ASAP7_75t_R (
    output wire GCLK,
    input  wire ENA,
    input  wire SE,
    input  wire CLK
);

  reg enable;

  always @(*) begin
    if (!CLK) begin
      enable = ENA | SE;
    end
  end

  assign GCLK = CLK & enable;

endmodule

module ICGx4_ASAP7_75t_R (
    output wire GCLK,
    input  wire ENA,
    input  wire SE,
    input  wire CLK
);

  reg enable;

  always @(*) begin
    if (!CLK) begin
      enable = ENA | SE;
    end
  end

  assign GCLK = CLK & enable;

endmodule

module ICGx4DC_ASAP7_75t_R (
    output wire GCLK,
    input  wire ENA,
    input  wire SE,
    input  wire CLK
);

  reg enable;

  always @(*) begin
    if (!CLK) begin
      enable = ENA | SE;
    end
  end

  assign GCLK = CLK & enable;

endmodule

module ICGx5_ASAP7_75t_R (
    output wire GCLK,
    input  wire ENA,
    input  wire SE,
    input  wire CLK
);

  reg enable;

  always @(*) begin
    if (!CLK) begin
      enable = ENA | SE;
    end
  end

  assign GCLK = CLK & enable;

endmodule

module ICGx5p33DC_ASAP7_75t_R (
    output wire GCLK,
    input  wire ENA,
    input  wire SE,
    input  wire CLK
);

  reg enable;

  always @(*) begin
    if (!CLK) begin
      enable = ENA | SE;
    end
  end

  assign GCLK = CLK & enable;

endmodule

module ICGx6p67DC_ASAP7_75t_R (
    output wire GCLK,
    input  wire ENA,
    input  wire SE,
    input  wire CLK
);

  reg enable;

  always @(*) begin
    if (!CLK) begin
      enable = ENA | SE;
    end
  end

  assign GCLK = CLK & enable;

endmodule

module ICGx8DC_ASAP7_75t_R (
    output wire GCLK,
    input  wire ENA,
    input  wire SE,
    input  wire CLK
);

  reg enable;

  always @(*) begin
    if (!CLK) begin
      enable = ENA | SE;
    end
  end

  assign GCLK = CLK & enable;

endmodule

`default_nettype wire
