// Lookup of the walked SImax nodes by the fixed pass.
interface sgn_node_if;
  import sgn_pkg::*;

  // Every lookup is answered NODE_RSP_LATENCY cycles later, in order. A lookup changes nothing.
  logic req_valid;
  logic [PORT_W-1:0] req_port;
  logic [LOCAL_W-1:0] req_local;

  logic rsp_valid;
  logic rsp_hit;  // the node is held and its fields are the Alloc-ID's current context
  node_service_t rsp_fixed_service;  // with the bytes the node owns
  service_e rsp_service;
  logic [SI_W-1:0] rsp_si_max;
  logic [SI_W-1:0] rsp_offset;
  logic [RANGE_W-1:0] rsp_range;

  // A statistics read waits until the fixed pass has no word write on its way, and meanwhile the
  // pass starts no write that moves node bytes into a word.
  logic words_open;
  logic hold_moves;

  modport client(
      output req_valid, req_port, req_local, words_open,
      input rsp_valid, rsp_hit, rsp_fixed_service, rsp_service, rsp_si_max, rsp_offset, rsp_range,
      input hold_moves
  );
  modport server(
      input req_valid, req_port, req_local, words_open,
      output rsp_valid, rsp_hit, rsp_fixed_service, rsp_service, rsp_si_max, rsp_offset, rsp_range,
      output hold_moves
  );
  modport monitor(
      input req_valid, req_port, req_local, words_open,
      input rsp_valid, rsp_hit, rsp_fixed_service, rsp_service, rsp_si_max, rsp_offset, rsp_range,
      input hold_moves
  );
endinterface
