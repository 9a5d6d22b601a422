// ============================================================================
// hx_dump.v : integration boundaries, regions and frame marking
// ============================================================================
`include "hx_defs.vh"

module hx_dump #(
    parameter NUM_ANT = `HX_BUILD_NUM_ANT
) (
    input  wire                            clk,
    input  wire                            rst,
    input  wire                            s_tok_valid,
    output wire                            s_tok_ready,
    input  wire                            s_tok_stop,
    input  wire [             `HX_T_W-1:0] s_tok_t,
    input  wire [         `HX_GROUP_W-1:0] s_tok_group,
    input  wire [          `HX_SLOT_W-1:0] s_tok_slot,
    input  wire [          `HX_SLOT_W-1:0] s_tok_slot2,
    input  wire [             NUM_ANT-1:0] s_tok_mask,
    input  wire [           `HX_CFG_W-1:0] s_tok_cfg,
    input  wire                            s_tok_epoch,
    output wire                            m_frm_valid,
    input  wire                            m_frm_ready,
    output wire [          `HX_SLOT_W-1:0] m_frm_slot,
    output wire [          `HX_SLOT_W-1:0] m_frm_slot2,
    output wire [         `HX_GROUP_W-1:0] m_frm_group,
    output wire [             NUM_ANT-1:0] m_frm_mask,
    output wire [           `HX_CFG_W-1:0] m_frm_cfg,
    output wire                            m_frm_region,
    output wire                            m_frm_first,
    input  wire                            frame_done,
    input  wire                            sat_event,
    input  wire                            sat_region,
    input  wire [         `HX_GROUP_W-1:0] sat_group,
    input  wire                            err_valid,
    input  wire                            err_region,
    output wire                            m_update_valid,
    input  wire                            m_update_ready,
    output wire                            m_update_region,
    output wire [         `HX_GROUP_W-1:0] m_update_group,
    output wire [             NUM_ANT-1:0] m_update_mask,
    input  wire                            wgt_update_busy,
    input  wire                            wgt_sweep_busy,
    output wire                            m_region_valid,
    output wire                            m_region_id,
    output wire [             `HX_T_W-1:0] m_region_index,
    output wire [           `HX_CFG_W-1:0] m_region_cfg,
    output wire                            m_region_error,
    input  wire                            region_done,
    input  wire                            s_info_valid,
    output wire                            s_info_ready,
    input  wire [         `HX_GROUP_W-1:0] s_info_group,
    output wire [   `HX_FRAME_COUNT_W-1:0] info_frames,
    output wire                            info_saturated,
    output wire                            stop_done,
    output wire                            sweep_busy,
    output wire [2*`HX_REGION_STATE_W-1:0] region_state,
    output wire                            token_held
);

  localparam COUNT_W = `HX_FRAME_COUNT_W;
  localparam ENTRIES = `HX_NUM_REGIONS * `HX_MAX_GROUPS;
  localparam ENTRY_W = 1 + `HX_GROUP_W;
  localparam [ENTRY_W-1:0] LAST_ENTRY = ENTRIES[ENTRY_W-1:0] - 1'b1;

  // Frames in flight per region, up to a whole integration
  localparam PENDING_W = `HX_FRAME_COUNT_W + `HX_GROUP_W;
  localparam [PENDING_W-1:0] PENDING_ONE = 1;

  // --------------------------------------------------------------------------
  // Control states
  // --------------------------------------------------------------------------
  localparam STATE_W = 4;
  localparam [STATE_W-1:0] STATE_IDLE = 4'd0;
  localparam [STATE_W-1:0] STATE_INDEX = 4'd1;
  localparam [STATE_W-1:0] STATE_DECIDE = 4'd2;
  localparam [STATE_W-1:0] STATE_COUNT_READ = 4'd3;
  localparam [STATE_W-1:0] STATE_COUNT_WAIT = 4'd4;
  localparam [STATE_W-1:0] STATE_COUNT_WRITE = 4'd5;
  localparam [STATE_W-1:0] STATE_SEND = 4'd6;
  localparam [STATE_W-1:0] STATE_INFO_READ = 4'd7;
  localparam [STATE_W-1:0] STATE_INFO_WAIT = 4'd8;
  localparam [STATE_W-1:0] STATE_INFO_WRITE = 4'd9;

  reg  [    STATE_W-1:0] state_reg;
  reg  [    STATE_W-1:0] state_next;

  // --------------------------------------------------------------------------
  // Token register
  // --------------------------------------------------------------------------
  reg                    token_valid_reg;
  reg                    token_stop_reg;
  reg  [    `HX_T_W-1:0] token_t_reg;
  reg  [`HX_GROUP_W-1:0] token_group_reg;
  reg  [ `HX_SLOT_W-1:0] token_slot_reg;
  reg  [ `HX_SLOT_W-1:0] token_slot2_reg;
  reg  [    NUM_ANT-1:0] token_mask_reg;
  reg  [  `HX_CFG_W-1:0] token_cfg_reg;
  reg                    token_epoch_reg;

  wire                   token_accept = s_tok_valid && s_tok_ready;
  wire                   token_pop;

  always @(posedge clk) begin
    if (rst) begin
      token_valid_reg <= 1'b0;
    end else if (token_accept) begin
      token_valid_reg <= 1'b1;
    end else if (token_pop) begin
      token_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (token_accept) begin
      token_stop_reg  <= s_tok_stop;
      token_t_reg     <= s_tok_t;
      token_group_reg <= s_tok_group;
      token_slot_reg  <= s_tok_slot;
      token_slot2_reg <= s_tok_slot2;
      token_mask_reg  <= s_tok_mask;
      token_cfg_reg   <= s_tok_cfg;
      token_epoch_reg <= s_tok_epoch;
    end
  end

  assign s_tok_ready = !token_valid_reg && !rst;

  wire [`HX_INTERVAL_W-1:0] token_interval = token_cfg_reg[`HX_CFG_INTERVAL_LSB+:`HX_INTERVAL_W];

  // --------------------------------------------------------------------------
  // Integration index
  // --------------------------------------------------------------------------
  reg [`HX_T_W-1:0] token_index_reg;

  always @(posedge clk) begin
    token_index_reg <= token_t_reg >> token_interval;
  end

  // --------------------------------------------------------------------------
  // Sweep of the frame counts
  // --------------------------------------------------------------------------
  reg               sweep_reg;
  reg [ENTRY_W-1:0] sweep_entry_reg;

  always @(posedge clk) begin
    if (rst) begin
      sweep_reg       <= 1'b1;
      sweep_entry_reg <= {ENTRY_W{1'b0}};
    end else if (sweep_reg) begin
      sweep_entry_reg <= sweep_entry_reg + 1'b1;
      if (sweep_entry_reg == LAST_ENTRY) begin
        sweep_reg <= 1'b0;
      end
    end
  end

  assign sweep_busy = sweep_reg || wgt_sweep_busy;

  // --------------------------------------------------------------------------
  // Region bookkeeping
  // --------------------------------------------------------------------------
  reg [`HX_REGION_STATE_W-1:0] region_state_reg[0:`HX_NUM_REGIONS-1];
  reg [PENDING_W-1:0] pending_reg[0:`HX_NUM_REGIONS-1];
  reg [`HX_T_W-1:0] record_index_reg[0:`HX_NUM_REGIONS-1];
  reg [`HX_CFG_W-1:0] record_cfg_reg[0:`HX_NUM_REGIONS-1];

  reg open_reg;
  reg open_region_reg;
  reg open_epoch_reg;
  reg next_region_reg;
  reg readout_turn_reg;
  reg held_reg;
  reg held_pulse_reg;
  reg stop_pending_reg;
  reg stop_done_reg;

  wire [`HX_REGION_STATE_W-1:0] next_region_state = region_state_reg[next_region_reg];
  wire next_region_free = (next_region_state == `HX_REGION_FREE);

  // A change of epoch or configuration also starts an integration, so that
  // an interval change never continues an index that happens to be equal.
  reg new_integration_reg;

  always @(posedge clk) begin
    new_integration_reg <= !open_reg || (token_index_reg != record_index_reg[open_region_reg]) ||
        (token_cfg_reg != record_cfg_reg[open_region_reg]) || (token_epoch_reg != open_epoch_reg);
  end

  wire deciding = (state_reg == STATE_DECIDE);
  wire decide_stop = deciding && token_stop_reg;
  wire decide_hold = deciding && !token_stop_reg && new_integration_reg && !next_region_free;
  wire decide_start = deciding && !token_stop_reg && new_integration_reg && next_region_free;
  wire close_open = open_reg && (decide_stop || decide_start);

  // The integration of the older region finishes first
  wire region0_pending = (pending_reg[0] != {PENDING_W{1'b0}});
  wire region1_pending = (pending_reg[1] != {PENDING_W{1'b0}});
  wire older_region = (region_state_reg[0] == `HX_REGION_ACCUM) ? 1'b1 :
      (region_state_reg[1] == `HX_REGION_ACCUM) ? 1'b0 : readout_turn_reg;
  wire done_region = (region0_pending && region1_pending) ? older_region : region1_pending;

  // A region is handed over once its frames are written and its weights updated
  wire update_quiet = !m_update_valid && !wgt_update_busy;
  wire turn_closing = (region_state_reg[readout_turn_reg] == `HX_REGION_CLOSING);
  wire turn_written = (pending_reg[readout_turn_reg] == {PENDING_W{1'b0}});
  wire handover = turn_closing && turn_written && update_quiet;

  wire count_write = (state_reg == STATE_COUNT_WRITE);

  genvar region;
  generate
    for (region = 0; region < `HX_NUM_REGIONS; region = region + 1) begin : g_region
      localparam [0:0] REGION = region;

      wire started = decide_start && (next_region_reg == REGION);
      wire closed = close_open && (open_region_reg == REGION);
      wire handed = handover && (readout_turn_reg == REGION);
      wire freed = region_done && (readout_turn_reg == REGION);
      wire added = count_write && (open_region_reg == REGION);
      wire removed = frame_done && (done_region == REGION);

      always @(posedge clk) begin
        if (rst) begin
          region_state_reg[region] <= `HX_REGION_FREE;
        end else if (started) begin
          region_state_reg[region] <= `HX_REGION_ACCUM;
        end else if (closed) begin
          region_state_reg[region] <= `HX_REGION_CLOSING;
        end else if (handed) begin
          region_state_reg[region] <= `HX_REGION_READOUT;
        end else if (freed) begin
          region_state_reg[region] <= `HX_REGION_FREE;
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          pending_reg[region] <= {PENDING_W{1'b0}};
        end else if (added && !removed) begin
          pending_reg[region] <= pending_reg[region] + PENDING_ONE;
        end else if (removed && !added) begin
          pending_reg[region] <= pending_reg[region] - PENDING_ONE;
        end
      end

      always @(posedge clk) begin
        if (started) begin
          record_index_reg[region] <= token_index_reg;
          record_cfg_reg[region]   <= token_cfg_reg;
        end
      end

      assign region_state[region*`HX_REGION_STATE_W+:`HX_REGION_STATE_W] = region_state_reg[region];
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      open_reg         <= 1'b0;
      open_region_reg  <= 1'b0;
      open_epoch_reg   <= 1'b0;
      next_region_reg  <= 1'b0;
      readout_turn_reg <= 1'b0;
    end else begin
      if (decide_start) begin
        open_reg        <= 1'b1;
        open_region_reg <= next_region_reg;
        open_epoch_reg  <= token_epoch_reg;
        next_region_reg <= !next_region_reg;
      end else if (decide_stop) begin
        open_reg <= 1'b0;
      end
      if (region_done) begin
        readout_turn_reg <= !readout_turn_reg;
      end
    end
  end

  // Held tokens, counted once each
  always @(posedge clk) begin
    if (rst) begin
      held_reg       <= 1'b0;
      held_pulse_reg <= 1'b0;
    end else begin
      held_pulse_reg <= decide_hold && !held_reg;
      if (decide_hold) begin
        held_reg <= 1'b1;
      end else if (decide_start) begin
        held_reg <= 1'b0;
      end
    end
  end

  assign token_held = held_pulse_reg;

  // Stop completes once every region is FREE again
  wire all_free = (region_state_reg[0] == `HX_REGION_FREE) &&
      (region_state_reg[1] == `HX_REGION_FREE);

  always @(posedge clk) begin
    if (rst) begin
      stop_pending_reg <= 1'b0;
      stop_done_reg    <= 1'b0;
    end else begin
      stop_done_reg <= 1'b0;
      if (decide_stop) begin
        stop_pending_reg <= 1'b1;
      end else if (stop_pending_reg && all_free && !close_open) begin
        stop_pending_reg <= 1'b0;
        stop_done_reg    <= 1'b1;
      end
    end
  end

  assign stop_done = stop_done_reg;

  // --------------------------------------------------------------------------
  // Memory error flags
  // --------------------------------------------------------------------------
  // Every error of a region arrives before its last frame_done, so the flag
  // is final when the region reaches READOUT.
  reg [`HX_NUM_REGIONS-1:0] error_reg;

  always @(posedge clk) begin
    if (rst) begin
      error_reg <= {`HX_NUM_REGIONS{1'b0}};
    end else begin
      if (decide_start) begin
        error_reg[next_region_reg] <= 1'b0;
      end
      if (err_valid) begin
        error_reg[err_region] <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Saturation flags
  // --------------------------------------------------------------------------
  reg  [ENTRIES-1:0] saturated_reg;
  wire [ENTRY_W-1:0] sat_entry = {sat_region, sat_group};
  wire [ENTRY_W-1:0] info_entry = {readout_turn_reg, s_info_group};
  wire               info_clear = (state_reg == STATE_INFO_WRITE);

  always @(posedge clk) begin
    if (rst) begin
      saturated_reg <= {ENTRIES{1'b0}};
    end else begin
      if (info_clear) begin
        saturated_reg[info_entry] <= 1'b0;
      end
      if (sat_event) begin
        saturated_reg[sat_entry] <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Control sequence
  // --------------------------------------------------------------------------
  reg frame_valid_reg;
  reg update_valid_reg;

  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      STATE_IDLE: begin
        if (!sweep_busy) begin
          if (s_info_valid && m_region_valid) begin
            state_next = STATE_INFO_READ;
          end else if (token_valid_reg) begin
            state_next = STATE_INDEX;
          end
        end
      end
      STATE_INDEX: state_next = STATE_DECIDE;
      STATE_DECIDE: begin
        // A held token goes back to idle so that readout requests are
        // still served while it waits for its region.
        if (decide_stop || decide_hold) begin
          state_next = STATE_IDLE;
        end else begin
          state_next = STATE_COUNT_READ;
        end
      end
      STATE_COUNT_READ: state_next = STATE_COUNT_WAIT;
      STATE_COUNT_WAIT: state_next = STATE_COUNT_WRITE;
      STATE_COUNT_WRITE: state_next = STATE_SEND;
      STATE_SEND: begin
        if (!frame_valid_reg && !update_valid_reg) begin
          state_next = STATE_IDLE;
        end
      end
      STATE_INFO_READ: state_next = STATE_INFO_WAIT;
      STATE_INFO_WAIT: state_next = STATE_INFO_WRITE;
      STATE_INFO_WRITE: state_next = STATE_IDLE;
      default: state_next = STATE_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      state_reg <= STATE_IDLE;
    end else begin
      state_reg <= state_next;
    end
  end

  assign token_pop = (state_reg == STATE_SEND && state_next == STATE_IDLE) || decide_stop;

  // --------------------------------------------------------------------------
  // Frame counts
  // --------------------------------------------------------------------------
  wire [ENTRY_W-1:0] token_entry = {open_region_reg, token_group_reg};
  wire [COUNT_W-1:0] count_rdata;
  reg  [COUNT_W-1:0] count_reg;
  reg                saturated_read_reg;
  reg                count_en;
  reg                count_we;
  reg  [ENTRY_W-1:0] count_addr;
  reg  [COUNT_W-1:0] count_wdata;

  always @(*) begin
    count_en    = 1'b0;
    count_we    = 1'b0;
    count_addr  = token_entry;
    count_wdata = {COUNT_W{1'b0}};
    if (rst) begin
      count_en = 1'b0;
    end else if (sweep_reg) begin
      count_en   = 1'b1;
      count_we   = 1'b1;
      count_addr = sweep_entry_reg;
    end else begin
      case (state_reg)
        STATE_COUNT_READ: begin
          count_en = 1'b1;
        end
        STATE_COUNT_WRITE: begin
          count_en    = 1'b1;
          count_we    = 1'b1;
          count_wdata = count_reg + 1'b1;
        end
        STATE_INFO_READ: begin
          count_en   = 1'b1;
          count_addr = info_entry;
        end
        STATE_INFO_WRITE: begin
          count_en   = 1'b1;
          count_we   = 1'b1;
          count_addr = info_entry;
        end
        default: begin
          count_en = 1'b0;
        end
      endcase
    end
  end

  hx_ram_sp #(
      .WIDTH(COUNT_W),
      .DEPTH(ENTRIES)
  ) u_counts (
      .clk  (clk),
      .en   (count_en),
      .we   (count_we),
      .addr (count_addr),
      .wdata(count_wdata),
      .rdata(count_rdata)
  );

  // The flag select is split in two registered steps of 32:1 and 16:1. The
  // group and region stay fixed for the request, and no sat_event can name a
  // region in readout, so the flag cannot change in between.
  localparam SAT_WORD_W = 16;
  localparam SAT_WORD_INDEX_W = 4;
  reg [SAT_WORD_W-1:0] saturated_word_reg;

  always @(posedge clk) begin
    if (state_reg == STATE_COUNT_WAIT || state_reg == STATE_INFO_WAIT) begin
      count_reg <= count_rdata;
    end
    if (state_reg == STATE_INFO_READ) begin
      saturated_word_reg <= saturated_reg[info_entry[ENTRY_W-1:SAT_WORD_INDEX_W]*SAT_WORD_W+:SAT_WORD_W];
    end
    if (state_reg == STATE_INFO_WAIT) begin
      saturated_read_reg <= saturated_word_reg[info_entry[SAT_WORD_INDEX_W-1:0]];
    end
  end

  assign s_info_ready   = info_clear;
  assign info_frames    = count_reg;
  assign info_saturated = saturated_read_reg;

  // --------------------------------------------------------------------------
  // Frame command and weight update
  // --------------------------------------------------------------------------
  reg first_reg;

  always @(posedge clk) begin
    if (rst) begin
      frame_valid_reg  <= 1'b0;
      update_valid_reg <= 1'b0;
    end else if (count_write) begin
      frame_valid_reg  <= 1'b1;
      update_valid_reg <= 1'b1;
    end else begin
      if (m_frm_ready) begin
        frame_valid_reg <= 1'b0;
      end
      if (m_update_ready) begin
        update_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (count_write) begin
      first_reg <= (count_reg == {COUNT_W{1'b0}});
    end
  end

  assign m_frm_valid     = frame_valid_reg;
  assign m_frm_slot      = token_slot_reg;
  assign m_frm_slot2     = token_slot2_reg;
  assign m_frm_group     = token_group_reg;
  assign m_frm_mask      = token_mask_reg;
  assign m_frm_cfg       = token_cfg_reg;
  assign m_frm_region    = open_region_reg;
  assign m_frm_first     = first_reg;

  assign m_update_valid  = update_valid_reg;
  assign m_update_region = open_region_reg;
  assign m_update_group  = token_group_reg;
  assign m_update_mask   = token_mask_reg;

  // --------------------------------------------------------------------------
  // Region in readout
  // --------------------------------------------------------------------------
  assign m_region_valid  = (region_state_reg[readout_turn_reg] == `HX_REGION_READOUT);
  assign m_region_id     = readout_turn_reg;
  assign m_region_index  = record_index_reg[readout_turn_reg];
  assign m_region_cfg    = record_cfg_reg[readout_turn_reg];
  assign m_region_error  = error_reg[readout_turn_reg];

endmodule
