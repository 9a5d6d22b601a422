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
    input logic                              release_valid,
    input logic [            `HX_SLOT_W-1:0] release_slot,
    input logic                              rd_valid,
    input logic [            `HX_SLOT_W-1:0] rd_slot,
    input logic                              rd_final,
    input logic                              frame_mode,
    input logic                              m_chunk_valid,
    input logic                              m_chunk_ready,
    input logic [               NUM_ENG-1:0] lane_sample,
    input logic                              lane_last,
    input logic                              advance,
    input logic [NUM_ENG*`HX_NUM_STAGES-1:0] stage_en,
    input logic [               NUM_ENG-1:0] shadow_free,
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
  localparam int ACCUMULATE = `HX_STAGE_ACCUMULATE;
  localparam int SLOTS = `HX_NUM_SLOTS;
  localparam int NUM_BLOCKS = 2 * NUM_ANT / `HX_SIG_PER_BLOCK;
  localparam int HALF_BLOCKS = NUM_ANT / `HX_SIG_PER_BLOCK;
  localparam int TILES_FULL = NUM_BLOCKS * (NUM_BLOCKS + 1) / 2;
  localparam int TILES_PARALLEL = HALF_BLOCKS * (HALF_BLOCKS + 1);
  localparam int READS_PER_ROUND = `HX_CH_PER_FRAME * `HX_CHUNKS_PER_CH * NUM_ANT / `HX_READ_ANTS;
  localparam int READS_FULL = (TILES_FULL + NUM_ENG - 1) / NUM_ENG * READS_PER_ROUND;
  localparam int READS_PARALLEL = (TILES_PARALLEL + NUM_ENG - 1) / NUM_ENG * READS_PER_ROUND;
  localparam int COUNT_W = 16;

  // --------------------------------------------------------------------------
  // Stage enable model
  // --------------------------------------------------------------------------
  // waiting[s][e] marks a sample of engine e that left stage s-1 and has not
  // entered stage s. last_waiting follows the sample that carries last.
  logic [NUM_ENG-1:0] waiting          [STAGES];
  logic [ STAGES-1:1] last_waiting_reg;
  logic [ STAGES-1:0] last_waiting;
  logic [NUM_ENG-1:0] enabled          [STAGES];

  always_comb begin
    for (int s = 0; s < STAGES; s++) begin
      for (int e = 0; e < NUM_ENG; e++) begin
        enabled[s][e] = stage_en[e*STAGES+s];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int s = 1; s < STAGES; s++) begin
        waiting[s] <= '0;
      end
      last_waiting_reg <= '0;
    end else begin
      for (int s = 1; s < STAGES; s++) begin
        waiting[s] <= (waiting[s] & ~enabled[s]) | enabled[s-1];
        if (|enabled[s-1]) begin
          last_waiting_reg[s] <= last_waiting[s-1];
        end else if (|enabled[s]) begin
          last_waiting_reg[s] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    waiting[0]   = lane_sample;
    last_waiting = {last_waiting_reg, lane_last};
  end

  wire freeze_expected = (|waiting[ACCUMULATE]) & last_waiting[ACCUMULATE] & ~(&shadow_free);

  assert_freeze_rule :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) advance == !freeze_expected);

  assert_frozen_engines_idle :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) !advance |-> stage_en == '0);

  for (genvar s = 0; s < STAGES; s++) begin : gen_stage
    assert_enable_follows_sample :
    assert property (@(posedge clk) disable iff (rst || !reset_seen) advance |-> enabled[s] == waiting[s]);

    if (s > 0) begin : gen_order
      assert_single_sample_per_stage :
      assert property (@(posedge clk) disable iff (rst || !reset_seen)
          (waiting[s] & enabled[s-1] & ~enabled[s]) == '0);
    end
  end

  assert_busy_is_lane_enable :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) engine_busy == enabled[`HX_STAGE_LANE]);

  // --------------------------------------------------------------------------
  // Chunk command handshake
  // --------------------------------------------------------------------------
  assert_chunk_held :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      m_chunk_valid && !m_chunk_ready |=> m_chunk_valid);

  // --------------------------------------------------------------------------
  // Slot ownership
  // --------------------------------------------------------------------------
  // Every acquired slot is read exactly the reads of its mode, the last of
  // them marked final, and is released in the next cycle, once.
  logic [     SLOTS-1:0] owned;
  logic [     SLOTS-1:0] owned_mode;
  logic [   COUNT_W-1:0] reads           [SLOTS];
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
        owned[acquire_slot]      <= 1'b1;
        owned_mode[acquire_slot] <= frame_mode;
        reads[acquire_slot]      <= '0;
      end
      if (rd_valid) begin
        reads[rd_slot] <= reads[rd_slot] + 1'b1;
      end
      if (release_valid) begin
        owned[release_slot] <= 1'b0;
      end
    end
  end

  wire [COUNT_W-1:0] expected_reads = owned_mode[release_slot] ?
      COUNT_W'(READS_PARALLEL) : COUNT_W'(READS_FULL);

  assert_acquire_free_slot :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) acquire |-> !owned[acquire_slot]);

  assert_read_owned_slot :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) rd_valid |-> owned[rd_slot]);

  assert_release_owned_slot :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) release_valid |-> owned[release_slot]);

  assert_release_after_final_read :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      release_valid |-> final_read_seen && final_read_slot == release_slot);

  assert_final_read_released :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) final_read_seen |-> release_valid);

  assert_release_after_every_read :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      release_valid |-> reads[release_slot] == expected_reads);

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
    input logic                                          advance,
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
  assert property (@(posedge clk) rst |=> !rd_valid);

  assert_return_has_room :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) rd_data_valid |-> return_ready);

  assert_return_data_due :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) pop |-> return_valid);

  assert_outputs_hold_in_freeze :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) !advance |=> $stable(
      {row_re, row_im, col_re, col_im, row_valid, col_valid, lane_sample}
  ));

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
