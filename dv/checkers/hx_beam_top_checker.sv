// ============================================================================
// hx_beam_top_checker.sv : beam hand-off, slot and m_axis_beam rules
// ============================================================================
`ifndef HX_BEAM_TOP_CHECKER_SV
`define HX_BEAM_TOP_CHECKER_SV

`include "hx_defs.vh"

module hx_beam_top_checker #(
    parameter NUM_ANT = 64
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      rst,
    input logic                                      tok_valid,
    input logic                                      tok_ready,
    input logic                                      tok_stop,
    input logic [                       `HX_T_W-1:0] tok_t,
    input logic [                   `HX_GROUP_W-1:0] tok_group,
    input logic [                    `HX_SLOT_W-1:0] tok_slot,
    input logic [                    `HX_SLOT_W-1:0] tok_slot2,
    input logic [                       NUM_ANT-1:0] tok_mask,
    input logic [                     `HX_CFG_W-1:0] tok_cfg,
    input logic [                   `HX_WALSH_W-1:0] tok_walsh,
    input logic [                    `HX_BEAM_W-1:0] tok_beam,
    input logic                                      acquire,
    input logic [                    `HX_SLOT_W-1:0] acquire_slot,
    input logic                                      acquire_pair,
    input logic [                    `HX_SLOT_W-1:0] acquire_slot2,
    input logic                                      acquire_beam,
    input logic                                      beam_frm_valid,
    input logic [                    `HX_SLOT_W-1:0] beam_frm_slot,
    input logic [                    `HX_SLOT_W-1:0] beam_frm_slot2,
    input logic [                       `HX_T_W-1:0] beam_frm_t,
    input logic [                   `HX_GROUP_W-1:0] beam_frm_group,
    input logic [                       NUM_ANT-1:0] beam_frm_mask,
    input logic                                      beam_frm_width,
    input logic [                   `HX_WALSH_W-1:0] beam_frm_walsh,
    input logic [                    `HX_BEAM_W-1:0] beam_frm_beam,
    input logic                                      beam_done_valid,
    input logic [                    `HX_SLOT_W-1:0] beam_done_slot,
    input logic                                      beam_done_pair,
    input logic [                    `HX_SLOT_W-1:0] beam_done_slot2,
    input logic [`HX_NUM_SLOTS*`HX_SLOT_STATE_W-1:0] slot_state,
    input logic [                 `HX_NUM_SLOTS-1:0] slot_owed,
    input logic [                    `HX_AXIS_W-1:0] m_axis_beam_tdata,
    input logic [               `HX_AXIS_KEEP_W-1:0] m_axis_beam_tkeep,
    input logic                                      m_axis_beam_tlast,
    input logic                                      m_axis_beam_tvalid,
    input logic                                      m_axis_beam_tready
);

  localparam SLOTS = `HX_NUM_SLOTS;
  localparam DEPTH = 8;
  localparam POINTER_W = 3;
  localparam ENABLES = `HX_NUM_BEAMS;

  // Checking starts once reset has been high at two edges in a row, because
  // the registered reset copies are random at the first edges
  logic started = 1'b0;
  logic reset_last = 1'b0;

  always @(posedge clk) begin
    reset_last <= rst;
    if (rst && reset_last) begin
      started <= 1'b1;
    end
  end

  wire inactive = rst || !started;
  wire port_inactive = !rst_n || inactive;

  function automatic logic [ENABLES-1:0] enables_of(logic [`HX_BEAM_W-1:0] beam);
    return beam[`HX_BEAM_ENABLE_LSB+:ENABLES];
  endfunction

  // ==========================================================================
  // Tokens that enable a beam, in the order they leave hx_ingest
  // ==========================================================================
  typedef struct packed {
    logic [`HX_T_W-1:0]     t;
    logic [`HX_GROUP_W-1:0] group;
    logic [`HX_SLOT_W-1:0]  slot;
    logic [`HX_SLOT_W-1:0]  slot2;
    logic [NUM_ANT-1:0]     mask;
    logic                   width;
    logic [`HX_WALSH_W-1:0] walsh;
    logic [`HX_BEAM_W-1:0]  beam;
  } frame_t;

  frame_t queue[DEPTH];
  logic [POINTER_W-1:0] queue_read;
  logic [POINTER_W-1:0] queue_write;
  logic [POINTER_W:0] queue_count;

  frame_t incoming;
  frame_t handed;
  frame_t head;
  logic head_valid;

  wire push = tok_valid && tok_ready && !tok_stop && |enables_of(tok_beam);
  wire pop = beam_frm_valid;

  always_comb begin
    incoming.t     = tok_t;
    incoming.group = tok_group;
    incoming.slot  = tok_slot;
    incoming.slot2 = tok_slot2;
    incoming.mask  = tok_mask;
    incoming.width = tok_cfg[`HX_CFG_WIDTH_LSB];
    incoming.walsh = tok_walsh;
    incoming.beam  = tok_beam;

    handed.t       = beam_frm_t;
    handed.group   = beam_frm_group;
    handed.slot    = beam_frm_slot;
    handed.slot2   = beam_frm_slot2;
    handed.mask    = beam_frm_mask;
    handed.width   = beam_frm_width;
    handed.walsh   = beam_frm_walsh;
    handed.beam    = beam_frm_beam;

    // A token that leaves hx_ingest in the cycle of its hand-off is taken
    // as the head, although the path through hx_dump takes longer
    head_valid     = queue_count != 0 || push;
    head           = queue_count != 0 ? queue[queue_read] : incoming;
  end

  always @(posedge clk) begin
    if (rst) begin
      queue_read  <= '0;
      queue_write <= '0;
      queue_count <= '0;
    end else begin
      if (push) begin
        queue[queue_write] <= incoming;
        queue_write        <= queue_write + 1'b1;
      end
      if (pop && head_valid) begin
        queue_read <= queue_read + 1'b1;
      end
      queue_count <= queue_count + (push ? 1'b1 : 1'b0) - (pop && head_valid ? 1'b1 : 1'b0);
    end
  end

  a_token_queue_room :
  assert property (@(posedge clk) disable iff (inactive) push |-> queue_count < DEPTH)
  else $error("more than %0d beam frames between hx_ingest and hx_beam", DEPTH);

  a_handoff_has_token :
  assert property (@(posedge clk) disable iff (inactive) pop |-> head_valid)
  else
    $error(
        "beam hand-off of t %0d group %0d without a token that enables a beam",
        beam_frm_t,
        beam_frm_group
    );

  a_handoff_token_order :
  assert property (@(posedge clk) disable iff (inactive)
      pop && head_valid |-> handed.t == head.t && handed.group == head.group)
  else
    $error(
        "beam hand-off of t %0d group %0d, next token is t %0d group %0d",
        beam_frm_t,
        beam_frm_group,
        head.t,
        head.group
    );

  a_handoff_token_fields :
  assert property (@(posedge clk) disable iff (inactive) pop && head_valid |-> handed == head)
  else
    $error(
        "beam hand-off of t %0d group %0d differs from its token in another field",
        beam_frm_t,
        beam_frm_group
    );

  a_handoff_enables_beam :
  assert property (@(posedge clk) disable iff (inactive) pop |-> |enables_of(beam_frm_beam))
  else $error("beam hand-off of a frame with every beam off");

  // ==========================================================================
  // Hand-off and acquire
  // ==========================================================================
  a_handoff_with_acquire :
  assert property (@(posedge clk) disable iff (inactive) beam_frm_valid |-> acquire && acquire_beam)
  else $error("beam hand-off without acquire and acquire_beam");

  a_acquire_beam_handed_off :
  assert property (@(posedge clk) disable iff (inactive) acquire && acquire_beam |-> beam_frm_valid)
  else $error("acquire_beam without a beam hand-off");

  a_handoff_acquire_slots :
  assert property (@(posedge clk) disable iff (inactive)
      beam_frm_valid |-> acquire_slot == beam_frm_slot && acquire_pair == beam_frm_width &&
      (acquire_pair ? acquire_slot2 == beam_frm_slot2 : beam_frm_slot2 == beam_frm_slot))
  else
    $error(
        "beam hand-off names slots %0d, %0d, acquire names %0d, %0d (pair %0b)",
        beam_frm_slot,
        beam_frm_slot2,
        acquire_slot,
        acquire_slot2,
        acquire_pair
    );

  // ==========================================================================
  // Slots held by hx_beam
  // ==========================================================================
  // owed: handed off and not yet released by beam_done. first, pair and
  // second describe the frame whose first slot is the index.
  logic [     SLOTS-1:0] owed;
  logic [     SLOTS-1:0] first;
  logic [     SLOTS-1:0] pair;
  logic [`HX_SLOT_W-1:0] second       [SLOTS];

  // Frames in hand-off order, for the order of the releases
  logic [`HX_SLOT_W-1:0] order        [DEPTH];
  logic [ POINTER_W-1:0] order_read;
  logic [ POINTER_W-1:0] order_write;
  logic [   POINTER_W:0] order_count;

  logic [     SLOTS-1:0] handoff_mask;
  logic [     SLOTS-1:0] done_mask;
  logic [     SLOTS-1:0] free_mask;

  always_comb begin
    handoff_mask = '0;
    done_mask    = '0;
    free_mask    = '0;
    if (beam_frm_valid) begin
      handoff_mask[beam_frm_slot]  = 1'b1;
      handoff_mask[beam_frm_slot2] = 1'b1;
    end
    if (beam_done_valid) begin
      done_mask[beam_done_slot] = 1'b1;
      if (beam_done_pair) done_mask[beam_done_slot2] = 1'b1;
    end
    for (int s = 0; s < SLOTS; s++) begin
      free_mask[s] = slot_state[s*`HX_SLOT_STATE_W+:`HX_SLOT_STATE_W] == `HX_SLOT_FREE;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      owed        <= '0;
      first       <= '0;
      pair        <= '0;
      order_read  <= '0;
      order_write <= '0;
      order_count <= '0;
    end else begin
      owed  <= (owed & ~done_mask) | handoff_mask;
      first <= first & ~done_mask;
      if (beam_frm_valid) begin
        first[beam_frm_slot]  <= 1'b1;
        pair[beam_frm_slot]   <= beam_frm_width;
        second[beam_frm_slot] <= beam_frm_slot2;
        order[order_write]    <= beam_frm_slot;
        order_write           <= order_write + 1'b1;
      end
      if (beam_done_valid && order_count != 0) begin
        order_read <= order_read + 1'b1;
      end
      order_count <= order_count + (beam_frm_valid ? 1'b1 : 1'b0) -
          (beam_done_valid && order_count != 0 ? 1'b1 : 1'b0);
    end
  end

  a_handoff_slot_not_owed :
  assert property (@(posedge clk) disable iff (inactive) beam_frm_valid |-> (handoff_mask & owed) == 0)
  else $error("slot %0d handed to hx_beam again before its beam_done", beam_frm_slot);

  a_done_names_frame :
  assert property (@(posedge clk) disable iff (inactive) beam_done_valid |-> first[beam_done_slot])
  else
    $error(
        "beam_done names slot %0d, which is not the first slot of a frame held by hx_beam",
        beam_done_slot
    );

  a_done_pair :
  assert property (@(posedge clk) disable iff (inactive)
      beam_done_valid && first[beam_done_slot] |-> beam_done_pair == pair[beam_done_slot] &&
      (!beam_done_pair || beam_done_slot2 == second[beam_done_slot]))
  else
    $error(
        "beam_done of slot %0d names pair %0b and slot %0d, the hand-off named %0b and %0d",
        beam_done_slot,
        beam_done_pair,
        beam_done_slot2,
        pair[beam_done_slot],
        second[beam_done_slot]
    );

  a_done_in_order :
  assert property (@(posedge clk) disable iff (inactive)
      beam_done_valid |-> order_count != 0 && beam_done_slot == order[order_read])
  else $error("beam_done of slot %0d out of hand-off order", beam_done_slot);

  a_owed_never_free :
  assert property (@(posedge clk) disable iff (inactive) (owed & free_mask) == 0 && (slot_owed & free_mask) == 0)
  else $error("owed slot FREE: owed %b, slot_owed %b, free %b", owed, slot_owed, free_mask);

  a_owed_matches :
  assert property (@(posedge clk) disable iff (inactive) slot_owed == owed)
  else $error("slot_owed %b, hand-offs without beam_done %b", slot_owed, owed);

  // ==========================================================================
  // m_axis_beam
  // ==========================================================================
  localparam BEATS_W = `HX_BH_BEATS_W;

  logic [BEATS_W-1:0] beat;
  logic [BEATS_W-1:0] beats;
  wire take = m_axis_beam_tvalid && m_axis_beam_tready;
  wire header = beat == 0;
  wire [BEATS_W-1:0] header_beats = m_axis_beam_tdata[`HX_BH_BEATS_LSB+:BEATS_W];
  wire [BEATS_W-1:0] packet_beats = header ? header_beats : beats;
  wire [BEATS_W-1:0] enabled_beams = BEATS_W'($countones(
      m_axis_beam_tdata[`HX_BH_ENABLE_LSB+:`HX_BH_ENABLE_W]
  ));

  always @(posedge clk) begin
    if (rst) begin
      beat  <= '0;
      beats <= '0;
    end else if (take) begin
      if (header) beats <= header_beats;
      beat <= m_axis_beam_tlast ? '0 : beat + 1'b1;
    end
  end

  a_beam_valid_held :
  assert property (@(posedge clk) disable iff (port_inactive)
      m_axis_beam_tvalid && !m_axis_beam_tready |=> m_axis_beam_tvalid)
  else $error("m_axis_beam_tvalid dropped before tready");

  a_beam_data_stable :
  assert property (@(posedge clk) disable iff (port_inactive)
      m_axis_beam_tvalid && !m_axis_beam_tready |=>
      $stable(
      {m_axis_beam_tdata, m_axis_beam_tkeep, m_axis_beam_tlast}
  ))
  else $error("m_axis_beam beat changed while valid and not ready");

  a_beam_keep_all :
  assert property (@(posedge clk) disable iff (port_inactive) m_axis_beam_tvalid |-> &m_axis_beam_tkeep)
  else $error("m_axis_beam_tkeep 0x%h is not all ones", m_axis_beam_tkeep);

  a_beam_header :
  assert property (@(posedge clk) disable iff (port_inactive)
      m_axis_beam_tvalid && header |->
      m_axis_beam_tdata[`HX_BH_MAGIC_LSB+:32] == `HX_BEAM_MAGIC &&
      header_beats == 2 + `HX_BEAM_BEATS_PER_BEAM * enabled_beams && enabled_beams != 0)
  else
    $error(
        "m_axis_beam header with magic 0x%h, %0d beats and %0d beams",
        m_axis_beam_tdata[`HX_BH_MAGIC_LSB+:32],
        header_beats,
        enabled_beams
    );

  a_beam_last :
  assert property (@(posedge clk) disable iff (port_inactive)
      m_axis_beam_tvalid |-> m_axis_beam_tlast == (beat + 1'b1 == packet_beats))
  else
    $error(
        "m_axis_beam_tlast %0b at beat %0d of a %0d-beat packet",
        m_axis_beam_tlast,
        beat,
        packet_beats
    );

endmodule

`endif
