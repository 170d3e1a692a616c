// Committed context changes from the shadow FIFOs to the calendar.
interface sgn_commit_if;
  import sgn_pkg::*;

  logic valid;
  logic ready;  // a cycle after the calendar has started the commit
  commit_op_e op;
  logic [PORT_W-1:0] port;
  logic [LOCAL_W-1:0] local_index;
  service_e service;  // the eligible bitmap of its own tier only
  logic [FRAME_W-1:0] list_frame;
  logic fixed_like;  // fixed or non-reporting: due events go to MAP_DUE_FIXED
  logic [SI_W-1:0] si_max;
  logic [SI_W-1:0] offset;
  logic [RANGE_W-1:0] range;
  logic [BYTES_W-1:0] booking;  // guaranteed bytes booked per placement, overheads included
  node_service_t fixed_service;  // carried into the SImax node

  logic done;  // one pulse per accepted commit, in order

  modport source(
      output valid, op, port, local_index, service, list_frame, fixed_like, si_max, offset, range, booking, fixed_service,
      input ready, done
  );
  modport sink(
      input valid, op, port, local_index, service, list_frame, fixed_like, si_max, offset, range, booking, fixed_service,
      output ready, done
  );
  modport monitor(
      input valid, op, port, local_index, service, list_frame, fixed_like, si_max, offset, range, booking, fixed_service,
      input ready, done
  );
endinterface
