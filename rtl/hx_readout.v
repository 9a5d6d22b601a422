// ============================================================================
// hx_readout.v : data and weight packets of closed records
// ============================================================================
`include "hx_defs.vh"

module hx_readout #(
    parameter NUM_ANT = `HX_BUILD_NUM_ANT
) (
    input  wire                         clk,
    input  wire                         rst,
    output wire [       `HX_AXIS_W-1:0] m_axis_tdata,
    output wire [  `HX_AXIS_KEEP_W-1:0] m_axis_tkeep,
    output wire                         m_axis_tlast,
    output wire                         m_axis_tvalid,
    input  wire                         m_axis_tready,
    output wire                         m_rd_valid,
    input  wire                         m_rd_ready,
    output wire [   `HX_AXI_ADDR_W-1:0] m_rd_addr,
    output wire [                  7:0] m_rd_len,
    input  wire                         s_rd_valid,
    input  wire [   `HX_AXI_DATA_W-1:0] s_rd_data,
    input  wire                         s_rd_last,
    input  wire                         s_rd_error,
    input  wire [   `HX_AXI_ADDR_W-1:0] region0_base,
    input  wire [   `HX_AXI_ADDR_W-1:0] region1_base,
    input  wire                         s_record_valid,
    output wire                         s_record_ready,
    input  wire [        `HX_SUB_W-1:0] s_record_sub,
    input  wire                         s_record_region,
    input  wire [          `HX_T_W-1:0] s_record_index,
    input  wire [        `HX_CFG_W-1:0] s_record_cfg,
    input  wire [   `HX_MAX_BLOCKS-1:0] s_record_blocks,
    input  wire                         s_record_error,
    input  wire [      `HX_WALSH_W-1:0] s_record_walsh,
    output wire                         record_done,
    output wire                         m_info_valid,
    input  wire                         m_info_ready,
    output wire [        `HX_SUB_W-1:0] m_info_sub,
    output wire                         m_info_region,
    output wire [      `HX_GROUP_W-1:0] m_info_group,
    output wire                         m_info_clear,
    input  wire [`HX_FRAME_COUNT_W-1:0] info_frames,
    input  wire                         info_saturated,
    output wire                         m_read_valid,
    input  wire                         m_read_ready,
    output wire                         m_read_region,
    output wire [      `HX_GROUP_W-1:0] m_read_group,
    output wire [   `HX_MAX_BLOCKS-1:0] m_read_blocks,
    input  wire                         s_weight_valid,
    output wire                         s_weight_ready,
    input  wire [       `HX_AXIS_W-1:0] s_weight_data,
    input  wire                         s_weight_last,
    input  wire                         weight_read_busy,
    output wire                         integration_sent,
    output wire [        `HX_SUB_W-1:0] integration_sent_sub
);

  // --------------------------------------------------------------------------
  // Build figures
  // --------------------------------------------------------------------------
  localparam LARGE = (NUM_ANT == `HX_LARGE_NUM_ANT);
  localparam BLOCKS = NUM_ANT / `HX_ANT_PER_BLOCK;
  localparam PAR_BLOCKS = BLOCKS / 2;
  localparam TILES_FULL = LARGE ? `HX_LARGE_TILES_FULL : `HX_SMALL_TILES_FULL;
  localparam TILES_PAR = LARGE ? `HX_LARGE_TILES_PAR : `HX_SMALL_TILES_PAR;
  localparam TILES_HALF = TILES_PAR / 2;
  localparam BEATS_PER_TILE = `HX_CH_PER_FRAME * `HX_BEATS_PER_UNIT;
  localparam TILE_BYTES_W = $clog2(`HX_CH_PER_FRAME * `HX_UNIT_BYTES);
  localparam BURST_BEATS = `HX_READOUT_BURST_BEATS;
  localparam BURST_BYTES = BURST_BEATS * `HX_BEAT_BYTES;
  localparam BURSTS_PER_TILE = BEATS_PER_TILE / BURST_BEATS;

  localparam TILE_COUNT_W = $clog2(TILES_FULL + 1);
  localparam TILE_INDEX_W = $clog2(TILES_FULL);
  localparam PAIR_COUNT_W = $clog2(`HX_LARGE_PAIRS + 1);
  localparam BLOCK_COUNT_W = $clog2(`HX_MAX_BLOCKS + 1);
  localparam BEAT_COUNT_W = $clog2(TILES_FULL * BEATS_PER_TILE + 1);
  localparam BURST_COUNT_W = $clog2(BURSTS_PER_TILE);
  localparam BEATS_SHIFT = $clog2(BEATS_PER_TILE);
  localparam SQUARE_SHIFT = $clog2(`HX_SQUARE_BEATS);

  localparam [`HX_AXI_ADDR_W-1:0] GROUP_BYTES_FULL = TILES_FULL << TILE_BYTES_W;
  localparam [`HX_AXI_ADDR_W-1:0] GROUP_BYTES_PAR = TILES_PAR << TILE_BYTES_W;
  localparam [`HX_AXI_ADDR_W-1:0] BURST_STEP = BURST_BYTES;
  localparam [BURST_COUNT_W-1:0] LAST_BURST = BURSTS_PER_TILE[BURST_COUNT_W-1:0] - 1'b1;
  localparam [`HX_OUT_NUM_ANT_W-1:0] ANTENNAS_FIELD = NUM_ANT;
  localparam [`HX_MAX_BLOCKS-1:0] BUILD_BLOCKS = (1 << BLOCKS) - 1;

  // Read data room: covers one beat per cycle over a 512-cycle read latency
  localparam DATA_DEPTH = 512;
  localparam CREDIT_W = $clog2(DATA_DEPTH) + 1;
  localparam [CREDIT_W-1:0] CREDIT_FULL = DATA_DEPTH;
  localparam [CREDIT_W-1:0] CREDIT_BURST = BURST_BEATS;
  localparam INFO_DEPTH = 4;
  localparam INFO_W = `HX_FRAME_COUNT_W + 2;

  // Weight scaling: each count arrives times 1,024 and leaves times K
  localparam WEIGHTS = `HX_WEIGHTS_PER_BEAT;
  localparam COUNT_W = `HX_FRAME_COUNT_W;
  localparam FACTOR_W = `HX_WALSH_K_W;
  localparam PRODUCT_W = COUNT_W + FACTOR_W;
  localparam WEIGHT_SHIFT = $clog2(`HX_WEIGHT_PER_FRAME);
  localparam BLANKED_W = `HX_WALSH_BLANK_W + WEIGHT_SHIFT;
  localparam [FACTOR_W-1:0] FULL_FACTOR = `HX_WEIGHT_PER_FRAME;

  // Enable, step and blank count; the offset is in no header
  localparam RECORD_WALSH_W = `HX_WALSH_OFFSET_LSB;

  // Row and column block of a table entry
  `include "hx_tile_order.vh"

  // --------------------------------------------------------------------------
  // Record slots
  // --------------------------------------------------------------------------
  // Two records can be held, so reads run ahead into the second while the
  // first is still being sent. Slots are taken, issued and sent in turn.
  reg take_slot_reg;
  reg issue_slot_reg;
  reg seq_slot_reg;
  reg [1:0] held_reg;
  reg [1:0] ready_reg;
  reg [1:0] issued_reg;
  reg setup_reg;
  reg setup_count_reg;
  reg setup_slot_reg;

  reg [`HX_SUB_W-1:0] rec_sub_reg[0:1];
  reg rec_region_reg[0:1];
  reg [`HX_T_W-1:0] rec_index_reg[0:1];
  reg [`HX_CFG_W-1:0] rec_cfg_reg[0:1];
  reg [`HX_MAX_BLOCKS-1:0] rec_blocks_reg[0:1];
  reg rec_error_reg[0:1];
  reg [RECORD_WALSH_W-1:0] rec_walsh_reg[0:1];
  reg [FACTOR_W-1:0] rec_factor_reg[0:1];
  reg [TILES_FULL-1:0] rec_member_reg[0:1];
  reg [TILE_COUNT_W-1:0] rec_tiles_reg[0:1];
  reg [PAIR_COUNT_W-1:0] rec_pairs_reg[0:1];
  reg [`HX_T_W-1:0] rec_start_t_reg[0:1];
  reg [`HX_FRAME_COUNT_W-1:0] rec_full_frames_reg[0:1];

  wire take = s_record_valid && s_record_ready;
  wire finish;

  // Member tiles of a block mask in the mode's table
  wire [`HX_MAX_BLOCKS-1:0] setup_blocks = rec_blocks_reg[setup_slot_reg] & BUILD_BLOCKS;
  wire setup_mode = rec_cfg_reg[setup_slot_reg][`HX_CFG_MODE_LSB];
  wire [`HX_INTERVAL_W-1:0] setup_interval =
      rec_cfg_reg[setup_slot_reg][`HX_CFG_INTERVAL_LSB+:`HX_INTERVAL_W];
  wire [RECORD_WALSH_W-1:0] setup_walsh = rec_walsh_reg[setup_slot_reg];
  wire [TILES_FULL-1:0] member_full;
  wire [TILES_FULL-1:0] member_par;

  genvar tile;
  generate
    for (tile = 0; tile < TILES_FULL; tile = tile + 1) begin : g_member_full
      localparam integer ROW = triangle_row(BLOCKS, tile);
      localparam integer COLUMN = triangle_column(BLOCKS, tile);
      assign member_full[tile] = setup_blocks[ROW] && setup_blocks[COLUMN];
    end

    for (tile = 0; tile < TILES_FULL; tile = tile + 1) begin : g_member_par
      if (tile < TILES_PAR) begin : g_used
        localparam integer ROW = triangle_row(PAR_BLOCKS, tile % TILES_HALF);
        localparam integer COLUMN = triangle_column(PAR_BLOCKS, tile % TILES_HALF);
        assign member_par[tile] = setup_blocks[2*ROW] && setup_blocks[2*ROW+1] &&
            setup_blocks[2*COLUMN] && setup_blocks[2*COLUMN+1];
      end else begin : g_unused
        assign member_par[tile] = 1'b0;
      end
    end
  endgenerate

  // Block pairs of a mask of n blocks, n (n + 1) / 2
  function [PAIR_COUNT_W-1:0] pairs_of;
    input [BLOCK_COUNT_W-1:0] count;
    begin
      case (count)
        4'd0:    pairs_of = 6'd0;
        4'd1:    pairs_of = 6'd1;
        4'd2:    pairs_of = 6'd3;
        4'd3:    pairs_of = 6'd6;
        4'd4:    pairs_of = 6'd10;
        4'd5:    pairs_of = 6'd15;
        4'd6:    pairs_of = 6'd21;
        4'd7:    pairs_of = 6'd28;
        default: pairs_of = 6'd36;
      endcase
    end
  endfunction

  // Blanked samples per frame, B << (10 - p), formed as (B << 10) >> p so
  // that the shift never goes negative
  wire    [ `HX_WALSH_STEP_W-1:0] setup_step = setup_walsh[`HX_WALSH_STEP_LSB+:`HX_WALSH_STEP_W];
  wire    [`HX_WALSH_BLANK_W-1:0] setup_blank = setup_walsh[`HX_WALSH_BLANK_LSB+:`HX_WALSH_BLANK_W];
  wire    [        BLANKED_W-1:0] setup_blanked = {setup_blank, {WEIGHT_SHIFT{1'b0}}} >> setup_step;

  // Blocks of the record and tiles of its table
  reg     [    BLOCK_COUNT_W-1:0] block_count;
  reg     [     TILE_COUNT_W-1:0] tile_count;
  integer                         bit_index;

  always @(*) begin
    block_count = {BLOCK_COUNT_W{1'b0}};
    for (bit_index = 0; bit_index < `HX_MAX_BLOCKS; bit_index = bit_index + 1) begin
      block_count = block_count + {{(BLOCK_COUNT_W - 1) {1'b0}}, setup_blocks[bit_index]};
    end
    tile_count = {TILE_COUNT_W{1'b0}};
    for (bit_index = 0; bit_index < TILES_FULL; bit_index = bit_index + 1) begin
      tile_count = tile_count +
          {{(TILE_COUNT_W - 1) {1'b0}}, rec_member_reg[setup_slot_reg][bit_index]};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      take_slot_reg   <= 1'b0;
      held_reg        <= 2'b00;
      ready_reg       <= 2'b00;
      setup_reg       <= 1'b0;
      setup_count_reg <= 1'b0;
    end else begin
      setup_reg <= take;
      setup_count_reg <= setup_reg;
      if (take) begin
        take_slot_reg           <= !take_slot_reg;
        held_reg[take_slot_reg] <= 1'b1;
      end
      if (setup_count_reg) begin
        ready_reg[setup_slot_reg] <= 1'b1;
      end
      if (finish) begin
        held_reg[seq_slot_reg]  <= 1'b0;
        ready_reg[seq_slot_reg] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (take) begin
      setup_slot_reg                <= take_slot_reg;
      rec_sub_reg[take_slot_reg]    <= s_record_sub;
      rec_region_reg[take_slot_reg] <= s_record_region;
      rec_index_reg[take_slot_reg]  <= s_record_index;
      rec_cfg_reg[take_slot_reg]    <= s_record_cfg;
      rec_blocks_reg[take_slot_reg] <= s_record_blocks;
      rec_error_reg[take_slot_reg]  <= s_record_error;
      rec_walsh_reg[take_slot_reg]  <= s_record_walsh[RECORD_WALSH_W-1:0];
    end
    if (setup_reg) begin
      rec_member_reg[setup_slot_reg] <= setup_mode ? member_par : member_full;
      rec_pairs_reg[setup_slot_reg] <= pairs_of(block_count);
      rec_start_t_reg[setup_slot_reg] <= rec_index_reg[setup_slot_reg] << setup_interval;
      rec_full_frames_reg[setup_slot_reg] <= {{(`HX_FRAME_COUNT_W - 1) {1'b0}}, 1'b1} <<
          setup_interval;
      rec_factor_reg[setup_slot_reg] <= setup_walsh[`HX_WALSH_ENABLE_LSB] ?
          FULL_FACTOR - setup_blanked[FACTOR_W-1:0] : FULL_FACTOR;
    end
    if (setup_count_reg) begin
      rec_tiles_reg[setup_slot_reg] <= tile_count;
    end
  end

  // The setup pipeline takes one record at a time
  assign s_record_ready = !held_reg[take_slot_reg] && !setup_reg && !setup_count_reg && !rst;

  // --------------------------------------------------------------------------
  // Read issue
  // --------------------------------------------------------------------------
  localparam ISSUE_W = 3;
  localparam [ISSUE_W-1:0] ISSUE_IDLE = 3'd0;
  localparam [ISSUE_W-1:0] ISSUE_INFO = 3'd1;
  localparam [ISSUE_W-1:0] ISSUE_TILE = 3'd2;
  localparam [ISSUE_W-1:0] ISSUE_ADDR = 3'd3;
  localparam [ISSUE_W-1:0] ISSUE_READ = 3'd4;
  localparam [ISSUE_W-1:0] ISSUE_NEXT = 3'd5;

  reg [ISSUE_W-1:0] issue_state_reg;
  reg [ISSUE_W-1:0] issue_state_next;
  reg [`HX_GROUP_W-1:0] issue_group_reg;
  reg [`HX_AXI_ADDR_W-1:0] group_addr_reg;
  reg [`HX_AXI_ADDR_W-1:0] tile_offset_reg;
  reg [`HX_AXI_ADDR_W-1:0] burst_addr_reg;
  reg [BURST_COUNT_W-1:0] burst_count_reg;
  reg [TILES_FULL-1:0] remaining_reg;
  reg rd_valid_reg;
  reg [`HX_AXI_ADDR_W-1:0] rd_addr_reg;
  reg [CREDIT_W-1:0] credit_reg;

  wire issue_mode = rec_cfg_reg[issue_slot_reg][`HX_CFG_MODE_LSB];
  wire [`HX_GROUP_W-1:0] issue_last_group =
      rec_cfg_reg[issue_slot_reg][`HX_CFG_GROUPS_LSB+:`HX_GROUP_W] - 1'b1;
  wire issue_start = ready_reg[issue_slot_reg] && !issued_reg[issue_slot_reg];
  wire info_accept = m_info_valid && m_info_ready;
  wire frames_accept = info_accept && !m_info_clear;
  wire data_pop;
  wire rd_slot_free = !rd_valid_reg || m_rd_ready;
  wire                          issue_burst = (issue_state_reg == ISSUE_READ) && rd_slot_free &&
      (credit_reg >= CREDIT_BURST);
  wire last_burst = (burst_count_reg == LAST_BURST);
  wire last_issue_group = (issue_group_reg == issue_last_group);
  wire [TILES_FULL-1:0] next_tile = remaining_reg & (~remaining_reg + 1'b1);

  // Tile index of the lowest remaining tile
  reg [TILE_INDEX_W-1:0] next_tile_index;
  integer tile_bit;

  always @(*) begin
    next_tile_index = {TILE_INDEX_W{1'b0}};
    for (tile_bit = 0; tile_bit < TILES_FULL; tile_bit = tile_bit + 1) begin
      if (next_tile[tile_bit]) begin
        next_tile_index = next_tile_index | tile_bit[TILE_INDEX_W-1:0];
      end
    end
  end

  always @(*) begin
    issue_state_next = issue_state_reg;
    case (issue_state_reg)
      ISSUE_IDLE: begin
        if (issue_start) begin
          issue_state_next = ISSUE_INFO;
        end
      end
      ISSUE_INFO: begin
        if (frames_accept) begin
          issue_state_next = (info_frames != {`HX_FRAME_COUNT_W{1'b0}}) ? ISSUE_TILE : ISSUE_NEXT;
        end
      end
      ISSUE_TILE: begin
        issue_state_next = (remaining_reg == {TILES_FULL{1'b0}}) ? ISSUE_NEXT : ISSUE_ADDR;
      end
      ISSUE_ADDR: begin
        issue_state_next = ISSUE_READ;
      end
      ISSUE_READ: begin
        if (issue_burst && last_burst) begin
          issue_state_next = ISSUE_TILE;
        end
      end
      ISSUE_NEXT: begin
        issue_state_next = last_issue_group ? ISSUE_IDLE : ISSUE_INFO;
      end
      default: issue_state_next = ISSUE_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      issue_state_reg <= ISSUE_IDLE;
      issue_slot_reg  <= 1'b0;
      issued_reg      <= 2'b00;
      rd_valid_reg    <= 1'b0;
      credit_reg      <= CREDIT_FULL;
    end else begin
      issue_state_reg <= issue_state_next;
      if (take) begin
        issued_reg[take_slot_reg] <= 1'b0;
      end
      if (issue_state_reg == ISSUE_NEXT && last_issue_group) begin
        issued_reg[issue_slot_reg] <= 1'b1;
        issue_slot_reg             <= !issue_slot_reg;
      end
      if (issue_burst) begin
        rd_valid_reg <= 1'b1;
      end else if (m_rd_ready) begin
        rd_valid_reg <= 1'b0;
      end
      credit_reg <= credit_reg - (issue_burst ? CREDIT_BURST : {CREDIT_W{1'b0}}) +
          {{(CREDIT_W - 1) {1'b0}}, data_pop};
    end
  end

  always @(posedge clk) begin
    if (issue_state_reg == ISSUE_IDLE) begin
      issue_group_reg <= {`HX_GROUP_W{1'b0}};
      group_addr_reg  <= rec_region_reg[issue_slot_reg] ? region1_base : region0_base;
    end else if (issue_state_reg == ISSUE_NEXT) begin
      issue_group_reg <= issue_group_reg + 1'b1;
      group_addr_reg  <= group_addr_reg + (issue_mode ? GROUP_BYTES_PAR : GROUP_BYTES_FULL);
    end
    if (frames_accept) begin
      remaining_reg <= rec_member_reg[issue_slot_reg];
    end else if (issue_state_reg == ISSUE_TILE) begin
      remaining_reg <= remaining_reg & ~next_tile;
      tile_offset_reg <= {{(`HX_AXI_ADDR_W - TILE_INDEX_W) {1'b0}}, next_tile_index} <<
          TILE_BYTES_W;
    end
    if (issue_state_reg == ISSUE_ADDR) begin
      burst_addr_reg  <= group_addr_reg + tile_offset_reg;
      burst_count_reg <= {BURST_COUNT_W{1'b0}};
    end else if (issue_burst) begin
      burst_addr_reg  <= burst_addr_reg + BURST_STEP;
      burst_count_reg <= burst_count_reg + 1'b1;
    end
    if (issue_burst) begin
      rd_addr_reg <= burst_addr_reg;
    end
  end

  assign m_rd_valid = rd_valid_reg && !rst;
  assign m_rd_addr  = rd_addr_reg;
  assign m_rd_len   = BURST_BEATS[7:0] - 8'd1;

  // --------------------------------------------------------------------------
  // Group information requests
  // --------------------------------------------------------------------------
  // The issuer asks for a group's frame count without clearing it. The count
  // is cleared by a second request once the group's data header has left,
  // which the sequencer raises at the weight header.
  reg                    info_valid_reg;
  reg  [  `HX_SUB_W-1:0] info_sub_reg;
  reg                    info_region_reg;
  reg  [`HX_GROUP_W-1:0] info_group_reg;
  reg                    info_clear_reg;
  reg                    info_asked_reg;
  reg                    clear_pending_reg;
  reg  [`HX_GROUP_W-1:0] clear_group_reg;
  wire                   info_room;

  always @(posedge clk) begin
    if (rst) begin
      info_valid_reg <= 1'b0;
      info_asked_reg <= 1'b0;
    end else begin
      if (info_accept) begin
        info_valid_reg <= 1'b0;
        if (!info_clear_reg) begin
          info_asked_reg <= 1'b0;
        end
      end else if (!info_valid_reg) begin
        if (clear_pending_reg) begin
          info_valid_reg <= 1'b1;
        end else if (issue_state_reg == ISSUE_INFO && !info_asked_reg && info_room) begin
          info_valid_reg <= 1'b1;
          info_asked_reg <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!info_valid_reg) begin
      if (clear_pending_reg) begin
        info_sub_reg    <= rec_sub_reg[seq_slot_reg];
        info_region_reg <= rec_region_reg[seq_slot_reg];
        info_group_reg  <= clear_group_reg;
        info_clear_reg  <= 1'b1;
      end else begin
        info_sub_reg    <= rec_sub_reg[issue_slot_reg];
        info_region_reg <= rec_region_reg[issue_slot_reg];
        info_group_reg  <= issue_group_reg;
        info_clear_reg  <= 1'b0;
      end
    end
  end

  assign m_info_valid  = info_valid_reg && !rst;
  assign m_info_sub    = info_sub_reg;
  assign m_info_region = info_region_reg;
  assign m_info_group  = info_group_reg;
  assign m_info_clear  = info_clear_reg;

  // --------------------------------------------------------------------------
  // Group information and read data queues
  // --------------------------------------------------------------------------
  wire                        info_partial = (info_frames < rec_full_frames_reg[issue_slot_reg]);
  wire                        info_valid;
  wire                        info_pop;
  wire [          INFO_W-1:0] info_data;
  wire                        info_full;
  wire                        info_empty;
  wire [$clog2(INFO_DEPTH):0] info_count;

  hx_fifo #(
      .WIDTH  (INFO_W),
      .DEPTH  (INFO_DEPTH),
      .USE_RAM(0)
  ) u_info (
      .clk    (clk),
      .rst    (rst),
      .s_valid(frames_accept),
      .s_ready(info_room),
      .s_data ({info_saturated, info_partial, info_frames}),
      .m_valid(info_valid),
      .m_ready(info_pop),
      .m_data (info_data),
      .count  (info_count),
      .full   (info_full),
      .empty  (info_empty)
  );

  wire                        data_valid;
  wire                        data_ready;
  wire [      `HX_AXIS_W-1:0] data_data;
  wire                        data_full;
  wire                        data_empty;
  wire [$clog2(DATA_DEPTH):0] data_count;

  // Room for every read is reserved at issue, so read data is never refused
  hx_fifo #(
      .WIDTH  (`HX_AXI_DATA_W),
      .DEPTH  (DATA_DEPTH),
      .USE_RAM(1)
  ) u_data (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_rd_valid),
      .s_ready(data_ready),
      .s_data (s_rd_data),
      .m_valid(data_valid),
      .m_ready(data_pop),
      .m_data (data_data),
      .count  (data_count),
      .full   (data_full),
      .empty  (data_empty)
  );

  // Error bit of every queued beat, kept beside the data queue
  wire                        error_valid;
  wire                        error_ready;
  wire                        error_bit;
  wire                        error_full;
  wire                        error_empty;
  wire [$clog2(DATA_DEPTH):0] error_count;

  hx_fifo #(
      .WIDTH  (1),
      .DEPTH  (DATA_DEPTH),
      .USE_RAM(0)
  ) u_error (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_rd_valid),
      .s_ready(error_ready),
      .s_data (s_rd_error),
      .m_valid(error_valid),
      .m_ready(data_pop),
      .m_data (error_bit),
      .count  (error_count),
      .full   (error_full),
      .empty  (error_empty)
  );

  wire unused_queue = &{1'b0, info_full, info_empty, info_count, data_ready, data_full,
      data_empty, data_count, s_rd_last, error_valid, error_ready, error_full, error_empty,
      error_count};

  // hx_wgt leaves the bits of each field below 1,024 and above the count at
  // zero. Legal Walsh settings (B below 2^p) keep the blanked count below 1,024.
  wire unused_bits = &{
    1'b0,
    s_weight_data,
    s_record_walsh[`HX_WALSH_W-1:RECORD_WALSH_W],
    setup_blanked[BLANKED_W-1:FACTOR_W]
  };

  // --------------------------------------------------------------------------
  // Headers
  // --------------------------------------------------------------------------
  wire [`HX_CFG_W-1:0] seq_cfg = rec_cfg_reg[seq_slot_reg];
  wire [RECORD_WALSH_W-1:0] seq_walsh = rec_walsh_reg[seq_slot_reg];
  wire seq_mode = seq_cfg[`HX_CFG_MODE_LSB];
  wire seq_width = seq_cfg[`HX_CFG_WIDTH_LSB];
  wire [`HX_INTERVAL_W-1:0] seq_interval = seq_cfg[`HX_CFG_INTERVAL_LSB+:`HX_INTERVAL_W];
  wire [`HX_GROUP_COUNT_W-1:0] seq_groups = seq_cfg[`HX_CFG_GROUPS_LSB+:`HX_GROUP_COUNT_W];
  wire [`HX_GROUP_W-1:0] seq_last_group = seq_groups[`HX_GROUP_W-1:0] - 1'b1;
  wire [TILE_COUNT_W-1:0] seq_tiles = rec_tiles_reg[seq_slot_reg];
  wire [PAIR_COUNT_W-1:0] seq_pairs = rec_pairs_reg[seq_slot_reg];
  wire [      BEAT_COUNT_W-1:0] seq_data_beats = {
    {(BEAT_COUNT_W - TILE_COUNT_W) {1'b0}}, seq_tiles
  } << BEATS_SHIFT;
  wire [   `HX_OUT_BEATS_W-1:0] seq_weight_beats = {
    {(`HX_OUT_BEATS_W - PAIR_COUNT_W) {1'b0}}, seq_pairs
  } << SQUARE_SHIFT;

  function [`HX_AXIS_W-1:0] header;
    input [`HX_OUT_TYPE_W-1:0] packet_type;
    input [`HX_OUT_BEATS_W-1:0] beats;
    input [`HX_GROUP_W-1:0] group;
    input [INFO_W-1:0] info;
    begin
      header = {`HX_AXIS_W{1'b0}};
      header[`HX_OUT_MAGIC_LSB+:`HX_OUT_MAGIC_W] = `HX_OUT_MAGIC;
      header[`HX_OUT_VERSION_LSB+:`HX_OUT_VERSION_W] = `HX_OUT_VERSION;
      header[`HX_OUT_TYPE_LSB+:`HX_OUT_TYPE_W] = packet_type;
      header[`HX_OUT_MODE_LSB] = seq_mode;
      header[`HX_OUT_WIDTH_LSB] = seq_width;
      header[`HX_OUT_SAT_LSB] = info[`HX_FRAME_COUNT_W+1];
      header[`HX_OUT_PARTIAL_LSB] = info[`HX_FRAME_COUNT_W];
      header[`HX_OUT_INTERVAL_LSB+:`HX_OUT_INTERVAL_W] = seq_interval;
      header[`HX_OUT_GROUP_LSB+:`HX_OUT_GROUP_W] = {
        {(`HX_OUT_GROUP_W - `HX_GROUP_W) {1'b0}}, group
      };
      header[`HX_OUT_GCOUNT_LSB+:`HX_OUT_GCOUNT_W] = {
        {(`HX_OUT_GCOUNT_W - `HX_GROUP_COUNT_W) {1'b0}}, seq_groups
      };
      header[`HX_OUT_INDEX_LSB+:`HX_OUT_INDEX_W] = rec_index_reg[seq_slot_reg];
      header[`HX_OUT_START_T_LSB+:`HX_OUT_START_T_W] = rec_start_t_reg[seq_slot_reg];
      header[`HX_OUT_FRAMES_LSB+:`HX_OUT_FRAMES_W] = {
        {(`HX_OUT_FRAMES_W - `HX_FRAME_COUNT_W) {1'b0}}, info[`HX_FRAME_COUNT_W-1:0]
      };
      header[`HX_OUT_TILES_LSB+:`HX_OUT_TILES_W] = {
        {(`HX_OUT_TILES_W - TILE_COUNT_W) {1'b0}}, seq_tiles
      };
      header[`HX_OUT_BEATS_LSB+:`HX_OUT_BEATS_W] = beats;
      header[`HX_OUT_NUM_ANT_LSB+:`HX_OUT_NUM_ANT_W] = ANTENNAS_FIELD;
      header[`HX_OUT_SUB_LSB+:`HX_OUT_SUB_W] = rec_sub_reg[seq_slot_reg];
      header[`HX_OUT_BLOCKS_LSB+:`HX_OUT_BLOCKS_W] = rec_blocks_reg[seq_slot_reg];
      header[`HX_OUT_WALSH_LSB] = seq_walsh[`HX_WALSH_ENABLE_LSB];
      header[`HX_OUT_STEP_LSB+:`HX_OUT_STEP_W] = seq_walsh[`HX_WALSH_STEP_LSB+:`HX_WALSH_STEP_W];
      header[`HX_OUT_BLANK_LSB+:`HX_OUT_BLANK_W] = seq_walsh[`HX_WALSH_BLANK_LSB+:`HX_WALSH_BLANK_W];
    end
  endfunction

  // --------------------------------------------------------------------------
  // Packet sequence
  // --------------------------------------------------------------------------
  localparam SEQ_W = 3;
  localparam [SEQ_W-1:0] SEQ_IDLE = 3'd0;
  localparam [SEQ_W-1:0] SEQ_DATA_HEADER = 3'd1;
  localparam [SEQ_W-1:0] SEQ_DATA = 3'd2;
  localparam [SEQ_W-1:0] SEQ_WEIGHT_HEADER = 3'd3;
  localparam [SEQ_W-1:0] SEQ_WEIGHT = 3'd4;
  localparam [SEQ_W-1:0] SEQ_END = 3'd5;
  localparam [SEQ_W-1:0] SEQ_WAIT = 3'd6;

  reg [SEQ_W-1:0] seq_state_reg;
  reg [SEQ_W-1:0] seq_state_next;
  reg [`HX_GROUP_W-1:0] seq_group_reg;
  reg seq_zero_reg;
  reg seq_first_reg;
  reg [BEAT_COUNT_W-1:0] seq_beat_reg;
  reg [`HX_AXIS_W-1:0] data_header_reg;
  reg [`HX_AXIS_W-1:0] weight_header_reg;
  reg read_valid_reg;
  reg read_error_reg;
  reg sent_reg;
  reg [`HX_SUB_W-1:0] sent_sub_reg;

  reg out_valid;
  reg [`HX_AXIS_W-1:0] out_data;
  reg out_last;
  wire out_ready;
  wire out_accept = out_valid && out_ready;

  wire no_weights = (seq_pairs == {PAIR_COUNT_W{1'b0}});
  wire last_data_beat = (seq_beat_reg == seq_data_beats - 1'b1);
  wire last_seq_group = (seq_group_reg == seq_last_group);
  wire weight_accept = (seq_state_reg == SEQ_WEIGHT) && out_accept;
  wire                       group_end = (weight_accept && out_last) ||
      ((seq_state_reg == SEQ_WEIGHT_HEADER) && out_accept && no_weights);
  wire                       next_group = (seq_state_reg == SEQ_IDLE) ?
      (ready_reg[seq_slot_reg] && info_valid) : (seq_state_reg == SEQ_WAIT) ? info_valid :
      (group_end && !last_seq_group && info_valid);
  wire [    `HX_GROUP_W-1:0] next_group_index = (seq_state_reg == SEQ_IDLE) ?
      {`HX_GROUP_W{1'b0}} : seq_group_reg + 1'b1;
  wire output_empty = !m_axis_tvalid;
  // The first data header of a record still sees the last record's read
  // error, which its own transfer clears
  wire first_header = seq_first_reg && (seq_state_reg == SEQ_DATA_HEADER);
  wire header_error = rec_error_reg[seq_slot_reg] || (read_error_reg && !first_header);
  wire clear_done = !clear_pending_reg && !(info_valid_reg && info_clear_reg);

  assign info_pop = next_group;
  assign finish = (seq_state_reg == SEQ_END) && output_empty && !weight_read_busy &&
      !read_valid_reg && clear_done;

  always @(*) begin
    seq_state_next = seq_state_reg;
    case (seq_state_reg)
      SEQ_IDLE: begin
        if (next_group) begin
          seq_state_next = SEQ_DATA_HEADER;
        end
      end
      SEQ_DATA_HEADER: begin
        if (out_accept) begin
          seq_state_next = SEQ_DATA;
        end
      end
      SEQ_DATA: begin
        if (out_accept && last_data_beat) begin
          seq_state_next = SEQ_WEIGHT_HEADER;
        end
      end
      SEQ_WEIGHT_HEADER: begin
        if (out_accept) begin
          seq_state_next = no_weights ? (last_seq_group ? SEQ_END :
              (info_valid ? SEQ_DATA_HEADER : SEQ_WAIT)) : SEQ_WEIGHT;
        end
      end
      SEQ_WEIGHT: begin
        if (group_end) begin
          if (last_seq_group) begin
            seq_state_next = SEQ_END;
          end else if (info_valid) begin
            seq_state_next = SEQ_DATA_HEADER;
          end else begin
            seq_state_next = SEQ_WAIT;
          end
        end
      end
      // The next group's information is late, so the group index carries on
      // from here rather than from zero.
      SEQ_WAIT: begin
        if (next_group) begin
          seq_state_next = SEQ_DATA_HEADER;
        end
      end
      SEQ_END: begin
        if (finish) begin
          seq_state_next = SEQ_IDLE;
        end
      end
      default: seq_state_next = SEQ_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      seq_state_reg     <= SEQ_IDLE;
      seq_slot_reg      <= 1'b0;
      read_valid_reg    <= 1'b0;
      read_error_reg    <= 1'b0;
      clear_pending_reg <= 1'b0;
      sent_reg          <= 1'b0;
    end else begin
      seq_state_reg <= seq_state_next;
      sent_reg      <= finish;
      if (finish) begin
        seq_slot_reg <= !seq_slot_reg;
      end
      if (next_group && !no_weights) begin
        read_valid_reg <= 1'b1;
      end else if (m_read_ready) begin
        read_valid_reg <= 1'b0;
      end

      // Read error from the errored beat on, until the next record starts
      if (seq_state_reg == SEQ_DATA_HEADER && out_accept && seq_first_reg) begin
        read_error_reg <= 1'b0;
      end else if (data_pop && error_bit) begin
        read_error_reg <= 1'b1;
      end

      if (seq_state_reg == SEQ_WEIGHT_HEADER && out_accept) begin
        clear_pending_reg <= 1'b1;
      end else if (!info_valid_reg) begin
        clear_pending_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (finish) begin
      sent_sub_reg <= rec_sub_reg[seq_slot_reg];
    end
    // Loaded only when the weight header leaves, because the header can wait
    // in SEQ_WEIGHT_HEADER for the clear of the group before it
    if (seq_state_reg == SEQ_WEIGHT_HEADER && out_accept) begin
      clear_group_reg <= seq_group_reg;
    end
    if (next_group) begin
      seq_group_reg <= next_group_index;
      seq_first_reg <= (seq_state_reg == SEQ_IDLE);
      seq_zero_reg <= (info_data[`HX_FRAME_COUNT_W-1:0] == {`HX_FRAME_COUNT_W{1'b0}});
      data_header_reg <= header(
          `HX_OUT_TYPE_DATA,
          {
            {(`HX_OUT_BEATS_W - BEAT_COUNT_W) {1'b0}}, seq_data_beats
          },
          next_group_index,
          info_data
      );
      weight_header_reg <= header(
          `HX_OUT_TYPE_WEIGHT, seq_weight_beats, next_group_index, info_data
      );
    end
    if (seq_state_reg == SEQ_DATA_HEADER) begin
      seq_beat_reg <= {BEAT_COUNT_W{1'b0}};
    end else if (seq_state_reg == SEQ_DATA && out_accept) begin
      seq_beat_reg <= seq_beat_reg + 1'b1;
    end
  end

  assign m_read_valid  = read_valid_reg && !rst;
  assign m_read_region = rec_region_reg[seq_slot_reg];
  assign m_read_group  = seq_group_reg;
  assign m_read_blocks = rec_blocks_reg[seq_slot_reg];

  // --------------------------------------------------------------------------
  // Weight scaling
  // --------------------------------------------------------------------------
  // Two stages: the counts and K are registered, then multiplied into the
  // product register. Each stage advances when the one after it is empty or
  // moving, so the sequencer takes one beat per cycle.
  reg scale_valid_reg;
  reg scale_last_reg;
  reg [WEIGHTS*COUNT_W-1:0] scale_counts_reg;
  reg [FACTOR_W-1:0] scale_factor_reg;
  reg product_valid_reg;
  reg product_last_reg;
  reg [WEIGHTS*PRODUCT_W-1:0] product_reg;

  wire weight_take = (seq_state_reg == SEQ_WEIGHT) && out_ready;
  wire product_ready = !product_valid_reg || weight_take;
  wire scale_ready = !scale_valid_reg || product_ready;
  wire scale_load = s_weight_valid && s_weight_ready;
  wire product_load = scale_valid_reg && product_ready;

  always @(posedge clk) begin
    if (rst) begin
      scale_valid_reg   <= 1'b0;
      product_valid_reg <= 1'b0;
    end else begin
      if (scale_ready) begin
        scale_valid_reg <= scale_load;
      end
      if (product_ready) begin
        product_valid_reg <= scale_valid_reg;
      end
    end
  end

  // Counts, K and products
  wire [WEIGHTS*COUNT_W-1:0] weight_counts;
  wire [WEIGHTS*PRODUCT_W-1:0] weight_products;
  wire [`HX_AXIS_W-1:0] product_beat;

  genvar weight;
  generate
    for (weight = 0; weight < WEIGHTS; weight = weight + 1) begin : g_weight
      assign weight_counts[weight*COUNT_W+:COUNT_W] =
          s_weight_data[weight*`HX_WEIGHT_W+WEIGHT_SHIFT+:COUNT_W];
      assign weight_products[weight*PRODUCT_W+:PRODUCT_W] =
          {{FACTOR_W{1'b0}}, scale_counts_reg[weight*COUNT_W+:COUNT_W]} *
          {{COUNT_W{1'b0}}, scale_factor_reg};
      assign product_beat[weight*`HX_WEIGHT_W+:`HX_WEIGHT_W] = {
        {(`HX_WEIGHT_W - PRODUCT_W) {1'b0}}, product_reg[weight*PRODUCT_W+:PRODUCT_W]
      };
    end
  endgenerate

  always @(posedge clk) begin
    if (scale_load) begin
      scale_counts_reg <= weight_counts;
      scale_factor_reg <= rec_factor_reg[seq_slot_reg];
      scale_last_reg   <= s_weight_last;
    end
    if (product_load) begin
      product_reg      <= weight_products;
      product_last_reg <= scale_last_reg;
    end
  end

  // --------------------------------------------------------------------------
  // Output beat
  // --------------------------------------------------------------------------
  // The weight header waits while the previous group's clear is still queued,
  // which happens only when hx_dump holds the information port.
  always @(*) begin
    out_valid = 1'b0;
    out_data  = data_header_reg;
    out_last  = 1'b0;
    case (seq_state_reg)
      SEQ_DATA_HEADER: begin
        out_valid = 1'b1;
        out_data[`HX_OUT_ERROR_LSB] = header_error;
      end
      SEQ_DATA: begin
        out_valid = seq_zero_reg || data_valid;
        out_data  = seq_zero_reg ? {`HX_AXIS_W{1'b0}} : data_data;
        out_last  = last_data_beat;
      end
      SEQ_WEIGHT_HEADER: begin
        out_valid = clear_done;
        out_data = weight_header_reg;
        out_data[`HX_OUT_ERROR_LSB] = header_error;
        out_last = no_weights;
      end
      SEQ_WEIGHT: begin
        out_valid = product_valid_reg;
        out_data  = product_beat;
        out_last  = product_last_reg;
      end
      default: begin
        out_valid = 1'b0;
      end
    endcase
  end

  assign data_pop       = (seq_state_reg == SEQ_DATA) && !seq_zero_reg && out_accept;
  assign s_weight_ready = scale_ready && !rst;

  hx_reg_slice #(
      .WIDTH(`HX_AXIS_W + 1)
  ) u_output (
      .clk    (clk),
      .rst    (rst),
      .s_valid(out_valid),
      .s_ready(out_ready),
      .s_data ({out_last, out_data}),
      .m_valid(m_axis_tvalid),
      .m_ready(m_axis_tready),
      .m_data ({m_axis_tlast, m_axis_tdata})
  );

  assign m_axis_tkeep         = {`HX_AXIS_KEEP_W{1'b1}};
  assign record_done          = sent_reg;
  assign integration_sent     = sent_reg;
  assign integration_sent_sub = sent_sub_reg;

endmodule
