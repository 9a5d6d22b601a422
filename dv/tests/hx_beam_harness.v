// ============================================================================
// hx_beam_harness.v : hx_beam with a behavioral frame buffer port
// ============================================================================
`include "hx_defs.vh"

module hx_beam_harness #(
    parameter NUM_ANT = `HX_BUILD_NUM_ANT,
    parameter BEAMS   = `HX_NUM_BEAMS
) (
    input  wire                                       clk,
    input  wire                                       rst,
    // Frame hand-off
    input  wire                                       beam_frm_valid,
    input  wire [                     `HX_SLOT_W-1:0] beam_frm_slot,
    input  wire [                     `HX_SLOT_W-1:0] beam_frm_slot2,
    input  wire [                        `HX_T_W-1:0] beam_frm_t,
    input  wire [                    `HX_GROUP_W-1:0] beam_frm_group,
    input  wire [                        NUM_ANT-1:0] beam_frm_mask,
    input  wire                                       beam_frm_width,
    input  wire [                    `HX_WALSH_W-1:0] beam_frm_walsh,
    input  wire [                     `HX_BEAM_W-1:0] beam_frm_beam,
    // Frame store loading
    input  wire                                       load_valid,
    input  wire [                     `HX_SLOT_W-1:0] load_slot,
    input  wire [                      `HX_ANT_W-1:0] load_ant,
    input  wire [                       `HX_CH_W-1:0] load_ch,
    input  wire [                    `HX_CHUNK_W-1:0] load_chunk,
    input  wire [               `HX_FTBUF_WORD_W-1:0] load_data,
    input  wire                                       load_index_valid,
    input  wire [                     `HX_SLOT_W-1:0] load_index_slot,
    input  wire [      `HX_WALSH_INDEX_W*NUM_ANT-1:0] load_index_data,
    // Compute read pattern: reads in runs of one chunk parity, each cycle a
    // read with probability busy / 256, on the beam's slot with probability
    // same / 256
    input  wire [                               31:0] compute_seed,
    input  wire                                       compute_seed_load,
    input  wire [                                8:0] compute_busy,
    input  wire [                                8:0] compute_same,
    input  wire [                                5:0] compute_run,
    // Weight window
    input  wire                                       win_valid,
    input  wire                                       win_write,
    input  wire                                       win_bank,
    input  wire [                 `HX_BEAM_IDX_W-1:0] win_beam,
    input  wire [                      `HX_ANT_W-1:0] win_ant,
    input  wire                                       win_word,
    input  wire [                `HX_AXIL_DATA_W-1:0] win_wdata,
    output wire                                       win_done,
    output wire [                `HX_AXIL_DATA_W-1:0] win_rdata,
    // Beam stream and events
    output wire [                     `HX_AXIS_W-1:0] m_axis_beam_tdata,
    output wire [                `HX_AXIS_KEEP_W-1:0] m_axis_beam_tkeep,
    output wire                                       m_axis_beam_tlast,
    output wire                                       m_axis_beam_tvalid,
    input  wire                                       m_axis_beam_tready,
    output wire                                       beam_packet,
    output wire                                       beam_dropped,
    output wire [           `HX_BEAM_SAT_COUNT_W-1:0] beam_sat_count,
    // Release and observation
    output wire                                       beam_done_valid,
    output wire [                     `HX_SLOT_W-1:0] beam_done_slot,
    output wire                                       beam_done_pair,
    output wire [                     `HX_SLOT_W-1:0] beam_done_slot2,
    output wire                                       tap_pkt_request,
    output wire                                       tap_pkt_grant,
    output wire                                       tap_pkt_drop,
    output wire                                       tap_beat_valid,
    output wire [                 `HX_BEAM_IDX_W-1:0] tap_beat_beam,
    output wire                                       tap_beat_last,
    output wire [2*`HX_BEAM_LANES*`HX_BEAM_ACC_W-1:0] tap_beat_sums,
    output reg  [                               31:0] grant_count,
    output reg  [                               31:0] conflict_count
);

  localparam WORD_W = `HX_FTBUF_WORD_W;
  localparam INDEX_W = `HX_WALSH_INDEX_W * NUM_ANT;
  localparam WORDS = (1 << `HX_SLOT_W) * `HX_MAX_ANT * `HX_CH_PER_FRAME * `HX_CHUNKS_PER_CH;
  localparam LATENCY = `HX_FTBUF_RD_LATENCY;

  wire [            1:0] beam_rd_req;
  wire [ `HX_SLOT_W-1:0] beam_rd_slot;
  wire [   `HX_CH_W-1:0] beam_rd_ch;
  wire [`HX_CHUNK_W-2:0] beam_rd_pair;
  wire [  `HX_ANT_W-1:0] beam_rd_ant0;
  wire [  `HX_ANT_W-1:0] beam_rd_ant1;
  wire                   beam_rd_prefer;
  wire [            1:0] beam_rd_grant;
  wire                   beam_index_rd_valid;
  wire [ `HX_SLOT_W-1:0] beam_index_rd_slot;

  // --------------------------------------------------------------------------
  // Frame store
  // --------------------------------------------------------------------------
  // Word address {slot, antenna, channel, chunk}
  reg  [     WORD_W-1:0] store               [        0:WORDS-1];
  reg  [    INDEX_W-1:0] index_store         [0:`HX_NUM_SLOTS-1];

  always @(posedge clk) begin
    if (load_valid) begin
      store[{load_slot, load_ant, load_ch, load_chunk}] <= load_data;
    end
    if (load_index_valid) begin
      index_store[load_index_slot] <= load_index_data;
    end
  end

  // --------------------------------------------------------------------------
  // Compute reads
  // --------------------------------------------------------------------------
  reg [31:0] random_reg;
  reg [5:0] run_position_reg;
  reg compute_parity_reg;
  reg compute_valid_reg;
  reg [`HX_SLOT_W-1:0] compute_slot_reg;
  reg compute_half_reg;

  wire [31:0] shift1 = random_reg ^ (random_reg << 13);
  wire [31:0] shift2 = shift1 ^ (shift1 >> 17);
  wire [31:0] random_next = shift2 ^ (shift2 << 5);
  wire run_end = (run_position_reg + 1'b1 >= compute_run);
  wire [       `HX_SLOT_W-1:0] other_slot = (beam_rd_slot == `HX_NUM_SLOTS - 1) ? 3'd0 : beam_rd_slot + 1'b1;

  always @(posedge clk) begin
    if (compute_seed_load) begin
      random_reg         <= compute_seed | 32'h1;
      run_position_reg   <= 6'd0;
      compute_parity_reg <= 1'b0;
      compute_valid_reg  <= 1'b0;
    end else begin
      random_reg         <= random_next;
      run_position_reg   <= run_end ? 6'd0 : run_position_reg + 1'b1;
      compute_parity_reg <= compute_parity_reg ^ run_end;
      compute_valid_reg  <= {1'b0, random_next[7:0]} < compute_busy;
      compute_slot_reg   <= ({1'b0, random_next[15:8]} < compute_same) ? beam_rd_slot : other_slot;
      compute_half_reg   <= (run_position_reg >= {1'b0, compute_run[5:1]});
    end
  end

  // Grant rule of the read port: a request is free unless the compute read
  // of the cycle reaches its macro, and the preferred free request wins.
  wire [1:0] blocked;
  wire [`HX_ANT_W-1:0] request_ant[0:1];

  assign request_ant[0] = beam_rd_ant0;
  assign request_ant[1] = beam_rd_ant1;

  genvar c;
  generate
    for (c = 0; c < 2; c = c + 1) begin : gen_chunk
      wire half_match = (NUM_ANT < `HX_MAX_ANT) | (compute_half_reg == request_ant[c][`HX_ANT_W-1]);

      assign blocked[c] = compute_valid_reg & (compute_slot_reg == beam_rd_slot) &
          (compute_parity_reg == c) & half_match;
    end
  endgenerate

  wire [1:0] free = beam_rd_req & ~blocked;
  wire       pick = free[beam_rd_prefer] ? beam_rd_prefer : ~beam_rd_prefer;

  assign beam_rd_grant = free[pick] ? (pick ? 2'b10 : 2'b01) : 2'b00;

  // Read data and index entry, LATENCY cycles after the grant
  reg     [    LATENCY-1:0] data_due_reg;
  reg     [     WORD_W-1:0] data_reg                                                [0:LATENCY-1];
  reg     [    LATENCY-1:0] index_due_reg;
  reg     [    INDEX_W-1:0] index_reg                                               [0:LATENCY-1];
  wire                      granted_odd = beam_rd_grant[1];
  wire    [  `HX_ANT_W-1:0] granted_ant = granted_odd ? beam_rd_ant1 : beam_rd_ant0;
  wire    [`HX_CHUNK_W-1:0] granted_chunk = {beam_rd_pair, granted_odd};

  integer                   stage;
  always @(posedge clk) begin
    if (rst) begin
      data_due_reg  <= {LATENCY{1'b0}};
      index_due_reg <= {LATENCY{1'b0}};
    end else begin
      data_due_reg  <= {data_due_reg[LATENCY-2:0], |beam_rd_grant};
      index_due_reg <= {index_due_reg[LATENCY-2:0], beam_index_rd_valid};
    end
    data_reg[0]  <= store[{beam_rd_slot, granted_ant, beam_rd_ch, granted_chunk}];
    index_reg[0] <= index_store[beam_index_rd_slot];
    for (stage = 1; stage < LATENCY; stage = stage + 1) begin
      data_reg[stage]  <= data_reg[stage-1];
      index_reg[stage] <= index_reg[stage-1];
    end
  end

  // Counts of granted beam reads and of cycles in which a compute read held
  // back a request
  always @(posedge clk) begin
    if (rst) begin
      grant_count    <= 32'd0;
      conflict_count <= 32'd0;
    end else begin
      grant_count    <= grant_count + {31'd0, |beam_rd_grant};
      conflict_count <= conflict_count + {31'd0, |(beam_rd_req & blocked)};
    end
  end

  // --------------------------------------------------------------------------
  // Unit under test
  // --------------------------------------------------------------------------
  hx_beam #(
      .NUM_ANT(NUM_ANT),
      .BEAMS  (BEAMS)
  ) u_beam (
      .clk                (clk),
      .rst                (rst),
      .beam_frm_valid     (beam_frm_valid),
      .beam_frm_slot      (beam_frm_slot),
      .beam_frm_slot2     (beam_frm_slot2),
      .beam_frm_t         (beam_frm_t),
      .beam_frm_group     (beam_frm_group),
      .beam_frm_mask      (beam_frm_mask),
      .beam_frm_width     (beam_frm_width),
      .beam_frm_walsh     (beam_frm_walsh),
      .beam_frm_beam      (beam_frm_beam),
      .beam_rd_req        (beam_rd_req),
      .beam_rd_slot       (beam_rd_slot),
      .beam_rd_ch         (beam_rd_ch),
      .beam_rd_pair       (beam_rd_pair),
      .beam_rd_ant0       (beam_rd_ant0),
      .beam_rd_ant1       (beam_rd_ant1),
      .beam_rd_prefer     (beam_rd_prefer),
      .beam_rd_grant      (beam_rd_grant),
      .beam_rd_data       (data_reg[LATENCY-1]),
      .beam_rd_data_valid (data_due_reg[LATENCY-1]),
      .beam_index_rd_valid(beam_index_rd_valid),
      .beam_index_rd_slot (beam_index_rd_slot),
      .beam_index_rd_data (index_reg[LATENCY-1]),
      .beam_done_valid    (beam_done_valid),
      .beam_done_slot     (beam_done_slot),
      .beam_done_pair     (beam_done_pair),
      .beam_done_slot2    (beam_done_slot2),
      .win_valid          (win_valid),
      .win_write          (win_write),
      .win_bank           (win_bank),
      .win_beam           (win_beam),
      .win_ant            (win_ant),
      .win_word           (win_word),
      .win_wdata          (win_wdata),
      .win_done           (win_done),
      .win_rdata          (win_rdata),
      .m_axis_beam_tdata  (m_axis_beam_tdata),
      .m_axis_beam_tkeep  (m_axis_beam_tkeep),
      .m_axis_beam_tlast  (m_axis_beam_tlast),
      .m_axis_beam_tvalid (m_axis_beam_tvalid),
      .m_axis_beam_tready (m_axis_beam_tready),
      .beam_packet        (beam_packet),
      .beam_dropped       (beam_dropped),
      .beam_sat_count     (beam_sat_count)
  );

  // The packet interface inside hx_beam, for the exact sums
  assign tap_pkt_request = u_beam.request_reg;
  assign tap_pkt_grant   = u_beam.pkt_grant;
  assign tap_pkt_drop    = u_beam.pkt_drop;
  assign tap_beat_valid  = u_beam.beat_valid;
  assign tap_beat_beam   = u_beam.beat_beam;
  assign tap_beat_last   = u_beam.beat_last;
  assign tap_beat_sums   = u_beam.beat_sums;

endmodule
