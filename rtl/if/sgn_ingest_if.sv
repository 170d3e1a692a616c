// Hold of a port's report and usage ingest around its commit and its job.
interface sgn_ingest_if;
  import sgn_pkg::*;

  // A hold keeps back the records taken in the cycle before its cut and later. The records taken
  // earlier still leave the FIFO, and the commit or job starts once its busy is low. Busy comes from
  // flops that the cut loads, so it is read from the cycle after the cut.
  logic [NUM_PORTS-1:0] job_hold;  // the port's job is queued or running
  logic [NUM_PORTS-1:0] job_cut;  // first cycle of a job hold
  logic [NUM_PORTS-1:0] commit_hold;  // the port's commit has started and is not done
  logic [NUM_PORTS-1:0] commit_cut;  // first cycle of a commit hold
  logic [NUM_PORTS-1:0] job_busy;  // a record taken before the job cut is not fully applied
  logic [NUM_PORTS-1:0] commit_busy;  // one taken before the commit cut, not held by the job

  modport sequencer(output job_hold, job_cut, commit_hold, commit_cut, input job_busy, commit_busy);
  modport ingest(input job_hold, job_cut, commit_hold, commit_cut, output job_busy, commit_busy);
  modport monitor(input job_hold, job_cut, commit_hold, commit_cut, job_busy, commit_busy);
endinterface
