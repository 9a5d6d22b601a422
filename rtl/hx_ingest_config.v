// ============================================================================
// hx_ingest_config.v : configuration in force and commit time
// ============================================================================
`include "hx_defs.vh"

module hx_ingest_config #(
    parameter NUM_ANT   = `HX_BUILD_NUM_ANT,
    parameter SUB_CFG_W = `HX_SUB_MASKS_W + `HX_SUB_INTERVALS_W + `HX_NUM_SUB,
    parameter SK_CFG_W  = `HX_SK_WINDOWS_W + `HX_NUM_SUB,
    parameter INDEX_W   = `HX_WALSH_INDEX_W * NUM_ANT
) (
    input  wire                           clk,
    input  wire                           rst,
    // Control
    input  wire                           run_start,
    input  wire                           run_stop,
    input  wire                           accepting,
    input  wire                           commit,
    input  wire [          `HX_CFG_W-1:0] cfg_shadow,
    input  wire [            NUM_ANT-1:0] ant_enable_shadow,
    input  wire [    `HX_SUB_MASKS_W-1:0] sub_blocks_shadow,
    input  wire [`HX_SUB_INTERVALS_W-1:0] sub_intervals_shadow,
    input  wire [        `HX_NUM_SUB-1:0] commit_subs,
    input  wire [        `HX_NUM_SUB-1:0] sk_enable_shadow,
    input  wire [   `HX_SK_WINDOWS_W-1:0] sk_windows_shadow,
    input  wire [        `HX_WALSH_W-1:0] walsh_shadow,
    input  wire [            INDEX_W-1:0] walsh_index_shadow,
    input  wire [         `HX_BEAM_W-1:0] beam_shadow,
    input  wire                           commit_timed,
    input  wire [            `HX_T_W-1:0] commit_time,
    // Window state
    input  wire                           decide,
    input  wire                           anchor_valid,
    input  wire [            `HX_T_W-1:0] anchor_t,
    input  wire                           anchor_update,
    input  wire [            `HX_T_W-1:0] anchor_next_t,
    // Header in stage 0
    input  wire [            `HX_T_W-1:0] header_t,
    output wire                           header_after,
    output wire                           header_old,
    output wire [          `HX_CFG_W-1:0] low_cfg,
    output wire [            NUM_ANT-1:0] low_enable,
    output wire [          SUB_CFG_W-1:0] low_sub,
    output wire [          `HX_CFG_W-1:0] high_cfg,
    output wire [            NUM_ANT-1:0] high_enable,
    output wire [          SUB_CFG_W-1:0] high_sub,
    output wire [           SK_CFG_W-1:0] low_sk,
    output wire [           SK_CFG_W-1:0] high_sk,
    output wire [        `HX_WALSH_W-1:0] low_walsh,
    output wire [        `HX_WALSH_W-1:0] high_walsh,
    output wire [         `HX_BEAM_W-1:0] low_beam,
    output wire [         `HX_BEAM_W-1:0] high_beam,
    // Index entry of an opened frame
    input  wire                           open_valid,
    input  wire [         `HX_SLOT_W-1:0] open_slot,
    input  wire [        `HX_NUM_SUB-1:0] open_epochs,
    output wire                           index_wr_valid,
    output wire [         `HX_SLOT_W-1:0] index_wr_slot,
    output wire [            INDEX_W-1:0] index_wr_data,
    // Token queue
    input  wire                           push_valid,
    input  wire                           push_stop,
    input  wire [        `HX_NUM_SUB-1:0] push_epochs,
    input  wire [                    3:0] queue_count,
    input  wire                           pop_valid,
    input  wire                           pop_stop,
    input  wire [          `HX_CFG_W-1:0] pop_cfg,
    input  wire [            NUM_ANT-1:0] pop_enable,
    input  wire [          SUB_CFG_W-1:0] pop_sub,
    input  wire [        `HX_WALSH_W-1:0] pop_walsh,
    input  wire [         `HX_BEAM_W-1:0] pop_beam,
    // Status
    output wire                           commit_pending,
    output wire                           commit_done,
    output wire [          `HX_CFG_W-1:0] cfg_active,
    output wire [            NUM_ANT-1:0] ant_enable_active,
    output wire [    `HX_SUB_MASKS_W-1:0] sub_blocks_active,
    output wire [`HX_SUB_INTERVALS_W-1:0] sub_intervals_active,
    output wire [        `HX_NUM_SUB-1:0] sk_enable_active,
    output wire [   `HX_SK_WINDOWS_W-1:0] sk_windows_active,
    output wire [        `HX_WALSH_W-1:0] walsh_active,
    output wire [            INDEX_W-1:0] walsh_index_active,
    output wire [         `HX_BEAM_W-1:0] beam_active,
    output wire                           commit_ack,
    output wire                           commit_late,
    output wire [            `HX_T_W-1:0] commit_tc
);

  localparam T_W = `HX_T_W;
  localparam SLOT_W = `HX_SLOT_W;
  localparam CFG_W = `HX_CFG_W;
  localparam INTERVAL_W = `HX_INTERVAL_W;
  localparam NUM_SUB = `HX_NUM_SUB;
  localparam BLOCKS = `HX_MAX_BLOCKS;
  localparam MASKS_W = `HX_SUB_MASKS_W;
  localparam INTERVALS_W = `HX_SUB_INTERVALS_W;
  localparam NUM_BLOCKS = NUM_ANT / `HX_ANT_PER_BLOCK;
  localparam WINDOW_W = `HX_SK_WINDOW_W;
  localparam WINDOWS_W = `HX_SK_WINDOWS_W;
  localparam WALSH_W = `HX_WALSH_W;
  localparam BEAM_W = `HX_BEAM_W;

  // Reset values of CONFIG, the antenna enables and the subarrays
  localparam [CFG_W-1:0] CFG_RESET = 1 << `HX_CFG_GROUPS_LSB;
  localparam [BLOCKS-1:0] BUILD_BLOCKS = (1 << NUM_BLOCKS) - 1;
  localparam [MASKS_W-1:0] BLOCKS_RESET = {{(MASKS_W - BLOCKS) {1'b0}}, BUILD_BLOCKS};
  localparam [SUB_CFG_W-1:0] SUB_RESET = {BLOCKS_RESET, {INTERVALS_W{1'b0}}, {NUM_SUB{1'b0}}};
  localparam [WINDOW_W-1:0] WINDOW_RESET = {`HX_SK_UPPER_RESET, `HX_SK_LOWER_RESET};
  localparam [SK_CFG_W-1:0] SK_RESET = {{NUM_SUB{WINDOW_RESET}}, {NUM_SUB{1'b0}}};
  localparam [T_W-1:0] T_ONE = 1;
  localparam [3:0] COUNT_ONE = 1;

  // Low bits of t inside one integration of 2^n frames
  function [T_W-1:0] interval_mask;
    input [INTERVAL_W-1:0] interval;
    begin
      interval_mask = (T_ONE << interval) - T_ONE;
    end
  endfunction

  // Subarray fields {blocks, intervals, epochs}
  function [SUB_CFG_W-1:0] pack_sub;
    input [MASKS_W-1:0] blocks;
    input [INTERVALS_W-1:0] intervals;
    input [NUM_SUB-1:0] epochs;
    begin
      pack_sub = {blocks, intervals, epochs};
    end
  endfunction

  // Global fields with the interval of subarray 0
  function [CFG_W-1:0] with_interval;
    input [CFG_W-1:0] cfg;
    input [INTERVAL_W-1:0] interval;
    begin
      with_interval = cfg;
      with_interval[`HX_CFG_INTERVAL_LSB+:INTERVAL_W] = interval;
    end
  endfunction

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  // Frames before the commit time take the low configuration, frames at or
  // after it the high one. Without a commit time both are the same.
  reg  [      CFG_W-1:0] low_cfg_reg;
  reg  [    NUM_ANT-1:0] low_enable_reg;
  reg  [  SUB_CFG_W-1:0] low_sub_reg;
  reg  [      CFG_W-1:0] high_cfg_reg;
  reg  [    NUM_ANT-1:0] high_enable_reg;
  reg  [  SUB_CFG_W-1:0] high_sub_reg;
  reg  [   SK_CFG_W-1:0] low_sk_reg;
  reg  [   SK_CFG_W-1:0] high_sk_reg;
  reg  [    WALSH_W-1:0] low_walsh_reg;
  reg  [    WALSH_W-1:0] high_walsh_reg;
  reg  [    INDEX_W-1:0] low_index_reg;
  reg  [    INDEX_W-1:0] high_index_reg;
  reg  [     BEAM_W-1:0] low_beam_reg;
  reg  [     BEAM_W-1:0] high_beam_reg;
  reg                    boundary_valid_reg;
  reg  [        T_W-1:0] boundary_last_reg;
  reg                    oldest_valid_reg;
  reg  [        T_W-1:0] oldest_last_reg;

  reg                    pending_reg;
  reg                    wait_reg;
  reg  [      CFG_W-1:0] shadow_cfg_reg;
  reg  [    NUM_ANT-1:0] shadow_enable_reg;
  reg  [    MASKS_W-1:0] shadow_blocks_reg;
  reg  [INTERVALS_W-1:0] shadow_intervals_reg;
  reg  [    NUM_SUB-1:0] shadow_subs_reg;
  reg  [   SK_CFG_W-1:0] shadow_sk_reg;
  reg  [    WALSH_W-1:0] shadow_walsh_reg;
  reg  [    INDEX_W-1:0] shadow_index_reg;
  reg  [     BEAM_W-1:0] shadow_beam_reg;
  reg                    check_reg;
  reg  [        T_W-1:0] timed_t_reg;
  reg  [        T_W-1:0] timed_last_reg;
  reg                    timed_late_reg;
  reg                    timed_misaligned_reg;
  reg                    ack_reg;
  reg                    ack_late_reg;
  reg                    armed_reg;
  reg  [            3:0] ahead_reg;
  reg                    done_reg;
  reg  [      CFG_W-1:0] active_cfg_reg;
  reg  [    NUM_ANT-1:0] active_enable_reg;
  reg  [    MASKS_W-1:0] active_blocks_reg;
  reg  [INTERVALS_W-1:0] active_intervals_reg;
  reg  [   SK_CFG_W-1:0] active_sk_reg;
  reg  [    WALSH_W-1:0] active_walsh_reg;
  reg  [    INDEX_W-1:0] active_index_reg;
  reg  [     BEAM_W-1:0] active_beam_reg;

  wire [    MASKS_W-1:0] high_blocks = high_sub_reg[SUB_CFG_W-1-:MASKS_W];
  wire [INTERVALS_W-1:0] high_intervals = high_sub_reg[NUM_SUB+:INTERVALS_W];
  wire [    NUM_SUB-1:0] high_epochs = high_sub_reg[0+:NUM_SUB];

  // --------------------------------------------------------------------------
  // Commit resolve
  // --------------------------------------------------------------------------
  // A commit in a decision cycle resolves one cycle later, so that the anchor
  // includes the frame that decision opens. No header sits in stage 0 in a
  // decision cycle, and decisions are never in consecutive cycles.
  //
  // A timed commit registers its rule 11 compares in the cycle it is taken and
  // again in a decision cycle that follows, and resolves in the first cycle
  // after a check that is not a decision cycle. Each check sees every frame
  // opened up to and including its own cycle.
  wire                   take;
  wire                   held;
  wire                   untimed_resolve;
  wire                   timed_resolve;
  wire                   timed_accept;
  wire                   check;
  wire                   resolve;
  wire                   at_once;
  wire [      CFG_W-1:0] shadow_cfg_now;
  wire [    NUM_ANT-1:0] shadow_enable_now;
  wire [    MASKS_W-1:0] shadow_blocks_now;
  wire [INTERVALS_W-1:0] shadow_intervals_now;
  wire [    NUM_SUB-1:0] named;
  wire [   SK_CFG_W-1:0] shadow_sk_now;
  wire [    WALSH_W-1:0] shadow_walsh_now;
  wire [    INDEX_W-1:0] shadow_index_now;
  wire [     BEAM_W-1:0] shadow_beam_now;
  wire [        T_W-1:0] boundary_last_now;
  wire                   boundary_valid_now;
  wire [        T_W-1:0] header_diff;

  assign take = commit && accepting && !pending_reg && !wait_reg && !check_reg && !run_start &&
      !run_stop;
  assign held = wait_reg || check_reg;
  assign untimed_resolve = ((take && !commit_timed && !decide) || wait_reg) && !run_start &&
      !run_stop;
  assign timed_resolve = check_reg && !decide && !run_start && !run_stop;
  assign timed_accept = timed_resolve && !timed_late_reg && !timed_misaligned_reg;
  assign check = ((take && commit_timed) || (check_reg && decide)) && !run_start && !run_stop;
  assign resolve = untimed_resolve || timed_accept;
  assign at_once = untimed_resolve && !anchor_valid;

  assign shadow_cfg_now = held ? shadow_cfg_reg : cfg_shadow;
  assign shadow_enable_now = held ? shadow_enable_reg : ant_enable_shadow;
  assign shadow_blocks_now = held ? shadow_blocks_reg : sub_blocks_shadow;
  assign shadow_intervals_now = held ? shadow_intervals_reg : sub_intervals_shadow;
  assign named = held ? shadow_subs_reg : commit_subs;
  assign shadow_sk_now = held ? shadow_sk_reg : {sk_windows_shadow, sk_enable_shadow};
  assign shadow_walsh_now = held ? shadow_walsh_reg : walsh_shadow;
  assign shadow_index_now = held ? shadow_index_reg : walsh_index_shadow;
  assign shadow_beam_now = held ? shadow_beam_reg : beam_shadow;

  // Named subarrays take their shadow values, the others keep theirs
  wire [    MASKS_W-1:0] merged_blocks;
  wire [INTERVALS_W-1:0] merged_intervals;
  wire [    NUM_SUB-1:0] merged_epochs;
  wire [      CFG_W-1:0] merged_cfg;
  wire [  SUB_CFG_W-1:0] merged_sub;
  wire [   SK_CFG_W-1:0] merged_sk;
  wire [        T_W-1:0] span_old         [0:NUM_SUB-1];
  wire [        T_W-1:0] span_new         [0:NUM_SUB-1];

  genvar s;
  generate
    for (s = 0; s < NUM_SUB; s = s + 1) begin : g_merge
      assign merged_blocks[BLOCKS*s+:BLOCKS] = named[s] ? shadow_blocks_now[BLOCKS*s+:BLOCKS] :
          high_blocks[BLOCKS*s+:BLOCKS];
      assign merged_intervals[INTERVAL_W*s+:INTERVAL_W] = named[s] ?
          shadow_intervals_now[INTERVAL_W*s+:INTERVAL_W] : high_intervals[INTERVAL_W*s+:INTERVAL_W];
      assign merged_sk[s] = named[s] ? shadow_sk_now[s] : high_sk_reg[s];
      assign merged_sk[NUM_SUB+WINDOW_W*s+:WINDOW_W] = named[s] ?
          shadow_sk_now[NUM_SUB+WINDOW_W*s+:WINDOW_W] : high_sk_reg[NUM_SUB+WINDOW_W*s+:WINDOW_W];

      // Intervals of the named subarrays that have blocks, old and new
      assign span_old[s] = (named[s] && (high_blocks[BLOCKS*s+:BLOCKS] != 0)) ? interval_mask(
          high_intervals[INTERVAL_W*s+:INTERVAL_W]
      ) : {T_W{1'b0}};
      assign span_new[s] = (named[s] && (shadow_blocks_now[BLOCKS*s+:BLOCKS] != 0)) ? interval_mask(
          shadow_intervals_now[INTERVAL_W*s+:INTERVAL_W]
      ) : {T_W{1'b0}};
    end
  endgenerate

  assign merged_epochs = high_epochs ^ named;
  assign merged_cfg = with_interval(shadow_cfg_now, merged_intervals[0+:INTERVAL_W]);
  assign merged_sub = pack_sub(merged_blocks, merged_intervals, merged_epochs);

  // The commit time minus one is the anchor with the low bits of every
  // counted interval set, so the largest interval decides. The masks are
  // ORed rather than compared, which keeps the path ahead of the adder short.
  wire [T_W-1:0] span;

  assign span = span_old[0] | span_old[1] | span_old[2] | span_old[3] | span_new[0] |
      span_new[1] | span_new[2] | span_new[3];
  assign boundary_last_now = timed_accept ? timed_last_reg :
      untimed_resolve ? (anchor_t | span) : boundary_last_reg;
  assign boundary_valid_now = timed_accept || (untimed_resolve ? anchor_valid : boundary_valid_reg);

  // Rule 11 against the newest opened t, which is the decision's own t when
  // the frame that it opens moves the anchor
  wire [T_W-1:0] timed_t_now;
  wire [T_W-1:0] anchor_diff;
  wire [T_W-1:0] next_diff;
  wire           after_anchor;
  wire           after_next;

  assign timed_t_now = check_reg ? timed_t_reg : commit_time;
  assign anchor_diff = timed_t_now - anchor_t;
  assign next_diff = timed_t_now - anchor_next_t;
  assign after_anchor = (anchor_diff != {T_W{1'b0}}) && !anchor_diff[T_W-1];
  assign after_next = (next_diff != {T_W{1'b0}}) && !next_diff[T_W-1];

  always @(posedge clk) begin
    if (take) begin
      timed_t_reg    <= commit_time;
      timed_last_reg <= commit_time - T_ONE;
    end
    if (check) begin
      timed_late_reg       <= anchor_update ? !after_next : (anchor_valid && !after_anchor);
      timed_misaligned_reg <= (timed_t_now & span) != {T_W{1'b0}};
    end
  end

  // t - t_c is t + ~(t_c - 1); a clear sign bit is at or after t_c
  assign header_diff  = header_t + ~boundary_last_now;
  assign header_after = at_once || (boundary_valid_now && !header_diff[T_W-1]);

  // Frames before the commit time ahead of the newest one have no
  // configuration kept, and are all behind the high-water mark
  wire           oldest_valid_now;
  wire [T_W-1:0] oldest_last_now;
  wire [T_W-1:0] oldest_diff;

  assign oldest_valid_now = at_once ? 1'b0 : resolve ? boundary_valid_reg : oldest_valid_reg;
  assign oldest_last_now = resolve ? boundary_last_reg : oldest_last_reg;
  assign oldest_diff = header_t + ~oldest_last_now;
  assign header_old = oldest_valid_now && oldest_diff[T_W-1];

  assign low_cfg = resolve ? high_cfg_reg : low_cfg_reg;
  assign low_enable = resolve ? high_enable_reg : low_enable_reg;
  assign low_sub = resolve ? high_sub_reg : low_sub_reg;
  assign high_cfg = resolve ? merged_cfg : high_cfg_reg;
  assign high_enable = resolve ? shadow_enable_now : high_enable_reg;
  assign high_sub = resolve ? merged_sub : high_sub_reg;
  assign low_sk = resolve ? high_sk_reg : low_sk_reg;
  assign high_sk = resolve ? merged_sk : high_sk_reg;
  assign low_walsh = resolve ? high_walsh_reg : low_walsh_reg;
  assign high_walsh = resolve ? shadow_walsh_now : high_walsh_reg;
  assign low_beam = resolve ? high_beam_reg : low_beam_reg;
  assign high_beam = resolve ? shadow_beam_now : high_beam_reg;

  // Start: every value from the shadow, every epoch toggled
  wire [    CFG_W-1:0] start_cfg = with_interval(cfg_shadow, sub_intervals_shadow[0+:INTERVAL_W]);
  wire [SUB_CFG_W-1:0] start_sub = pack_sub(sub_blocks_shadow, sub_intervals_shadow, ~high_epochs);
  wire [ SK_CFG_W-1:0] start_sk = {sk_windows_shadow, sk_enable_shadow};

  always @(posedge clk) begin
    if (rst) begin
      low_cfg_reg        <= CFG_RESET;
      low_enable_reg     <= {NUM_ANT{1'b1}};
      low_sub_reg        <= SUB_RESET;
      high_cfg_reg       <= CFG_RESET;
      high_enable_reg    <= {NUM_ANT{1'b1}};
      high_sub_reg       <= SUB_RESET;
      low_sk_reg         <= SK_RESET;
      high_sk_reg        <= SK_RESET;
      low_walsh_reg      <= {WALSH_W{1'b0}};
      high_walsh_reg     <= {WALSH_W{1'b0}};
      low_index_reg      <= {INDEX_W{1'b0}};
      high_index_reg     <= {INDEX_W{1'b0}};
      low_beam_reg       <= {BEAM_W{1'b0}};
      high_beam_reg      <= {BEAM_W{1'b0}};
      boundary_valid_reg <= 1'b0;
      boundary_last_reg  <= {T_W{1'b0}};
      oldest_valid_reg   <= 1'b0;
      oldest_last_reg    <= {T_W{1'b0}};
      pending_reg        <= 1'b0;
      wait_reg           <= 1'b0;
      check_reg          <= 1'b0;
    end else if (run_start) begin
      low_cfg_reg        <= start_cfg;
      low_enable_reg     <= ant_enable_shadow;
      low_sub_reg        <= start_sub;
      high_cfg_reg       <= start_cfg;
      high_enable_reg    <= ant_enable_shadow;
      high_sub_reg       <= start_sub;
      low_sk_reg         <= start_sk;
      high_sk_reg        <= start_sk;
      low_walsh_reg      <= walsh_shadow;
      high_walsh_reg     <= walsh_shadow;
      low_index_reg      <= walsh_index_shadow;
      high_index_reg     <= walsh_index_shadow;
      low_beam_reg       <= beam_shadow;
      high_beam_reg      <= beam_shadow;
      boundary_valid_reg <= 1'b0;
      oldest_valid_reg   <= 1'b0;
      pending_reg        <= 1'b0;
      wait_reg           <= 1'b0;
      check_reg          <= 1'b0;
    end else if (run_stop) begin
      pending_reg <= 1'b0;
      wait_reg    <= 1'b0;
      check_reg   <= 1'b0;
    end else begin
      wait_reg  <= take && !commit_timed && decide;
      check_reg <= check;

      // At once: both configurations become the merged one
      if (at_once) begin
        low_cfg_reg        <= merged_cfg;
        low_enable_reg     <= shadow_enable_now;
        low_sub_reg        <= merged_sub;
        high_cfg_reg       <= merged_cfg;
        high_enable_reg    <= shadow_enable_now;
        high_sub_reg       <= merged_sub;
        low_sk_reg         <= merged_sk;
        high_sk_reg        <= merged_sk;
        low_walsh_reg      <= shadow_walsh_now;
        high_walsh_reg     <= shadow_walsh_now;
        low_index_reg      <= shadow_index_now;
        high_index_reg     <= shadow_index_now;
        low_beam_reg       <= shadow_beam_now;
        high_beam_reg      <= shadow_beam_now;
        boundary_valid_reg <= 1'b0;
        oldest_valid_reg   <= 1'b0;
      end else if (resolve) begin
        low_cfg_reg        <= high_cfg_reg;
        low_enable_reg     <= high_enable_reg;
        low_sub_reg        <= high_sub_reg;
        high_cfg_reg       <= merged_cfg;
        high_enable_reg    <= shadow_enable_now;
        high_sub_reg       <= merged_sub;
        low_sk_reg         <= high_sk_reg;
        high_sk_reg        <= merged_sk;
        low_walsh_reg      <= high_walsh_reg;
        high_walsh_reg     <= shadow_walsh_now;
        low_index_reg      <= high_index_reg;
        high_index_reg     <= shadow_index_now;
        low_beam_reg       <= high_beam_reg;
        high_beam_reg      <= shadow_beam_now;
        boundary_valid_reg <= 1'b1;
        boundary_last_reg  <= boundary_last_now;
        oldest_valid_reg   <= boundary_valid_reg;
        oldest_last_reg    <= boundary_last_reg;
        pending_reg        <= 1'b1;
      end

      if (pending_reg && armed_reg && pop_valid && ahead_reg == 4'd0) begin
        pending_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (take) begin
      shadow_cfg_reg       <= cfg_shadow;
      shadow_enable_reg    <= ant_enable_shadow;
      shadow_blocks_reg    <= sub_blocks_shadow;
      shadow_intervals_reg <= sub_intervals_shadow;
      shadow_subs_reg      <= commit_subs;
      shadow_sk_reg        <= {sk_windows_shadow, sk_enable_shadow};
      shadow_walsh_reg     <= walsh_shadow;
      shadow_index_reg     <= walsh_index_shadow;
      shadow_beam_reg      <= beam_shadow;
    end
  end

  // One ack per commit taken, late for a rule 11 refusal
  always @(posedge clk) begin
    if (rst) begin
      ack_reg      <= 1'b0;
      ack_late_reg <= 1'b0;
    end else begin
      ack_reg      <= untimed_resolve || timed_resolve;
      ack_late_reg <= timed_resolve && !timed_accept;
    end
  end

  // --------------------------------------------------------------------------
  // First token at or after the commit time
  // --------------------------------------------------------------------------
  // The token is counted down to the queue head, so that tokens of an earlier
  // run still in the queue cannot end the commit. A commit names at least one
  // subarray, so its epochs differ from those of every earlier frame.
  wire first_push;
  wire leaves;

  assign first_push = pending_reg && !armed_reg && push_valid && !push_stop &&
      (push_epochs == high_epochs);
  assign leaves = pending_reg && armed_reg && pop_valid && (ahead_reg == 4'd0);

  always @(posedge clk) begin
    if (rst || run_start || run_stop) begin
      armed_reg <= 1'b0;
      ahead_reg <= 4'd0;
    end else if (first_push) begin
      armed_reg <= 1'b1;
      ahead_reg <= queue_count - (pop_valid ? COUNT_ONE : 4'd0);
    end else if (leaves) begin
      armed_reg <= 1'b0;
    end else if (armed_reg && pop_valid) begin
      ahead_reg <= ahead_reg - COUNT_ONE;
    end
  end

  // --------------------------------------------------------------------------
  // Walsh index entry
  // --------------------------------------------------------------------------
  // The entry is chosen by the frame's epochs in the cycle of its fill_start.
  // No commit resolves between the frame's decision and that cycle, so the
  // low and high indices are still those that its header was checked with.
  reg               index_valid_reg;
  reg [ SLOT_W-1:0] index_slot_reg;
  reg [INDEX_W-1:0] index_data_reg;

  always @(posedge clk) begin
    if (rst) begin
      index_valid_reg <= 1'b0;
    end else begin
      index_valid_reg <= open_valid;
    end
  end

  always @(posedge clk) begin
    if (open_valid) begin
      index_slot_reg <= open_slot;
      index_data_reg <= (open_epochs == high_epochs) ? high_index_reg : low_index_reg;
    end
  end

  assign index_wr_valid = index_valid_reg;
  assign index_wr_slot  = index_slot_reg;
  assign index_wr_data  = index_data_reg;

  // --------------------------------------------------------------------------
  // Configuration in force
  // --------------------------------------------------------------------------
  // Tokens carry no SK values. Every token still queued or in the window
  // belongs to the low or the high configuration, and the epochs tell which,
  // because a commit is taken only after every frame before the last commit
  // time has left.
  wire [SK_CFG_W-1:0] pop_sk;
  wire [ INDEX_W-1:0] pop_index;

  assign pop_sk = (pop_sub[0+:NUM_SUB] == high_epochs) ? high_sk_reg : low_sk_reg;
  assign pop_index = (pop_sub[0+:NUM_SUB] == high_epochs) ? high_index_reg : low_index_reg;

  always @(posedge clk) begin
    if (rst) begin
      done_reg             <= 1'b0;
      active_cfg_reg       <= CFG_RESET;
      active_enable_reg    <= {NUM_ANT{1'b1}};
      active_blocks_reg    <= BLOCKS_RESET;
      active_intervals_reg <= {INTERVALS_W{1'b0}};
      active_sk_reg        <= SK_RESET;
      active_walsh_reg     <= {WALSH_W{1'b0}};
      active_index_reg     <= {INDEX_W{1'b0}};
      active_beam_reg      <= {BEAM_W{1'b0}};
    end else begin
      done_reg <= (at_once || leaves) && !run_start && !run_stop;
      if (run_start) begin
        active_cfg_reg       <= start_cfg;
        active_enable_reg    <= ant_enable_shadow;
        active_blocks_reg    <= sub_blocks_shadow;
        active_intervals_reg <= sub_intervals_shadow;
        active_sk_reg        <= start_sk;
        active_walsh_reg     <= walsh_shadow;
        active_index_reg     <= walsh_index_shadow;
        active_beam_reg      <= beam_shadow;
      end else if (at_once) begin
        active_cfg_reg       <= merged_cfg;
        active_enable_reg    <= shadow_enable_now;
        active_blocks_reg    <= merged_blocks;
        active_intervals_reg <= merged_intervals;
        active_sk_reg        <= merged_sk;
        active_walsh_reg     <= shadow_walsh_now;
        active_index_reg     <= shadow_index_now;
        active_beam_reg      <= shadow_beam_now;
      end else if (pop_valid && !pop_stop) begin
        active_cfg_reg       <= pop_cfg;
        active_enable_reg    <= pop_enable;
        active_blocks_reg    <= pop_sub[SUB_CFG_W-1-:MASKS_W];
        active_intervals_reg <= pop_sub[NUM_SUB+:INTERVALS_W];
        active_sk_reg        <= pop_sk;
        active_walsh_reg     <= pop_walsh;
        active_index_reg     <= pop_index;
        active_beam_reg      <= pop_beam;
      end
    end
  end

  assign commit_pending       = pending_reg || (wait_reg && anchor_valid);
  assign commit_done          = done_reg;
  assign cfg_active           = active_cfg_reg;
  assign ant_enable_active    = active_enable_reg;
  assign sub_blocks_active    = active_blocks_reg;
  assign sub_intervals_active = active_intervals_reg;
  assign sk_enable_active     = active_sk_reg[0+:NUM_SUB];
  assign sk_windows_active    = active_sk_reg[NUM_SUB+:WINDOWS_W];
  assign walsh_active         = active_walsh_reg;
  assign walsh_index_active   = active_index_reg;
  assign beam_active          = active_beam_reg;
  assign commit_ack           = ack_reg;
  assign commit_late          = ack_late_reg;
  assign commit_tc            = boundary_last_reg + T_ONE;

endmodule
