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
    input logic                              acquire_beam,
    input logic                              beam_frm_valid,
    input logic [            `HX_SLOT_W-1:0] beam_frm_slot,
    input logic [            `HX_SLOT_W-1:0] beam_frm_slot2,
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

  // A beam hand-off names the frame of its acquire, in the same cycle
  assert_beam_with_acquire :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) acquire_beam |-> acquire);

  assert_handoff_is_acquire_beam :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) beam_frm_valid == acquire_beam);

  assert_handoff_slots :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      beam_frm_valid |-> beam_frm_slot == acquire_slot && beam_frm_slot2 == acquire_slot2);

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

// ----------------------------------------------------------------------------
// Walsh demodulation in the operand network
// ----------------------------------------------------------------------------
module hx_opnet_walsh_checker #(
    parameter int NUM_ANT = `HX_BUILD_NUM_ANT,
    parameter int NUM_ENG = `HX_BUILD_NUM_ENG
) (
    input logic                                          clk,
    input logic                                          rst,
    // Chunk commands and reads
    input logic                                          s_chunk_valid,
    input logic                                          s_chunk_ready,
    input logic                                          s_chunk_start,
    input logic                                          rd_valid,
    input logic [                        `HX_SLOT_W-1:0] rd_slot,
    input logic                                          index_rd_valid,
    input logic [                        `HX_SLOT_W-1:0] index_rd_slot,
    // Phase stage and the vector stage beside it
    input logic                                          vector_load,
    input logic                                          vector_valid,
    input logic                                          vector_width,
    input logic [                           NUM_ENG-1:0] vector_active,
    input logic [              NUM_ENG*`HX_TILE_DIM-1:0] vector_row_present,
    input logic [              NUM_ENG*`HX_TILE_DIM-1:0] vector_col_present,
    input logic                                          walsh_enable,
    input logic [                  `HX_WALSH_STEP_W-1:0] walsh_step,
    input logic [                 `HX_WALSH_BLANK_W-1:0] walsh_blank,
    input logic [                 `HX_WALSH_PHASE_W-1:0] walsh_phase,
    // Lane outputs
    input logic [NUM_ENG*`HX_TILE_DIM*`HX_OPERAND_W-1:0] row_re,
    input logic [NUM_ENG*`HX_TILE_DIM*`HX_OPERAND_W-1:0] row_im,
    input logic [NUM_ENG*`HX_TILE_DIM*`HX_OPERAND_W-1:0] col_re,
    input logic [NUM_ENG*`HX_TILE_DIM*`HX_OPERAND_W-1:0] col_im,
    input logic [              NUM_ENG*`HX_TILE_DIM-1:0] row_valid,
    input logic [              NUM_ENG*`HX_TILE_DIM-1:0] col_valid,
    input logic [                       `HX_SHIFT_W-1:0] shift
);

  logic [1:0] reset_history;
  wire reset_seen = reset_history[1];

  initial reset_history = '0;

  always @(posedge clk) begin
    reset_history <= {reset_history[0], reset_history[0] | rst};
  end

  localparam int DIM = `HX_TILE_DIM;
  localparam int W = `HX_OPERAND_W;
  localparam int LANES = NUM_ENG * DIM;
  localparam int PHASE_W = `HX_WALSH_PHASE_W;
  localparam logic [W-1:0] PLUS_EIGHT = W'(8);

  // --------------------------------------------------------------------------
  // Index reads
  // --------------------------------------------------------------------------
  // A chunk's reads leave from the second cycle after its command is taken
  // until the second cycle after the next one is taken, so the start flag of
  // the chunk on rd_valid is the taken flag delayed by two cycles. At the
  // window switch the index read of the chunk before is checked.
  wire  take = s_chunk_valid && s_chunk_ready;
  logic taken_start;
  logic read_start;
  logic read_start_prior;
  logic take_delayed;
  logic window_switch;
  logic index_seen;

  always_ff @(posedge clk) begin
    if (rst) begin
      taken_start   <= 1'b0;
      read_start    <= 1'b0;
      read_start_prior <= 1'b0;
      take_delayed  <= 1'b0;
      window_switch <= 1'b0;
      index_seen    <= 1'b0;
    end else begin
      if (take) begin
        taken_start <= s_chunk_start;
      end
      read_start    <= taken_start;
      read_start_prior <= read_start;
      take_delayed  <= take;
      window_switch <= take_delayed;
      if (window_switch) begin
        index_seen <= index_rd_valid;
      end else if (index_rd_valid) begin
        index_seen <= 1'b1;
      end
    end
  end

  assert_index_read_with_first_chunk :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      index_rd_valid |-> rd_valid && read_start && index_rd_slot == rd_slot);

  assert_index_read_once :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      index_rd_valid && !window_switch |-> !index_seen);

  assert_index_read_per_frame :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      window_switch && read_start_prior |-> index_seen);

  // --------------------------------------------------------------------------
  // Held lanes
  // --------------------------------------------------------------------------
  // A lane is held in a pass when its engine has no sample or its antenna is
  // flagged, taken from the vector stage registers. Its operand registers
  // keep their value, blanked or not.
  logic [LANES-1:0] row_held;
  logic [LANES-1:0] col_held;

  always_ff @(posedge clk) begin
    for (int e = 0; e < NUM_ENG; e++) begin
      for (int l = 0; l < DIM; l++) begin
        row_held[e*DIM+l] <= !(vector_valid && vector_active[e] && vector_row_present[e*DIM+l]);
        col_held[e*DIM+l] <= !(vector_valid && vector_active[e] && vector_col_present[e*DIM+l]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Blank, enable and step of the sample on the lane outputs
  // --------------------------------------------------------------------------
  // Formed again from the phase stage, then carried with the vector and
  // lane registers
  wire [PHASE_W-1:0] step_offset = walsh_phase & ~({PHASE_W{1'b1}} << walsh_step);
  wire phase_blanked = walsh_enable && (step_offset < PHASE_W'(walsh_blank));

  logic vector_blanked;
  logic vector_enable;
  logic [`HX_WALSH_STEP_W-1:0] vector_step;
  logic lane_blanked;
  logic lane_enable;
  logic lane_width;
  logic [`HX_WALSH_STEP_W-1:0] lane_step;

  always_ff @(posedge clk) begin
    if (vector_load) begin
      vector_blanked <= phase_blanked;
      vector_enable  <= walsh_enable;
      vector_step    <= walsh_step;
    end
    if (vector_valid) begin
      lane_blanked <= vector_blanked;
      lane_enable  <= vector_enable;
      lane_step    <= vector_step;
      lane_width   <= vector_width;
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : gen_lane
    assert_held_row_invalid :
    assert property (@(posedge clk) disable iff (rst || !reset_seen)
        row_held[lane] |-> !row_valid[lane]);

    assert_held_col_invalid :
    assert property (@(posedge clk) disable iff (rst || !reset_seen)
        col_held[lane] |-> !col_valid[lane]);

    assert_held_row_operands_stable :
    assert property (@(posedge clk) disable iff (rst || !reset_seen) row_held[lane] |-> $stable(
        {row_re[lane*W+:W], row_im[lane*W+:W]}
    ));

    assert_held_col_operands_stable :
    assert property (@(posedge clk) disable iff (rst || !reset_seen) col_held[lane] |-> $stable(
        {col_re[lane*W+:W], col_im[lane*W+:W]}
    ));

    assert_blanked_row_zero :
    assert property (@(posedge clk) disable iff (rst || !reset_seen)
        row_valid[lane] && lane_blanked |-> {row_re[lane*W+:W], row_im[lane*W+:W]} == '0);

    assert_blanked_col_zero :
    assert property (@(posedge clk) disable iff (rst || !reset_seen)
        col_valid[lane] && lane_blanked |-> {col_re[lane*W+:W], col_im[lane*W+:W]} == '0);
  end

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  // Unnegated 4-bit parts and 8-bit high parts lie in -8 to 7, so +8 on a lane
  // can only be a negated -8. A negated -128 is +8 in the high-by-high pass
  // and 0 in the low-by-low pass of the same lane.
  wire lane_any = |row_valid || |col_valid;

  logic [4*LANES-1:0] high_plus_eight;
  logic [4*LANES-1:0] minus_128_part;
  logic [4*LANES-1:0] plus_eight_4bit;

  for (genvar lane = 0; lane < LANES; lane++) begin : gen_part
    wire [4*W-1:0] parts = {
      row_re[lane*W+:W], row_im[lane*W+:W], col_re[lane*W+:W], col_im[lane*W+:W]
    };
    wire [3:0] valids = {row_valid[lane], row_valid[lane], col_valid[lane], col_valid[lane]};

    for (genvar part = 0; part < 4; part++) begin : gen_component
      localparam int INDEX = 4 * lane + part;

      always_ff @(posedge clk) begin
        if (valids[part] && lane_width && shift == `HX_SHIFT_8) begin
          high_plus_eight[INDEX] <= parts[part*W+:W] == PLUS_EIGHT;
        end
      end

      assign minus_128_part[INDEX] = valids[part] && lane_width && shift == `HX_SHIFT_0 &&
          high_plus_eight[INDEX] && parts[part*W+:W] == '0;
      assign plus_eight_4bit[INDEX] = valids[part] && !lane_width && parts[part*W+:W] == PLUS_EIGHT;
    end
  end

  c_step_0 :
  cover property (@(posedge clk) disable iff (rst || !reset_seen)
      lane_any && lane_enable && lane_step == 0);
  c_step_1 :
  cover property (@(posedge clk) disable iff (rst || !reset_seen)
      lane_any && lane_enable && lane_step == 1);
  c_step_3 :
  cover property (@(posedge clk) disable iff (rst || !reset_seen)
      lane_any && lane_enable && lane_step == 3);
  c_step_8 :
  cover property (@(posedge clk) disable iff (rst || !reset_seen)
      lane_any && lane_enable && lane_step == 8);
  c_blanked :
  cover property (@(posedge clk) disable iff (rst || !reset_seen) lane_any && lane_blanked);
  c_unblanked :
  cover property (@(posedge clk) disable iff (rst || !reset_seen)
      lane_any && lane_enable && !lane_blanked);
  c_negated_minus_8 :
  cover property (@(posedge clk) disable iff (rst || !reset_seen) |plus_eight_4bit);
  c_negated_minus_128 :
  cover property (@(posedge clk) disable iff (rst || !reset_seen) |minus_128_part);

endmodule
