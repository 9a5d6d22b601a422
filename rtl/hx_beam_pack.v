// ============================================================================
// hx_beam_pack.v : beam packet reservation, FIFO and m_axis_beam
// ============================================================================
`include "hx_defs.vh"

module hx_beam_pack #(
    parameter NUM_ANT = `HX_BUILD_NUM_ANT,
    parameter BEAMS   = `HX_NUM_BEAMS
) (
    input  wire                                       clk,
    input  wire                                       rst,
    input  wire                                       pkt_request,
    input  wire [                        `HX_T_W-1:0] pkt_t,
    input  wire [                    `HX_GROUP_W-1:0] pkt_group,
    input  wire                                       pkt_width,
    // The Walsh offset is not carried by the packet
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                    `HX_WALSH_W-1:0] pkt_walsh,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                     `HX_BEAM_W-1:0] pkt_beam,
    input  wire [                        NUM_ANT-1:0] pkt_mask,
    output wire                                       pkt_grant,
    output wire                                       pkt_drop,
    input  wire                                       beat_valid,
    input  wire [                 `HX_BEAM_IDX_W-1:0] beat_beam,
    input  wire                                       beat_last,
    input  wire [2*`HX_BEAM_LANES*`HX_BEAM_ACC_W-1:0] beat_sums,
    output wire [                     `HX_AXIS_W-1:0] m_axis_beam_tdata,
    output wire [                `HX_AXIS_KEEP_W-1:0] m_axis_beam_tkeep,
    output wire                                       m_axis_beam_tlast,
    output wire                                       m_axis_beam_tvalid,
    input  wire                                       m_axis_beam_tready,
    output wire                                       beam_packet,
    output wire                                       beam_dropped,
    output wire [           `HX_BEAM_SAT_COUNT_W-1:0] beam_sat_count
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam DATA_W = `HX_AXIS_W;
  localparam FIFO_BEATS = `HX_BEAM_FIFO_BEATS;
  localparam FIFO_W = `HX_BEAM_FIFO_W;
  localparam COUNT_W = FIFO_W + 1;
  localparam SEQ_W = `HX_BEAM_SEQ_W;
  localparam SHIFTS_W = `HX_NUM_BEAMS * `HX_BEAM_SHIFT_W;
  localparam SAT_W = `HX_BT_SAT_W;
  // A beam's trailer count stays below 2^13 (64 beats of 64 components)
  localparam TALLY_W = 13;
  localparam LANDING_DEPTH = 4;
  localparam LANDING_COUNT_W = $clog2(LANDING_DEPTH) + 1;

  localparam [FIFO_W-1:0] LAST_ADDR = FIFO_BEATS - 1;
  localparam [COUNT_W-1:0] FIFO_SPACE = FIFO_BEATS;
  localparam [`HX_NUM_BEAMS-1:0] BEAMS_PRESENT = (1 << BEAMS) - 1;
  localparam [31:0] NUM_ANT_VALUE = NUM_ANT;
  localparam [`HX_BH_NUM_ANT_W-1:0] ANTENNAS = NUM_ANT_VALUE[`HX_BH_NUM_ANT_W-1:0];

  // --------------------------------------------------------------------------
  // Request and answer
  // --------------------------------------------------------------------------
  reg                             request_reg;
  reg  [             `HX_T_W-1:0] request_t_reg;
  reg  [         `HX_GROUP_W-1:0] request_group_reg;
  reg                             request_width_reg;
  reg  [`HX_WALSH_OFFSET_LSB-1:0] request_walsh_reg;
  reg                             request_bank_reg;
  reg  [            SHIFTS_W-1:0] request_shifts_reg;
  reg  [             NUM_ANT-1:0] request_mask_reg;
  reg                             grant_reg;
  reg                             drop_reg;
  reg  [               SEQ_W-1:0] sequence_reg;
  reg  [             COUNT_W-1:0] committed_reg;
  reg                             pop_reg;

  reg  [       `HX_NUM_BEAMS-1:0] request_enables_reg;
  reg  [             COUNT_W-1:0] request_beats_reg;
  reg                             request_empty_reg;
  wire [       `HX_NUM_BEAMS-1:0] pkt_enables;
  wire [                     2:0] pkt_beams;
  wire [               COUNT_W:0] request_total;
  wire                            decide;
  wire                            fits;
  wire                            grant_now;

  reg                             header_pending_reg;
  wire                            header_write;

  // Packet length, formed as the request is taken
  assign pkt_enables = pkt_beam[`HX_BEAM_ENABLE_LSB+:`HX_NUM_BEAMS] & BEAMS_PRESENT;
  assign pkt_beams = {2'b00, pkt_enables[0]} + {2'b00, pkt_enables[1]} +
      {2'b00, pkt_enables[2]} + {2'b00, pkt_enables[3]};

  assign request_total = {1'b0, committed_reg} + {1'b0, request_beats_reg};

  // A request waits while the previous header is unwritten, because the
  // header registers hold one packet. They can be reloaded in the cycle that
  // writes the old header.
  assign decide = request_reg && (!header_pending_reg || header_write);
  assign fits = (request_total <= {1'b0, FIFO_SPACE});
  assign grant_now = decide && fits;

  always @(posedge clk) begin
    if (rst) begin
      request_reg   <= 1'b0;
      grant_reg     <= 1'b0;
      drop_reg      <= 1'b0;
      sequence_reg  <= {SEQ_W{1'b0}};
      committed_reg <= {COUNT_W{1'b0}};
      pop_reg       <= 1'b0;
    end else begin
      if (pkt_request) begin
        request_reg <= 1'b1;
      end else if (decide) begin
        request_reg <= 1'b0;
      end
      grant_reg <= grant_now;
      drop_reg  <= decide && !fits;
      if (decide) begin
        sequence_reg <= sequence_reg + 1'b1;
      end
      pop_reg <= m_axis_beam_tvalid && m_axis_beam_tready;
      committed_reg <= committed_reg + (grant_now ? request_beats_reg : {COUNT_W{1'b0}}) -
          {{(COUNT_W - 1) {1'b0}}, pop_reg};
    end
  end

  always @(posedge clk) begin
    if (pkt_request) begin
      request_t_reg <= pkt_t;
      request_group_reg <= pkt_group;
      request_width_reg <= pkt_width;
      request_walsh_reg <= pkt_walsh[`HX_WALSH_OFFSET_LSB-1:0];
      request_bank_reg <= pkt_beam[`HX_BEAM_BANK_LSB];
      request_shifts_reg <= pkt_beam[`HX_BEAM_SHIFT_LSB+:SHIFTS_W];
      request_mask_reg <= pkt_mask;
      request_enables_reg <= pkt_enables;
      request_beats_reg <= {{(COUNT_W - 9) {1'b0}}, pkt_beams, 6'd0} +
          {{(COUNT_W - 2) {1'b0}}, 2'd2};
      request_empty_reg <= (pkt_beams == 3'd0);
    end
  end

  // --------------------------------------------------------------------------
  // Header of the granted packet
  // --------------------------------------------------------------------------
  reg  [       DATA_W-1:0] header_reg;
  reg  [     SHIFTS_W-1:0] shifts_reg;
  reg                      header_empty_reg;
  reg  [       DATA_W-1:0] header;
  wire [`HX_BH_MASK_W-1:0] header_mask;

  assign header_mask = {{(`HX_BH_MASK_W - NUM_ANT) {1'b0}}, request_mask_reg};

  always @(*) begin
    header = {DATA_W{1'b0}};
    header[`HX_BH_MAGIC_LSB+:32] = `HX_BEAM_MAGIC;
    header[`HX_BH_VERSION_LSB+:8] = `HX_BEAM_VERSION;
    header[`HX_BH_TYPE_LSB+:8] = `HX_BEAM_TYPE;
    header[`HX_BH_WIDTH_LSB] = request_width_reg;
    header[`HX_BH_WALSH_LSB] = request_walsh_reg[`HX_WALSH_ENABLE_LSB];
    header[`HX_BH_BANK_LSB] = request_bank_reg;
    header[`HX_BH_STEP_LSB+:`HX_BH_STEP_W] = request_walsh_reg[`HX_WALSH_STEP_LSB+:`HX_BH_STEP_W];
    header[`HX_BH_BLANK_LSB+:`HX_BH_BLANK_W] = request_walsh_reg[`HX_WALSH_BLANK_LSB+:`HX_BH_BLANK_W];
    header[`HX_BH_GROUP_LSB+:`HX_BH_GROUP_W] = {
      {(`HX_BH_GROUP_W - `HX_GROUP_W) {1'b0}}, request_group_reg
    };
    header[`HX_BH_ENABLE_LSB+:`HX_BH_ENABLE_W] = request_enables_reg;
    header[`HX_BH_T_LSB+:`HX_BH_T_W] = request_t_reg;
    header[`HX_BH_SHIFTS_LSB+:`HX_BH_SHIFTS_W] = request_shifts_reg;
    header[`HX_BH_BEATS_LSB+:`HX_BH_BEATS_W] = {
      {(`HX_BH_BEATS_W - COUNT_W) {1'b0}}, request_beats_reg
    };
    header[`HX_BH_SEQ_LSB+:`HX_BH_SEQ_W] = sequence_reg;
    header[`HX_BH_MASK_LSB+:`HX_BH_MASK_W] = header_mask;
    header[`HX_BH_NUM_ANT_LSB+:`HX_BH_NUM_ANT_W] = ANTENNAS;
  end

  always @(posedge clk) begin
    if (grant_now) begin
      header_reg       <= header;
      shifts_reg       <= request_shifts_reg;
      header_empty_reg <= request_empty_reg;
    end
  end

  // --------------------------------------------------------------------------
  // Requantization
  // --------------------------------------------------------------------------
  wire                            data_valid;
  wire                            data_last;
  wire [      `HX_BEAM_IDX_W-1:0] data_beam;
  wire [              DATA_W-1:0] data_beat;
  wire [`HX_BEAM_SAT_COUNT_W-1:0] data_sat_count;

  hx_beam_pack_requant u_requant (
      .clk          (clk),
      .rst          (rst),
      .beat_valid   (beat_valid),
      .beat_beam    (beat_beam),
      .beat_last    (beat_last),
      .beat_sums    (beat_sums),
      .shifts       (shifts_reg),
      .out_valid    (data_valid),
      .out_last     (data_last),
      .out_beam     (data_beam),
      .out_data     (data_beat),
      .out_sat_count(data_sat_count)
  );

  // --------------------------------------------------------------------------
  // FIFO write order
  // --------------------------------------------------------------------------
  // Beats are written in packet order: header, data, trailer. A header waits
  // until the previous packet's trailer is written. Data beats are never
  // held, and the trailer follows the last one in the next cycle.
  reg                writing_reg;
  reg                trailer_pending_reg;
  reg  [  SEQ_W-1:0] writing_sequence_reg;
  reg  [TALLY_W-1:0] tally_reg            [0:`HX_NUM_BEAMS-1];
  reg  [ FIFO_W-1:0] write_addr_reg;
  reg  [COUNT_W-1:0] stored_reg;

  wire               trailer_write;
  wire               fifo_write;
  reg  [ DATA_W-1:0] write_data;
  reg  [ DATA_W-1:0] trailer;

  assign header_write  = header_pending_reg && !writing_reg;
  assign trailer_write = trailer_pending_reg;
  assign fifo_write    = header_write || data_valid || trailer_write;

  integer beam;
  always @(*) begin
    trailer = {DATA_W{1'b0}};
    for (beam = 0; beam < `HX_NUM_BEAMS; beam = beam + 1) begin
      trailer[beam*SAT_W+:SAT_W] = {{(SAT_W - TALLY_W) {1'b0}}, tally_reg[beam]};
    end
    trailer[`HX_BT_SEQ_LSB+:SEQ_W] = writing_sequence_reg;
  end

  always @(*) begin
    if (data_valid) begin
      write_data = data_beat;
    end else if (trailer_write) begin
      write_data = trailer;
    end else begin
      write_data = header_reg;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      header_pending_reg  <= 1'b0;
      writing_reg         <= 1'b0;
      trailer_pending_reg <= 1'b0;
    end else begin
      if (grant_now) begin
        header_pending_reg <= 1'b1;
      end else if (header_write) begin
        header_pending_reg <= 1'b0;
      end
      if (header_write) begin
        writing_reg <= 1'b1;
      end else if (trailer_write) begin
        writing_reg <= 1'b0;
      end
      trailer_pending_reg <= (header_write && header_empty_reg) || (data_valid && data_last);
    end
  end

  always @(posedge clk) begin
    if (header_write) begin
      writing_sequence_reg <= header_reg[`HX_BH_SEQ_LSB+:SEQ_W];
    end
  end

  genvar tally_beam;
  generate
    for (tally_beam = 0; tally_beam < `HX_NUM_BEAMS; tally_beam = tally_beam + 1) begin : g_tally
      localparam [`HX_BEAM_IDX_W-1:0] BEAM = tally_beam;

      always @(posedge clk) begin
        if (header_write) begin
          tally_reg[tally_beam] <= {TALLY_W{1'b0}};
        end else if (data_valid && data_beam == BEAM) begin
          tally_reg[tally_beam] <= tally_reg[tally_beam] +
              {{(TALLY_W - `HX_BEAM_SAT_COUNT_W) {1'b0}}, data_sat_count};
        end
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // FIFO storage
  // --------------------------------------------------------------------------
  reg  [         FIFO_W-1:0] read_addr_reg;
  reg                        read_pending_reg;
  wire                       fifo_read;
  wire [         DATA_W-1:0] read_data;
  wire                       read_last;
  // Read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire                       landing_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LANDING_COUNT_W-1:0] landing_count;
  wire [LANDING_COUNT_W-1:0] landing_used;

  // A read is issued only when the landing queue has room for it and for the
  // read in flight, so every word that leaves the RAM is taken.
  assign landing_used = landing_count + {{(LANDING_COUNT_W - 1) {1'b0}}, read_pending_reg};
  assign fifo_read = (stored_reg != {COUNT_W{1'b0}}) && (landing_used < LANDING_DEPTH);

  always @(posedge clk) begin
    if (rst) begin
      write_addr_reg   <= {FIFO_W{1'b0}};
      read_addr_reg    <= {FIFO_W{1'b0}};
      stored_reg       <= {COUNT_W{1'b0}};
      read_pending_reg <= 1'b0;
    end else begin
      if (fifo_write) begin
        write_addr_reg <= (write_addr_reg == LAST_ADDR) ? {FIFO_W{1'b0}} : write_addr_reg + 1'b1;
      end
      if (fifo_read) begin
        read_addr_reg <= (read_addr_reg == LAST_ADDR) ? {FIFO_W{1'b0}} : read_addr_reg + 1'b1;
      end
      stored_reg <= stored_reg + {{(COUNT_W - 1) {1'b0}}, fifo_write} -
          {{(COUNT_W - 1) {1'b0}}, fifo_read};
      read_pending_reg <= fifo_read;
    end
  end

  hx_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(FIFO_BEATS)
  ) u_data (
      .clk  (clk),
      .we   (fifo_write),
      .waddr(write_addr_reg),
      .wdata(write_data),
      .re   (fifo_read),
      .raddr(read_addr_reg),
      .rdata(read_data)
  );

  hx_ram_1r1w #(
      .WIDTH(1),
      .DEPTH(FIFO_BEATS)
  ) u_last (
      .clk  (clk),
      .we   (fifo_write),
      .waddr(write_addr_reg),
      .wdata(trailer_write),
      .re   (fifo_read),
      .raddr(read_addr_reg),
      .rdata(read_last)
  );

  // --------------------------------------------------------------------------
  // Output
  // --------------------------------------------------------------------------
  wire            landing_valid;
  wire            landing_pop;
  wire [DATA_W:0] landing_data;
  // The landing queue's flags are not needed, because reads are issued
  // against its count
  /* verilator lint_off UNUSEDSIGNAL */
  wire            landing_full;
  wire            landing_empty;
  /* verilator lint_on UNUSEDSIGNAL */

  hx_fifo #(
      .WIDTH  (DATA_W + 1),
      .DEPTH  (LANDING_DEPTH),
      .USE_RAM(0)
  ) u_landing (
      .clk    (clk),
      .rst    (rst),
      .s_valid(read_pending_reg),
      .s_ready(landing_ready),
      .s_data ({read_last, read_data}),
      .m_valid(landing_valid),
      .m_ready(landing_pop),
      .m_data (landing_data),
      .count  (landing_count),
      .full   (landing_full),
      .empty  (landing_empty)
  );

  hx_reg_slice #(
      .WIDTH(DATA_W + 1)
  ) u_output (
      .clk    (clk),
      .rst    (rst),
      .s_valid(landing_valid),
      .s_ready(landing_pop),
      .s_data (landing_data),
      .m_valid(m_axis_beam_tvalid),
      .m_ready(m_axis_beam_tready),
      .m_data ({m_axis_beam_tlast, m_axis_beam_tdata})
  );

  // --------------------------------------------------------------------------
  // Events
  // --------------------------------------------------------------------------
  reg packet_reg;

  always @(posedge clk) begin
    if (rst) begin
      packet_reg <= 1'b0;
    end else begin
      packet_reg <= m_axis_beam_tvalid && m_axis_beam_tready && m_axis_beam_tlast;
    end
  end

  assign m_axis_beam_tkeep = {`HX_AXIS_KEEP_W{1'b1}};
  assign pkt_grant         = grant_reg;
  assign pkt_drop          = drop_reg;
  assign beam_packet       = packet_reg;
  assign beam_dropped      = drop_reg;
  assign beam_sat_count    = data_sat_count;

endmodule
