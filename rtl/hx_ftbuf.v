// ============================================================================
// hx_ftbuf.v : corner-turn frame buffer with slot ownership
// ============================================================================
`include "hx_defs.vh"

module hx_ftbuf #(
    parameter NUM_ANT = `HX_BUILD_NUM_ANT,
    parameter WORD_W  = `HX_FTBUF_WORD_W,
    parameter INDEX_W = `HX_WALSH_INDEX_W * NUM_ANT
) (
    input  wire                                      clk,
    input  wire                                      rst,
    // Ingest side
    input  wire                                      fill_start,
    input  wire [                    `HX_SLOT_W-1:0] fill_start_slot,
    input  wire                                      fill_start_pair,
    input  wire [                    `HX_SLOT_W-1:0] fill_start_slot2,
    input  wire                                      fill_done,
    input  wire [                    `HX_SLOT_W-1:0] fill_done_slot,
    input  wire                                      fill_done_pair,
    input  wire [                    `HX_SLOT_W-1:0] fill_done_slot2,
    input  wire                                      wr_valid,
    input  wire [                    `HX_SLOT_W-1:0] wr_slot,
    // The top antenna bit and quad bit are used in the large build only
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                     `HX_ANT_W-1:0] wr_ant,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                      `HX_CH_W-1:0] wr_ch,
    input  wire [                   `HX_CHUNK_W-2:0] wr_pair,
    input  wire [                      2*WORD_W-1:0] wr_data,
    output wire [                 `HX_NUM_SLOTS-1:0] slot_free,
    // Compute side
    input  wire                                      acquire,
    input  wire [                    `HX_SLOT_W-1:0] acquire_slot,
    input  wire                                      acquire_pair,
    input  wire [                    `HX_SLOT_W-1:0] acquire_slot2,
    input  wire                                      acquire_beam,
    input  wire                                      rd_valid,
    input  wire [                    `HX_SLOT_W-1:0] rd_slot,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                     `HX_ANT_W-3:0] rd_quad,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                      `HX_CH_W-1:0] rd_ch,
    input  wire [                   `HX_CHUNK_W-1:0] rd_chunk,
    output wire [          `HX_READ_ANTS*WORD_W-1:0] rd_data,
    output wire                                      rd_data_valid,
    input  wire                                      release_valid,
    input  wire [                    `HX_SLOT_W-1:0] release_slot,
    input  wire                                      release_pair,
    input  wire [                    `HX_SLOT_W-1:0] release_slot2,
    // Walsh index table
    input  wire                                      index_wr_valid,
    input  wire [                    `HX_SLOT_W-1:0] index_wr_slot,
    input  wire [                       INDEX_W-1:0] index_wr_data,
    input  wire                                      index_rd_valid,
    input  wire [                    `HX_SLOT_W-1:0] index_rd_slot,
    output wire [                       INDEX_W-1:0] index_rd_data,
    // Beam side
    input  wire [                               1:0] beam_rd_req,
    input  wire [                    `HX_SLOT_W-1:0] beam_rd_slot,
    input  wire [                      `HX_CH_W-1:0] beam_rd_ch,
    input  wire [                   `HX_CHUNK_W-2:0] beam_rd_pair,
    // Bit 5 of each antenna is used in the large build only
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                     `HX_ANT_W-1:0] beam_rd_ant0,
    input  wire [                     `HX_ANT_W-1:0] beam_rd_ant1,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                                      beam_rd_prefer,
    output wire [                               1:0] beam_rd_grant,
    output wire [                        WORD_W-1:0] beam_rd_data,
    output wire                                      beam_rd_data_valid,
    input  wire                                      beam_index_rd_valid,
    input  wire [                    `HX_SLOT_W-1:0] beam_index_rd_slot,
    output wire [                       INDEX_W-1:0] beam_index_rd_data,
    input  wire                                      beam_done_valid,
    input  wire [                    `HX_SLOT_W-1:0] beam_done_slot,
    input  wire                                      beam_done_pair,
    input  wire [                    `HX_SLOT_W-1:0] beam_done_slot2,
    output wire [                 `HX_NUM_SLOTS-1:0] slot_owed,
    // Status
    output wire [`HX_NUM_SLOTS*`HX_SLOT_STATE_W-1:0] slot_state,
    output wire                                      ready_valid,
    output wire [                    `HX_SLOT_W-1:0] ready_head,
    output wire                                      ready_pair,
    output wire [                    `HX_SLOT_W-1:0] ready_head2,
    output wire                                      access_error
);

  localparam NUM_SLOTS = `HX_NUM_SLOTS;
  localparam SLOT_W = `HX_SLOT_W;
  localparam STATE_W = `HX_SLOT_STATE_W;
  localparam ADDR_W = `HX_FTBUF_ADDR_W;
  localparam DEPTH = `HX_FTBUF_DEPTH;
  localparam READ_ANTS = `HX_READ_ANTS;

  // Macro index {ant[5], ant[1:0], chunk[0]}, with ant[5] only in the large build
  localparam HIGH_ANT = (NUM_ANT > 32) ? 1 : 0;
  localparam MACROS = 8 << HIGH_ANT;
  localparam MACRO_W = 3 + HIGH_ANT;
  localparam COUNT_W = SLOT_W + 1;

  localparam [COUNT_W-1:0] COUNT_ONE = 1;
  localparam [SLOT_W-1:0] SLOT_LIMIT = NUM_SLOTS;

  // --------------------------------------------------------------------------
  // Slot states
  // --------------------------------------------------------------------------
  reg  [         STATE_W-1:0] state_reg         [0:NUM_SLOTS-1];
  reg  [         STATE_W-1:0] state_next        [0:NUM_SLOTS-1];

  // Beside the state: owed to hx_beam, and released by compute while owed
  reg  [       NUM_SLOTS-1:0] owed_reg;
  reg  [       NUM_SLOTS-1:0] owed_next;
  reg  [       NUM_SLOTS-1:0] released_reg;
  reg  [       NUM_SLOTS-1:0] released_next;

  // Frame of each slot: paired with the partner slot at 8 bits
  reg  [       NUM_SLOTS-1:0] paired_reg;
  reg  [       NUM_SLOTS-1:0] paired_next;
  reg  [          SLOT_W-1:0] partner_reg       [0:NUM_SLOTS-1];
  reg  [          SLOT_W-1:0] partner_next      [0:NUM_SLOTS-1];

  // READY queue of frames by first slot, in token order, head in entry 0
  reg  [NUM_SLOTS*SLOT_W-1:0] queue_reg;
  reg  [NUM_SLOTS*SLOT_W-1:0] queue_next;
  reg  [         COUNT_W-1:0] queue_count_reg;
  reg  [         COUNT_W-1:0] queue_count_next;
  wire [          SLOT_W-1:0] queue_head;

  wire                        start_first_free;
  wire                        start_second_free;
  wire                        start_ok;
  wire                        done_ok;
  wire                        acquire_ok;
  wire                        release_ok;
  wire                        beam_done_ok;
  wire                        write_ok;
  wire                        read_ok;
  wire                        index_write_ok;
  wire                        index_read_ok;
  wire                        beam_slot_ok;
  wire                        beam_slot_owed;
  wire                        beam_index_ok;
  wire [       NUM_SLOTS-1:0] slot_write;
  wire [       NUM_SLOTS-1:0] slot_read;
  wire [NUM_SLOTS*SLOT_W-1:0] partner_flat;
  reg                         error_reg;

  // Frame naming: the pair flag and second slot must match the slot's frame
  function frame_named;
    input [SLOT_W-1:0] first;
    input pair;
    input [SLOT_W-1:0] second;
    begin
      frame_named = (paired_reg[first] == pair) && (!pair || partner_reg[first] == second);
    end
  endfunction

  // Slot in COMPUTE that compute still owns
  function compute_owns;
    input [SLOT_W-1:0] named_slot;
    begin
      compute_owns = (named_slot < SLOT_LIMIT) && (state_reg[named_slot] == `HX_SLOT_COMPUTE) &&
          !released_reg[named_slot];
    end
  endfunction

  // Slot in COMPUTE that is owed to hx_beam
  function beam_owns;
    input [SLOT_W-1:0] named_slot;
    begin
      beam_owns = (named_slot < SLOT_LIMIT) && (state_reg[named_slot] == `HX_SLOT_COMPUTE) &&
          owed_reg[named_slot];
    end
  endfunction

  assign queue_head = queue_reg[0+:SLOT_W];

  // Slot numbers past the last slot match no state and are refused
  assign start_first_free = (fill_start_slot < SLOT_LIMIT) &&
      (state_reg[fill_start_slot] == `HX_SLOT_FREE);
  assign start_second_free = (fill_start_slot2 < SLOT_LIMIT) &&
      (fill_start_slot2 != fill_start_slot) && (state_reg[fill_start_slot2] == `HX_SLOT_FREE);
  assign start_ok = fill_start && start_first_free && (!fill_start_pair || start_second_free);
  assign done_ok = fill_done && (fill_done_slot < SLOT_LIMIT) &&
      (state_reg[fill_done_slot] == `HX_SLOT_FILL) &&
      frame_named(
      fill_done_slot, fill_done_pair, fill_done_slot2
  );
  assign acquire_ok = acquire && (queue_count_reg != {COUNT_W{1'b0}}) &&
      (queue_head == acquire_slot) && (state_reg[acquire_slot] == `HX_SLOT_READY) &&
      frame_named(
      acquire_slot, acquire_pair, acquire_slot2
  );
  assign release_ok = release_valid && compute_owns(
      release_slot
  ) && frame_named(
      release_slot, release_pair, release_slot2
  );
  assign beam_done_ok = beam_done_valid && beam_owns(
      beam_done_slot
  ) && frame_named(
      beam_done_slot, beam_done_pair, beam_done_slot2
  );
  assign write_ok = wr_valid && (wr_slot < SLOT_LIMIT) && (state_reg[wr_slot] == `HX_SLOT_FILL);
  assign read_ok = rd_valid && compute_owns(rd_slot);
  assign index_write_ok = index_wr_valid && (index_wr_slot < SLOT_LIMIT) &&
      (state_reg[index_wr_slot] == `HX_SLOT_FILL);
  assign index_read_ok = index_rd_valid && compute_owns(index_rd_slot);
  assign beam_slot_ok = beam_owns(beam_rd_slot);
  assign beam_slot_owed = (beam_rd_slot < SLOT_LIMIT) && owed_reg[beam_rd_slot];
  assign beam_index_ok = beam_index_rd_valid && beam_owns(beam_index_rd_slot);

  // Transitions, both slots of a pair together. A slot owed to hx_beam goes
  // FREE only once compute and hx_beam have both released it.
  integer slot;
  integer queue_slot;
  reg     release_hit;
  reg     beam_done_hit;
  always @(*) begin
    for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin
      state_next[slot] = state_reg[slot];
      owed_next[slot] = owed_reg[slot];
      released_next[slot] = released_reg[slot];
      paired_next[slot] = paired_reg[slot];
      partner_next[slot] = partner_reg[slot];
      release_hit = release_ok && (release_slot == slot[SLOT_W-1:0] ||
                                   (release_pair && release_slot2 == slot[SLOT_W-1:0]));
      beam_done_hit = beam_done_ok && (beam_done_slot == slot[SLOT_W-1:0] ||
                                       (beam_done_pair && beam_done_slot2 == slot[SLOT_W-1:0]));
      if (start_ok && fill_start_slot == slot[SLOT_W-1:0]) begin
        state_next[slot]   = `HX_SLOT_FILL;
        paired_next[slot]  = fill_start_pair;
        partner_next[slot] = fill_start_pair ? fill_start_slot2 : fill_start_slot;
      end
      if (start_ok && fill_start_pair && fill_start_slot2 == slot[SLOT_W-1:0]) begin
        state_next[slot]   = `HX_SLOT_FILL;
        paired_next[slot]  = 1'b1;
        partner_next[slot] = fill_start_slot;
      end
      if (done_ok && (fill_done_slot == slot[SLOT_W-1:0] ||
                      (fill_done_pair && fill_done_slot2 == slot[SLOT_W-1:0]))) begin
        state_next[slot] = `HX_SLOT_READY;
      end
      if (acquire_ok && (acquire_slot == slot[SLOT_W-1:0] ||
                         (acquire_pair && acquire_slot2 == slot[SLOT_W-1:0]))) begin
        state_next[slot]    = `HX_SLOT_COMPUTE;
        owed_next[slot]     = acquire_beam;
        released_next[slot] = 1'b0;
      end
      if (release_hit) begin
        released_next[slot] = 1'b1;
      end
      if (beam_done_hit) begin
        owed_next[slot] = 1'b0;
      end
      if ((release_hit || beam_done_hit) && released_next[slot] && !owed_next[slot]) begin
        state_next[slot]    = `HX_SLOT_FREE;
        released_next[slot] = 1'b0;
      end
    end
  end

  // Queue pop at the head, push behind the last entry
  always @(*) begin
    queue_next       = queue_reg;
    queue_count_next = queue_count_reg;
    if (acquire_ok) begin
      queue_next       = queue_reg >> SLOT_W;
      queue_count_next = queue_count_reg - COUNT_ONE;
    end
    if (done_ok) begin
      queue_next[queue_count_next[SLOT_W-1:0]*SLOT_W+:SLOT_W] = fill_done_slot;
      queue_count_next = queue_count_next + COUNT_ONE;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      for (queue_slot = 0; queue_slot < NUM_SLOTS; queue_slot = queue_slot + 1) begin
        state_reg[queue_slot]   <= `HX_SLOT_FREE;
        partner_reg[queue_slot] <= queue_slot[SLOT_W-1:0];
      end
      owed_reg        <= {NUM_SLOTS{1'b0}};
      released_reg    <= {NUM_SLOTS{1'b0}};
      paired_reg      <= {NUM_SLOTS{1'b0}};
      queue_reg       <= {(NUM_SLOTS * SLOT_W) {1'b0}};
      queue_count_reg <= {COUNT_W{1'b0}};
      error_reg       <= 1'b0;
    end else begin
      for (queue_slot = 0; queue_slot < NUM_SLOTS; queue_slot = queue_slot + 1) begin
        state_reg[queue_slot]   <= state_next[queue_slot];
        partner_reg[queue_slot] <= partner_next[queue_slot];
      end
      owed_reg <= owed_next;
      released_reg <= released_next;
      paired_reg <= paired_next;
      queue_reg <= queue_next;
      queue_count_reg <= queue_count_next;
      error_reg <= (fill_start && !start_ok) || (fill_done && !done_ok) ||
          (acquire && !acquire_ok) || (release_valid && !release_ok) ||
          (wr_valid && !write_ok) || (rd_valid && !read_ok) ||
          (index_wr_valid && !index_write_ok) || (index_rd_valid && !index_read_ok) ||
          ((beam_rd_req != 2'b00) && !beam_slot_ok) ||
          (beam_index_rd_valid && !beam_index_ok) || (beam_done_valid && !beam_done_ok);
    end
  end

  genvar state_index;
  generate
    for (state_index = 0; state_index < NUM_SLOTS; state_index = state_index + 1) begin : g_state
      assign slot_state[state_index*STATE_W+:STATE_W] = state_reg[state_index];
      assign slot_free[state_index] = (state_reg[state_index] == `HX_SLOT_FREE);
      assign slot_write[state_index] = write_ok && (wr_slot == state_index);
      assign slot_read[state_index] = read_ok && (rd_slot == state_index);
      assign partner_flat[state_index*SLOT_W+:SLOT_W] = partner_reg[state_index];
    end
  endgenerate

  assign ready_valid  = (queue_count_reg != {COUNT_W{1'b0}});
  assign ready_head   = queue_head;
  assign ready_pair   = paired_reg[queue_head];
  assign ready_head2  = partner_flat[queue_head*SLOT_W+:SLOT_W];
  assign slot_owed    = owed_reg;
  assign access_error = error_reg;

  // --------------------------------------------------------------------------
  // Beam grant
  // --------------------------------------------------------------------------
  // The macro enables hang off the grant, so it is formed from the request
  // registers of hx_beam, the read registers of hx_opnet and the owed bits
  // only. An owed slot is always in COMPUTE, so the state is not looked at.
  // rd_valid stands for the accepted compute read, which keeps the state
  // compare off this path too and can only refuse more.
  wire [1:0] beam_high;
  wire       compute_high;
  wire [1:0] beam_free;
  wire [1:0] beam_offer;
  wire [1:0] beam_grant;
  wire       beam_read;

  generate
    if (HIGH_ANT != 0) begin : g_beam_high
      assign beam_high    = {beam_rd_ant1[`HX_ANT_W-1], beam_rd_ant0[`HX_ANT_W-1]};
      assign compute_high = rd_quad[`HX_ANT_W-3];
    end else begin : g_beam_low
      assign beam_high    = 2'b00;
      assign compute_high = 1'b0;
    end
  endgenerate

  genvar parity;
  generate
    for (parity = 0; parity < 2; parity = parity + 1) begin : g_beam_free
      assign beam_free[parity] = !(rd_valid && (rd_slot == beam_rd_slot) &&
                                   (rd_chunk[0] == parity) && (compute_high == beam_high[parity]));
    end
  endgenerate

  assign beam_offer = beam_rd_req & beam_free & {2{beam_slot_owed}};
  assign beam_grant[1] = beam_offer[1] && (beam_rd_prefer || !beam_offer[0]);
  assign beam_grant[0] = beam_offer[0] && (!beam_rd_prefer || !beam_offer[1]);
  assign beam_read = beam_grant[1] || beam_grant[0];
  assign beam_rd_grant = beam_grant;

  // --------------------------------------------------------------------------
  // Macro selects
  // --------------------------------------------------------------------------
  // A write touches macros {ant[5], ant[1:0], 0} and {.., 1} of its slot, a
  // read touches {quad[3], i, chunk[0]} for i = 0..3 of its slot, and a beam
  // read touches {ant[5], ant[1:0], parity} of its slot.
  wire [ ADDR_W-1:0] write_addr;
  wire [ ADDR_W-1:0] read_addr;
  wire [ ADDR_W-1:0] beam_addr0;
  wire [ ADDR_W-1:0] beam_addr1;
  wire [MACRO_W-2:0] write_column;
  wire [MACRO_W-2:0] beam_column0;
  wire [MACRO_W-2:0] beam_column1;
  wire               read_high;

  assign write_addr = {wr_ant[4:2], wr_ch, wr_pair};
  assign read_addr  = {rd_quad[2:0], rd_ch, rd_chunk[`HX_CHUNK_W-1:1]};
  assign beam_addr0 = {beam_rd_ant0[4:2], beam_rd_ch, beam_rd_pair};
  assign beam_addr1 = {beam_rd_ant1[4:2], beam_rd_ch, beam_rd_pair};
  generate
    if (HIGH_ANT != 0) begin : g_high
      assign write_column = {wr_ant[5], wr_ant[1:0]};
      assign beam_column0 = {beam_rd_ant0[5], beam_rd_ant0[1:0]};
      assign beam_column1 = {beam_rd_ant1[5], beam_rd_ant1[1:0]};
      assign read_high    = rd_quad[3];
    end else begin : g_low
      assign write_column = wr_ant[1:0];
      assign beam_column0 = beam_rd_ant0[1:0];
      assign beam_column1 = beam_rd_ant1[1:0];
      assign read_high    = 1'b0;
    end
  endgenerate

  // Read selects for the output muxes, one stage ahead of the macro output
  reg [ SLOT_W-1:0] read_slot_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  reg               read_high_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg               read_odd_reg;
  reg               read_valid_reg;
  reg [ SLOT_W-1:0] beam_slot_reg;
  reg [MACRO_W-1:0] beam_macro_reg;
  reg               beam_valid_reg;

  always @(posedge clk) begin
    read_slot_reg <= rd_slot;
    read_high_reg <= read_high;
    read_odd_reg  <= rd_chunk[0];
    if (beam_read) begin
      beam_slot_reg  <= beam_rd_slot;
      beam_macro_reg <= beam_grant[1] ? {beam_column1, 1'b1} : {beam_column0, 1'b0};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      read_valid_reg <= 1'b0;
      beam_valid_reg <= 1'b0;
    end else begin
      read_valid_reg <= read_ok;
      beam_valid_reg <= beam_read;
    end
  end

  // --------------------------------------------------------------------------
  // Slot macros
  // --------------------------------------------------------------------------
  wire [          WORD_W-1:0] macro_rdata[0:NUM_SLOTS*MACROS-1];
  // Macro enables of each reader, read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NUM_SLOTS*MACROS-1:0] macro_read;
  wire [NUM_SLOTS*MACROS-1:0] macro_beam;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar slot_index;
  genvar macro_index;
  generate
    for (slot_index = 0; slot_index < NUM_SLOTS; slot_index = slot_index + 1) begin : g_slot
      for (macro_index = 0; macro_index < MACROS; macro_index = macro_index + 1) begin : g_macro
        localparam [MACRO_W-1:0] INDEX = macro_index;
        wire write_hit;
        wire read_hit;
        wire beam_hit;
        wire [ADDR_W-1:0] addr;
        wire [WORD_W-1:0] wdata;

        // Column {ant[5], ant[1:0]} and half chunk[0] of this macro
        assign write_hit = slot_write[slot_index] && (write_column == INDEX[MACRO_W-1:1]);
        assign read_hit = slot_read[slot_index] && (rd_chunk[0] == INDEX[0]) &&
            ((HIGH_ANT == 0) || (read_high == INDEX[MACRO_W-1]));
        if (INDEX[0]) begin : g_odd
          assign beam_hit = beam_grant[1] && (beam_rd_slot == slot_index) &&
              (beam_column1 == INDEX[MACRO_W-1:1]);
        end else begin : g_even
          assign beam_hit = beam_grant[0] && (beam_rd_slot == slot_index) &&
              (beam_column0 == INDEX[MACRO_W-1:1]);
        end
        assign addr = write_hit ? write_addr : beam_hit ? (INDEX[0] ? beam_addr1 : beam_addr0) :
            read_addr;
        assign wdata = INDEX[0] ? wr_data[WORD_W+:WORD_W] : wr_data[0+:WORD_W];
        assign macro_read[slot_index*MACROS+macro_index] = read_hit;
        assign macro_beam[slot_index*MACROS+macro_index] = beam_hit;

        hx_ram_sp #(
            .WIDTH(WORD_W),
            .DEPTH(DEPTH)
        ) u_ram (
            .clk  (clk),
            .en   (write_hit || read_hit || beam_hit),
            .we   (write_hit),
            .addr (addr),
            .wdata(wdata),
            .rdata(macro_rdata[slot_index*MACROS+macro_index])
        );
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Read output
  // --------------------------------------------------------------------------
  // The macro output is registered once more before it leaves the unit.
  wire [READ_ANTS*WORD_W-1:0] read_word;
  reg  [READ_ANTS*WORD_W-1:0] rd_data_reg;
  reg                         rd_data_valid_reg;

  genvar lane;
  generate
    for (lane = 0; lane < READ_ANTS; lane = lane + 1) begin : g_lane
      localparam [1:0] LANE = lane;
      wire [MACRO_W-1:0] column;

      if (HIGH_ANT != 0) begin : g_column_high
        assign column = {read_high_reg, LANE, read_odd_reg};
      end else begin : g_column_low
        assign column = {LANE, read_odd_reg};
      end

      assign read_word[lane*WORD_W+:WORD_W] = macro_rdata[{read_slot_reg, column}];
    end
  endgenerate

  always @(posedge clk) begin
    rd_data_reg <= read_word;
  end

  always @(posedge clk) begin
    if (rst) begin
      rd_data_valid_reg <= 1'b0;
    end else begin
      rd_data_valid_reg <= read_valid_reg;
    end
  end

  assign rd_data       = rd_data_reg;
  assign rd_data_valid = rd_data_valid_reg;

  // --------------------------------------------------------------------------
  // Beam read output
  // --------------------------------------------------------------------------
  reg [WORD_W-1:0] beam_data_reg;
  reg              beam_data_valid_reg;

  always @(posedge clk) begin
    beam_data_reg <= macro_rdata[{beam_slot_reg, beam_macro_reg}];
  end

  always @(posedge clk) begin
    if (rst) begin
      beam_data_valid_reg <= 1'b0;
    end else begin
      beam_data_valid_reg <= beam_valid_reg;
    end
  end

  assign beam_rd_data       = beam_data_reg;
  assign beam_rd_data_valid = beam_data_valid_reg;

  // --------------------------------------------------------------------------
  // Walsh index table
  // --------------------------------------------------------------------------
  wire [        NUM_SLOTS-1:0] index_write;
  // Read requests per entry, read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [        NUM_SLOTS-1:0] index_read;
  wire [        NUM_SLOTS-1:0] beam_index_read;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NUM_SLOTS*INDEX_W-1:0] index_entries;

  genvar entry_index;
  generate
    for (entry_index = 0; entry_index < NUM_SLOTS; entry_index = entry_index + 1) begin : g_index
      reg [INDEX_W-1:0] entry_reg;

      assign index_write[entry_index] = index_write_ok && (index_wr_slot == entry_index);
      assign index_read[entry_index] = index_read_ok && (index_rd_slot == entry_index);
      assign beam_index_read[entry_index] = beam_index_ok && (beam_index_rd_slot == entry_index);

      always @(posedge clk) begin
        if (index_write[entry_index]) begin
          entry_reg <= index_wr_data;
        end
      end

      assign index_entries[entry_index*INDEX_W+:INDEX_W] = entry_reg;
    end
  endgenerate

  // Both read ports register the slot first and select the entry in the
  // second cycle. A slot read while owned is rewritten at the earliest three
  // cycles later (the last release, fill_start, index write), so the entry is
  // still the one of the read. A refused read leaves its output unchanged.
  reg [SLOT_W-1:0] index_read_slot_reg;
  reg              index_read_valid_reg;
  reg [SLOT_W-1:0] beam_index_slot_reg;
  reg              beam_index_valid_reg;

  always @(posedge clk) begin
    if (rst) begin
      index_read_valid_reg <= 1'b0;
      beam_index_valid_reg <= 1'b0;
    end else begin
      index_read_valid_reg <= index_read_ok;
      beam_index_valid_reg <= beam_index_ok;
    end
  end

  always @(posedge clk) begin
    if (index_read_ok) begin
      index_read_slot_reg <= index_rd_slot;
    end
    if (beam_index_ok) begin
      beam_index_slot_reg <= beam_index_rd_slot;
    end
  end

  reg     [INDEX_W-1:0] index_read_word;
  reg     [INDEX_W-1:0] beam_index_word;
  reg     [INDEX_W-1:0] index_rd_data_reg;
  reg     [INDEX_W-1:0] beam_index_data_reg;
  integer               entry_slot;

  always @(*) begin
    index_read_word = {INDEX_W{1'b0}};
    beam_index_word = {INDEX_W{1'b0}};
    for (entry_slot = 0; entry_slot < NUM_SLOTS; entry_slot = entry_slot + 1) begin
      if (index_read_slot_reg == entry_slot[SLOT_W-1:0]) begin
        index_read_word = index_entries[entry_slot*INDEX_W+:INDEX_W];
      end
      if (beam_index_slot_reg == entry_slot[SLOT_W-1:0]) begin
        beam_index_word = index_entries[entry_slot*INDEX_W+:INDEX_W];
      end
    end
  end

  always @(posedge clk) begin
    if (index_read_valid_reg) begin
      index_rd_data_reg <= index_read_word;
    end
    if (beam_index_valid_reg) begin
      beam_index_data_reg <= beam_index_word;
    end
  end

  assign index_rd_data      = index_rd_data_reg;
  assign beam_index_rd_data = beam_index_data_reg;

endmodule
