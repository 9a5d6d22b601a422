// ============================================================================
// hx_lta_issue_formal.sv : formal harness of the hx_lta issue and tracker
// ============================================================================
`include "hx_defs.vh"

module hx_lta_issue_formal #(
    parameter NUM_ENG       = 2,
    parameter CB_SLOTS      = 2,
    parameter TRACK_ENTRIES = 2,
    parameter RDB_BEATS     = 16,
    parameter BURST_W       = 2
) (
    input wire                                clk,
    input wire                                rst,
    input wire [                 NUM_ENG-1:0] s_cmp_valid,
    input wire [         NUM_ENG*BURST_W-1:0] s_cmp_burst,
    input wire [                 NUM_ENG-1:0] s_cmp_first,
    input wire [                 NUM_ENG-1:0] s_cmp_frame_end,
    input wire [NUM_ENG*$clog2(CB_SLOTS)-1:0] s_cmp_slot,
    input wire [                 NUM_ENG-1:0] s_cmp_region,
    input wire [     NUM_ENG*`HX_GROUP_W-1:0] s_cmp_group,
    input wire                                m_rmw_ar_ready,
    input wire                                m_write_ready,
    input wire                                rdb_release,
    input wire                                b_valid,
    input wire                                b_error,
    input wire                                rmw_error_valid,
    input wire [   $clog2(TRACK_ENTRIES)-1:0] rmw_error_entry,
    input wire [                         4:0] pick_i,
    input wire [                         4:0] pick_j
);

  localparam ENG_W = (NUM_ENG > 1) ? $clog2(NUM_ENG) : 1;
  localparam COUNT_W = 5;

  // --------------------------------------------------------------------------
  // Unit under proof
  // --------------------------------------------------------------------------
  wire [         NUM_ENG-1:0] s_cmp_ready;
  wire [         NUM_ENG-1:0] frame_set;
  wire [                 1:0] done_frame;
  wire                        frame_done;
  wire                        m_rmw_ar_valid;
  wire [         BURST_W-1:0] m_rmw_ar_burst;
  wire                        m_write_valid;
  wire [         BURST_W-1:0] m_write_burst;
  wire                        m_write_first;
  wire [           ENG_W-1:0] m_write_engine;
  wire [$clog2(CB_SLOTS)-1:0] m_write_slot;
  wire                        m_write_region;
  wire [     `HX_GROUP_W-1:0] m_write_group;
  wire                        busy;

  hx_lta_issue #(
      .NUM_ENG      (NUM_ENG),
      .CB_SLOTS     (CB_SLOTS),
      .TRACK_ENTRIES(TRACK_ENTRIES),
      .RDB_BEATS    (RDB_BEATS),
      .BURST_W      (BURST_W)
  ) u_issue (
      .clk            (clk),
      .rst            (rst),
      .s_cmp_valid    (s_cmp_valid),
      .s_cmp_ready    (s_cmp_ready),
      .s_cmp_burst    (s_cmp_burst),
      .s_cmp_first    (s_cmp_first),
      .s_cmp_frame_set(frame_set),
      .s_cmp_frame_end(s_cmp_frame_end),
      .s_cmp_slot     (s_cmp_slot),
      .s_cmp_region   (s_cmp_region),
      .s_cmp_sub      ({NUM_ENG * `HX_SUB_W{1'b0}}),
      .s_skip         ({NUM_ENG{1'b0}}),
      .s_skip_set     ({NUM_ENG{1'b0}}),
      .s_cmp_group    (s_cmp_group),
      .done_frame     (done_frame),
      .frame_done     (frame_done),
      .m_rmw_ar_valid (m_rmw_ar_valid),
      .m_rmw_ar_ready (m_rmw_ar_ready),
      .m_rmw_ar_burst (m_rmw_ar_burst),
      .m_write_valid  (m_write_valid),
      .m_write_ready  (m_write_ready),
      .m_write_burst  (m_write_burst),
      .m_write_first  (m_write_first),
      .m_write_engine (m_write_engine),
      .m_write_slot   (m_write_slot),
      .m_write_region (m_write_region),
      .m_write_sub    (),
      .m_write_group  (m_write_group),
      .m_write_entry  (),
      .rdb_release    (rdb_release),
      .b_valid        (b_valid),
      .b_error        (b_error),
      .rmw_error_valid(rmw_error_valid),
      .rmw_error_entry(rmw_error_entry),
      .err_valid      (),
      .err_region     (),
      .err_sub        (),
      .busy           (busy)
  );

  // --------------------------------------------------------------------------
  // Environment counters
  // --------------------------------------------------------------------------
  reg                     started_reg = 1'b0;
  reg     [  COUNT_W-1:0] push_count_reg;
  reg     [  COUNT_W-1:0] rmw_push_count_reg;
  reg     [  COUNT_W-1:0] ar_count_reg;
  reg     [  COUNT_W-1:0] take_count_reg;
  reg     [  COUNT_W-1:0] rmw_take_count_reg;
  reg     [  COUNT_W-1:0] b_count_reg;
  reg     [  COUNT_W-1:0] done_count_reg;
  reg     [COUNT_W+3-1:0] release_count_reg;
  reg     [  COUNT_W-1:0] engine_frame_reg                           [0:NUM_ENG-1];
  reg     [  COUNT_W-1:0] slowest_frame;

  wire                    ar_fire = m_rmw_ar_valid && m_rmw_ar_ready;
  wire                    take = m_write_valid && m_write_ready;
  wire    [  NUM_ENG-1:0] push = s_cmp_valid & s_cmp_ready;
  integer                 e;

  always @(*) begin
    slowest_frame = engine_frame_reg[0];
    for (e = 1; e < NUM_ENG; e = e + 1) begin
      if (engine_frame_reg[e] < slowest_frame) slowest_frame = engine_frame_reg[e];
    end
  end

  genvar engine;
  generate
    for (engine = 0; engine < NUM_ENG; engine = engine + 1) begin : g_set
      assign frame_set[engine] = engine_frame_reg[engine][0];
    end
  endgenerate

  always @(posedge clk) begin
    started_reg <= 1'b1;
    if (rst) begin
      push_count_reg     <= 0;
      rmw_push_count_reg <= 0;
      ar_count_reg       <= 0;
      take_count_reg     <= 0;
      rmw_take_count_reg <= 0;
      b_count_reg        <= 0;
      done_count_reg     <= 0;
      release_count_reg  <= 0;
      for (e = 0; e < NUM_ENG; e = e + 1) engine_frame_reg[e] <= 0;
    end else begin
      // One push a cycle at most, from the arbiter
      if (|push) begin
        push_count_reg <= push_count_reg + 1'b1;
        for (e = 0; e < NUM_ENG; e = e + 1) begin
          if (push[e] && !s_cmp_first[e]) rmw_push_count_reg <= rmw_push_count_reg + 1'b1;
          if (push[e] && s_cmp_frame_end[e]) engine_frame_reg[e] <= engine_frame_reg[e] + 1'b1;
        end
      end
      if (ar_fire) ar_count_reg <= ar_count_reg + 1'b1;
      if (take) take_count_reg <= take_count_reg + 1'b1;
      if (take && !m_write_first) rmw_take_count_reg <= rmw_take_count_reg + 1'b1;
      if (b_valid) b_count_reg <= b_count_reg + 1'b1;
      if (frame_done) done_count_reg <= done_count_reg + 1'b1;
      if (rdb_release) release_count_reg <= release_count_reg + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Environment rules
  // --------------------------------------------------------------------------
  reg [NUM_ENG-1:0] hold_reg;
  reg [NUM_ENG*BURST_W-1:0] hold_burst_reg;
  reg [NUM_ENG-1:0] hold_first_reg;
  reg [NUM_ENG-1:0] hold_end_reg;

  always @(posedge clk) begin
    hold_reg       <= s_cmp_valid & ~s_cmp_ready & {NUM_ENG{!rst}};
    hold_burst_reg <= s_cmp_burst;
    hold_first_reg <= s_cmp_first;
    hold_end_reg   <= s_cmp_frame_end;
  end

  always @(*) begin
    if (!started_reg) assume (rst);
    if (started_reg) assume (!rst);
    for (e = 0; e < NUM_ENG; e = e + 1) begin
      // A completion stays until it is taken
      if (hold_reg[e]) begin
        assume (s_cmp_valid[e]);
        assume (s_cmp_burst[e*BURST_W+:BURST_W] == hold_burst_reg[e*BURST_W+:BURST_W]);
        assume (s_cmp_first[e] == hold_first_reg[e]);
        assume (s_cmp_frame_end[e] == hold_end_reg[e]);
      end
      // Frame barrier and frame window of the packers
      if (s_cmp_valid[e]) begin
        assume (engine_frame_reg[e] == slowest_frame);
        assume (engine_frame_reg[e] < done_count_reg + 2);
      end
    end
    // A write starts only with its read data, which needs its read address
    if (take && !m_write_first) assume (rmw_take_count_reg < ar_count_reg);
    // Read data leaves the buffer only after it was read
    if (rdb_release) assume (release_count_reg < {ar_count_reg, 3'b000});
    // A response needs an outstanding write
    if (b_valid) assume (b_count_reg < take_count_reg);
    // Counters stay below their wrap
    assume (push_count_reg < 5'd30);
    // Fields that only ride along are fixed
    assume (s_cmp_slot == {(NUM_ENG * $clog2(CB_SLOTS)) {1'b0}});
    assume (s_cmp_region == {NUM_ENG{1'b0}});
    assume (s_cmp_group == {(NUM_ENG * `HX_GROUP_W) {1'b0}});
  end

  // --------------------------------------------------------------------------
  // Two chosen pushes, I before J
  // --------------------------------------------------------------------------
  reg [COUNT_W-1:0] pick_i_reg;
  reg [COUNT_W-1:0] pick_j_reg;

  always @(posedge clk) begin
    pick_i_reg <= pick_i;
    pick_j_reg <= pick_j;
  end

  // The picks are free in the first cycle and constant after it
  always @(*) begin
    if (started_reg) begin
      assume (pick_i == pick_i_reg);
      assume (pick_j == pick_j_reg);
    end
  end

  reg               i_seen_reg;
  reg [BURST_W-1:0] i_burst_reg;
  reg [COUNT_W-1:0] i_frame_reg;
  reg               j_seen_reg;
  reg [BURST_W-1:0] j_burst_reg;
  reg               j_first_reg;
  reg [COUNT_W-1:0] j_rmw_index_reg;

  reg [BURST_W-1:0] push_burst;
  reg               push_first;
  reg [COUNT_W-1:0] push_frame;

  always @(*) begin
    assume (pick_i < pick_j);
    push_burst = {BURST_W{1'b0}};
    push_first = 1'b0;
    push_frame = {COUNT_W{1'b0}};
    for (e = 0; e < NUM_ENG; e = e + 1) begin
      if (push[e]) begin
        push_burst = s_cmp_burst[e*BURST_W+:BURST_W];
        push_first = s_cmp_first[e];
        push_frame = engine_frame_reg[e];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      i_seen_reg <= 1'b0;
      j_seen_reg <= 1'b0;
    end else if (|push) begin
      if (push_count_reg == pick_i) begin
        i_seen_reg  <= 1'b1;
        i_burst_reg <= push_burst;
        i_frame_reg <= push_frame;
      end
      if (push_count_reg == pick_j) begin
        j_seen_reg      <= 1'b1;
        j_burst_reg     <= push_burst;
        j_first_reg     <= push_first;
        j_rmw_index_reg <= rmw_push_count_reg;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (started_reg && !rst) begin
      // At most one completion enters the queue a cycle
      assert ((push & (push - 1'b1)) == {NUM_ENG{1'b0}});

      // Writes leave in push order, so responses retire pushes in order
      if (take && i_seen_reg && take_count_reg == pick_i) assert (m_write_burst == i_burst_reg);

      // No RMW read of a burst while an earlier write of its address is unacknowledged
      if (ar_fire && i_seen_reg && j_seen_reg && !j_first_reg && ar_count_reg == j_rmw_index_reg &&
          i_burst_reg == j_burst_reg) begin
        assert (m_rmw_ar_burst == j_burst_reg);
        assert (b_count_reg > pick_i);
      end

      // frame_done only after every write of the frame has its response
      if (frame_done && i_seen_reg && done_count_reg == i_frame_reg) assert (b_count_reg > pick_i);
      if (frame_done) assert (done_count_reg < slowest_frame);
    end
  end

endmodule
