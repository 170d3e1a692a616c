// Hold of a port's report and usage ingest around its commit and its job.
interface sgn_ingest_if;
  import sgn_pkg::*;

  // A hold keeps back the records taken in the cycle before its cut and later. The records taken
  // earlier still leave the FIFO, and the sequencer starts the commit or job once busy is low.
  logic [NUM_PORTS-1:0] job_hold;  // the port's job is queued or running
  logic [NUM_PORTS-1:0] job_cut;  // first cycle of a job hold
  logic [NUM_PORTS-1:0] commit_hold;  // the port's commit has started and is not done
  logic [NUM_PORTS-1:0] commit_cut;  // first cycle of a commit hold
  logic [NUM_PORTS-1:0] busy;  // a record taken before a hold of the port is not fully applied

  modport sequencer(output job_hold, job_cut, commit_hold, commit_cut, input busy);
  modport ingest(input job_hold, job_cut, commit_hold, commit_cut, output busy);
  modport monitor(input job_hold, job_cut, commit_hold, commit_cut, busy);
endinterface
