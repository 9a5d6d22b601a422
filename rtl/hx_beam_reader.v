// ============================================================================
// hx_beam_reader.v : beam read requests, word tags and Walsh signs
// ============================================================================
`include "hx_defs.vh"

module hx_beam_reader #(
    parameter NUM_ANT = `HX_BUILD_NUM_ANT,
    parameter INDEX_W = `HX_WALSH_INDEX_W * NUM_ANT
) (
    input  wire                          clk,
    input  wire                          rst,
    // Pass control
    input  wire                          start,
    input  wire                          run,
    input  wire                          drop,
    output wire                          fill_idle,
    output wire                          reads_done,
    // Current frame, stable from the cycle after start
    input  wire [        `HX_SLOT_W-1:0] frame_slot,
    input  wire [        `HX_SLOT_W-1:0] frame_slot2,
    input  wire                          frame_width,
    input  wire [           `HX_T_W-1:0] frame_t,
    input  wire [       `HX_GROUP_W-1:0] frame_group,
    input  wire [           NUM_ANT-1:0] frame_mask,
    input  wire [       `HX_WALSH_W-1:0] frame_walsh,
    input  wire                          frame_bank,
    // Read port
    output wire [                   1:0] beam_rd_req,
    output wire [        `HX_SLOT_W-1:0] beam_rd_slot,
    output wire [          `HX_CH_W-1:0] beam_rd_ch,
    output wire [       `HX_CHUNK_W-2:0] beam_rd_pair,
    output wire [         `HX_ANT_W-1:0] beam_rd_ant0,
    output wire [         `HX_ANT_W-1:0] beam_rd_ant1,
    output wire                          beam_rd_prefer,
    input  wire [                   1:0] beam_rd_grant,
    input  wire [  `HX_FTBUF_WORD_W-1:0] beam_rd_data,
    input  wire                          beam_rd_data_valid,
    output wire                          beam_index_rd_valid,
    output wire [        `HX_SLOT_W-1:0] beam_index_rd_slot,
    input  wire [           INDEX_W-1:0] beam_index_rd_data,
    // Channel table fills and reads
    output wire                          fill_start,
    output wire                          fill_bank,
    output wire [`HX_BEAM_CHANNEL_W-1:0] fill_channel,
    output wire                          fill_buffer,
    input  wire                          fill_busy,
    input  wire                          fill_done,
    output wire                          table_rd_valid,
    output wire                          table_rd_buffer,
    output wire [         `HX_ANT_W-1:0] table_rd_ant,
    // Words, aligned with table_rd_data
    output wire                          word_valid,
    output wire                          word_set,
    output wire                          word_first,
    output wire                          word_last,
    output wire                          word_final,
    output wire                          word_present,
    output wire [  `HX_FTBUF_WORD_W-1:0] word_data,
    output wire [   `HX_CHUNK_TIMES-1:0] word_sign,
    output wire [   `HX_CHUNK_TIMES-1:0] word_blank
);

  localparam ANT_W = `HX_ANT_W;
  localparam PAIR_W = `HX_CHUNK_W;
  localparam TIMES = `HX_CHUNK_TIMES;
  localparam INDEX_BITS = `HX_WALSH_INDEX_W;
  localparam PHASE_W = `HX_WALSH_PHASE_W;
  localparam STEP_W = `HX_WALSH_STEP_W;
  localparam BLANK_W = `HX_WALSH_BLANK_W;
  localparam [ANT_W-1:0] LAST_ANT = NUM_ANT[ANT_W-1:0] - 1'b1;
  localparam INDEX_DEPTH = `HX_FTBUF_RD_LATENCY + 1;
  localparam ANT_IDX_W = $clog2(NUM_ANT);

  // --------------------------------------------------------------------------
  // Pass state
  // --------------------------------------------------------------------------
  reg active_reg;
  reg run_reg;
  reg reads_done_reg;
  reg reading_reg;
  reg [1:0] req_reg;
  reg [ANT_W-1:0] ant0_reg;
  reg [ANT_W-1:0] ant1_reg;
  reg prefer_reg;
  reg tie_reg;
  reg [PAIR_W-1:0] pair_reg;
  reg [`HX_CH_W-1:0] channel_reg;
  reg pair_buffer_reg;
  reg [`HX_SLOT_W-1:0] rd_slot_reg;
  reg [1:0] table_ready_reg;

  // Fills: channel 0 at the pass start, channel i + 1 once channel i reads
  reg fill_pending_reg;
  reg [`HX_CH_W-1:0] fill_ch_reg;
  reg fill_outstanding_reg;
  reg fill_target_reg;

  wire [PAIR_W-1:0] last_pair = frame_width ? 4'd15 : 4'd7;
  wire last_channel = (channel_reg == 2'd3);
  wire pair_at_end = (pair_reg == last_pair);

  // --------------------------------------------------------------------------
  // Grants
  // --------------------------------------------------------------------------
  wire [1:0] grant = beam_rd_grant & req_reg;
  wire granted = |grant;
  wire grant_odd = grant[1];
  wire last0 = (ant0_reg == LAST_ANT);
  wire last1 = (ant1_reg == LAST_ANT);

  wire [1:0] req_after = {req_reg[1] & ~(grant[1] & last1), req_reg[0] & ~(grant[0] & last0)};
  wire [ANT_W-1:0] ant0_after = ant0_reg + {{(ANT_W - 1) {1'b0}}, grant[0]};
  wire [ANT_W-1:0] ant1_after = ant1_reg + {{(ANT_W - 1) {1'b0}}, grant[1]};
  wire pair_finished = reading_reg & granted & (req_after == 2'b00);

  // Position after the pair that finishes
  wire [PAIR_W-1:0] next_pair = pair_at_end ? {PAIR_W{1'b0}} : pair_reg + 1'b1;
  wire [`HX_CH_W-1:0] next_channel = pair_at_end ? channel_reg + 1'b1 : channel_reg;
  wire pass_finished = pair_finished & pair_at_end & last_channel;

  // A pair begins straight after the one before it when its table is ready,
  // and otherwise once the fill of its channel is done.
  wire                        continue_pair = pair_finished & ~pass_finished &
      (~pair_at_end | table_ready_reg[next_channel[0]]);
  wire                        resume_pair = active_reg & run_reg & ~reading_reg & ~reads_done_reg &
      table_ready_reg[channel_reg[0]];
  wire begin_pair = continue_pair | resume_pair;
  wire [PAIR_W-1:0] begin_pair_index = pair_finished ? next_pair : pair_reg;
  wire [`HX_CH_W-1:0] begin_channel = pair_finished ? next_channel : channel_reg;

  // The chunk with more reads left is preferred, alternating on a tie. The
  // compares are formed from the registers for each grant outcome, so the
  // grant only selects among them.
  wire [ANT_W-1:0] ant0_plus = ant0_reg + 1'b1;
  wire [ANT_W-1:0] ant1_plus = ant1_reg + 1'b1;
  wire odd_ahead = grant[0] ? (ant1_reg <= ant0_reg) : grant[1] ? (ant1_plus < ant0_reg) :
                                                                  (ant1_reg < ant0_reg);
  wire even_odd_equal = grant[0] ? (ant1_reg == ant0_plus) : grant[1] ? (ant1_plus == ant0_reg) :
                                                                        (ant1_reg == ant0_reg);
  wire tie = (req_after == 2'b11) & even_odd_equal;
  wire prefer_after = (req_after == 2'b10) | ((req_after == 2'b11) & odd_ahead) | (tie & ~tie_reg);

  always @(posedge clk) begin
    if (rst) begin
      active_reg      <= 1'b0;
      run_reg         <= 1'b0;
      reads_done_reg  <= 1'b0;
      reading_reg     <= 1'b0;
      req_reg         <= 2'b00;
      prefer_reg      <= 1'b0;
      tie_reg         <= 1'b0;
      pair_reg        <= {PAIR_W{1'b0}};
      channel_reg     <= 2'd0;
      pair_buffer_reg <= 1'b0;
    end else if (start) begin
      active_reg     <= 1'b1;
      run_reg        <= 1'b0;
      reads_done_reg <= 1'b0;
      reading_reg    <= 1'b0;
      req_reg        <= 2'b00;
      pair_reg       <= {PAIR_W{1'b0}};
      channel_reg    <= 2'd0;
    end else if (drop) begin
      active_reg  <= 1'b0;
      run_reg     <= 1'b0;
      reading_reg <= 1'b0;
      req_reg     <= 2'b00;
    end else begin
      if (run) begin
        run_reg <= 1'b1;
      end

      if (begin_pair) begin
        reading_reg     <= 1'b1;
        req_reg         <= 2'b11;
        prefer_reg      <= tie_reg;
        tie_reg         <= ~tie_reg;
        pair_reg        <= begin_pair_index;
        channel_reg     <= begin_channel;
        pair_buffer_reg <= ~pair_buffer_reg;
      end else if (reading_reg) begin
        req_reg    <= req_after;
        prefer_reg <= prefer_after;
        if (tie & granted) begin
          tie_reg <= ~tie_reg;
        end
        if (pair_finished) begin
          reading_reg <= 1'b0;
          pair_reg    <= next_pair;
          channel_reg <= next_channel;
        end
      end

      if (pass_finished) begin
        reads_done_reg <= 1'b1;
        active_reg     <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      ant0_reg    <= {ANT_W{1'b0}};
      ant1_reg    <= {ANT_W{1'b0}};
      rd_slot_reg <= {`HX_SLOT_W{1'b0}};
    end else if (begin_pair) begin
      ant0_reg    <= {ANT_W{1'b0}};
      ant1_reg    <= {ANT_W{1'b0}};
      rd_slot_reg <= (frame_width & begin_pair_index[PAIR_W-1]) ? frame_slot2 : frame_slot;
    end else begin
      ant0_reg <= ant0_after;
      ant1_reg <= ant1_after;
    end
  end

  assign beam_rd_req    = req_reg & {2{~rst}};
  assign beam_rd_slot   = rd_slot_reg;
  assign beam_rd_ch     = channel_reg;
  assign beam_rd_pair   = pair_reg[PAIR_W-2:0];
  assign beam_rd_ant0   = ant0_reg;
  assign beam_rd_ant1   = ant1_reg;
  assign beam_rd_prefer = prefer_reg;
  assign reads_done     = reads_done_reg;

  // --------------------------------------------------------------------------
  // Channel table fills
  // --------------------------------------------------------------------------
  // A fill of a buffer waits for the table read of the last word of the
  // channel that used it before, which leaves one cycle after that word's
  // grant.
  reg tag1_valid_reg;
  reg tag1_buffer_reg;

  wire channel_begins = begin_pair & (begin_pair_index == {PAIR_W{1'b0}}) & (begin_channel != 2'd3);
  wire fill_conflict = tag1_valid_reg & (tag1_buffer_reg == fill_ch_reg[0]);
  wire fill_issue = fill_pending_reg & ~fill_busy & ~fill_outstanding_reg & ~fill_conflict;
  wire channel_ends = pair_finished & pair_at_end;

  always @(posedge clk) begin
    if (rst) begin
      fill_pending_reg     <= 1'b0;
      fill_outstanding_reg <= 1'b0;
      table_ready_reg      <= 2'b00;
    end else begin
      if (start) begin
        fill_pending_reg <= 1'b1;
        table_ready_reg  <= 2'b00;
      end else begin
        if (fill_issue) begin
          fill_pending_reg <= 1'b0;
        end else if (channel_begins) begin
          fill_pending_reg <= 1'b1;
        end
        if (drop) begin
          fill_pending_reg <= 1'b0;
        end

        if (fill_done & fill_outstanding_reg) begin
          table_ready_reg[fill_target_reg] <= 1'b1;
        end
        if (channel_ends) begin
          table_ready_reg[channel_reg[0]] <= 1'b0;
        end
      end

      if (fill_issue) begin
        fill_outstanding_reg <= 1'b1;
      end else if (fill_done) begin
        fill_outstanding_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst | start) begin
      fill_ch_reg <= 2'd0;
    end else if (channel_begins) begin
      fill_ch_reg <= begin_channel + 1'b1;
    end
    if (rst) begin
      fill_target_reg <= 1'b0;
    end else if (fill_issue) begin
      fill_target_reg <= fill_ch_reg[0];
    end
  end

  assign fill_start   = fill_issue;
  assign fill_bank    = frame_bank;
  assign fill_channel = {frame_group, fill_ch_reg};
  assign fill_buffer  = fill_ch_reg[0];
  assign fill_idle    = ~fill_outstanding_reg & ~fill_pending_reg;

  // --------------------------------------------------------------------------
  // Walsh index entry
  // --------------------------------------------------------------------------
  reg [INDEX_DEPTH-1:0] index_due_reg;
  reg [    INDEX_W-1:0] index_reg;

  always @(posedge clk) begin
    if (rst) begin
      index_due_reg <= {INDEX_DEPTH{1'b0}};
    end else begin
      index_due_reg <= {index_due_reg[INDEX_DEPTH-2:0], start};
    end
  end

  always @(posedge clk) begin
    if (index_due_reg[INDEX_DEPTH-1]) begin
      index_reg <= beam_index_rd_data;
    end
  end

  assign beam_index_rd_valid = index_due_reg[0] & ~rst;
  assign beam_index_rd_slot  = frame_slot;

  // --------------------------------------------------------------------------
  // Walsh steps of the pair's times
  // --------------------------------------------------------------------------
  // Two sets, one per pair in flight, so the last words of a pair keep their
  // steps while the next pair's are formed. The phase of each chunk's first
  // time is formed in the pair's first request cycle and its per-time steps
  // in the next, in time for the sign stage of the pair's first word.
  wire walsh_enable = frame_walsh[`HX_WALSH_ENABLE_LSB];
  wire [STEP_W-1:0] walsh_step = frame_walsh[`HX_WALSH_STEP_LSB+:STEP_W];
  wire [BLANK_W-1:0] walsh_blank = frame_walsh[`HX_WALSH_BLANK_LSB+:BLANK_W];
  wire [PHASE_W-1:0] walsh_offset = frame_walsh[`HX_WALSH_OFFSET_LSB+:PHASE_W];
  wire [BLANK_W-1:0] blank_mask = ~({BLANK_W{1'b1}} << walsh_step);

  // First time of chunk 2m + c is 16 (2m + c) at 4 bits and 8 (2m + c) at 8
  wire [`HX_TIME_W-1:0] chunk_time0 = frame_width ? {pair_reg, 1'b0, 3'b000} :
                                                    {pair_reg[PAIR_W-2:0], 1'b0, 4'b0000};
  wire [`HX_TIME_W-1:0] chunk_time1 = frame_width ? {pair_reg, 1'b1, 3'b000} :
                                                    {pair_reg[PAIR_W-2:0], 1'b1, 4'b0000};

  reg [PHASE_W-1:0] phase0_reg;
  reg [PHASE_W-1:0] phase1_reg;
  reg phase_due_reg;
  reg steps_due_reg;

  always @(posedge clk) begin
    if (rst) begin
      phase_due_reg <= 1'b0;
      steps_due_reg <= 1'b0;
    end else begin
      phase_due_reg <= begin_pair;
      steps_due_reg <= phase_due_reg;
    end
  end

  always @(posedge clk) begin
    if (phase_due_reg) begin
      phase0_reg <= {frame_t[`HX_TIME_W-1:0], chunk_time0} + walsh_offset;
      phase1_reg <= {frame_t[`HX_TIME_W-1:0], chunk_time1} + walsh_offset;
    end
  end

  // Steps of times 0 to 15 of chunk 2m and then chunk 2m + 1, per pair set
  wire [2*TIMES*INDEX_BITS-1:0] set_steps [0:1];
  wire [           2*TIMES-1:0] set_blanks[0:1];

  genvar m;
  genvar b;
  generate
    for (m = 0; m < 2 * TIMES; m = m + 1) begin : gen_time
      localparam CHUNK = m / TIMES;
      localparam [PHASE_W-1:0] TIME = m % TIMES;

      wire [PHASE_W-1:0] base = (CHUNK != 0) ? phase1_reg : phase0_reg;
      wire [PHASE_W-1:0] phase = base + TIME;
      /* verilator lint_off UNUSEDSIGNAL */
      wire [PHASE_W-1:0] shifted = phase >> walsh_step;
      /* verilator lint_on UNUSEDSIGNAL */
      wire blanked = walsh_enable & ((phase[BLANK_W-1:0] & blank_mask) < walsh_blank);

      for (b = 0; b < 2; b = b + 1) begin : gen_set
        reg [INDEX_BITS-1:0] time_step_reg;
        reg                  time_blank_reg;

        always @(posedge clk) begin
          if (steps_due_reg & (pair_buffer_reg == b)) begin
            time_step_reg  <= walsh_enable ? shifted[INDEX_BITS-1:0] : {INDEX_BITS{1'b0}};
            time_blank_reg <= blanked;
          end
        end

        assign set_steps[b][m*INDEX_BITS+:INDEX_BITS] = time_step_reg;
        assign set_blanks[b][m] = time_blank_reg;
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Word tags
  // --------------------------------------------------------------------------
  // The grant only loads these registers. The table read leaves from the
  // first of them, so the weights meet the word two cycles later.
  reg             tag1_set_reg;
  reg [ANT_W-1:0] tag1_ant_reg;
  reg             tag1_first_reg;
  reg             tag1_last_reg;
  reg             tag1_final_reg;
  reg             tag1_pair_reg;

  always @(posedge clk) begin
    if (rst) begin
      tag1_valid_reg <= 1'b0;
    end else begin
      tag1_valid_reg <= granted & reading_reg;
    end
  end

  always @(posedge clk) begin
    if (granted) begin
      tag1_set_reg    <= grant_odd;
      tag1_ant_reg    <= grant_odd ? ant1_reg : ant0_reg;
      tag1_first_reg  <= grant_odd ? (ant1_reg == {ANT_W{1'b0}}) : (ant0_reg == {ANT_W{1'b0}});
      tag1_last_reg   <= grant_odd ? last1 : last0;
      tag1_final_reg  <= last_channel & pair_at_end;
      tag1_pair_reg   <= pair_buffer_reg;
      tag1_buffer_reg <= channel_reg[0];
    end
  end

  assign table_rd_valid  = tag1_valid_reg;
  assign table_rd_buffer = tag1_buffer_reg;
  assign table_rd_ant    = tag1_ant_reg;

  // Index and presence of the word's antenna
  reg                  tag2_valid_reg;
  reg                  tag2_set_reg;
  reg                  tag2_first_reg;
  reg                  tag2_last_reg;
  reg                  tag2_final_reg;
  reg                  tag2_pair_reg;
  reg                  tag2_present_reg;
  reg [INDEX_BITS-1:0] tag2_index_reg;

  always @(posedge clk) begin
    if (rst) begin
      tag2_valid_reg <= 1'b0;
    end else begin
      tag2_valid_reg <= tag1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (tag1_valid_reg) begin
      tag2_set_reg     <= tag1_set_reg;
      tag2_first_reg   <= tag1_first_reg;
      tag2_last_reg    <= tag1_last_reg;
      tag2_final_reg   <= tag1_final_reg;
      tag2_pair_reg    <= tag1_pair_reg;
      tag2_present_reg <= frame_mask[tag1_ant_reg[ANT_IDX_W-1:0]];
      tag2_index_reg   <= index_reg[tag1_ant_reg[ANT_IDX_W-1:0]*INDEX_BITS+:INDEX_BITS];
    end
  end

  // --------------------------------------------------------------------------
  // Sign stage
  // --------------------------------------------------------------------------
  // The word is registered as it leaves the frame buffer, and the sign and
  // blank bit of each of its times are formed beside it.
  wire [2*TIMES*INDEX_BITS-1:0] pair_steps = set_steps[tag2_pair_reg];
  wire [           2*TIMES-1:0] pair_blanks = set_blanks[tag2_pair_reg];

  reg                           tag3_valid_reg;
  reg                           tag3_set_reg;
  reg                           tag3_first_reg;
  reg                           tag3_last_reg;
  reg                           tag3_final_reg;
  reg                           tag3_present_reg;
  reg  [  `HX_FTBUF_WORD_W-1:0] data_reg;
  reg  [             TIMES-1:0] sign_reg;
  reg  [             TIMES-1:0] blank_reg;

  always @(posedge clk) begin
    if (rst) begin
      tag3_valid_reg <= 1'b0;
    end else begin
      tag3_valid_reg <= tag2_valid_reg;
    end
  end

  integer t;
  always @(posedge clk) begin
    if (tag2_valid_reg) begin
      tag3_set_reg     <= tag2_set_reg;
      tag3_first_reg   <= tag2_first_reg;
      tag3_last_reg    <= tag2_last_reg;
      tag3_final_reg   <= tag2_final_reg;
      tag3_present_reg <= tag2_present_reg;
      data_reg         <= beam_rd_data;
      for (t = 0; t < TIMES; t = t + 1) begin
        sign_reg[t] <= ^(tag2_index_reg &
                         pair_steps[(tag2_set_reg*TIMES+t)*INDEX_BITS+:INDEX_BITS]);
        blank_reg[t] <= pair_blanks[tag2_set_reg*TIMES+t];
      end
    end
  end

  // The read data is tagged by the grant pipeline, so its valid is read by
  // the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire data_valid_seen = beam_rd_data_valid;
  wire [`HX_T_W-`HX_TIME_W-1:0] t_high = frame_t[`HX_T_W-1:`HX_TIME_W];
  /* verilator lint_on UNUSEDSIGNAL */

  assign word_valid   = tag3_valid_reg;
  assign word_set     = tag3_set_reg;
  assign word_first   = tag3_first_reg;
  assign word_last    = tag3_last_reg;
  assign word_final   = tag3_final_reg;
  assign word_present = tag3_present_reg;
  assign word_data    = data_reg;
  assign word_sign    = sign_reg;
  assign word_blank   = blank_reg;

endmodule
