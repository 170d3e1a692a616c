// Joins the calendar inserts of the demand pass and the surplus write-back onto one channel.
module sgn_insert_mux
  import sgn_pkg::*;
(
    sgn_insert_if.sink   guaranteed,
    sgn_insert_if.sink   surplus,
    sgn_insert_if.source calendar
);

  // The surplus write-back starts after the last insert of the guaranteed phase has been taken.
  assign calendar.valid = guaranteed.valid || surplus.valid;
  assign calendar.kind = guaranteed.valid ? guaranteed.kind : surplus.kind;
  assign calendar.port = guaranteed.valid ? guaranteed.port : surplus.port;
  assign calendar.local_index = guaranteed.valid ? guaranteed.local_index : surplus.local_index;
  assign calendar.service = guaranteed.valid ? guaranteed.service : surplus.service;
  assign calendar.list_frame = guaranteed.valid ? guaranteed.list_frame : surplus.list_frame;
  assign calendar.si_max = guaranteed.valid ? guaranteed.si_max : surplus.si_max;
  assign calendar.si_min = guaranteed.valid ? guaranteed.si_min : surplus.si_min;
  assign calendar.offset = guaranteed.valid ? guaranteed.offset : surplus.offset;
  assign calendar.range = guaranteed.valid ? guaranteed.range : surplus.range;
  assign calendar.booking = guaranteed.valid ? guaranteed.booking : surplus.booking;

  assign guaranteed.ready = calendar.ready;
  assign surplus.ready = calendar.ready;

endmodule
