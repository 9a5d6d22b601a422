// ============================================================================
// hx_compute_checker.sv : scheduler and operand network assertions
// ============================================================================
`include "hx_defs.vh"

// ----------------------------------------------------------------------------
// Scheduler
// ----------------------------------------------------------------------------
module hx_tsched_checker #(
    parameter int NUM_ANT = `HX_BUILD_NUM_ANT,
    parameter int NUM_ENG = `HX_BUILD_NUM_ENG
) (
    input logic                              clk,
    input logic                              rst,
    input logic                              acquire,
    input logic [            `HX_SLOT_W-1:0] acquire_slot,
    input logic                              acquire_pair,
    input logic [            `HX_SLOT_W-1:0] acquire_slot2,
    input logic                              release_valid,
    input logic [            `HX_SLOT_W-1:0] release_slot,
    input logic                              release_pair,
    input logic [            `HX_SLOT_W-1:0] release_slot2,
    input logic                              rd_valid,
    input logic [            `HX_SLOT_W-1:0] rd_slot,
    input logic                              rd_final,
    input logic                              frame_mode,
    input logic                              m_chunk_valid,
    input logic                              m_chunk_ready,
    input logic [            `HX_SLOT_W-1:0] m_chunk_slot,
    input logic [               NUM_ENG-1:0] frame_skip,
    input logic [               NUM_ENG-1:0] lane_sample,
    input logic [NUM_ENG*`HX_NUM_STAGES-1:0] stage_en,
    input logic [               NUM_ENG-1:0] drain_tail,
    input logic [               NUM_ENG-1:0] drain_room,
    input logic [               NUM_ENG-1:0] drain_reserve,
    input logic [               NUM_ENG-1:0] engine_busy
);

  // Checks wait until a reset has been seen at two edges, because state is
  // random before it.
  logic [1:0] reset_history;
  wire reset_seen = reset_history[1];

  initial reset_history = '0;

  always @(posedge clk) begin
    reset_history <= {reset_history[0], reset_history[0] | rst};
  end

  localparam int STAGES = `HX_NUM_STAGES;
  localparam int SLOTS = `HX_NUM_SLOTS;
  localparam int NUM_BLOCKS = 2 * NUM_ANT / `HX_SIG_PER_BLOCK;
  localparam int HALF_BLOCKS = NUM_ANT / `HX_SIG_PER_BLOCK;
  localparam int TILES_FULL = NUM_BLOCKS * (NUM_BLOCKS + 1) / 2;
  localparam int TILES_PARALLEL = HALF_BLOCKS * (HALF_BLOCKS + 1);
  localparam int READS_PER_ROUND = `HX_CH_PER_FRAME * `HX_CHUNKS_PER_CH * NUM_ANT / `HX_READ_ANTS;
  localparam int READS_FULL = (TILES_FULL + NUM_ENG - 1) / NUM_ENG * READS_PER_ROUND;
  localparam int READS_PARALLEL = (TILES_PARALLEL + NUM_ENG - 1) / NUM_ENG * READS_PER_ROUND;
  localparam int QUADS = NUM_ANT / `HX_READ_ANTS;
  localparam int COUNT_W = 16;

  // --------------------------------------------------------------------------
  // Stage enables
  // --------------------------------------------------------------------------
  // Every stage takes a sample exactly one cycle after the stage before it,
  // so each stage is clocked once per sample pass and never held.
  logic [NUM_ENG-1:0] enabled      [STAGES];
  logic [NUM_ENG-1:0] enabled_prior[STAGES];

  always_comb begin
    for (int s = 0; s < STAGES; s++) begin
      for (int e = 0; e < NUM_ENG; e++) begin
        enabled[s][e] = stage_en[e*STAGES+s];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < STAGES; s++) begin
      enabled_prior[s] <= rst ? '0 : enabled[s];
    end
  end

  assert_lane_enable_is_sample :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) enabled[0] == lane_sample);

  for (genvar s = 1; s < STAGES; s++) begin : gen_stage
    assert_enable_one_cycle_later :
    assert property (@(posedge clk) disable iff (rst || !reset_seen) enabled[s] == enabled_prior[s-1]);
  end

  assert_busy_is_lane_enable :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) engine_busy == enabled[`HX_STAGE_LANE]);

  // --------------------------------------------------------------------------
  // Drain reservations
  // --------------------------------------------------------------------------
  assert_reserve_with_tail_and_room :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      (drain_reserve & ~(drain_tail & drain_room)) == '0);

  // --------------------------------------------------------------------------
  // Chunk command handshake
  // --------------------------------------------------------------------------
  assert_chunk_held :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      m_chunk_valid && !m_chunk_ready |=> m_chunk_valid);

  // --------------------------------------------------------------------------
  // Slot ownership
  // --------------------------------------------------------------------------
  // Every acquired slot is read once per quad for each chunk command that
  // names it, in whole rounds and no more rounds than its mode has, the last
  // read marked final, and is released in the next cycle, once. Rounds without
  // a member tile are left out. Each slot of an 8-bit frame holds half of
  // every channel's chunks, so it is read as often as the slot of a 4-bit
  // frame, and both are acquired and released together.
  logic [     SLOTS-1:0] owned;
  logic [     SLOTS-1:0] owned_mode;
  logic [   COUNT_W-1:0] reads                                         [SLOTS];
  logic [   COUNT_W-1:0] commands                                      [SLOTS];
  wire                   command_fire = m_chunk_valid && m_chunk_ready;
  logic                  final_read_seen;
  logic [`HX_SLOT_W-1:0] final_read_slot;

  always_ff @(posedge clk) begin
    if (rst) begin
      owned           <= '0;
      final_read_seen <= 1'b0;
    end else begin
      final_read_seen <= rd_valid && rd_final;
      final_read_slot <= rd_slot;
      if (acquire) begin
        owned[acquire_slot]       <= 1'b1;
        owned_mode[acquire_slot]  <= frame_mode;
        reads[acquire_slot]       <= '0;
        owned[acquire_slot2]      <= 1'b1;
        owned_mode[acquire_slot2] <= frame_mode;
        reads[acquire_slot2]      <= '0;
      end
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (acquire && (slot == acquire_slot || slot == acquire_slot2)) begin
          commands[slot] <= COUNT_W'(command_fire && m_chunk_slot == slot);
        end else if (command_fire && m_chunk_slot == slot) begin
          commands[slot] <= commands[slot] + 1'b1;
        end
      end
      if (rd_valid) begin
        reads[rd_slot] <= reads[rd_slot] + 1'b1;
      end
      if (release_valid) begin
        owned[release_slot]  <= 1'b0;
        owned[release_slot2] <= 1'b0;
      end
    end
  end

  wire [COUNT_W-1:0] most_reads = owned_mode[release_slot] ?
      COUNT_W'(READS_PARALLEL) : COUNT_W'(READS_FULL);

  function automatic logic reads_complete(logic [COUNT_W-1:0] count, logic [COUNT_W-1:0] issued);
    return count == issued * QUADS && count != '0 && count % READS_PER_ROUND == 0 &&
        count <= most_reads;
  endfunction

  assert_acquire_free_slot :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      acquire |-> !owned[acquire_slot] && !owned[acquire_slot2]);

  assert_acquire_pair_slots :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      acquire |-> acquire_pair == (acquire_slot2 != acquire_slot));

  assert_release_pair_slots :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      release_valid |-> release_pair == (release_slot2 != release_slot) && owned[release_slot2]);

  assert_read_owned_slot :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) rd_valid |-> owned[rd_slot]);

  assert_release_owned_slot :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) release_valid |-> owned[release_slot]);

  assert_release_after_final_read :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      release_valid |-> final_read_seen && final_read_slot == release_slot2);

  assert_final_read_released :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) final_read_seen |-> release_valid);

  assert_release_after_every_read :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) release_valid |-> reads_complete(
      reads[release_slot], commands[release_slot]
  ) && reads_complete(
      reads[release_slot2], commands[release_slot2]
  ));

  // One skip pulse per frame
  assert_skip_single_pulse :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) |frame_skip |=> !(|frame_skip));

endmodule

// ----------------------------------------------------------------------------
// Operand network
// ----------------------------------------------------------------------------
module hx_opnet_checker #(
    parameter int NUM_ANT = `HX_BUILD_NUM_ANT,
    parameter int NUM_ENG = `HX_BUILD_NUM_ENG
) (
    input logic                                          clk,
    input logic                                          rst,
    input logic                                          flow,
    input logic                                          vector_valid,
    input logic                                          rd_valid,
    input logic                                          rd_data_valid,
    input logic                                          return_ready,
    input logic                                          return_valid,
    input logic                                          pop,
    input logic [                           NUM_ENG-1:0] lane_sample,
    input logic [NUM_ENG*`HX_TILE_DIM*`HX_OPERAND_W-1:0] row_re,
    input logic [NUM_ENG*`HX_TILE_DIM*`HX_OPERAND_W-1:0] row_im,
    input logic [NUM_ENG*`HX_TILE_DIM*`HX_OPERAND_W-1:0] col_re,
    input logic [NUM_ENG*`HX_TILE_DIM*`HX_OPERAND_W-1:0] col_im,
    input logic [              NUM_ENG*`HX_TILE_DIM-1:0] row_valid,
    input logic [              NUM_ENG*`HX_TILE_DIM-1:0] col_valid
);

  // Checks wait until a reset has been seen at two edges, because state is
  // random before it.
  logic [1:0] reset_history;
  wire reset_seen = reset_history[1];

  initial reset_history = '0;

  always @(posedge clk) begin
    reset_history <= {reset_history[0], reset_history[0] | rst};
  end

  localparam int DIM = `HX_TILE_DIM;
  localparam int W = `HX_OPERAND_W;

  assert_quiet_in_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) rst |=> !rd_valid);

  assert_return_has_room :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) rd_data_valid |-> return_ready);

  assert_no_pop_in_hold :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) !flow |-> !pop);

  assert_return_data_due :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) pop |-> return_valid);

  assert_head_hold_is_bubble :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) !flow |=> !vector_valid);

  for (genvar e = 0; e < NUM_ENG; e++) begin : gen_engine
    assert_idle_engine_lanes_invalid :
    assert property (@(posedge clk) disable iff (rst || !reset_seen)
        !lane_sample[e] |-> row_valid[e*DIM+:DIM] == '0 && col_valid[e*DIM+:DIM] == '0);

    for (genvar l = 0; l < DIM; l++) begin : gen_lane
      localparam int LANE = e * DIM + l;

      assert_row_operand_holds :
      assert property (@(posedge clk) disable iff (rst || !reset_seen) !row_valid[LANE] |-> $stable(
          {row_re[LANE*W+:W], row_im[LANE*W+:W]}
      ));

      assert_col_operand_holds :
      assert property (@(posedge clk) disable iff (rst || !reset_seen) !col_valid[LANE] |-> $stable(
          {col_re[LANE*W+:W], col_im[LANE*W+:W]}
      ));
    end
  end

endmodule

// ----------------------------------------------------------------------------
// Drain reservations seen from hx_lta
// ----------------------------------------------------------------------------
// A reservation made while a drain is in progress covers its remaining
// cells, and every one of them presented from the second cycle on must see
// ready high. The compute front end leaves hx_lta up to two cycles to raise
// ready, so the check starts there.
module hx_drain_reserve_checker #(
    parameter int NUM_ENG = `HX_BUILD_NUM_ENG
) (
    input logic               clk,
    input logic               rst,
    input logic [NUM_ENG-1:0] drain_reserve,
    input logic [NUM_ENG-1:0] drain_valid,
    input logic [NUM_ENG-1:0] drain_ready,
    input logic [NUM_ENG-1:0] drain_last
);

  logic [1:0] reset_history;
  wire reset_seen = reset_history[1];

  initial reset_history = '0;

  always @(posedge clk) begin
    reset_history <= {reset_history[0], reset_history[0] | rst};
  end

  logic [NUM_ENG-1:0] in_drain;
  logic [NUM_ENG-1:0] reserved;
  logic [NUM_ENG-1:0] covered;

  wire  [NUM_ENG-1:0] accept = drain_valid & drain_ready;
  wire  [NUM_ENG-1:0] accept_last = accept & drain_last;

  always_ff @(posedge clk) begin
    if (rst) begin
      in_drain <= '0;
      reserved <= '0;
      covered  <= '0;
    end else begin
      in_drain <= (in_drain | accept) & ~accept_last;
      reserved <= (reserved | (drain_reserve & (in_drain | drain_valid))) & ~accept_last;
      covered  <= reserved & ~accept_last;
    end
  end

  for (genvar e = 0; e < NUM_ENG; e++) begin : gen_engine
    assert_reserved_cell_ready :
    assert property (@(posedge clk) disable iff (rst || !reset_seen)
        covered[e] && drain_valid[e] |-> drain_ready[e]);

    assert_one_reservation_per_drain :
    assert property (@(posedge clk) disable iff (rst || !reset_seen)
        reserved[e] |-> !drain_reserve[e]);
  end

endmodule
