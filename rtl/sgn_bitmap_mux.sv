// Joins the bitmap updates of the guaranteed phase and the surplus write-back onto one channel.
module sgn_bitmap_mux
  import sgn_pkg::*;
(
    sgn_bitmap_if.sink   guaranteed,
    sgn_bitmap_if.sink   surplus,
    sgn_bitmap_if.source bitmaps
);

  // The two phases of a job never update bits in the same cycle.
  assign bitmaps.valid = guaranteed.valid || surplus.valid;
  assign bitmaps.set = guaranteed.valid ? guaranteed.set : surplus.set;
  assign bitmaps.port = guaranteed.valid ? guaranteed.port : surplus.port;
  assign bitmaps.local_index = guaranteed.valid ? guaranteed.local_index : surplus.local_index;
  assign bitmaps.maps = guaranteed.valid ? guaranteed.maps : surplus.maps;

endmodule
