// ============================================================================
// hx_xeng_reset_x_tb.v : reset from X of the synthesized block
// ============================================================================
`timescale 1ns / 1ps
`include "hx_defs.vh"
`default_nettype none

module hx_xeng_reset_x_tb;

  // The cells have no delays, so the period only orders the events
  localparam HALF_PERIOD = 1;
  localparam RESET_CYCLES = 32;
  localparam RUN_CYCLES = 256;
  localparam CONTROL_COUNT = 14;
  localparam HANDSHAKE_COUNT = 13;

  reg                        clk = 1'b0;
  reg                        rst_n = 1'b0;

  // ==========================================================================
  // Block under test
  // ==========================================================================
  wire                       irq;
  wire                       s_axis_tready;
  wire [     `HX_AXIS_W-1:0] m_axis_tdata;
  wire [`HX_AXIS_KEEP_W-1:0] m_axis_tkeep;
  wire                       m_axis_tlast;
  wire                       m_axis_tvalid;
  wire [     `HX_AXIS_W-1:0] m_axis_beam_tdata;
  wire [`HX_AXIS_KEEP_W-1:0] m_axis_beam_tkeep;
  wire                       m_axis_beam_tlast;
  wire                       m_axis_beam_tvalid;
  wire [   `HX_AXI_ID_W-1:0] m_axi_awid;
  wire [ `HX_AXI_ADDR_W-1:0] m_axi_awaddr;
  wire [                7:0] m_axi_awlen;
  wire [                2:0] m_axi_awsize;
  wire [                1:0] m_axi_awburst;
  wire                       m_axi_awlock;
  wire [                3:0] m_axi_awcache;
  wire [                2:0] m_axi_awprot;
  wire                       m_axi_awvalid;
  wire [ `HX_AXI_DATA_W-1:0] m_axi_wdata;
  wire [ `HX_AXI_STRB_W-1:0] m_axi_wstrb;
  wire                       m_axi_wlast;
  wire                       m_axi_wvalid;
  wire                       m_axi_bready;
  wire [   `HX_AXI_ID_W-1:0] m_axi_arid;
  wire [ `HX_AXI_ADDR_W-1:0] m_axi_araddr;
  wire [                7:0] m_axi_arlen;
  wire [                2:0] m_axi_arsize;
  wire [                1:0] m_axi_arburst;
  wire                       m_axi_arlock;
  wire [                3:0] m_axi_arcache;
  wire [                2:0] m_axi_arprot;
  wire                       m_axi_arvalid;
  wire                       m_axi_rready;
  wire                       s_axil_awready;
  wire                       s_axil_wready;
  wire [                1:0] s_axil_bresp;
  wire                       s_axil_bvalid;
  wire                       s_axil_arready;
  wire [`HX_AXIL_DATA_W-1:0] s_axil_rdata;
  wire [                1:0] s_axil_rresp;
  wire                       s_axil_rvalid;

  // Idle inputs: no traffic offered, every sink ready
  hx_xeng u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .irq               (irq),
      .s_axis_tdata      ({`HX_AXIS_W{1'b0}}),
      .s_axis_tkeep      ({`HX_AXIS_KEEP_W{1'b0}}),
      .s_axis_tlast      (1'b0),
      .s_axis_tvalid     (1'b0),
      .s_axis_tready     (s_axis_tready),
      .m_axis_tdata      (m_axis_tdata),
      .m_axis_tkeep      (m_axis_tkeep),
      .m_axis_tlast      (m_axis_tlast),
      .m_axis_tvalid     (m_axis_tvalid),
      .m_axis_tready     (1'b1),
      .m_axis_beam_tdata (m_axis_beam_tdata),
      .m_axis_beam_tkeep (m_axis_beam_tkeep),
      .m_axis_beam_tlast (m_axis_beam_tlast),
      .m_axis_beam_tvalid(m_axis_beam_tvalid),
      .m_axis_beam_tready(1'b1),
      .m_axi_awid        (m_axi_awid),
      .m_axi_awaddr      (m_axi_awaddr),
      .m_axi_awlen       (m_axi_awlen),
      .m_axi_awsize      (m_axi_awsize),
      .m_axi_awburst     (m_axi_awburst),
      .m_axi_awlock      (m_axi_awlock),
      .m_axi_awcache     (m_axi_awcache),
      .m_axi_awprot      (m_axi_awprot),
      .m_axi_awvalid     (m_axi_awvalid),
      .m_axi_awready     (1'b1),
      .m_axi_wdata       (m_axi_wdata),
      .m_axi_wstrb       (m_axi_wstrb),
      .m_axi_wlast       (m_axi_wlast),
      .m_axi_wvalid      (m_axi_wvalid),
      .m_axi_wready      (1'b1),
      .m_axi_bid         ({`HX_AXI_ID_W{1'b0}}),
      .m_axi_bresp       (2'b00),
      .m_axi_bvalid      (1'b0),
      .m_axi_bready      (m_axi_bready),
      .m_axi_arid        (m_axi_arid),
      .m_axi_araddr      (m_axi_araddr),
      .m_axi_arlen       (m_axi_arlen),
      .m_axi_arsize      (m_axi_arsize),
      .m_axi_arburst     (m_axi_arburst),
      .m_axi_arlock      (m_axi_arlock),
      .m_axi_arcache     (m_axi_arcache),
      .m_axi_arprot      (m_axi_arprot),
      .m_axi_arvalid     (m_axi_arvalid),
      .m_axi_arready     (1'b1),
      .m_axi_rid         ({`HX_AXI_ID_W{1'b0}}),
      .m_axi_rdata       ({`HX_AXI_DATA_W{1'b0}}),
      .m_axi_rresp       (2'b00),
      .m_axi_rlast       (1'b0),
      .m_axi_rvalid      (1'b0),
      .m_axi_rready      (m_axi_rready),
      .s_axil_awaddr     ({`HX_AXIL_ADDR_W{1'b0}}),
      .s_axil_awprot     (3'b000),
      .s_axil_awvalid    (1'b0),
      .s_axil_awready    (s_axil_awready),
      .s_axil_wdata      ({`HX_AXIL_DATA_W{1'b0}}),
      .s_axil_wstrb      ({(`HX_AXIL_DATA_W / 8) {1'b0}}),
      .s_axil_wvalid     (1'b0),
      .s_axil_wready     (s_axil_wready),
      .s_axil_bresp      (s_axil_bresp),
      .s_axil_bvalid     (s_axil_bvalid),
      .s_axil_bready     (1'b1),
      .s_axil_araddr     ({`HX_AXIL_ADDR_W{1'b0}}),
      .s_axil_arprot     (3'b000),
      .s_axil_arvalid    (1'b0),
      .s_axil_arready    (s_axil_arready),
      .s_axil_rdata      (s_axil_rdata),
      .s_axil_rresp      (s_axil_rresp),
      .s_axil_rvalid     (s_axil_rvalid),
      .s_axil_rready     (1'b1)
  );

  // ==========================================================================
  // Control outputs
  // ==========================================================================
  // Every valid and ready sits below irq, in the order of the names below
  wire [CONTROL_COUNT-1:0] control = {
    irq,
    s_axis_tready,
    m_axis_tvalid,
    m_axis_beam_tvalid,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready,
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid
  };

  function [8*18-1:0] control_name;
    input integer index;
    begin
      case (index)
        13:      control_name = "irq";
        12:      control_name = "s_axis_tready";
        11:      control_name = "m_axis_tvalid";
        10:      control_name = "m_axis_beam_tvalid";
        9:       control_name = "m_axi_awvalid";
        8:       control_name = "m_axi_wvalid";
        7:       control_name = "m_axi_bready";
        6:       control_name = "m_axi_arvalid";
        5:       control_name = "m_axi_rready";
        4:       control_name = "s_axil_awready";
        3:       control_name = "s_axil_wready";
        2:       control_name = "s_axil_bvalid";
        1:       control_name = "s_axil_arready";
        default: control_name = "s_axil_rvalid";
      endcase
    end
  endfunction

  // ==========================================================================
  // Clock and checks
  // ==========================================================================
  always #HALF_PERIOD clk = ~clk;

  integer cycle;
  integer index;
  integer errors;
  integer first_known[0:CONTROL_COUNT-1];

  initial begin
    errors = 0;
    for (index = 0; index < CONTROL_COUNT; index = index + 1) begin
      first_known[index] = -1;
    end

    // Reset held from time 0
    for (cycle = 0; cycle < RESET_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      for (index = 0; index < CONTROL_COUNT; index = index + 1) begin
        if (first_known[index] < 0 && (control[index] === 1'b0 || control[index] === 1'b1)) begin
          first_known[index] = cycle;
        end
        if (index < HANDSHAKE_COUNT && control[index] !== 1'b0) begin
          errors = errors + 1;
          $display("reset cycle %0d: %0s is %b with rst_n low", cycle, control_name(index),
                   control[index]);
        end
      end
    end
    if (control[CONTROL_COUNT-1] !== 1'b0 && control[CONTROL_COUNT-1] !== 1'b1) begin
      errors = errors + 1;
      $display("reset cycle %0d: irq is %b at the end of reset", RESET_CYCLES - 1,
               control[CONTROL_COUNT-1]);
    end

    // Released, idle inputs
    rst_n = 1'b1;
    for (cycle = 0; cycle < RUN_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      for (index = 0; index < CONTROL_COUNT; index = index + 1) begin
        if (control[index] !== 1'b0 && control[index] !== 1'b1) begin
          errors = errors + 1;
          $display("cycle %0d after reset: %0s is %b", cycle, control_name(index), control[index]);
        end
      end
    end

    for (index = CONTROL_COUNT - 1; index >= 0; index = index - 1) begin
      $display("%-18s first known in reset cycle %0d, %b after %0d cycles out of reset",
               control_name(index), first_known[index], control[index], RUN_CYCLES);
    end
    if (errors == 0) begin
      $display("hx_xeng_reset_x_tb: pass, %0d control outputs known", CONTROL_COUNT);
    end else begin
      $display("hx_xeng_reset_x_tb: fail, %0d errors", errors);
    end
    $finish;
  end

endmodule

`default_nettype wire
