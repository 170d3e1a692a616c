// Wheel walk requests from the sequencer.
interface sgn_walk_if;
  import sgn_pkg::*;

  logic valid;
  logic ready;  // a cycle after the calendar has started the walk
  logic [PORT_W-1:0] port;
  logic [FRAME_W-1:0] first_frame;  // first list frame to walk
  logic [CATCHUP_W-1:0] count;  // slots to walk, 1 unless the tick number jumped
  logic done;  // pulse when every slot of the accepted walk is done

  logic [NUM_PORTS-1:0] inserts_pending;  // port has inserts in the calendar's queue or placement

  modport source(output valid, port, first_frame, count, input ready, done, inserts_pending);
  modport sink(input valid, port, first_frame, count, output ready, done, inserts_pending);
  modport monitor(input valid, port, first_frame, count, ready, done, inserts_pending);
endinterface
