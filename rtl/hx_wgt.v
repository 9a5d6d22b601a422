// ============================================================================
// hx_wgt.v : weight counts by half, block pair and group
// ============================================================================
`include "hx_defs.vh"

module hx_wgt #(
    parameter NUM_ANT = `HX_BUILD_NUM_ANT
) (
    input  wire                       clk,
    input  wire                       rst,
    input  wire                       s_update_valid,
    output wire                       s_update_ready,
    input  wire [    `HX_GROUP_W-1:0] s_update_group,
    input  wire [        NUM_ANT-1:0] s_update_mask,
    input  wire [`HX_SUB_MASKS_W-1:0] s_update_blocks,
    input  wire [    `HX_NUM_SUB-1:0] s_update_regions,
    input  wire                       s_read_valid,
    output wire                       s_read_ready,
    input  wire                       s_read_region,
    input  wire [    `HX_GROUP_W-1:0] s_read_group,
    input  wire [ `HX_MAX_BLOCKS-1:0] s_read_blocks,
    output wire                       m_weight_valid,
    input  wire                       m_weight_ready,
    output wire [     `HX_AXIS_W-1:0] m_weight_data,
    output wire                       m_weight_last,
    output wire                       update_busy,
    output wire                       read_busy,
    output wire                       sweep_busy
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  // A row is the 8 by 8 square of one block pair, 64 counts or four output
  // beats. Every bank holds a slice of the row, and every bank has one
  // 256-word macro per block pair, addressed by group.
  localparam BLOCKS = NUM_ANT / `HX_ANT_PER_BLOCK;
  localparam PAIRS = BLOCKS * (BLOCKS + 1) / 2;
  localparam SIDE = `HX_ANT_PER_BLOCK;
  localparam COUNTS = `HX_SQUARE_COUNTS;
  localparam COUNT_W = `HX_FRAME_COUNT_W;
  localparam ROW_W = COUNTS * COUNT_W;
  localparam BANKS = 3;
  localparam BANK_COUNTS = 23;
  localparam BANK_W = BANK_COUNTS * COUNT_W;
  localparam LAST_BANK_W = ROW_W - (BANKS - 1) * BANK_W;
  localparam BEAT_COUNTS = `HX_WEIGHTS_PER_BEAT;
  localparam BEAT_COUNTS_W = BEAT_COUNTS * COUNT_W;
  localparam WEIGHT_SHIFT = $clog2(`HX_WEIGHT_PER_FRAME);
  localparam DEPTH = `HX_MAX_GROUPS;
  localparam ADDR_W = $clog2(DEPTH);
  localparam QUEUE_DEPTH = 4;
  localparam QUEUE_COUNT_W = $clog2(QUEUE_DEPTH) + 1;

  // Request to macro data in the bank register, in cycles
  localparam READ_LATENCY = 4;

  localparam [1:0] LAST_BEAT = 2'd3;
  localparam [ADDR_W-1:0] LAST_ADDR = DEPTH[ADDR_W-1:0] - 1'b1;
  localparam [QUEUE_COUNT_W-1:0] QUEUE_LIMIT = QUEUE_DEPTH[QUEUE_COUNT_W-1:0];

  // Read and fetch slots of the four-cycle round. A clear follows its read
  // by one cycle and a sum follows its fetch by five, so they take the two
  // slots in between.
  localparam [1:0] PHASE_READ = 2'd0;
  localparam [1:0] PHASE_FETCH = 2'd2;

  // Pairs in full-polarization tile order
  `include "hx_tile_order.vh"

  // --------------------------------------------------------------------------
  // Round phase and sweep
  // --------------------------------------------------------------------------
  // Reads and clears of the readout take the first two cycles of every round
  // and the update's reads and sums the last two, so the two engines share
  // a half's banks without a conflict.
  reg [       1:0] phase_reg;
  reg              sweep_reg;
  reg [ADDR_W-1:0] sweep_addr_reg;

  always @(posedge clk) begin
    if (rst) begin
      phase_reg      <= PHASE_READ;
      sweep_reg      <= 1'b1;
      sweep_addr_reg <= {ADDR_W{1'b0}};
    end else begin
      phase_reg <= phase_reg + 2'd1;
      if (sweep_reg) begin
        sweep_addr_reg <= sweep_addr_reg + 1'b1;
        if (sweep_addr_reg == LAST_ADDR) begin
          sweep_reg <= 1'b0;
        end
      end
    end
  end

  assign sweep_busy = sweep_reg;

  // --------------------------------------------------------------------------
  // Pair membership
  // --------------------------------------------------------------------------
  wire [PAIRS-1:0] update_member;
  wire [PAIRS-1:0] update_half;
  wire [PAIRS-1:0] read_member;

  genvar pair;
  genvar sub;
  generate
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_member
      localparam integer ROW = triangle_row(BLOCKS, pair);
      localparam integer COLUMN = triangle_column(BLOCKS, pair);
      wire [`HX_NUM_SUB-1:0] hit;

      for (sub = 0; sub < `HX_NUM_SUB; sub = sub + 1) begin : g_sub
        assign hit[sub] = s_update_blocks[sub*`HX_MAX_BLOCKS+ROW] &&
            s_update_blocks[sub*`HX_MAX_BLOCKS+COLUMN];
      end

      assign update_member[pair] = |hit;
      assign update_half[pair]   = |(hit & s_update_regions);
      assign read_member[pair]   = s_read_blocks[ROW] && s_read_blocks[COLUMN];
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Update issue
  // --------------------------------------------------------------------------
  // One member pair is fetched per round, lowest first. Its sum is written
  // in the sum slot of the next round, five cycles after the fetch.
  reg update_active_reg;
  reg [PAIRS-1:0] update_remaining_reg;
  reg [PAIRS-1:0] update_half_map_reg;
  reg [ADDR_W-1:0] update_group_reg;
  reg [NUM_ANT-1:0] update_mask_reg;
  reg [PAIRS-1:0] fetch_select_reg;
  reg fetch_half_reg;
  reg [SIDE-1:0] fetch_rows_reg;
  reg [SIDE-1:0] fetch_columns_reg;
  reg [READ_LATENCY-1:0] update_pipe_reg;
  reg update_sum_valid_reg;
  reg [PAIRS-1:0] sum_select_reg;
  reg sum_half_reg;
  reg [ROW_W-1:0] update_sum_reg;

  wire update_accept = s_update_valid && s_update_ready;
  wire [PAIRS-1:0] fetch_select = update_remaining_reg & (~update_remaining_reg + 1'b1);
  wire                    update_fetch = update_active_reg && (phase_reg == PHASE_FETCH) &&
      (update_remaining_reg != {PAIRS{1'b0}});
  wire update_write = update_sum_valid_reg;
  wire fetch_half = |(fetch_select & update_half_map_reg);
  wire                    update_drained = (update_remaining_reg == {PAIRS{1'b0}}) &&
      (update_pipe_reg == {READ_LATENCY{1'b0}}) && !update_sum_valid_reg;

  // Antennas of the fetched pair's row and column blocks
  reg [SIDE-1:0] fetch_rows;
  reg [SIDE-1:0] fetch_columns;
  integer select_pair;

  always @(*) begin
    fetch_rows    = {SIDE{1'b0}};
    fetch_columns = {SIDE{1'b0}};
    for (select_pair = 0; select_pair < PAIRS; select_pair = select_pair + 1) begin
      fetch_rows = fetch_rows | ({SIDE{fetch_select[select_pair]}} &
                                 update_mask_reg[triangle_row(BLOCKS, select_pair)*SIDE+:SIDE]);
      fetch_columns = fetch_columns | ({SIDE{fetch_select[select_pair]}} &
          update_mask_reg[triangle_column(BLOCKS, select_pair)*SIDE+:SIDE]);
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      update_active_reg    <= 1'b0;
      update_remaining_reg <= {PAIRS{1'b0}};
      update_pipe_reg      <= {READ_LATENCY{1'b0}};
      update_sum_valid_reg <= 1'b0;
    end else begin
      update_pipe_reg      <= {update_pipe_reg[READ_LATENCY-2:0], update_fetch};
      update_sum_valid_reg <= update_pipe_reg[READ_LATENCY-1];
      if (update_accept) begin
        update_active_reg    <= 1'b1;
        update_remaining_reg <= update_member;
      end else if (update_active_reg) begin
        if (update_fetch) begin
          update_remaining_reg <= update_remaining_reg & ~fetch_select;
        end
        if (update_drained) begin
          update_active_reg <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (update_accept) begin
      update_half_map_reg <= update_half;
      update_group_reg    <= s_update_group;
      update_mask_reg     <= s_update_mask;
    end
    if (update_fetch) begin
      fetch_select_reg  <= fetch_select;
      fetch_half_reg    <= fetch_half;
      fetch_rows_reg    <= fetch_rows;
      fetch_columns_reg <= fetch_columns;
    end
    if (update_pipe_reg[READ_LATENCY-1]) begin
      sum_select_reg <= fetch_select_reg;
      sum_half_reg   <= fetch_half_reg;
    end
  end

  assign s_update_ready = !update_active_reg && !sweep_reg && !rst;
  assign update_busy    = update_active_reg;

  // --------------------------------------------------------------------------
  // Update sum
  // --------------------------------------------------------------------------
  wire [ROW_W-1:0] half_rdata                                [0:1];
  wire [ROW_W-1:0] update_rdata = half_rdata[fetch_half_reg];

  genvar row;
  genvar column;
  generate
    for (row = 0; row < SIDE; row = row + 1) begin : g_sum_row
      for (column = 0; column < SIDE; column = column + 1) begin : g_sum_column
        localparam integer COUNT = row * SIDE + column;
        always @(posedge clk) begin
          if (update_pipe_reg[READ_LATENCY-1]) begin
            update_sum_reg[COUNT*COUNT_W+:COUNT_W] <= update_rdata[COUNT*COUNT_W+:COUNT_W] +
                {{(COUNT_W - 1) {1'b0}}, fetch_rows_reg[row] && fetch_columns_reg[column]};
          end
        end
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Read and clear issue
  // --------------------------------------------------------------------------
  // Each row is read in the first cycle of a round and written back as zero
  // in the second.
  reg                      read_active_reg;
  reg                      read_half_reg;
  reg  [       ADDR_W-1:0] read_group_reg;
  reg  [        PAIRS-1:0] read_remaining_reg;
  reg  [        PAIRS-1:0] clear_select_reg;
  reg                      read_clear_reg;
  reg  [ READ_LATENCY-1:0] read_pipe_reg;
  reg  [ READ_LATENCY-1:0] read_last_pipe_reg;
  reg  [              1:0] beat_reg;

  wire                     read_accept = s_read_valid && s_read_ready;
  wire [        PAIRS-1:0] read_select = read_remaining_reg & (~read_remaining_reg + 1'b1);
  wire                     read_last_row = (read_remaining_reg == read_select);
  wire [QUEUE_COUNT_W-1:0] queue_count;
  wire [QUEUE_COUNT_W-1:0] queue_claimed;
  wire                     queue_push = read_pipe_reg[READ_LATENCY-1];
  wire                     queue_valid;
  wire                     queue_pop;
  wire [          ROW_W:0] queue_data;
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

  wire read_word = read_active_reg && (phase_reg == PHASE_READ) &&
      (read_remaining_reg != {PAIRS{1'b0}}) && (queue_claimed < QUEUE_LIMIT);

  always @(posedge clk) begin
    if (rst) begin
      read_active_reg    <= 1'b0;
      read_remaining_reg <= {PAIRS{1'b0}};
      read_clear_reg     <= 1'b0;
      read_pipe_reg      <= {READ_LATENCY{1'b0}};
    end else begin
      read_clear_reg <= read_word;
      read_pipe_reg  <= {read_pipe_reg[READ_LATENCY-2:0], read_word};
      if (read_accept) begin
        read_active_reg    <= (read_member != {PAIRS{1'b0}});
        read_remaining_reg <= read_member;
      end else if (read_active_reg) begin
        if (read_word) begin
          read_remaining_reg <= read_remaining_reg & ~read_select;
        end
        if (beat_accept && final_beat && queue_data[ROW_W]) begin
          read_active_reg <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    read_last_pipe_reg <= {read_last_pipe_reg[READ_LATENCY-2:0], read_last_row};
    if (read_accept) begin
      read_half_reg  <= s_read_region;
      read_group_reg <= s_read_group;
    end
    if (read_word) begin
      clear_select_reg <= read_select;
    end
  end

  assign s_read_ready = !read_active_reg && !sweep_reg && !rst;
  assign read_busy    = read_active_reg;

  // --------------------------------------------------------------------------
  // Row queue and beat select
  // --------------------------------------------------------------------------
  hx_fifo #(
      .WIDTH  (ROW_W + 1),
      .DEPTH  (QUEUE_DEPTH),
      .USE_RAM(0)
  ) u_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(queue_push),
      .s_ready(queue_ready),
      .s_data ({read_last_pipe_reg[READ_LATENCY-1], half_rdata[read_half_reg]}),
      .m_valid(queue_valid),
      .m_ready(queue_pop),
      .m_data (queue_data),
      .count  (queue_count),
      .full   (queue_full),
      .empty  (queue_empty)
  );

  // Room is reserved before each read, so the queue never refuses a row
  wire unused_queue = &{1'b0, queue_ready, queue_full, queue_empty};

  assign queue_pop = beat_accept && final_beat;

  always @(posedge clk) begin
    if (rst || read_accept) begin
      beat_reg <= 2'd0;
    end else if (beat_accept) begin
      beat_reg <= beat_reg + 2'd1;
    end
  end

  // Count times 1,024 in each 32-bit field
  wire [BEAT_COUNTS_W-1:0] beat_counts = queue_data[beat_reg*BEAT_COUNTS_W+:BEAT_COUNTS_W];

  genvar field;
  generate
    for (field = 0; field < BEAT_COUNTS; field = field + 1) begin : g_field
      assign m_weight_data[field*`HX_WEIGHT_W+:`HX_WEIGHT_W] = {
        {(`HX_WEIGHT_W - COUNT_W - WEIGHT_SHIFT) {1'b0}},
        beat_counts[field*COUNT_W+:COUNT_W],
        {WEIGHT_SHIFT{1'b0}}
      };
    end
  endgenerate

  assign m_weight_valid = read_active_reg && queue_valid;
  assign m_weight_last  = final_beat && queue_data[ROW_W];

  // --------------------------------------------------------------------------
  // Half banks
  // --------------------------------------------------------------------------
  // Each half registers its request once here, and each bank registers it
  // again, so the address and enables reach the macros from local flops. The
  // sweep writes zero to every macro of both halves at once.
  genvar half;
  genvar bank;
  generate
    for (half = 0; half < 2; half = half + 1) begin : g_half
      localparam [0:0] HALF = half;
      wire              read_here = (read_half_reg == HALF);
      wire              sum_here = (sum_half_reg == HALF);
      wire              fetch_now = update_fetch && (fetch_half == HALF);

      reg  [ PAIRS-1:0] select;
      reg               we;
      reg               sum;
      reg  [ADDR_W-1:0] addr;
      reg  [ PAIRS-1:0] select_reg;
      reg               we_reg;
      reg               sum_reg;
      reg  [ADDR_W-1:0] addr_reg;

      // Request of this cycle
      always @(*) begin
        select = {PAIRS{1'b0}};
        we     = 1'b0;
        sum    = 1'b0;
        addr   = update_group_reg;
        if (sweep_reg) begin
          select = {PAIRS{1'b1}};
          we     = 1'b1;
          addr   = sweep_addr_reg;
        end else if (read_here && read_word) begin
          select = read_select;
          addr   = read_group_reg;
        end else if (read_here && read_clear_reg) begin
          select = clear_select_reg;
          we     = 1'b1;
          addr   = read_group_reg;
        end else if (fetch_now) begin
          select = fetch_select;
        end else if (sum_here && update_write) begin
          select = sum_select_reg;
          we     = 1'b1;
          sum    = 1'b1;
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          select_reg <= {PAIRS{1'b0}};
          we_reg     <= 1'b0;
          sum_reg    <= 1'b0;
        end else begin
          select_reg <= select;
          we_reg     <= we;
          sum_reg    <= sum;
        end
      end

      always @(posedge clk) begin
        addr_reg <= addr;
      end

      // Write data is the update sum or zero
      wire [ROW_W-1:0] wdata = update_sum_reg & {ROW_W{sum_reg}};

      for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
        localparam WIDTH = (bank == BANKS - 1) ? LAST_BANK_W : BANK_W;

        hx_wgt_bank #(
            .WIDTH(WIDTH),
            .PAIRS(PAIRS)
        ) u_bank (
            .clk   (clk),
            .rst   (rst),
            .select(select_reg),
            .we    (we_reg),
            .addr  (addr_reg),
            .wdata (wdata[bank*BANK_W+:WIDTH]),
            .rdata (half_rdata[half][bank*BANK_W+:WIDTH])
        );
      end
    end
  endgenerate

endmodule
