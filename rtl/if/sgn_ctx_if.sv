// Bank access channel of the context and request RAMs.
interface sgn_ctx_if;
  import sgn_pkg::*;

  logic req_valid;
  logic req_ready;
  ctx_op_e req_op;
  ctx_ram_e req_ram;
  logic [PORT_W-1:0] req_port;
  logic [LOCAL_W-1:0] req_local;
  logic [CTX_DATA_W-1:0] req_wdata;  // write data, or the operand of CTX_SUB_REQUEST
  logic [CTX_DATA_W-1:0] req_mask;  // CTX_MERGE only

  // Response CTX_RSP_LATENCY cycles after the accepted request, for every op but CTX_WRITE.
  logic rsp_valid;
  logic [CTX_DATA_W-1:0] rsp_rdata;
  logic [REQUEST_W-1:0] rsp_request;  // CTX_READ_BOTH only

  modport client(
      output req_valid, req_op, req_ram, req_port, req_local, req_wdata, req_mask,
      input req_ready, rsp_valid, rsp_rdata, rsp_request
  );
  modport server(
      input req_valid, req_op, req_ram, req_port, req_local, req_wdata, req_mask,
      output req_ready, rsp_valid, rsp_rdata, rsp_request
  );
  modport monitor(
      input req_valid, req_op, req_ram, req_port, req_local, req_wdata, req_mask,
      input req_ready, rsp_valid, rsp_rdata, rsp_request
  );
endinterface
