// Macro shape choice shared by the RAM wrappers
package fbk_ram_pkg;

  localparam int unsigned MAX_SHAPES = 16;

  // One macro shape, footprint in units of 10 nm
  typedef struct packed {
    logic [31:0] depth;
    logic [31:0] width;
    logic [31:0] size_x;
    logic [31:0] size_y;
  } shape_t;

  typedef shape_t [MAX_SHAPES-1:0] shape_table_t;

  // Footprint of the tiles with their halos
  function automatic longint unsigned shape_cost(input shape_t shape, input int unsigned depth,
                                                 input int unsigned width,
                                                 input longint unsigned halo);
    int unsigned rows;
    int unsigned cols;
    rows = (depth + shape.depth - 1) / shape.depth;
    cols = (width + shape.width - 1) / shape.width;
    return 64'(rows * cols) * (64'(shape.size_x) + 2 * halo) * (64'(shape.size_y) + 2 * halo);
  endfunction

  // First of the cheapest shapes among the first count entries
  function automatic int unsigned best_shape(input shape_table_t shapes, input int unsigned count,
                                             input int unsigned depth, input int unsigned width,
                                             input longint unsigned halo);
    int unsigned best;
    longint unsigned best_cost;
    longint unsigned cost;
    best = 0;
    best_cost = shape_cost(shapes[0], depth, width, halo);
    for (int unsigned kind = 1; kind < count; kind++) begin
      cost = shape_cost(shapes[kind], depth, width, halo);
      if (cost < best_cost) begin
        best = kind;
        best_cost = cost;
      end
    end
    return best;
  endfunction

endpackage
