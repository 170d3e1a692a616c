// Job start, hand-over between engines and seal.
interface sgn_job_if;
  import sgn_pkg::*;

  logic start;  // pulse, one job at a time
  logic active;  // from start until sealed, gates the job engines
  logic [PORT_W-1:0] port;
  logic [FRAME_W-1:0] list_frame;
  logic passes_done;  // pulse from the last pass ahead of the seal
  logic sealed;  // pulse from the burst builder when the list is in its buffer
  logic late;  // level from the sequencer: the job's deadline has passed

  logic [NUM_PORTS-1:0] buffer_free;  // port has a list buffer to seal into

  modport sequencer(output start, active, port, list_frame, late, input passes_done, sealed, buffer_free);
  modport engine(input start, active, port, list_frame, late, output passes_done);
  modport builder(input start, active, port, list_frame, late, passes_done, output sealed, buffer_free);
  modport monitor(input start, active, port, list_frame, late, passes_done, sealed, buffer_free);
endinterface
