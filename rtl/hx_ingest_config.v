// ============================================================================
// hx_ingest_config.v : configuration in force and commit time
// ============================================================================
`include "hx_defs.vh"

module hx_ingest_config #(
    parameter NUM_ANT   = `HX_BUILD_NUM_ANT,
    parameter SUB_CFG_W = `HX_SUB_MASKS_W + `HX_SUB_INTERVALS_W + `HX_NUM_SUB,
    parameter SK_CFG_W  = `HX_SK_WINDOWS_W + `HX_NUM_SUB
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
    // Window state
    input  wire                           decide,
    input  wire                           anchor_valid,
    input  wire [            `HX_T_W-1:0] anchor_t,
    // Header in stage 0
    input  wire [            `HX_T_W-1:0] header_t,
    output wire                           header_after,
    output wire [          `HX_CFG_W-1:0] low_cfg,
    output wire [            NUM_ANT-1:0] low_enable,
    output wire [          SUB_CFG_W-1:0] low_sub,
    output wire [          `HX_CFG_W-1:0] high_cfg,
    output wire [            NUM_ANT-1:0] high_enable,
    output wire [          SUB_CFG_W-1:0] high_sub,
    output wire [           SK_CFG_W-1:0] low_sk,
    output wire [           SK_CFG_W-1:0] high_sk,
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
    // Status
    output wire                           commit_pending,
    output wire                           commit_done,
    output wire [          `HX_CFG_W-1:0] cfg_active,
    output wire [            NUM_ANT-1:0] ant_enable_active,
    output wire [    `HX_SUB_MASKS_W-1:0] sub_blocks_active,
    output wire [`HX_SUB_INTERVALS_W-1:0] sub_intervals_active,
    output wire [        `HX_NUM_SUB-1:0] sk_enable_active,
    output wire [   `HX_SK_WINDOWS_W-1:0] sk_windows_active,
    output wire [            `HX_T_W-1:0] commit_t
);

  localparam T_W = `HX_T_W;
  localparam CFG_W = `HX_CFG_W;
  localparam INTERVAL_W = `HX_INTERVAL_W;
  localparam NUM_SUB = `HX_NUM_SUB;
  localparam BLOCKS = `HX_MAX_BLOCKS;
  localparam MASKS_W = `HX_SUB_MASKS_W;
  localparam INTERVALS_W = `HX_SUB_INTERVALS_W;
  localparam NUM_BLOCKS = NUM_ANT / `HX_ANT_PER_BLOCK;
  localparam WINDOW_W = `HX_SK_WINDOW_W;
  localparam WINDOWS_W = `HX_SK_WINDOWS_W;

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
  reg                    boundary_valid_reg;
  reg  [        T_W-1:0] boundary_last_reg;

  reg                    pending_reg;
  reg                    wait_reg;
  reg  [      CFG_W-1:0] shadow_cfg_reg;
  reg  [    NUM_ANT-1:0] shadow_enable_reg;
  reg  [    MASKS_W-1:0] shadow_blocks_reg;
  reg  [INTERVALS_W-1:0] shadow_intervals_reg;
  reg  [    NUM_SUB-1:0] shadow_subs_reg;
  reg  [   SK_CFG_W-1:0] shadow_sk_reg;
  reg                    armed_reg;
  reg  [            3:0] ahead_reg;
  reg                    done_reg;
  reg  [      CFG_W-1:0] active_cfg_reg;
  reg  [    NUM_ANT-1:0] active_enable_reg;
  reg  [    MASKS_W-1:0] active_blocks_reg;
  reg  [INTERVALS_W-1:0] active_intervals_reg;
  reg  [   SK_CFG_W-1:0] active_sk_reg;

  wire [    MASKS_W-1:0] high_blocks = high_sub_reg[SUB_CFG_W-1-:MASKS_W];
  wire [INTERVALS_W-1:0] high_intervals = high_sub_reg[NUM_SUB+:INTERVALS_W];
  wire [    NUM_SUB-1:0] high_epochs = high_sub_reg[0+:NUM_SUB];

  // --------------------------------------------------------------------------
  // Commit resolve
  // --------------------------------------------------------------------------
  // A commit in a decision cycle resolves one cycle later, so that the anchor
  // includes the frame that decision opens. No header sits in stage 0 in a
  // decision cycle, and decisions are never in consecutive cycles.
  wire                   take;
  wire                   resolve;
  wire                   at_once;
  wire [      CFG_W-1:0] shadow_cfg_now;
  wire [    NUM_ANT-1:0] shadow_enable_now;
  wire [    MASKS_W-1:0] shadow_blocks_now;
  wire [INTERVALS_W-1:0] shadow_intervals_now;
  wire [    NUM_SUB-1:0] named;
  wire [   SK_CFG_W-1:0] shadow_sk_now;
  wire [        T_W-1:0] boundary_last_now;
  wire                   boundary_valid_now;
  wire [        T_W-1:0] header_diff;

  assign take = commit && accepting && !pending_reg && !wait_reg && !run_start && !run_stop;
  assign resolve = ((take && !decide) || wait_reg) && !run_start && !run_stop;
  assign at_once = resolve && !anchor_valid;

  assign shadow_cfg_now = wait_reg ? shadow_cfg_reg : cfg_shadow;
  assign shadow_enable_now = wait_reg ? shadow_enable_reg : ant_enable_shadow;
  assign shadow_blocks_now = wait_reg ? shadow_blocks_reg : sub_blocks_shadow;
  assign shadow_intervals_now = wait_reg ? shadow_intervals_reg : sub_intervals_shadow;
  assign named = wait_reg ? shadow_subs_reg : commit_subs;
  assign shadow_sk_now = wait_reg ? shadow_sk_reg : {sk_windows_shadow, sk_enable_shadow};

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
  assign boundary_last_now = resolve ? (anchor_t | span_old[0] | span_old[1] | span_old[2] |
      span_old[3] | span_new[0] | span_new[1] | span_new[2] | span_new[3]) : boundary_last_reg;
  assign boundary_valid_now = resolve ? anchor_valid : boundary_valid_reg;

  // t - t_c is t + ~(t_c - 1); a clear sign bit is at or after t_c
  assign header_diff = header_t + ~boundary_last_now;
  assign header_after = at_once || (boundary_valid_now && !header_diff[T_W-1]);

  assign low_cfg = resolve ? high_cfg_reg : low_cfg_reg;
  assign low_enable = resolve ? high_enable_reg : low_enable_reg;
  assign low_sub = resolve ? high_sub_reg : low_sub_reg;
  assign high_cfg = resolve ? merged_cfg : high_cfg_reg;
  assign high_enable = resolve ? shadow_enable_now : high_enable_reg;
  assign high_sub = resolve ? merged_sub : high_sub_reg;
  assign low_sk = resolve ? high_sk_reg : low_sk_reg;
  assign high_sk = resolve ? merged_sk : high_sk_reg;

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
      boundary_valid_reg <= 1'b0;
      boundary_last_reg  <= {T_W{1'b0}};
      pending_reg        <= 1'b0;
      wait_reg           <= 1'b0;
    end else if (run_start) begin
      low_cfg_reg        <= start_cfg;
      low_enable_reg     <= ant_enable_shadow;
      low_sub_reg        <= start_sub;
      high_cfg_reg       <= start_cfg;
      high_enable_reg    <= ant_enable_shadow;
      high_sub_reg       <= start_sub;
      low_sk_reg         <= start_sk;
      high_sk_reg        <= start_sk;
      boundary_valid_reg <= 1'b0;
      pending_reg        <= 1'b0;
      wait_reg           <= 1'b0;
    end else if (run_stop) begin
      pending_reg <= 1'b0;
      wait_reg    <= 1'b0;
    end else begin
      wait_reg <= take && decide;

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
        boundary_valid_reg <= 1'b0;
      end else if (resolve) begin
        low_cfg_reg        <= high_cfg_reg;
        low_enable_reg     <= high_enable_reg;
        low_sub_reg        <= high_sub_reg;
        high_cfg_reg       <= merged_cfg;
        high_enable_reg    <= shadow_enable_now;
        high_sub_reg       <= merged_sub;
        low_sk_reg         <= high_sk_reg;
        high_sk_reg        <= merged_sk;
        boundary_valid_reg <= 1'b1;
        boundary_last_reg  <= boundary_last_now;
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
  // Configuration in force
  // --------------------------------------------------------------------------
  // Tokens carry no SK values. Every token still queued or in the window
  // belongs to the low or the high configuration, and the epochs tell which,
  // because a commit is taken only after every frame before the last commit
  // time has left.
  wire [SK_CFG_W-1:0] pop_sk;

  assign pop_sk = (pop_sub[0+:NUM_SUB] == high_epochs) ? high_sk_reg : low_sk_reg;

  always @(posedge clk) begin
    if (rst) begin
      done_reg             <= 1'b0;
      active_cfg_reg       <= CFG_RESET;
      active_enable_reg    <= {NUM_ANT{1'b1}};
      active_blocks_reg    <= BLOCKS_RESET;
      active_intervals_reg <= {INTERVALS_W{1'b0}};
      active_sk_reg        <= SK_RESET;
    end else begin
      done_reg <= (at_once || leaves) && !run_start && !run_stop;
      if (run_start) begin
        active_cfg_reg       <= start_cfg;
        active_enable_reg    <= ant_enable_shadow;
        active_blocks_reg    <= sub_blocks_shadow;
        active_intervals_reg <= sub_intervals_shadow;
        active_sk_reg        <= start_sk;
      end else if (at_once) begin
        active_cfg_reg       <= merged_cfg;
        active_enable_reg    <= shadow_enable_now;
        active_blocks_reg    <= merged_blocks;
        active_intervals_reg <= merged_intervals;
        active_sk_reg        <= merged_sk;
      end else if (pop_valid && !pop_stop) begin
        active_cfg_reg       <= pop_cfg;
        active_enable_reg    <= pop_enable;
        active_blocks_reg    <= pop_sub[SUB_CFG_W-1-:MASKS_W];
        active_intervals_reg <= pop_sub[NUM_SUB+:INTERVALS_W];
        active_sk_reg        <= pop_sk;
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
  assign commit_t             = boundary_last_reg + T_ONE;

endmodule
