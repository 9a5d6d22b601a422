// ============================================================================
// hx_ingest_config.v : configuration in force and commit time
// ============================================================================
`include "hx_defs.vh"

module hx_ingest_config #(
    parameter NUM_ANT = `HX_BUILD_NUM_ANT
) (
    input  wire                 clk,
    input  wire                 rst,
    // Control
    input  wire                 run_start,
    input  wire                 run_stop,
    input  wire                 accepting,
    input  wire                 commit,
    input  wire [`HX_CFG_W-1:0] cfg_shadow,
    input  wire [  NUM_ANT-1:0] ant_enable_shadow,
    // Window state
    input  wire                 decide,
    input  wire                 anchor_valid,
    input  wire [  `HX_T_W-1:0] anchor_t,
    // Header in stage 0
    input  wire [  `HX_T_W-1:0] header_t,
    output wire                 header_after,
    output wire [`HX_CFG_W-1:0] low_cfg,
    output wire [  NUM_ANT-1:0] low_enable,
    output wire                 low_epoch,
    output wire [`HX_CFG_W-1:0] high_cfg,
    output wire [  NUM_ANT-1:0] high_enable,
    output wire                 high_epoch,
    // Token queue
    input  wire                 push_valid,
    input  wire                 push_stop,
    input  wire                 push_epoch,
    input  wire [          3:0] queue_count,
    input  wire                 pop_valid,
    input  wire                 pop_stop,
    input  wire [`HX_CFG_W-1:0] pop_cfg,
    input  wire [  NUM_ANT-1:0] pop_enable,
    // Status
    output wire                 commit_pending,
    output wire                 commit_done,
    output wire [`HX_CFG_W-1:0] cfg_active,
    output wire [  NUM_ANT-1:0] ant_enable_active,
    output wire [  `HX_T_W-1:0] commit_t
);

  localparam T_W = `HX_T_W;
  localparam CFG_W = `HX_CFG_W;
  localparam INTERVAL_W = `HX_INTERVAL_W;

  // Reset values of CONFIG and the antenna enables
  localparam [CFG_W-1:0] CFG_RESET = 1 << `HX_CFG_GROUPS_LSB;
  localparam [T_W-1:0] T_ONE = 1;
  localparam [3:0] COUNT_ONE = 1;

  // Low bits of t inside one integration of 2^n frames
  function [T_W-1:0] interval_mask;
    input [INTERVAL_W-1:0] interval;
    begin
      interval_mask = (T_ONE << interval) - T_ONE;
    end
  endfunction

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  // Frames before the commit time take the low configuration, frames at or
  // after it the high one. Without a commit time both are the same.
  reg  [  CFG_W-1:0] low_cfg_reg;
  reg  [NUM_ANT-1:0] low_enable_reg;
  reg                low_epoch_reg;
  reg  [  CFG_W-1:0] high_cfg_reg;
  reg  [NUM_ANT-1:0] high_enable_reg;
  reg                high_epoch_reg;
  reg  [    T_W-1:0] high_mask_reg;
  reg                boundary_valid_reg;
  reg  [    T_W-1:0] boundary_last_reg;

  reg                pending_reg;
  reg                wait_reg;
  reg  [  CFG_W-1:0] shadow_cfg_reg;
  reg  [NUM_ANT-1:0] shadow_enable_reg;
  reg                armed_reg;
  reg  [        3:0] ahead_reg;
  reg                done_reg;
  reg  [  CFG_W-1:0] active_cfg_reg;
  reg  [NUM_ANT-1:0] active_enable_reg;

  // --------------------------------------------------------------------------
  // Commit resolve
  // --------------------------------------------------------------------------
  // A commit in a decision cycle resolves one cycle later, so that the anchor
  // includes the frame that decision opens. No header sits in stage 0 in a
  // decision cycle, and decisions are never in consecutive cycles.
  wire               take;
  wire               resolve;
  wire               at_once;
  wire [  CFG_W-1:0] shadow_cfg_now;
  wire [NUM_ANT-1:0] shadow_enable_now;
  wire [    T_W-1:0] boundary_last_now;
  wire               boundary_valid_now;
  wire [    T_W-1:0] header_diff;

  assign take = commit && accepting && !pending_reg && !wait_reg && !run_start && !run_stop;
  assign resolve = ((take && !decide) || wait_reg) && !run_start && !run_stop;
  assign at_once = resolve && !anchor_valid;

  assign shadow_cfg_now = wait_reg ? shadow_cfg_reg : cfg_shadow;
  assign shadow_enable_now = wait_reg ? shadow_enable_reg : ant_enable_shadow;

  // The commit time minus one is the anchor with the low bits of both
  // intervals set, so the larger interval decides
  assign boundary_last_now = resolve ? (anchor_t | high_mask_reg | interval_mask(
      shadow_cfg_now[`HX_CFG_INTERVAL_LSB+:INTERVAL_W]
  )) : boundary_last_reg;
  assign boundary_valid_now = resolve ? anchor_valid : boundary_valid_reg;

  // t - t_c is t + ~(t_c - 1); a clear sign bit is at or after t_c
  assign header_diff = header_t + ~boundary_last_now;
  assign header_after = at_once || (boundary_valid_now && !header_diff[T_W-1]);

  assign low_cfg = resolve ? high_cfg_reg : low_cfg_reg;
  assign low_enable = resolve ? high_enable_reg : low_enable_reg;
  assign low_epoch = resolve ? high_epoch_reg : low_epoch_reg;
  assign high_cfg = resolve ? shadow_cfg_now : high_cfg_reg;
  assign high_enable = resolve ? shadow_enable_now : high_enable_reg;
  assign high_epoch = resolve ? !high_epoch_reg : high_epoch_reg;

  always @(posedge clk) begin
    if (rst) begin
      low_cfg_reg        <= CFG_RESET;
      low_enable_reg     <= {NUM_ANT{1'b1}};
      low_epoch_reg      <= 1'b0;
      high_cfg_reg       <= CFG_RESET;
      high_enable_reg    <= {NUM_ANT{1'b1}};
      high_epoch_reg     <= 1'b0;
      high_mask_reg      <= {T_W{1'b0}};
      boundary_valid_reg <= 1'b0;
      boundary_last_reg  <= {T_W{1'b0}};
      pending_reg        <= 1'b0;
      wait_reg           <= 1'b0;
    end else if (run_start) begin
      low_cfg_reg        <= cfg_shadow;
      low_enable_reg     <= ant_enable_shadow;
      low_epoch_reg      <= !high_epoch_reg;
      high_cfg_reg       <= cfg_shadow;
      high_enable_reg    <= ant_enable_shadow;
      high_epoch_reg     <= !high_epoch_reg;
      high_mask_reg      <= interval_mask(cfg_shadow[`HX_CFG_INTERVAL_LSB+:INTERVAL_W]);
      boundary_valid_reg <= 1'b0;
      pending_reg        <= 1'b0;
      wait_reg           <= 1'b0;
    end else if (run_stop) begin
      pending_reg <= 1'b0;
      wait_reg    <= 1'b0;
    end else begin
      wait_reg <= take && decide;

      // At once: both configurations become the shadow
      if (at_once) begin
        low_cfg_reg        <= shadow_cfg_now;
        low_enable_reg     <= shadow_enable_now;
        low_epoch_reg      <= !high_epoch_reg;
        high_cfg_reg       <= shadow_cfg_now;
        high_enable_reg    <= shadow_enable_now;
        high_epoch_reg     <= !high_epoch_reg;
        high_mask_reg      <= interval_mask(shadow_cfg_now[`HX_CFG_INTERVAL_LSB+:INTERVAL_W]);
        boundary_valid_reg <= 1'b0;
      end else if (resolve) begin
        low_cfg_reg        <= high_cfg_reg;
        low_enable_reg     <= high_enable_reg;
        low_epoch_reg      <= high_epoch_reg;
        high_cfg_reg       <= shadow_cfg_now;
        high_enable_reg    <= shadow_enable_now;
        high_epoch_reg     <= !high_epoch_reg;
        high_mask_reg      <= interval_mask(shadow_cfg_now[`HX_CFG_INTERVAL_LSB+:INTERVAL_W]);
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
      shadow_cfg_reg    <= cfg_shadow;
      shadow_enable_reg <= ant_enable_shadow;
    end
  end

  // --------------------------------------------------------------------------
  // First token at or after the commit time
  // --------------------------------------------------------------------------
  // The token is counted down to the queue head, so that tokens of an earlier
  // run still in the queue cannot end the commit.
  wire first_push;
  wire leaves;

  assign first_push = pending_reg && !armed_reg && push_valid && !push_stop &&
      (push_epoch == high_epoch_reg);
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
  always @(posedge clk) begin
    if (rst) begin
      done_reg          <= 1'b0;
      active_cfg_reg    <= CFG_RESET;
      active_enable_reg <= {NUM_ANT{1'b1}};
    end else begin
      done_reg <= (at_once || leaves) && !run_start && !run_stop;
      if (run_start || at_once) begin
        active_cfg_reg    <= run_start ? cfg_shadow : shadow_cfg_now;
        active_enable_reg <= run_start ? ant_enable_shadow : shadow_enable_now;
      end else if (pop_valid && !pop_stop) begin
        active_cfg_reg    <= pop_cfg;
        active_enable_reg <= pop_enable;
      end
    end
  end

  assign commit_pending    = pending_reg || (wait_reg && anchor_valid);
  assign commit_done       = done_reg;
  assign cfg_active        = active_cfg_reg;
  assign ant_enable_active = active_enable_reg;
  assign commit_t          = boundary_last_reg + T_ONE;

endmodule
