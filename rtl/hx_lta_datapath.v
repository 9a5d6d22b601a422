// ============================================================================
// hx_lta_datapath.v : read data buffer, saturating add and write channels
// ============================================================================
`default_nettype none
`include "hx_defs.vh"

module hx_lta_datapath #(
    parameter NUM_ENG       = `HX_BUILD_NUM_ENG,
    parameter CB_SLOTS      = 8,
    parameter RMW_BEATS     = 176,
    parameter READOUT_BEATS = 80,
    parameter WFIFO_DEPTH   = 4,
    parameter TRACK_ENTRIES = 32
) (
    input  wire                                                                 clk,
    input  wire                                                                 rst,
    // Next tracker entry
    input  wire                                                                 s_write_valid,
    output wire                                                                 s_write_ready,
    input  wire [`HX_AXI_ADDR_W-$clog2(`HX_RMW_BURST_BEATS*`HX_BEAT_BYTES)-1:0] s_write_burst,
    input  wire                                                                 s_write_first,
    input  wire [                        ((NUM_ENG>1)?$clog2(NUM_ENG) : 1)-1:0] s_write_engine,
    input  wire [                                         $clog2(CB_SLOTS)-1:0] s_write_slot,
    input  wire                                                                 s_write_region,
    input  wire [                                                `HX_SUB_W-1:0] s_write_sub,
    input  wire [                                              `HX_GROUP_W-1:0] s_write_group,
    input  wire [                                    $clog2(TRACK_ENTRIES)-1:0] s_write_entry,
    // Contribution buffer read ports
    output wire [                                                  NUM_ENG-1:0] cb_rd_en,
    output wire [                     $clog2(CB_SLOTS*`HX_RMW_BURST_BEATS)-1:0] cb_rd_addr,
    input  wire [                                   NUM_ENG*`HX_AXI_DATA_W-1:0] cb_rd_data,
    output wire [                                                  NUM_ENG-1:0] cb_free,
    // Read data buffer write
    input  wire                                                                 rdb_wr_valid,
    input  wire                                                                 rdb_wr_readout,
    input  wire [                                           `HX_AXI_DATA_W-1:0] rdb_wr_data,
    input  wire                                                                 rdb_wr_last,
    input  wire                                                                 rdb_wr_error,
    output wire                                                                 rdb_release,
    output wire                                                                 readout_release,
    // Readout data
    output wire                                                                 m_rd_valid,
    output wire [                                           `HX_AXI_DATA_W-1:0] m_rd_data,
    output wire                                                                 m_rd_last,
    output wire                                                                 m_rd_error,
    // RMW read errors by tracker entry
    output wire                                                                 rmw_error_valid,
    output wire [                                    $clog2(TRACK_ENTRIES)-1:0] rmw_error_entry,
    // Write address and data
    output wire                                                                 m_axi_awvalid,
    input  wire                                                                 m_axi_awready,
    output wire [                                           `HX_AXI_ADDR_W-1:0] m_axi_awaddr,
    output wire                                                                 m_axi_wvalid,
    input  wire                                                                 m_axi_wready,
    output wire [                                           `HX_AXI_DATA_W-1:0] m_axi_wdata,
    output wire                                                                 m_axi_wlast,
    // Saturation events
    output wire                                                                 sat_event,
    output wire                                                                 sat_region,
    output wire [                                                `HX_SUB_W-1:0] sat_sub,
    output wire [                                              `HX_GROUP_W-1:0] sat_group,
    // Status
    output wire                                                                 busy
);

  // --------------------------------------------------------------------------
  // Widths
  // --------------------------------------------------------------------------
  localparam BURST_LSB = $clog2(`HX_RMW_BURST_BEATS * `HX_BEAT_BYTES);
  localparam BURST_W = `HX_AXI_ADDR_W - BURST_LSB;
  localparam BEAT_W = $clog2(`HX_RMW_BURST_BEATS);
  localparam SLOT_W = $clog2(CB_SLOTS);
  localparam ENG_W = (NUM_ENG > 1) ? $clog2(NUM_ENG) : 1;
  localparam TRACK_W = $clog2(TRACK_ENTRIES);
  localparam RDB_BEATS = RMW_BEATS + READOUT_BEATS;
  localparam RDB_ADDR_W = $clog2(RDB_BEATS);
  localparam RMW_W = $clog2(RMW_BEATS);
  localparam RMW_COUNT_W = $clog2(RMW_BEATS + 1);
  localparam READOUT_W = $clog2(READOUT_BEATS);
  localparam READOUT_COUNT_W = $clog2(READOUT_BEATS + 1);
  localparam WFIFO_COUNT_W = $clog2(WFIFO_DEPTH) + 1;
  localparam COMPONENTS = `HX_AXI_DATA_W / `HX_LTA_W;
  localparam [RDB_ADDR_W-1:0] RMW_LAST = RMW_BEATS - 1;
  localparam [RDB_ADDR_W-1:0] READOUT_BASE = RMW_BEATS;
  localparam [READOUT_W-1:0] READOUT_LAST = READOUT_BEATS - 1;
  localparam [RMW_COUNT_W-1:0] BURST_BEATS = `HX_RMW_BURST_BEATS;
  localparam [WFIFO_COUNT_W-1:0] WFIFO_FULL = WFIFO_DEPTH;
  localparam [`HX_LTA_W-1:0] SAT_VALUE = `HX_SAT_VALUE;

  // --------------------------------------------------------------------------
  // Read data buffer: RMW ring below READOUT_BASE, readout ring above
  // --------------------------------------------------------------------------
  reg  [     RDB_ADDR_W-1:0] rmw_write_ptr_reg;
  reg  [     RDB_ADDR_W-1:0] rmw_read_ptr_reg;
  reg  [    RMW_COUNT_W-1:0] rdb_filled_reg;
  reg  [      READOUT_W-1:0] readout_write_ptr_reg;
  reg  [      READOUT_W-1:0] readout_read_ptr_reg;
  reg  [READOUT_COUNT_W-1:0] readout_filled_reg;
  reg  [  READOUT_BEATS-1:0] readout_last_reg;
  reg  [  READOUT_BEATS-1:0] readout_error_reg;
  reg  [      RMW_BEATS-1:0] rmw_error_reg;
  reg                        last_readout_reg;
  wire [ `HX_AXI_DATA_W-1:0] rdb_rd_data;
  wire                       rdb_read;
  wire                       rmw_write = rdb_wr_valid && !rdb_wr_readout;
  wire                       readout_write = rdb_wr_valid && rdb_wr_readout;
  wire                       readout_want = (readout_filled_reg != {READOUT_COUNT_W{1'b0}});
  wire                       rmw_want;
  wire                       readout_read;

  // Read port: alternate when the add path and the readout ring both want it
  assign readout_read = readout_want && (!rmw_want || !last_readout_reg);

  always @(posedge clk) begin
    if (rst) begin
      rmw_write_ptr_reg     <= {RDB_ADDR_W{1'b0}};
      rmw_read_ptr_reg      <= {RDB_ADDR_W{1'b0}};
      rdb_filled_reg        <= {RMW_COUNT_W{1'b0}};
      readout_write_ptr_reg <= {READOUT_W{1'b0}};
      readout_read_ptr_reg  <= {READOUT_W{1'b0}};
      readout_filled_reg    <= {READOUT_COUNT_W{1'b0}};
      last_readout_reg      <= 1'b0;
    end else begin
      if (rmw_write) begin
        rmw_write_ptr_reg <= (rmw_write_ptr_reg == RMW_LAST) ? {RDB_ADDR_W{1'b0}} :
            rmw_write_ptr_reg + 1'b1;
      end
      if (rdb_read) begin
        rmw_read_ptr_reg <= (rmw_read_ptr_reg == RMW_LAST) ? {RDB_ADDR_W{1'b0}} :
            rmw_read_ptr_reg + 1'b1;
      end
      if (rmw_write && !rdb_read) begin
        rdb_filled_reg <= rdb_filled_reg + 1'b1;
      end else if (rdb_read && !rmw_write) begin
        rdb_filled_reg <= rdb_filled_reg - 1'b1;
      end

      if (readout_write) begin
        readout_write_ptr_reg <= (readout_write_ptr_reg == READOUT_LAST) ? {READOUT_W{1'b0}} :
            readout_write_ptr_reg + 1'b1;
      end
      if (readout_read) begin
        readout_read_ptr_reg <= (readout_read_ptr_reg == READOUT_LAST) ? {READOUT_W{1'b0}} :
            readout_read_ptr_reg + 1'b1;
      end
      if (readout_write && !readout_read) begin
        readout_filled_reg <= readout_filled_reg + 1'b1;
      end else if (readout_read && !readout_write) begin
        readout_filled_reg <= readout_filled_reg - 1'b1;
      end

      if (readout_want && rmw_want) begin
        last_readout_reg <= readout_read;
      end
    end
  end

  // Response codes ride beside the ring in flops, not in the macro
  always @(posedge clk) begin
    if (readout_write) begin
      readout_last_reg[readout_write_ptr_reg]  <= rdb_wr_last;
      readout_error_reg[readout_write_ptr_reg] <= rdb_wr_error;
    end
    if (rmw_write) begin
      rmw_error_reg[rmw_write_ptr_reg[RMW_W-1:0]] <= rdb_wr_error;
    end
  end

  wire [RDB_ADDR_W-1:0] readout_write_addr = READOUT_BASE +
      {{(RDB_ADDR_W - READOUT_W) {1'b0}}, readout_write_ptr_reg};
  wire [RDB_ADDR_W-1:0] readout_read_addr = READOUT_BASE +
      {{(RDB_ADDR_W - READOUT_W) {1'b0}}, readout_read_ptr_reg};

  hx_ram_1r1w #(
      .WIDTH(`HX_AXI_DATA_W),
      .DEPTH(RDB_BEATS)
  ) u_rdb (
      .clk  (clk),
      .we   (rdb_wr_valid),
      .waddr(rdb_wr_readout ? readout_write_addr : rmw_write_ptr_reg),
      .wdata(rdb_wr_data),
      .re   (rdb_read || readout_read),
      .raddr(readout_read ? readout_read_addr : rmw_read_ptr_reg),
      .rdata(rdb_rd_data)
  );

  assign rdb_release     = rdb_read;
  assign readout_release = readout_read;

  // --------------------------------------------------------------------------
  // Readout output, registered from the macro output
  // --------------------------------------------------------------------------
  reg                      readout_ram_valid_reg;
  reg                      readout_ram_last_reg;
  reg                      readout_ram_error_reg;
  reg                      rd_valid_reg;
  reg [`HX_AXI_DATA_W-1:0] rd_data_reg;
  reg                      rd_last_reg;
  reg                      rd_error_reg;

  always @(posedge clk) begin
    if (rst) begin
      readout_ram_valid_reg <= 1'b0;
      rd_valid_reg          <= 1'b0;
    end else begin
      readout_ram_valid_reg <= readout_read;
      rd_valid_reg          <= readout_ram_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (readout_read) begin
      readout_ram_last_reg  <= readout_last_reg[readout_read_ptr_reg];
      readout_ram_error_reg <= readout_error_reg[readout_read_ptr_reg];
    end
    if (readout_ram_valid_reg) begin
      rd_data_reg  <= rdb_rd_data;
      rd_last_reg  <= readout_ram_last_reg;
      rd_error_reg <= readout_ram_error_reg;
    end
  end

  assign m_rd_valid = rd_valid_reg;
  assign m_rd_data  = rd_data_reg;
  assign m_rd_last  = rd_last_reg;
  assign m_rd_error = rd_error_reg;

  // --------------------------------------------------------------------------
  // L0 start and select
  // --------------------------------------------------------------------------
  reg select_busy_reg;
  reg [BEAT_W-1:0] select_beat_reg;
  reg select_first_reg;
  reg [ENG_W-1:0] select_engine_reg;
  reg [SLOT_W-1:0] select_slot_reg;
  reg select_region_reg;
  reg [`HX_SUB_W-1:0] select_sub_reg;
  reg [`HX_GROUP_W-1:0] select_group_reg;
  reg [TRACK_W-1:0] select_entry_reg;
  reg aw_valid_reg;
  reg [BURST_W-1:0] aw_burst_reg;
  reg ram_valid_reg;
  reg l1_valid_reg;
  wire [WFIFO_COUNT_W-1:0] wfifo_count;

  wire                   start = s_write_valid && !select_busy_reg && !aw_valid_reg &&
      (s_write_first || (rdb_filled_reg >= BURST_BEATS));
  wire [WFIFO_COUNT_W-1:0] in_flight = {{(WFIFO_COUNT_W - 1) {1'b0}}, ram_valid_reg} +
      {{(WFIFO_COUNT_W - 1) {1'b0}}, l1_valid_reg};
  wire credit = (wfifo_count + in_flight) < WFIFO_FULL;

  // A beat without a read of the RDB never waits for the readout ring
  assign rmw_want = select_busy_reg && credit && !select_first_reg;
  wire select = select_busy_reg && credit && (select_first_reg || !readout_read);
  wire select_last = (select_beat_reg == {BEAT_W{1'b1}});

  assign s_write_ready = start;
  assign rdb_read = select && !select_first_reg;

  always @(posedge clk) begin
    if (rst) begin
      select_busy_reg <= 1'b0;
      select_beat_reg <= {BEAT_W{1'b0}};
      aw_valid_reg    <= 1'b0;
    end else begin
      if (start) begin
        select_busy_reg <= 1'b1;
        select_beat_reg <= {BEAT_W{1'b0}};
      end else if (select) begin
        select_busy_reg <= !select_last;
        select_beat_reg <= select_beat_reg + 1'b1;
      end
      if (start) begin
        aw_valid_reg <= 1'b1;
      end else if (m_axi_awready) begin
        aw_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      select_first_reg  <= s_write_first;
      select_engine_reg <= s_write_engine;
      select_slot_reg   <= s_write_slot;
      select_region_reg <= s_write_region;
      select_sub_reg    <= s_write_sub;
      select_group_reg  <= s_write_group;
      select_entry_reg  <= s_write_entry;
      aw_burst_reg      <= s_write_burst;
    end
  end

  genvar engine_index;
  generate
    for (engine_index = 0; engine_index < NUM_ENG; engine_index = engine_index + 1) begin : g_cb
      assign cb_rd_en[engine_index] = select && (select_engine_reg == engine_index);
      assign cb_free[engine_index]  = select && select_last && (select_engine_reg == engine_index);
    end
  endgenerate

  assign cb_rd_addr    = {select_slot_reg, select_beat_reg};
  assign m_axi_awvalid = aw_valid_reg;
  assign m_axi_awaddr  = {aw_burst_reg, {BURST_LSB{1'b0}}};

  // --------------------------------------------------------------------------
  // RMW read errors
  // --------------------------------------------------------------------------
  reg               rmw_error_valid_reg;
  reg [TRACK_W-1:0] rmw_error_entry_reg;

  always @(posedge clk) begin
    if (rst) begin
      rmw_error_valid_reg <= 1'b0;
    end else begin
      rmw_error_valid_reg <= rdb_read && rmw_error_reg[rmw_read_ptr_reg[RMW_W-1:0]];
    end
  end

  always @(posedge clk) begin
    if (rdb_read) begin
      rmw_error_entry_reg <= select_entry_reg;
    end
  end

  assign rmw_error_valid = rmw_error_valid_reg;
  assign rmw_error_entry = rmw_error_entry_reg;

  // --------------------------------------------------------------------------
  // L1 macro output
  // --------------------------------------------------------------------------
  reg                          ram_first_reg;
  reg                          ram_last_reg;
  reg     [         ENG_W-1:0] ram_engine_reg;
  reg                          ram_region_reg;
  reg     [     `HX_SUB_W-1:0] ram_sub_reg;
  reg     [   `HX_GROUP_W-1:0] ram_group_reg;
  reg                          l1_first_reg;
  reg                          l1_last_reg;
  reg                          l1_region_reg;
  reg     [     `HX_SUB_W-1:0] l1_sub_reg;
  reg     [   `HX_GROUP_W-1:0] l1_group_reg;
  reg     [`HX_AXI_DATA_W-1:0] l1_contribution_reg;
  reg     [`HX_AXI_DATA_W-1:0] l1_old_reg;

  // Engine select of the CB outputs
  reg     [`HX_AXI_DATA_W-1:0] engine_beat;
  integer                      source;

  always @(*) begin
    engine_beat = {`HX_AXI_DATA_W{1'b0}};
    for (source = 0; source < NUM_ENG; source = source + 1) begin
      if (ram_engine_reg == source[ENG_W-1:0]) begin
        engine_beat = cb_rd_data[source*`HX_AXI_DATA_W+:`HX_AXI_DATA_W];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      ram_valid_reg <= 1'b0;
      l1_valid_reg  <= 1'b0;
    end else begin
      ram_valid_reg <= select;
      l1_valid_reg  <= ram_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (select) begin
      ram_first_reg  <= select_first_reg;
      ram_last_reg   <= select_last;
      ram_engine_reg <= select_engine_reg;
      ram_region_reg <= select_region_reg;
      ram_sub_reg    <= select_sub_reg;
      ram_group_reg  <= select_group_reg;
    end
    if (ram_valid_reg) begin
      l1_first_reg        <= ram_first_reg;
      l1_last_reg         <= ram_last_reg;
      l1_region_reg       <= ram_region_reg;
      l1_sub_reg          <= ram_sub_reg;
      l1_group_reg        <= ram_group_reg;
      l1_contribution_reg <= engine_beat;
      l1_old_reg          <= rdb_rd_data;
    end
  end

  // --------------------------------------------------------------------------
  // L2 saturating add
  // --------------------------------------------------------------------------
  reg     [`HX_AXI_DATA_W-1:0] sum_beat;
  reg     [    COMPONENTS-1:0] newly_saturated;
  reg     [     `HX_LTA_W-1:0] old_value;
  reg     [     `HX_LTA_W-1:0] contribution;
  reg     [       `HX_LTA_W:0] wide_sum;
  reg                          overflow;
  reg                          stuck;
  integer                      component;

  always @(*) begin
    for (component = 0; component < COMPONENTS; component = component + 1) begin
      old_value = l1_old_reg[component*`HX_LTA_W+:`HX_LTA_W];
      contribution = l1_contribution_reg[component*`HX_LTA_W+:`HX_LTA_W];
      wide_sum = {old_value[`HX_LTA_W-1], old_value} + {contribution[`HX_LTA_W-1], contribution};
      // The reserved value -2^31 itself counts as out of range
      overflow     = (wide_sum[`HX_LTA_W] != wide_sum[`HX_LTA_W-1]) ||
          (wide_sum[`HX_LTA_W-1:0] == SAT_VALUE);
      stuck = (old_value == SAT_VALUE);
      if (l1_first_reg) begin
        sum_beat[component*`HX_LTA_W+:`HX_LTA_W] = contribution;
        newly_saturated[component]               = 1'b0;
      end else begin
        sum_beat[component*`HX_LTA_W+:`HX_LTA_W] = (stuck || overflow) ? SAT_VALUE :
            wide_sum[`HX_LTA_W-1:0];
        newly_saturated[component] = !stuck && overflow;
      end
    end
  end

  reg                   sat_event_reg;
  reg                   sat_region_reg;
  reg [  `HX_SUB_W-1:0] sat_sub_reg;
  reg [`HX_GROUP_W-1:0] sat_group_reg;

  always @(posedge clk) begin
    if (rst) begin
      sat_event_reg <= 1'b0;
    end else begin
      sat_event_reg <= l1_valid_reg && (|newly_saturated);
    end
  end

  always @(posedge clk) begin
    if (l1_valid_reg) begin
      sat_region_reg <= l1_region_reg;
      sat_sub_reg    <= l1_sub_reg;
      sat_group_reg  <= l1_group_reg;
    end
  end

  assign sat_event  = sat_event_reg;
  assign sat_region = sat_region_reg;
  assign sat_sub    = sat_sub_reg;
  assign sat_group  = sat_group_reg;

  // --------------------------------------------------------------------------
  // W FIFO
  // --------------------------------------------------------------------------
  // The credit count keeps the FIFO from filling, so its ready is not needed
  wire unused_wfifo_ready;
  wire unused_wfifo_full;
  wire wfifo_empty;

  hx_fifo #(
      .WIDTH  (`HX_AXI_DATA_W + 1),
      .DEPTH  (WFIFO_DEPTH),
      .USE_RAM(0)
  ) u_wfifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(l1_valid_reg),
      .s_ready(unused_wfifo_ready),
      .s_data ({l1_last_reg, sum_beat}),
      .m_valid(m_axi_wvalid),
      .m_ready(m_axi_wready),
      .m_data ({m_axi_wlast, m_axi_wdata}),
      .count  (wfifo_count),
      .full   (unused_wfifo_full),
      .empty  (wfifo_empty)
  );

  // --------------------------------------------------------------------------
  // Status
  // --------------------------------------------------------------------------
  assign busy = select_busy_reg || aw_valid_reg || ram_valid_reg || l1_valid_reg || !wfifo_empty ||
      (rdb_filled_reg != {RMW_COUNT_W{1'b0}}) || readout_want || readout_ram_valid_reg ||
      rd_valid_reg;

endmodule

`default_nettype wire
