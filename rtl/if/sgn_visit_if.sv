// Alloc-IDs visited by the demand pass, handed to the surplus phase in visit order.
interface sgn_visit_if;
  import sgn_pkg::*;

  logic valid;
  logic ready;
  visit_t entry;

  modport source(output valid, entry, input ready);
  modport sink(input valid, entry, output ready);
  modport monitor(input valid, entry, ready);
endinterface
