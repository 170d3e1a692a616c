// Single-bit set and clear of the scheduling bitmaps, one operation per cycle.
interface sgn_bitmap_if;
  import sgn_pkg::*;

  logic valid;
  logic set;  // 1 sets, 0 clears the selected maps
  logic [PORT_W-1:0] port;
  logic [LOCAL_W-1:0] local_index;
  map_mask_t maps;

  modport source(output valid, set, port, local_index, maps);
  modport sink(input valid, set, port, local_index, maps);
endinterface
