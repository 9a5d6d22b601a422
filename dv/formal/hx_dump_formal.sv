// ============================================================================
// hx_dump_formal.sv : record rules proof harness for hx_dump
// ============================================================================
`include "hx_defs.vh"

module hx_dump_formal (
    input logic                           clk,
    input logic                           rst,
    input logic                           s_tok_valid,
    input logic                           s_tok_stop,
    input logic [            `HX_T_W-1:0] s_tok_t,
    input logic [        `HX_GROUP_W-1:0] s_tok_group,
    input logic [         `HX_SLOT_W-1:0] s_tok_slot,
    input logic [         `HX_SLOT_W-1:0] s_tok_slot2,
    input logic [  `HX_BUILD_NUM_ANT-1:0] s_tok_mask,
    input logic [          `HX_CFG_W-1:0] s_tok_cfg,
    input logic [    `HX_SUB_MASKS_W-1:0] s_tok_blocks,
    input logic [`HX_SUB_INTERVALS_W-1:0] s_tok_intervals,
    input logic [        `HX_NUM_SUB-1:0] s_tok_epochs,
    input logic [        `HX_WALSH_W-1:0] s_tok_walsh,
    input logic                           m_frm_ready,
    input logic                           frame_done,
    input logic                           sat_event,
    input logic                           sat_region,
    input logic [          `HX_SUB_W-1:0] sat_sub,
    input logic [        `HX_GROUP_W-1:0] sat_group,
    input logic                           err_valid,
    input logic                           err_region,
    input logic [          `HX_SUB_W-1:0] err_sub,
    input logic                           m_update_ready,
    input logic                           wgt_update_busy,
    input logic                           wgt_sweep_busy,
    input logic                           m_record_ready,
    input logic                           record_done,
    input logic                           s_info_valid,
    input logic [          `HX_SUB_W-1:0] s_info_sub,
    input logic                           s_info_region,
    input logic [        `HX_GROUP_W-1:0] s_info_group,
    input logic                           s_info_clear
);

  localparam SUBS = `HX_NUM_SUB;
  localparam RECORDS = `HX_NUM_RECORDS;
  localparam RECORD_W = `HX_RECORD_W;
  localparam QUEUE_W = RECORD_W + 1;
  localparam BLOCKS = `HX_MAX_BLOCKS;
  localparam STATE_W = `HX_REGION_STATE_W;

  localparam [STATE_W-1:0] FREE = `HX_REGION_FREE;
  localparam [STATE_W-1:0] ACCUM = `HX_REGION_ACCUM;
  localparam [STATE_W-1:0] CLOSING = `HX_REGION_CLOSING;
  localparam [STATE_W-1:0] READOUT = `HX_REGION_READOUT;

  // Control states of hx_dump
  localparam [3:0] FSM_IDLE = 4'd0;
  localparam [3:0] FSM_CLOSE = 4'd3;
  localparam [3:0] FSM_EVALUATE = 4'd4;
  localparam [3:0] FSM_DECIDE = 4'd5;
  localparam [3:0] FSM_SEND = 4'd9;
  localparam [3:0] FSM_INFO_READ = 4'd10;
  localparam [3:0] FSM_INFO_WRITE = 4'd13;

  // --------------------------------------------------------------------------
  // Unit under proof
  // --------------------------------------------------------------------------
  logic                         s_tok_ready;
  logic                         m_frm_valid;
  logic [       `HX_SLOT_W-1:0] m_frm_slot;
  logic [       `HX_SLOT_W-1:0] m_frm_slot2;
  logic [      `HX_GROUP_W-1:0] m_frm_group;
  logic [`HX_BUILD_NUM_ANT-1:0] m_frm_mask;
  logic [        `HX_CFG_W-1:0] m_frm_cfg;
  logic [  `HX_SUB_MASKS_W-1:0] m_frm_blocks;
  logic [      `HX_NUM_SUB-1:0] m_frm_halves;
  logic [      `HX_NUM_SUB-1:0] m_frm_firsts;
  logic [          `HX_T_W-1:0] m_frm_t;
  logic [      `HX_WALSH_W-1:0] m_frm_walsh;
  logic                         m_update_valid;
  logic [      `HX_GROUP_W-1:0] m_update_group;
  logic [`HX_BUILD_NUM_ANT-1:0] m_update_mask;
  logic [  `HX_SUB_MASKS_W-1:0] m_update_blocks;
  logic [      `HX_NUM_SUB-1:0] m_update_regions;
  logic                         m_record_valid;
  logic [        `HX_SUB_W-1:0] m_record_sub;
  logic                         m_record_region;
  logic [          `HX_T_W-1:0] m_record_index;
  logic [        `HX_CFG_W-1:0] m_record_cfg;
  logic [   `HX_MAX_BLOCKS-1:0] m_record_blocks;
  logic                         m_record_error;
  logic [      `HX_WALSH_W-1:0] m_record_walsh;
  logic                         s_info_ready;
  logic [`HX_FRAME_COUNT_W-1:0] info_frames;
  logic                         info_saturated;
  logic                         stop_done;
  logic                         sweep_busy;
  logic [  RECORDS*STATE_W-1:0] record_state;
  logic                         token_held;

  hx_dump #(
      .NUM_ANT(`HX_BUILD_NUM_ANT)
  ) u_dump (
      .clk             (clk),
      .rst             (rst),
      .s_tok_valid     (s_tok_valid),
      .s_tok_ready     (s_tok_ready),
      .s_tok_stop      (s_tok_stop),
      .s_tok_t         (s_tok_t),
      .s_tok_group     (s_tok_group),
      .s_tok_slot      (s_tok_slot),
      .s_tok_slot2     (s_tok_slot2),
      .s_tok_mask      (s_tok_mask),
      .s_tok_cfg       (s_tok_cfg),
      .s_tok_blocks    (s_tok_blocks),
      .s_tok_intervals (s_tok_intervals),
      .s_tok_epochs    (s_tok_epochs),
      .s_tok_walsh     (s_tok_walsh),
      .m_frm_valid     (m_frm_valid),
      .m_frm_ready     (m_frm_ready),
      .m_frm_slot      (m_frm_slot),
      .m_frm_slot2     (m_frm_slot2),
      .m_frm_group     (m_frm_group),
      .m_frm_mask      (m_frm_mask),
      .m_frm_cfg       (m_frm_cfg),
      .m_frm_blocks    (m_frm_blocks),
      .m_frm_halves    (m_frm_halves),
      .m_frm_firsts    (m_frm_firsts),
      .m_frm_t         (m_frm_t),
      .m_frm_walsh     (m_frm_walsh),
      .frame_done      (frame_done),
      .sat_event       (sat_event),
      .sat_region      (sat_region),
      .sat_sub         (sat_sub),
      .sat_group       (sat_group),
      .err_valid       (err_valid),
      .err_region      (err_region),
      .err_sub         (err_sub),
      .m_update_valid  (m_update_valid),
      .m_update_ready  (m_update_ready),
      .m_update_group  (m_update_group),
      .m_update_mask   (m_update_mask),
      .m_update_blocks (m_update_blocks),
      .m_update_regions(m_update_regions),
      .wgt_update_busy (wgt_update_busy),
      .wgt_sweep_busy  (wgt_sweep_busy),
      .m_record_valid  (m_record_valid),
      .m_record_ready  (m_record_ready),
      .m_record_sub    (m_record_sub),
      .m_record_region (m_record_region),
      .m_record_index  (m_record_index),
      .m_record_cfg    (m_record_cfg),
      .m_record_blocks (m_record_blocks),
      .m_record_error  (m_record_error),
      .m_record_walsh  (m_record_walsh),
      .record_done     (record_done),
      .s_info_valid    (s_info_valid),
      .s_info_ready    (s_info_ready),
      .s_info_sub      (s_info_sub),
      .s_info_region   (s_info_region),
      .s_info_group    (s_info_group),
      .s_info_clear    (s_info_clear),
      .info_frames     (info_frames),
      .info_saturated  (info_saturated),
      .stop_done       (stop_done),
      .sweep_busy      (sweep_busy),
      .record_state    (record_state),
      .token_held      (token_held)
  );

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------
  // The first cycle is a reset cycle. Reset may come again at any later cycle.
  logic initial_reg = 1'b1;
  logic reset_last_reg = 1'b1;

  always @(posedge clk) begin
    initial_reg    <= 1'b0;
    reset_last_reg <= rst;
  end

  always @(*) if (initial_reg) assume (rst);

  // --------------------------------------------------------------------------
  // Neighbour guarantees
  // --------------------------------------------------------------------------
  function automatic logic masks_apart(logic [`HX_SUB_MASKS_W-1:0] masks);
    logic [BLOCKS-1:0] seen;
    logic apart;
    seen  = '0;
    apart = 1'b1;
    for (int sub = 0; sub < SUBS; sub++) begin
      if ((seen & masks[sub*BLOCKS+:BLOCKS]) != '0) apart = 1'b0;
      seen = seen | masks[sub*BLOCKS+:BLOCKS];
    end
    return apart;
  endfunction

  // Records taken by the readout and not yet done
  logic [QUEUE_W-1:0] taken_reg;
  wire record_taken = m_record_valid && m_record_ready;

  always @(posedge clk) begin
    if (rst) taken_reg <= '0;
    else taken_reg <= taken_reg + QUEUE_W'(record_taken) - QUEUE_W'(record_done);
  end

  // The block masks of one token are disjoint, because hx_csr refuses a
  // START or COMMIT whose masks share a block and every token carries the
  // masks of one configuration. A stop marker's masks are don't care.
  always @(*) begin
    if (s_tok_valid && !s_tok_stop) assume (masks_apart(s_tok_blocks));
  end

  // record_done frees the oldest taken record not yet freed, so hx_readout
  // raises it only while it holds one.
  always @(*) begin
    if (!rst && record_done) assume (taken_reg != '0);
  end

  // --------------------------------------------------------------------------
  // Record views
  // --------------------------------------------------------------------------
  logic [STATE_W-1:0] state[0:RECORDS-1];
  logic [BLOCKS-1:0] blocks[0:RECORDS-1];
  logic [RECORDS-1:0] modes;
  logic [RECORDS-1:0] opens;
  logic [STATE_W-1:0] state_last_reg[0:RECORDS-1];
  logic [RECORDS-1:0] opens_last_reg;
  logic [`HX_SUB_MASKS_W-1:0] accepted_blocks_reg;
  logic accepted_mode_reg;
  logic [`HX_SUB_MASKS_W-1:0] token_blocks_last_reg;
  logic token_mode_last_reg;

  wire [`HX_SUB_MASKS_W-1:0] token_blocks = u_dump.token_blocks_reg;
  wire token_mode = u_dump.token_cfg_reg[`HX_CFG_MODE_LSB];

  // Last token taken at the port
  always @(posedge clk) begin
    if (s_tok_valid && s_tok_ready) begin
      accepted_blocks_reg <= s_tok_blocks;
      accepted_mode_reg   <= s_tok_cfg[`HX_CFG_MODE_LSB];
    end
  end

  genvar record;
  generate
    for (record = 0; record < RECORDS; record = record + 1) begin : g_view
      assign state[record]  = record_state[record*STATE_W+:STATE_W];
      assign blocks[record] = u_dump.blocks_reg[record];
      assign modes[record]  = u_dump.cfg_reg[record][`HX_CFG_MODE_LSB];
      assign opens[record]  = u_dump.record_opens[record];

      always @(posedge clk) state_last_reg[record] <= state[record];
    end
  endgenerate

  always @(posedge clk) begin
    opens_last_reg        <= opens;
    token_blocks_last_reg <= accepted_blocks_reg;
    token_mode_last_reg   <= accepted_mode_reg;
  end

  wire checking = !initial_reg;
  wire stepping = !reset_last_reg;

  // --------------------------------------------------------------------------
  // Rule 1: a record opens only when FREE
  // --------------------------------------------------------------------------
  generate
    for (record = 0; record < RECORDS; record = record + 1) begin : g_open
      localparam SUB = record / 2;

      always @(*) begin
        if (!rst && opens[record]) a_open_free : assert (state[record] == FREE);
        if (stepping && state_last_reg[record] == FREE && state[record] != FREE) begin
          a_leave_to_accum : assert (state[record] == ACCUM);
          a_leave_by_open : assert (opens_last_reg[record]);
        end

        // Opened with the token's mask and mode
        if (stepping && opens_last_reg[record]) begin
          a_open_blocks : assert (blocks[record] == token_blocks_last_reg[SUB*BLOCKS+:BLOCKS]);
          a_open_mode : assert (modes[record] == token_mode_last_reg);
        end
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Rule 2: records of one half that are not FREE never meet
  // --------------------------------------------------------------------------
  always @(*)
    if (checking) begin
      for (int first = 0; first < RECORDS; first++) begin
        for (int second = first + 2; second < RECORDS; second += 2) begin
          if (state[first] != FREE && state[second] != FREE) begin
            assert ((blocks[first] & blocks[second]) == '0);
            assert (modes[first] == modes[second]);
          end
        end
      end
    end

  // --------------------------------------------------------------------------
  // Invariants
  // --------------------------------------------------------------------------
  // Each holds in every reachable state and is proved like the rules. The
  // induction needs them to rule out unreachable states from which an open
  // or a close would break a rule. The bounded task leaves them out, so that
  // a deliberate bug shows as a broken rule and not as a broken invariant.
  wire [3:0] fsm = u_dump.fsm_reg;
  wire token_valid = u_dump.token_valid_reg;
  wire token_stop = u_dump.token_stop_reg;
  wire held = u_dump.held_reg;
  wire deciding = (fsm == FSM_EVALUATE) || (fsm == FSM_DECIDE);
  wire informing = (fsm >= FSM_INFO_READ) && (fsm <= FSM_INFO_WRITE);
  wire [SUBS-1:0] current = u_dump.current_reg;
  wire [SUBS-1:0] current_half = u_dump.current_half_reg;
  wire [SUBS-1:0] opening = u_dump.opening_reg;
  wire [SUBS-1:0] choice = u_dump.choice_reg;
  wire [RECORD_W-1:0] head = u_dump.queue_head_reg;
  wire [RECORD_W-1:0] tail = u_dump.queue_tail_reg;
  wire [QUEUE_W-1:0] queued = u_dump.queue_count_reg;
  wire [QUEUE_W-1:0] taken = u_dump.queue_taken_reg;
  wire offer_valid = u_dump.offer_valid_reg;
  wire [RECORD_W-1:0] offer_record = u_dump.offer_record_reg;

  logic [RECORD_W-1:0] entry[0:RECORDS-1];
  logic [QUEUE_W-1:0] closed_records;

  always @(*) begin
    closed_records = '0;
    for (int index = 0; index < RECORDS; index++) begin
      entry[index] = u_dump.queue_reg[head+index[RECORD_W-1:0]];
      if (state[index] == CLOSING || state[index] == READOUT)
        closed_records = closed_records + 1'b1;
    end
  end

`ifndef HX_DUMP_RULES_ONLY

  // Control and token register
  always @(*)
    if (checking) begin
      assert (fsm <= FSM_INFO_WRITE);
      if (fsm != FSM_IDLE && !informing) assert (token_valid);
      if (fsm > FSM_CLOSE && fsm <= FSM_SEND) assert (!token_stop);
      if (token_valid)
        assert (token_blocks == accepted_blocks_reg && token_mode == accepted_mode_reg);
      if (token_valid && !token_stop) assert (masks_apart(token_blocks));
      if (held) begin
        assert (token_valid && !token_stop);
        assert (fsm == FSM_IDLE || deciding || informing);
      end
    end

  // Current records are exactly the ACCUM records
  always @(*)
    if (checking) begin
      for (int sub = 0; sub < SUBS; sub++) begin
        for (int half = 0; half < 2; half++) begin
          assert ((state[2*sub+half] == ACCUM) == (current[sub] && current_half[sub] == half[0]));
        end
      end
      if (deciding || held) assert ((opening & current) == '0);
    end

  // A registered decision to open still holds
  always @(*)
    if (checking) begin
      if (fsm == FSM_DECIDE && u_dump.go_reg) begin
        for (int sub = 0; sub < SUBS; sub++) begin
          if (opening[sub]) begin
            assert (state[2*sub+choice[sub]] == FREE);
            for (int other = 0; other < SUBS; other++) begin
              if (other != sub && state[2*other+choice[sub]] != FREE) begin
                assert (modes[2*other+choice[sub]] == token_mode);
                assert ((blocks[2*other+choice[sub]] & token_blocks[sub*BLOCKS+:BLOCKS]) == '0);
              end
            end
          end
        end
      end
    end

  // Close-order queue
  always @(*)
    if (checking) begin
      assert (queued <= RECORDS);
      assert (taken <= queued);
      assert (taken == taken_reg);
      assert (tail == head + queued[RECORD_W-1:0]);
      assert (queued == closed_records);
      for (int index = 0; index < RECORDS; index++) begin
        if (index < queued) begin
          assert (state[entry[index]] == CLOSING || state[entry[index]] == READOUT);
          for (int later = index + 1; later < RECORDS; later++) begin
            if (later < queued) assert (entry[index] != entry[later]);
          end
        end
        if (index < taken) assert (state[entry[index]] == READOUT);
      end
      if (offer_valid) begin
        assert (taken < queued);
        assert (offer_record == entry[taken[RECORD_W-1:0]]);
        assert (state[offer_record] == READOUT);
      end
    end

`endif

  // --------------------------------------------------------------------------
  // Covers
  // --------------------------------------------------------------------------
  logic [RECORDS-1:0] closed_once_reg;
  logic [RECORDS-1:0] beside_busy;
  logic [1:0] half_busy;

  always @(posedge clk) begin
    if (rst) closed_once_reg <= '0;
    else
      for (int index = 0; index < RECORDS; index++) begin
        if (state[index] == CLOSING) closed_once_reg[index] <= 1'b1;
      end
  end

  always @(*) begin
    half_busy   = '0;
    beside_busy = '0;
    for (int first = 0; first < RECORDS; first++) begin
      for (int second = first % 2; second < RECORDS; second += 2) begin
        if (second != first && state[second] != FREE) begin
          beside_busy[first] = 1'b1;
          if (state[first] != FREE) half_busy[first%2] = 1'b1;
        end
      end
    end
  end

  always @(*) begin
    if (checking && !rst) begin
      c_half0_busy : cover (half_busy[0]);
      c_half1_busy : cover (half_busy[1]);
      c_open_beside_busy : cover ((opens & beside_busy) != '0);
      c_reopen : cover ((opens & closed_once_reg) != '0);
      c_held : cover (token_held);
      c_held_opens : cover (held && opens != '0);
      c_all_current : cover (&current);
      c_two_taken : cover (taken_reg == QUEUE_W'(2));
    end
  end

endmodule
