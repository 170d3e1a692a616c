// Error pulses of one unit, per port and cause.
interface sgn_err_if;
  import sgn_pkg::*;

  err_vec_t [NUM_PORTS-1:0] pulse;

  modport source(output pulse);
  modport sink(input pulse);
endinterface
