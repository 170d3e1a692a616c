// Static per-port configuration from the register file.
interface sgn_cfg_if;
  import sgn_pkg::*;

  port_cfg_t port_cfg [NUM_PORTS];
  logic init_done;  // RAM init sweep finished
  logic [NUM_PORTS-1:0] sn_restart;  // pulse: SN_WINDOW or SN_PERIOD written
  logic [NUM_PORTS-1:0] ranging_restart;  // pulse: RANGING_WINDOW or RANGING_PERIOD written

  modport regs(output port_cfg, sn_restart, ranging_restart, input init_done);
  modport user(input port_cfg, sn_restart, ranging_restart, init_done);
endinterface
