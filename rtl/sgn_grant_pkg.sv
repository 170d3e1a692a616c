// Types shared by the ledger, the seal and the list buffers of the burst builder.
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

  // LEDGER FRONT
  // The first Alloc-IDs and bursts of a job live in flops and the rest in RAM. The full-size front
  // covers a list of 26 reporting Alloc-IDs and about 60 fixed services with room to spare. The
  // small build keeps a front of two, so that its proofs also reach the RAM side.
`ifdef SGN_SMALL
  localparam int unsigned LEDGER_FRONT = 2;
`else
  localparam int unsigned LEDGER_FRONT = 96;
`endif
  localparam int unsigned FRONT_IDX_W = (LEDGER_FRONT > 1) ? $clog2(LEDGER_FRONT) : 1;

  // A front slot, or the local index of an Alloc-ID whose tables are in RAM
  typedef struct packed {
    logic front;
    logic [LOCAL_W-1:0] index;
  } ledger_ref_t;

  localparam int unsigned LEDGER_REF_W = $bits(ledger_ref_t);

  // LIST WORDS
`ifdef SGN_SMALL
  localparam int unsigned LIST_LANES = 2;
`else
  localparam int unsigned LIST_LANES = 4;
`endif
  localparam int unsigned LANE_W = $clog2(LIST_LANES);
  localparam int unsigned LIST_WORDS = MAX_RECORDS / LIST_LANES;  // words of one list buffer
  localparam int unsigned LIST_WORD_IDX_W = RECORD_IDX_W - LANE_W;

  typedef logic [LIST_LANES-1:0][GRANT_TDATA_W-1:0] list_word_t;

endpackage
