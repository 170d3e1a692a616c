// Commit trigger at the tick and per-port timeline status for the register file.
interface sgn_tick_if;
  import sgn_pkg::*;

  // Commit every staged entry of port whose target is at or before list_frame.
  logic commit_valid;
  logic commit_ready;
  logic [PORT_W-1:0] commit_port;
  logic [FRAME_W-1:0] commit_list_frame;
  logic commit_done;  // pulse once the port's due entries are all applied

  logic [NUM_PORTS-1:0] ticked;  // a tick was taken since reset
  logic [NUM_PORTS-1:0][FRAME_W-1:0] list_frame;  // list frame of the last tick taken
  logic [NUM_PORTS-1:0][CYCLE_W-1:0] job_cycles;  // last job, cutoff to seal

  modport sequencer(
      output commit_valid, commit_port, commit_list_frame, ticked, list_frame, job_cycles,
      input commit_ready, commit_done
  );
  modport regs(
      input commit_valid, commit_port, commit_list_frame, ticked, list_frame, job_cycles,
      output commit_ready, commit_done
  );
  modport monitor(
      input commit_valid, commit_port, commit_list_frame, ticked, list_frame, job_cycles,
      input commit_ready, commit_done
  );
endinterface
