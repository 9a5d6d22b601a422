// ============================================================================
// hx_lta_pack.v : drain packer and contribution buffer of one engine
// ============================================================================
`default_nettype none
`include "hx_defs.vh"

module hx_lta_pack #(
    parameter NUM_ENG  = `HX_BUILD_NUM_ENG,
    parameter CB_SLOTS = 8
) (
    input  wire                                                                 clk,
    input  wire                                                                 rst,
    // Drain of this engine
    input  wire                                                                 s_drain_valid,
    output wire                                                                 s_drain_ready,
    input  wire [                                                `HX_LTA_W-1:0] s_drain_re,
    input  wire [                                                `HX_LTA_W-1:0] s_drain_im,
    input  wire [                                           `HX_CELL_IDX_W-1:0] s_drain_cell,
    input  wire [                                               `HX_UTAG_W-1:0] s_drain_tag,
    input  wire                                                                 s_drain_last,
    // Static configuration
    input  wire [                                           `HX_AXI_ADDR_W-1:0] region0_base,
    input  wire [                                           `HX_AXI_ADDR_W-1:0] region1_base,
    // Frames without a unit on this engine
    input  wire                                                                 frame_skip,
    input  wire [                                                          1:0] frame_skip_units,
    // Frame state
    input  wire [                                                          1:0] done_frame,
    input  wire [                                                          1:0] slowest_ahead,
    output wire [                                                          1:0] frame_ahead,
    // Drain credit
    output wire                                                                 drain_room,
    // Completed burst
    output wire                                                                 m_cmp_valid,
    input  wire                                                                 m_cmp_ready,
    output wire [`HX_AXI_ADDR_W-$clog2(`HX_RMW_BURST_BEATS*`HX_BEAT_BYTES)-1:0] m_cmp_burst,
    output wire                                                                 m_cmp_first,
    output wire                                                                 m_cmp_frame_set,
    output wire                                                                 m_cmp_frame_end,
    output wire [                                         $clog2(CB_SLOTS)-1:0] m_cmp_slot,
    output wire                                                                 m_cmp_region,
    output wire [                                                `HX_SUB_W-1:0] m_cmp_sub,
    output wire [                                              `HX_GROUP_W-1:0] m_cmp_group,
    // Skipped frame counted
    output wire                                                                 m_skip,
    output wire                                                                 m_skip_set,
    // Contribution buffer read port
    input  wire                                                                 cb_rd_en,
    input  wire [                     $clog2(CB_SLOTS*`HX_RMW_BURST_BEATS)-1:0] cb_rd_addr,
    output wire [                                           `HX_AXI_DATA_W-1:0] cb_rd_data,
    input  wire                                                                 cb_free,
    // Status
    output wire                                                                 busy
);

  // --------------------------------------------------------------------------
  // Widths
  // --------------------------------------------------------------------------
  localparam LANE_W = $clog2(`HX_CELLS_PER_BEAT);
  localparam BEAT_W = $clog2(`HX_RMW_BURST_BEATS);
  localparam BURST_LSB = $clog2(`HX_RMW_BURST_BEATS * `HX_BEAT_BYTES);
  localparam BURST_W = `HX_AXI_ADDR_W - BURST_LSB;
  localparam UNIT_LSB = $clog2(`HX_UNIT_BYTES);
  localparam UNIT_BURST_W = UNIT_LSB - BURST_LSB;
  localparam SLOT_W = $clog2(CB_SLOTS);
  localparam COUNT_W = SLOT_W + 1;
  localparam CB_ADDR_W = SLOT_W + BEAT_W;
  localparam CELL_W = 2 * `HX_LTA_W;
  localparam TILES_FULL = (NUM_ENG == `HX_LARGE_NUM_ENG) ? `HX_LARGE_TILES_FULL : `HX_SMALL_TILES_FULL;
  localparam TILES_PAR = (NUM_ENG == `HX_LARGE_NUM_ENG) ? `HX_LARGE_TILES_PAR : `HX_SMALL_TILES_PAR;
  localparam GT_W = `HX_GROUP_W + $clog2(`HX_LARGE_TILES_FULL);
  localparam INDEX_W = GT_W + `HX_CH_W;
  localparam [COUNT_W-1:0] SLOTS_FULL = CB_SLOTS;
  localparam [1:0] FRAME_WINDOW = 2'd2;
  localparam SKIP_DEPTH = 4;
  localparam SKIP_W = $clog2(SKIP_DEPTH);
  localparam [`HX_CELL_IDX_W-1:0] LAST_BURST_CELL = {
    {UNIT_BURST_W{1'b1}}, {(LANE_W + BEAT_W) {1'b0}}
  };

  wire accept = s_drain_valid && s_drain_ready;
  wire [LANE_W+BEAT_W-1:0] cell_in_burst = s_drain_cell[LANE_W+BEAT_W-1:0];
  wire burst_start = (cell_in_burst == {(LANE_W + BEAT_W) {1'b0}});
  wire burst_end = (cell_in_burst == {(LANE_W + BEAT_W) {1'b1}});

  // --------------------------------------------------------------------------
  // Slot ring and drain acceptance
  // --------------------------------------------------------------------------
  reg [SLOT_W-1:0] slot_tail_reg;
  reg [COUNT_W-1:0] slot_count_reg;
  reg burst_open_reg;
  reg [SLOT_W-1:0] burst_slot_reg;
  reg [1:0] frame_reg;
  reg ready_reg;
  reg [`HX_CELL_IDX_W-1:0] next_cell_reg;
  reg room_reg;

  // --------------------------------------------------------------------------
  // Skipped frames
  // --------------------------------------------------------------------------
  // A skip waits in a small queue until the engine has drained as many units
  // (modulo 4) as hx_tsched had issued at the skip. It then counts as the
  // end of the engine's frame, in frame order behind the drains before it.
  // No cell 0 is taken while a skip at the drained count is pending or just
  // arriving. A unit can follow the engine's last drain of an earlier frame
  // in the next cycle, and the frame window does not hold it when the frame
  // before that one is already done.
  reg [1:0] units_reg;
  reg [1:0] skip_units_reg[0:SKIP_DEPTH-1];
  reg [SKIP_W-1:0] skip_head_reg;
  reg [SKIP_W-1:0] skip_tail_reg;
  reg [SKIP_W:0] skip_count_reg;

  wire skip_pending = (skip_count_reg != {(SKIP_W + 1) {1'b0}});
  wire [1:0] skip_head_units = skip_units_reg[skip_head_reg];
  wire [1:0] frame_lead = frame_reg - done_frame;
  wire skip_step = skip_pending && (units_reg == skip_head_units) && (frame_lead < FRAME_WINDOW);
  wire drain_end = accept && s_drain_last;
  wire [1:0] units_next = units_reg + {1'b0, drain_end};
  wire skip_hold = (skip_pending && (skip_head_units == units_next)) ||
      (frame_skip && (frame_skip_units == units_next));

  always @(posedge clk) begin
    if (rst) begin
      units_reg      <= 2'd0;
      skip_head_reg  <= {SKIP_W{1'b0}};
      skip_tail_reg  <= {SKIP_W{1'b0}};
      skip_count_reg <= {(SKIP_W + 1) {1'b0}};
    end else begin
      units_reg <= units_next;
      if (frame_skip) begin
        skip_tail_reg <= skip_tail_reg + 1'b1;
      end
      if (skip_step) begin
        skip_head_reg <= skip_head_reg + 1'b1;
      end
      if (frame_skip && !skip_step) begin
        skip_count_reg <= skip_count_reg + 1'b1;
      end else if (skip_step && !frame_skip) begin
        skip_count_reg <= skip_count_reg - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (frame_skip) begin
      skip_units_reg[skip_tail_reg] <= frame_skip_units;
    end
  end

  assign m_skip     = skip_step;
  assign m_skip_set = frame_reg[0];

  wire allocate = accept && burst_start;
  wire frame_step = drain_end && s_drain_tag[`HX_UTAG_FRAME_LAST_LSB];
  wire burst_open_next = accept ? !burst_end : burst_open_reg;
  wire [1:0] frame_next = frame_reg + {1'b0, frame_step} + {1'b0, skip_step};
  wire [`HX_CELL_IDX_W-1:0] next_cell_next = accept ? s_drain_cell + 1'b1 : next_cell_reg;

  // Frame barrier: no cell of a frame until every engine has drained the one
  // before. The done frame and the slot count are taken before this edge,
  // which can only hold a burst back one cycle longer.
  assign frame_ahead = frame_next - done_frame;

  wire next_burst_ok = (slot_count_reg != SLOTS_FULL) && (frame_ahead <= slowest_ahead) &&
      (frame_ahead < FRAME_WINDOW);
  wire ready_next = burst_open_next || (next_burst_ok && !skip_hold);

  // Room needs no state of its own. It is granted only while no drain is in
  // progress or its last burst already holds a slot, and ready never falls
  // inside an open burst, so every cell a reservation covers finds ready high.
  wire room_next = (next_cell_next == {`HX_CELL_IDX_W{1'b0}}) || (next_cell_next > LAST_BURST_CELL);

  assign s_drain_ready = ready_reg && !rst;
  assign drain_room    = room_reg && !rst;

  always @(posedge clk) begin
    if (rst) begin
      slot_tail_reg  <= {SLOT_W{1'b0}};
      slot_count_reg <= {COUNT_W{1'b0}};
      burst_open_reg <= 1'b0;
      burst_slot_reg <= {SLOT_W{1'b0}};
      frame_reg      <= 2'd0;
      ready_reg      <= 1'b1;
      next_cell_reg  <= {`HX_CELL_IDX_W{1'b0}};
      room_reg       <= 1'b1;
    end else begin
      if (allocate) begin
        slot_tail_reg  <= slot_tail_reg + 1'b1;
        burst_slot_reg <= slot_tail_reg;
      end
      if (allocate && !cb_free) begin
        slot_count_reg <= slot_count_reg + 1'b1;
      end else if (cb_free && !allocate) begin
        slot_count_reg <= slot_count_reg - 1'b1;
      end
      burst_open_reg <= burst_open_next;
      frame_reg      <= frame_next;
      ready_reg      <= ready_next;
      next_cell_reg  <= next_cell_next;
      room_reg       <= room_next;
    end
  end

  // --------------------------------------------------------------------------
  // D0 drain register
  // --------------------------------------------------------------------------
  reg                      d0_valid_reg;
  reg [        CELL_W-1:0] d0_word_reg;
  reg [`HX_CELL_IDX_W-1:0] d0_cell_reg;
  reg [    `HX_UTAG_W-1:0] d0_tag_reg;
  reg                      d0_frame_set_reg;
  reg [        SLOT_W-1:0] d0_slot_reg;

  always @(posedge clk) begin
    if (rst) begin
      d0_valid_reg <= 1'b0;
    end else begin
      d0_valid_reg <= accept;
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      d0_word_reg      <= {s_drain_im, s_drain_re};
      d0_cell_reg      <= s_drain_cell;
      d0_tag_reg       <= s_drain_tag;
      d0_frame_set_reg <= frame_reg[0];
      d0_slot_reg      <= burst_start ? slot_tail_reg : burst_slot_reg;
    end
  end

  wire [        LANE_W-1:0] d0_lane = d0_cell_reg[LANE_W-1:0];
  wire [        BEAT_W-1:0] d0_beat = d0_cell_reg[LANE_W+BEAT_W-1:LANE_W];
  wire [  UNIT_BURST_W-1:0] d0_unit_burst = d0_cell_reg[`HX_CELL_IDX_W-1:LANE_W+BEAT_W];
  wire                      d0_lane_last = (d0_lane == {LANE_W{1'b1}});

  // --------------------------------------------------------------------------
  // D1 lane
  // --------------------------------------------------------------------------
  reg  [`HX_AXI_DATA_W-1:0] beat_reg;
  reg                       cbw_valid_reg;
  reg  [     CB_ADDR_W-1:0] cbw_addr_reg;
  reg                       cbw_burst_end_reg;
  reg  [  UNIT_BURST_W-1:0] cbw_unit_burst_reg;
  reg                       cbw_first_reg;
  reg                       cbw_frame_last_reg;
  reg                       cbw_region_reg;
  reg  [     `HX_SUB_W-1:0] cbw_sub_reg;
  reg  [   `HX_GROUP_W-1:0] cbw_group_reg;
  reg                       cbw_frame_set_reg;

  always @(posedge clk) begin
    if (d0_valid_reg) begin
      beat_reg[d0_lane*CELL_W+:CELL_W] <= d0_word_reg;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      cbw_valid_reg <= 1'b0;
    end else begin
      cbw_valid_reg <= d0_valid_reg && d0_lane_last;
    end
  end

  always @(posedge clk) begin
    if (d0_valid_reg && d0_lane_last) begin
      cbw_addr_reg       <= {d0_slot_reg, d0_beat};
      cbw_burst_end_reg  <= (d0_beat == {BEAT_W{1'b1}});
      cbw_unit_burst_reg <= d0_unit_burst;
      cbw_first_reg      <= d0_tag_reg[`HX_UTAG_FIRST_LSB];
      cbw_frame_last_reg <= d0_tag_reg[`HX_UTAG_FRAME_LAST_LSB];
      cbw_region_reg     <= d0_tag_reg[`HX_UTAG_REGION_LSB];
      cbw_sub_reg        <= d0_tag_reg[`HX_UTAG_SUB_LSB+:`HX_SUB_W];
      cbw_group_reg      <= d0_tag_reg[`HX_UTAG_GROUP_LSB+:`HX_GROUP_W];
      cbw_frame_set_reg  <= d0_frame_set_reg;
    end
  end

  // --------------------------------------------------------------------------
  // D2 contribution buffer write
  // --------------------------------------------------------------------------
  hx_ram_1r1w #(
      .WIDTH(`HX_AXI_DATA_W),
      .DEPTH(CB_SLOTS * `HX_RMW_BURST_BEATS)
  ) u_cb (
      .clk  (clk),
      .we   (cbw_valid_reg),
      .waddr(cbw_addr_reg),
      .wdata(beat_reg),
      .re   (cb_rd_en),
      .raddr(cb_rd_addr),
      .rdata(cb_rd_data)
  );

  // --------------------------------------------------------------------------
  // A1 to A3 unit address, once per unit
  // --------------------------------------------------------------------------
  reg a1_valid_reg;
  reg [GT_W-1:0] a1_gt_reg;
  reg [`HX_TILE_W-1:0] a1_tile_reg;
  reg [`HX_CH_W-1:0] a1_channel_reg;
  reg a1_region_reg;
  reg a2_valid_reg;
  reg [INDEX_W-1:0] a2_index_reg;
  reg a2_region_reg;
  reg [`HX_AXI_ADDR_W-1:UNIT_LSB] unit_addr_reg;

  wire [`HX_GROUP_W-1:0] d0_group = d0_tag_reg[`HX_UTAG_GROUP_LSB+:`HX_GROUP_W];
  wire [GT_W-1:0] group_wide = {{(GT_W - `HX_GROUP_W) {1'b0}}, d0_group};
  wire [GT_W-1:0] gt_full = group_wide * TILES_FULL[GT_W-1:0];
  wire [GT_W-1:0] gt_par = group_wide * TILES_PAR[GT_W-1:0];
  wire [GT_W-1:0] tile_wide = {{(GT_W - `HX_TILE_W) {1'b0}}, a1_tile_reg};
  wire [`HX_AXI_ADDR_W-UNIT_LSB-1:0] index_wide = {
    {(`HX_AXI_ADDR_W - UNIT_LSB - INDEX_W) {1'b0}}, a2_index_reg
  };
  wire [`HX_AXI_ADDR_W-1:UNIT_LSB] region_base = a2_region_reg ?
      region1_base[`HX_AXI_ADDR_W-1:UNIT_LSB] : region0_base[`HX_AXI_ADDR_W-1:UNIT_LSB];

  // Region bases are 4 KB aligned
  wire unused_base_bits = &{1'b0, region0_base[UNIT_LSB-1:0], region1_base[UNIT_LSB-1:0]};

  always @(posedge clk) begin
    if (rst) begin
      a1_valid_reg <= 1'b0;
      a2_valid_reg <= 1'b0;
    end else begin
      a1_valid_reg <= d0_valid_reg && (d0_cell_reg == {`HX_CELL_IDX_W{1'b0}});
      a2_valid_reg <= a1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (d0_valid_reg && (d0_cell_reg == {`HX_CELL_IDX_W{1'b0}})) begin
      a1_gt_reg      <= d0_tag_reg[`HX_UTAG_MODE_LSB] ? gt_par : gt_full;
      a1_tile_reg    <= d0_tag_reg[`HX_UTAG_TILE_LSB+:`HX_TILE_W];
      a1_channel_reg <= d0_tag_reg[`HX_UTAG_CH_LSB+:`HX_CH_W];
      a1_region_reg  <= d0_tag_reg[`HX_UTAG_REGION_LSB];
    end
    if (a1_valid_reg) begin
      a2_index_reg  <= {a1_gt_reg + tile_wide, a1_channel_reg};
      a2_region_reg <= a1_region_reg;
    end
    if (a2_valid_reg) begin
      unit_addr_reg <= region_base + index_wide;
    end
  end

  // --------------------------------------------------------------------------
  // D3 completion register
  // --------------------------------------------------------------------------
  reg                    cmp_valid_reg;
  reg  [    BURST_W-1:0] cmp_burst_reg;
  reg                    cmp_first_reg;
  reg                    cmp_frame_set_reg;
  reg                    cmp_frame_end_reg;
  reg  [     SLOT_W-1:0] cmp_slot_reg;
  reg                    cmp_region_reg;
  reg  [  `HX_SUB_W-1:0] cmp_sub_reg;
  reg  [`HX_GROUP_W-1:0] cmp_group_reg;

  wire                   complete = cbw_valid_reg && cbw_burst_end_reg;
  wire                   unit_end = (cbw_unit_burst_reg == {UNIT_BURST_W{1'b1}});

  always @(posedge clk) begin
    if (rst) begin
      cmp_valid_reg <= 1'b0;
    end else if (complete) begin
      cmp_valid_reg <= 1'b1;
    end else if (m_cmp_ready) begin
      cmp_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (complete) begin
      cmp_burst_reg     <= {unit_addr_reg, cbw_unit_burst_reg};
      cmp_first_reg     <= cbw_first_reg;
      cmp_frame_set_reg <= cbw_frame_set_reg;
      cmp_frame_end_reg <= cbw_frame_last_reg && unit_end;
      cmp_slot_reg      <= cbw_addr_reg[CB_ADDR_W-1:BEAT_W];
      cmp_region_reg    <= cbw_region_reg;
      cmp_sub_reg       <= cbw_sub_reg;
      cmp_group_reg     <= cbw_group_reg;
    end
  end

  assign m_cmp_valid = cmp_valid_reg;
  assign m_cmp_burst = cmp_burst_reg;
  assign m_cmp_first = cmp_first_reg;
  assign m_cmp_frame_set = cmp_frame_set_reg;
  assign m_cmp_frame_end = cmp_frame_end_reg;
  assign m_cmp_slot = cmp_slot_reg;
  assign m_cmp_region = cmp_region_reg;
  assign m_cmp_sub = cmp_sub_reg;
  assign m_cmp_group = cmp_group_reg;

  // --------------------------------------------------------------------------
  // Status
  // --------------------------------------------------------------------------
  assign busy = d0_valid_reg || cbw_valid_reg || cmp_valid_reg || a1_valid_reg || a2_valid_reg ||
      (slot_count_reg != {COUNT_W{1'b0}}) || skip_pending;

endmodule

`default_nettype wire
