// Register access from the AXI4-Lite slave into a unit that owns registers.
interface sgn_csr_if;
  import sgn_pkg::*;

  logic valid;  // single-cycle access
  logic write;
  logic [AXI_ADDR_W-1:0] addr;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_DATA_W-1:0] rdata;  // valid the cycle after the access
  logic hit;  // address belongs to the unit, valid the cycle after the access

  modport master(output valid, write, addr, wdata, input rdata, hit);
  modport slave(input valid, write, addr, wdata, output rdata, hit);
endinterface
