// ============================================================================
// hx_lta_checker.sv : hx_lta AXI rules, hazard and frame order
// ============================================================================
`include "hx_defs.vh"

module hx_lta_checker #(
    parameter NUM_ENG     = `HX_BUILD_NUM_ENG,
    parameter WRITE_DEPTH = 512,
    parameter BURST_DEPTH = 512,
    parameter FRAME_SLOTS = 64
) (
    input logic                              clk,
    input logic                              rst,
    input logic [               NUM_ENG-1:0] s_drain_valid,
    input logic [               NUM_ENG-1:0] s_drain_ready,
    input logic [     NUM_ENG*`HX_LTA_W-1:0] s_drain_re,
    input logic [     NUM_ENG*`HX_LTA_W-1:0] s_drain_im,
    input logic [NUM_ENG*`HX_CELL_IDX_W-1:0] s_drain_cell,
    input logic [    NUM_ENG*`HX_UTAG_W-1:0] s_drain_tag,
    input logic [               NUM_ENG-1:0] s_drain_last,
    input logic [               NUM_ENG-1:0] drain_reserve,
    input logic [               NUM_ENG-1:0] drain_room,
    input logic [               NUM_ENG-1:0] frame_skip,
    input logic [             2*NUM_ENG-1:0] frame_skip_units,
    input logic [        `HX_AXI_ADDR_W-1:0] region0_base,
    input logic [        `HX_AXI_ADDR_W-1:0] region1_base,
    input logic                              frame_done,
    input logic                              sat_event,
    input logic                              sat_region,
    input logic [             `HX_SUB_W-1:0] sat_sub,
    input logic [           `HX_GROUP_W-1:0] sat_group,
    input logic                              s_rd_valid,
    input logic                              s_rd_ready,
    input logic [        `HX_AXI_ADDR_W-1:0] s_rd_addr,
    input logic [                       7:0] s_rd_len,
    input logic                              m_rd_valid,
    input logic [        `HX_AXI_DATA_W-1:0] m_rd_data,
    input logic                              m_rd_last,
    input logic                              m_rd_error,
    input logic                              err_valid,
    input logic                              err_region,
    input logic [             `HX_SUB_W-1:0] err_sub,
    input logic [                       2:0] mem_errors,
    input logic                              idle,
    input logic [          `HX_AXI_ID_W-1:0] m_axi_awid,
    input logic [        `HX_AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic [                       7:0] m_axi_awlen,
    input logic [                       2:0] m_axi_awsize,
    input logic [                       1:0] m_axi_awburst,
    input logic                              m_axi_awlock,
    input logic [                       3:0] m_axi_awcache,
    input logic [                       2:0] m_axi_awprot,
    input logic                              m_axi_awvalid,
    input logic                              m_axi_awready,
    input logic [        `HX_AXI_DATA_W-1:0] m_axi_wdata,
    input logic [        `HX_AXI_STRB_W-1:0] m_axi_wstrb,
    input logic                              m_axi_wlast,
    input logic                              m_axi_wvalid,
    input logic                              m_axi_wready,
    input logic [          `HX_AXI_ID_W-1:0] m_axi_bid,
    input logic [                       1:0] m_axi_bresp,
    input logic                              m_axi_bvalid,
    input logic                              m_axi_bready,
    input logic [          `HX_AXI_ID_W-1:0] m_axi_arid,
    input logic [        `HX_AXI_ADDR_W-1:0] m_axi_araddr,
    input logic [                       7:0] m_axi_arlen,
    input logic [                       2:0] m_axi_arsize,
    input logic [                       1:0] m_axi_arburst,
    input logic                              m_axi_arlock,
    input logic [                       3:0] m_axi_arcache,
    input logic [                       2:0] m_axi_arprot,
    input logic                              m_axi_arvalid,
    input logic                              m_axi_arready,
    input logic [          `HX_AXI_ID_W-1:0] m_axi_rid,
    input logic [        `HX_AXI_DATA_W-1:0] m_axi_rdata,
    input logic [                       1:0] m_axi_rresp,
    input logic                              m_axi_rlast,
    input logic                              m_axi_rvalid,
    input logic                              m_axi_rready
);

  // Checks wait until a reset has been seen at two edges, because state is
  // random before it.
  logic [1:0] reset_history;
  wire reset_seen = reset_history[1];

  initial reset_history = '0;

  always @(posedge clk) begin
    reset_history <= {reset_history[0], reset_history[0] | rst};
  end

  localparam int ADDR_W = `HX_AXI_ADDR_W;
  localparam int BURST_BYTES = `HX_RMW_BURST_BEATS * `HX_BEAT_BYTES;
  localparam int BURST_LSB = $clog2(BURST_BYTES);
  localparam int CELLS_PER_BURST = `HX_RMW_BURST_BEATS * `HX_CELLS_PER_BEAT;
  localparam int WORD_BYTES = `HX_WORD_W / 8;
  localparam int PAGE_BYTES = 4096;
  localparam logic [3:0] AXI_CACHE = 4'b0011;
  localparam int TILES_FULL = (NUM_ENG == `HX_LARGE_NUM_ENG) ? `HX_LARGE_TILES_FULL : `HX_SMALL_TILES_FULL;
  localparam int TILES_PAR = (NUM_ENG == `HX_LARGE_NUM_ENG) ? `HX_LARGE_TILES_PAR : `HX_SMALL_TILES_PAR;

  wire aw_fire = m_axi_awvalid && m_axi_awready;
  wire w_fire = m_axi_wvalid && m_axi_wready;
  wire b_fire = m_axi_bvalid && m_axi_bready;
  wire ar_fire = m_axi_arvalid && m_axi_arready;
  wire r_fire = m_axi_rvalid && m_axi_rready;

  // --------------------------------------------------------------------------
  // Handshakes
  // --------------------------------------------------------------------------
  hx_handshake_checker #(
      .WIDTH(`HX_AXI_ID_W + ADDR_W + 8 + 3 + 2 + 1 + 4 + 3)
  ) u_aw_handshake (
      .clk(clk),
      .rst(rst),
      .valid(m_axi_awvalid),
      .ready(m_axi_awready),
      .data({
        m_axi_awid,
        m_axi_awaddr,
        m_axi_awlen,
        m_axi_awsize,
        m_axi_awburst,
        m_axi_awlock,
        m_axi_awcache,
        m_axi_awprot
      })
  );

  hx_handshake_checker #(
      .WIDTH(`HX_AXI_DATA_W + `HX_AXI_STRB_W + 1)
  ) u_w_handshake (
      .clk  (clk),
      .rst  (rst),
      .valid(m_axi_wvalid),
      .ready(m_axi_wready),
      .data ({m_axi_wdata, m_axi_wstrb, m_axi_wlast})
  );

  hx_handshake_checker #(
      .WIDTH(`HX_AXI_ID_W + ADDR_W + 8 + 3 + 2 + 1 + 4 + 3)
  ) u_ar_handshake (
      .clk(clk),
      .rst(rst),
      .valid(m_axi_arvalid),
      .ready(m_axi_arready),
      .data({
        m_axi_arid,
        m_axi_araddr,
        m_axi_arlen,
        m_axi_arsize,
        m_axi_arburst,
        m_axi_arlock,
        m_axi_arcache,
        m_axi_arprot
      })
  );

  // Requester side, checked so that a testbench fault is not blamed on the unit
  hx_handshake_checker #(
      .WIDTH(ADDR_W + 8)
  ) u_rd_handshake (
      .clk  (clk),
      .rst  (rst),
      .valid(s_rd_valid),
      .ready(s_rd_ready),
      .data ({s_rd_addr, s_rd_len})
  );

  for (genvar e = 0; e < NUM_ENG; e++) begin : g_drain
    hx_handshake_checker #(
        .WIDTH(2 * `HX_LTA_W + `HX_CELL_IDX_W + `HX_UTAG_W + 1)
    ) u_drain_handshake (
        .clk(clk),
        .rst(rst),
        .valid(s_drain_valid[e]),
        .ready(s_drain_ready[e]),
        .data({
          s_drain_re[e*`HX_LTA_W+:`HX_LTA_W],
          s_drain_im[e*`HX_LTA_W+:`HX_LTA_W],
          s_drain_cell[e*`HX_CELL_IDX_W+:`HX_CELL_IDX_W],
          s_drain_tag[e*`HX_UTAG_W+:`HX_UTAG_W],
          s_drain_last[e]
        })
    );
  end

  // --------------------------------------------------------------------------
  // Drain credits
  // --------------------------------------------------------------------------
  // Per engine: the next cell of the drain in progress (0 when none) and
  // whether a reservation covers the cells still to come.
  logic [NUM_ENG-1:0][`HX_CELL_IDX_W-1:0] next_cell_reg;
  logic [NUM_ENG-1:0] covered_reg;

  for (genvar e = 0; e < NUM_ENG; e++) begin : g_credit
    wire accept = s_drain_valid[e] && s_drain_ready[e];
    wire in_progress = next_cell_reg[e] != '0;
    wire [`HX_CELL_IDX_W:0] unaccepted = (`HX_CELL_IDX_W + 1)'(`HX_CELLS_PER_TILE) -
        (`HX_CELL_IDX_W + 1)'(next_cell_reg[e]);
    wire covered = covered_reg[e] || (drain_reserve[e] && in_progress);

    always_ff @(posedge clk) begin
      if (rst) begin
        next_cell_reg[e] <= '0;
        covered_reg[e]   <= 1'b0;
      end else begin
        if (accept) next_cell_reg[e] <= s_drain_cell[e*`HX_CELL_IDX_W+:`HX_CELL_IDX_W] + 1'b1;
        if (accept && s_drain_last[e]) covered_reg[e] <= 1'b0;
        else if (drain_reserve[e] && in_progress) covered_reg[e] <= 1'b1;
      end
    end

    // Requester rules, checked so that a testbench fault is not blamed on the unit
    a_reserve_with_room :
    assert property (@(posedge clk) disable iff (rst || !reset_seen) drain_reserve[e] |-> drain_room[e])
    else $error("engine %0d: reservation without room", e);

    a_reserve_tail :
    assert property (@(posedge clk) disable iff (rst || !reset_seen)
        drain_reserve[e] && in_progress |-> unaccepted <= `HX_DRAIN_TAIL)
    else $error("engine %0d: reservation with more than the tail left", e);

    a_reserve_once :
    assert property (@(posedge clk) disable iff (rst || !reset_seen)
        drain_reserve[e] && in_progress |-> !covered_reg[e])
    else $error("engine %0d: second reservation in one drain", e);

    // Same rule as the hx_lta_pack proof
    a_covered_last_burst :
    assert property (@(posedge clk) disable iff (rst || !reset_seen)
        covered_reg[e] |-> next_cell_reg[e] > 8'd192)
    else $error("engine %0d: reservation covers a cell before the last burst", e);

    // A covered cell never sees ready low
    a_covered_ready :
    assert property (@(posedge clk) disable iff (rst || !reset_seen) covered |-> s_drain_ready[e])
    else $error("engine %0d: ready low for a reserved cell", e);
  end

  // --------------------------------------------------------------------------
  // Reset and ready rules
  // --------------------------------------------------------------------------
  a_reset_quiet :
  assert property (@(posedge clk) rst |-> !(m_axi_awvalid || m_axi_wvalid || m_axi_arvalid ||
                                            m_axi_bready || m_axi_rready || m_rd_valid ||
                                            s_rd_ready || (|s_drain_ready) || frame_done ||
                                            sat_event))
  else $error("valid or ready driven during reset");

  a_responses_ready :
  assert property (@(posedge clk) !rst |-> m_axi_rready && m_axi_bready)
  else $error("RREADY or BREADY low outside reset");

  // --------------------------------------------------------------------------
  // Fixed AXI fields
  // --------------------------------------------------------------------------
  a_aw_fields :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) m_axi_awvalid |->
      m_axi_awid == `HX_AXI_ID_RMW && m_axi_awlen == `HX_RMW_BURST_BEATS - 1 &&
      m_axi_awsize == `HX_AXI_SIZE_64B && m_axi_awburst == `HX_AXI_BURST_INCR &&
      !m_axi_awlock && m_axi_awcache == AXI_CACHE && m_axi_awprot == 3'd0 &&
      m_axi_awaddr[BURST_LSB-1:0] == '0)
  else $error("AW fields break the RMW burst rules");

  a_w_strobe :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) m_axi_wvalid |-> &m_axi_wstrb)
  else $error("WSTRB not all ones");

  a_ar_fields :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) m_axi_arvalid |->
      m_axi_arsize == `HX_AXI_SIZE_64B && m_axi_arburst == `HX_AXI_BURST_INCR &&
      !m_axi_arlock && m_axi_arcache == AXI_CACHE && m_axi_arprot == 3'd0 &&
      m_axi_araddr[5:0] == 6'd0 &&
      ({20'd0, m_axi_araddr[11:0]} + ({24'd0, m_axi_arlen} + 32'd1) * `HX_BEAT_BYTES <= PAGE_BYTES))
  else $error("AR fields break the burst rules");

  a_ar_rmw_burst :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) m_axi_arvalid && m_axi_arid == `HX_AXI_ID_RMW |->
      m_axi_arlen == `HX_RMW_BURST_BEATS - 1 && m_axi_araddr[BURST_LSB-1:0] == '0)
  else $error("RMW read is not one aligned burst");

  // --------------------------------------------------------------------------
  // Write beats
  // --------------------------------------------------------------------------
  logic [7:0] w_beat_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      w_beat_reg <= '0;
    end else if (w_fire) begin
      w_beat_reg <= m_axi_wlast ? 8'd0 : w_beat_reg + 8'd1;
    end
  end

  // Write data may lead its address by one burst at most
  int aw_count_reg;
  int w_count_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      aw_count_reg <= 0;
      w_count_reg  <= 0;
    end else begin
      if (aw_fire) aw_count_reg <= aw_count_reg + 1;
      if (w_fire) w_count_reg <= w_count_reg + 1;
    end
  end

  a_w_lead :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) w_fire |->
      w_count_reg < (aw_count_reg + (aw_fire ? 1 : 0) + 1) * `HX_RMW_BURST_BEATS)
  else $error("write data leads its address by more than one burst");

  a_w_last :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) m_axi_wvalid |->
      m_axi_wlast == (w_beat_reg == `HX_RMW_BURST_BEATS - 1))
  else $error("WLAST not on the last beat of a burst");

  // --------------------------------------------------------------------------
  // Drain bursts and the frame of each
  // --------------------------------------------------------------------------
  function automatic logic [ADDR_W-1:0] unit_cell_addr(input logic [`HX_UTAG_W-1:0] tag,
                                                       input logic [`HX_CELL_IDX_W-1:0] cell_index);
    int tiles;
    longint index;
    logic [ADDR_W-1:0] base;
    tiles = tag[`HX_UTAG_MODE_LSB] ? TILES_PAR : TILES_FULL;
    base = tag[`HX_UTAG_REGION_LSB] ? region1_base : region0_base;
    index = ((longint'(tag[`HX_UTAG_GROUP_LSB+:`HX_GROUP_W]) * tiles +
              tag[`HX_UTAG_TILE_LSB+:`HX_TILE_W]) * `HX_CH_PER_FRAME +
             tag[`HX_UTAG_CH_LSB+:`HX_CH_W]) * `HX_CELLS_PER_TILE + cell_index;
    return base + ADDR_W'(index * WORD_BYTES);
  endfunction

  logic [ADDR_W-1:0] burst_addr_reg       [BURST_DEPTH];
  int                burst_frame_reg      [BURST_DEPTH];
  logic              burst_live_reg       [BURST_DEPTH];
  int                engine_frame_reg     [    NUM_ENG];
  int                units_drained_reg    [    NUM_ENG];
  int                skip_pending         [    NUM_ENG] [$];
  int                frame_open_reg       [FRAME_SLOTS];
  int                frame_done_count_reg;
  int                burst_alloc_reg;

  logic [ADDR_W-1:0] write_addr_reg       [WRITE_DEPTH];
  int                write_frame_reg      [WRITE_DEPTH];
  int                write_head_reg;
  int                write_tail_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int i = 0; i < BURST_DEPTH; i++) burst_live_reg[i] <= 1'b0;
      for (int e = 0; e < NUM_ENG; e++) begin
        engine_frame_reg[e]  <= 0;
        units_drained_reg[e] <= 0;
        skip_pending[e].delete();
      end
      for (int f = 0; f < FRAME_SLOTS; f++) frame_open_reg[f] <= 0;
      frame_done_count_reg <= 0;
      burst_alloc_reg <= 0;
      write_head_reg <= 0;
      write_tail_reg <= 0;
    end else begin
      automatic int alloc = burst_alloc_reg;
      automatic int open_delta[FRAME_SLOTS];
      for (int f = 0; f < FRAME_SLOTS; f++) open_delta[f] = 0;

      // Drained bursts, and skips counted once the units before them drained
      for (int e = 0; e < NUM_ENG; e++) begin
        automatic int frame_now = engine_frame_reg[e];
        automatic int drained = units_drained_reg[e];
        if (s_drain_valid[e] && s_drain_ready[e]) begin
          automatic logic [`HX_UTAG_W-1:0] tag = s_drain_tag[e*`HX_UTAG_W+:`HX_UTAG_W];
          automatic
          logic [`HX_CELL_IDX_W-1:0]
          cell_index = s_drain_cell[e*`HX_CELL_IDX_W+:`HX_CELL_IDX_W];
          if (cell_index % CELLS_PER_BURST == 0) begin
            burst_addr_reg[alloc%BURST_DEPTH]  <= unit_cell_addr(tag, cell_index);
            burst_frame_reg[alloc%BURST_DEPTH] <= frame_now;
            burst_live_reg[alloc%BURST_DEPTH]  <= 1'b1;
            open_delta[frame_now%FRAME_SLOTS]++;
            alloc++;
          end
          if (s_drain_last[e]) drained++;
          if (s_drain_last[e] && tag[`HX_UTAG_FRAME_LAST_LSB]) frame_now++;
        end
        if (frame_skip[e]) skip_pending[e].push_back(int'(frame_skip_units[2*e+:2]));
        while (skip_pending[e].size() != 0 && drained % 4 == skip_pending[e][0]) begin
          void'(skip_pending[e].pop_front());
          frame_now++;
        end
        engine_frame_reg[e]  <= frame_now;
        units_drained_reg[e] <= drained;
      end
      burst_alloc_reg <= alloc;

      // Writes take the oldest drained burst of their address
      if (aw_fire) begin
        automatic int found = -1;
        for (int n = 0; n < BURST_DEPTH; n++) begin
          automatic int slot = (burst_alloc_reg + n) % BURST_DEPTH;
          if (found < 0 && burst_live_reg[slot] && burst_addr_reg[slot] == m_axi_awaddr) begin
            found = slot;
          end
        end
        write_addr_reg[write_tail_reg%WRITE_DEPTH]  <= m_axi_awaddr;
        write_frame_reg[write_tail_reg%WRITE_DEPTH] <= (found < 0) ? -1 : burst_frame_reg[found];
        if (found >= 0) burst_live_reg[found] <= 1'b0;
        write_tail_reg <= write_tail_reg + 1;
      end

      // Responses close their frame's bursts
      if (b_fire && write_head_reg != write_tail_reg) begin
        automatic int frame = write_frame_reg[write_head_reg%WRITE_DEPTH];
        if (frame >= 0) open_delta[frame%FRAME_SLOTS]--;
        write_head_reg <= write_head_reg + 1;
      end

      for (int f = 0; f < FRAME_SLOTS; f++) frame_open_reg[f] <= frame_open_reg[f] + open_delta[f];
      if (frame_done) frame_done_count_reg <= frame_done_count_reg + 1;
    end
  end

  // Write matched to a drained burst
  logic aw_unmatched;
  always_comb begin
    aw_unmatched = 1'b1;
    for (int n = 0; n < BURST_DEPTH; n++) begin
      if (burst_live_reg[n] && burst_addr_reg[n] == m_axi_awaddr) aw_unmatched = 1'b0;
    end
  end

  a_write_drained :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) aw_fire |-> !aw_unmatched)
  else $error("write of a burst that was never drained");

  a_response_outstanding :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) b_fire |-> write_head_reg != write_tail_reg)
  else $error("write response without an outstanding write");

  // --------------------------------------------------------------------------
  // Hazard: no read under an unacknowledged write
  // --------------------------------------------------------------------------
  logic read_hazard;
  always_comb begin
    read_hazard = 1'b0;
    for (int n = 0; n < WRITE_DEPTH; n++) begin
      automatic int slot = (write_head_reg + n) % WRITE_DEPTH;
      if (n < write_tail_reg - write_head_reg) begin
        // A response in this same cycle retires the oldest write
        if (!(b_fire && n == 0) &&
            write_addr_reg[slot][ADDR_W-1:BURST_LSB] == m_axi_araddr[ADDR_W-1:BURST_LSB]) begin
          read_hazard = 1'b1;
        end
      end
    end
  end

  a_no_read_under_write :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) ar_fire |-> !read_hazard)
  else $error("read issued to an address with an unacknowledged write");

  // --------------------------------------------------------------------------
  // Frame completion: in order, inputs complete, every write acknowledged
  // --------------------------------------------------------------------------
  logic frame_inputs_complete;
  int   frame_open_now;
  always_comb begin
    automatic int slot = frame_done_count_reg % FRAME_SLOTS;
    frame_inputs_complete = 1'b1;
    for (int e = 0; e < NUM_ENG; e++) begin
      if (engine_frame_reg[e] <= frame_done_count_reg) frame_inputs_complete = 1'b0;
    end
    frame_open_now = frame_open_reg[slot];
    if (b_fire && write_head_reg != write_tail_reg &&
        write_frame_reg[write_head_reg % WRITE_DEPTH] == frame_done_count_reg) begin
      frame_open_now = frame_open_now - 1;
    end
  end

  a_frame_done_inputs :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) frame_done |-> frame_inputs_complete)
  else $error("frame_done before every engine drained the frame");

  a_frame_done_acknowledged :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) frame_done |-> frame_open_now == 0)
  else $error("frame_done before every write of the frame was acknowledged");

  // --------------------------------------------------------------------------
  // Status
  // --------------------------------------------------------------------------
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) idle |->
      !(m_axi_awvalid || m_axi_wvalid || m_axi_arvalid || m_rd_valid))
  else $error("idle while a request or data is pending");

  a_idle_no_writes :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) idle |-> write_head_reg == write_tail_reg)
  else $error("idle with a write unacknowledged");

  // --------------------------------------------------------------------------
  // Memory errors: SLVERR and DECERR are legal, counted one cycle later
  // --------------------------------------------------------------------------
  wire b_error = b_fire && m_axi_bresp[1];
  wire rmw_error = r_fire && (m_axi_rid == `HX_AXI_ID_RMW) && m_axi_rresp[1];
  wire readout_error = r_fire && (m_axi_rid == `HX_AXI_ID_READOUT) && m_axi_rresp[1];

  a_write_error_event :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) $past(
      !rst
  ) |-> mem_errors[0] == $past(
      b_error
  ))
  else $error("write error event does not match the write responses");

  a_rmw_error_event :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) $past(
      !rst
  ) |-> mem_errors[1] == $past(
      rmw_error
  ))
  else $error("RMW read error event does not match the read responses");

  a_read_error_event :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) $past(
      !rst
  ) |-> mem_errors[2] == $past(
      readout_error
  ))
  else $error("readout read error event does not match the read responses");

  // Region reports never outnumber the errored responses behind them, and
  // the readout path passes on exactly the errored beats it received.
  int id0_errors_reg;
  int region_reports_reg;
  int readout_errors_in_reg;
  int readout_errors_out_reg;

  always @(posedge clk) begin
    if (rst) begin
      id0_errors_reg         <= 0;
      region_reports_reg     <= 0;
      readout_errors_in_reg  <= 0;
      readout_errors_out_reg <= 0;
    end else begin
      id0_errors_reg         <= id0_errors_reg + int'(b_error) + int'(rmw_error);
      region_reports_reg     <= region_reports_reg + int'(err_valid);
      readout_errors_in_reg  <= readout_errors_in_reg + int'(readout_error);
      readout_errors_out_reg <= readout_errors_out_reg + int'(m_rd_valid && m_rd_error);
    end
  end

  a_region_report_cause :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) err_valid |->
      region_reports_reg < id0_errors_reg)
  else $error("region error report without an errored write response or RMW read beat");

  a_region_report_known :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) err_valid |-> !$isunknown(
      {err_region, err_sub}
  ))
  else $error("region error report with an unknown region");

  a_read_error_passed :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) m_rd_valid |-> !$isunknown(
      m_rd_error
  ) && (readout_errors_out_reg + int'(m_rd_error) <= readout_errors_in_reg))
  else $error("readout beat marked as errored without an errored read beat");

  a_read_errors_idle :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) idle |->
      readout_errors_out_reg == readout_errors_in_reg)
  else $error("idle with an errored readout beat not passed on");

  a_sat_known :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) sat_event |-> !$isunknown(
      {sat_region, sat_sub, sat_group}
  ))
  else $error("saturation event fields unknown");

endmodule
