// ============================================================================
// hx_tsched_tiles.v : tile tables of both modes, per round
// ============================================================================
`include "hx_defs.vh"

module hx_tsched_tiles #(
    parameter NUM_ANT  = `HX_BUILD_NUM_ANT,
    parameter NUM_ENG  = `HX_BUILD_NUM_ENG,
    parameter ROUND_W  = 4,
    parameter SELECT_W = $clog2(2 * NUM_ANT / `HX_SIG_PER_BLOCK)
) (
    input  wire                          mode,
    input  wire [           ROUND_W-1:0] round,
    output wire [           NUM_ENG-1:0] active,
    output wire [           NUM_ENG-1:0] final_round,
    output wire [NUM_ENG*`HX_TILE_W-1:0] tile,
    output wire [  NUM_ENG*SELECT_W-1:0] row_select,
    output wire [  NUM_ENG*SELECT_W-1:0] col_select
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam NUM_BLOCKS = 2 * NUM_ANT / `HX_SIG_PER_BLOCK;
  localparam HALF_BLOCKS = NUM_ANT / `HX_SIG_PER_BLOCK;
  localparam HALF_TILES = HALF_BLOCKS * (HALF_BLOCKS + 1) / 2;
  localparam TILES_FULL = NUM_BLOCKS * (NUM_BLOCKS + 1) / 2;
  localparam TILES_PARALLEL = 2 * HALF_TILES;
  localparam TABLE_DEPTH = 1 << ROUND_W;

  // Entry: {active, final_round, tile, row_select, col_select}
  localparam ENTRY_W = 2 + `HX_TILE_W + 2 * SELECT_W;
  localparam COL_LSB = 0;
  localparam ROW_LSB = SELECT_W;
  localparam TILE_LSB = 2 * SELECT_W;
  localparam FINAL_LSB = TILE_LSB + `HX_TILE_W;
  localparam ACTIVE_LSB = FINAL_LSB + 1;

  // --------------------------------------------------------------------------
  // Triangle walk
  // --------------------------------------------------------------------------
  // Tile k of a triangle of side n, rows rb <= cb in row-major order
  function integer triangle_row;
    input integer side;
    input integer index;
    integer rb;
    integer rest;
    begin
      triangle_row = 0;
      rest = index;
      for (rb = 0; rb < side; rb = rb + 1) begin
        if (rest >= 0 && rest < side - rb) begin
          triangle_row = rb;
        end
        rest = rest - (side - rb);
      end
    end
  endfunction

  function integer triangle_col;
    input integer side;
    input integer index;
    integer rb;
    integer rest;
    begin
      triangle_col = 0;
      rest = index;
      for (rb = 0; rb < side; rb = rb + 1) begin
        if (rest >= 0 && rest < side - rb) begin
          triangle_col = rb + rest;
        end
        rest = rest - (side - rb);
      end
    end
  endfunction

  // Row and column selects of tile k in each mode. A parallel-hand select
  // names the half (polarization) in its top bit and the antenna block below.
  function integer full_row;
    input integer index;
    full_row = triangle_row(NUM_BLOCKS, index);
  endfunction

  function integer full_col;
    input integer index;
    full_col = triangle_col(NUM_BLOCKS, index);
  endfunction

  function integer parallel_row;
    input integer index;
    parallel_row = (index / HALF_TILES) * HALF_BLOCKS + triangle_row(
        HALF_BLOCKS, index % HALF_TILES
    );
  endfunction

  function integer parallel_col;
    input integer index;
    parallel_col = (index / HALF_TILES) * HALF_BLOCKS + triangle_col(
        HALF_BLOCKS, index % HALF_TILES
    );
  endfunction

  // Last round in which engine e has a tile
  function integer final_round_of;
    input integer tiles;
    input integer engine;
    final_round_of = (engine < tiles) ? (tiles - 1 - engine) / NUM_ENG : 0;
  endfunction

  // --------------------------------------------------------------------------
  // Tables
  // --------------------------------------------------------------------------
  wire [NUM_ENG*ENTRY_W-1:0] full_table    [0:TABLE_DEPTH-1];
  wire [NUM_ENG*ENTRY_W-1:0] parallel_table[0:TABLE_DEPTH-1];

  genvar r, e;
  generate
    for (r = 0; r < TABLE_DEPTH; r = r + 1) begin : gen_round
      for (e = 0; e < NUM_ENG; e = e + 1) begin : gen_engine
        localparam K = r * NUM_ENG + e;
        localparam FULL_ACTIVE = (K < TILES_FULL) ? 1 : 0;
        localparam PARALLEL_ACTIVE = (K < TILES_PARALLEL) ? 1 : 0;
        localparam FULL_FINAL = (FULL_ACTIVE == 1 && r == final_round_of(TILES_FULL, e)) ? 1 : 0;
        localparam PARALLEL_FINAL = (PARALLEL_ACTIVE == 1 && r == final_round_of(
            TILES_PARALLEL, e
        )) ? 1 : 0;
        localparam FULL_TILE = FULL_ACTIVE ? K : 0;
        localparam PARALLEL_TILE = PARALLEL_ACTIVE ? K : 0;
        localparam FULL_ROW = FULL_ACTIVE ? full_row(K) : 0;
        localparam FULL_COL = FULL_ACTIVE ? full_col(K) : 0;
        localparam PARALLEL_ROW = PARALLEL_ACTIVE ? parallel_row(K) : 0;
        localparam PARALLEL_COL = PARALLEL_ACTIVE ? parallel_col(K) : 0;

        assign full_table[r][e*ENTRY_W+:ENTRY_W] = {
          FULL_ACTIVE[0],
          FULL_FINAL[0],
          FULL_TILE[`HX_TILE_W-1:0],
          FULL_ROW[SELECT_W-1:0],
          FULL_COL[SELECT_W-1:0]
        };

        assign parallel_table[r][e*ENTRY_W+:ENTRY_W] = {
          PARALLEL_ACTIVE[0],
          PARALLEL_FINAL[0],
          PARALLEL_TILE[`HX_TILE_W-1:0],
          PARALLEL_ROW[SELECT_W-1:0],
          PARALLEL_COL[SELECT_W-1:0]
        };
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Lookup
  // --------------------------------------------------------------------------
  wire [NUM_ENG*ENTRY_W-1:0] entries = (mode == `HX_MODE_PARALLEL) ? parallel_table[round] :
                                                                      full_table[round];

  generate
    for (e = 0; e < NUM_ENG; e = e + 1) begin : gen_output
      wire [ENTRY_W-1:0] entry = entries[e*ENTRY_W+:ENTRY_W];

      assign active[e]                        = entry[ACTIVE_LSB];
      assign final_round[e]                   = entry[FINAL_LSB];
      assign tile[e*`HX_TILE_W+:`HX_TILE_W]   = entry[TILE_LSB+:`HX_TILE_W];
      assign row_select[e*SELECT_W+:SELECT_W] = entry[ROW_LSB+:SELECT_W];
      assign col_select[e*SELECT_W+:SELECT_W] = entry[COL_LSB+:SELECT_W];
    end
  endgenerate

endmodule
