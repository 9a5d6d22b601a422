// ============================================================================
// hx_lta_issue.v : issue queue, hazard tracker and frame completion
// ============================================================================
`default_nettype none
`include "hx_defs.vh"

module hx_lta_issue #(
    parameter NUM_ENG       = `HX_BUILD_NUM_ENG,
    parameter CB_SLOTS      = 8,
    parameter TRACK_ENTRIES = 32,
    parameter RDB_BEATS     = 192,
    // Burst address width, derived
    parameter BURST_W       = `HX_AXI_ADDR_W - $clog2(`HX_RMW_BURST_BEATS * `HX_BEAT_BYTES)
) (
    input  wire                                         clk,
    input  wire                                         rst,
    // Completed bursts from the packers
    input  wire [                          NUM_ENG-1:0] s_cmp_valid,
    output wire [                          NUM_ENG-1:0] s_cmp_ready,
    input  wire [                  NUM_ENG*BURST_W-1:0] s_cmp_burst,
    input  wire [                          NUM_ENG-1:0] s_cmp_first,
    input  wire [                          NUM_ENG-1:0] s_cmp_frame_set,
    input  wire [                          NUM_ENG-1:0] s_cmp_frame_end,
    input  wire [         NUM_ENG*$clog2(CB_SLOTS)-1:0] s_cmp_slot,
    input  wire [                          NUM_ENG-1:0] s_cmp_region,
    input  wire [                NUM_ENG*`HX_SUB_W-1:0] s_cmp_sub,
    input  wire [              NUM_ENG*`HX_GROUP_W-1:0] s_cmp_group,
    // Skipped frames counted by the packers
    input  wire [                          NUM_ENG-1:0] s_skip,
    input  wire [                          NUM_ENG-1:0] s_skip_set,
    // Frame state
    output wire [                                  1:0] done_frame,
    output wire                                         frame_done,
    // RMW read address register
    output wire                                         m_rmw_ar_valid,
    input  wire                                         m_rmw_ar_ready,
    output wire [                          BURST_W-1:0] m_rmw_ar_burst,
    // Next tracker entry for the add path
    output wire                                         m_write_valid,
    input  wire                                         m_write_ready,
    output wire [                          BURST_W-1:0] m_write_burst,
    output wire                                         m_write_first,
    output wire [((NUM_ENG>1)?$clog2(NUM_ENG) : 1)-1:0] m_write_engine,
    output wire [                 $clog2(CB_SLOTS)-1:0] m_write_slot,
    output wire                                         m_write_region,
    output wire [                        `HX_SUB_W-1:0] m_write_sub,
    output wire [                      `HX_GROUP_W-1:0] m_write_group,
    output wire [            $clog2(TRACK_ENTRIES)-1:0] m_write_entry,
    // Read data buffer beats consumed by the add path
    input  wire                                         rdb_release,
    // Write response and memory errors
    input  wire                                         b_valid,
    input  wire                                         b_error,
    input  wire                                         rmw_error_valid,
    input  wire [            $clog2(TRACK_ENTRIES)-1:0] rmw_error_entry,
    output wire                                         err_valid,
    output wire                                         err_region,
    output wire [                        `HX_SUB_W-1:0] err_sub,
    // Status
    output wire                                         busy
);

  // --------------------------------------------------------------------------
  // Widths and descriptor fields
  // --------------------------------------------------------------------------
  localparam SLOT_W = $clog2(CB_SLOTS);
  localparam ENG_W = (NUM_ENG > 1) ? $clog2(NUM_ENG) : 1;
  localparam QUEUE_DEPTH = NUM_ENG * CB_SLOTS;
  localparam TRACK_W = $clog2(TRACK_ENTRIES);
  localparam TRACK_COUNT_W = TRACK_W + 1;
  localparam RES_W = $clog2(RDB_BEATS + 1) + 1;
  localparam OUT_W = $clog2(QUEUE_DEPTH + TRACK_ENTRIES + 1) + 1;
  localparam END_W = $clog2(NUM_ENG + 1);
  localparam [END_W-1:0] ALL_ENGINES = NUM_ENG;
  localparam [RES_W-1:0] BURST_BEATS = `HX_RMW_BURST_BEATS;
  localparam [RES_W-1:0] RDB_LIMIT = RDB_BEATS;
  localparam [TRACK_COUNT_W-1:0] TRACK_FULL = TRACK_ENTRIES;

  // Descriptor: {burst, first, frame set, frame end, engine, slot, subarray, region, group}
  localparam GROUP_LSB = 0;
  localparam REGION_LSB = GROUP_LSB + `HX_GROUP_W;
  localparam SUB_LSB = REGION_LSB + 1;
  localparam SLOT_LSB = SUB_LSB + `HX_SUB_W;
  localparam ENGINE_LSB = SLOT_LSB + SLOT_W;
  localparam END_LSB = ENGINE_LSB + ENG_W;
  localparam SET_LSB = END_LSB + 1;
  localparam FIRST_LSB = SET_LSB + 1;
  localparam BURST_LSB = FIRST_LSB + 1;
  localparam DESC_W = BURST_LSB + BURST_W;

  // --------------------------------------------------------------------------
  // Completion arbiter, round robin
  // --------------------------------------------------------------------------
  reg     [ ENG_W-1:0] last_grant_reg;
  reg     [ ENG_W-1:0] grant;
  reg                  grant_valid;
  reg     [DESC_W-1:0] push_desc;
  wire                 queue_ready;
  wire                 push = grant_valid && queue_ready;

  integer              step;
  integer              candidate_engine;

  always @(*) begin
    grant       = last_grant_reg;
    grant_valid = 1'b0;
    for (step = 1; step <= NUM_ENG; step = step + 1) begin
      candidate_engine = {{(32 - ENG_W) {1'b0}}, last_grant_reg} + step;
      if (candidate_engine >= NUM_ENG) begin
        candidate_engine = candidate_engine - NUM_ENG;
      end
      if (!grant_valid && s_cmp_valid[candidate_engine[ENG_W-1:0]]) begin
        grant_valid = 1'b1;
        grant       = candidate_engine[ENG_W-1:0];
      end
    end
  end

  integer source;

  // Granted completion, selected without an index past the last engine
  always @(*) begin
    push_desc = {DESC_W{1'b0}};
    for (source = 0; source < NUM_ENG; source = source + 1) begin
      if (grant == source[ENG_W-1:0]) begin
        push_desc[BURST_LSB+:BURST_W] = s_cmp_burst[source*BURST_W+:BURST_W];
        push_desc[FIRST_LSB] = s_cmp_first[source];
        push_desc[SET_LSB] = s_cmp_frame_set[source];
        push_desc[END_LSB] = s_cmp_frame_end[source];
        push_desc[ENGINE_LSB+:ENG_W] = grant;
        push_desc[SLOT_LSB+:SLOT_W] = s_cmp_slot[source*SLOT_W+:SLOT_W];
        push_desc[REGION_LSB] = s_cmp_region[source];
        push_desc[SUB_LSB+:`HX_SUB_W] = s_cmp_sub[source*`HX_SUB_W+:`HX_SUB_W];
        push_desc[GROUP_LSB+:`HX_GROUP_W] = s_cmp_group[source*`HX_GROUP_W+:`HX_GROUP_W];
      end
    end
  end

  genvar engine_index;
  generate
    for (engine_index = 0; engine_index < NUM_ENG; engine_index = engine_index + 1) begin : g_ready
      assign s_cmp_ready[engine_index] = push && (grant == engine_index);
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      last_grant_reg <= {ENG_W{1'b0}};
    end else if (push) begin
      last_grant_reg <= grant;
    end
  end

  // --------------------------------------------------------------------------
  // Issue queue
  // --------------------------------------------------------------------------
  wire                         queue_valid;
  wire                         queue_pop;
  wire [           DESC_W-1:0] queue_desc;
  wire [$clog2(QUEUE_DEPTH):0] unused_queue_count;
  wire                         unused_queue_full;
  wire                         queue_empty;

  hx_fifo #(
      .WIDTH  (DESC_W),
      .DEPTH  (QUEUE_DEPTH),
      .USE_RAM(0)
  ) u_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(grant_valid),
      .s_ready(queue_ready),
      .s_data (push_desc),
      .m_valid(queue_valid),
      .m_ready(queue_pop),
      .m_data (queue_desc),
      .count  (unused_queue_count),
      .full   (unused_queue_full),
      .empty  (queue_empty)
  );

  // --------------------------------------------------------------------------
  // Candidate and compare stage
  // --------------------------------------------------------------------------
  reg cand_valid_reg;
  reg [DESC_W-1:0] cand_desc_reg;
  reg cand_checked_reg;
  reg cand_hit_reg;
  reg rmw_ar_valid_reg;
  reg [BURST_W-1:0] rmw_ar_burst_reg;
  reg [RES_W-1:0] reserved_reg;
  reg [TRACK_COUNT_W-1:0] track_count_reg;

  wire [BURST_W-1:0] cand_burst = cand_desc_reg[BURST_LSB+:BURST_W];
  wire cand_first = cand_desc_reg[FIRST_LSB];
  wire read_room = !rmw_ar_valid_reg && (reserved_reg + BURST_BEATS <= RDB_LIMIT);
  wire               issue = cand_valid_reg && cand_checked_reg && !cand_hit_reg &&
      (track_count_reg != TRACK_FULL) && (cand_first || read_room);
  wire load = queue_valid && (!cand_valid_reg || issue);

  assign queue_pop = load;

  // Every valid entry is compared in parallel; no entry is searched
  reg     [TRACK_ENTRIES-1:0] track_valid_reg;
  reg     [      BURST_W-1:0] track_burst_reg [0:TRACK_ENTRIES-1];
  reg                         match;
  integer                     entry;

  always @(*) begin
    match = 1'b0;
    for (entry = 0; entry < TRACK_ENTRIES; entry = entry + 1) begin
      if (track_valid_reg[entry] && (track_burst_reg[entry] == cand_burst)) begin
        match = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      cand_valid_reg   <= 1'b0;
      cand_checked_reg <= 1'b0;
      cand_hit_reg     <= 1'b0;
    end else if (load) begin
      cand_valid_reg   <= 1'b1;
      cand_checked_reg <= 1'b0;
    end else if (issue) begin
      cand_valid_reg   <= 1'b0;
      cand_checked_reg <= 1'b0;
    end else if (cand_valid_reg) begin
      cand_checked_reg <= 1'b1;
      cand_hit_reg     <= match;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      cand_desc_reg <= queue_desc;
    end
  end

  // --------------------------------------------------------------------------
  // RMW read address register and read data reservation
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      rmw_ar_valid_reg <= 1'b0;
    end else if (issue && !cand_first) begin
      rmw_ar_valid_reg <= 1'b1;
    end else if (m_rmw_ar_ready) begin
      rmw_ar_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (issue && !cand_first) begin
      rmw_ar_burst_reg <= cand_burst;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      reserved_reg <= {RES_W{1'b0}};
    end else begin
      reserved_reg <= reserved_reg + ((issue && !cand_first) ? BURST_BEATS : {RES_W{1'b0}}) -
          {{(RES_W - 1) {1'b0}}, rdb_release};
    end
  end

  assign m_rmw_ar_valid = rmw_ar_valid_reg;
  assign m_rmw_ar_burst = rmw_ar_burst_reg;

  // --------------------------------------------------------------------------
  // Tracker ring: tail allocates, write feeds the add path, head retires
  // --------------------------------------------------------------------------
  localparam INFO_W = DESC_W - BURST_W;

  reg  [       INFO_W-1:0] track_info_reg                               [0:TRACK_ENTRIES-1];
  reg  [      TRACK_W-1:0] track_tail_reg;
  reg  [      TRACK_W-1:0] track_write_reg;
  reg  [      TRACK_W-1:0] track_head_reg;
  reg  [TRACK_COUNT_W-1:0] track_pending_reg;
  reg                      b_valid_reg;

  wire                     write_take = m_write_valid && m_write_ready;
  wire                     retire = b_valid_reg;
  wire [       INFO_W-1:0] head_info = track_info_reg[track_head_reg];
  wire [       INFO_W-1:0] write_info = track_info_reg[track_write_reg];

  always @(posedge clk) begin
    if (rst) begin
      b_valid_reg <= 1'b0;
    end else begin
      b_valid_reg <= b_valid;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      track_valid_reg   <= {TRACK_ENTRIES{1'b0}};
      track_tail_reg    <= {TRACK_W{1'b0}};
      track_write_reg   <= {TRACK_W{1'b0}};
      track_head_reg    <= {TRACK_W{1'b0}};
      track_count_reg   <= {TRACK_COUNT_W{1'b0}};
      track_pending_reg <= {TRACK_COUNT_W{1'b0}};
    end else begin
      if (issue) begin
        track_valid_reg[track_tail_reg] <= 1'b1;
        track_tail_reg                  <= track_tail_reg + 1'b1;
      end
      if (retire) begin
        track_valid_reg[track_head_reg] <= 1'b0;
        track_head_reg                  <= track_head_reg + 1'b1;
      end
      if (write_take) begin
        track_write_reg <= track_write_reg + 1'b1;
      end
      if (issue && !retire) begin
        track_count_reg <= track_count_reg + 1'b1;
      end else if (retire && !issue) begin
        track_count_reg <= track_count_reg - 1'b1;
      end
      if (issue && !write_take) begin
        track_pending_reg <= track_pending_reg + 1'b1;
      end else if (write_take && !issue) begin
        track_pending_reg <= track_pending_reg - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      track_burst_reg[track_tail_reg] <= cand_burst;
      track_info_reg[track_tail_reg]  <= cand_desc_reg[INFO_W-1:0];
    end
  end

  assign m_write_valid  = (track_pending_reg != {TRACK_COUNT_W{1'b0}});
  assign m_write_burst  = track_burst_reg[track_write_reg];
  assign m_write_first  = write_info[FIRST_LSB];
  assign m_write_engine = write_info[ENGINE_LSB+:ENG_W];
  assign m_write_slot   = write_info[SLOT_LSB+:SLOT_W];
  assign m_write_region = write_info[REGION_LSB];
  assign m_write_sub    = write_info[SUB_LSB+:`HX_SUB_W];
  assign m_write_group  = write_info[GROUP_LSB+:`HX_GROUP_W];
  assign m_write_entry  = track_write_reg;

  // --------------------------------------------------------------------------
  // Memory errors by region, reported as each entry retires
  // --------------------------------------------------------------------------
  // An entry collects the errors of its RMW read beats and of its write
  // response, so the region is known and the report comes one cycle after the
  // retire, ahead of the frame_done that the retire can cause.
  reg [TRACK_ENTRIES-1:0] track_error_reg;
  reg                     b_error_reg;
  reg                     err_valid_reg;
  reg                     err_region_reg;
  reg [    `HX_SUB_W-1:0] err_sub_reg;

  always @(posedge clk) begin
    if (rst) begin
      track_error_reg <= {TRACK_ENTRIES{1'b0}};
      b_error_reg     <= 1'b0;
      err_valid_reg   <= 1'b0;
    end else begin
      if (issue) begin
        track_error_reg[track_tail_reg] <= 1'b0;
      end
      if (rmw_error_valid) begin
        track_error_reg[rmw_error_entry] <= 1'b1;
      end
      b_error_reg   <= b_valid && b_error;
      err_valid_reg <= retire && (b_error_reg || track_error_reg[track_head_reg]);
    end
  end

  always @(posedge clk) begin
    if (retire) begin
      err_region_reg <= head_info[REGION_LSB];
      err_sub_reg    <= head_info[SUB_LSB+:`HX_SUB_W];
    end
  end

  assign err_valid  = err_valid_reg;
  assign err_region = err_region_reg;
  assign err_sub    = err_sub_reg;

  // --------------------------------------------------------------------------
  // Frame counter sets and done frame
  // --------------------------------------------------------------------------
  reg [OUT_W-1:0] out_count_reg[0:1];
  reg [END_W-1:0] end_count_reg[0:1];
  reg [1:0] done_frame_reg;
  reg frame_done_reg;

  wire push_set = push_desc[SET_LSB];
  wire push_end = push_desc[END_LSB];
  wire retire_set = head_info[SET_LSB];
  wire done_set = done_frame_reg[0];
  wire             complete = (end_count_reg[done_set] == ALL_ENGINES) &&
      (out_count_reg[done_set] == {OUT_W{1'b0}});

  // Skips of one cycle, counted per set
  reg [END_W-1:0] skip_ends[0:1];

  integer set_index;
  integer skip_set;
  integer skip_engine;

  always @(*) begin
    for (skip_set = 0; skip_set < 2; skip_set = skip_set + 1) begin
      skip_ends[skip_set] = {END_W{1'b0}};
      for (skip_engine = 0; skip_engine < NUM_ENG; skip_engine = skip_engine + 1) begin
        if (s_skip[skip_engine] && (s_skip_set[skip_engine] == skip_set[0])) begin
          skip_ends[skip_set] = skip_ends[skip_set] + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      for (set_index = 0; set_index < 2; set_index = set_index + 1) begin
        out_count_reg[set_index] <= {OUT_W{1'b0}};
        end_count_reg[set_index] <= {END_W{1'b0}};
      end
      done_frame_reg <= 2'd0;
      frame_done_reg <= 1'b0;
    end else begin
      for (set_index = 0; set_index < 2; set_index = set_index + 1) begin
        out_count_reg[set_index] <= out_count_reg[set_index] +
            {{(OUT_W - 1) {1'b0}}, push && (push_set == set_index[0])} -
            {{(OUT_W - 1) {1'b0}}, retire && (retire_set == set_index[0])};
        if (complete && (done_set == set_index[0])) begin
          end_count_reg[set_index] <= {END_W{1'b0}};
        end else begin
          end_count_reg[set_index] <= end_count_reg[set_index] + skip_ends[set_index] +
              {{(END_W - 1) {1'b0}}, push && push_end && (push_set == set_index[0])};
        end
      end
      if (complete) begin
        done_frame_reg <= done_frame_reg + 1'b1;
      end
      frame_done_reg <= complete;
    end
  end

  assign done_frame = done_frame_reg;
  assign frame_done = frame_done_reg;

  // --------------------------------------------------------------------------
  // Status
  // --------------------------------------------------------------------------
  // A frame whose bursts have all retired is still busy until its frame_done
  assign busy = !queue_empty || cand_valid_reg || rmw_ar_valid_reg || b_valid_reg ||
      (track_count_reg != {TRACK_COUNT_W{1'b0}}) || frame_done_reg ||
      (end_count_reg[0] != {END_W{1'b0}}) || (end_count_reg[1] != {END_W{1'b0}});

endmodule

`default_nettype wire
