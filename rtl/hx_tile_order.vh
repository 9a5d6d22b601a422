// ============================================================================
// hx_tile_order.vh : row and column of an upper-triangle table entry
// ============================================================================
// Included inside a module body. It carries no include guard, because a guard
// would hide the functions from every module after the first one read.

// Entry k of a triangle of side n, rows r <= c in row-major order. An entry
// past the table, or a negative one, gives row 0 and column 0.
function integer triangle_row;
  input integer side;
  input integer index;
  integer row_block;
  integer rest;
  begin
    triangle_row = 0;
    rest = index;
    for (row_block = 0; row_block < side; row_block = row_block + 1) begin
      if (rest >= 0 && rest < side - row_block) begin
        triangle_row = row_block;
      end
      rest = rest - (side - row_block);
    end
  end
endfunction

function integer triangle_column;
  input integer side;
  input integer index;
  integer row_block;
  integer rest;
  begin
    triangle_column = 0;
    rest = index;
    for (row_block = 0; row_block < side; row_block = row_block + 1) begin
      if (rest >= 0 && rest < side - row_block) begin
        triangle_column = row_block + rest;
      end
      rest = rest - (side - row_block);
    end
  end
endfunction
