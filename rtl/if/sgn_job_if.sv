// Job start, hand-over between the passes and seal.
interface sgn_job_if;
  import sgn_pkg::*;

  logic start;  // pulse, one job at a time
  logic active;  // from start until sealed, gates the job engines
  logic [PORT_W-1:0] port;
  logic [FRAME_W-1:0] list_frame;
  logic late;  // level from the sequencer: the job's deadline has passed

  // Each pulse comes once per job, after every request, response, insert and write of its pass.
  // grants_done is the exception, as the write-back runs on beside the seal. It asks the ledger
  // nothing, so the ledger is final once the leftover pass has its answers.
  logic fixed_done;  // sgn_gtd: fixed pass over, windows may go
  logic windows_done;  // sgn_act: windows placed or deferred, demand pass may go
  logic demand_done;  // sgn_gtd: demand pass over, every visit and note handed over
  logic colorless_done;  // sgn_pred: colorless pass over, surplus may go
  logic grants_done;  // sgn_sur: leftover pass answered, seal may go
  logic passes_done;  // sgn_sur: surplus, leftover and write-back over
  logic sealed;  // pulse from the burst builder when the list is in its buffer and the passes are done

  logic [NUM_PORTS-1:0] buffer_free;  // port has a list buffer to seal into

  modport sequencer(output start, active, port, list_frame, late, input passes_done, sealed, buffer_free);
  modport guaranteed(input start, active, port, list_frame, late, windows_done, output fixed_done, demand_done);
  modport windows(input start, active, port, list_frame, fixed_done, output windows_done);
  modport colorless(input start, active, port, list_frame, demand_done, output colorless_done);
  modport surplus(input start, active, port, list_frame, colorless_done, output grants_done, passes_done);
  modport builder(
      input start, active, port, list_frame, late, grants_done, passes_done, output sealed, buffer_free
  );
  modport monitor(
      input start, active, port, list_frame, late, fixed_done, windows_done, demand_done, colorless_done,
      input grants_done, passes_done, sealed, buffer_free
  );
endinterface
