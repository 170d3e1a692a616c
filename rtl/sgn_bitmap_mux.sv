// Joins the bitmap updates of the guaranteed phase and the surplus write-back onto one channel.
module sgn_bitmap_mux
  import sgn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    sgn_bitmap_if.sink   guaranteed,
    sgn_bitmap_if.sink   surplus,
    sgn_bitmap_if.source bitmaps
);

  // OUTPUT REGISTER
  // The two phases of a job never update bits in the same cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) bitmaps.valid <= 1'b0;
    else bitmaps.valid <= guaranteed.valid || surplus.valid;
  end

  always_ff @(posedge clk) begin
    if (guaranteed.valid || surplus.valid) begin
      bitmaps.set <= guaranteed.valid ? guaranteed.set : surplus.set;
      bitmaps.port <= guaranteed.valid ? guaranteed.port : surplus.port;
      bitmaps.local_index <= guaranteed.valid ? guaranteed.local_index : surplus.local_index;
      bitmaps.maps <= guaranteed.valid ? guaranteed.maps : surplus.maps;
    end
  end

endmodule
