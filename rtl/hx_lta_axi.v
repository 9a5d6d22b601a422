// ============================================================================
// hx_lta_axi.v : read address arbiter and read data routing
// ============================================================================
`default_nettype none
`include "hx_defs.vh"

module hx_lta_axi #(
    parameter READOUT_BEATS = 80
) (
    input  wire                                                                 clk,
    input  wire                                                                 rst,
    // RMW read address register
    input  wire                                                                 s_rmw_ar_valid,
    output wire                                                                 s_rmw_ar_ready,
    input  wire [`HX_AXI_ADDR_W-$clog2(`HX_RMW_BURST_BEATS*`HX_BEAT_BYTES)-1:0] s_rmw_ar_burst,
    // Readout reads
    input  wire                                                                 s_rd_valid,
    output wire                                                                 s_rd_ready,
    input  wire [                                           `HX_AXI_ADDR_W-1:0] s_rd_addr,
    input  wire [                                                          7:0] s_rd_len,
    input  wire                                                                 readout_release,
    // Read address channel
    output wire                                                                 m_axi_arvalid,
    input  wire                                                                 m_axi_arready,
    output wire [                                             `HX_AXI_ID_W-1:0] m_axi_arid,
    output wire [                                           `HX_AXI_ADDR_W-1:0] m_axi_araddr,
    output wire [                                                          7:0] m_axi_arlen,
    // Read data channel
    input  wire                                                                 m_axi_rvalid,
    input  wire [                                             `HX_AXI_ID_W-1:0] m_axi_rid,
    input  wire [                                           `HX_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire                                                                 m_axi_rlast,
    input  wire                                                                 m_axi_rerror,
    // Read data buffer write
    output wire                                                                 rdb_wr_valid,
    output wire                                                                 rdb_wr_readout,
    output wire [                                           `HX_AXI_DATA_W-1:0] rdb_wr_data,
    output wire                                                                 rdb_wr_last,
    output wire                                                                 rdb_wr_error,
    // Status
    output wire                                                                 busy
);

  localparam BURST_LSB = $clog2(`HX_RMW_BURST_BEATS * `HX_BEAT_BYTES);
  localparam [7:0] RMW_LEN = `HX_RMW_BURST_BEATS - 1;
  localparam OUTSTANDING_W = 16;
  localparam CREDIT_W = $clog2(READOUT_BEATS + 1) + 1;
  localparam [CREDIT_W-1:0] READOUT_LIMIT = READOUT_BEATS;

  // --------------------------------------------------------------------------
  // AR arbiter and output register, round robin
  // --------------------------------------------------------------------------
  reg ar_valid_reg;
  reg [`HX_AXI_ID_W-1:0] ar_id_reg;
  reg [`HX_AXI_ADDR_W-1:0] ar_addr_reg;
  reg [7:0] ar_len_reg;
  reg last_readout_reg;

  reg [CREDIT_W-1:0] readout_reserved_reg;

  // A readout read takes its room in the readout ring at the grant
  wire [CREDIT_W-1:0] readout_beats = {{(CREDIT_W - 8) {1'b0}}, s_rd_len} + 1'b1;
  wire readout_room = (readout_reserved_reg + readout_beats <= READOUT_LIMIT);
  wire ar_free = !ar_valid_reg || m_axi_arready;
  wire grant_readout = ar_free && s_rd_valid && readout_room &&
      (!s_rmw_ar_valid || !last_readout_reg);
  wire grant_rmw = ar_free && s_rmw_ar_valid && !grant_readout;

  assign s_rd_ready     = grant_readout && !rst;
  assign s_rmw_ar_ready = grant_rmw;

  always @(posedge clk) begin
    if (rst) begin
      ar_valid_reg     <= 1'b0;
      last_readout_reg <= 1'b0;
    end else begin
      if (grant_readout || grant_rmw) begin
        ar_valid_reg     <= 1'b1;
        last_readout_reg <= grant_readout;
      end else if (m_axi_arready) begin
        ar_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      readout_reserved_reg <= {CREDIT_W{1'b0}};
    end else begin
      readout_reserved_reg <= readout_reserved_reg +
          (grant_readout ? readout_beats : {CREDIT_W{1'b0}}) -
          {{(CREDIT_W - 1) {1'b0}}, readout_release};
    end
  end

  always @(posedge clk) begin
    if (grant_readout) begin
      ar_id_reg   <= `HX_AXI_ID_READOUT;
      ar_addr_reg <= s_rd_addr;
      ar_len_reg  <= s_rd_len;
    end else if (grant_rmw) begin
      ar_id_reg   <= `HX_AXI_ID_RMW;
      ar_addr_reg <= {s_rmw_ar_burst, {BURST_LSB{1'b0}}};
      ar_len_reg  <= RMW_LEN;
    end
  end

  assign m_axi_arvalid = ar_valid_reg;
  assign m_axi_arid    = ar_id_reg;
  assign m_axi_araddr  = ar_addr_reg;
  assign m_axi_arlen   = ar_len_reg;

  // --------------------------------------------------------------------------
  // R0 register, then a write to the RDB ring of its ID
  // --------------------------------------------------------------------------
  reg                       r_valid_reg;
  reg  [  `HX_AXI_ID_W-1:0] r_id_reg;
  reg  [`HX_AXI_DATA_W-1:0] r_data_reg;
  reg                       r_last_reg;
  reg                       r_error_reg;

  wire                      r_readout = r_valid_reg && (r_id_reg == `HX_AXI_ID_READOUT);

  always @(posedge clk) begin
    if (rst) begin
      r_valid_reg <= 1'b0;
    end else begin
      r_valid_reg <= m_axi_rvalid;
    end
  end

  always @(posedge clk) begin
    if (m_axi_rvalid) begin
      r_id_reg <= m_axi_rid;
      r_data_reg <= m_axi_rdata;
      r_last_reg <= m_axi_rlast;
      r_error_reg <= m_axi_rerror;
    end
  end

  assign rdb_wr_valid   = r_valid_reg;
  assign rdb_wr_readout = (r_id_reg == `HX_AXI_ID_READOUT);
  assign rdb_wr_data    = r_data_reg;
  assign rdb_wr_last    = r_last_reg;
  assign rdb_wr_error   = r_error_reg;

  // --------------------------------------------------------------------------
  // Outstanding readout bursts
  // --------------------------------------------------------------------------
  reg [OUTSTANDING_W-1:0] readout_outstanding_reg;
  wire readout_issued = m_axi_arvalid && m_axi_arready && (m_axi_arid == `HX_AXI_ID_READOUT);
  wire readout_returned = r_readout && r_last_reg;

  always @(posedge clk) begin
    if (rst) begin
      readout_outstanding_reg <= {OUTSTANDING_W{1'b0}};
    end else if (readout_issued && !readout_returned) begin
      readout_outstanding_reg <= readout_outstanding_reg + 1'b1;
    end else if (readout_returned && !readout_issued) begin
      readout_outstanding_reg <= readout_outstanding_reg - 1'b1;
    end
  end

  assign busy = ar_valid_reg || r_valid_reg || (readout_reserved_reg != {CREDIT_W{1'b0}}) ||
      (readout_outstanding_reg != {OUTSTANDING_W{1'b0}});

endmodule

`default_nettype wire
