// ============================================================================
// hx_ram_tiling.vh : macro choice shared by the RAM wrappers
// ============================================================================
// Included inside a wrapper after its NUM_MACROS, macro_depth and macro_width.

// Least macro area for the tiling, then fewest macros
function integer best_macro;
  input integer width;
  input integer depth;
  integer index;
  integer tiles;
  integer bits;
  integer best_tiles;
  integer best_bits;
  begin
    best_macro = 0;
    best_tiles = 0;
    best_bits  = 0;
    for (index = 0; index < NUM_MACROS; index = index + 1) begin
      tiles = ((depth + macro_depth(index) - 1) / macro_depth(index)) *
          ((width + macro_width(index) - 1) / macro_width(index));
      bits = tiles * macro_depth(index) * macro_width(index);
      if (index == 0 || bits < best_bits || (bits == best_bits && tiles < best_tiles)) begin
        best_macro = index;
        best_tiles = tiles;
        best_bits  = bits;
      end
    end
  end
endfunction
