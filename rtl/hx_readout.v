// ============================================================================
// hx_readout.v : data and weight packets of finished integrations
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
    input  wire                         s_region_valid,
    input  wire                         s_region_id,
    input  wire [          `HX_T_W-1:0] s_region_index,
    input  wire [        `HX_CFG_W-1:0] s_region_cfg,
    input  wire                         s_region_error,
    output wire                         region_done,
    output wire                         m_info_valid,
    input  wire                         m_info_ready,
    output wire [      `HX_GROUP_W-1:0] m_info_group,
    input  wire [`HX_FRAME_COUNT_W-1:0] info_frames,
    input  wire                         info_saturated,
    output wire                         m_read_valid,
    input  wire                         m_read_ready,
    output wire                         m_read_region,
    output wire [      `HX_GROUP_W-1:0] m_read_group,
    input  wire                         s_weight_valid,
    output wire                         s_weight_ready,
    input  wire [       `HX_AXIS_W-1:0] s_weight_data,
    input  wire                         s_weight_last,
    input  wire                         weight_read_busy,
    output wire                         integration_sent
);

  // --------------------------------------------------------------------------
  // Build figures
  // --------------------------------------------------------------------------
  localparam LARGE = (NUM_ANT == `HX_LARGE_NUM_ANT);
  localparam TILES_FULL = LARGE ? `HX_LARGE_TILES_FULL : `HX_SMALL_TILES_FULL;
  localparam TILES_PAR = LARGE ? `HX_LARGE_TILES_PAR : `HX_SMALL_TILES_PAR;
  localparam BEATS_PER_TILE = `HX_CH_PER_FRAME * `HX_BEATS_PER_UNIT;
  localparam BYTES_PER_TILE = `HX_CH_PER_FRAME * `HX_UNIT_BYTES;
  localparam BURST_BEATS = `HX_READOUT_BURST_BEATS;
  localparam BURST_BYTES = BURST_BEATS * `HX_BEAT_BYTES;
  localparam PAIRS = NUM_ANT * (NUM_ANT + 1) / 2;
  localparam WEIGHT_BEATS = PAIRS / `HX_WEIGHTS_PER_BEAT;

  localparam BEAT_COUNT_W = $clog2(TILES_FULL * BEATS_PER_TILE + 1);
  localparam BURST_COUNT_W = $clog2(TILES_FULL * BEATS_PER_TILE / BURST_BEATS + 1);

  localparam [BEAT_COUNT_W-1:0] DATA_BEATS_FULL = TILES_FULL * BEATS_PER_TILE;
  localparam [BEAT_COUNT_W-1:0] DATA_BEATS_PAR = TILES_PAR * BEATS_PER_TILE;
  localparam [BURST_COUNT_W-1:0] BURSTS_FULL = TILES_FULL * BEATS_PER_TILE / BURST_BEATS;
  localparam [BURST_COUNT_W-1:0] BURSTS_PAR = TILES_PAR * BEATS_PER_TILE / BURST_BEATS;
  localparam [`HX_AXI_ADDR_W-1:0] GROUP_BYTES_FULL = TILES_FULL * BYTES_PER_TILE;
  localparam [`HX_AXI_ADDR_W-1:0] GROUP_BYTES_PAR = TILES_PAR * BYTES_PER_TILE;
  localparam [`HX_AXI_ADDR_W-1:0] BURST_STEP = BURST_BYTES;
  localparam [`HX_OUT_TILES_W-1:0] TILES_FULL_FIELD = TILES_FULL;
  localparam [`HX_OUT_TILES_W-1:0] TILES_PAR_FIELD = TILES_PAR;
  localparam [`HX_OUT_BEATS_W-1:0] WEIGHT_BEATS_FIELD = WEIGHT_BEATS;
  localparam [`HX_OUT_NUM_ANT_W-1:0] ANTENNAS_FIELD = NUM_ANT;

  // Read data room: covers one beat per cycle over a 512-cycle read latency
  localparam DATA_DEPTH = 512;
  localparam CREDIT_W = $clog2(DATA_DEPTH) + 1;
  localparam [CREDIT_W-1:0] CREDIT_FULL = DATA_DEPTH;
  localparam [CREDIT_W-1:0] CREDIT_BURST = BURST_BEATS;
  localparam INFO_DEPTH = 4;
  localparam INFO_W = `HX_FRAME_COUNT_W + 2;

  // --------------------------------------------------------------------------
  // Region record
  // --------------------------------------------------------------------------
  reg                          active_reg;
  reg                          setup_reg;
  reg                          ready_reg;
  reg                          region_id_reg;
  reg                          done_reg;
  reg  [   `HX_AXI_ADDR_W-1:0] base_reg;
  reg  [          `HX_T_W-1:0] index_reg;
  reg  [        `HX_CFG_W-1:0] cfg_reg;
  reg                          region_error_reg;
  reg  [          `HX_T_W-1:0] start_t_reg;
  reg  [`HX_FRAME_COUNT_W-1:0] full_frames_reg;
  reg  [     BEAT_COUNT_W-1:0] data_beats_reg;
  reg  [    BURST_COUNT_W-1:0] bursts_reg;
  reg  [   `HX_AXI_ADDR_W-1:0] group_bytes_reg;
  reg  [  `HX_OUT_TILES_W-1:0] tiles_reg;

  wire                         start = s_region_valid && !active_reg && !done_reg;
  wire                         finish;
  wire                         mode = cfg_reg[`HX_CFG_MODE_LSB];
  wire                         width = cfg_reg[`HX_CFG_WIDTH_LSB];
  wire [   `HX_INTERVAL_W-1:0] interval = cfg_reg[`HX_CFG_INTERVAL_LSB+:`HX_INTERVAL_W];
  wire [`HX_GROUP_COUNT_W-1:0] groups = cfg_reg[`HX_CFG_GROUPS_LSB+:`HX_GROUP_COUNT_W];
  wire [      `HX_GROUP_W-1:0] last_group = groups[`HX_GROUP_W-1:0] - 1'b1;

  always @(posedge clk) begin
    if (rst) begin
      active_reg <= 1'b0;
      setup_reg  <= 1'b0;
      ready_reg  <= 1'b0;
      done_reg   <= 1'b0;
    end else begin
      setup_reg <= start;
      done_reg  <= finish;
      if (start) begin
        active_reg <= 1'b1;
      end else if (finish) begin
        active_reg <= 1'b0;
      end
      if (setup_reg) begin
        ready_reg <= 1'b1;
      end else if (finish) begin
        ready_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      region_id_reg    <= s_region_id;
      base_reg         <= s_region_id ? region1_base : region0_base;
      index_reg        <= s_region_index;
      cfg_reg          <= s_region_cfg;
      region_error_reg <= s_region_error;
    end
    if (setup_reg) begin
      start_t_reg     <= index_reg << interval;
      full_frames_reg <= {{(`HX_FRAME_COUNT_W - 1) {1'b0}}, 1'b1} << interval;
      data_beats_reg  <= mode ? DATA_BEATS_PAR : DATA_BEATS_FULL;
      bursts_reg      <= mode ? BURSTS_PAR : BURSTS_FULL;
      group_bytes_reg <= mode ? GROUP_BYTES_PAR : GROUP_BYTES_FULL;
      tiles_reg       <= mode ? TILES_PAR_FIELD : TILES_FULL_FIELD;
    end
  end

  // --------------------------------------------------------------------------
  // Read issue
  // --------------------------------------------------------------------------
  localparam ISSUE_W = 3;
  localparam [ISSUE_W-1:0] ISSUE_IDLE = 3'd0;
  localparam [ISSUE_W-1:0] ISSUE_INFO = 3'd1;
  localparam [ISSUE_W-1:0] ISSUE_READ = 3'd2;
  localparam [ISSUE_W-1:0] ISSUE_NEXT = 3'd3;
  localparam [ISSUE_W-1:0] ISSUE_DONE = 3'd4;

  reg [ISSUE_W-1:0] issue_state_reg;
  reg [ISSUE_W-1:0] issue_state_next;
  reg [`HX_GROUP_W-1:0] issue_group_reg;
  reg [`HX_AXI_ADDR_W-1:0] group_addr_reg;
  reg [`HX_AXI_ADDR_W-1:0] burst_addr_reg;
  reg [BURST_COUNT_W-1:0] burst_count_reg;
  reg rd_valid_reg;
  reg [`HX_AXI_ADDR_W-1:0] rd_addr_reg;
  reg [CREDIT_W-1:0] credit_reg;

  wire info_room;
  wire info_accept = m_info_valid && m_info_ready;
  wire data_pop;
  wire rd_slot_free = !rd_valid_reg || m_rd_ready;
  wire                     issue_burst = (issue_state_reg == ISSUE_READ) && rd_slot_free &&
      (credit_reg >= CREDIT_BURST);
  wire last_burst = (burst_count_reg == bursts_reg - 1'b1);
  wire last_issue_group = (issue_group_reg == last_group);

  always @(*) begin
    issue_state_next = issue_state_reg;
    case (issue_state_reg)
      ISSUE_IDLE: begin
        if (ready_reg) begin
          issue_state_next = ISSUE_INFO;
        end
      end
      ISSUE_INFO: begin
        if (info_accept) begin
          issue_state_next = (info_frames != {`HX_FRAME_COUNT_W{1'b0}}) ? ISSUE_READ : ISSUE_NEXT;
        end
      end
      ISSUE_READ: begin
        if (issue_burst && last_burst) begin
          issue_state_next = ISSUE_NEXT;
        end
      end
      ISSUE_NEXT: begin
        issue_state_next = last_issue_group ? ISSUE_DONE : ISSUE_INFO;
      end
      ISSUE_DONE: begin
        if (finish) begin
          issue_state_next = ISSUE_IDLE;
        end
      end
      default: issue_state_next = ISSUE_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      issue_state_reg <= ISSUE_IDLE;
      rd_valid_reg    <= 1'b0;
      credit_reg      <= CREDIT_FULL;
    end else begin
      issue_state_reg <= issue_state_next;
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
      group_addr_reg  <= base_reg;
    end else if (issue_state_reg == ISSUE_NEXT) begin
      issue_group_reg <= issue_group_reg + 1'b1;
      group_addr_reg  <= group_addr_reg + group_bytes_reg;
    end
    if (issue_state_reg == ISSUE_INFO) begin
      burst_addr_reg  <= group_addr_reg;
      burst_count_reg <= {BURST_COUNT_W{1'b0}};
    end else if (issue_burst) begin
      burst_addr_reg  <= burst_addr_reg + BURST_STEP;
      burst_count_reg <= burst_count_reg + 1'b1;
    end
    if (issue_burst) begin
      rd_addr_reg <= burst_addr_reg;
    end
  end

  assign m_info_valid = (issue_state_reg == ISSUE_INFO) && info_room;
  assign m_info_group = issue_group_reg;
  assign m_rd_valid   = rd_valid_reg;
  assign m_rd_addr    = rd_addr_reg;
  assign m_rd_len     = BURST_BEATS[7:0] - 8'd1;

  // --------------------------------------------------------------------------
  // Group information and read data queues
  // --------------------------------------------------------------------------
  wire                        info_partial = (info_frames < full_frames_reg);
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
      .s_valid(info_accept),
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

  wire unused_queue = &{1'b0, info_full, info_empty, info_count, data_ready, data_full,
      data_empty, data_count, s_rd_last};

  // --------------------------------------------------------------------------
  // Read errors
  // --------------------------------------------------------------------------
  // Only the first errored beat of an integration matters, so its place in
  // the data queue is kept instead of a flag per queued beat. The error
  // counts from the moment that beat is sent.
  localparam PLACE_W = $clog2(DATA_DEPTH);

  reg  [PLACE_W-1:0] push_place_reg;
  reg  [PLACE_W-1:0] pop_place_reg;
  reg                mark_valid_reg;
  reg  [PLACE_W-1:0] mark_place_reg;
  reg                read_error_reg;

  wire               mark_sent = mark_valid_reg && data_pop && (pop_place_reg == mark_place_reg);

  always @(posedge clk) begin
    if (rst) begin
      push_place_reg <= {PLACE_W{1'b0}};
      pop_place_reg  <= {PLACE_W{1'b0}};
      mark_valid_reg <= 1'b0;
      read_error_reg <= 1'b0;
    end else begin
      if (s_rd_valid) begin
        push_place_reg <= push_place_reg + 1'b1;
      end
      if (data_pop) begin
        pop_place_reg <= pop_place_reg + 1'b1;
      end
      if (start) begin
        mark_valid_reg <= 1'b0;
        read_error_reg <= 1'b0;
      end else begin
        if (s_rd_valid && s_rd_error && !mark_valid_reg && !read_error_reg) begin
          mark_valid_reg <= 1'b1;
        end else if (mark_sent) begin
          mark_valid_reg <= 1'b0;
        end
        if (mark_sent) begin
          read_error_reg <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (s_rd_valid && !mark_valid_reg) begin
      mark_place_reg <= push_place_reg;
    end
  end

  wire header_error = region_error_reg || read_error_reg;

  // --------------------------------------------------------------------------
  // Headers
  // --------------------------------------------------------------------------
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
      header[`HX_OUT_MODE_LSB] = mode;
      header[`HX_OUT_WIDTH_LSB] = width;
      header[`HX_OUT_SAT_LSB] = info[`HX_FRAME_COUNT_W+1];
      header[`HX_OUT_PARTIAL_LSB] = info[`HX_FRAME_COUNT_W];
      header[`HX_OUT_INTERVAL_LSB+:`HX_OUT_INTERVAL_W] = interval;
      header[`HX_OUT_GROUP_LSB+:`HX_OUT_GROUP_W] = {
        {(`HX_OUT_GROUP_W - `HX_GROUP_W) {1'b0}}, group
      };
      header[`HX_OUT_GCOUNT_LSB+:`HX_OUT_GCOUNT_W] = {
        {(`HX_OUT_GCOUNT_W - `HX_GROUP_COUNT_W) {1'b0}}, groups
      };
      header[`HX_OUT_INDEX_LSB+:`HX_OUT_INDEX_W] = index_reg;
      header[`HX_OUT_START_T_LSB+:`HX_OUT_START_T_W] = start_t_reg;
      header[`HX_OUT_FRAMES_LSB+:`HX_OUT_FRAMES_W] = {
        {(`HX_OUT_FRAMES_W - `HX_FRAME_COUNT_W) {1'b0}}, info[`HX_FRAME_COUNT_W-1:0]
      };
      header[`HX_OUT_TILES_LSB+:`HX_OUT_TILES_W] = tiles_reg;
      header[`HX_OUT_BEATS_LSB+:`HX_OUT_BEATS_W] = beats;
      header[`HX_OUT_NUM_ANT_LSB+:`HX_OUT_NUM_ANT_W] = ANTENNAS_FIELD;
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
  reg [BEAT_COUNT_W-1:0] seq_beat_reg;
  reg [`HX_AXIS_W-1:0] data_header_reg;
  reg [`HX_AXIS_W-1:0] weight_header_reg;
  reg read_valid_reg;
  reg sent_reg;

  reg out_valid;
  reg [`HX_AXIS_W-1:0] out_data;
  reg out_last;
  wire out_ready;
  wire out_accept = out_valid && out_ready;

  wire last_data_beat = (seq_beat_reg == data_beats_reg - 1'b1);
  wire last_seq_group = (seq_group_reg == last_group);
  wire weight_accept = (seq_state_reg == SEQ_WEIGHT) && out_accept;
  wire weight_done = weight_accept && s_weight_last;
  wire                    next_group = (seq_state_reg == SEQ_IDLE) ? (ready_reg && info_valid) :
      (seq_state_reg == SEQ_WAIT) ? info_valid : (weight_done && !last_seq_group && info_valid);
  wire [ `HX_GROUP_W-1:0] next_group_index = (seq_state_reg == SEQ_IDLE) ? {`HX_GROUP_W{1'b0}} :
      seq_group_reg + 1'b1;
  wire output_empty = !m_axis_tvalid;

  assign info_pop = next_group;
  assign finish = (seq_state_reg == SEQ_END) && output_empty && !weight_read_busy &&
      !read_valid_reg;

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
          seq_state_next = SEQ_WEIGHT;
        end
      end
      SEQ_WEIGHT: begin
        if (weight_done) begin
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
      seq_state_reg  <= SEQ_IDLE;
      read_valid_reg <= 1'b0;
      sent_reg       <= 1'b0;
    end else begin
      seq_state_reg <= seq_state_next;
      sent_reg      <= finish;
      if (next_group) begin
        read_valid_reg <= 1'b1;
      end else if (m_read_ready) begin
        read_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (next_group) begin
      seq_group_reg <= next_group_index;
      seq_zero_reg <= (info_data[`HX_FRAME_COUNT_W-1:0] == {`HX_FRAME_COUNT_W{1'b0}});
      data_header_reg <= header(
          `HX_OUT_TYPE_DATA,
          {
            {(`HX_OUT_BEATS_W - BEAT_COUNT_W) {1'b0}}, data_beats_reg
          },
          next_group_index,
          info_data
      );
      weight_header_reg <= header(
          `HX_OUT_TYPE_WEIGHT, WEIGHT_BEATS_FIELD, next_group_index, info_data
      );
    end
    if (seq_state_reg == SEQ_DATA_HEADER) begin
      seq_beat_reg <= {BEAT_COUNT_W{1'b0}};
    end else if (seq_state_reg == SEQ_DATA && out_accept) begin
      seq_beat_reg <= seq_beat_reg + 1'b1;
    end
  end

  assign m_read_valid  = read_valid_reg;
  assign m_read_region = region_id_reg;
  assign m_read_group  = seq_group_reg;

  // --------------------------------------------------------------------------
  // Output beat
  // --------------------------------------------------------------------------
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
        out_valid = 1'b1;
        out_data = weight_header_reg;
        out_data[`HX_OUT_ERROR_LSB] = header_error;
      end
      SEQ_WEIGHT: begin
        out_valid = s_weight_valid;
        out_data  = s_weight_data;
        out_last  = s_weight_last;
      end
      default: begin
        out_valid = 1'b0;
      end
    endcase
  end

  assign data_pop       = (seq_state_reg == SEQ_DATA) && !seq_zero_reg && out_accept;
  assign s_weight_ready = (seq_state_reg == SEQ_WEIGHT) && out_ready;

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

  assign m_axis_tkeep     = {`HX_AXIS_KEEP_W{1'b1}};
  assign region_done      = done_reg;
  assign integration_sent = sent_reg;

endmodule
