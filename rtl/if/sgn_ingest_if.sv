// Hold of a port's report and usage ingest around its commit and its job.
interface sgn_ingest_if;
  import sgn_pkg::*;

  // The sequencer raises hold[p] before port p commits or runs a job, and starts either only once
  // busy[p] is low, so no record of the port is half applied when the tables change under it.
  logic [NUM_PORTS-1:0] hold;  // take no new record of the port out of its input FIFO
  logic [NUM_PORTS-1:0] busy;  // a record of the port is past its FIFO and not fully applied

  modport sequencer(output hold, input busy);
  modport ingest(input hold, output busy);
  modport monitor(input hold, busy);
endinterface
