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
    input logic [`HX_EV_FRAME_INCOMPLETE:0] events,
    // Spectral kurtosis
    input logic                             set_valid,
    input logic [           `HX_SLOT_W-1:0] set_slot,
    input logic                             verdict_valid,
    input logic                             verdict_pass,
    input logic                             queue_valid,
    input logic [           `HX_SLOT_W-1:0] tok_slot,
    input logic [              NUM_ANT-1:0] tok_mask,
    input logic                             push_stop,
    input logic [           `HX_SLOT_W-1:0] push_slot,
    input logic [              NUM_ANT-1:0] push_mask,
    input logic [                      1:0] entry_closed,
    input logic [                      1:0] entry_dropped,
    input logic [           `HX_SLOT_W-1:0] entry_slot0,
    input logic [           `HX_SLOT_W-1:0] entry_slot1,
    input logic [              NUM_ANT-1:0] entry_bitmap0,
    input logic [              NUM_ANT-1:0] entry_bitmap1,
    input logic [`HX_NUM_SLOTS*NUM_ANT-1:0] valid_bits,
    input logic [                      1:0] close_complete,
    input logic [                      1:0] close_timeout,
    input logic [                      1:0] close_stop,
    input logic                             close_forced,
    input logic                             oldest,
    input logic [                      1:0] closed_now,
    input logic                             commit_take,
    input logic [            `HX_CFG_W-1:0] cfg_shadow,
    input logic [              NUM_ANT-1:0] ant_enable_shadow,
    input logic [      `HX_SUB_MASKS_W-1:0] sub_blocks_shadow,
    input logic [  `HX_SUB_INTERVALS_W-1:0] sub_intervals_shadow,
    input logic [          `HX_NUM_SUB-1:0] sk_enable_shadow,
    input logic [     `HX_SK_WINDOWS_W-1:0] sk_windows_shadow,
    input logic [            `HX_CFG_W-1:0] high_cfg,
    input logic [              NUM_ANT-1:0] high_enable,
    input logic [      `HX_SUB_MASKS_W-1:0] high_blocks,
    input logic [  `HX_SUB_INTERVALS_W-1:0] high_intervals,
    input logic [          `HX_NUM_SUB-1:0] high_sk_enable,
    input logic [     `HX_SK_WINDOWS_W-1:0] high_sk_windows,
    // SK values in force
    input logic                             run_start,
    input logic                             run_stop,
    input logic [          `HX_NUM_SUB-1:0] sk_enable_active,
    input logic [     `HX_SK_WINDOWS_W-1:0] sk_windows_active,
    // Timed commits, acks and the index table
    input logic                             commit_timed,
    input logic [              `HX_T_W-1:0] commit_time,
    input logic                             commit_ack,
    input logic                             commit_late,
    input logic [              `HX_T_W-1:0] commit_tc,
    input logic                             timed_resolve,
    input logic                             timed_accept,
    input logic                             timed_late,
    input logic                             timed_misaligned,
    input logic                             anchor_valid,
    input logic                             index_wr_valid,
    input logic [           `HX_SLOT_W-1:0] index_wr_slot,
    input logic [           `HX_BEAM_W-1:0] tok_beam,
    input logic [       `HX_BEAM_BANKS-1:0] bank_frames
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

  // ==========================================================================
  // Spectral-kurtosis verdicts
  // ==========================================================================
  // The verdict of a packet is tracked here from the arrival bit that starts
  // it, independently of the design's own pending register.
  logic                  pending;
  logic [`HX_SLOT_W-1:0] pending_slot;
  logic [   NUM_ANT-1:0] arrival      [`HX_NUM_SLOTS];
  logic [           1:0] entry_here;
  logic [`HX_SLOT_W-1:0] entry_slot   [            2];
  logic [   NUM_ANT-1:0] entry_bitmap [            2];

  assign entry_slot[0]   = entry_slot0;
  assign entry_slot[1]   = entry_slot1;
  assign entry_bitmap[0] = entry_bitmap0;
  assign entry_bitmap[1] = entry_bitmap1;
  assign entry_here[0]   = entry_valid[0] && !entry_dropped[0] && entry_slot0 == pending_slot;
  assign entry_here[1]   = entry_valid[1] && !entry_dropped[1] && entry_slot1 == pending_slot;

  always_ff @(posedge clk) begin
    if (rst) begin
      pending <= 1'b0;
    end else begin
      if (verdict_valid) pending <= 1'b0;
      if (set_valid) begin
        pending      <= 1'b1;
        pending_slot <= set_slot;
      end
    end
    if (push_valid && !push_stop) arrival[push_slot] <= push_mask;
  end

  // At most one verdict pending, each exactly HX_SK_LATENCY cycles late
  a_sk_one_pending :
  assert property (@(posedge clk) disable iff (inactive) set_valid |-> !pending || verdict_valid)
  else $error("arrival bit set while a verdict is pending");

  a_sk_verdict_expected :
  assert property (@(posedge clk) disable iff (inactive) verdict_valid |-> pending)
  else $error("verdict without a packet");

  a_sk_latency :
  assert property (@(posedge clk) disable iff (inactive)
      set_valid |-> ##(`HX_SK_LATENCY) verdict_valid)
  else $error("verdict not %0d cycles after the arrival bit", `HX_SK_LATENCY);

  // No token passes while its frame's verdict is pending
  a_sk_token_after_verdict :
  assert property (@(posedge clk) disable iff (inactive)
      tok_valid && tok_ready && !tok_stop |-> !(pending && pending_slot == tok_slot))
  else $error("token of slot %0d passed with its verdict pending", tok_slot);

  // Valid bitmap within the arrival bitmap, in the queue and in the window
  a_sk_token_mask :
  assert property (@(posedge clk) disable iff (inactive)
      tok_valid && tok_ready && !tok_stop |-> (tok_mask & ~arrival[tok_slot]) == '0)
  else $error("token mask of slot %0d holds an antenna that did not arrive", tok_slot);

  genvar e;
  generate
    for (e = 0; e < 2; e = e + 1) begin : g_entry
      a_sk_window_mask :
      assert property (@(posedge clk) disable iff (inactive)
          entry_valid[e] && !entry_dropped[e] |->
          (valid_bits[NUM_ANT*entry_slot[e]+:NUM_ANT] & ~entry_bitmap[e]) == '0)
      else $error("valid bitmap of slot %0d holds an antenna that did not arrive", entry_slot[e]);
    end
  endgenerate

  // Where the verdict finds its frame
  c_sk_verdict_in_open_frame :
  cover property (@(posedge clk) disable iff (inactive)
      verdict_valid && |(entry_here & ~entry_closed));

  c_sk_verdict_in_closed_frame :
  cover property (@(posedge clk) disable iff (inactive)
      verdict_valid && |(entry_here & entry_closed));

  c_sk_verdict_in_token_queue :
  cover property (@(posedge clk) disable iff (inactive) verdict_valid && entry_here == 2'b00);

  c_sk_token_held_for_verdict :
  cover property (@(posedge clk) disable iff (inactive)
      queue_valid && !tok_stop && pending && pending_slot == tok_slot);

  c_sk_verdict_failed :
  cover property (@(posedge clk) disable iff (inactive) verdict_valid && !verdict_pass);

  // Closes of a frame whose verdict is pending
  c_sk_pending_at_close_complete :
  cover property (@(posedge clk) disable iff (inactive) pending && |(entry_here & close_complete));

  c_sk_pending_at_close_third_frame :
  cover property (@(posedge clk) disable iff (inactive)
      pending && close_forced && entry_here[oldest] && !closed_now[oldest]);

  c_sk_pending_at_close_timeout :
  cover property (@(posedge clk) disable iff (inactive) pending && |(entry_here & close_timeout));

  c_sk_pending_at_close_stop :
  cover property (@(posedge clk) disable iff (inactive) pending && |(entry_here & close_stop));

  // Verdict in the cycle in which its frame closes
  logic [1:0] closing;

  assign closing = close_complete | close_timeout | close_stop |
      ({2{close_forced}} & (oldest ? 2'b10 : 2'b01) & ~closed_now);

  c_sk_verdict_at_close :
  cover property (@(posedge clk) disable iff (inactive) verdict_valid && |(entry_here & closing));

  // A commit whose named subarrays change their SK values and nothing else
  logic [  `HX_CFG_W-1:0] cfg_keep;
  logic [`HX_NUM_SUB-1:0] sub_same;
  logic [`HX_NUM_SUB-1:0] sk_differs;

  always_comb begin
    cfg_keep = '1;
    cfg_keep[`HX_CFG_INTERVAL_LSB+:`HX_INTERVAL_W] = '0;
    for (int u = 0; u < `HX_NUM_SUB; u++) begin
      sub_same[u] = !commit_subs[u] ||
          (sub_blocks_shadow[`HX_MAX_BLOCKS*u+:`HX_MAX_BLOCKS] ==
           high_blocks[`HX_MAX_BLOCKS*u+:`HX_MAX_BLOCKS] &&
           sub_intervals_shadow[`HX_INTERVAL_W*u+:`HX_INTERVAL_W] ==
           high_intervals[`HX_INTERVAL_W*u+:`HX_INTERVAL_W]);
      sk_differs[u] = commit_subs[u] &&
          (sk_enable_shadow[u] != high_sk_enable[u] ||
           sk_windows_shadow[`HX_SK_WINDOW_W*u+:`HX_SK_WINDOW_W] !=
           high_sk_windows[`HX_SK_WINDOW_W*u+:`HX_SK_WINDOW_W]);
    end
  end

  c_sk_commit_sk_only :
  cover property (@(posedge clk) disable iff (inactive)
      commit_take && &sub_same && |sk_differs && ant_enable_shadow == high_enable &&
      (cfg_shadow & cfg_keep) == (high_cfg & cfg_keep));

  // ==========================================================================
  // SK values in force
  // ==========================================================================
  // Rebuilt from the start and commit inputs: each subarray keeps the values
  // of both its epochs, and the values in force are those of the epochs of
  // the newest token that left, or of the start, or of a commit taken before
  // any frame opened. A subarray changed twice while a token of its older
  // epoch still waits would alias, which a commit while pending rules out.
  localparam WINDOW_W = `HX_SK_WINDOW_W;
  localparam [WINDOW_W-1:0] WINDOW_RESET = {`HX_SK_UPPER_RESET, `HX_SK_LOWER_RESET};

  logic [     `HX_NUM_SUB-1:0] sk_newest;
  logic [     `HX_NUM_SUB-1:0] sk_in_force;
  logic [     `HX_NUM_SUB-1:0] sk_enable_of        [2];
  logic [`HX_SK_WINDOWS_W-1:0] sk_windows_of       [2];
  logic                        sk_opened;
  logic                        sk_wait;
  logic [     `HX_NUM_SUB-1:0] sk_named;
  logic [     `HX_NUM_SUB-1:0] sk_enable_taken;
  logic [`HX_SK_WINDOWS_W-1:0] sk_windows_taken;
  logic                        sk_resolve;
  logic                        sk_timed;
  logic                        sk_timed_apply;
  logic                        sk_apply;
  logic [     `HX_NUM_SUB-1:0] sk_apply_named;
  logic [     `HX_NUM_SUB-1:0] sk_apply_enable;
  logic [`HX_SK_WINDOWS_W-1:0] sk_apply_windows;
  logic                        sk_at_once;
  logic [     `HX_NUM_SUB-1:0] sk_resolve_named;
  logic [     `HX_NUM_SUB-1:0] sk_resolve_enable;
  logic [`HX_SK_WINDOWS_W-1:0] sk_resolve_windows;
  logic [     `HX_NUM_SUB-1:0] sk_enable_expected;
  logic [`HX_SK_WINDOWS_W-1:0] sk_windows_expected;
  logic [     `HX_NUM_SUB-1:0] sk_sides_differ;
  logic                        tok_leaves;

  // An untimed commit in a decision cycle resolves one cycle later, so that
  // the frame this decision opens counts. A timed commit is applied here at
  // its ack, which is early enough because no frame at or after its t_c has
  // opened when it is accepted.
  assign sk_resolve = ((commit_take && !commit_timed && !decide) || sk_wait) && !run_start &&
      !run_stop;
  assign sk_timed_apply = commit_ack && !commit_late && sk_timed;
  assign sk_apply = sk_resolve || sk_timed_apply;
  assign sk_at_once = sk_resolve && !sk_opened && entry_valid == 2'b00;
  assign sk_resolve_named = sk_wait ? sk_named : commit_subs;
  assign sk_resolve_enable = sk_wait ? sk_enable_taken : sk_enable_shadow;
  assign sk_resolve_windows = sk_wait ? sk_windows_taken : sk_windows_shadow;
  assign sk_apply_named = sk_timed_apply ? sk_named : sk_resolve_named;
  assign sk_apply_enable = sk_timed_apply ? sk_enable_taken : sk_resolve_enable;
  assign sk_apply_windows = sk_timed_apply ? sk_windows_taken : sk_resolve_windows;
  assign tok_leaves = tok_valid && tok_ready && !tok_stop;

  always_ff @(posedge clk) begin
    if (rst) begin
      sk_newest        <= '0;
      sk_in_force      <= '0;
      sk_enable_of[0]  <= '0;
      sk_enable_of[1]  <= '0;
      sk_windows_of[0] <= {`HX_NUM_SUB{WINDOW_RESET}};
      sk_windows_of[1] <= {`HX_NUM_SUB{WINDOW_RESET}};
      sk_opened        <= 1'b0;
      sk_wait          <= 1'b0;
      sk_timed         <= 1'b0;
    end else if (run_start) begin
      for (int u = 0; u < `HX_NUM_SUB; u++) begin
        sk_enable_of[!sk_newest[u]][u] <= sk_enable_shadow[u];
        sk_windows_of[!sk_newest[u]][WINDOW_W*u+:WINDOW_W] <=
            sk_windows_shadow[WINDOW_W*u+:WINDOW_W];
      end
      sk_newest   <= ~sk_newest;
      sk_in_force <= ~sk_newest;
      sk_opened   <= 1'b0;
      sk_wait     <= 1'b0;
      sk_timed    <= 1'b0;
    end else begin
      if (entry_valid != 2'b00) sk_opened <= 1'b1;
      sk_wait <= commit_take && !commit_timed && decide;
      if (commit_take) begin
        sk_timed         <= commit_timed;
        sk_named         <= commit_subs;
        sk_enable_taken  <= sk_enable_shadow;
        sk_windows_taken <= sk_windows_shadow;
      end

      // Named subarrays take their new values under a new epoch
      if (sk_apply) begin
        for (int u = 0; u < `HX_NUM_SUB; u++) begin
          if (sk_apply_named[u]) begin
            sk_enable_of[!sk_newest[u]][u] <= sk_apply_enable[u];
            sk_windows_of[!sk_newest[u]][WINDOW_W*u+:WINDOW_W] <=
                sk_apply_windows[WINDOW_W*u+:WINDOW_W];
          end
        end
        sk_newest <= sk_newest ^ sk_apply_named;
      end

      if (sk_at_once) begin
        sk_in_force <= sk_newest ^ sk_resolve_named;
      end else if (tok_leaves) begin
        sk_in_force <= tok_epochs;
      end
    end
  end

  always_comb begin
    for (int u = 0; u < `HX_NUM_SUB; u++) begin
      sk_enable_expected[u] = sk_enable_of[sk_in_force[u]][u];
      sk_windows_expected[WINDOW_W*u+:WINDOW_W] =
          sk_windows_of[sk_in_force[u]][WINDOW_W*u+:WINDOW_W];
      sk_sides_differ[u] = sk_enable_of[0][u] != sk_enable_of[1][u] ||
          sk_windows_of[0][WINDOW_W*u+:WINDOW_W] != sk_windows_of[1][WINDOW_W*u+:WINDOW_W];
    end
  end

  a_sk_active_enable :
  assert property (@(posedge clk) disable iff (inactive) sk_enable_active == sk_enable_expected)
  else $error("SK enables in force %b, expected %b", sk_enable_active, sk_enable_expected);

  a_sk_active_windows :
  assert property (@(posedge clk) disable iff (inactive) sk_windows_active == sk_windows_expected)
  else $error("SK windows in force %h, expected %h", sk_windows_active, sk_windows_expected);

  // A token leaves with the older SK values of a subarray whose newer ones differ
  c_sk_active_keeps_old :
  cover property (@(posedge clk) disable iff (inactive)
      tok_leaves && |(sk_sides_differ & (tok_epochs ^ sk_newest)));

  // A token changes the SK values in force
  c_sk_active_takes_new :
  cover property (@(posedge clk) disable iff (inactive)
      tok_leaves && |(sk_sides_differ & (tok_epochs ^ sk_in_force)));

  // ==========================================================================
  // Commit acks and timed commits
  // ==========================================================================
  // Each commit taken is answered by one ack one to three cycles later,
  // unless a start or stop cancels it first. The commit time of a pending
  // commit is a multiple of 2^m, with m taken from the values at the commit.
  logic                   ack_owed;
  logic [            1:0] ack_age;
  logic                   ack_timed;
  logic [    `HX_T_W-1:0] taken_time;
  logic [    `HX_T_W-1:0] taken_span;
  logic [    `HX_T_W-1:0] span_now;
  logic [`HX_NUM_SUB-1:0] mask_old;
  logic [`HX_NUM_SUB-1:0] mask_new;

  always_comb begin
    span_now = '0;
    for (int u = 0; u < `HX_NUM_SUB; u++) begin
      mask_old[u] = high_blocks[`HX_MAX_BLOCKS*u+:`HX_MAX_BLOCKS] != '0;
      mask_new[u] = sub_blocks_shadow[`HX_MAX_BLOCKS*u+:`HX_MAX_BLOCKS] != '0;
      if (commit_subs[u] && mask_old[u]) begin
        span_now = span_now | ((`HX_T_W'(1) << high_intervals[`HX_INTERVAL_W*u+:`HX_INTERVAL_W]) - 1);
      end
      if (commit_subs[u] && mask_new[u]) begin
        span_now = span_now |
            ((`HX_T_W'(1) << sub_intervals_shadow[`HX_INTERVAL_W*u+:`HX_INTERVAL_W]) - 1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      ack_owed <= 1'b0;
      ack_age  <= '0;
    end else if (commit_take) begin
      ack_owed <= 1'b1;
      ack_age  <= 2'd1;
    end else if (commit_ack || run_start || run_stop) begin
      ack_owed <= 1'b0;
    end else if (ack_owed) begin
      ack_age <= ack_age + 2'd1;
    end
    if (commit_take) begin
      ack_timed  <= commit_timed;
      taken_time <= commit_time;
      taken_span <= span_now;
    end
  end

  a_ack_owed :
  assert property (@(posedge clk) disable iff (inactive) commit_ack |-> ack_owed)
  else $error("commit ack without a commit taken");

  a_ack_in_time :
  assert property (@(posedge clk) disable iff (inactive)
      ack_owed && ack_age == 2'd3 && !run_start && !run_stop |-> commit_ack)
  else $error("no commit ack within three cycles of the commit");

  a_late_with_ack :
  assert property (@(posedge clk) disable iff (inactive) commit_late |-> commit_ack && ack_timed)
  else $error("commit_late without the ack of a timed commit");

  a_pending_multiple :
  assert property (@(posedge clk) disable iff (inactive)
      commit_pending && !ack_owed |-> (commit_tc & taken_span) == '0)
  else $error("pending commit time %0d is not a multiple of 2^m", commit_tc);

  a_timed_tc :
  assert property (@(posedge clk) disable iff (inactive)
      commit_pending && !ack_owed && ack_timed |-> commit_tc == taken_time)
  else $error("pending timed commit at %0d, programmed %0d", commit_tc, taken_time);

  // The index entry of an opened frame is written in the cycle after its
  // fill_start, to the frame's first slot
  a_index_after_start :
  assert property (@(posedge clk) disable iff (inactive)
      fill_start |=> index_wr_valid && index_wr_slot == $past(
      fill_start_slot
  ))
  else $error("no Walsh index write after the fill_start of slot %0d", $past(fill_start_slot));

  a_index_from_start :
  assert property (@(posedge clk) disable iff (inactive) index_wr_valid |-> $past(fill_start))
  else $error("Walsh index write without a fill_start");

  c_timed_accepted :
  cover property (@(posedge clk) disable iff (inactive) timed_accept);

  c_timed_refused_late :
  cover property (@(posedge clk) disable iff (inactive) timed_resolve && timed_late);

  c_timed_refused_multiple :
  cover property (@(posedge clk) disable iff (inactive)
      timed_resolve && timed_misaligned && !timed_late);

  c_timed_pending_no_frame :
  cover property (@(posedge clk) disable iff (inactive) timed_accept && !anchor_valid);

  c_epoch_change :
  cover property (@(posedge clk) disable iff (inactive)
      tok_valid && tok_ready && !tok_stop && last_valid && tok_epochs != last_epochs);

  c_partial_epoch_change :
  cover property (@(posedge clk) disable iff (inactive)
      tok_valid && tok_ready && !tok_stop && last_valid && tok_epochs != last_epochs &&
      tok_epochs != ~last_epochs);

  // A frame waiting at the queue head holds its slot, so its bank is in use
  a_token_bank :
  assert property (@(posedge clk) disable iff (inactive)
      tok_valid && !tok_stop |-> bank_frames[tok_beam[`HX_BEAM_BANK_LSB]])
  else $error("token of bank %0d without its bank_frames bit", tok_beam[`HX_BEAM_BANK_LSB]);

  a_bank_frames_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) $past(rst) |-> bank_frames == '0)
  else $error("bank_frames set in the cycle after reset");

  c_both_banks :
  cover property (@(posedge clk) disable iff (inactive) bank_frames == 2'b11);

  c_window_full :
  cover property (@(posedge clk) disable iff (inactive) entry_valid == 2'b11);

endmodule
