// ============================================================================
// hx_wgt.v : per-region, per-group antenna-pair weight counts
// ============================================================================
`include "hx_defs.vh"

module hx_wgt #(
    parameter NUM_ANT = `HX_BUILD_NUM_ANT
) (
    input  wire                   clk,
    input  wire                   rst,
    input  wire                   s_update_valid,
    output wire                   s_update_ready,
    input  wire                   s_update_region,
    input  wire [`HX_GROUP_W-1:0] s_update_group,
    input  wire [    NUM_ANT-1:0] s_update_mask,
    input  wire                   s_read_valid,
    output wire                   s_read_ready,
    input  wire                   s_read_region,
    input  wire [`HX_GROUP_W-1:0] s_read_group,
    output wire                   m_weight_valid,
    input  wire                   m_weight_ready,
    output wire [ `HX_AXIS_W-1:0] m_weight_data,
    output wire                   m_weight_last,
    output wire                   update_busy,
    output wire                   read_busy,
    output wire                   sweep_busy
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  // A RAM word holds the counts of three output beats, so one read yields
  // three beats and the read and the clearing write can alternate.
  localparam PAIRS = NUM_ANT * (NUM_ANT + 1) / 2;
  localparam COUNT_W = `HX_FRAME_COUNT_W;
  localparam BEATS_PER_WORD = 3;
  localparam SLOTS = BEATS_PER_WORD * `HX_WEIGHTS_PER_BEAT;
  localparam WORDS = (PAIRS + SLOTS - 1) / SLOTS;
  localparam WORD_W = SLOTS * COUNT_W;
  localparam BEAT_COUNTS_W = `HX_WEIGHTS_PER_BEAT * COUNT_W;
  localparam BEATS = PAIRS / `HX_WEIGHTS_PER_BEAT;
  localparam DEPTH = `HX_MAX_GROUPS * WORDS;
  localparam ADDR_W = $clog2(DEPTH);
  localparam WORD_INDEX_W = $clog2(WORDS + 1);
  localparam BEAT_INDEX_W = $clog2(BEATS);
  localparam ANT_INDEX_W = $clog2(NUM_ANT);
  localparam WEIGHT_SHIFT = $clog2(`HX_WEIGHT_PER_FRAME);
  localparam QUEUE_DEPTH = 4;
  localparam QUEUE_COUNT_W = $clog2(QUEUE_DEPTH) + 1;

  localparam [WORD_INDEX_W-1:0] LAST_WORD = WORDS[WORD_INDEX_W-1:0] - 1'b1;
  localparam [BEAT_INDEX_W-1:0] LAST_BEAT = BEATS[BEAT_INDEX_W-1:0] - 1'b1;
  localparam [ADDR_W-1:0] LAST_ADDR = DEPTH[ADDR_W-1:0] - 1'b1;
  localparam [ADDR_W-1:0] WORDS_PER_GROUP = WORDS[ADDR_W-1:0];
  localparam [QUEUE_COUNT_W-1:0] QUEUE_LIMIT = QUEUE_DEPTH[QUEUE_COUNT_W-1:0];

  // --------------------------------------------------------------------------
  // Pair table
  // --------------------------------------------------------------------------
  // Pair m in row-major order (0,0), (0,1) ... (0,N-1), (1,1) ...
  function integer pair_row;
    input integer pair;
    integer row;
    integer first;
    begin
      pair_row = 0;
      first = 0;
      for (row = 0; row < NUM_ANT; row = row + 1) begin
        if (pair >= first) begin
          pair_row = row;
        end
        first = first + NUM_ANT - row;
      end
    end
  endfunction

  function integer pair_column;
    input integer pair;
    integer row;
    integer first;
    begin
      pair_column = 0;
      first = 0;
      for (row = 0; row < NUM_ANT; row = row + 1) begin
        if (pair >= first && pair < first + NUM_ANT - row) begin
          pair_column = row + pair - first;
        end
        first = first + NUM_ANT - row;
      end
    end
  endfunction

  function automatic [ADDR_W-1:0] group_base;
    input [`HX_GROUP_W-1:0] group;
    begin
      group_base = {{(ADDR_W - `HX_GROUP_W) {1'b0}}, group} * WORDS_PER_GROUP;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Sweep after reset
  // --------------------------------------------------------------------------
  reg              sweep_reg;
  reg [ADDR_W-1:0] sweep_addr_reg;

  always @(posedge clk) begin
    if (rst) begin
      sweep_reg      <= 1'b1;
      sweep_addr_reg <= {ADDR_W{1'b0}};
    end else if (sweep_reg) begin
      sweep_addr_reg <= sweep_addr_reg + 1'b1;
      if (sweep_addr_reg == LAST_ADDR) begin
        sweep_reg <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Update issue
  // --------------------------------------------------------------------------
  // Reads go out on even cycles and the sums come back three cycles later,
  // so every write lands on an odd cycle and never meets a read.
  reg update_active_reg;
  reg update_phase_reg;
  reg update_region_reg;
  reg [NUM_ANT-1:0] update_mask_reg;
  reg [ADDR_W-1:0] update_addr_reg;
  reg [WORD_INDEX_W-1:0] update_word_reg;
  reg update_issue_done_reg;

  wire update_accept = s_update_valid && s_update_ready;
  wire update_read = update_active_reg && !update_phase_reg && !update_issue_done_reg;

  reg update_s1_valid_reg;
  reg update_s2_valid_reg;
  reg update_s3_valid_reg;
  reg [ADDR_W-1:0] update_s1_addr_reg;
  reg [ADDR_W-1:0] update_s2_addr_reg;
  reg [ADDR_W-1:0] update_s3_addr_reg;

  always @(posedge clk) begin
    if (rst) begin
      update_active_reg     <= 1'b0;
      update_phase_reg      <= 1'b0;
      update_issue_done_reg <= 1'b0;
    end else if (update_accept) begin
      update_active_reg     <= 1'b1;
      update_phase_reg      <= 1'b0;
      update_issue_done_reg <= 1'b0;
    end else if (update_active_reg) begin
      update_phase_reg <= !update_phase_reg;
      if (update_read && update_word_reg == LAST_WORD) begin
        update_issue_done_reg <= 1'b1;
      end
      if (update_issue_done_reg && update_s3_valid_reg && !update_s2_valid_reg &&
          !update_s1_valid_reg) begin
        update_active_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (update_accept) begin
      update_region_reg <= s_update_region;
      update_mask_reg   <= s_update_mask;
      update_addr_reg   <= group_base(s_update_group);
      update_word_reg   <= {WORD_INDEX_W{1'b0}};
    end else if (update_read) begin
      update_addr_reg <= update_addr_reg + 1'b1;
      update_word_reg <= update_word_reg + 1'b1;
    end
  end

  assign s_update_ready = !update_active_reg && !sweep_reg && !rst;
  assign update_busy    = update_active_reg;

  // --------------------------------------------------------------------------
  // Update pipeline
  // --------------------------------------------------------------------------
  reg  [SLOTS*ANT_INDEX_W-1:0] update_s1_row_reg;
  reg  [SLOTS*ANT_INDEX_W-1:0] update_s1_column_reg;
  reg  [            SLOTS-1:0] update_s1_used_reg;
  reg  [            SLOTS-1:0] update_s2_present_reg;
  reg  [           WORD_W-1:0] update_s2_old_reg;
  reg  [           WORD_W-1:0] update_s3_sum_reg;
  wire [           WORD_W-1:0] update_rdata;

  always @(posedge clk) begin
    if (rst) begin
      update_s1_valid_reg <= 1'b0;
      update_s2_valid_reg <= 1'b0;
      update_s3_valid_reg <= 1'b0;
    end else begin
      update_s1_valid_reg <= update_read;
      update_s2_valid_reg <= update_s1_valid_reg;
      update_s3_valid_reg <= update_s2_valid_reg;
    end
  end

  always @(posedge clk) begin
    update_s1_addr_reg <= update_addr_reg;
    update_s2_addr_reg <= update_s1_addr_reg;
    update_s3_addr_reg <= update_s2_addr_reg;
    update_s2_old_reg  <= update_rdata;
  end

  genvar slot;
  genvar word;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot

      // Row and column of this slot in every word
      wire [ANT_INDEX_W-1:0] row_table   [0:WORDS-1];
      wire [ANT_INDEX_W-1:0] column_table[0:WORDS-1];
      wire [      WORDS-1:0] used_table;

      for (word = 0; word < WORDS; word = word + 1) begin : g_word
        localparam PAIR = word * SLOTS + slot;
        localparam USED = (PAIR < PAIRS);
        localparam integer ROW_INDEX = USED ? pair_row(PAIR) : 0;
        localparam integer COLUMN_INDEX = USED ? pair_column(PAIR) : 0;
        localparam [ANT_INDEX_W-1:0] ROW = ROW_INDEX[ANT_INDEX_W-1:0];
        localparam [ANT_INDEX_W-1:0] COLUMN = COLUMN_INDEX[ANT_INDEX_W-1:0];
        assign row_table[word]    = ROW;
        assign column_table[word] = COLUMN;
        assign used_table[word]   = USED;
      end

      always @(posedge clk) begin
        update_s1_row_reg[slot*ANT_INDEX_W+:ANT_INDEX_W] <=
            row_table[update_word_reg[WORD_INDEX_W-1:0]];
        update_s1_column_reg[slot*ANT_INDEX_W+:ANT_INDEX_W] <=
            column_table[update_word_reg[WORD_INDEX_W-1:0]];
        update_s1_used_reg[slot] <= used_table[update_word_reg[WORD_INDEX_W-1:0]];
      end

      // Both antennas present
      always @(posedge clk) begin
        update_s2_present_reg[slot] <= update_s1_used_reg[slot] &&
            update_mask_reg[update_s1_row_reg[slot*ANT_INDEX_W+:ANT_INDEX_W]] &&
            update_mask_reg[update_s1_column_reg[slot*ANT_INDEX_W+:ANT_INDEX_W]];
      end

      always @(posedge clk) begin
        update_s3_sum_reg[slot*COUNT_W+:COUNT_W] <= update_s2_old_reg[slot*COUNT_W+:COUNT_W] +
            {{(COUNT_W - 1) {1'b0}}, update_s2_present_reg[slot]};
      end

    end
  endgenerate

  wire                     update_write = update_s3_valid_reg;

  // --------------------------------------------------------------------------
  // Read and clear issue
  // --------------------------------------------------------------------------
  // Each word is read on an even cycle and written back as zero on the next.
  reg                      read_active_reg;
  reg                      read_phase_reg;
  reg                      read_region_reg;
  reg  [       ADDR_W-1:0] read_addr_reg;
  reg  [ WORD_INDEX_W-1:0] read_word_reg;
  reg                      read_issue_done_reg;
  reg                      read_s1_valid_reg;
  reg                      read_s2_valid_reg;
  reg  [       WORD_W-1:0] read_s2_data_reg;
  reg  [ BEAT_INDEX_W-1:0] beat_reg;
  reg  [              1:0] beat_select_reg;

  wire                     read_accept = s_read_valid && s_read_ready;
  wire [QUEUE_COUNT_W-1:0] queue_count;
  wire [QUEUE_COUNT_W-1:0] queue_claimed;
  wire                     queue_valid;
  wire                     queue_pop;
  wire [       WORD_W-1:0] queue_data;
  wire                     queue_ready;
  wire                     queue_full;
  wire                     queue_empty;
  wire                     beat_accept = m_weight_valid && m_weight_ready;
  wire                     final_beat = (beat_reg == LAST_BEAT);

  assign queue_claimed = queue_count + {{(QUEUE_COUNT_W - 1) {1'b0}}, read_s1_valid_reg} +
      {{(QUEUE_COUNT_W - 1) {1'b0}}, read_s2_valid_reg};

  wire read_word = read_active_reg && !read_phase_reg && !read_issue_done_reg &&
      (queue_claimed < QUEUE_LIMIT);
  reg read_clear_reg;

  always @(posedge clk) begin
    if (rst) begin
      read_active_reg     <= 1'b0;
      read_phase_reg      <= 1'b0;
      read_issue_done_reg <= 1'b0;
      read_clear_reg      <= 1'b0;
    end else begin
      read_clear_reg <= read_word;
      if (read_accept) begin
        read_active_reg     <= 1'b1;
        read_phase_reg      <= 1'b0;
        read_issue_done_reg <= 1'b0;
      end else if (read_active_reg) begin
        read_phase_reg <= read_word;
        if (read_word && read_word_reg == LAST_WORD) begin
          read_issue_done_reg <= 1'b1;
        end
        if (beat_accept && final_beat) begin
          read_active_reg <= 1'b0;
        end
      end
    end
  end

  reg [ADDR_W-1:0] read_clear_addr_reg;

  always @(posedge clk) begin
    read_clear_addr_reg <= read_addr_reg;
    if (read_accept) begin
      read_region_reg <= s_read_region;
      read_addr_reg   <= group_base(s_read_group);
      read_word_reg   <= {WORD_INDEX_W{1'b0}};
    end else if (read_word) begin
      read_addr_reg <= read_addr_reg + 1'b1;
      read_word_reg <= read_word_reg + 1'b1;
    end
  end

  assign s_read_ready = !read_active_reg && !sweep_reg && !rst;
  assign read_busy    = read_active_reg;

  // --------------------------------------------------------------------------
  // Word queue and beat select
  // --------------------------------------------------------------------------
  wire [WORD_W-1:0] read_rdata;

  always @(posedge clk) begin
    if (rst) begin
      read_s1_valid_reg <= 1'b0;
      read_s2_valid_reg <= 1'b0;
    end else begin
      read_s1_valid_reg <= read_word;
      read_s2_valid_reg <= read_s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    read_s2_data_reg <= read_rdata;
  end

  hx_fifo #(
      .WIDTH  (WORD_W),
      .DEPTH  (QUEUE_DEPTH),
      .USE_RAM(0)
  ) u_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(read_s2_valid_reg),
      .s_ready(queue_ready),
      .s_data (read_s2_data_reg),
      .m_valid(queue_valid),
      .m_ready(queue_pop),
      .m_data (queue_data),
      .count  (queue_count),
      .full   (queue_full),
      .empty  (queue_empty)
  );

  // Room is reserved before each read, so the queue never refuses a word
  wire unused_queue = &{1'b0, queue_ready, queue_full, queue_empty};

  assign queue_pop = beat_accept && (final_beat || beat_select_reg == 2'd2);

  always @(posedge clk) begin
    if (rst || read_accept) begin
      beat_reg        <= {BEAT_INDEX_W{1'b0}};
      beat_select_reg <= 2'd0;
    end else if (beat_accept) begin
      beat_reg        <= beat_reg + 1'b1;
      beat_select_reg <= (beat_select_reg == 2'd2) ? 2'd0 : beat_select_reg + 2'd1;
    end
  end

  // Count times 1,024 in each 32-bit field
  wire [BEAT_COUNTS_W-1:0] beat_counts = queue_data[beat_select_reg*BEAT_COUNTS_W+:BEAT_COUNTS_W];

  genvar field;
  generate
    for (field = 0; field < `HX_WEIGHTS_PER_BEAT; field = field + 1) begin : g_field
      assign m_weight_data[field*`HX_WEIGHT_W+:`HX_WEIGHT_W] = {
        {(`HX_WEIGHT_W - COUNT_W - WEIGHT_SHIFT) {1'b0}},
        beat_counts[field*COUNT_W+:COUNT_W],
        {WEIGHT_SHIFT{1'b0}}
      };
    end
  endgenerate

  assign m_weight_valid = read_active_reg && queue_valid;
  assign m_weight_last  = final_beat;

  // --------------------------------------------------------------------------
  // Region RAMs
  // --------------------------------------------------------------------------
  // The update and read engines never work on the same region, because
  // updates go to the accumulating region and reads to the one in readout.
  wire [WORD_W-1:0] region_rdata[0:`HX_NUM_REGIONS-1];

  genvar region;
  generate
    for (region = 0; region < `HX_NUM_REGIONS; region = region + 1) begin : g_region
      localparam [0:0] REGION = region;
      wire              read_here = (read_region_reg == REGION);
      wire              update_here = (update_region_reg == REGION);
      reg               en;
      reg               we;
      reg  [ADDR_W-1:0] addr;
      reg  [WORD_W-1:0] wdata;

      always @(*) begin
        en    = 1'b0;
        we    = 1'b0;
        addr  = update_addr_reg;
        wdata = {WORD_W{1'b0}};
        if (rst) begin
          en = 1'b0;
        end else if (sweep_reg) begin
          en   = 1'b1;
          we   = 1'b1;
          addr = sweep_addr_reg;
        end else if (read_here && read_word) begin
          en   = 1'b1;
          addr = read_addr_reg;
        end else if (read_here && read_clear_reg) begin
          en   = 1'b1;
          we   = 1'b1;
          addr = read_clear_addr_reg;
        end else if (update_here && update_read) begin
          en   = 1'b1;
          addr = update_addr_reg;
        end else if (update_here && update_write) begin
          en    = 1'b1;
          we    = 1'b1;
          addr  = update_s3_addr_reg;
          wdata = update_s3_sum_reg;
        end
      end

      hx_ram_sp #(
          .WIDTH(WORD_W),
          .DEPTH(DEPTH)
      ) u_ram (
          .clk  (clk),
          .en   (en),
          .we   (we),
          .addr (addr),
          .wdata(wdata),
          .rdata(region_rdata[region])
      );
    end
  endgenerate

  assign update_rdata = region_rdata[update_region_reg];
  assign read_rdata   = region_rdata[read_region_reg];
  assign sweep_busy   = sweep_reg;

endmodule
