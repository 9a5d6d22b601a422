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
  wire                        write_ok;
  wire                        read_ok;
  wire                        index_write_ok;
  wire                        index_read_ok;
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
  assign release_ok = release_valid && (release_slot < SLOT_LIMIT) &&
      (state_reg[release_slot] == `HX_SLOT_COMPUTE) &&
      frame_named(
      release_slot, release_pair, release_slot2
  );
  assign write_ok = wr_valid && (wr_slot < SLOT_LIMIT) && (state_reg[wr_slot] == `HX_SLOT_FILL);
  assign read_ok = rd_valid && (rd_slot < SLOT_LIMIT) && (state_reg[rd_slot] == `HX_SLOT_COMPUTE);
  assign index_write_ok = index_wr_valid && (index_wr_slot < SLOT_LIMIT) &&
      (state_reg[index_wr_slot] == `HX_SLOT_FILL);
  assign index_read_ok = index_rd_valid && (index_rd_slot < SLOT_LIMIT) &&
      (state_reg[index_rd_slot] == `HX_SLOT_COMPUTE);

  // Transitions, both slots of a pair together
  integer slot;
  integer queue_slot;
  always @(*) begin
    for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin
      state_next[slot]   = state_reg[slot];
      paired_next[slot]  = paired_reg[slot];
      partner_next[slot] = partner_reg[slot];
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
        state_next[slot] = `HX_SLOT_COMPUTE;
      end
      if (release_ok && (release_slot == slot[SLOT_W-1:0] ||
                         (release_pair && release_slot2 == slot[SLOT_W-1:0]))) begin
        state_next[slot] = `HX_SLOT_FREE;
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
      paired_reg      <= {NUM_SLOTS{1'b0}};
      queue_reg       <= {(NUM_SLOTS * SLOT_W) {1'b0}};
      queue_count_reg <= {COUNT_W{1'b0}};
      error_reg       <= 1'b0;
    end else begin
      for (queue_slot = 0; queue_slot < NUM_SLOTS; queue_slot = queue_slot + 1) begin
        state_reg[queue_slot]   <= state_next[queue_slot];
        partner_reg[queue_slot] <= partner_next[queue_slot];
      end
      paired_reg <= paired_next;
      queue_reg <= queue_next;
      queue_count_reg <= queue_count_next;
      error_reg <= (fill_start && !start_ok) || (fill_done && !done_ok) ||
          (acquire && !acquire_ok) || (release_valid && !release_ok) ||
          (wr_valid && !write_ok) || (rd_valid && !read_ok) ||
          (index_wr_valid && !index_write_ok) || (index_rd_valid && !index_read_ok);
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
  assign access_error = error_reg;

  // --------------------------------------------------------------------------
  // Macro selects
  // --------------------------------------------------------------------------
  // A write touches macros {ant[5], ant[1:0], 0} and {.., 1} of its slot, a
  // read touches {quad[3], i, chunk[0]} for i = 0..3 of its slot.
  wire [ ADDR_W-1:0] write_addr;
  wire [ ADDR_W-1:0] read_addr;
  wire [MACRO_W-2:0] write_column;
  wire               read_high;

  assign write_addr = {wr_ant[4:2], wr_ch, wr_pair};
  assign read_addr  = {rd_quad[2:0], rd_ch, rd_chunk[`HX_CHUNK_W-1:1]};
  generate
    if (HIGH_ANT != 0) begin : g_high
      assign write_column = {wr_ant[5], wr_ant[1:0]};
      assign read_high    = rd_quad[3];
    end else begin : g_low
      assign write_column = wr_ant[1:0];
      assign read_high    = 1'b0;
    end
  endgenerate

  // Read select for the output mux, one stage ahead of the macro output
  reg [SLOT_W-1:0] read_slot_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  reg              read_high_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg              read_odd_reg;
  reg              read_valid_reg;

  always @(posedge clk) begin
    read_slot_reg <= rd_slot;
    read_high_reg <= read_high;
    read_odd_reg  <= rd_chunk[0];
  end

  always @(posedge clk) begin
    if (rst) begin
      read_valid_reg <= 1'b0;
    end else begin
      read_valid_reg <= read_ok;
    end
  end

  // --------------------------------------------------------------------------
  // Slot macros
  // --------------------------------------------------------------------------
  wire [WORD_W-1:0] macro_rdata[0:NUM_SLOTS*MACROS-1];

  genvar slot_index;
  genvar macro_index;
  generate
    for (slot_index = 0; slot_index < NUM_SLOTS; slot_index = slot_index + 1) begin : g_slot
      for (macro_index = 0; macro_index < MACROS; macro_index = macro_index + 1) begin : g_macro
        localparam [MACRO_W-1:0] INDEX = macro_index;
        wire write_hit;
        wire read_hit;
        wire [ADDR_W-1:0] addr;
        wire [WORD_W-1:0] wdata;

        // Column {ant[5], ant[1:0]} and half chunk[0] of this macro
        assign write_hit = slot_write[slot_index] && (write_column == INDEX[MACRO_W-1:1]);
        assign read_hit = slot_read[slot_index] && (rd_chunk[0] == INDEX[0]) &&
            ((HIGH_ANT == 0) || (read_high == INDEX[MACRO_W-1]));
        assign addr = write_hit ? write_addr : read_addr;
        assign wdata = INDEX[0] ? wr_data[WORD_W+:WORD_W] : wr_data[0+:WORD_W];

        hx_ram_sp #(
            .WIDTH(WORD_W),
            .DEPTH(DEPTH)
        ) u_ram (
            .clk  (clk),
            .en   (write_hit || read_hit),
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
  // Walsh index table
  // --------------------------------------------------------------------------
  wire [        NUM_SLOTS-1:0] index_write;
  // Read requests per entry, read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [        NUM_SLOTS-1:0] index_read;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NUM_SLOTS*INDEX_W-1:0] index_entries;
  reg  [          INDEX_W-1:0] index_read_word;
  reg  [           SLOT_W-1:0] index_read_slot_reg;
  reg                          index_read_valid_reg;
  reg  [          INDEX_W-1:0] index_rd_data_reg;

  genvar entry_index;
  generate
    for (entry_index = 0; entry_index < NUM_SLOTS; entry_index = entry_index + 1) begin : g_index
      reg [INDEX_W-1:0] entry_reg;

      assign index_write[entry_index] = index_write_ok && (index_wr_slot == entry_index);
      assign index_read[entry_index]  = index_read_ok && (index_rd_slot == entry_index);

      always @(posedge clk) begin
        if (index_write[entry_index]) begin
          entry_reg <= index_wr_data;
        end
      end

      assign index_entries[entry_index*INDEX_W+:INDEX_W] = entry_reg;
    end
  endgenerate

  // The slot is registered first and the entry selected in the second
  // cycle. A slot read in COMPUTE is rewritten at the earliest three cycles
  // later (release, fill_start, index write), so the entry is still the one
  // of the read. A refused read leaves the output unchanged.
  integer entry_slot;
  always @(*) begin
    index_read_word = {INDEX_W{1'b0}};
    for (entry_slot = 0; entry_slot < NUM_SLOTS; entry_slot = entry_slot + 1) begin
      if (index_read_slot_reg == entry_slot[SLOT_W-1:0]) begin
        index_read_word = index_entries[entry_slot*INDEX_W+:INDEX_W];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      index_read_valid_reg <= 1'b0;
    end else begin
      index_read_valid_reg <= index_read_ok;
    end
  end

  always @(posedge clk) begin
    if (index_read_ok) begin
      index_read_slot_reg <= index_rd_slot;
    end
    if (index_read_valid_reg) begin
      index_rd_data_reg <= index_read_word;
    end
  end

  assign index_rd_data = index_rd_data_reg;

endmodule
