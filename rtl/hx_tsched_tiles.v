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
    // Entry of one round
    input  wire                                      mode,
    input  wire [                       ROUND_W-1:0] round,
    output wire [            NUM_ENG*`HX_TILE_W-1:0] tile,
    output wire [              NUM_ENG*SELECT_W-1:0] row_select,
    output wire [              NUM_ENG*SELECT_W-1:0] col_select,
    // Membership of every entry, entry r * NUM_ENG + e
    input  wire                                      member_mode,
    input  wire [               `HX_SUB_MASKS_W-1:0] blocks,
    output wire [          (1<<ROUND_W)*NUM_ENG-1:0] member,
    output wire [(1<<ROUND_W)*NUM_ENG*`HX_SUB_W-1:0] member_sub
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

  // Entry: {row_select, col_select, tile}
  localparam ENTRY_W = `HX_TILE_W + 2 * SELECT_W;
  localparam TILE_LSB = 0;
  localparam COL_LSB = `HX_TILE_W;
  localparam ROW_LSB = `HX_TILE_W + SELECT_W;
  localparam MASK_W = `HX_SUB_MASKS_W / `HX_NUM_SUB;

  // --------------------------------------------------------------------------
  // Triangle walk
  // --------------------------------------------------------------------------
  `include "hx_tile_order.vh"

  // Row and column selects of tile k in each mode. A parallel-hand select
  // names the half (polarization) in its top bit and the antenna block below.
  function integer full_row;
    input integer index;
    full_row = triangle_row(NUM_BLOCKS, index);
  endfunction

  function integer full_col;
    input integer index;
    full_col = triangle_column(NUM_BLOCKS, index);
  endfunction

  function integer parallel_row;
    input integer index;
    parallel_row = (index / HALF_TILES) * HALF_BLOCKS + triangle_row(
        HALF_BLOCKS, index % HALF_TILES
    );
  endfunction

  function integer parallel_col;
    input integer index;
    parallel_col = (index / HALF_TILES) * HALF_BLOCKS + triangle_column(
        HALF_BLOCKS, index % HALF_TILES
    );
  endfunction

  // --------------------------------------------------------------------------
  // Tables
  // --------------------------------------------------------------------------
  wire [NUM_ENG*ENTRY_W-1:0] full_table    [0:TABLE_DEPTH-1];
  wire [NUM_ENG*ENTRY_W-1:0] parallel_table[0:TABLE_DEPTH-1];

  genvar r, e, u;
  generate
    for (r = 0; r < TABLE_DEPTH; r = r + 1) begin : gen_round
      for (e = 0; e < NUM_ENG; e = e + 1) begin : gen_engine
        localparam K = r * NUM_ENG + e;
        localparam FULL_ACTIVE = (K < TILES_FULL) ? 1 : 0;
        localparam PARALLEL_ACTIVE = (K < TILES_PARALLEL) ? 1 : 0;
        localparam FULL_TILE = FULL_ACTIVE ? K : 0;
        localparam PARALLEL_TILE = PARALLEL_ACTIVE ? K : 0;
        localparam FULL_ROW = FULL_ACTIVE ? full_row(K) : 0;
        localparam FULL_COL = FULL_ACTIVE ? full_col(K) : 0;
        localparam PARALLEL_ROW = PARALLEL_ACTIVE ? parallel_row(K) : 0;
        localparam PARALLEL_COL = PARALLEL_ACTIVE ? parallel_col(K) : 0;

        // 8-antenna blocks of a parallel-hand tile, two per 16-antenna block
        localparam PAIR_ROW = 2 * (PARALLEL_ROW % HALF_BLOCKS);
        localparam PAIR_COL = 2 * (PARALLEL_COL % HALF_BLOCKS);

        assign full_table[r][e*ENTRY_W+:ENTRY_W] = {
          FULL_ROW[SELECT_W-1:0], FULL_COL[SELECT_W-1:0], FULL_TILE[`HX_TILE_W-1:0]
        };

        assign parallel_table[r][e*ENTRY_W+:ENTRY_W] = {
          PARALLEL_ROW[SELECT_W-1:0], PARALLEL_COL[SELECT_W-1:0], PARALLEL_TILE[`HX_TILE_W-1:0]
        };

        // Subarray hits, at most one because the masks are disjoint
        wire [`HX_NUM_SUB-1:0] full_hit;
        wire [`HX_NUM_SUB-1:0] parallel_hit;

        for (u = 0; u < `HX_NUM_SUB; u = u + 1) begin : gen_sub
          wire [MASK_W-1:0] mask = blocks[u*MASK_W+:MASK_W];

          assign full_hit[u] = (FULL_ACTIVE == 1) & mask[FULL_ROW] & mask[FULL_COL];
          assign parallel_hit[u] = (PARALLEL_ACTIVE == 1) & mask[PAIR_ROW] & mask[PAIR_ROW+1] &
              mask[PAIR_COL] & mask[PAIR_COL+1];
        end

        wire [`HX_NUM_SUB-1:0] hit = (member_mode == `HX_MODE_PARALLEL) ? parallel_hit : full_hit;

        assign member[K] = |hit;
        assign member_sub[K*`HX_SUB_W+:`HX_SUB_W] = {hit[3] | hit[2], hit[3] | hit[1]};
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

      assign tile[e*`HX_TILE_W+:`HX_TILE_W]   = entry[TILE_LSB+:`HX_TILE_W];
      assign row_select[e*SELECT_W+:SELECT_W] = entry[ROW_LSB+:SELECT_W];
      assign col_select[e*SELECT_W+:SELECT_W] = entry[COL_LSB+:SELECT_W];
    end
  endgenerate

endmodule
