// ============================================================================
// hx_beam.v : tied-array beamformer unit
// ============================================================================
`include "hx_defs.vh"

module hx_beam #(
    parameter NUM_ANT = `HX_BUILD_NUM_ANT,
    parameter BEAMS   = `HX_NUM_BEAMS
) (
    input  wire                                 clk,
    input  wire                                 rst,
    // Frame hand-off from hx_tsched
    input  wire                                 beam_frm_valid,
    input  wire [               `HX_SLOT_W-1:0] beam_frm_slot,
    input  wire [               `HX_SLOT_W-1:0] beam_frm_slot2,
    input  wire [                  `HX_T_W-1:0] beam_frm_t,
    input  wire [              `HX_GROUP_W-1:0] beam_frm_group,
    input  wire [                  NUM_ANT-1:0] beam_frm_mask,
    input  wire                                 beam_frm_width,
    input  wire [              `HX_WALSH_W-1:0] beam_frm_walsh,
    input  wire [               `HX_BEAM_W-1:0] beam_frm_beam,
    // Beam read port of hx_ftbuf
    output wire [                          1:0] beam_rd_req,
    output wire [               `HX_SLOT_W-1:0] beam_rd_slot,
    output wire [                 `HX_CH_W-1:0] beam_rd_ch,
    output wire [              `HX_CHUNK_W-2:0] beam_rd_pair,
    output wire [                `HX_ANT_W-1:0] beam_rd_ant0,
    output wire [                `HX_ANT_W-1:0] beam_rd_ant1,
    output wire                                 beam_rd_prefer,
    input  wire [                          1:0] beam_rd_grant,
    input  wire [         `HX_FTBUF_WORD_W-1:0] beam_rd_data,
    input  wire                                 beam_rd_data_valid,
    output wire                                 beam_index_rd_valid,
    output wire [               `HX_SLOT_W-1:0] beam_index_rd_slot,
    input  wire [`HX_WALSH_INDEX_W*NUM_ANT-1:0] beam_index_rd_data,
    output wire                                 beam_done_valid,
    output wire [               `HX_SLOT_W-1:0] beam_done_slot,
    output wire                                 beam_done_pair,
    output wire [               `HX_SLOT_W-1:0] beam_done_slot2,
    // Weight window from hx_csr
    input  wire                                 win_valid,
    input  wire                                 win_write,
    input  wire                                 win_bank,
    input  wire [           `HX_BEAM_IDX_W-1:0] win_beam,
    input  wire [                `HX_ANT_W-1:0] win_ant,
    input  wire                                 win_word,
    input  wire [          `HX_AXIL_DATA_W-1:0] win_wdata,
    output wire                                 win_done,
    output wire [          `HX_AXIL_DATA_W-1:0] win_rdata,
    // Beam stream
    output wire [               `HX_AXIS_W-1:0] m_axis_beam_tdata,
    output wire [          `HX_AXIS_KEEP_W-1:0] m_axis_beam_tkeep,
    output wire                                 m_axis_beam_tlast,
    output wire                                 m_axis_beam_tvalid,
    input  wire                                 m_axis_beam_tready,
    // Events
    output wire                                 beam_packet,
    output wire                                 beam_dropped,
    output wire [     `HX_BEAM_SAT_COUNT_W-1:0] beam_sat_count
);

  localparam SLOTS = `HX_NUM_SLOTS;
  localparam QUEUE_W = $clog2(SLOTS);
  localparam COUNT_W = $clog2(SLOTS + 1);
  localparam SUMS_W = 2 * `HX_BEAM_LANES * `HX_BEAM_ACC_W;
  localparam TABLE_W = `HX_NUM_BEAMS * `HX_POLS * 2 * `HX_BEAM_WEIGHT_W;
  localparam [`HX_NUM_BEAMS-1:0] BEAM_MASK = (1 << BEAMS) - 1;

  // --------------------------------------------------------------------------
  // Frame queue
  // --------------------------------------------------------------------------
  // One entry per slot. Every queued frame owns a slot, so the queue can't
  // overflow while hx_ftbuf keeps its ownership rules.
  reg [`HX_SLOT_W-1:0] queue_slot_reg[0:SLOTS-1];
  reg [`HX_SLOT_W-1:0] queue_slot2_reg[0:SLOTS-1];
  reg [`HX_T_W-1:0] queue_t_reg[0:SLOTS-1];
  reg [`HX_GROUP_W-1:0] queue_group_reg[0:SLOTS-1];
  reg [NUM_ANT-1:0] queue_mask_reg[0:SLOTS-1];
  reg queue_width_reg[0:SLOTS-1];
  reg [`HX_WALSH_W-1:0] queue_walsh_reg[0:SLOTS-1];
  reg [`HX_BEAM_W-1:0] queue_beam_reg[0:SLOTS-1];
  reg [QUEUE_W-1:0] queue_head_reg;
  reg [QUEUE_W-1:0] queue_tail_reg;
  reg [COUNT_W-1:0] queue_count_reg;

  wire queue_empty = (queue_count_reg == {COUNT_W{1'b0}});
  wire pop;

  wire [    QUEUE_W-1:0] head_next = (queue_head_reg == SLOTS - 1) ? {QUEUE_W{1'b0}} :
                                                                       queue_head_reg + 1'b1;
  wire [    QUEUE_W-1:0] tail_next = (queue_tail_reg == SLOTS - 1) ? {QUEUE_W{1'b0}} :
                                                                       queue_tail_reg + 1'b1;

  always @(posedge clk) begin
    if (rst) begin
      queue_head_reg  <= {QUEUE_W{1'b0}};
      queue_tail_reg  <= {QUEUE_W{1'b0}};
      queue_count_reg <= {COUNT_W{1'b0}};
    end else begin
      if (beam_frm_valid) begin
        queue_tail_reg <= tail_next;
      end
      if (pop) begin
        queue_head_reg <= head_next;
      end
      if (beam_frm_valid & ~pop) begin
        queue_count_reg <= queue_count_reg + 1'b1;
      end else if (pop & ~beam_frm_valid) begin
        queue_count_reg <= queue_count_reg - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (beam_frm_valid) begin
      queue_slot_reg[queue_tail_reg]  <= beam_frm_slot;
      queue_slot2_reg[queue_tail_reg] <= beam_frm_slot2;
      queue_t_reg[queue_tail_reg]     <= beam_frm_t;
      queue_group_reg[queue_tail_reg] <= beam_frm_group;
      queue_mask_reg[queue_tail_reg]  <= beam_frm_mask;
      queue_width_reg[queue_tail_reg] <= beam_frm_width;
      queue_walsh_reg[queue_tail_reg] <= beam_frm_walsh;
      queue_beam_reg[queue_tail_reg]  <= beam_frm_beam;
    end
  end

  // --------------------------------------------------------------------------
  // Pass sequencing
  // --------------------------------------------------------------------------
  localparam [1:0] PASS_IDLE = 2'd0;
  localparam [1:0] PASS_ANSWER = 2'd1;
  localparam [1:0] PASS_RUN = 2'd2;

  reg  [            1:0] pass_state_reg;
  reg                    request_reg;
  reg                    done_reg;
  reg  [ `HX_SLOT_W-1:0] frame_slot_reg;
  reg  [ `HX_SLOT_W-1:0] frame_slot2_reg;
  reg  [    `HX_T_W-1:0] frame_t_reg;
  reg  [`HX_GROUP_W-1:0] frame_group_reg;
  reg  [    NUM_ANT-1:0] frame_mask_reg;
  reg                    frame_width_reg;
  reg  [`HX_WALSH_W-1:0] frame_walsh_reg;
  reg  [ `HX_BEAM_W-1:0] frame_beam_reg;

  wire                   pkt_grant;
  wire                   pkt_drop;
  wire                   beat_valid;
  wire                   beat_last;
  wire                   fill_busy;
  wire                   fill_idle;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire                   reads_done;
  /* verilator lint_on UNUSEDSIGNAL */

  // A new pass waits until the weight fill of a dropped pass has ended
  assign pop = (pass_state_reg == PASS_IDLE) & ~queue_empty & ~fill_busy & fill_idle;

  // A frame whose enabled beams are all missing from the build has a packet
  // without data beats, so its pass ends at the grant like a drop.
  wire no_beats = (frame_beam_reg[`HX_BEAM_ENABLE_LSB+:`HX_NUM_BEAMS] == {`HX_NUM_BEAMS{1'b0}});
  wire answered = (pass_state_reg == PASS_ANSWER) & (pkt_grant | pkt_drop);
  wire pass_run = answered & pkt_grant & ~no_beats;
  wire pass_stop = answered & ~pass_run;
  wire pass_end = (pass_state_reg == PASS_RUN) & beat_valid & beat_last;

  always @(posedge clk) begin
    if (rst) begin
      pass_state_reg <= PASS_IDLE;
      request_reg    <= 1'b0;
      done_reg       <= 1'b0;
    end else begin
      request_reg <= pop;
      done_reg    <= pass_stop | pass_end;
      case (pass_state_reg)
        PASS_IDLE: begin
          if (pop) begin
            pass_state_reg <= PASS_ANSWER;
          end
        end
        PASS_ANSWER: begin
          if (pass_stop) begin
            pass_state_reg <= PASS_IDLE;
          end else if (pass_run) begin
            pass_state_reg <= PASS_RUN;
          end
        end
        default: begin
          if (pass_end) begin
            pass_state_reg <= PASS_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (pop) begin
      frame_slot_reg <= queue_slot_reg[queue_head_reg];
      frame_slot2_reg <= queue_slot2_reg[queue_head_reg];
      frame_t_reg <= queue_t_reg[queue_head_reg];
      frame_group_reg <= queue_group_reg[queue_head_reg];
      frame_mask_reg <= queue_mask_reg[queue_head_reg];
      frame_width_reg <= queue_width_reg[queue_head_reg];
      frame_walsh_reg <= queue_walsh_reg[queue_head_reg];
      frame_beam_reg  <= queue_beam_reg[queue_head_reg] &
          ~({{(`HX_BEAM_W - `HX_NUM_BEAMS) {1'b0}}, ~BEAM_MASK} << `HX_BEAM_ENABLE_LSB);
    end
  end

  // Requests and the release are quiet from the first reset edge
  assign beam_done_valid = done_reg & ~rst;
  assign beam_done_slot  = frame_slot_reg;
  assign beam_done_pair  = frame_width_reg;
  assign beam_done_slot2 = frame_slot2_reg;

  // --------------------------------------------------------------------------
  // Reader
  // --------------------------------------------------------------------------
  wire                          fill_start;
  wire                          fill_bank;
  wire [`HX_BEAM_CHANNEL_W-1:0] fill_channel;
  wire                          fill_buffer;
  wire                          fill_done;
  wire                          table_rd_valid;
  wire                          table_rd_buffer;
  wire [         `HX_ANT_W-1:0] table_rd_ant;
  wire [           TABLE_W-1:0] table_rd_data;
  wire                          word_valid;
  wire                          word_set;
  wire                          word_first;
  wire                          word_last;
  wire                          word_final;
  wire                          word_present;
  wire [  `HX_FTBUF_WORD_W-1:0] word_data;
  wire [   `HX_CHUNK_TIMES-1:0] word_sign;
  wire [   `HX_CHUNK_TIMES-1:0] word_blank;

  hx_beam_reader #(
      .NUM_ANT(NUM_ANT)
  ) u_reader (
      .clk                (clk),
      .rst                (rst),
      .start              (pop),
      .run                (pass_run),
      .drop               (pass_stop),
      .fill_idle          (fill_idle),
      .reads_done         (reads_done),
      .frame_slot         (frame_slot_reg),
      .frame_slot2        (frame_slot2_reg),
      .frame_width        (frame_width_reg),
      .frame_t            (frame_t_reg),
      .frame_group        (frame_group_reg),
      .frame_mask         (frame_mask_reg),
      .frame_walsh        (frame_walsh_reg),
      .frame_bank         (frame_beam_reg[`HX_BEAM_BANK_LSB]),
      .beam_rd_req        (beam_rd_req),
      .beam_rd_slot       (beam_rd_slot),
      .beam_rd_ch         (beam_rd_ch),
      .beam_rd_pair       (beam_rd_pair),
      .beam_rd_ant0       (beam_rd_ant0),
      .beam_rd_ant1       (beam_rd_ant1),
      .beam_rd_prefer     (beam_rd_prefer),
      .beam_rd_grant      (beam_rd_grant),
      .beam_rd_data       (beam_rd_data),
      .beam_rd_data_valid (beam_rd_data_valid),
      .beam_index_rd_valid(beam_index_rd_valid),
      .beam_index_rd_slot (beam_index_rd_slot),
      .beam_index_rd_data (beam_index_rd_data),
      .fill_start         (fill_start),
      .fill_bank          (fill_bank),
      .fill_channel       (fill_channel),
      .fill_buffer        (fill_buffer),
      .fill_busy          (fill_busy),
      .fill_done          (fill_done),
      .table_rd_valid     (table_rd_valid),
      .table_rd_buffer    (table_rd_buffer),
      .table_rd_ant       (table_rd_ant),
      .word_valid         (word_valid),
      .word_set           (word_set),
      .word_first         (word_first),
      .word_last          (word_last),
      .word_final         (word_final),
      .word_present       (word_present),
      .word_data          (word_data),
      .word_sign          (word_sign),
      .word_blank         (word_blank)
  );

  // --------------------------------------------------------------------------
  // Weights
  // --------------------------------------------------------------------------
  hx_beam_weights #(
      .NUM_ANT(NUM_ANT),
      .BEAMS  (BEAMS)
  ) u_weights (
      .clk            (clk),
      .rst            (rst),
      .fill_start     (fill_start),
      .fill_bank      (fill_bank),
      .fill_channel   (fill_channel),
      .fill_buffer    (fill_buffer),
      .fill_busy      (fill_busy),
      .fill_done      (fill_done),
      .table_rd_valid (table_rd_valid),
      .table_rd_buffer(table_rd_buffer),
      .table_rd_ant   (table_rd_ant),
      .table_rd_data  (table_rd_data),
      .win_valid      (win_valid),
      .win_write      (win_write),
      .win_bank       (win_bank),
      .win_beam       (win_beam),
      .win_ant        (win_ant),
      .win_word       (win_word),
      .win_wdata      (win_wdata),
      .win_done       (win_done),
      .win_rdata      (win_rdata)
  );

  // --------------------------------------------------------------------------
  // Lanes, products and accumulators
  // --------------------------------------------------------------------------
  wire [`HX_BEAM_IDX_W-1:0] beat_beam;
  wire [        SUMS_W-1:0] beat_sums;

  hx_beam_mac #(
      .BEAMS(BEAMS)
  ) u_mac (
      .clk         (clk),
      .rst         (rst),
      .width       (frame_width_reg),
      .enable      (frame_beam_reg[`HX_BEAM_ENABLE_LSB+:`HX_NUM_BEAMS]),
      .word_valid  (word_valid),
      .word_set    (word_set),
      .word_first  (word_first),
      .word_last   (word_last),
      .word_final  (word_final),
      .word_present(word_present),
      .word_data   (word_data),
      .word_sign   (word_sign),
      .word_blank  (word_blank),
      .word_weights(table_rd_data),
      .beat_valid  (beat_valid),
      .beat_beam   (beat_beam),
      .beat_last   (beat_last),
      .beat_sums   (beat_sums)
  );

  // --------------------------------------------------------------------------
  // Packets
  // --------------------------------------------------------------------------
  hx_beam_pack #(
      .NUM_ANT(NUM_ANT),
      .BEAMS  (BEAMS)
  ) u_pack (
      .clk               (clk),
      .rst               (rst),
      .pkt_request       (request_reg),
      .pkt_t             (frame_t_reg),
      .pkt_group         (frame_group_reg),
      .pkt_width         (frame_width_reg),
      .pkt_walsh         (frame_walsh_reg),
      .pkt_beam          (frame_beam_reg),
      .pkt_mask          (frame_mask_reg),
      .pkt_grant         (pkt_grant),
      .pkt_drop          (pkt_drop),
      .beat_valid        (beat_valid),
      .beat_beam         (beat_beam),
      .beat_last         (beat_last),
      .beat_sums         (beat_sums),
      .m_axis_beam_tdata (m_axis_beam_tdata),
      .m_axis_beam_tkeep (m_axis_beam_tkeep),
      .m_axis_beam_tlast (m_axis_beam_tlast),
      .m_axis_beam_tvalid(m_axis_beam_tvalid),
      .m_axis_beam_tready(m_axis_beam_tready),
      .beam_packet       (beam_packet),
      .beam_dropped      (beam_dropped),
      .beam_sat_count    (beam_sat_count)
  );

endmodule
