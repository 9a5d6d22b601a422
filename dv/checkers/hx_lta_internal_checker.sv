// ============================================================================
// hx_lta_internal_checker.sv : hx_lta tracker and add path invariants
// ============================================================================

module hx_lta_issue_checker #(
    parameter NUM_ENG       = 4,
    parameter BURST_W       = 23,
    parameter TRACK_ENTRIES = 32,
    parameter RDB_BEATS     = 192,
    parameter COUNT_W       = 6,
    parameter RES_W         = 9
) (
    input logic               clk,
    input logic               rst,
    input logic [NUM_ENG-1:0] cmp_ready,
    input logic [BURST_W-1:0] push_burst,
    input logic               push_first,
    input logic               read_fire,
    input logic [BURST_W-1:0] read_burst,
    input logic [BURST_W-1:0] write_burst,
    input logic               issue,
    input logic               match,
    input logic               retire,
    input logic               write_take,
    input logic [COUNT_W-1:0] track_count,
    input logic [COUNT_W-1:0] track_pending,
    input logic [  RES_W-1:0] reserved,
    input logic               rdb_release,
    input logic               hazard_hold
);

  // Checks wait until a reset has been seen at two edges, because state is
  // random before it.
  logic [1:0] reset_history;
  wire reset_seen = reset_history[1];

  initial reset_history = '0;

  always @(posedge clk) begin
    reset_history <= {reset_history[0], reset_history[0] | rst};
  end

  // Tracker occupancy
  a_track_count :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) track_count <= TRACK_ENTRIES)
  else $error("tracker count past its entries");

  a_pending_within :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) track_pending <= track_count)
  else $error("more entries waiting for the add path than allocated");

  // A response retires a written entry
  a_retire_written :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) retire |-> track_count > track_pending)
  else $error("write response with no written tracker entry");

  a_take_pending :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) write_take |-> track_pending != '0)
  else $error("add path took an entry that was not allocated");

  // A stale compare may only hold a candidate back, never let it past an entry
  a_issue_no_match :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) issue |-> !match)
  else $error("burst issued over a tracker entry of its address");

  // Read data reservation
  a_reserved_within :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) reserved <= RDB_BEATS)
  else $error("read data buffer reserved past its size");

  a_release_reserved :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) rdb_release |-> reserved != '0)
  else $error("read data released with nothing reserved");

  // Same rules as the hazard proof: one push a cycle, reads and writes in push order
  logic [BURST_W-1:0] pushed[$];
  logic [BURST_W-1:0] pushed_reads[$];

  always @(posedge clk) begin
    if (rst) begin
      pushed.delete();
      pushed_reads.delete();
    end else begin
      if (write_take && pushed.size() != 0) void'(pushed.pop_front());
      if (read_fire && pushed_reads.size() != 0) void'(pushed_reads.pop_front());
      if (cmp_ready != '0) pushed.push_back(push_burst);
      if (cmp_ready != '0 && !push_first) pushed_reads.push_back(push_burst);
    end
  end

  a_one_push :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) $onehot0(cmp_ready))
  else $error("two completions entered the issue queue in one cycle");

  a_write_in_push_order :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      write_take |-> pushed.size() != 0 && write_burst == pushed[0])
  else $error("write taken out of push order");

  a_read_in_push_order :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      read_fire |-> pushed_reads.size() != 0 && read_burst == pushed_reads[0])
  else $error("RMW read issued out of push order");

  // A candidate held by a tracker match for a second cycle
  c_hazard_hold :
  cover property (@(posedge clk) disable iff (rst || !reset_seen) hazard_hold ##1 hazard_hold);

endmodule

module hx_lta_datapath_checker #(
    parameter RMW_BEATS      = 176,
    parameter READOUT_BEATS  = 80,
    parameter WFIFO_DEPTH    = 4,
    parameter FILL_W         = 8,
    parameter READOUT_FILL_W = 7,
    parameter WCOUNT_W       = 3
) (
    input logic                      clk,
    input logic                      rst,
    input logic                      rmw_write,
    input logic                      rdb_read,
    input logic [        FILL_W-1:0] rdb_filled,
    input logic                      readout_write,
    input logic                      readout_read,
    input logic [READOUT_FILL_W-1:0] readout_filled,
    input logic                      wfifo_push,
    input logic [      WCOUNT_W-1:0] wfifo_count,
    input logic                      select,
    input logic                      start
);

  // Checks wait until a reset has been seen at two edges, because state is
  // random before it.
  logic [1:0] reset_history;
  wire reset_seen = reset_history[1];

  initial reset_history = '0;

  always @(posedge clk) begin
    reset_history <= {reset_history[0], reset_history[0] | rst};
  end

  // Both rings of the read data buffer
  a_rdb_no_overflow :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) rmw_write |-> rdb_filled < RMW_BEATS)
  else $error("RMW ring of the read data buffer overflows");

  a_readout_no_overflow :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      readout_write |-> readout_filled < READOUT_BEATS)
  else $error("readout ring of the read data buffer overflows");

  a_readout_no_underflow :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) readout_read |-> readout_filled != '0)
  else $error("readout ring read while empty");

  a_port_shared :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) !(rdb_read && readout_read))
  else $error("two reads of the read data buffer in one cycle");

  a_rdb_no_underflow :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) rdb_read |-> rdb_filled != '0)
  else $error("add path read an empty read data buffer");

  a_wfifo_room :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) wfifo_push |-> wfifo_count < WFIFO_DEPTH)
  else $error("W FIFO overflow");

  a_start_idle :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) start |-> !select)
  else $error("add path started a burst while selecting another");

endmodule

module hx_lta_pack_checker #(
    parameter CB_SLOTS = 8,
    parameter COUNT_W  = 4
) (
    input logic               clk,
    input logic               rst,
    input logic               s_drain_valid,
    input logic               s_drain_ready,
    input logic [        7:0] s_drain_cell,
    input logic               allocate,
    input logic               cb_free,
    input logic [COUNT_W-1:0] slot_count,
    input logic               room,
    input logic [        7:0] next_cell,
    input logic               burst_open,
    input logic               frame_skip,
    input logic [        2:0] skip_count,
    input logic               skip_step,
    input logic               skip_due,
    input logic               frame_step
);

  logic [1:0] reset_history;
  wire reset_seen = reset_history[1];

  initial reset_history = '0;

  always @(posedge clk) begin
    reset_history <= {reset_history[0], reset_history[0] | rst};
  end

  // Cells taken since reset, counted from the port
  logic [7:0] taken_reg;

  always @(posedge clk) begin
    if (rst) taken_reg <= '0;
    else if (s_drain_valid && s_drain_ready) taken_reg <= s_drain_cell + 1'b1;
  end

  wire burst_started = taken_reg[5:0] != '0;
  wire room_expected = taken_reg == '0 || taken_reg > 8'd192;

`ifdef FORMAL

  // --------------------------------------------------------------------------
  // Properties for SymbiYosys, one expression each
  // --------------------------------------------------------------------------
  // The proof starts in reset, so no reset history is needed
  always @(posedge clk) begin
    if (!rst) begin
      f_cell_tracked : assert (next_cell == taken_reg);
      f_open_tracked : assert (burst_open == burst_started);
      f_room_exact : assert (room == room_expected);
      f_open_burst_ready : assert (!burst_started || s_drain_ready);
    end
  end

`else

  // Contribution buffer partition never overflows
  a_slot_count :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) slot_count <= CB_SLOTS)
  else $error("contribution buffer slots past the partition");

  a_allocate_free_slot :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      allocate && !cb_free |-> slot_count < CB_SLOTS)
  else $error("slot allocated in a full contribution buffer partition");

  a_free_allocated :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) cb_free |-> slot_count != '0)
  else $error("slot freed in an empty partition");

  // Room during a drain is granted only when its last burst already holds a slot
  a_room_backed :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      room && next_cell != '0 |-> burst_open && next_cell[7:6] == 2'b11)
  else $error("drain room granted without the last burst open");

  // Same rules as the formal proof of hx_lta_pack
  a_cell_tracked :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) next_cell == taken_reg)
  else $error("next cell differs from the cells taken at the port");

  a_open_tracked :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) burst_open == burst_started)
  else $error("open burst flag differs from the cells taken at the port");

  a_room_exact :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) room == room_expected)
  else $error("drain room differs from the position of the drain");

  // Skip queue of the engine
  a_skip_queue_room :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      frame_skip |-> skip_count < 3'd4 || skip_step)
  else $error("frame skip with the skip queue full");

  a_skip_count :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) skip_count <= 3'd4)
  else $error("skip queue count past its depth");

  // No cell of a later unit while a skip at its place is pending, and a
  // drained frame never ends in the cycle of a skip
  a_no_cell_past_skip :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      s_drain_valid && s_drain_ready && s_drain_cell == '0 |-> !skip_due)
  else $error("cell 0 of a unit taken ahead of a skip at its place");

  a_skip_alone :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) !(skip_step && frame_step))
  else $error("skip and frame end in one cycle");

  // A burst once open is never refused
  a_open_burst_ready :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) burst_started |-> s_drain_ready)
  else $error("ready low inside an open burst");

`endif

endmodule

module hx_lta_axi_checker #(
    parameter READOUT_BEATS = 80,
    parameter CREDIT_W      = 8
) (
    input logic                clk,
    input logic                rst,
    input logic [CREDIT_W-1:0] reserved
);

  logic [1:0] reset_history;
  wire reset_seen = reset_history[1];

  initial reset_history = '0;

  always @(posedge clk) begin
    reset_history <= {reset_history[0], reset_history[0] | rst};
  end

  a_readout_reserved :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) reserved <= READOUT_BEATS)
  else $error("readout ring reserved past its size");

endmodule
