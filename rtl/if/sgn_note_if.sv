// Predictive Alloc-IDs noted by the demand pass, handed to the colorless pass in visit order.
interface sgn_note_if;
  import sgn_pkg::*;

  logic valid;
  logic ready;
  note_t entry;

  modport source(output valid, entry, input ready);
  modport sink(input valid, entry, output ready);
  modport monitor(input valid, entry, ready);
endinterface
