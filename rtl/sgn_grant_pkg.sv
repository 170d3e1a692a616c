// Types shared by the ledger and the seal of the burst builder.
package sgn_grant_pkg;
  import sgn_pkg::*;

  // WINDOWS
  // A job asks for at most one serial-number and one ranging window.
  localparam int unsigned WINDOW_SLOTS = 2;
  localparam int unsigned WINDOW_CNT_W = $clog2(WINDOW_SLOTS) + 1;

  typedef struct packed {
    record_kind_e kind;
    logic [BYTES_W-1:0] size;
  } window_entry_t;

endpackage
