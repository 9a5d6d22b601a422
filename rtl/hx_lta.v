// ============================================================================
// hx_lta.v : long-term accumulator, RMW of cells in external memory
// ============================================================================
`default_nettype none
`include "hx_defs.vh"

module hx_lta #(
    parameter NUM_ENG = `HX_BUILD_NUM_ENG
) (
    input  wire                              clk,
    input  wire                              rst,
    // Engine drains
    input  wire [               NUM_ENG-1:0] s_drain_valid,
    output wire [               NUM_ENG-1:0] s_drain_ready,
    input  wire [     NUM_ENG*`HX_LTA_W-1:0] s_drain_re,
    input  wire [     NUM_ENG*`HX_LTA_W-1:0] s_drain_im,
    input  wire [NUM_ENG*`HX_CELL_IDX_W-1:0] s_drain_cell,
    input  wire [    NUM_ENG*`HX_UTAG_W-1:0] s_drain_tag,
    input  wire [               NUM_ENG-1:0] s_drain_last,
    // Drain credits
    input  wire [               NUM_ENG-1:0] drain_reserve,
    output wire [               NUM_ENG-1:0] drain_room,
    // Engines without a unit in a frame
    input  wire [               NUM_ENG-1:0] frame_skip,
    input  wire [             2*NUM_ENG-1:0] frame_skip_units,
    // Static configuration
    input  wire [        `HX_AXI_ADDR_W-1:0] region0_base,
    input  wire [        `HX_AXI_ADDR_W-1:0] region1_base,
    // Frame completion and saturation
    output wire                              frame_done,
    output wire                              sat_event,
    output wire                              sat_region,
    output wire [             `HX_SUB_W-1:0] sat_sub,
    output wire [           `HX_GROUP_W-1:0] sat_group,
    // Readout reads
    input  wire                              s_rd_valid,
    output wire                              s_rd_ready,
    input  wire [        `HX_AXI_ADDR_W-1:0] s_rd_addr,
    input  wire [                       7:0] s_rd_len,
    output wire                              m_rd_valid,
    output wire [        `HX_AXI_DATA_W-1:0] m_rd_data,
    output wire                              m_rd_last,
    output wire                              m_rd_error,
    // Memory errors
    output wire                              err_valid,
    output wire                              err_region,
    output wire [             `HX_SUB_W-1:0] err_sub,
    output wire [                       2:0] mem_errors,
    // Status
    output wire                              idle,
    // AXI4 master
    output wire [          `HX_AXI_ID_W-1:0] m_axi_awid,
    output wire [        `HX_AXI_ADDR_W-1:0] m_axi_awaddr,
    output wire [                       7:0] m_axi_awlen,
    output wire [                       2:0] m_axi_awsize,
    output wire [                       1:0] m_axi_awburst,
    output wire                              m_axi_awlock,
    output wire [                       3:0] m_axi_awcache,
    output wire [                       2:0] m_axi_awprot,
    output wire                              m_axi_awvalid,
    input  wire                              m_axi_awready,
    output wire [        `HX_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [        `HX_AXI_STRB_W-1:0] m_axi_wstrb,
    output wire                              m_axi_wlast,
    output wire                              m_axi_wvalid,
    input  wire                              m_axi_wready,
    input  wire [          `HX_AXI_ID_W-1:0] m_axi_bid,
    input  wire [                       1:0] m_axi_bresp,
    input  wire                              m_axi_bvalid,
    output wire                              m_axi_bready,
    output wire [          `HX_AXI_ID_W-1:0] m_axi_arid,
    output wire [        `HX_AXI_ADDR_W-1:0] m_axi_araddr,
    output wire [                       7:0] m_axi_arlen,
    output wire [                       2:0] m_axi_arsize,
    output wire [                       1:0] m_axi_arburst,
    output wire                              m_axi_arlock,
    output wire [                       3:0] m_axi_arcache,
    output wire [                       2:0] m_axi_arprot,
    output wire                              m_axi_arvalid,
    input  wire                              m_axi_arready,
    input  wire [          `HX_AXI_ID_W-1:0] m_axi_rid,
    input  wire [        `HX_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [                       1:0] m_axi_rresp,
    input  wire                              m_axi_rlast,
    input  wire                              m_axi_rvalid,
    output wire                              m_axi_rready
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam CB_SLOTS = 8;
  localparam TRACK_ENTRIES = 32;
  localparam RMW_BEATS = 176;
  localparam READOUT_BEATS = 208;
  localparam WFIFO_DEPTH = 4;

  localparam BURST_W = `HX_AXI_ADDR_W - $clog2(`HX_RMW_BURST_BEATS * `HX_BEAT_BYTES);
  localparam SLOT_W = $clog2(CB_SLOTS);
  localparam ENG_W = (NUM_ENG > 1) ? $clog2(NUM_ENG) : 1;
  localparam TRACK_W = $clog2(TRACK_ENTRIES);
  localparam CB_ADDR_W = $clog2(CB_SLOTS * `HX_RMW_BURST_BEATS);
  localparam [3:0] AXI_CACHE = 4'b0011;

  // --------------------------------------------------------------------------
  // Packers
  // --------------------------------------------------------------------------
  wire    [               NUM_ENG-1:0] drain_ready;
  wire    [               NUM_ENG-1:0] cmp_valid;
  wire    [               NUM_ENG-1:0] cmp_ready;
  wire    [       NUM_ENG*BURST_W-1:0] cmp_burst;
  wire    [               NUM_ENG-1:0] cmp_first;
  wire    [               NUM_ENG-1:0] cmp_frame_set;
  wire    [               NUM_ENG-1:0] cmp_frame_end;
  wire    [        NUM_ENG*SLOT_W-1:0] cmp_slot;
  wire    [               NUM_ENG-1:0] cmp_region;
  wire    [     NUM_ENG*`HX_SUB_W-1:0] cmp_sub;
  wire    [               NUM_ENG-1:0] skip;
  wire    [               NUM_ENG-1:0] skip_set;
  wire    [   NUM_ENG*`HX_GROUP_W-1:0] cmp_group;
  wire    [               NUM_ENG-1:0] cb_rd_en;
  wire    [             CB_ADDR_W-1:0] cb_rd_addr;
  wire    [NUM_ENG*`HX_AXI_DATA_W-1:0] cb_rd_data;
  wire    [               NUM_ENG-1:0] cb_free;
  wire    [               NUM_ENG-1:0] pack_busy;
  wire    [                       1:0] done_frame;
  wire    [             2*NUM_ENG-1:0] frame_ahead;
  reg     [                       1:0] slowest_ahead;
  integer                              lane;

  // Slowest engine after this edge, in frames ahead of the done frame
  always @(*) begin
    slowest_ahead = frame_ahead[1:0];
    for (lane = 1; lane < NUM_ENG; lane = lane + 1) begin
      if (frame_ahead[2*lane+:2] < slowest_ahead) begin
        slowest_ahead = frame_ahead[2*lane+:2];
      end
    end
  end

  genvar engine;
  generate
    for (engine = 0; engine < NUM_ENG; engine = engine + 1) begin : g_pack
      hx_lta_pack #(
          .NUM_ENG (NUM_ENG),
          .CB_SLOTS(CB_SLOTS)
      ) u_pack (
          .clk             (clk),
          .rst             (rst),
          .s_drain_valid   (s_drain_valid[engine]),
          .s_drain_ready   (drain_ready[engine]),
          .s_drain_re      (s_drain_re[engine*`HX_LTA_W+:`HX_LTA_W]),
          .s_drain_im      (s_drain_im[engine*`HX_LTA_W+:`HX_LTA_W]),
          .s_drain_cell    (s_drain_cell[engine*`HX_CELL_IDX_W+:`HX_CELL_IDX_W]),
          .s_drain_tag     (s_drain_tag[engine*`HX_UTAG_W+:`HX_UTAG_W]),
          .s_drain_last    (s_drain_last[engine]),
          .region0_base    (region0_base),
          .region1_base    (region1_base),
          .frame_skip      (frame_skip[engine]),
          .frame_skip_units(frame_skip_units[2*engine+:2]),
          .done_frame      (done_frame),
          .slowest_ahead   (slowest_ahead),
          .frame_ahead     (frame_ahead[2*engine+:2]),
          .drain_room      (drain_room[engine]),
          .m_cmp_valid     (cmp_valid[engine]),
          .m_cmp_ready     (cmp_ready[engine]),
          .m_cmp_burst     (cmp_burst[engine*BURST_W+:BURST_W]),
          .m_cmp_first     (cmp_first[engine]),
          .m_cmp_frame_set (cmp_frame_set[engine]),
          .m_cmp_frame_end (cmp_frame_end[engine]),
          .m_cmp_slot      (cmp_slot[engine*SLOT_W+:SLOT_W]),
          .m_cmp_region    (cmp_region[engine]),
          .m_cmp_sub       (cmp_sub[engine*`HX_SUB_W+:`HX_SUB_W]),
          .m_skip          (skip[engine]),
          .m_skip_set      (skip_set[engine]),
          .m_cmp_group     (cmp_group[engine*`HX_GROUP_W+:`HX_GROUP_W]),
          .cb_rd_en        (cb_rd_en[engine]),
          .cb_rd_addr      (cb_rd_addr),
          .cb_rd_data      (cb_rd_data[engine*`HX_AXI_DATA_W+:`HX_AXI_DATA_W]),
          .cb_free         (cb_free[engine]),
          .busy            (pack_busy[engine])
      );
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Issue queue, tracker and frame completion
  // --------------------------------------------------------------------------
  wire                   rmw_ar_valid;
  wire                   rmw_ar_ready;
  wire [    BURST_W-1:0] rmw_ar_burst;
  wire                   write_valid;
  wire                   write_ready;
  wire [    BURST_W-1:0] write_burst;
  wire                   write_first;
  wire [      ENG_W-1:0] write_engine;
  wire [     SLOT_W-1:0] write_slot;
  wire                   write_region;
  wire [  `HX_SUB_W-1:0] write_sub;
  wire [`HX_GROUP_W-1:0] write_group;
  wire [    TRACK_W-1:0] write_entry;
  wire                   rmw_error_valid;
  wire [    TRACK_W-1:0] rmw_error_entry;
  wire                   err_valid_int;
  wire                   rdb_release;
  wire                   issue_busy;
  wire                   frame_done_int;

  hx_lta_issue #(
      .NUM_ENG      (NUM_ENG),
      .CB_SLOTS     (CB_SLOTS),
      .TRACK_ENTRIES(TRACK_ENTRIES),
      .RDB_BEATS    (RMW_BEATS)
  ) u_issue (
      .clk            (clk),
      .rst            (rst),
      .s_cmp_valid    (cmp_valid),
      .s_cmp_ready    (cmp_ready),
      .s_cmp_burst    (cmp_burst),
      .s_cmp_first    (cmp_first),
      .s_cmp_frame_set(cmp_frame_set),
      .s_cmp_frame_end(cmp_frame_end),
      .s_cmp_slot     (cmp_slot),
      .s_cmp_region   (cmp_region),
      .s_cmp_sub      (cmp_sub),
      .s_skip         (skip),
      .s_skip_set     (skip_set),
      .s_cmp_group    (cmp_group),
      .done_frame     (done_frame),
      .frame_done     (frame_done_int),
      .m_rmw_ar_valid (rmw_ar_valid),
      .m_rmw_ar_ready (rmw_ar_ready),
      .m_rmw_ar_burst (rmw_ar_burst),
      .m_write_valid  (write_valid),
      .m_write_ready  (write_ready),
      .m_write_burst  (write_burst),
      .m_write_first  (write_first),
      .m_write_engine (write_engine),
      .m_write_slot   (write_slot),
      .m_write_region (write_region),
      .m_write_sub    (write_sub),
      .m_write_group  (write_group),
      .m_write_entry  (write_entry),
      .rdb_release    (rdb_release),
      .b_valid        (m_axi_bvalid && !rst),
      .b_error        (m_axi_bresp[1]),
      .rmw_error_valid(rmw_error_valid),
      .rmw_error_entry(rmw_error_entry),
      .err_valid      (err_valid_int),
      .err_region     (err_region),
      .err_sub        (err_sub),
      .busy           (issue_busy)
  );

  // --------------------------------------------------------------------------
  // Add path and write channels
  // --------------------------------------------------------------------------
  wire                      rdb_wr_valid;
  wire                      rdb_wr_readout;
  wire [`HX_AXI_DATA_W-1:0] rdb_wr_data;
  wire                      rdb_wr_last;
  wire                      rdb_wr_error;
  wire                      readout_release;
  wire                      rd_valid;
  wire                      awvalid;
  wire                      wvalid;
  wire                      sat_event_int;
  wire                      datapath_busy;

  hx_lta_datapath #(
      .NUM_ENG      (NUM_ENG),
      .CB_SLOTS     (CB_SLOTS),
      .RMW_BEATS    (RMW_BEATS),
      .READOUT_BEATS(READOUT_BEATS),
      .WFIFO_DEPTH  (WFIFO_DEPTH),
      .TRACK_ENTRIES(TRACK_ENTRIES)
  ) u_datapath (
      .clk            (clk),
      .rst            (rst),
      .s_write_valid  (write_valid),
      .s_write_ready  (write_ready),
      .s_write_burst  (write_burst),
      .s_write_first  (write_first),
      .s_write_engine (write_engine),
      .s_write_slot   (write_slot),
      .s_write_region (write_region),
      .s_write_sub    (write_sub),
      .s_write_group  (write_group),
      .s_write_entry  (write_entry),
      .cb_rd_en       (cb_rd_en),
      .cb_rd_addr     (cb_rd_addr),
      .cb_rd_data     (cb_rd_data),
      .cb_free        (cb_free),
      .rdb_wr_valid   (rdb_wr_valid),
      .rdb_wr_readout (rdb_wr_readout),
      .rdb_wr_data    (rdb_wr_data),
      .rdb_wr_last    (rdb_wr_last),
      .rdb_wr_error   (rdb_wr_error),
      .rdb_release    (rdb_release),
      .readout_release(readout_release),
      .m_rd_valid     (rd_valid),
      .m_rd_data      (m_rd_data),
      .m_rd_last      (m_rd_last),
      .m_rd_error     (m_rd_error),
      .rmw_error_valid(rmw_error_valid),
      .rmw_error_entry(rmw_error_entry),
      .m_axi_awvalid  (awvalid),
      .m_axi_awready  (m_axi_awready && !rst),
      .m_axi_awaddr   (m_axi_awaddr),
      .m_axi_wvalid   (wvalid),
      .m_axi_wready   (m_axi_wready && !rst),
      .m_axi_wdata    (m_axi_wdata),
      .m_axi_wlast    (m_axi_wlast),
      .sat_event      (sat_event_int),
      .sat_region     (sat_region),
      .sat_sub        (sat_sub),
      .sat_group      (sat_group),
      .busy           (datapath_busy)
  );

  // --------------------------------------------------------------------------
  // Read address and read data
  // --------------------------------------------------------------------------
  wire arvalid;
  wire rd_ready;
  wire axi_busy;

  hx_lta_axi #(
      .READOUT_BEATS(READOUT_BEATS)
  ) u_axi (
      .clk            (clk),
      .rst            (rst),
      .s_rmw_ar_valid (rmw_ar_valid),
      .s_rmw_ar_ready (rmw_ar_ready),
      .s_rmw_ar_burst (rmw_ar_burst),
      .s_rd_valid     (s_rd_valid),
      .s_rd_ready     (rd_ready),
      .s_rd_addr      (s_rd_addr),
      .s_rd_len       (s_rd_len),
      .readout_release(readout_release),
      .m_axi_arvalid  (arvalid),
      .m_axi_arready  (m_axi_arready && !rst),
      .m_axi_arid     (m_axi_arid),
      .m_axi_araddr   (m_axi_araddr),
      .m_axi_arlen    (m_axi_arlen),
      .m_axi_rvalid   (m_axi_rvalid && !rst),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    (m_axi_rdata),
      .m_axi_rlast    (m_axi_rlast),
      .m_axi_rerror   (m_axi_rresp[1]),
      .rdb_wr_valid   (rdb_wr_valid),
      .rdb_wr_readout (rdb_wr_readout),
      .rdb_wr_data    (rdb_wr_data),
      .rdb_wr_last    (rdb_wr_last),
      .rdb_wr_error   (rdb_wr_error),
      .busy           (axi_busy)
  );

  // --------------------------------------------------------------------------
  // Memory error events
  // --------------------------------------------------------------------------
  // SLVERR and DECERR both have bit 1 set, OKAY and EXOKAY do not
  reg [2:0] mem_errors_reg;

  always @(posedge clk) begin
    if (rst) begin
      mem_errors_reg <= 3'd0;
    end else begin
      mem_errors_reg[0] <= m_axi_bvalid && m_axi_bresp[1];
      mem_errors_reg[1] <= m_axi_rvalid && (m_axi_rid == `HX_AXI_ID_RMW) && m_axi_rresp[1];
      mem_errors_reg[2] <= m_axi_rvalid && (m_axi_rid == `HX_AXI_ID_READOUT) && m_axi_rresp[1];
    end
  end

  // --------------------------------------------------------------------------
  // Outputs, quiet in reset
  // --------------------------------------------------------------------------
  assign s_drain_ready = drain_ready & {NUM_ENG{!rst}};
  assign s_rd_ready    = rd_ready && !rst;
  assign m_rd_valid    = rd_valid && !rst;
  assign frame_done    = frame_done_int && !rst;
  assign sat_event     = sat_event_int && !rst;
  assign err_valid     = err_valid_int && !rst;
  assign mem_errors    = mem_errors_reg & {3{!rst}};
  assign m_axi_awvalid = awvalid && !rst;
  assign m_axi_wvalid  = wvalid && !rst;
  assign m_axi_arvalid = arvalid && !rst;
  assign m_axi_bready  = !rst;
  assign m_axi_rready  = !rst;

  assign m_axi_awid    = `HX_AXI_ID_RMW;
  assign m_axi_awlen   = `HX_RMW_BURST_BEATS - 1;
  assign m_axi_awsize  = `HX_AXI_SIZE_64B;
  assign m_axi_awburst = `HX_AXI_BURST_INCR;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = AXI_CACHE;
  assign m_axi_awprot  = 3'd0;
  assign m_axi_wstrb   = {`HX_AXI_STRB_W{1'b1}};
  assign m_axi_arsize  = `HX_AXI_SIZE_64B;
  assign m_axi_arburst = `HX_AXI_BURST_INCR;
  assign m_axi_arlock  = 1'b0;
  assign m_axi_arcache = AXI_CACHE;
  assign m_axi_arprot  = 3'd0;

  // Only bit 1 of a response code matters, and every ID is 0 on writes
  wire unused_responses = &{1'b0, m_axi_bid, m_axi_bresp[0], m_axi_rresp[0]};

  // A reservation needs no state here, see hx_lta_pack
  wire unused_reserve = &{1'b0, drain_reserve};

  assign idle = !rst && !(|pack_busy) && !issue_busy && !datapath_busy && !axi_busy;

endmodule

`default_nettype wire
