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

  // Ready comes from flops of sgn_ctx. An accepted request that its bank cannot take at once
  // waits in sgn_ctx, and ready stays low from the next cycle until the cycle after the bank has
  // taken it. Every op but CTX_WRITE and CTX_NODE_BYTES is answered CTX_RSP_LATENCY cycles after
  // its bank takes it, so the answers of one client come back in request order.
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
