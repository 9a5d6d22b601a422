// ============================================================================
// hx_dump.v : integration records, boundaries and frame marking
// ============================================================================
`include "hx_defs.vh"

module hx_dump #(
    parameter NUM_ANT = `HX_BUILD_NUM_ANT
) (
    input  wire                           clk,
    input  wire                           rst,
    input  wire                           s_tok_valid,
    output wire                           s_tok_ready,
    input  wire                           s_tok_stop,
    input  wire [            `HX_T_W-1:0] s_tok_t,
    input  wire [        `HX_GROUP_W-1:0] s_tok_group,
    input  wire [         `HX_SLOT_W-1:0] s_tok_slot,
    input  wire [         `HX_SLOT_W-1:0] s_tok_slot2,
    input  wire [            NUM_ANT-1:0] s_tok_mask,
    input  wire [          `HX_CFG_W-1:0] s_tok_cfg,
    input  wire [    `HX_SUB_MASKS_W-1:0] s_tok_blocks,
    input  wire [`HX_SUB_INTERVALS_W-1:0] s_tok_intervals,
    input  wire [        `HX_NUM_SUB-1:0] s_tok_epochs,
    input  wire [        `HX_WALSH_W-1:0] s_tok_walsh,
    input  wire [         `HX_BEAM_W-1:0] s_tok_beam,
    output wire                           m_frm_valid,
    input  wire                           m_frm_ready,
    output wire [         `HX_SLOT_W-1:0] m_frm_slot,
    output wire [         `HX_SLOT_W-1:0] m_frm_slot2,
    output wire [        `HX_GROUP_W-1:0] m_frm_group,
    output wire [            NUM_ANT-1:0] m_frm_mask,
    output wire [          `HX_CFG_W-1:0] m_frm_cfg,
    output wire [    `HX_SUB_MASKS_W-1:0] m_frm_blocks,
    output wire [        `HX_NUM_SUB-1:0] m_frm_halves,
    output wire [        `HX_NUM_SUB-1:0] m_frm_firsts,
    output wire [            `HX_T_W-1:0] m_frm_t,
    output wire [        `HX_WALSH_W-1:0] m_frm_walsh,
    output wire [         `HX_BEAM_W-1:0] m_frm_beam,
    input  wire                           frame_done,
    input  wire                           sat_event,
    input  wire                           sat_region,
    input  wire [          `HX_SUB_W-1:0] sat_sub,
    input  wire [        `HX_GROUP_W-1:0] sat_group,
    input  wire                           err_valid,
    input  wire                           err_region,
    input  wire [          `HX_SUB_W-1:0] err_sub,
    output wire                           m_update_valid,
    input  wire                           m_update_ready,
    output wire [        `HX_GROUP_W-1:0] m_update_group,
    output wire [            NUM_ANT-1:0] m_update_mask,
    output wire [    `HX_SUB_MASKS_W-1:0] m_update_blocks,
    output wire [        `HX_NUM_SUB-1:0] m_update_regions,
    input  wire                           wgt_update_busy,
    input  wire                           wgt_sweep_busy,
    output wire                           m_record_valid,
    input  wire                           m_record_ready,
    output wire [          `HX_SUB_W-1:0] m_record_sub,
    output wire                           m_record_region,
    output wire [            `HX_T_W-1:0] m_record_index,
    output wire [          `HX_CFG_W-1:0] m_record_cfg,
    output wire [     `HX_MAX_BLOCKS-1:0] m_record_blocks,
    output wire                           m_record_error,
    output wire [        `HX_WALSH_W-1:0] m_record_walsh,
    input  wire                           record_done,
    input  wire                           s_info_valid,
    output wire                           s_info_ready,
    input  wire [          `HX_SUB_W-1:0] s_info_sub,
    input  wire                           s_info_region,
    input  wire [        `HX_GROUP_W-1:0] s_info_group,
    input  wire                           s_info_clear,
    output wire [  `HX_FRAME_COUNT_W-1:0] info_frames,
    output wire                           info_saturated,
    output wire                           stop_done,
    output wire                           sweep_busy,
    output wire [  2*`HX_NUM_RECORDS-1:0] record_state,
    output wire                           token_held
);

  localparam SUBS = `HX_NUM_SUB;
  localparam RECORDS = `HX_NUM_RECORDS;
  localparam RECORD_W = `HX_RECORD_W;
  localparam BLOCKS = `HX_MAX_BLOCKS;
  localparam STATE_W = `HX_REGION_STATE_W;
  localparam COUNT_W = `HX_FRAME_COUNT_W;
  localparam GROUPS = `HX_MAX_GROUPS;
  localparam GROUP_W = `HX_GROUP_W;
  localparam INTERVAL_W = `HX_INTERVAL_W;

  // One count word per group holds the counts of all eight records
  localparam WORD_W = RECORDS * COUNT_W;
  localparam [GROUP_W-1:0] LAST_GROUP = {GROUP_W{1'b1}};

  // Frames issued and not yet done, far above what the frame buffer and
  // hx_lta can hold
  localparam FLIGHT_W = 16;
  localparam [FLIGHT_W-1:0] FLIGHT_ONE = 1;

  localparam QUEUE_W = RECORD_W + 1;
  localparam [QUEUE_W-1:0] QUEUE_ONE = 1;

  // Saturation flags: 2,048 flops selected in two registered steps
  localparam FLAGS = RECORDS * GROUPS;
  localparam FLAG_INDEX_W = RECORD_W + GROUP_W;
  localparam FLAG_WORD_W = 32;
  localparam FLAG_BIT_W = 5;

  // --------------------------------------------------------------------------
  // Control states
  // --------------------------------------------------------------------------
  localparam FSM_W = 4;
  localparam [FSM_W-1:0] FSM_IDLE = 4'd0;
  localparam [FSM_W-1:0] FSM_INDEX = 4'd1;
  localparam [FSM_W-1:0] FSM_COMPARE = 4'd2;
  localparam [FSM_W-1:0] FSM_CLOSE = 4'd3;
  localparam [FSM_W-1:0] FSM_EVALUATE = 4'd4;
  localparam [FSM_W-1:0] FSM_DECIDE = 4'd5;
  localparam [FSM_W-1:0] FSM_COUNT_READ = 4'd6;
  localparam [FSM_W-1:0] FSM_COUNT_WAIT = 4'd7;
  localparam [FSM_W-1:0] FSM_COUNT_WRITE = 4'd8;
  localparam [FSM_W-1:0] FSM_SEND = 4'd9;
  localparam [FSM_W-1:0] FSM_INFO_READ = 4'd10;
  localparam [FSM_W-1:0] FSM_INFO_WAIT = 4'd11;
  localparam [FSM_W-1:0] FSM_INFO_SELECT = 4'd12;
  localparam [FSM_W-1:0] FSM_INFO_WRITE = 4'd13;

  reg [FSM_W-1:0] fsm_reg;
  reg [FSM_W-1:0] fsm_next;

  // --------------------------------------------------------------------------
  // Token register
  // --------------------------------------------------------------------------
  reg token_valid_reg;
  reg token_stop_reg;
  reg [`HX_T_W-1:0] token_t_reg;
  reg [GROUP_W-1:0] token_group_reg;
  reg [`HX_SLOT_W-1:0] token_slot_reg;
  reg [`HX_SLOT_W-1:0] token_slot2_reg;
  reg [NUM_ANT-1:0] token_mask_reg;
  reg [`HX_CFG_W-1:0] token_cfg_reg;
  reg [`HX_SUB_MASKS_W-1:0] token_blocks_reg;
  reg [`HX_SUB_INTERVALS_W-1:0] token_intervals_reg;
  reg [SUBS-1:0] token_epochs_reg;
  reg [`HX_WALSH_W-1:0] token_walsh_reg;
  reg [`HX_BEAM_W-1:0] token_beam_reg;

  wire token_accept = s_tok_valid && s_tok_ready;
  wire token_pop;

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
      token_stop_reg      <= s_tok_stop;
      token_t_reg         <= s_tok_t;
      token_group_reg     <= s_tok_group;
      token_slot_reg      <= s_tok_slot;
      token_slot2_reg     <= s_tok_slot2;
      token_mask_reg      <= s_tok_mask;
      token_cfg_reg       <= s_tok_cfg;
      token_blocks_reg    <= s_tok_blocks;
      token_intervals_reg <= s_tok_intervals;
      token_epochs_reg    <= s_tok_epochs;
      token_walsh_reg     <= s_tok_walsh;
      token_beam_reg      <= s_tok_beam;
    end
  end

  assign s_tok_ready = !token_valid_reg && !rst;

  wire token_mode = token_cfg_reg[`HX_CFG_MODE_LSB];

  // --------------------------------------------------------------------------
  // Sweep of the count RAM
  // --------------------------------------------------------------------------
  reg sweep_reg;
  reg [GROUP_W-1:0] sweep_group_reg;

  always @(posedge clk) begin
    if (rst) begin
      sweep_reg       <= 1'b1;
      sweep_group_reg <= {GROUP_W{1'b0}};
    end else if (sweep_reg) begin
      sweep_group_reg <= sweep_group_reg + 1'b1;
      if (sweep_group_reg == LAST_GROUP) begin
        sweep_reg <= 1'b0;
      end
    end
  end

  assign sweep_busy = sweep_reg || wgt_sweep_busy;

  // --------------------------------------------------------------------------
  // Records
  // --------------------------------------------------------------------------
  reg [STATE_W-1:0] state_reg[0:RECORDS-1];
  reg [`HX_CFG_W-1:0] cfg_reg[0:RECORDS-1];
  reg [BLOCKS-1:0] blocks_reg[0:RECORDS-1];
  reg [`HX_T_W-1:0] index_reg[0:RECORDS-1];
  reg [FLIGHT_W-1:0] remaining_reg[0:RECORDS-1];
  reg [RECORDS-1:0] error_reg;

  // Walsh fields of the opening token. A Walsh change is refused unless it
  // names every subarray with blocks, so it always restarts their records.
  reg [`HX_WALSH_W-1:0] walsh_reg[0:RECORDS-1];

  // Current record and epoch of each subarray
  reg [SUBS-1:0] current_reg;
  reg [SUBS-1:0] current_half_reg;
  reg [SUBS-1:0] epoch_reg;

  reg [FLIGHT_W-1:0] flight_reg;

  // --------------------------------------------------------------------------
  // Step 1: indices, ends and closes
  // --------------------------------------------------------------------------
  reg [`HX_T_W-1:0] token_index_reg[0:SUBS-1];
  reg [SUBS-1:0] ends_reg;
  reg [SUBS-1:0] had_reg;
  reg [SUBS-1:0] had_half_reg;
  reg [SUBS-1:0] opening_reg;

  wire [SUBS-1:0] has_blocks;
  wire [SUBS-1:0] closing;
  wire [`HX_CFG_W-1:0] token_sub_cfg[0:SUBS-1];

  wire in_close = (fsm_reg == FSM_CLOSE);

  genvar sub;
  generate
    for (sub = 0; sub < SUBS; sub = sub + 1) begin : g_step1
      wire [BLOCKS-1:0] token_blocks = token_blocks_reg[sub*BLOCKS+:BLOCKS];
      wire [INTERVAL_W-1:0] token_interval = token_intervals_reg[sub*INTERVAL_W+:INTERVAL_W];
      localparam [`HX_SUB_W-1:0] SUB_ID = sub;
      wire [RECORD_W-1:0] current_record = {SUB_ID, current_half_reg[sub]};

      assign has_blocks[sub] = |token_blocks;

      // Global fields with this subarray's interval, as a record holds them
      assign token_sub_cfg[sub] = {
        token_cfg_reg[`HX_CFG_W-1:`HX_CFG_GROUPS_LSB],
        token_interval,
        token_cfg_reg[`HX_CFG_INTERVAL_LSB-1:0]
      };

      always @(posedge clk) begin
        if (fsm_reg == FSM_INDEX) begin
          token_index_reg[sub] <= token_t_reg >> token_interval;
        end
      end

      always @(posedge clk) begin
        if (fsm_reg == FSM_COMPARE) begin
          ends_reg[sub] <= current_reg[sub] && (token_stop_reg || !has_blocks[sub] ||
              (token_epochs_reg[sub] != epoch_reg[sub]) ||
              (token_index_reg[sub] != index_reg[current_record]) ||
              (token_blocks != blocks_reg[current_record]) || (token_sub_cfg[sub] != cfg_reg[current_record]));
        end
      end

      assign closing[sub] = in_close && ends_reg[sub];

      always @(posedge clk) begin
        if (in_close) begin
          had_reg[sub] <= current_reg[sub];
          had_half_reg[sub] <= current_half_reg[sub];
          opening_reg[sub]  <= !token_stop_reg && has_blocks[sub] &&
              (ends_reg[sub] || !current_reg[sub]);
        end
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Step 2: halves of the new records
  // --------------------------------------------------------------------------
  // A decision is registered and taken one cycle later. Records only move
  // towards FREE in between, and masks and modes change only at an open, so
  // a record that could open still can.
  reg [SUBS-1:0] choice_reg;
  reg go_reg;
  wire [SUBS-1:0] sub_ready;
  wire [SUBS-1:0] sub_choice;

  generate
    for (sub = 0; sub < SUBS; sub = sub + 1) begin : g_step2
      wire [BLOCKS-1:0] token_blocks = token_blocks_reg[sub*BLOCKS+:BLOCKS];
      wire [1:0] can_open;
      genvar half;
      for (half = 0; half < 2; half = half + 1) begin : g_half
        wire [SUBS-1:0] clear;
        genvar other;
        for (other = 0; other < SUBS; other = other + 1) begin : g_other
          localparam RECORD = 2 * other + half;
          if (other == sub) begin : g_self
            assign clear[other] = 1'b1;
          end else begin : g_check
            assign clear[other] = (state_reg[RECORD] == `HX_REGION_FREE) ||
                ((cfg_reg[RECORD][`HX_CFG_MODE_LSB] == token_mode) &&
                 ((blocks_reg[RECORD] & token_blocks) == {BLOCKS{1'b0}}));
          end
        end
        assign can_open[half] = (state_reg[2*sub+half] == `HX_REGION_FREE) && (&clear);
      end

      assign sub_choice[sub] = had_reg[sub] ? !had_half_reg[sub] : !can_open[0];
      assign sub_ready[sub] = !opening_reg[sub] ||
          (had_reg[sub] ? can_open[!had_half_reg[sub]] : (can_open[0] || can_open[1]));
    end
  endgenerate

  always @(posedge clk) begin
    if (fsm_reg == FSM_EVALUATE) begin
      choice_reg <= sub_choice;
      go_reg     <= &sub_ready;
    end
  end

  wire deciding = (fsm_reg == FSM_DECIDE);
  wire opening_now = deciding && go_reg;
  wire holding_now = deciding && !go_reg;

  // Held tokens, counted once each
  reg  held_reg;
  reg  held_pulse_reg;

  always @(posedge clk) begin
    if (rst) begin
      held_reg       <= 1'b0;
      held_pulse_reg <= 1'b0;
    end else begin
      held_pulse_reg <= holding_now && !held_reg;
      if (holding_now) begin
        held_reg <= 1'b1;
      end else if (opening_now) begin
        held_reg <= 1'b0;
      end
    end
  end

  assign token_held = held_pulse_reg && !rst;

  // --------------------------------------------------------------------------
  // Readout queue
  // --------------------------------------------------------------------------
  // Records enter at their close, by subarray number within one token, and
  // leave at record_done. The entry after the taken ones is offered.
  reg [RECORD_W-1:0] queue_reg[0:RECORDS-1];
  reg [RECORD_W-1:0] queue_head_reg;
  reg [RECORD_W-1:0] queue_tail_reg;
  reg [QUEUE_W-1:0] queue_count_reg;
  reg [QUEUE_W-1:0] queue_taken_reg;
  reg offer_valid_reg;
  reg [RECORD_W-1:0] offer_record_reg;
  reg [`HX_T_W-1:0] offer_index_reg;
  reg [`HX_CFG_W-1:0] offer_cfg_reg;
  reg [BLOCKS-1:0] offer_blocks_reg;
  reg offer_error_reg;
  reg [`HX_WALSH_W-1:0] offer_walsh_reg;

  wire record_taken = m_record_valid && m_record_ready;
  wire [RECORD_W-1:0] done_record = queue_reg[queue_head_reg];
  wire [RECORD_W-1:0] offer_slot = queue_head_reg + queue_taken_reg[RECORD_W-1:0];
  wire [RECORD_W-1:0] candidate = queue_reg[offer_slot];
  wire candidate_ready = (queue_taken_reg < queue_count_reg) &&
      (state_reg[candidate] == `HX_REGION_READOUT);

  // Queue positions of this cycle's closes
  reg [RECORD_W-1:0] close_slot[0:SUBS-1];
  reg [QUEUE_W-1:0] close_count;
  integer position;
  integer entry;

  always @(*) begin
    close_count = {QUEUE_W{1'b0}};
    for (position = 0; position < SUBS; position = position + 1) begin
      close_slot[position] = queue_tail_reg + close_count[RECORD_W-1:0];
      if (closing[position]) begin
        close_count = close_count + QUEUE_ONE;
      end
    end
  end

  always @(posedge clk) begin
    for (entry = 0; entry < SUBS; entry = entry + 1) begin
      if (closing[entry]) begin
        queue_reg[close_slot[entry]] <= {entry[`HX_SUB_W-1:0], current_half_reg[entry]};
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      queue_head_reg  <= {RECORD_W{1'b0}};
      queue_tail_reg  <= {RECORD_W{1'b0}};
      queue_count_reg <= {QUEUE_W{1'b0}};
      queue_taken_reg <= {QUEUE_W{1'b0}};
      offer_valid_reg <= 1'b0;
    end else begin
      queue_tail_reg <= queue_tail_reg + close_count[RECORD_W-1:0];
      queue_count_reg <= queue_count_reg + close_count - {{RECORD_W{1'b0}}, record_done};
      queue_taken_reg <= queue_taken_reg + {{RECORD_W{1'b0}}, record_taken} -
          {{RECORD_W{1'b0}}, record_done};
      if (record_done) begin
        queue_head_reg <= queue_head_reg + 1'b1;
      end
      if (record_taken) begin
        offer_valid_reg <= 1'b0;
      end else if (!offer_valid_reg && candidate_ready) begin
        offer_valid_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!offer_valid_reg) begin
      offer_record_reg <= candidate;
      offer_index_reg  <= index_reg[candidate];
      offer_cfg_reg    <= cfg_reg[candidate];
      offer_blocks_reg <= blocks_reg[candidate];
      offer_error_reg  <= error_reg[candidate];
      offer_walsh_reg  <= walsh_reg[candidate];
    end
  end

  assign m_record_valid  = offer_valid_reg && !rst;
  assign m_record_sub    = offer_record_reg[RECORD_W-1:1];
  assign m_record_region = offer_record_reg[0];
  assign m_record_index  = offer_index_reg;
  assign m_record_cfg    = offer_cfg_reg;
  assign m_record_blocks = offer_blocks_reg;
  assign m_record_error  = offer_error_reg;
  assign m_record_walsh  = offer_walsh_reg;

  // --------------------------------------------------------------------------
  // Record states
  // --------------------------------------------------------------------------
  // A record is handed over once its frames are written and no weight update
  // is pending or running, so that its weights are final.
  wire update_quiet = !m_update_valid && !wgt_update_busy;
  wire count_write = (fsm_reg == FSM_COUNT_WRITE);
  wire [FLIGHT_W-1:0] flight_after_done = flight_reg - {{(FLIGHT_W - 1) {1'b0}}, frame_done};

  // Open strobes, read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RECORDS-1:0] record_opens;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar record;
  generate
    for (record = 0; record < RECORDS; record = record + 1) begin : g_record
      localparam SUB = record / 2;
      localparam [0:0] HALF = (record % 2 == 1) ? 1'b1 : 1'b0;

      wire opened = opening_now && opening_reg[SUB] && (choice_reg[SUB] == HALF);
      wire closed = closing[SUB] && (current_half_reg[SUB] == HALF);
      wire written = (remaining_reg[record] == {FLIGHT_W{1'b0}});
      wire handed = (state_reg[record] == `HX_REGION_CLOSING) && written && update_quiet;
      wire freed = record_done && (done_record == record);

      always @(posedge clk) begin
        if (rst) begin
          state_reg[record] <= `HX_REGION_FREE;
        end else if (opened) begin
          state_reg[record] <= `HX_REGION_ACCUM;
        end else if (closed) begin
          state_reg[record] <= `HX_REGION_CLOSING;
        end else if (handed) begin
          state_reg[record] <= `HX_REGION_READOUT;
        end else if (freed) begin
          state_reg[record] <= `HX_REGION_FREE;
        end
      end

      // Frames of the record still in flight, from its close on
      always @(posedge clk) begin
        if (rst) begin
          remaining_reg[record] <= {FLIGHT_W{1'b0}};
        end else if (closed) begin
          remaining_reg[record] <= flight_after_done;
        end else if (frame_done && !written) begin
          remaining_reg[record] <= remaining_reg[record] - FLIGHT_ONE;
        end
      end

      always @(posedge clk) begin
        if (opened) begin
          cfg_reg[record]    <= token_sub_cfg[SUB];
          blocks_reg[record] <= token_blocks_reg[SUB*BLOCKS+:BLOCKS];
          index_reg[record]  <= token_index_reg[SUB];
          walsh_reg[record]  <= token_walsh_reg;
        end
      end

      // An error in the cycle of the open belongs to the new record
      always @(posedge clk) begin
        if (rst) begin
          error_reg[record] <= 1'b0;
        end else if (err_valid && {err_sub, err_region} == record) begin
          error_reg[record] <= 1'b1;
        end else if (opened) begin
          error_reg[record] <= 1'b0;
        end
      end

      assign record_opens[record] = opened;
      assign record_state[record*STATE_W+:STATE_W] = state_reg[record];
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      current_reg      <= {SUBS{1'b0}};
      current_half_reg <= {SUBS{1'b0}};
      epoch_reg        <= {SUBS{1'b0}};
    end else if (in_close) begin
      current_reg <= current_reg & ~ends_reg;
    end else if (opening_now) begin
      current_reg      <= current_reg | opening_reg;
      current_half_reg <= (current_half_reg & ~opening_reg) | (choice_reg & opening_reg);
      epoch_reg        <= (epoch_reg & ~opening_reg) | (token_epochs_reg & opening_reg);
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      flight_reg <= {FLIGHT_W{1'b0}};
    end else if (count_write && !frame_done) begin
      flight_reg <= flight_reg + FLIGHT_ONE;
    end else if (frame_done && !count_write) begin
      flight_reg <= flight_reg - FLIGHT_ONE;
    end
  end

  // Stop completes once every record is FREE again
  reg stop_pending_reg;
  reg stop_done_reg;
  reg all_free_reg;
  integer scan;

  always @(posedge clk) begin
    all_free_reg <= 1'b1;
    for (scan = 0; scan < RECORDS; scan = scan + 1) begin
      if (state_reg[scan] != `HX_REGION_FREE) begin
        all_free_reg <= 1'b0;
      end
    end
  end

  wire stop_now = in_close && token_stop_reg;

  // all_free_reg lags the states by one cycle, so the stop waits one cycle
  // after its closes before it looks.
  reg  stop_settle_reg;

  always @(posedge clk) begin
    if (rst) begin
      stop_pending_reg <= 1'b0;
      stop_settle_reg  <= 1'b0;
      stop_done_reg    <= 1'b0;
    end else begin
      stop_done_reg   <= 1'b0;
      stop_settle_reg <= stop_now;
      if (stop_now) begin
        stop_pending_reg <= 1'b1;
      end else if (stop_pending_reg && !stop_settle_reg && all_free_reg) begin
        stop_pending_reg <= 1'b0;
        stop_done_reg    <= 1'b1;
      end
    end
  end

  assign stop_done = stop_done_reg && !rst;

  // --------------------------------------------------------------------------
  // Saturation flags
  // --------------------------------------------------------------------------
  reg [FLAGS-1:0] saturated_reg;
  wire [RECORD_W-1:0] info_record = {s_info_sub, s_info_region};
  wire [FLAG_INDEX_W-1:0] info_flag = {info_record, s_info_group};
  wire [FLAG_INDEX_W-1:0] sat_flag = {sat_sub, sat_region, sat_group};
  wire info_transfer = (fsm_reg == FSM_INFO_WRITE);
  wire info_clearing = info_transfer && s_info_clear;

  always @(posedge clk) begin
    if (rst) begin
      saturated_reg <= {FLAGS{1'b0}};
    end else begin
      if (info_clearing) begin
        saturated_reg[info_flag] <= 1'b0;
      end
      if (sat_event) begin
        saturated_reg[sat_flag] <= 1'b1;
      end
    end
  end

  reg [FLAG_WORD_W-1:0] saturated_word_reg;
  reg saturated_read_reg;

  always @(posedge clk) begin
    if (fsm_reg == FSM_INFO_READ) begin
      saturated_word_reg <= saturated_reg[info_flag[FLAG_INDEX_W-1:FLAG_BIT_W]*FLAG_WORD_W+:FLAG_WORD_W];
    end
    if (fsm_reg == FSM_INFO_WAIT) begin
      saturated_read_reg <= saturated_word_reg[info_flag[FLAG_BIT_W-1:0]];
    end
  end

  // --------------------------------------------------------------------------
  // Control sequence
  // --------------------------------------------------------------------------
  reg frame_valid_reg;
  reg update_valid_reg;

  always @(*) begin
    fsm_next = fsm_reg;
    case (fsm_reg)
      FSM_IDLE: begin
        if (!sweep_busy) begin
          if (s_info_valid) begin
            fsm_next = FSM_INFO_READ;
          end else if (token_valid_reg) begin
            fsm_next = held_reg ? FSM_EVALUATE : FSM_INDEX;
          end
        end
      end
      FSM_INDEX: fsm_next = FSM_COMPARE;
      FSM_COMPARE: fsm_next = FSM_CLOSE;
      FSM_CLOSE: fsm_next = token_stop_reg ? FSM_IDLE : FSM_EVALUATE;
      FSM_EVALUATE: fsm_next = FSM_DECIDE;
      // A held token goes back to idle so that information requests are
      // still served while it waits, which is what frees its records.
      FSM_DECIDE: fsm_next = go_reg ? FSM_COUNT_READ : FSM_IDLE;
      FSM_COUNT_READ: fsm_next = FSM_COUNT_WAIT;
      FSM_COUNT_WAIT: fsm_next = FSM_COUNT_WRITE;
      FSM_COUNT_WRITE: fsm_next = FSM_SEND;
      FSM_SEND: begin
        if (!frame_valid_reg && !update_valid_reg) begin
          fsm_next = FSM_IDLE;
        end
      end
      FSM_INFO_READ: fsm_next = FSM_INFO_WAIT;
      FSM_INFO_WAIT: fsm_next = FSM_INFO_SELECT;
      FSM_INFO_SELECT: fsm_next = FSM_INFO_WRITE;
      FSM_INFO_WRITE: fsm_next = FSM_IDLE;
      default: fsm_next = FSM_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      fsm_reg <= FSM_IDLE;
    end else begin
      fsm_reg <= fsm_next;
    end
  end

  assign token_pop = (fsm_reg == FSM_SEND && fsm_next == FSM_IDLE) || stop_now;

  // --------------------------------------------------------------------------
  // Frame counts
  // --------------------------------------------------------------------------
  wire [WORD_W-1:0] count_rdata;
  reg [WORD_W-1:0] count_word_reg;
  reg [COUNT_W-1:0] info_frames_reg;
  reg count_en;
  reg count_we;
  reg [GROUP_W-1:0] count_addr;
  reg [WORD_W-1:0] count_wdata;

  // Counts of the token's records, one added each
  reg [WORD_W-1:0] counted_word;
  reg [SUBS-1:0] token_firsts;
  reg [WORD_W-1:0] cleared_word;
  integer field;

  always @(*) begin
    counted_word = count_word_reg;
    token_firsts = {SUBS{1'b0}};
    for (field = 0; field < SUBS; field = field + 1) begin
      if (has_blocks[field]) begin
        token_firsts[field] =
            (count_word_reg[(2*field+current_half_reg[field])*COUNT_W+:COUNT_W] == {COUNT_W{1'b0}});
        counted_word[(2*field+current_half_reg[field])*COUNT_W+:COUNT_W] =
            count_word_reg[(2*field+current_half_reg[field])*COUNT_W+:COUNT_W] + 1'b1;
      end
    end
    cleared_word = count_word_reg;
    cleared_word[info_record*COUNT_W+:COUNT_W] = {COUNT_W{1'b0}};
  end

  always @(*) begin
    count_en    = 1'b0;
    count_we    = 1'b0;
    count_addr  = token_group_reg;
    count_wdata = counted_word;
    if (rst) begin
      count_en = 1'b0;
    end else if (sweep_reg) begin
      count_en    = 1'b1;
      count_we    = 1'b1;
      count_addr  = sweep_group_reg;
      count_wdata = {WORD_W{1'b0}};
    end else begin
      case (fsm_reg)
        FSM_COUNT_READ: begin
          count_en = 1'b1;
        end
        FSM_COUNT_WRITE: begin
          count_en = 1'b1;
          count_we = 1'b1;
        end
        FSM_INFO_READ: begin
          count_en   = 1'b1;
          count_addr = s_info_group;
        end
        FSM_INFO_WRITE: begin
          count_en    = s_info_clear;
          count_we    = s_info_clear;
          count_addr  = s_info_group;
          count_wdata = cleared_word;
        end
        default: begin
          count_en = 1'b0;
        end
      endcase
    end
  end

  hx_ram_sp #(
      .WIDTH(WORD_W),
      .DEPTH(GROUPS)
  ) u_counts (
      .clk  (clk),
      .en   (count_en),
      .we   (count_we),
      .addr (count_addr),
      .wdata(count_wdata),
      .rdata(count_rdata)
  );

  always @(posedge clk) begin
    if (fsm_reg == FSM_COUNT_WAIT || fsm_reg == FSM_INFO_WAIT) begin
      count_word_reg <= count_rdata;
    end
    if (fsm_reg == FSM_INFO_SELECT) begin
      info_frames_reg <= count_word_reg[info_record*COUNT_W+:COUNT_W];
    end
  end

  assign s_info_ready   = info_transfer && !rst;
  assign info_frames    = info_frames_reg;
  assign info_saturated = saturated_read_reg;

  // --------------------------------------------------------------------------
  // Frame command and weight update
  // --------------------------------------------------------------------------
  reg [SUBS-1:0] halves_reg;
  reg [SUBS-1:0] firsts_reg;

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
      halves_reg <= current_half_reg & has_blocks;
      firsts_reg <= token_firsts;
    end
  end

  assign m_frm_valid      = frame_valid_reg && !rst;
  assign m_frm_slot       = token_slot_reg;
  assign m_frm_slot2      = token_slot2_reg;
  assign m_frm_group      = token_group_reg;
  assign m_frm_mask       = token_mask_reg;
  assign m_frm_cfg        = token_cfg_reg;
  assign m_frm_blocks     = token_blocks_reg;
  assign m_frm_halves     = halves_reg;
  assign m_frm_firsts     = firsts_reg;
  assign m_frm_t          = token_t_reg;
  assign m_frm_walsh      = token_walsh_reg;
  assign m_frm_beam       = token_beam_reg;

  assign m_update_valid   = update_valid_reg && !rst;
  assign m_update_group   = token_group_reg;
  assign m_update_mask    = token_mask_reg;
  assign m_update_blocks  = token_blocks_reg;
  assign m_update_regions = halves_reg;

endmodule
