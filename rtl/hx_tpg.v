// ============================================================================
// hx_tpg.v : in-band test pattern packet source
// ============================================================================
`include "hx_defs.vh"

module hx_tpg #(
    parameter NUM_ANT = `HX_BUILD_NUM_ANT
) (
    input  wire                                 clk,
    input  wire                                 rst,
    // external input port
    input  wire [               `HX_AXIS_W-1:0] s_axis_tdata,
    input  wire [          `HX_AXIS_KEEP_W-1:0] s_axis_tkeep,
    input  wire                                 s_axis_tlast,
    input  wire                                 s_axis_tvalid,
    output wire                                 s_axis_tready,
    // towards hx_ingest
    output wire [               `HX_AXIS_W-1:0] m_axis_tdata,
    output wire [          `HX_AXIS_KEEP_W-1:0] m_axis_tkeep,
    output wire                                 m_axis_tlast,
    output wire                                 m_axis_tvalid,
    input  wire                                 m_axis_tready,
    // static settings and run state from hx_csr
    input  wire                                 tpg_enable,
    input  wire                                 tpg_pattern,
    input  wire                                 tpg_width,
    input  wire [        `HX_GROUP_COUNT_W-1:0] tpg_groups,
    input  wire [                         31:0] tpg_period,
    input  wire [                         31:0] tpg_seed,
    input  wire [                  `HX_T_W-1:0] tpg_t0,
    input  wire [                  NUM_ANT-1:0] tpg_ant,
    input  wire                                 running,
    // Walsh values held from the last START or COMMIT
    input  wire [              `HX_WALSH_W-1:0] walsh_shadow,
    input  wire [`HX_WALSH_INDEX_W*NUM_ANT-1:0] walsh_index_shadow,
    // event
    output wire                                 ext_discarded
);

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam DATA_W = `HX_AXIS_W;
  localparam LANES = 16;
  localparam LANE_W = 32;
  localparam BEAT_W = 6;
  localparam ANT_W = `HX_ANT_W;
  localparam GROUP_W = `HX_GROUP_COUNT_W;
  localparam [LANE_W-1:0] GOLDEN = 32'h9E37_79B9;
  localparam integer BEATS4 = `HX_PAYLOAD4_BEATS - 1;
  localparam integer BEATS8 = `HX_PAYLOAD8_BEATS - 1;
  localparam [BEAT_W-1:0] LAST_BEAT4 = BEATS4[BEAT_W-1:0];
  localparam [BEAT_W-1:0] LAST_BEAT8 = BEATS8[BEAT_W-1:0];
  localparam [`HX_IN_LENGTH_W-1:0] LENGTH4 = `HX_PAYLOAD4_BYTES;
  localparam [`HX_IN_LENGTH_W-1:0] LENGTH8 = `HX_PAYLOAD8_BYTES;
  localparam INDEX_W = `HX_WALSH_INDEX_W;
  localparam INDICES_W = INDEX_W * NUM_ANT;
  localparam STEP_W = `HX_WALSH_STEP_W;
  localparam PHASE_W = `HX_WALSH_PHASE_W;
  localparam TIMES = `HX_TIMES4_PER_BEAT;
  localparam [PHASE_W-1:0] TIMES4 = `HX_TIMES4_PER_BEAT;
  localparam [PHASE_W-1:0] TIMES8 = `HX_TIMES8_PER_BEAT;

  // --------------------------------------------------------------------------
  // Source select
  // --------------------------------------------------------------------------
  // The select follows ENABLE only between pattern packets, so a late write
  // of TPG_CTRL cannot cut a packet that a stop let run on.
  reg  select_reg;
  reg  in_packet_reg;
  reg  out_valid_reg;
  reg  ext_discarded_reg;

  wire source_on = select_reg && running;

  always @(posedge clk) begin
    if (rst) begin
      select_reg        <= 1'b0;
      ext_discarded_reg <= 1'b0;
    end else begin
      if (!in_packet_reg && !out_valid_reg) select_reg <= tpg_enable;
      ext_discarded_reg <= select_reg && s_axis_tvalid && s_axis_tlast;
    end
  end

  assign ext_discarded = ext_discarded_reg;

  // --------------------------------------------------------------------------
  // Antenna order
  // --------------------------------------------------------------------------
  reg     [  ANT_W-1:0] ant_reg;
  reg     [  ANT_W-1:0] first_ant_reg;
  reg     [  ANT_W-1:0] next_ant_reg;
  reg                   next_ant_valid_reg;
  reg     [GROUP_W-1:0] last_group_reg;
  reg                   sends_reg;
  reg     [       31:0] period_load_reg;
  reg     [  ANT_W-1:0] first_ant;
  reg     [  ANT_W-1:0] next_ant;
  reg                   next_ant_valid;

  integer               i;

  always @(*) begin
    first_ant = {ANT_W{1'b0}};
    next_ant = {ANT_W{1'b0}};
    next_ant_valid = 1'b0;
    for (i = NUM_ANT - 1; i >= 0; i = i - 1) begin
      if (tpg_ant[i]) first_ant = i[ANT_W-1:0];
      if (tpg_ant[i] && (i > ant_reg)) begin
        next_ant = i[ANT_W-1:0];
        next_ant_valid = 1'b1;
      end
    end
  end

  // ant_reg holds for a whole packet, so the search has a cycle of its own.
  always @(posedge clk) begin
    if (rst) begin
      first_ant_reg      <= {ANT_W{1'b0}};
      next_ant_reg       <= {ANT_W{1'b0}};
      next_ant_valid_reg <= 1'b0;
      last_group_reg     <= {GROUP_W{1'b0}};
      sends_reg          <= 1'b0;
      period_load_reg    <= 32'd0;
    end else begin
      first_ant_reg      <= first_ant;
      next_ant_reg       <= next_ant;
      next_ant_valid_reg <= next_ant_valid;
      last_group_reg     <= tpg_groups - 1'b1;
      sends_reg          <= (tpg_groups != 0) && (|tpg_ant);
      period_load_reg    <= (tpg_period == 32'd0) ? 32'd0 : tpg_period - 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Frame and packet sequence
  // --------------------------------------------------------------------------
  reg  [        1:0] run_delay_reg;
  reg                frame_active_reg;
  reg  [ BEAT_W-1:0] beat_reg;
  reg  [ BEAT_W-1:0] last_beat_reg;
  reg  [`HX_T_W-1:0] t_reg;
  reg  [GROUP_W-1:0] group_reg;
  reg  [       31:0] wait_reg;
  reg                out_header_reg;

  // A header decided in the cycle of a STOP would reach ingest after it, so it
  // is withdrawn at the output and the packet is dropped before its payload.
  wire               abort = out_valid_reg && out_header_reg && !running;
  wire               launch = source_on && (&run_delay_reg) && sends_reg && (wait_reg == 32'd0);
  wire               send_header = !in_packet_reg && source_on && (frame_active_reg || launch);
  wire               send_beat = in_packet_reg && !abort;
  wire               packet_end = send_beat && (beat_reg == last_beat_reg);
  wire               group_end = !next_ant_valid_reg;
  wire               frame_end = group_end && (group_reg == last_group_reg);

  always @(posedge clk) begin
    if (rst) begin
      run_delay_reg    <= 2'b00;
      frame_active_reg <= 1'b0;
      in_packet_reg    <= 1'b0;
      beat_reg         <= {BEAT_W{1'b0}};
      last_beat_reg    <= LAST_BEAT4;
      t_reg            <= {`HX_T_W{1'b0}};
      group_reg        <= {GROUP_W{1'b0}};
      ant_reg          <= {ANT_W{1'b0}};
      wait_reg         <= 32'd0;
    end else begin
      run_delay_reg <= {run_delay_reg[0], source_on};

      // Payload beats
      if (send_beat) beat_reg <= beat_reg + 1'b1;
      if (packet_end || abort) in_packet_reg <= 1'b0;

      // Pacing
      if (send_header && !frame_active_reg) begin
        wait_reg <= period_load_reg;
      end else if (wait_reg != 32'd0) begin
        wait_reg <= wait_reg - 1'b1;
      end

      // Next packet of the frame
      if (send_header) begin
        in_packet_reg <= 1'b1;
        beat_reg      <= {BEAT_W{1'b0}};
        last_beat_reg <= tpg_width ? LAST_BEAT8 : LAST_BEAT4;
        if (!group_end) begin
          ant_reg          <= next_ant_reg;
          frame_active_reg <= 1'b1;
        end else if (!frame_end) begin
          ant_reg          <= first_ant_reg;
          group_reg        <= group_reg + 1'b1;
          frame_active_reg <= 1'b1;
        end else begin
          ant_reg          <= first_ant_reg;
          group_reg        <= {GROUP_W{1'b0}};
          t_reg            <= t_reg + 1'b1;
          frame_active_reg <= 1'b0;
        end
      end

      // Every start begins again at frame 0
      if (!source_on) begin
        frame_active_reg <= 1'b0;
        wait_reg         <= 32'd0;
        t_reg            <= tpg_t0;
        group_reg        <= {GROUP_W{1'b0}};
        ant_reg          <= first_ant_reg;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Header and lane seeds
  // --------------------------------------------------------------------------
  reg [DATA_W-1:0] lanes_reg;
  reg [1:0] turn_reg;
  reg wide_reg;
  wire [DATA_W-1:0] header;
  wire [LANE_W-1:0] seed_base = tpg_seed ^ t_reg ^ ({{(LANE_W - GROUP_W) {1'b0}}, group_reg} << 16) ^
      (tpg_pattern ? ({{(LANE_W - ANT_W) {1'b0}}, ant_reg} << 8) : {LANE_W{1'b0}});
  wire [DATA_W-1:0] lanes_seed;
  wire [DATA_W-1:0] lanes_step;

  assign header = {
    {(DATA_W - `HX_IN_T_LSB - `HX_IN_T_W) {1'b0}},
    t_reg,
    tpg_width ? LENGTH8 : LENGTH4,
    {(`HX_IN_GROUP_W - GROUP_W) {1'b0}},
    group_reg,
    {(`HX_IN_GROUP_LSB - `HX_IN_ANT_LSB - `HX_IN_ANT_W) {1'b0}},
    {(`HX_IN_ANT_W - ANT_W) {1'b0}},
    ant_reg,
    {(`HX_IN_WIDTH_W - 1) {1'b0}},
    tpg_width,
    `HX_IN_VERSION,
    `HX_IN_MAGIC
  };

  genvar j;
  generate
    for (j = 0; j < LANES; j = j + 1) begin : g_lane
      localparam [LANE_W-1:0] SPREAD = (j + 1) * GOLDEN;
      wire [LANE_W-1:0] x = lanes_reg[LANE_W*j+:LANE_W];
      wire [LANE_W-1:0] x13 = x ^ (x << 13);
      wire [LANE_W-1:0] x17 = x13 ^ (x13 >> 17);
      assign lanes_seed[LANE_W*j+:LANE_W] = (seed_base ^ SPREAD) | 32'd1;
      assign lanes_step[LANE_W*j+:LANE_W] = x17 ^ (x17 << 5);
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Walsh modulation
  // --------------------------------------------------------------------------
  // The values are taken in the first running cycle, so the source keeps
  // those of the START for the whole run.
  reg                 walsh_on_reg;
  reg [   STEP_W-1:0] walsh_step_reg;
  reg [  PHASE_W-1:0] walsh_offset_reg;
  reg [INDICES_W-1:0] index_run_reg;

  always @(posedge clk) begin
    if (rst) begin
      walsh_on_reg     <= 1'b0;
      walsh_step_reg   <= {STEP_W{1'b0}};
      walsh_offset_reg <= {PHASE_W{1'b0}};
      index_run_reg    <= {INDICES_W{1'b0}};
    end else if (!run_delay_reg[0]) begin
      walsh_on_reg     <= walsh_shadow[`HX_WALSH_ENABLE_LSB];
      walsh_step_reg   <= walsh_shadow[`HX_WALSH_STEP_LSB+:STEP_W];
      walsh_offset_reg <= walsh_shadow[`HX_WALSH_OFFSET_LSB+:`HX_WALSH_OFFSET_W];
      index_run_reg    <= walsh_index_shadow;
    end
  end

  // Blanking leaves the source alone
  wire               unused_blank = ^walsh_shadow[`HX_WALSH_BLANK_LSB+:`HX_WALSH_BLANK_W];

  // Index 0 is +1 at every step, so it stands for modulation off
  reg  [INDEX_W-1:0] next_index_reg;
  reg  [PHASE_W-1:0] next_base_reg;
  reg  [INDEX_W-1:0] packet_index_reg;
  reg  [ STEP_W-1:0] packet_step_reg;
  reg  [PHASE_W-1:0] packet_base_reg;
  reg  [PHASE_W-1:0] phase_reg;
  reg  [  TIMES-1:0] signs_reg;
  wire [INDEX_W-1:0] sign_index = in_packet_reg ? packet_index_reg : next_index_reg;
  wire [ STEP_W-1:0] sign_step = in_packet_reg ? packet_step_reg : walsh_step_reg;
  wire [PHASE_W-1:0] sign_phase = in_packet_reg ? phase_reg : next_base_reg;
  wire [PHASE_W-1:0] beat_times = wide_reg ? TIMES8 : TIMES4;
  wire               channel_wrap = wide_reg ? (beat_reg[3:0] == 4'hE) : (beat_reg[2:0] == 3'h6);
  wire [  TIMES-1:0] signs_next;

  // The next packet's antenna and t hold from the header before, so its
  // index and phase base have a cycle of their own.
  always @(posedge clk) begin
    next_index_reg <= walsh_on_reg ? index_run_reg[INDEX_W*ant_reg+:INDEX_W] : {INDEX_W{1'b0}};
    next_base_reg  <= {t_reg[`HX_TIME_W-1:0], {`HX_TIME_W{1'b0}}} + walsh_offset_reg;
  end

  // Phase of the beat after the one sent
  always @(posedge clk) begin
    if (send_header) begin
      packet_index_reg <= next_index_reg;
      packet_step_reg  <= walsh_step_reg;
      packet_base_reg  <= next_base_reg;
      phase_reg        <= next_base_reg + (tpg_width ? TIMES8 : TIMES4);
    end else if (send_beat) begin
      phase_reg <= channel_wrap ? packet_base_reg : phase_reg + beat_times;
    end
    signs_reg <= signs_next;
  end

  genvar m;
  generate
    for (m = 0; m < TIMES; m = m + 1) begin : g_sign
      wire [PHASE_W-1:0] phase = sign_phase + m;
      wire [PHASE_W-1:0] step = phase >> sign_step;
      assign signs_next[m] = ^({{(PHASE_W - INDEX_W) {1'b0}}, sign_index} & step);
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Samples
  // --------------------------------------------------------------------------
  wire [DATA_W-1:0] samples4;
  wire [DATA_W-1:0] samples8;

  // Negative limit moved up by one, then the quarter turn of (re, im)
  function [7:0] rotate4;
    input [3:0] re_in;
    input [3:0] im_in;
    input [1:0] turn;
    reg [3:0] re;
    reg [3:0] im;
    begin
      re = (re_in == 4'h8) ? 4'h9 : re_in;
      im = (im_in == 4'h8) ? 4'h9 : im_in;
      case (turn)
        2'd0: rotate4 = {re, im};
        2'd1: rotate4 = {-im, re};
        2'd2: rotate4 = {-re, -im};
        default: rotate4 = {im, -re};
      endcase
    end
  endfunction

  function [15:0] rotate8;
    input [7:0] re_in;
    input [7:0] im_in;
    input [1:0] turn;
    reg [7:0] re;
    reg [7:0] im;
    begin
      re = (re_in == 8'h80) ? 8'h81 : re_in;
      im = (im_in == 8'h80) ? 8'h81 : im_in;
      case (turn)
        2'd0: rotate8 = {re, im};
        2'd1: rotate8 = {-im, re};
        2'd2: rotate8 = {-re, -im};
        default: rotate8 = {im, -re};
      endcase
    end
  endfunction

  // A negative Walsh sign adds a half turn, which negates both parts after
  // the clamp and the quarter turn.
  genvar k;
  generate
    for (k = 0; k < `HX_BEAT_BYTES; k = k + 1) begin : g_sample4
      wire [1:0] turn = {turn_reg[1] ^ signs_reg[k/2], turn_reg[0]};
      assign samples4[8*k+:8] = rotate4(lanes_reg[8*k+4+:4], lanes_reg[8*k+:4], turn);
    end
    for (k = 0; k < `HX_BEAT_BYTES / 2; k = k + 1) begin : g_sample8
      wire [ 1:0] turn = {turn_reg[1] ^ signs_reg[k/2], turn_reg[0]};
      wire [15:0] turned = rotate8(lanes_reg[16*k+:8], lanes_reg[16*k+8+:8], turn);
      assign samples8[16*k+:16] = {turned[7:0], turned[15:8]};
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Output stage
  // --------------------------------------------------------------------------
  reg [DATA_W-1:0] out_data_reg;
  reg              out_last_reg;

  always @(posedge clk) begin
    if (rst) begin
      out_valid_reg  <= 1'b0;
      out_header_reg <= 1'b0;
      out_last_reg   <= 1'b0;
      turn_reg       <= 2'd0;
      wide_reg       <= 1'b0;
    end else begin
      out_valid_reg  <= send_header || send_beat;
      out_header_reg <= send_header;
      out_last_reg   <= packet_end;
      if (send_header) begin
        turn_reg <= tpg_pattern ? 2'd0 : ant_reg[1:0];
        wide_reg <= tpg_width;
      end
    end
  end

  always @(posedge clk) begin
    if (send_header) begin
      out_data_reg <= header;
      lanes_reg    <= lanes_seed;
    end else if (send_beat) begin
      out_data_reg <= wide_reg ? samples8 : samples4;
      lanes_reg    <= lanes_step;
    end
  end

  // --------------------------------------------------------------------------
  // Port select
  // --------------------------------------------------------------------------
  wire pattern_valid = out_valid_reg && !abort;

  assign m_axis_tdata  = select_reg ? out_data_reg : s_axis_tdata;
  assign m_axis_tkeep  = select_reg ? {`HX_AXIS_KEEP_W{1'b1}} : s_axis_tkeep;
  assign m_axis_tlast  = select_reg ? out_last_reg : s_axis_tlast;
  assign m_axis_tvalid = !rst && (select_reg ? pattern_valid : s_axis_tvalid);
  assign s_axis_tready = !rst && (select_reg || m_axis_tready);

endmodule
