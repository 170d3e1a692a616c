// Dumps the switching activity of the block for the power figures of the layout.
module sgn_activity_dump;

  string path;

  initial begin
    if ($value$plusargs("activity=%s", path)) begin
      $dumpfile(path);
      $dumpvars(0, tb_top.u_dut);
    end
  end

endmodule

bind tb_top sgn_activity_dump u_activity_dump ();
