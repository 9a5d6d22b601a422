// ============================================================================
// hx_ingest_checker.sv : input port, window and token queue rules
// ============================================================================
`include "hx_defs.vh"

module hx_ingest_checker #(
    parameter NUM_ANT = `HX_BUILD_NUM_ANT
) (
    input logic                             clk,
    input logic                             rst,
    input logic                             s_axis_tready,
    input logic                             push_valid,
    input logic                             queue_ready,
    input logic                             decide,
    input logic                             fill_start,
    input logic [           `HX_SLOT_W-1:0] fill_start_slot,
    input logic                             fill_start_pair,
    input logic [           `HX_SLOT_W-1:0] fill_start_slot2,
    input logic [        `HX_NUM_SLOTS-1:0] slot_free,
    input logic [                      1:0] entry_valid,
    input logic [              `HX_T_W-1:0] entry_t0,
    input logic [              `HX_T_W-1:0] entry_t1,
    input logic [          `HX_GROUP_W-1:0] entry_group0,
    input logic [          `HX_GROUP_W-1:0] entry_group1,
    input logic                             running,
    input logic                             tok_valid,
    input logic                             tok_ready,
    input logic                             tok_stop,
    input logic [              `HX_T_W-1:0] tok_t,
    input logic [          `HX_GROUP_W-1:0] tok_group,
    input logic [            `HX_CFG_W-1:0] tok_cfg,
    input logic [      `HX_SUB_MASKS_W-1:0] tok_blocks,
    input logic [  `HX_SUB_INTERVALS_W-1:0] tok_intervals,
    input logic [          `HX_NUM_SUB-1:0] tok_epochs,
    input logic                             commit,
    input logic [          `HX_NUM_SUB-1:0] commit_subs,
    input logic                             commit_pending,
    input logic                             commit_done,
    input logic [`HX_EV_FRAME_INCOMPLETE:0] events
);

  // State is random until a reset has been seen at two edges, because the
  // first edge of the simulation may not reach the design
  logic reset_seen;
  logic reset_last;
  logic inactive;

  initial begin
    reset_seen = 1'b0;
    reset_last = 1'b0;
  end

  always @(posedge clk) begin
    reset_last <= rst;
    if (rst && reset_last) begin
      reset_seen <= 1'b1;
    end
  end

  assign inactive = rst || !reset_seen;

  // Input port ready outside reset only
  a_tready :
  assert property (@(posedge clk) disable iff (!reset_seen) s_axis_tready == !rst)
  else $error("s_axis_tready is not the inverse of reset");

  // The token queue never refuses a token
  a_queue_room :
  assert property (@(posedge clk) disable iff (inactive) push_valid |-> queue_ready)
  else $error("token pushed into a full queue");

  // Frame decisions are never in consecutive cycles
  a_decide_spacing :
  assert property (@(posedge clk) disable iff (inactive) decide |=> !decide)
  else $error("frame decisions in consecutive cycles");

  // A frame opens only on a FREE slot
  a_fill_free :
  assert property (@(posedge clk) disable iff (inactive) fill_start |-> slot_free[fill_start_slot])
  else $error("frame opened on a slot that is not FREE");

  // An 8-bit frame opens on two distinct FREE slots
  a_fill_pair_free :
  assert property (@(posedge clk) disable iff (inactive)
      fill_start && fill_start_pair |-> slot_free[fill_start_slot2] &&
      fill_start_slot2 != fill_start_slot)
  else $error("8-bit frame opened without two FREE slots");

  // A commit ends in the cycle after its first token leaves
  a_done_not_pending :
  assert property (@(posedge clk) disable iff (inactive) commit_done |-> !commit_pending)
  else $error("commit done while still pending");

  // Two window entries never hold one key
  a_keys_distinct :
  assert property (@(posedge clk) disable iff (inactive)
      entry_valid == 2'b11 |-> entry_t0 != entry_t1 || entry_group0 != entry_group1)
  else $error("two window entries hold one key");

  // At most one packet outcome per cycle
  a_one_outcome :
  assert property (@(posedge clk) disable iff (inactive) $onehot0(events[`HX_EV_STOPPED_PKT:0]))
  else $error("two packet outcomes in one cycle");

  // No window entry while stopped
  a_stopped_empty :
  assert property (@(posedge clk) disable iff (inactive) !running |-> entry_valid == 2'b00)
  else $error("window entry while stopped");

  // Tokens of one run leave in key order
  logic                           last_valid;
  logic [            `HX_T_W-1:0] last_t;
  logic [        `HX_GROUP_W-1:0] last_group;
  logic [          `HX_CFG_W-1:0] last_cfg;
  logic [    `HX_SUB_MASKS_W-1:0] last_blocks;
  logic [`HX_SUB_INTERVALS_W-1:0] last_intervals;
  logic [        `HX_NUM_SUB-1:0] last_epochs;
  logic [            `HX_T_W-1:0] difference;
  logic                           key_later;

  assign difference = tok_t - last_t;
  assign key_later = (tok_t != last_t && !difference[`HX_T_W-1]) ||
      (tok_t == last_t && tok_group > last_group);

  always_ff @(posedge clk) begin
    if (rst) begin
      last_valid <= 1'b0;
    end else if (tok_valid && tok_ready) begin
      last_valid     <= !tok_stop;
      last_t         <= tok_t;
      last_group     <= tok_group;
      last_cfg       <= tok_cfg;
      last_blocks    <= tok_blocks;
      last_intervals <= tok_intervals;
      last_epochs    <= tok_epochs;
    end
  end

  a_token_order :
  assert property (@(posedge clk) disable iff (inactive)
      tok_valid && tok_ready && !tok_stop && last_valid |-> key_later)
  else $error("token key %0d/%0d not later than the previous one", tok_t, tok_group);

  // Tokens of one set of epochs carry one configuration
  a_epoch_cfg :
  assert property (@(posedge clk) disable iff (inactive)
      tok_valid && tok_ready && !tok_stop && last_valid && tok_epochs == last_epochs |->
      tok_cfg == last_cfg)
  else $error("configuration changed within one epoch");

  // A subarray whose epoch stays keeps its mask and interval
  genvar s;
  generate
    for (s = 0; s < `HX_NUM_SUB; s = s + 1) begin : g_sub
      a_epoch_sub :
      assert property (@(posedge clk) disable iff (inactive)
          tok_valid && tok_ready && !tok_stop && last_valid && tok_epochs[s] == last_epochs[s] |->
          tok_blocks[`HX_MAX_BLOCKS*s+:`HX_MAX_BLOCKS] == last_blocks[`HX_MAX_BLOCKS*s+:`HX_MAX_BLOCKS] &&
          tok_intervals[`HX_INTERVAL_W*s+:`HX_INTERVAL_W] == last_intervals[`HX_INTERVAL_W*s+:`HX_INTERVAL_W])
      else $error("subarray %0d changed within one epoch", s);
    end
  endgenerate

  // The interval of the global fields is subarray 0's
  a_interval_alias :
  assert property (@(posedge clk) disable iff (inactive)
      tok_valid && !tok_stop |->
      tok_cfg[`HX_CFG_INTERVAL_LSB+:`HX_INTERVAL_W] == tok_intervals[0+:`HX_INTERVAL_W])
  else $error("token interval differs from the interval of subarray 0");

  // Token masks are disjoint
  a_masks_disjoint :
  assert property (@(posedge clk) disable iff (inactive)
      tok_valid && !tok_stop |->
      ((tok_blocks[7:0] & tok_blocks[15:8]) | (tok_blocks[7:0] & tok_blocks[23:16]) |
       (tok_blocks[7:0] & tok_blocks[31:24]) | (tok_blocks[15:8] & tok_blocks[23:16]) |
       (tok_blocks[15:8] & tok_blocks[31:24]) | (tok_blocks[23:16] & tok_blocks[31:24])) == 8'd0)
  else $error("token masks overlap");

  // hx_csr names every subarray for a SUBARRAYS of 0
  a_commit_names :
  assert property (@(posedge clk) disable iff (inactive) commit |-> commit_subs != 0)
  else $error("commit names no subarray");

  c_epoch_change :
  cover property (@(posedge clk) disable iff (inactive)
      tok_valid && tok_ready && !tok_stop && last_valid && tok_epochs != last_epochs);

  c_partial_epoch_change :
  cover property (@(posedge clk) disable iff (inactive)
      tok_valid && tok_ready && !tok_stop && last_valid && tok_epochs != last_epochs &&
      tok_epochs != ~last_epochs);

  c_window_full :
  cover property (@(posedge clk) disable iff (inactive) entry_valid == 2'b11);

endmodule
