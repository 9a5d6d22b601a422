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
  // A row is one word of every bank, 48 counts or three output beats, so one
  // read yields three beats and the read and the clearing write can alternate.
  localparam PAIRS = NUM_ANT * (NUM_ANT + 1) / 2;
  localparam COUNT_W = `HX_FRAME_COUNT_W;
  localparam BANKS = 16;
  localparam BANK_COUNTS = 3;
  localparam BANK_W = BANK_COUNTS * COUNT_W;
  localparam SLOTS = BANKS * BANK_COUNTS;
  localparam ROWS = (PAIRS + SLOTS - 1) / SLOTS;
  localparam ROW_W = SLOTS * COUNT_W;
  localparam BEAT_COUNTS_W = `HX_WEIGHTS_PER_BEAT * COUNT_W;
  localparam BEATS = PAIRS / `HX_WEIGHTS_PER_BEAT;
  localparam DEPTH = `HX_MAX_GROUPS * ROWS;
  localparam ADDR_W = $clog2(DEPTH);
  localparam ROW_INDEX_W = $clog2(ROWS + 1);
  localparam BEAT_INDEX_W = $clog2(BEATS);
  localparam WEIGHT_SHIFT = $clog2(`HX_WEIGHT_PER_FRAME);
  localparam QUEUE_DEPTH = 4;
  localparam QUEUE_COUNT_W = $clog2(QUEUE_DEPTH) + 1;

  // Macros of a bank: 256x34 from the bottom, then 2048x39. The small macros
  // come first so that groups below 70 already cross every kind of macro
  // boundary, which keeps the tests of the boundaries short.
  localparam DEEP_DEPTH = 2048;
  localparam SHALLOW_DEPTH = 256;
  localparam DEEP = DEPTH / DEEP_DEPTH;
  localparam SHALLOW = (DEPTH - DEEP * DEEP_DEPTH + SHALLOW_DEPTH - 1) / SHALLOW_DEPTH;
  localparam MACROS = SHALLOW + DEEP;
  localparam SHALLOW_WORDS = SHALLOW * SHALLOW_DEPTH;

  // Request to macro data in the bank register, in cycles
  localparam READ_LATENCY = 4;

  localparam [ROW_INDEX_W-1:0] LAST_ROW = ROWS[ROW_INDEX_W-1:0] - 1'b1;
  localparam [BEAT_INDEX_W-1:0] LAST_BEAT = BEATS[BEAT_INDEX_W-1:0] - 1'b1;
  localparam [ADDR_W-1:0] LAST_ADDR = DEPTH[ADDR_W-1:0] - 1'b1;
  localparam [ADDR_W-1:0] ROWS_PER_GROUP = ROWS[ADDR_W-1:0];
  localparam [QUEUE_COUNT_W-1:0] QUEUE_LIMIT = QUEUE_DEPTH[QUEUE_COUNT_W-1:0];

  // First row of a channel group
  function automatic [ADDR_W-1:0] group_base;
    input [`HX_GROUP_W-1:0] group;
    begin
      group_base = {{(ADDR_W - `HX_GROUP_W) {1'b0}}, group} * ROWS_PER_GROUP;
    end
  endfunction

  // Macro index and address within a bank
  localparam DEEP_ADDR_W = $clog2(DEEP_DEPTH);
  localparam SHALLOW_ADDR_W = $clog2(SHALLOW_DEPTH);
  localparam DEEP_INDEX_W = ADDR_W - DEEP_ADDR_W;
  localparam SHALLOW_INDEX_W = ADDR_W - SHALLOW_ADDR_W;
  localparam [ADDR_W-1:0] SHALLOW_END = SHALLOW_WORDS[ADDR_W-1:0];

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

  assign sweep_busy = sweep_reg;

  // --------------------------------------------------------------------------
  // Update issue
  // --------------------------------------------------------------------------
  // Rows are read on even cycles and the sums are written five cycles later,
  // so every write lands on an odd cycle and never meets a read.
  reg update_active_reg;
  reg update_phase_reg;
  reg update_region_reg;
  reg update_load_reg;
  reg [NUM_ANT-1:0] update_mask_reg;
  reg [ADDR_W-1:0] update_addr_reg;
  reg [ADDR_W-1:0] update_write_addr_reg;
  reg [ROW_INDEX_W-1:0] update_row_reg;
  reg update_issue_done_reg;
  reg [READ_LATENCY-1:0] update_pipe_reg;
  reg update_sum_valid_reg;

  wire update_accept = s_update_valid && s_update_ready;
  wire update_read = update_active_reg && !update_phase_reg && !update_issue_done_reg;
  wire update_write = update_sum_valid_reg;
  wire update_last_write = update_write && update_issue_done_reg &&
      (update_pipe_reg == {READ_LATENCY{1'b0}});

  always @(posedge clk) begin
    if (rst) begin
      update_active_reg     <= 1'b0;
      update_phase_reg      <= 1'b0;
      update_issue_done_reg <= 1'b0;
      update_load_reg       <= 1'b0;
    end else begin
      update_load_reg <= update_accept;
      if (update_accept) begin
        update_active_reg     <= 1'b1;
        update_phase_reg      <= 1'b0;
        update_issue_done_reg <= 1'b0;
      end else if (update_active_reg) begin
        update_phase_reg <= !update_phase_reg;
        if (update_read && update_row_reg == LAST_ROW) begin
          update_issue_done_reg <= 1'b1;
        end
        if (update_last_write) begin
          update_active_reg <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (update_accept) begin
      update_region_reg     <= s_update_region;
      update_mask_reg       <= s_update_mask;
      update_addr_reg       <= group_base(s_update_group);
      update_write_addr_reg <= group_base(s_update_group);
      update_row_reg        <= {ROW_INDEX_W{1'b0}};
    end else begin
      if (update_read) begin
        update_addr_reg <= update_addr_reg + 1'b1;
        update_row_reg  <= update_row_reg + 1'b1;
      end
      if (update_write) begin
        update_write_addr_reg <= update_write_addr_reg + 1'b1;
      end
    end
  end

  assign s_update_ready = !update_active_reg && !sweep_reg && !rst;
  assign update_busy    = update_active_reg;

  // --------------------------------------------------------------------------
  // Pair presence
  // --------------------------------------------------------------------------
  // Every pair's presence bit is formed once per update from the mask, and
  // the row in use is the low end of a shift register that moves one row per
  // returned read. This replaces a 64:1 mask select per antenna of each slot.
  reg  [ROWS*SLOTS-1:0] present_reg;
  wire [ROWS*SLOTS-1:0] present_next;

  // Pairs in row-major order (0,0), (0,1) ... (0,N-1), (1,1) ...
  genvar row;
  genvar column;
  genvar pair;
  generate
    for (row = 0; row < NUM_ANT; row = row + 1) begin : g_row
      for (column = row; column < NUM_ANT; column = column + 1) begin : g_column
        localparam integer PAIR = row * NUM_ANT - row * (row - 1) / 2 + column - row;
        assign present_next[PAIR] = update_mask_reg[row] && update_mask_reg[column];
      end
    end

    for (pair = PAIRS; pair < ROWS * SLOTS; pair = pair + 1) begin : g_unused
      assign present_next[pair] = 1'b0;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Update pipeline
  // --------------------------------------------------------------------------
  wire [ROW_W-1:0] region_rdata[0:`HX_NUM_REGIONS-1];
  wire [ROW_W-1:0] update_rdata = region_rdata[update_region_reg];
  reg [ROW_W-1:0] update_sum_reg;

  always @(posedge clk) begin
    if (rst) begin
      update_pipe_reg      <= {READ_LATENCY{1'b0}};
      update_sum_valid_reg <= 1'b0;
    end else begin
      update_pipe_reg      <= {update_pipe_reg[READ_LATENCY-2:0], update_read};
      update_sum_valid_reg <= update_pipe_reg[READ_LATENCY-1];
    end
  end

  always @(posedge clk) begin
    if (update_load_reg) begin
      present_reg <= present_next;
    end else if (update_pipe_reg[READ_LATENCY-1]) begin
      present_reg <= {{SLOTS{1'b0}}, present_reg[ROWS*SLOTS-1:SLOTS]};
    end
  end

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      always @(posedge clk) begin
        if (update_pipe_reg[READ_LATENCY-1]) begin
          update_sum_reg[slot*COUNT_W+:COUNT_W] <= update_rdata[slot*COUNT_W+:COUNT_W] +
              {{(COUNT_W - 1) {1'b0}}, present_reg[slot]};
        end
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Read and clear issue
  // --------------------------------------------------------------------------
  // Each row is read on an even cycle and written back as zero on the next.
  reg                      read_active_reg;
  reg                      read_phase_reg;
  reg                      read_region_reg;
  reg  [       ADDR_W-1:0] read_addr_reg;
  reg  [       ADDR_W-1:0] read_clear_addr_reg;
  reg  [  ROW_INDEX_W-1:0] read_row_reg;
  reg                      read_issue_done_reg;
  reg                      read_clear_reg;
  reg  [ READ_LATENCY-1:0] read_pipe_reg;
  reg  [ BEAT_INDEX_W-1:0] beat_reg;
  reg  [              1:0] beat_select_reg;

  wire                     read_accept = s_read_valid && s_read_ready;
  wire [QUEUE_COUNT_W-1:0] queue_count;
  wire [QUEUE_COUNT_W-1:0] queue_claimed;
  wire                     queue_push = read_pipe_reg[READ_LATENCY-1];
  wire                     queue_valid;
  wire                     queue_pop;
  wire [        ROW_W-1:0] queue_data;
  wire                     queue_ready;
  wire                     queue_full;
  wire                     queue_empty;
  wire                     beat_accept = m_weight_valid && m_weight_ready;
  wire                     final_beat = (beat_reg == LAST_BEAT);

  // Room is claimed for every row in flight
  assign queue_claimed = queue_count +
      {{(QUEUE_COUNT_W - 1) {1'b0}}, read_pipe_reg[0]} +
      {{(QUEUE_COUNT_W - 1) {1'b0}}, read_pipe_reg[1]} +
      {{(QUEUE_COUNT_W - 1) {1'b0}}, read_pipe_reg[2]} +
      {{(QUEUE_COUNT_W - 1) {1'b0}}, read_pipe_reg[3]};

  wire read_word = read_active_reg && !read_phase_reg && !read_issue_done_reg &&
      (queue_claimed < QUEUE_LIMIT);

  always @(posedge clk) begin
    if (rst) begin
      read_active_reg     <= 1'b0;
      read_phase_reg      <= 1'b0;
      read_issue_done_reg <= 1'b0;
      read_clear_reg      <= 1'b0;
      read_pipe_reg       <= {READ_LATENCY{1'b0}};
    end else begin
      read_clear_reg <= read_word;
      read_pipe_reg  <= {read_pipe_reg[READ_LATENCY-2:0], read_word};
      if (read_accept) begin
        read_active_reg     <= 1'b1;
        read_phase_reg      <= 1'b0;
        read_issue_done_reg <= 1'b0;
      end else if (read_active_reg) begin
        read_phase_reg <= read_word;
        if (read_word && read_row_reg == LAST_ROW) begin
          read_issue_done_reg <= 1'b1;
        end
        if (beat_accept && final_beat) begin
          read_active_reg <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    read_clear_addr_reg <= read_addr_reg;
    if (read_accept) begin
      read_region_reg <= s_read_region;
      read_addr_reg   <= group_base(s_read_group);
      read_row_reg    <= {ROW_INDEX_W{1'b0}};
    end else if (read_word) begin
      read_addr_reg <= read_addr_reg + 1'b1;
      read_row_reg  <= read_row_reg + 1'b1;
    end
  end

  assign s_read_ready = !read_active_reg && !sweep_reg && !rst;
  assign read_busy    = read_active_reg;

  // --------------------------------------------------------------------------
  // Row queue and beat select
  // --------------------------------------------------------------------------
  hx_fifo #(
      .WIDTH  (ROW_W),
      .DEPTH  (QUEUE_DEPTH),
      .USE_RAM(0)
  ) u_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(queue_push),
      .s_ready(queue_ready),
      .s_data (region_rdata[read_region_reg]),
      .m_valid(queue_valid),
      .m_ready(queue_pop),
      .m_data (queue_data),
      .count  (queue_count),
      .full   (queue_full),
      .empty  (queue_empty)
  );

  // Room is reserved before each read, so the queue never refuses a row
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
  // Region banks
  // --------------------------------------------------------------------------
  // The update and read engines never work on the same region, because
  // updates go to the accumulating region and reads to the one in readout.
  // Each region registers its request once here, and each bank registers it
  // again, so the address and enables reach the macros from local flops.
  genvar region;
  genvar macro;
  genvar bank;
  generate
    for (region = 0; region < `HX_NUM_REGIONS; region = region + 1) begin : g_region
      localparam [0:0] REGION = region;
      wire                   read_here = (read_region_reg == REGION);
      wire                   update_here = (update_region_reg == REGION);

      wire [     MACROS-1:0] select;
      wire                   request;
      reg                    we;
      reg                    sum;
      reg  [     ADDR_W-1:0] addr;
      reg  [     MACROS-1:0] select_reg;
      reg                    we_reg;
      reg                    sum_reg;
      reg  [DEEP_ADDR_W-1:0] addr_reg;

      // Macro decode
      wire [     ADDR_W-1:0] deep_addr = addr - SHALLOW_END;
      wire                   shallow_here = (addr < SHALLOW_END);
      wire [     MACROS-1:0] decoded;

      for (macro = 0; macro < MACROS; macro = macro + 1) begin : g_decode
        if (macro < SHALLOW) begin : g_shallow
          localparam [SHALLOW_INDEX_W-1:0] BLOCK = macro;
          assign decoded[macro] = (addr[ADDR_W-1:SHALLOW_ADDR_W] == BLOCK);
        end else begin : g_deep
          localparam integer DEEP_INDEX = macro - SHALLOW;
          localparam [DEEP_INDEX_W-1:0] BLOCK = DEEP_INDEX[DEEP_INDEX_W-1:0];
          assign decoded[macro] = !shallow_here && (deep_addr[ADDR_W-1:DEEP_ADDR_W] == BLOCK);
        end
      end

      // Request of this cycle
      always @(*) begin
        we   = 1'b0;
        sum  = 1'b0;
        addr = update_addr_reg;
        if (sweep_reg) begin
          we   = 1'b1;
          addr = sweep_addr_reg;
        end else if (read_here && read_word) begin
          addr = read_addr_reg;
        end else if (read_here && read_clear_reg) begin
          we   = 1'b1;
          addr = read_clear_addr_reg;
        end else if (update_here && update_write) begin
          we   = 1'b1;
          sum  = 1'b1;
          addr = update_write_addr_reg;
        end else if (update_here && update_read) begin
          addr = update_addr_reg;
        end
      end

      // The select is formed outside the process above, because Yosys reads a
      // process that both drives addr and reads decoded as a logic loop
      assign request = sweep_reg || (read_here && (read_word || read_clear_reg)) ||
          (update_here && (update_write || update_read));
      assign select = request ? decoded : {MACROS{1'b0}};

      always @(posedge clk) begin
        if (rst) begin
          select_reg <= {MACROS{1'b0}};
          we_reg     <= 1'b0;
          sum_reg    <= 1'b0;
        end else begin
          select_reg <= select;
          we_reg     <= we;
          sum_reg    <= sum;
        end
      end

      always @(posedge clk) begin
        if (shallow_here) begin
          addr_reg <= {{(DEEP_ADDR_W - SHALLOW_ADDR_W) {1'b0}}, addr[SHALLOW_ADDR_W-1:0]};
        end else begin
          addr_reg <= deep_addr[DEEP_ADDR_W-1:0];
        end
      end

      for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
        // The sum register changes at most every other cycle, so it still
        // holds the row being written when the bank copies the request.
        wire [BANK_W-1:0] wdata = update_sum_reg[bank*BANK_W+:BANK_W] & {BANK_W{sum_reg}};

        hx_wgt_bank #(
            .WIDTH  (BANK_W),
            .SHALLOW(SHALLOW),
            .DEEP   (DEEP)
        ) u_bank (
            .clk   (clk),
            .rst   (rst),
            .select(select_reg),
            .we    (we_reg),
            .addr  (addr_reg),
            .wdata (wdata),
            .rdata (region_rdata[region][bank*BANK_W+:BANK_W])
        );
      end
    end
  endgenerate

endmodule
