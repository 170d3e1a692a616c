// Bank access channel of the Alloc-ID word RAMs.
interface sgn_ctx_if;
  import sgn_pkg::*;

  logic req_valid;
  logic req_ready;
  ctx_op_e req_op;
  logic [PORT_W-1:0] req_port;
  logic [LOCAL_W-1:0] req_local;
  alloc_word_t req_wdata;  // write data, or the request operand of CTX_SUB_REQUEST
  alloc_word_t req_mask;  // CTX_MERGE only
  tally_t req_tally;  // CTX_WRITE, CTX_MERGE and CTX_SUB_REQUEST

  // Response CTX_RSP_LATENCY cycles after the accepted request, for every op but CTX_WRITE and
  // CTX_NODE_BYTES.
  logic rsp_valid;
  alloc_word_t rsp_word;

  // Answer of CTX_READ_STAT, later and in the flush order of its bank.
  logic stat_valid;
  stat_word_t stat_word;

  modport client(
      output req_valid, req_op, req_port, req_local, req_wdata, req_mask, req_tally,
      input req_ready, rsp_valid, rsp_word, stat_valid, stat_word
  );
  modport server(
      input req_valid, req_op, req_port, req_local, req_wdata, req_mask, req_tally,
      output req_ready, rsp_valid, rsp_word, stat_valid, stat_word
  );
  modport monitor(
      input req_valid, req_op, req_port, req_local, req_wdata, req_mask, req_tally,
      input req_ready, rsp_valid, rsp_word, stat_valid, stat_word
  );
endinterface
