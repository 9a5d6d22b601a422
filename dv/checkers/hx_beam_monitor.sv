// ============================================================================
// hx_beam_monitor.sv : beam pass, slot hold and grant counters
// ============================================================================
`ifndef HX_BEAM_MONITOR_SV
`define HX_BEAM_MONITOR_SV

`include "hx_defs.vh"

module hx_beam_monitor #(
    parameter NUM_ANT = 64
) (
    input logic                   clk,
    input logic                   rst,
    input logic                   beam_frm_valid,
    input logic [ `HX_SLOT_W-1:0] beam_frm_slot,
    input logic                   beam_frm_width,
    input logic                   beam_done_valid,
    input logic [ `HX_SLOT_W-1:0] beam_done_slot,
    input logic                   release_valid,
    input logic [ `HX_SLOT_W-1:0] release_slot,
    input logic [            1:0] beam_rd_req,
    input logic [            1:0] beam_rd_grant,
    input logic [ `HX_SLOT_W-1:0] beam_rd_slot,
    input logic [  `HX_ANT_W-1:0] beam_rd_ant0,
    input logic [  `HX_ANT_W-1:0] beam_rd_ant1,
    input logic                   rd_valid,
    input logic [ `HX_SLOT_W-1:0] rd_slot,
    input logic [  `HX_ANT_W-3:0] rd_quad,
    input logic [`HX_CHUNK_W-1:0] rd_chunk
);

  localparam COUNT_W = 32;
  localparam SLOTS = `HX_NUM_SLOTS;
  localparam DEPTH = 8;
  localparam POINTER_W = 3;
  localparam LARGE = NUM_ANT == `HX_LARGE_NUM_ANT;

  // Longest pass of each build and width
  localparam [COUNT_W-1:0] BUDGET_4 = LARGE ? 4864 : 2688;
  localparam [COUNT_W-1:0] BUDGET_8 = LARGE ? 10496 : 6272;

  // ==========================================================================
  // Counters
  // ==========================================================================
  /* verilator lint_off UNUSEDSIGNAL */
  logic [COUNT_W-1:0] handoffs;
  logic [COUNT_W-1:0] passes;
  logic [COUNT_W-1:0] pass_max_4;
  logic [COUNT_W-1:0] pass_max_8;
  logic [COUNT_W-1:0] pass_last;
  logic [COUNT_W-1:0] pass_over_budget;
  logic [COUNT_W-1:0] held_frames;
  logic [COUNT_W-1:0] held_cycles;
  logic [COUNT_W-1:0] grant_refused;
  logic [COUNT_W-1:0] conflict_grants;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [COUNT_W-1:0] cycle;

  // ==========================================================================
  // Passes
  // ==========================================================================
  // A pass starts at the later of its hand-off and the previous beam_done,
  // because hx_beam takes its frames one at a time in hand-off order
  logic [COUNT_W-1:0] handoff_cycle[DEPTH];
  logic handoff_width[DEPTH];
  logic [POINTER_W-1:0] queue_read;
  logic [POINTER_W-1:0] queue_write;
  logic [POINTER_W:0] queue_count;
  logic done_seen;
  logic [COUNT_W-1:0] done_cycle;

  wire pass_end = beam_done_valid && queue_count != 0;
  wire [COUNT_W-1:0] since_handoff = cycle - handoff_cycle[queue_read];
  wire [COUNT_W-1:0] since_done = cycle - done_cycle;
  wire  [  COUNT_W-1:0] pass_length =
      done_seen && since_done < since_handoff ? since_done : since_handoff;
  wire pass_width = handoff_width[queue_read];
  wire [COUNT_W-1:0] pass_budget = pass_width ? BUDGET_8 : BUDGET_4;

  always @(posedge clk) begin
    if (rst) begin
      cycle            <= '0;
      handoffs         <= '0;
      passes           <= '0;
      pass_max_4       <= '0;
      pass_max_8       <= '0;
      pass_last        <= '0;
      pass_over_budget <= '0;
      queue_read       <= '0;
      queue_write      <= '0;
      queue_count      <= '0;
      done_seen        <= 1'b0;
      done_cycle       <= '0;
    end else begin
      cycle <= cycle + 1'b1;

      if (beam_frm_valid) begin
        handoffs                   <= handoffs + 1'b1;
        handoff_cycle[queue_write] <= cycle;
        handoff_width[queue_write] <= beam_frm_width;
        queue_write                <= queue_write + 1'b1;
      end

      if (beam_done_valid) begin
        passes     <= passes + 1'b1;
        done_seen  <= 1'b1;
        done_cycle <= cycle;
      end

      if (pass_end) begin
        queue_read <= queue_read + 1'b1;
        pass_last  <= pass_length;
        if (!pass_width && pass_length > pass_max_4) pass_max_4 <= pass_length;
        if (pass_width && pass_length > pass_max_8) pass_max_8 <= pass_length;
        if (pass_length > pass_budget) pass_over_budget <= pass_over_budget + 1'b1;
      end

      queue_count <= queue_count + (beam_frm_valid ? 1'b1 : 1'b0) - (pass_end ? 1'b1 : 1'b0);
    end
  end

  // ==========================================================================
  // Slots held past compute's release
  // ==========================================================================
  logic [  SLOTS-1:0] owed;
  logic [  SLOTS-1:0] released;
  logic [COUNT_W-1:0] release_cycle[SLOTS];

  always @(posedge clk) begin
    if (rst) begin
      owed        <= '0;
      released    <= '0;
      held_frames <= '0;
      held_cycles <= '0;
    end else begin
      if (release_valid && owed[release_slot]) begin
        released[release_slot]      <= 1'b1;
        release_cycle[release_slot] <= cycle;
      end

      if (beam_done_valid) begin
        owed[beam_done_slot]     <= 1'b0;
        released[beam_done_slot] <= 1'b0;
        if (released[beam_done_slot]) begin
          held_frames <= held_frames + 1'b1;
          held_cycles <= held_cycles + (cycle - release_cycle[beam_done_slot]);
        end
      end

      if (beam_frm_valid) begin
        owed[beam_frm_slot]     <= 1'b1;
        released[beam_frm_slot] <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Read port grants
  // ==========================================================================
  // A request meets a compute read when both name the same slot, chunk
  // parity and, in the large build, antenna half
  function automatic logic meets_compute(input logic parity, input logic [`HX_ANT_W-1:0] antenna);
    return rd_valid && rd_slot == beam_rd_slot && rd_chunk[0] == parity &&
        (!LARGE || rd_quad[`HX_ANT_W-3] == antenna[`HX_ANT_W-1]);
  endfunction

  wire [1:0] blocked = {meets_compute(1'b1, beam_rd_ant1), meets_compute(1'b0, beam_rd_ant0)};
  wire refused = beam_rd_req != 2'b00 && beam_rd_grant == 2'b00;
  wire       conflict = beam_rd_req == 2'b11 &&
      ((beam_rd_grant == 2'b01 && blocked[1]) || (beam_rd_grant == 2'b10 && blocked[0]));

  always @(posedge clk) begin
    if (rst) begin
      grant_refused   <= '0;
      conflict_grants <= '0;
    end else begin
      if (refused) grant_refused <= grant_refused + 1'b1;
      if (conflict) conflict_grants <= conflict_grants + 1'b1;
    end
  end

endmodule

`endif
