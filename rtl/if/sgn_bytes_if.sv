// Granted bytes owned by SImax nodes, between the calendar and the word banks.
interface sgn_bytes_if;
  import sgn_pkg::*;

  // A statistics read asks for the node bytes of its Alloc-ID. The calendar answers once the
  // port has nothing that could move them, and stays locked until the read has been taken by its
  // bank, so commits wait meanwhile.
  logic read_valid;
  logic [PORT_W-1:0] read_port;
  logic [LOCAL_W-1:0] read_local;
  logic read_answer;  // one pulse, with the bytes
  logic [NODE_BYTES_W-1:0] read_bytes;
  logic read_release;  // one pulse in the cycle after the bank takes the read
  logic lock;  // the calendar holds a read's bytes, commits may not touch a word

  // A modify moves the node bytes into the word through the commit client.
  logic merge_valid;
  logic merge_ready;
  logic [PORT_W-1:0] merge_port;
  logic [LOCAL_W-1:0] merge_local;
  logic [NODE_BYTES_W-1:0] merge_bytes;

  // Ports whose shadow FIFO is committing, driven at the top
  logic [NUM_PORTS-1:0] committing;

  modport calendar(
      input read_valid, read_port, read_local, read_release, merge_ready, committing,
      output read_answer, read_bytes, lock, merge_valid, merge_port, merge_local, merge_bytes
  );
  modport bank(
      output read_valid, read_port, read_local, read_release, merge_ready,
      input read_answer, read_bytes, lock, merge_valid, merge_port, merge_local, merge_bytes
  );
  modport monitor(
      input read_valid, read_port, read_local, read_release, merge_ready, committing,
      input read_answer, read_bytes, lock, merge_valid, merge_port, merge_local, merge_bytes
  );
endinterface
