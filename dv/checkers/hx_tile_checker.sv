// ============================================================================
// hx_tile_checker.sv : tile engine assertions and operand toggle counters
// ============================================================================
`include "hx_defs.vh"

module hx_tile_checker #(
    parameter int DIM   = `HX_TILE_DIM,
    parameter int ACC_W = `HX_ACC_W,
    parameter int TAG_W = `HX_UTAG_W
) (
    input logic                      clk,
    input logic                      rst,
    input logic [`HX_NUM_STAGES-1:0] stage_en,
    input logic [           DIM-1:0] s_row_valid,
    input logic [           DIM-1:0] s_col_valid,
    input logic                      s_last,
    input logic                      drain_tail,
    input logic                      m_drain_valid,
    input logic                      m_drain_ready,
    input logic [     `HX_LTA_W-1:0] m_drain_re,
    input logic [     `HX_LTA_W-1:0] m_drain_im,
    input logic [ 2*$clog2(DIM)-1:0] m_drain_cell,
    input logic [         TAG_W-1:0] m_drain_tag,
    input logic                      m_drain_last
);

  // Three edges after the first reset edge, every gated clock has latched its
  // enable and the lane valids are known.
  logic [2:0] reset_history;
  wire reset_seen = reset_history[2];

  initial reset_history = '0;

  always @(posedge clk) begin
    reset_history <= {reset_history[1:0], reset_history[0] | rst};
  end


  localparam int NUM_CELLS = DIM * DIM;
  localparam int CELL_INDEX_W = 2 * $clog2(DIM);
  localparam int OPERANDS_W = 4 * `HX_OPERAND_W;
  localparam int COUNT_W = 32;
  localparam int STAGE_COUNT_W = 4;
  localparam int PENDING_W = $clog2(2 * NUM_CELLS + 1) + 1;

  // --------------------------------------------------------------------------
  // Stage enable order
  // --------------------------------------------------------------------------
  // backlog[s] is the number of samples that left stage s-1 and have not yet
  // entered stage s. It must stay 0 or 1, a stage is enabled only with a
  // sample waiting, and a waiting sample moves in the very next cycle, so
  // every stage is clocked exactly once per pass.
  logic [STAGE_COUNT_W-1:0] enable_count[`HX_NUM_STAGES];

  always_ff @(posedge clk) begin
    for (int s = 0; s < `HX_NUM_STAGES; s++) begin
      if (rst) begin
        enable_count[s] <= '0;
      end else begin
        enable_count[s] <= enable_count[s] + STAGE_COUNT_W'(stage_en[s]);
      end
    end
  end

  for (genvar s = 1; s < `HX_NUM_STAGES; s++) begin : gen_stage_order
    wire [STAGE_COUNT_W-1:0] backlog = enable_count[s-1] - enable_count[s];

    assert_backlog_bound :
    assert property (@(posedge clk) disable iff (rst || !reset_seen) backlog <= 1);

    assert_enable_with_sample :
    assert property (@(posedge clk) disable iff (rst || !reset_seen) stage_en[s] |-> backlog == 1);

    assert_waiting_pass_moves :
    assert property (@(posedge clk) disable iff (rst || !reset_seen) backlog == 1 |-> stage_en[s]);
  end

  // --------------------------------------------------------------------------
  // Sample model
  // --------------------------------------------------------------------------
  // Lane valids and last flags are followed from the ports, independent of
  // the engine registers.
  logic [           DIM-1:0] lane_row_valid;
  logic [           DIM-1:0] lane_col_valid;
  logic [`HX_NUM_STAGES-2:0] last_at;

  always_ff @(posedge clk) begin
    if (rst) begin
      lane_row_valid <= '0;
      lane_col_valid <= '0;
      last_at        <= '0;
    end else begin
      if (stage_en[`HX_STAGE_LANE]) begin
        lane_row_valid <= s_row_valid;
        lane_col_valid <= s_col_valid;
        last_at[0]     <= s_last;
      end
      for (int s = 1; s < `HX_NUM_STAGES - 1; s++) begin
        if (stage_en[s]) begin
          last_at[s] <= last_at[s-1];
        end
      end
    end
  end

  wire transfer = stage_en[`HX_STAGE_ACCUMULATE] & last_at[`HX_STAGE_COMBINE];
  wire handshake = m_drain_valid & m_drain_ready;

  // --------------------------------------------------------------------------
  // Shadow occupancy
  // --------------------------------------------------------------------------
  // Cells transferred and not yet accepted by the consumer. One of them may
  // sit in the output register, so a transfer is legal while at most one cell
  // remains after this cycle's handshake.
  logic [PENDING_W-1:0] pending_cells;
  wire [PENDING_W-1:0] remaining = pending_cells - PENDING_W'(handshake);

  always_ff @(posedge clk) begin
    if (rst) begin
      pending_cells <= '0;
    end else begin
      pending_cells <= remaining + (transfer ? PENDING_W'(NUM_CELLS) : '0);
    end
  end

  assert_transfer_into_free_shadow :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) transfer |-> remaining <= 1);

  assert_drain_tail_exact :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      drain_tail == (pending_cells <= PENDING_W'(`HX_DRAIN_TAIL)));

  assert_no_extra_cells :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) m_drain_valid |-> pending_cells != 0);

  // --------------------------------------------------------------------------
  // Drain handshake
  // --------------------------------------------------------------------------
  // The drain valid is a flop, so it is low from the second cycle of reset.
  // The power-up edges are skipped, as for the other checks.
  logic rst_before;

  always @(posedge clk) begin
    rst_before <= rst;
  end

  assert_quiet_in_reset :
  assert property (@(posedge clk) rst && rst_before && reset_history[1] |-> !m_drain_valid);

  assert_valid_held :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      m_drain_valid && !m_drain_ready |=> m_drain_valid);

  assert_payload_stable :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) m_drain_valid && !m_drain_ready |=> $stable(
      {m_drain_re, m_drain_im, m_drain_cell, m_drain_tag, m_drain_last}
  ));

  wire [`HX_LTA_W-ACC_W:0] re_top = m_drain_re[`HX_LTA_W-1:ACC_W-1];
  wire [`HX_LTA_W-ACC_W:0] im_top = m_drain_im[`HX_LTA_W-1:ACC_W-1];

  assert_sums_sign_extended :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) m_drain_valid |->
      (&re_top || !(|re_top)) && (&im_top || !(|im_top)));

  logic [CELL_INDEX_W-1:0] expected_cell;
  wire                     expected_final = expected_cell == CELL_INDEX_W'(NUM_CELLS - 1);

  always_ff @(posedge clk) begin
    if (rst) begin
      expected_cell <= '0;
    end else if (handshake) begin
      expected_cell <= expected_final ? '0 : expected_cell + 1'b1;
    end
  end

  assert_cell_order :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) handshake |-> m_drain_cell == expected_cell);

  assert_last_on_final_cell :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) handshake |-> m_drain_last == expected_final);

  // --------------------------------------------------------------------------
  // Operand isolation and toggle counters
  // --------------------------------------------------------------------------
  // The operand registers are read through the cell hierarchy of the bound
  // engine. A cell may load only in an operand cycle with both lanes valid.
  // The counters are read by the tests only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_CELLS*COUNT_W-1:0] toggle_counts;
  logic [NUM_CELLS*COUNT_W-1:0] idle_toggle_counts;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar r = 0; r < DIM; r++) begin : gen_check_row
    for (genvar c = 0; c < DIM; c++) begin : gen_check_col
      localparam int CELL = r * DIM + c;

      wire [OPERANDS_W-1:0] operands = {
        gen_row[r].gen_col[c].u_cell.row_re_reg,
        gen_row[r].gen_col[c].u_cell.row_im_reg,
        gen_row[r].gen_col[c].u_cell.col_re_reg,
        gen_row[r].gen_col[c].u_cell.col_im_reg
      };
      wire may_load = stage_en[`HX_STAGE_OPERAND] & lane_row_valid[r] & lane_col_valid[c];

      // Checker state starts from known values so that toggles in reset
      // cycles are counted as well.
      logic [OPERANDS_W-1:0] operands_before;
      logic may_load_before;
      logic primed;
      logic [COUNT_W-1:0] toggles;
      logic [COUNT_W-1:0] idle_toggles;

      initial begin
        operands_before = '0;
        may_load_before = 1'b0;
        primed          = 1'b0;
        toggles         = '0;
        idle_toggles    = '0;
      end

      wire [COUNT_W-1:0] flips = primed ? $countones(operands ^ operands_before) : '0;

      // Before reset_seen the lane valids that gate the operand registers may
      // still hold random values.
      always @(posedge clk) begin
        operands_before <= operands;
        may_load_before <= may_load;
        primed          <= reset_seen;
        toggles         <= toggles + flips;
        if (!may_load_before) begin
          idle_toggles <= idle_toggles + flips;
        end
      end

      assign toggle_counts[CELL*COUNT_W+:COUNT_W]      = toggles;
      assign idle_toggle_counts[CELL*COUNT_W+:COUNT_W] = idle_toggles;

      // The previous value is kept in operands_before rather than taken with
      // $stable, because $past of these hierarchical wires is wrong in
      // simulation with version 5.052 of the simulator.
      assert_operands_isolated :
      assert property (@(posedge clk) primed && !may_load_before |-> operands == operands_before);
    end
  end

endmodule
