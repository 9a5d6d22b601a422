// ============================================================================
// hx_opnet.v : operand network from frame buffer to tile engines
// ============================================================================
`include "hx_defs.vh"

module hx_opnet #(
    parameter NUM_ANT  = `HX_BUILD_NUM_ANT,
    parameter NUM_ENG  = `HX_BUILD_NUM_ENG,
    parameter SELECT_W = $clog2(2 * NUM_ANT / `HX_SIG_PER_BLOCK)
) (
    input  wire                                          clk,
    input  wire                                          rst,
    // Chunk commands
    input  wire                                          s_chunk_valid,
    output wire                                          s_chunk_ready,
    input  wire [                        `HX_SLOT_W-1:0] s_chunk_slot,
    input  wire [                          `HX_CH_W-1:0] s_chunk_ch,
    input  wire [                       `HX_CHUNK_W-1:0] s_chunk_index,
    input  wire                                          s_chunk_first,
    input  wire                                          s_chunk_last,
    input  wire                                          s_chunk_final,
    input  wire                                          s_chunk_hold,
    input  wire [                      `HX_CHUNK8_W-1:0] s_chunk_hold_time,
    input  wire                                          s_chunk_mode,
    input  wire                                          s_chunk_width,
    input  wire [                        `HX_SLOT_W-1:0] s_chunk_partner,
    input  wire [                       `HX_SHIFT_W-1:0] s_chunk_shift,
    input  wire [                           NUM_ANT-1:0] s_chunk_mask,
    input  wire [                           NUM_ENG-1:0] s_chunk_active,
    input  wire [                  NUM_ENG*SELECT_W-1:0] s_chunk_row_select,
    input  wire [                  NUM_ENG*SELECT_W-1:0] s_chunk_col_select,
    input  wire [                NUM_ENG*`HX_UTAG_W-1:0] s_chunk_tag,
    input  wire                                          s_chunk_start,
    input  wire [                       `HX_WALSH_W-1:0] s_chunk_walsh,
    // Frame buffer compute port
    output wire                                          rd_valid,
    output wire [                        `HX_SLOT_W-1:0] rd_slot,
    output wire [                         `HX_ANT_W-3:0] rd_quad,
    output wire [                          `HX_CH_W-1:0] rd_ch,
    output wire [                       `HX_CHUNK_W-1:0] rd_chunk,
    output wire                                          rd_final,
    output wire                                          rd_pair,
    output wire [                        `HX_SLOT_W-1:0] rd_partner,
    input  wire [    `HX_READ_ANTS*`HX_FTBUF_WORD_W-1:0] rd_data,
    input  wire                                          rd_data_valid,
    // Walsh index table
    output wire                                          index_rd_valid,
    output wire [                        `HX_SLOT_W-1:0] index_rd_slot,
    input  wire [         `HX_WALSH_INDEX_W*NUM_ANT-1:0] index_rd_data,
    // Head flow control
    input  wire [                           NUM_ENG-1:0] head_open,
    output wire [                           NUM_ENG-1:0] head_reserve,
    // Lane stage
    output wire [                           NUM_ENG-1:0] lane_sample,
    output wire                                          lane_last,
    // Engines
    output wire [NUM_ENG*`HX_TILE_DIM*`HX_OPERAND_W-1:0] row_re,
    output wire [NUM_ENG*`HX_TILE_DIM*`HX_OPERAND_W-1:0] row_im,
    output wire [NUM_ENG*`HX_TILE_DIM*`HX_OPERAND_W-1:0] col_re,
    output wire [NUM_ENG*`HX_TILE_DIM*`HX_OPERAND_W-1:0] col_im,
    output wire [              NUM_ENG*`HX_TILE_DIM-1:0] row_valid,
    output wire [              NUM_ENG*`HX_TILE_DIM-1:0] col_valid,
    output wire [                NUM_ENG*`HX_UTAG_W-1:0] tag,
    output wire                                          first,
    output wire                                          last,
    output wire [                       `HX_SHIFT_W-1:0] shift
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam QUAD_W = `HX_ANT_W - 2;
  localparam NUM_QUADS = NUM_ANT / `HX_READ_ANTS;
  localparam NUM_BLOCKS = 2 * NUM_ANT / `HX_SIG_PER_BLOCK;
  localparam HALF_BLOCKS = NUM_ANT / `HX_SIG_PER_BLOCK;
  localparam DIM = `HX_TILE_DIM;
  localparam LANES_W = DIM * `HX_OPERAND_W;
  localparam BYTES_W = DIM * `HX_SAMPLE8_W;
  localparam READ_W = `HX_READ_ANTS * `HX_FTBUF_WORD_W;
  localparam SIGNAL_W = `HX_SAMPLE8_W;
  localparam VECTOR_W = 2 * NUM_ANT * SIGNAL_W;
  localparam TIME4_BITS = 2 * `HX_SAMPLE4_W;
  localparam TIME8_BITS = 2 * `HX_SAMPLE8_W;
  localparam PHASE_W = `HX_CHUNK8_W;
  localparam BUFFER_DEPTH = 2;
  // One cycle from decision to rd_valid and one from rd_data to the FIFO output
  localparam DUE_DEPTH = `HX_FTBUF_RD_LATENCY + 2;

  // A chunk is consumed in 16 steps at 4 bits and 32 at 8 bits (8 times of
  // four passes).
  localparam integer STEPS4 = `HX_CHUNK_TIMES;
  localparam integer STEPS8 = `HX_CHUNK8_TIMES * `HX_PASSES_8BIT;
  localparam [PHASE_W-1:0] FINAL_STEP4 = STEPS4[PHASE_W-1:0] - 1'b1;
  localparam [PHASE_W-1:0] FINAL_STEP8 = STEPS8[PHASE_W-1:0] - 1'b1;
  localparam [PHASE_W-1:0] FINAL_READ = NUM_QUADS[PHASE_W-1:0] - 1'b1;

  // Chunk metadata: {walsh, tag, col_select, row_select, active, mask, shift, hold time, width,
  // hold, mode, last, first}
  localparam META_FIRST = 0;
  localparam META_LAST = 1;
  localparam META_MODE = 2;
  localparam META_HOLD = 3;
  localparam META_WIDTH = 4;
  localparam META_HOLD_TIME_LSB = 5;
  localparam META_SHIFT_LSB = META_HOLD_TIME_LSB + PHASE_W;
  localparam META_MASK_LSB = META_SHIFT_LSB + `HX_SHIFT_W;
  localparam META_ACTIVE_LSB = META_MASK_LSB + NUM_ANT;
  localparam META_ROW_LSB = META_ACTIVE_LSB + NUM_ENG;
  localparam META_COL_LSB = META_ROW_LSB + NUM_ENG * SELECT_W;
  localparam META_TAG_LSB = META_COL_LSB + NUM_ENG * SELECT_W;
  localparam META_WALSH_LSB = META_TAG_LSB + NUM_ENG * `HX_UTAG_W;
  localparam META_W = META_WALSH_LSB + `HX_WALSH_W;

  // --------------------------------------------------------------------------
  // Reader
  // --------------------------------------------------------------------------
  // A chunk's reads take as many phases as the consumer takes steps for the
  // chunk before it, with one quad read per phase while quads remain. The
  // chunk buffer it fills is then free, and each chunk is full exactly when
  // the consumer finishes the one before it, also at a width change. A read is
  // decided in a flowing cycle and leaves on rd_valid in the next cycle,
  // whether or not the head holds in that cycle. flow is low only while the
  // consumer holds at the head, and it stops the reader, the return pops,
  // the chunk buffer writes and the consumer together.
  wire                   flow;
  reg                    reader_busy_reg;
  reg  [    PHASE_W-1:0] phase_reg;
  reg                    fill_buffer_reg;
  reg                    read_buffer_reg;
  reg  [ `HX_SLOT_W-1:0] read_slot_reg;
  reg  [   `HX_CH_W-1:0] read_ch_reg;
  reg  [`HX_CHUNK_W-1:0] read_chunk_reg;
  reg                    read_final_reg;
  reg                    read_pair_reg;
  reg  [ `HX_SLOT_W-1:0] read_partner_reg;
  reg  [    PHASE_W-1:0] period_final_reg;
  reg  [    PHASE_W-1:0] last_steps_final_reg;
  reg                    read_start_reg;

  wire                   phase_end = (phase_reg == period_final_reg);
  wire                   take = s_chunk_valid & s_chunk_ready;
  wire                   read_phase;
  wire                   decide_read = reader_busy_reg & read_phase;
  wire                   decide_end = reader_busy_reg & phase_end;
  wire                   issue = flow & decide_read;

  // Reads take the first NUM_QUADS phases of a chunk: all 16 of a 4-bit
  // chunk in the large build, and the first half otherwise
  assign read_phase = (phase_reg <= FINAL_READ);

  assign s_chunk_ready = flow & ~rst & (~reader_busy_reg | phase_end);

  always @(posedge clk) begin
    if (rst) begin
      reader_busy_reg      <= 1'b0;
      phase_reg            <= {PHASE_W{1'b0}};
      fill_buffer_reg      <= 1'b0;
      period_final_reg     <= FINAL_STEP4;
      last_steps_final_reg <= FINAL_STEP4;
    end else if (flow) begin
      if (take) begin
        reader_busy_reg      <= 1'b1;
        phase_reg            <= {PHASE_W{1'b0}};
        fill_buffer_reg      <= ~fill_buffer_reg;
        period_final_reg     <= last_steps_final_reg;
        last_steps_final_reg <= s_chunk_width ? FINAL_STEP8 : FINAL_STEP4;
      end else if (reader_busy_reg) begin
        reader_busy_reg <= ~phase_end;
        phase_reg       <= phase_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (take) begin
      read_buffer_reg  <= fill_buffer_reg;
      read_slot_reg    <= s_chunk_slot;
      read_ch_reg      <= s_chunk_ch;
      read_chunk_reg   <= s_chunk_index;
      read_final_reg   <= s_chunk_final;
      read_pair_reg    <= s_chunk_width;
      read_partner_reg <= s_chunk_partner;
      read_start_reg   <= s_chunk_start;
    end
  end

  // Read request
  reg                   rd_valid_reg;
  reg [ `HX_SLOT_W-1:0] rd_slot_reg;
  reg [     QUAD_W-1:0] rd_quad_reg;
  reg [   `HX_CH_W-1:0] rd_ch_reg;
  reg [`HX_CHUNK_W-1:0] rd_chunk_reg;
  reg                   rd_final_reg;
  reg                   rd_pair_reg;
  reg [ `HX_SLOT_W-1:0] rd_partner_reg;

  always @(posedge clk) begin
    if (rst) begin
      rd_valid_reg <= 1'b0;
      rd_final_reg <= 1'b0;
    end else begin
      rd_valid_reg <= issue;
      rd_final_reg <= issue & read_final_reg & (phase_reg == FINAL_READ);
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      rd_slot_reg  <= read_slot_reg;
      rd_quad_reg  <= phase_reg[QUAD_W-1:0];
      rd_ch_reg    <= read_ch_reg;
      rd_chunk_reg <= read_chunk_reg;
      rd_pair_reg  <= read_pair_reg;
      rd_partner_reg <= read_partner_reg;
    end
  end

  // Walsh index entry of the frame's first slot, read with the last quad read
  // of the frame's first chunk. Every chunk's index copy is written when the
  // entry of that read arrives, HX_FTBUF_RD_LATENCY cycles after it, in real
  // cycles like the read data.
  localparam COPY_DEPTH = `HX_FTBUF_RD_LATENCY + 1;

  wire                  last_read = issue & (phase_reg == FINAL_READ);
  reg  [COPY_DEPTH-1:0] copy_due_reg;
  reg  [COPY_DEPTH-1:0] copy_buffer_reg;
  reg  [COPY_DEPTH-1:0] copy_start_reg;
  reg  [`HX_SLOT_W-1:0] index_rd_slot_reg;

  always @(posedge clk) begin
    if (rst) begin
      copy_due_reg <= {COPY_DEPTH{1'b0}};
    end else begin
      copy_due_reg <= {copy_due_reg[COPY_DEPTH-2:0], last_read};
    end
  end

  always @(posedge clk) begin
    copy_buffer_reg <= {copy_buffer_reg[COPY_DEPTH-2:0], read_buffer_reg};
    copy_start_reg  <= {copy_start_reg[COPY_DEPTH-2:0], read_start_reg};
    if (last_read & read_start_reg) begin
      index_rd_slot_reg <= read_slot_reg;
    end
  end

  assign index_rd_valid = copy_due_reg[0] & copy_start_reg[0];
  assign index_rd_slot  = index_rd_slot_reg;

  assign rd_valid = rd_valid_reg;
  assign rd_slot  = rd_slot_reg;
  assign rd_quad  = rd_quad_reg;
  assign rd_ch    = rd_ch_reg;
  assign rd_chunk = rd_chunk_reg;
  assign rd_final = rd_final_reg;
  assign rd_pair  = rd_pair_reg;
  assign rd_partner = rd_partner_reg;

  // Chunk metadata, one record per chunk buffer
  reg [META_W-1:0] meta_reg[0:BUFFER_DEPTH-1];

  wire [META_W-1:0] take_meta = {
    s_chunk_walsh,
    s_chunk_tag,
    s_chunk_col_select,
    s_chunk_row_select,
    s_chunk_active,
    s_chunk_mask,
    s_chunk_shift,
    s_chunk_hold_time,
    s_chunk_width,
    s_chunk_hold,
    s_chunk_mode,
    s_chunk_last,
    s_chunk_first
  };

  always @(posedge clk) begin
    if (take) begin
      meta_reg[fill_buffer_reg] <= take_meta;
    end
  end

  // --------------------------------------------------------------------------
  // Return path
  // --------------------------------------------------------------------------
  // Read data is pushed as it returns and popped into the chunk buffer
  // exactly DUE_DEPTH flowing cycles after its read was decided. A hold at
  // the head therefore delays the buffer writes with the consumer, so a
  // chunk can never overwrite one that is still being read. At most
  // DUE_DEPTH reads are decided and not yet popped.
  reg  [DUE_DEPTH-1:0] due_read_reg;
  reg  [DUE_DEPTH-1:0] due_end_reg;
  reg  [DUE_DEPTH-1:0] due_buffer_reg;
  reg  [   QUAD_W-1:0] due_quad_reg   [0:DUE_DEPTH-1];

  integer d;
  always @(posedge clk) begin
    if (rst) begin
      due_read_reg <= {DUE_DEPTH{1'b0}};
      due_end_reg  <= {DUE_DEPTH{1'b0}};
    end else if (flow) begin
      due_read_reg <= {due_read_reg[DUE_DEPTH-2:0], decide_read};
      due_end_reg  <= {due_end_reg[DUE_DEPTH-2:0], decide_end};
    end
  end

  always @(posedge clk) begin
    if (flow) begin
      due_buffer_reg  <= {due_buffer_reg[DUE_DEPTH-2:0], read_buffer_reg};
      due_quad_reg[0] <= phase_reg[QUAD_W-1:0];
      for (d = 1; d < DUE_DEPTH; d = d + 1) begin
        due_quad_reg[d] <= due_quad_reg[d-1];
      end
    end
  end

  wire                       pop = flow & due_read_reg[DUE_DEPTH-1];
  wire                       chunk_full = flow & due_end_reg[DUE_DEPTH-1];
  wire                       pop_buffer = due_buffer_reg[DUE_DEPTH-1];
  wire [         QUAD_W-1:0] pop_quad = due_quad_reg[DUE_DEPTH-1];

  // The return FIFO status is read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire                       return_ready;
  wire                       return_valid;
  wire [$clog2(DUE_DEPTH):0] return_count;
  wire                       return_full;
  wire                       return_empty;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [         READ_W-1:0] return_data;

  hx_fifo #(
      .WIDTH  (READ_W),
      .DEPTH  (DUE_DEPTH),
      .USE_RAM(0)
  ) u_return (
      .clk    (clk),
      .rst    (rst),
      .s_valid(rd_data_valid),
      .s_ready(return_ready),
      .s_data (rd_data),
      .m_valid(return_valid),
      .m_ready(pop),
      .m_data (return_data),
      .count  (return_count),
      .full   (return_full),
      .empty  (return_empty)
  );

  // --------------------------------------------------------------------------
  // Chunk buffers
  // --------------------------------------------------------------------------
  // Each quad of each buffer has its own gated clock, so the buffers hold
  // without feedback muxes.
  wire [READ_W-1:0] quad_word[0:BUFFER_DEPTH*NUM_QUADS-1];

  genvar b, q;
  generate
    for (b = 0; b < BUFFER_DEPTH; b = b + 1) begin : gen_buffer
      for (q = 0; q < NUM_QUADS; q = q + 1) begin : gen_quad
        wire              quad_clk;
        reg  [READ_W-1:0] word_reg;

        hx_clock_gate u_gate (
            .clk    (clk),
            .en     (pop & (pop_buffer == b) & (pop_quad == q)),
            .test_en(1'b0),
            .gclk   (quad_clk)
        );

        always @(posedge quad_clk) begin
          word_reg <= return_data;
        end

        assign quad_word[b*NUM_QUADS+q] = word_reg;
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Consumer
  // --------------------------------------------------------------------------
  reg consume_busy_reg;
  reg consume_buffer_reg;
  reg [PHASE_W-1:0] time_reg;
  reg consume_first_reg;
  reg consume_last_reg;
  reg consume_mode_reg;
  reg [PHASE_W-1:0] consume_final_reg;
  reg consume_hold_reg;
  reg [PHASE_W-1:0] consume_hold_time_reg;
  reg consume_width_reg;
  reg [NUM_ENG-1:0] consume_active_reg;
  reg [NUM_ENG*SELECT_W-1:0] consume_row_select_reg;
  reg [NUM_ENG*SELECT_W-1:0] consume_col_select_reg;
  reg [NUM_ENG*`HX_UTAG_W-1:0] consume_tag_reg;
  reg [NUM_ENG*DIM-1:0] consume_row_present_reg;
  reg [NUM_ENG*DIM-1:0] consume_col_present_reg;

  wire [META_W-1:0] start_meta = meta_reg[pop_buffer];
  wire [NUM_ANT-1:0] start_mask = start_meta[META_MASK_LSB+:NUM_ANT];
  wire start_mode = start_meta[META_MODE];
  wire [NUM_ENG*SELECT_W-1:0] start_row_select = start_meta[META_ROW_LSB+:NUM_ENG*SELECT_W];
  wire [NUM_ENG*SELECT_W-1:0] start_col_select = start_meta[META_COL_LSB+:NUM_ENG*SELECT_W];

  // Antennas present per lane, for every select in both modes
  wire [DIM-1:0] full_present[0:NUM_BLOCKS-1];
  wire [DIM-1:0] parallel_present[0:NUM_BLOCKS-1];

  genvar l;
  generate
    for (b = 0; b < NUM_BLOCKS; b = b + 1) begin : gen_present
      for (l = 0; l < DIM; l = l + 1) begin : gen_lane
        assign full_present[b][l] = start_mask[(b*DIM+l)/2];
        assign parallel_present[b][l] = start_mask[(b%HALF_BLOCKS)*DIM+l];
      end
    end
  endgenerate

  reg [NUM_ENG*DIM-1:0] start_row_present;
  reg [NUM_ENG*DIM-1:0] start_col_present;

  integer e;
  always @(*) begin
    for (e = 0; e < NUM_ENG; e = e + 1) begin
      if (start_mode == `HX_MODE_PARALLEL) begin
        start_row_present[e*DIM+:DIM] = parallel_present[start_row_select[e*SELECT_W+:SELECT_W]];
        start_col_present[e*DIM+:DIM] = parallel_present[start_col_select[e*SELECT_W+:SELECT_W]];
      end else begin
        start_row_present[e*DIM+:DIM] = full_present[start_row_select[e*SELECT_W+:SELECT_W]];
        start_col_present[e*DIM+:DIM] = full_present[start_col_select[e*SELECT_W+:SELECT_W]];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      consume_busy_reg <= 1'b0;
      time_reg         <= {PHASE_W{1'b0}};
    end else if (chunk_full) begin
      consume_busy_reg <= 1'b1;
      time_reg         <= {PHASE_W{1'b0}};
    end else if (flow & consume_busy_reg) begin
      consume_busy_reg <= (time_reg != consume_final_reg);
      time_reg         <= time_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (chunk_full) begin
      consume_buffer_reg      <= pop_buffer;
      consume_first_reg       <= start_meta[META_FIRST];
      consume_last_reg        <= start_meta[META_LAST];
      consume_mode_reg        <= start_mode;
      consume_hold_reg        <= start_meta[META_HOLD];
      consume_hold_time_reg   <= start_meta[META_HOLD_TIME_LSB+:PHASE_W];
      consume_width_reg       <= start_meta[META_WIDTH];
      consume_final_reg       <= start_meta[META_WIDTH] ? FINAL_STEP8 : FINAL_STEP4;
      consume_active_reg      <= start_meta[META_ACTIVE_LSB+:NUM_ENG];
      consume_row_select_reg  <= start_row_select;
      consume_col_select_reg  <= start_col_select;
      consume_tag_reg         <= start_meta[META_TAG_LSB+:NUM_ENG*`HX_UTAG_W];
      consume_row_present_reg <= start_row_present;
      consume_col_present_reg <= start_col_present;
    end
  end

  // --------------------------------------------------------------------------
  // Head
  // --------------------------------------------------------------------------
  // The consumer holds at the hold pass of a unit until every engine of the
  // unit has its drain tail and room flags high, and reserves room for each
  // of them in the cycle it moves on. The hold is a bubble in the pass
  // stream, and the stages behind it keep moving.
  wire at_hold = consume_busy_reg & consume_hold_reg & (time_reg == consume_hold_time_reg);
  wire head_shut = |(consume_active_reg & ~head_open);

  assign flow         = ~(at_hold & head_shut);
  assign head_reserve = {NUM_ENG{at_hold & ~head_shut}} & consume_active_reg;

  // --------------------------------------------------------------------------
  // Transpose
  // --------------------------------------------------------------------------
  // At 4 bits signal 2a+p of time t is byte 2t+p of antenna a's word, held
  // in the low byte of the signal's field. At 8 bits step 4m+k reads time m,
  // and signal 2a+p is {real, imaginary} from bytes 4m+2p and 4m+2p+1.
  wire [PHASE_W-3:0] time8 = time_reg[PHASE_W-1:2];
  reg [VECTOR_W-1:0] time_vector;

  integer a;
  always @(*) begin
    for (a = 0; a < NUM_ANT; a = a + 1) begin
      if (consume_width_reg) begin
        time_vector[a*2*SIGNAL_W+:2*SIGNAL_W] = byte_swap(quad_word[consume_buffer_reg*NUM_QUADS+a/`HX_READ_ANTS]
                     [(a%`HX_READ_ANTS)*`HX_FTBUF_WORD_W+time8*TIME8_BITS+:TIME8_BITS]);
      end else begin
        time_vector[a*2*SIGNAL_W+:SIGNAL_W] = {
          8'h00,
          quad_word[consume_buffer_reg*NUM_QUADS+a/`HX_READ_ANTS]
                              [(a%`HX_READ_ANTS)*`HX_FTBUF_WORD_W+time_reg[PHASE_W-2:0]*TIME4_BITS+:8]
        };
        time_vector[a*2*SIGNAL_W+SIGNAL_W+:SIGNAL_W] = {
          8'h00,
          quad_word[consume_buffer_reg*NUM_QUADS+a/`HX_READ_ANTS]
                              [(a%`HX_READ_ANTS)*`HX_FTBUF_WORD_W+time_reg[PHASE_W-2:0]*TIME4_BITS+8+:8]
        };
      end
    end
  end

  // Bytes {X real, X imaginary, Y real, Y imaginary} from the lowest up, as
  // two 16-bit signal fields of {real, imaginary}
  // Automatic, because Yosys takes a static function's input, written only in
  // the 8-bit branch, for a latch
  function automatic [TIME8_BITS-1:0] byte_swap;
    input [TIME8_BITS-1:0] bytes;
    byte_swap = {bytes[23:16], bytes[31:24], bytes[7:0], bytes[15:8]};
  endfunction

  // --------------------------------------------------------------------------
  // Vector stage
  // --------------------------------------------------------------------------
  wire vector_load = flow & consume_busy_reg;
  wire vector_clk;

  hx_clock_gate u_vector_gate (
      .clk    (clk),
      .en     (vector_load),
      .test_en(1'b0),
      .gclk   (vector_clk)
  );

  // Passes high by high, high by low, low by high, low by low at 8 bits
  reg [`HX_SHIFT_W-1:0] pass_shift;

  always @(*) begin
    if (!consume_width_reg) begin
      pass_shift = `HX_SHIFT_0;
    end else begin
      case (time_reg[1:0])
        2'd0: pass_shift = `HX_SHIFT_8;
        2'd3: pass_shift = `HX_SHIFT_0;
        default: pass_shift = `HX_SHIFT_4;
      endcase
    end
  end

  reg [VECTOR_W-1:0] vector_reg;
  reg vector_first_reg;
  reg vector_last_reg;
  reg vector_mode_reg;
  reg [`HX_SHIFT_W-1:0] vector_shift_reg;
  reg vector_width_reg;
  reg [1:0] vector_pass_reg;
  reg [NUM_ENG-1:0] vector_active_reg;
  reg [NUM_ENG*SELECT_W-1:0] vector_row_select_reg;
  reg [NUM_ENG*SELECT_W-1:0] vector_col_select_reg;
  reg [NUM_ENG*`HX_UTAG_W-1:0] vector_tag_reg;
  reg [NUM_ENG*DIM-1:0] vector_row_present_reg;
  reg [NUM_ENG*DIM-1:0] vector_col_present_reg;
  reg vector_valid_reg;

  always @(posedge clk) begin
    if (rst) begin
      vector_valid_reg <= 1'b0;
    end else begin
      vector_valid_reg <= vector_load;
    end
  end

  always @(posedge vector_clk) begin
    vector_reg             <= time_vector;
    vector_first_reg       <= consume_first_reg & (time_reg == {PHASE_W{1'b0}});
    vector_last_reg        <= consume_last_reg & (time_reg == consume_final_reg);
    vector_width_reg       <= consume_width_reg;
    vector_pass_reg        <= time_reg[1:0];
    vector_mode_reg        <= consume_mode_reg;
    vector_shift_reg       <= pass_shift;
    vector_active_reg      <= consume_active_reg;
    vector_row_select_reg  <= consume_row_select_reg;
    vector_col_select_reg  <= consume_col_select_reg;
    vector_tag_reg         <= consume_tag_reg;
    vector_row_present_reg <= consume_row_present_reg;
    vector_col_present_reg <= consume_col_present_reg;
  end

  // --------------------------------------------------------------------------
  // Lane selection
  // --------------------------------------------------------------------------
  // Full polarization takes signals 16b to 16b+15. Parallel hand takes
  // polarization h of antennas 16b to 16b+15, with select {h, b}.
  wire [BYTES_W-1:0] full_bytes[0:NUM_BLOCKS-1];
  wire [BYTES_W-1:0] parallel_bytes[0:NUM_BLOCKS-1];

  generate
    for (b = 0; b < NUM_BLOCKS; b = b + 1) begin : gen_candidate
      for (l = 0; l < DIM; l = l + 1) begin : gen_lane
        localparam FULL_SIGNAL = b * DIM + l;
        localparam PARALLEL_SIGNAL = 2 * ((b % HALF_BLOCKS) * DIM + l) + b / HALF_BLOCKS;

        assign full_bytes[b][l*SIGNAL_W+:SIGNAL_W] = vector_reg[FULL_SIGNAL*SIGNAL_W+:SIGNAL_W];
        assign parallel_bytes[b][l*SIGNAL_W+:SIGNAL_W] =
            vector_reg[PARALLEL_SIGNAL*SIGNAL_W+:SIGNAL_W];
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Walsh phase and signs
  // --------------------------------------------------------------------------
  // The phase stage moves with the consumer's time counter and the sign stage
  // loads with the vector register, so the signs and the blank bit of a sample
  // meet its lane selection and the operand path keeps its depth.
  wire [NUM_ANT-1:0] walsh_sign;
  wire [NUM_ENG-1:0] walsh_blank;

  wire sample_end = ~consume_width_reg | (time_reg[1:0] == 2'b11);

  hx_opnet_walsh #(
      .NUM_ANT(NUM_ANT),
      .NUM_ENG(NUM_ENG)
  ) u_walsh (
      .clk            (clk),
      .rst            (rst),
      .copy_valid     (copy_due_reg[COPY_DEPTH-1]),
      .copy_buffer    (copy_buffer_reg[COPY_DEPTH-1]),
      .copy_from_table(copy_start_reg[COPY_DEPTH-1]),
      .index_rd_data  (index_rd_data),
      .start          (chunk_full),
      .start_walsh    (start_meta[META_WALSH_LSB+:`HX_WALSH_W]),
      .advance        (flow & consume_busy_reg & sample_end),
      .consume_buffer (consume_buffer_reg),
      .vector_load    (vector_load),
      .sign           (walsh_sign),
      .blank          (walsh_blank)
  );

  // Signs of the lanes of every select in both modes
  wire [DIM-1:0] full_sign[0:NUM_BLOCKS-1];
  wire [DIM-1:0] parallel_sign[0:NUM_BLOCKS-1];

  generate
    for (b = 0; b < NUM_BLOCKS; b = b + 1) begin : gen_sign
      for (l = 0; l < DIM; l = l + 1) begin : gen_lane
        assign full_sign[b][l] = walsh_sign[(b*DIM+l)/2];
        assign parallel_sign[b][l] = walsh_sign[(b%HALF_BLOCKS)*DIM+l];
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Lane stage
  // --------------------------------------------------------------------------
  // A lane register loads only with a sample of a present antenna, so the
  // operands of flagged lanes and idle engines hold their last value.
  reg [NUM_ENG*LANES_W-1:0] row_re_reg;
  reg [NUM_ENG*LANES_W-1:0] row_im_reg;
  reg [NUM_ENG*LANES_W-1:0] col_re_reg;
  reg [NUM_ENG*LANES_W-1:0] col_im_reg;
  reg [NUM_ENG*DIM-1:0] row_valid_reg;
  reg [NUM_ENG*DIM-1:0] col_valid_reg;
  reg [NUM_ENG-1:0] lane_sample_reg;
  reg lane_last_reg;
  reg lane_first_reg;
  reg [`HX_SHIFT_W-1:0] lane_shift_reg;
  reg [NUM_ENG*`HX_UTAG_W-1:0] lane_tag_reg;

  // Operands {real, imaginary} of one signal field. A 4-bit part and an
  // 8-bit high nibble are sign-extended, an 8-bit low nibble is unsigned and
  // zero-extended (0 to 15), so the 5-bit multipliers need no correction.
  function [2*`HX_OPERAND_W-1:0] unpack;
    input [SIGNAL_W-1:0] sample;
    input width;
    input high;
    begin
      if (!width) begin
        unpack = {sample[7], sample[7:4], sample[3], sample[3:0]};
      end else if (high) begin
        unpack = {sample[15], sample[15:12], sample[7], sample[7:4]};
      end else begin
        unpack = {1'b0, sample[11:8], 1'b0, sample[3:0]};
      end
    end
  endfunction

  // Both components of a negative antenna are negated, and a blanked sample
  // gives zero. At 8 bits each part is negated on its own, so -x is
  // 16(-h) + (-l) and -128 becomes +128.
  function [`HX_OPERAND_W-1:0] demodulate;
    input [`HX_OPERAND_W-1:0] part;
    input negate;
    input blanked;
    begin
      if (blanked) begin
        demodulate = {`HX_OPERAND_W{1'b0}};
      end else begin
        demodulate = (part ^ {`HX_OPERAND_W{negate}}) + {{(`HX_OPERAND_W - 1) {1'b0}}, negate};
      end
    end
  endfunction

  // Row high in the first two passes, column high in the first and third
  wire row_high = ~vector_pass_reg[1];
  wire col_high = ~vector_pass_reg[0];

  wire [NUM_ENG-1:0] engine_sample = {NUM_ENG{vector_valid_reg}} & vector_active_reg;
  wire [NUM_ENG*DIM-1:0] row_load;
  wire [NUM_ENG*DIM-1:0] col_load;

  genvar g;
  generate
    for (g = 0; g < NUM_ENG; g = g + 1) begin : gen_engine
      wire [SELECT_W-1:0] row_select = vector_row_select_reg[g*SELECT_W+:SELECT_W];
      wire [SELECT_W-1:0] col_select = vector_col_select_reg[g*SELECT_W+:SELECT_W];
      wire [BYTES_W-1:0] row_bytes = vector_mode_reg ? parallel_bytes[row_select] :
                                                       full_bytes[row_select];
      wire [BYTES_W-1:0] col_bytes = vector_mode_reg ? parallel_bytes[col_select] :
                                                       full_bytes[col_select];
      wire [DIM-1:0] row_signs = vector_mode_reg ? parallel_sign[row_select] :
                                                   full_sign[row_select];
      wire [DIM-1:0] col_signs = vector_mode_reg ? parallel_sign[col_select] :
                                                   full_sign[col_select];

      assign row_load[g*DIM+:DIM] = {DIM{engine_sample[g]}} & vector_row_present_reg[g*DIM+:DIM];
      assign col_load[g*DIM+:DIM] = {DIM{engine_sample[g]}} & vector_col_present_reg[g*DIM+:DIM];

      for (l = 0; l < DIM; l = l + 1) begin : gen_lane
        localparam LANE = g * DIM + l;
        localparam BIT = l * SIGNAL_W;
        localparam OPERAND = LANE * `HX_OPERAND_W;

        wire [       SIGNAL_W-1:0] row_sample = row_bytes[BIT+:SIGNAL_W];
        wire [       SIGNAL_W-1:0] col_sample = col_bytes[BIT+:SIGNAL_W];
        wire [2*`HX_OPERAND_W-1:0] row_parts = unpack(row_sample, vector_width_reg, row_high);
        wire [2*`HX_OPERAND_W-1:0] col_parts = unpack(col_sample, vector_width_reg, col_high);
        wire [  `HX_OPERAND_W-1:0] row_real = row_parts[2*`HX_OPERAND_W-1:`HX_OPERAND_W];
        wire [  `HX_OPERAND_W-1:0] row_imag = row_parts[`HX_OPERAND_W-1:0];
        wire [  `HX_OPERAND_W-1:0] col_real = col_parts[2*`HX_OPERAND_W-1:`HX_OPERAND_W];
        wire [  `HX_OPERAND_W-1:0] col_imag = col_parts[`HX_OPERAND_W-1:0];
        wire                       row_sign = row_signs[l];
        wire                       col_sign = col_signs[l];
        wire                       blanked = walsh_blank[g];
        wire [  `HX_OPERAND_W-1:0] row_real_out = demodulate(row_real, row_sign, blanked);
        wire [  `HX_OPERAND_W-1:0] row_imag_out = demodulate(row_imag, row_sign, blanked);
        wire [  `HX_OPERAND_W-1:0] col_real_out = demodulate(col_real, col_sign, blanked);
        wire [  `HX_OPERAND_W-1:0] col_imag_out = demodulate(col_imag, col_sign, blanked);

        always @(posedge clk) begin
          if (row_load[LANE]) begin
            row_re_reg[OPERAND+:`HX_OPERAND_W] <= row_real_out;
            row_im_reg[OPERAND+:`HX_OPERAND_W] <= row_imag_out;
          end
          if (col_load[LANE]) begin
            col_re_reg[OPERAND+:`HX_OPERAND_W] <= col_real_out;
            col_im_reg[OPERAND+:`HX_OPERAND_W] <= col_imag_out;
          end
        end
      end

      always @(posedge clk) begin
        if (engine_sample[g]) begin
          lane_tag_reg[g*`HX_UTAG_W+:`HX_UTAG_W] <= vector_tag_reg[g*`HX_UTAG_W+:`HX_UTAG_W];
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      row_valid_reg   <= {NUM_ENG * DIM{1'b0}};
      col_valid_reg   <= {NUM_ENG * DIM{1'b0}};
      lane_sample_reg <= {NUM_ENG{1'b0}};
      lane_last_reg   <= 1'b0;
      lane_first_reg  <= 1'b0;
    end else begin
      row_valid_reg   <= row_load;
      col_valid_reg   <= col_load;
      lane_sample_reg <= engine_sample;
      lane_last_reg   <= vector_valid_reg & vector_last_reg;
      lane_first_reg  <= vector_valid_reg & vector_first_reg;
    end
  end

  always @(posedge clk) begin
    if (vector_valid_reg) begin
      lane_shift_reg <= vector_shift_reg;
    end
  end

  assign row_re      = row_re_reg;
  assign row_im      = row_im_reg;
  assign col_re      = col_re_reg;
  assign col_im      = col_im_reg;
  assign row_valid   = row_valid_reg;
  assign col_valid   = col_valid_reg;
  assign tag         = lane_tag_reg;
  assign first       = lane_first_reg;
  assign last        = lane_last_reg;
  assign shift       = lane_shift_reg;
  assign lane_sample = lane_sample_reg;
  assign lane_last   = lane_last_reg;

endmodule
