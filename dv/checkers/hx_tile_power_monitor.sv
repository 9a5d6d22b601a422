// ============================================================================
// hx_tile_power_monitor.sv : stage enable and quiet operand toggle counters
// ============================================================================
`include "hx_defs.vh"

module hx_tile_power_monitor #(
    parameter int DIM = `HX_TILE_DIM
) (
    input logic                      clk,
    input logic                      rst,
    input logic [`HX_NUM_STAGES-1:0] stage_en
);

  localparam int NUM_CELLS = DIM * DIM;
  localparam int OPERANDS_W = 4 * `HX_OPERAND_W;
  localparam int COUNT_W = 32;

  // --------------------------------------------------------------------------
  // Per-cell toggles in cycles without a product
  // --------------------------------------------------------------------------
  // A change of the operand registers is quiet when the edge that made it was
  // not a load of that cell, which covers idle cycles and flagged lanes.
  logic [COUNT_W-1:0] cell_quiet[NUM_CELLS];

  for (genvar r = 0; r < DIM; r++) begin : gen_monitor_row
    for (genvar c = 0; c < DIM; c++) begin : gen_monitor_col
      wire [OPERANDS_W-1:0] operands = {
        gen_row[r].gen_col[c].u_cell.row_re_reg,
        gen_row[r].gen_col[c].u_cell.row_im_reg,
        gen_row[r].gen_col[c].u_cell.col_re_reg,
        gen_row[r].gen_col[c].u_cell.col_im_reg
      };
      wire load = gen_row[r].gen_col[c].u_cell.load;

      logic [OPERANDS_W-1:0] operands_before;
      logic load_before;

      always @(posedge clk) begin
        operands_before <= operands;
        load_before     <= load;
      end

      assign cell_quiet[r*DIM+c] = (!rst && !load_before) ? COUNT_W'($countones(
          operands ^ operands_before
      )) : '0;
    end
  end

  // --------------------------------------------------------------------------
  // Counters from reset release
  // --------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  logic [COUNT_W-1:0] cycles;
  logic [COUNT_W-1:0] lane_on;
  logic [COUNT_W-1:0] operand_on;
  logic [COUNT_W-1:0] multiply_on;
  logic [COUNT_W-1:0] combine_on;
  logic [COUNT_W-1:0] accumulate_on;
  logic [COUNT_W-1:0] quiet_toggles;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [COUNT_W-1:0] quiet_now;

  always_comb begin
    quiet_now = '0;
    for (int index = 0; index < NUM_CELLS; index++) begin
      quiet_now = quiet_now + cell_quiet[index];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      cycles        <= '0;
      lane_on       <= '0;
      operand_on    <= '0;
      multiply_on   <= '0;
      combine_on    <= '0;
      accumulate_on <= '0;
      quiet_toggles <= '0;
    end else begin
      cycles        <= cycles + 1'b1;
      lane_on       <= lane_on + COUNT_W'(stage_en[`HX_STAGE_LANE]);
      operand_on    <= operand_on + COUNT_W'(stage_en[`HX_STAGE_OPERAND]);
      multiply_on   <= multiply_on + COUNT_W'(stage_en[`HX_STAGE_MULTIPLY]);
      combine_on    <= combine_on + COUNT_W'(stage_en[`HX_STAGE_COMBINE]);
      accumulate_on <= accumulate_on + COUNT_W'(stage_en[`HX_STAGE_ACCUMULATE]);
      quiet_toggles <= quiet_toggles + quiet_now;
    end
  end

endmodule
