// ASAP7 macro shapes and the choice of one shape for a RAM wrapper.
package sgn_ram_pkg;

  typedef struct packed {
    int unsigned depth;
    int unsigned width;
  } macro_shape_t;

  localparam int unsigned MAX_SHAPES = 8;

  typedef macro_shape_t [MAX_SHAPES-1:0] shape_table_t;

  // Entries past the count of a table are never read
  localparam macro_shape_t NO_SHAPE = '{depth: 1, width: 1};

  // Only the macro mapping reads the tables, and simulation builds leave it out.
  /* verilator lint_off UNUSEDPARAM */

  // ONE-PORT MACROS
  localparam int unsigned SP_SHAPES = 5;
  localparam shape_table_t SP_TABLE = '{
      0: '{depth: 64, width: 256},
      1: '{depth: 256, width: 256},
      2: '{depth: 2048, width: 39},
      3: '{depth: 128, width: 64},
      4: '{depth: 256, width: 32},
      default: NO_SHAPE
  };

  // 1R1W REGISTER FILES
  localparam int unsigned REGFILE_SHAPES = 3;
  localparam shape_table_t REGFILE_TABLE = '{
      0: '{depth: 32, width: 46},
      1: '{depth: 64, width: 64},
      2: '{depth: 128, width: 64},
      default: NO_SHAPE
  };

  /* verilator lint_on UNUSEDPARAM */

  // SHAPE CHOICE
  // The shape with the fewest unused bits, and of those the one with the fewest macros. A tie on
  // both keeps the earlier entry of the table.
  function automatic macro_shape_t best_shape(input shape_table_t table_in,
                                              input int unsigned shapes, input int unsigned depth,
                                              input int unsigned width);
    macro_shape_t best;
    longint unsigned best_waste;
    longint unsigned best_count;
    best = table_in[0];
    best_waste = '1;
    best_count = '1;
    for (int unsigned shape = 0; shape < shapes; shape++) begin
      longint unsigned macro_depth;
      longint unsigned macro_width;
      longint unsigned rows;
      longint unsigned cols;
      longint unsigned waste;
      macro_depth = 64'(table_in[shape].depth);
      macro_width = 64'(table_in[shape].width);
      rows = (64'(depth) + macro_depth - 1) / macro_depth;
      cols = (64'(width) + macro_width - 1) / macro_width;
      waste = rows * cols * macro_depth * macro_width - 64'(depth * width);
      if (waste < best_waste || (waste == best_waste && rows * cols < best_count)) begin
        best = table_in[shape];
        best_waste = waste;
        best_count = rows * cols;
      end
    end
    return best;
  endfunction

endpackage
