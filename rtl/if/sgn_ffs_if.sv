// Find-first-set scan over a snapshot of one port's bitmaps.
interface sgn_ffs_if;
  import sgn_pkg::*;

  // Start a scan: the OR of the selected maps is taken when start is accepted.
  logic start_valid;
  logic start_ready;
  logic [PORT_W-1:0] port;
  map_mask_t maps;
  logic demand;  // scan DUE_OTHER | NONZERO_NA & ELIGIBLE_NA | NONZERO_BE & ELIGIBLE_BE, maps ignored

  // One set index per beat in ascending order, then a done beat with hit_last.
  logic hit_valid;
  logic hit_ready;
  logic hit_found;  // 0 on the final beat when nothing is left
  logic hit_last;
  logic [LOCAL_W-1:0] hit_local;
  map_mask_t hit_maps;  // which selected maps hold the bit, every map in a demand scan

  modport scanner(
      output start_valid, port, maps, demand, hit_ready,
      input start_ready, hit_valid, hit_found, hit_last, hit_local, hit_maps
  );
  modport server(
      input start_valid, port, maps, demand, hit_ready,
      output start_ready, hit_valid, hit_found, hit_last, hit_local, hit_maps
  );
  modport monitor(
      input start_valid, port, maps, demand, hit_ready,
      input start_ready, hit_valid, hit_found, hit_last, hit_local, hit_maps
  );
endinterface
