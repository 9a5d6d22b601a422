// ============================================================================
// hx_ingest_window.v : frame window, anchor, close and retire rules
// ============================================================================
`include "hx_defs.vh"

module hx_ingest_window #(
    parameter NUM_ANT   = `HX_BUILD_NUM_ANT,
    parameter SUB_CFG_W = `HX_SUB_MASKS_W + `HX_SUB_INTERVALS_W + `HX_NUM_SUB
) (
    input  wire                       clk,
    input  wire                       rst,
    // Control
    input  wire                       run_start,
    input  wire                       run_stop,
    input  wire [               31:0] close_timeout,
    input  wire [                7:0] ahead_limit,
    input  wire [                6:0] quorum,
    output wire                       accepting,
    output wire                       running,
    output wire                       anchor_valid,
    output wire [        `HX_T_W-1:0] anchor_t,
    output wire                       anchor_update,
    output wire [        `HX_T_W-1:0] anchor_next_t,
    // Lookup, one cycle ahead of the decision
    input  wire [        `HX_T_W-1:0] lookup_t,
    input  wire [    `HX_GROUP_W-1:0] lookup_group,
    // Decision
    input  wire                       decide,
    input  wire [$clog2(NUM_ANT)-1:0] decide_ant,
    input  wire [      `HX_CFG_W-1:0] decide_cfg,
    input  wire [        NUM_ANT-1:0] decide_enable,
    input  wire [      SUB_CFG_W-1:0] decide_sub,
    input  wire [    `HX_WALSH_W-1:0] decide_walsh,
    input  wire [     `HX_BEAM_W-1:0] decide_beam,
    output wire                       decide_accept,
    output wire                       decide_late,
    output wire                       decide_duplicate,
    output wire                       decide_dropped,
    output wire                       decide_unanchored,
    output wire                       decide_entry,
    output wire [     `HX_SLOT_W-1:0] decide_slot,
    output wire [     `HX_SLOT_W-1:0] decide_slot2,
    // Packet completion
    input  wire                       set_valid,
    input  wire                       set_entry,
    input  wire [$clog2(NUM_ANT)-1:0] set_ant,
    output wire [                1:0] entry_open,
    // Frame buffer slots
    input  wire [  `HX_NUM_SLOTS-1:0] slot_free,
    output wire                       fill_start,
    output wire [     `HX_SLOT_W-1:0] fill_start_slot,
    output wire                       fill_start_pair,
    output wire [     `HX_SLOT_W-1:0] fill_start_slot2,
    output wire                       fill_done,
    output wire [     `HX_SLOT_W-1:0] fill_done_slot,
    output wire                       fill_done_pair,
    output wire [     `HX_SLOT_W-1:0] fill_done_slot2,
    // Token queue
    output wire                       push_valid,
    output wire                       push_stop,
    output wire [        `HX_T_W-1:0] push_t,
    output wire [    `HX_GROUP_W-1:0] push_group,
    output wire [     `HX_SLOT_W-1:0] push_slot,
    output wire [     `HX_SLOT_W-1:0] push_slot2,
    output wire [        NUM_ANT-1:0] push_mask,
    output wire [      `HX_CFG_W-1:0] push_cfg,
    output wire [        NUM_ANT-1:0] push_enable,
    output wire [      SUB_CFG_W-1:0] push_sub,
    output wire [    `HX_WALSH_W-1:0] push_walsh,
    output wire [     `HX_BEAM_W-1:0] push_beam,
    // Frame events
    output wire                       frame_accepted,
    output wire                       frame_dropped,
    output wire                       frame_timeout,
    output wire                       frame_incomplete
);

  localparam T_W = `HX_T_W;
  localparam GROUP_W = `HX_GROUP_W;
  localparam SLOT_W = `HX_SLOT_W;
  localparam NUM_SLOTS = `HX_NUM_SLOTS;
  localparam CFG_W = `HX_CFG_W;
  localparam WALSH_W = `HX_WALSH_W;
  localparam BEAM_W = `HX_BEAM_W;
  localparam QUORUM_W = 7;
  localparam LIMIT_W = 8;

  localparam [1:0] RUN_STOPPED = 2'd0;
  localparam [1:0] RUN_RUNNING = 2'd1;
  localparam [1:0] RUN_STOPPING = 2'd2;

  localparam [QUORUM_W-1:0] COUNT_ONE = 1;
  localparam [31:0] TIMER_ONE = 1;

  integer                 k;
  integer                 entry;

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  reg     [          1:0] run_state_reg;

  // Two physical entries, with oldest_reg naming the older one
  reg     [          1:0] valid_reg;
  reg     [          1:0] closed_reg;
  reg     [          1:0] dropped_reg;
  reg     [      T_W-1:0] entry_t_reg            [0:1];
  reg     [  GROUP_W-1:0] entry_group_reg        [0:1];
  reg     [   SLOT_W-1:0] entry_slot_reg         [0:1];
  reg     [   SLOT_W-1:0] entry_slot2_reg        [0:1];
  reg     [  NUM_ANT-1:0] bitmap_reg             [0:1];
  reg     [    CFG_W-1:0] entry_cfg_reg          [0:1];
  reg     [  NUM_ANT-1:0] entry_enable_reg       [0:1];
  reg     [SUB_CFG_W-1:0] entry_sub_reg          [0:1];
  reg     [  WALSH_W-1:0] entry_walsh_reg        [0:1];
  reg     [   BEAM_W-1:0] entry_beam_reg         [0:1];
  reg     [         31:0] timer_reg              [0:1];
  reg     [          1:0] timer_done_reg;
  reg                     oldest_reg;

  reg                     hwm_valid_reg;
  reg     [      T_W-1:0] hwm_t_reg;
  reg     [  GROUP_W-1:0] hwm_group_reg;

  reg                     anchor_valid_reg;
  reg     [      T_W-1:0] anchor_t_reg;

  reg                     candidate_valid_reg;
  reg     [      T_W-1:0] candidate_t_reg;
  reg     [  NUM_ANT-1:0] candidate_bits_reg;
  reg     [ QUORUM_W-1:0] candidate_count_reg;

  // Retire of the previous cycle, for the lookup remap
  reg                     retired_reg;
  reg                     retired_entry_reg;

  // --------------------------------------------------------------------------
  // Lookup stage
  // --------------------------------------------------------------------------
  // Serial differences against the state of this cycle. The decision follows
  // in the next cycle, and a retire in between is remapped there.
  wire    [      T_W-1:0] diff_entry             [0:1];
  wire    [      T_W-1:0] diff_hwm;
  wire    [      T_W-1:0] diff_anchor;

  reg     [          1:0] lookup_equal_reg;
  reg     [          1:0] lookup_later_reg;
  reg                     lookup_later_hwm_reg;
  reg     [      T_W-1:0] lookup_anchor_diff_reg;
  reg                     lookup_candidate_reg;
  reg     [      T_W-1:0] lookup_t_reg;
  reg     [  GROUP_W-1:0] lookup_group_reg;

  assign diff_entry[0] = lookup_t - entry_t_reg[0];
  assign diff_entry[1] = lookup_t - entry_t_reg[1];
  assign diff_hwm      = lookup_t - hwm_t_reg;
  assign diff_anchor   = lookup_t - anchor_t_reg;

  always @(posedge clk) begin
    for (k = 0; k < 2; k = k + 1) begin
      lookup_equal_reg[k] <= (lookup_t == entry_t_reg[k]) && (lookup_group == entry_group_reg[k]);
      lookup_later_reg[k] <= ((lookup_t != entry_t_reg[k]) && !diff_entry[k][T_W-1]) ||
          ((lookup_t == entry_t_reg[k]) && (lookup_group > entry_group_reg[k]));
    end
    lookup_later_hwm_reg <= ((lookup_t != hwm_t_reg) && !diff_hwm[T_W-1]) ||
        ((lookup_t == hwm_t_reg) && (lookup_group > hwm_group_reg));
    lookup_anchor_diff_reg <= diff_anchor;
    lookup_candidate_reg <= (lookup_t == candidate_t_reg);
    lookup_t_reg <= lookup_t;
    lookup_group_reg <= lookup_group;
  end

  // --------------------------------------------------------------------------
  // Close conditions
  // --------------------------------------------------------------------------
  wire [1:0] open;
  wire [1:0] complete;
  wire [1:0] timer_done;
  wire [1:0] close_complete_now;
  wire [1:0] close_timeout_now;
  wire [1:0] close_stop_now;
  wire [1:0] closed_now;

  assign open = valid_reg & ~closed_reg;

  genvar e;
  generate
    for (e = 0; e < 2; e = e + 1) begin : g_close
      assign complete[e]       = &(bitmap_reg[e] | ~entry_enable_reg[e]);
      assign close_stop_now[e] = open[e] && (run_state_reg == RUN_STOPPING);
    end
  endgenerate

  // One timeout per cycle, so that every FRAME_TIMEOUT is a separate pulse
  assign close_complete_now = open & complete;
  // The zero test of the timer is registered, out of the decision path
  assign timer_done = timer_done_reg;

  assign close_timeout_now[0] = open[0] && timer_done[0] && !complete[0];
  assign close_timeout_now[1] = open[1] && timer_done[1] && !complete[1] && !close_timeout_now[0];

  assign closed_now = closed_reg | close_complete_now | close_timeout_now | close_stop_now;
  assign entry_open = valid_reg & ~closed_now;

  // --------------------------------------------------------------------------
  // Decision
  // --------------------------------------------------------------------------
  wire                remap;
  wire                later_hwm;
  wire                hwm_valid;
  wire [         1:0] match;
  wire                match_entry;
  wire [         1:0] bit_held;
  wire [         1:0] gone;
  wire                late_mark;
  wire                full;
  wire                free_entry;
  wire                older_than_both;
  wire                new_frame;
  wire                in_limit;
  wire                anchored;
  wire                candidate_hit;
  wire                candidate_has;
  wire [QUORUM_W-1:0] candidate_count_after;
  wire                quorum_met;
  wire                open_frame;
  wire                force_retire;
  wire                new_entry;
  wire                new_oldest;
  wire                decide_wide;
  wire                slot_found;
  reg  [  SLOT_W-1:0] slot_pick;
  reg  [  SLOT_W-1:0] slot_pick2;
  reg                 slot_found2;
  wire                anchor_later;

  assign remap = retired_reg;
  assign later_hwm = remap ? lookup_later_reg[retired_entry_reg] : lookup_later_hwm_reg;
  assign hwm_valid = remap || hwm_valid_reg;

  assign match[0] = valid_reg[0] && lookup_equal_reg[0];
  assign match[1] = valid_reg[1] && lookup_equal_reg[1];
  assign match_entry = match[1];
  assign bit_held[0] = bitmap_reg[0][decide_ant];
  assign bit_held[1] = bitmap_reg[1][decide_ant];

  // A closed entry with no open entry ahead of it counts as gone, since its
  // token leaves at once and the high-water mark is about to take its key.
  assign gone[0] = valid_reg[0] && closed_now[0] && (!oldest_reg || !valid_reg[1] || closed_now[1]);
  assign gone[1] = valid_reg[1] && closed_now[1] && (oldest_reg || !valid_reg[0] || closed_now[0]);
  assign late_mark = (hwm_valid && !later_hwm) || |(gone & ~lookup_later_reg);

  assign full = &valid_reg;
  assign free_entry = valid_reg[0];
  assign older_than_both = full && !lookup_later_reg[oldest_reg];
  assign new_frame = decide && !late_mark && (match == 2'b00);

  // Anchor window: not later than the anchor, or at most AHEAD_LIMIT later
  assign in_limit = (lookup_anchor_diff_reg[T_W-2:LIMIT_W] == {(T_W - 1 - LIMIT_W) {1'b0}}) &&
      (lookup_anchor_diff_reg[LIMIT_W-1:0] <= ahead_limit);
  assign anchored = anchor_valid_reg && (lookup_anchor_diff_reg[T_W-1] || in_limit);
  assign anchor_later = !lookup_anchor_diff_reg[T_W-1] && (lookup_anchor_diff_reg != {T_W{1'b0}});

  assign candidate_hit = candidate_valid_reg && lookup_candidate_reg;
  assign candidate_has = candidate_hit && candidate_bits_reg[decide_ant];
  assign candidate_count_after = !candidate_hit ? COUNT_ONE :
      candidate_has ? candidate_count_reg : candidate_count_reg + COUNT_ONE;
  assign quorum_met = (candidate_count_after >= quorum);

  assign open_frame = new_frame && (anchored || quorum_met) && !older_than_both;
  assign force_retire = open_frame && full;
  assign new_entry = full ? oldest_reg : free_entry;

  // The new frame is older than the entry that stays if the key is not later
  assign new_oldest   = full ? !lookup_later_reg[!oldest_reg] :
      !(valid_reg[!free_entry] && lookup_later_reg[!free_entry]);

  // Lowest free slot, and the next one for an 8-bit frame
  integer s;
  always @(*) begin
    slot_pick = {SLOT_W{1'b0}};
    for (s = NUM_SLOTS - 1; s >= 0; s = s - 1) begin
      if (slot_free[s]) begin
        slot_pick = s[SLOT_W-1:0];
      end
    end
  end

  integer s2;
  always @(*) begin
    slot_pick2  = {SLOT_W{1'b0}};
    slot_found2 = 1'b0;
    for (s2 = NUM_SLOTS - 1; s2 >= 0; s2 = s2 - 1) begin
      if (slot_free[s2] && s2[SLOT_W-1:0] != slot_pick) begin
        slot_pick2  = s2[SLOT_W-1:0];
        slot_found2 = 1'b1;
      end
    end
  end

  assign decide_wide = decide_cfg[`HX_CFG_WIDTH_LSB];
  assign slot_found = decide_wide ? slot_found2 : |slot_free;

  assign decide_late = decide && (late_mark ||
      ((match != 2'b00) && !dropped_reg[match_entry] && !bit_held[match_entry] &&
      closed_now[match_entry]) || (new_frame && (anchored || quorum_met) && older_than_both));
  assign decide_dropped = decide && !late_mark &&
      (((match != 2'b00) && dropped_reg[match_entry]) || (open_frame && !slot_found));
  assign decide_duplicate = decide && !late_mark && (match != 2'b00) &&
      !dropped_reg[match_entry] && bit_held[match_entry];
  assign decide_unanchored = new_frame && !anchored && !quorum_met;
  assign decide_accept = decide && !late_mark &&
      (((match != 2'b00) && !dropped_reg[match_entry] && !bit_held[match_entry] &&
      !closed_now[match_entry]) || (open_frame && slot_found));
  assign decide_entry = (match != 2'b00) ? match_entry : new_entry;
  assign decide_slot = (match != 2'b00) ? entry_slot_reg[match_entry] : slot_pick;
  assign decide_slot2 = (match != 2'b00) ? entry_slot2_reg[match_entry] :
      (decide_wide ? slot_pick2 : slot_pick);

  // --------------------------------------------------------------------------
  // Retire
  // --------------------------------------------------------------------------
  // A background retire waits while a decision is made, so that at most one
  // token enters the queue per cycle and the lookup remap sees one retire.
  wire retire;
  wire retire_entry;
  wire retire_token;
  wire stop_marker;

  assign retire_entry = oldest_reg;
  assign retire = force_retire || (!decide && valid_reg[oldest_reg] && closed_reg[oldest_reg]);
  assign retire_token = retire && !dropped_reg[retire_entry];
  assign stop_marker = (run_state_reg == RUN_STOPPING) && (valid_reg == 2'b00) && !decide;

  assign push_valid = retire_token || stop_marker;
  assign push_stop = stop_marker;
  assign push_t = entry_t_reg[retire_entry];
  assign push_group = entry_group_reg[retire_entry];
  assign push_slot = entry_slot_reg[retire_entry];
  assign push_slot2 = entry_slot2_reg[retire_entry];
  assign push_mask = bitmap_reg[retire_entry];
  assign push_cfg = entry_cfg_reg[retire_entry];
  assign push_enable = entry_enable_reg[retire_entry];
  assign push_sub = entry_sub_reg[retire_entry];
  assign push_walsh = entry_walsh_reg[retire_entry];
  assign push_beam = entry_beam_reg[retire_entry];

  // Both slots of an 8-bit frame are named together
  assign fill_done = retire_token;
  assign fill_done_slot = entry_slot_reg[retire_entry];
  assign fill_done_pair = entry_cfg_reg[retire_entry][`HX_CFG_WIDTH_LSB];
  assign fill_done_slot2 = entry_slot2_reg[retire_entry];
  assign fill_start = open_frame && slot_found;
  assign fill_start_slot = slot_pick;
  assign fill_start_pair = decide_wide;
  assign fill_start_slot2 = decide_wide ? slot_pick2 : slot_pick;

  assign frame_accepted = retire_token;
  assign frame_incomplete = retire_token &&
      ((~bitmap_reg[retire_entry] & entry_enable_reg[retire_entry]) != {NUM_ANT{1'b0}});
  assign frame_dropped = open_frame && !slot_found;
  assign frame_timeout = |close_timeout_now;

  // --------------------------------------------------------------------------
  // Entry update
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      valid_reg   <= 2'b00;
      closed_reg  <= 2'b00;
      dropped_reg <= 2'b00;
      oldest_reg  <= 1'b0;
      for (entry = 0; entry < 2; entry = entry + 1) begin
        bitmap_reg[entry] <= {NUM_ANT{1'b0}};
        timer_reg[entry]  <= 32'd0;
      end
      timer_done_reg <= 2'b00;
    end else begin

      // Closes, timers and completed packets
      closed_reg <= closed_now;
      for (entry = 0; entry < 2; entry = entry + 1) begin
        if (open[entry] && !timer_done[entry]) begin
          timer_reg[entry]      <= timer_reg[entry] - TIMER_ONE;
          timer_done_reg[entry] <= (timer_reg[entry] == TIMER_ONE);
        end
        if (set_valid && set_entry == entry[0]) begin
          bitmap_reg[entry][set_ant] <= 1'b1;
        end
      end

      // Leave the window
      if (retire) begin
        valid_reg[retire_entry] <= 1'b0;
        oldest_reg <= !retire_entry;
      end

      // Open a frame
      if (open_frame) begin
        valid_reg[new_entry]        <= 1'b1;
        closed_reg[new_entry]       <= 1'b0;
        dropped_reg[new_entry]      <= !slot_found;
        entry_t_reg[new_entry]      <= lookup_t_reg;
        entry_group_reg[new_entry]  <= lookup_group_reg;
        entry_slot_reg[new_entry]   <= slot_pick;
        entry_slot2_reg[new_entry]  <= decide_wide ? slot_pick2 : slot_pick;
        entry_cfg_reg[new_entry]    <= decide_cfg;
        entry_enable_reg[new_entry] <= decide_enable;
        entry_sub_reg[new_entry]    <= decide_sub;
        entry_walsh_reg[new_entry]  <= decide_walsh;
        entry_beam_reg[new_entry]   <= decide_beam;
        bitmap_reg[new_entry]       <= {NUM_ANT{1'b0}};
        timer_reg[new_entry]        <= close_timeout;
        timer_done_reg[new_entry]   <= (close_timeout == 32'd0);
        oldest_reg                  <= new_oldest ? new_entry : !new_entry;
      end
    end
  end

  // --------------------------------------------------------------------------
  // High-water mark, anchor and candidates
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      hwm_valid_reg       <= 1'b0;
      anchor_valid_reg    <= 1'b0;
      candidate_valid_reg <= 1'b0;
      retired_reg         <= 1'b0;
      retired_entry_reg   <= 1'b0;
    end else begin
      retired_reg       <= retire && !decide;
      retired_entry_reg <= retire_entry;

      if (retire) begin
        hwm_valid_reg <= 1'b1;
        hwm_t_reg     <= entry_t_reg[retire_entry];
        hwm_group_reg <= entry_group_reg[retire_entry];
      end

      if (anchor_update) begin
        anchor_valid_reg <= 1'b1;
        anchor_t_reg     <= lookup_t_reg;
      end

      if (decide_unanchored) begin
        candidate_valid_reg <= 1'b1;
        candidate_t_reg     <= lookup_t_reg;
        candidate_count_reg <= candidate_count_after;
        if (candidate_hit) begin
          candidate_bits_reg[decide_ant] <= 1'b1;
        end else begin
          candidate_bits_reg             <= {NUM_ANT{1'b0}};
          candidate_bits_reg[decide_ant] <= 1'b1;
        end
      end else if (new_frame && !anchored && quorum_met) begin
        candidate_valid_reg <= 1'b0;
      end

      if (run_start) begin
        hwm_valid_reg       <= 1'b0;
        anchor_valid_reg    <= 1'b0;
        candidate_valid_reg <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Run state
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      run_state_reg <= RUN_STOPPED;
    end else begin
      case (run_state_reg)
        RUN_STOPPED: begin
          if (run_start && !run_stop) begin
            run_state_reg <= RUN_RUNNING;
          end
        end
        RUN_RUNNING: begin
          if (run_stop) begin
            run_state_reg <= RUN_STOPPING;
          end
        end
        default: begin
          if (stop_marker) begin
            run_state_reg <= RUN_STOPPED;
          end
        end
      endcase
    end
  end

  assign anchor_valid = anchor_valid_reg;
  assign anchor_t = anchor_t_reg;
  assign anchor_update = open_frame && (!anchor_valid_reg || anchor_later);
  assign anchor_next_t = lookup_t_reg;
  // A header in the cycle in which STOP takes effect is already refused
  assign accepting = (run_state_reg == RUN_RUNNING) && !run_stop;
  assign running = (run_state_reg != RUN_STOPPED);

endmodule
