// Macro shape choice shared by the RAM wrappers, each with its own shape table
package lk_ram_shape_pkg;

  localparam int MAX_SHAPES = 16;

  typedef struct packed {
    int depth;
    int width;
  } shape_t;

  // Rows past a wrapper's shape count are never read
  typedef shape_t shape_table_t[MAX_SHAPES];

  function automatic int tiles(input int size, input int tile);
    return (size + tile - 1) / tile;
  endfunction

  function automatic int shape_count(input shape_t shape, input int depth, input int width);
    return tiles(depth, shape.depth) * tiles(width, shape.width);
  endfunction

  // Each macro is charged charge_bits on top of its own bits for periphery and halo
  function automatic int shape_cost(input shape_t shape, input int depth, input int width,
                                    input int charge_bits);
    return shape_count(shape, depth, width) * (shape.depth * shape.width + charge_bits);
  endfunction

  // Cheapest shape for a depth x width array, and of equal costs the one with fewer macros
  function automatic int pick_shape(input shape_table_t shapes, input int num_shapes,
                                    input int depth, input int width, input int charge_bits);
    int best = 0;
    for (int shape = 1; shape < num_shapes; shape++) begin
      int cost = shape_cost(shapes[shape], depth, width, charge_bits);
      int best_cost = shape_cost(shapes[best], depth, width, charge_bits);
      int count = shape_count(shapes[shape], depth, width);
      int best_count = shape_count(shapes[best], depth, width);
      if (cost < best_cost || (cost == best_cost && count < best_count)) best = shape;
    end
    return best;
  endfunction

endpackage
