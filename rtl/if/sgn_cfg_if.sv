// Static per-port configuration from the register file.
interface sgn_cfg_if;
  import sgn_pkg::*;

  port_cfg_t port_cfg [NUM_PORTS];
  logic init_done;  // RAM init sweep finished

  modport regs(output port_cfg, input init_done);
  modport user(input port_cfg, input init_done);
endinterface
