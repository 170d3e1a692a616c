// Joins the context accesses of the job passes onto the one engine client of sgn_ctx.
module sgn_ctx_mux
  import sgn_pkg::*;
(
    sgn_ctx_if.server guaranteed,
    sgn_ctx_if.server colorless,
    sgn_ctx_if.server surplus,
    sgn_ctx_if.client engine
);

  // Passes run one after another and each ends once its last response is back, so at most one
  // client drives a request and every response belongs to it.
  assign engine.req_valid = guaranteed.req_valid || colorless.req_valid || surplus.req_valid;
  assign engine.req_op = guaranteed.req_valid ? guaranteed.req_op :
      colorless.req_valid ? colorless.req_op : surplus.req_op;
  assign engine.req_ram = guaranteed.req_valid ? guaranteed.req_ram :
      colorless.req_valid ? colorless.req_ram : surplus.req_ram;
  assign engine.req_port = guaranteed.req_valid ? guaranteed.req_port :
      colorless.req_valid ? colorless.req_port : surplus.req_port;
  assign engine.req_local = guaranteed.req_valid ? guaranteed.req_local :
      colorless.req_valid ? colorless.req_local : surplus.req_local;
  assign engine.req_wdata = guaranteed.req_valid ? guaranteed.req_wdata :
      colorless.req_valid ? colorless.req_wdata : surplus.req_wdata;
  assign engine.req_mask = guaranteed.req_valid ? guaranteed.req_mask :
      colorless.req_valid ? colorless.req_mask : surplus.req_mask;

  // RESPONSES
  assign guaranteed.req_ready = engine.req_ready;
  assign colorless.req_ready = engine.req_ready;
  assign surplus.req_ready = engine.req_ready;

  assign guaranteed.rsp_valid = engine.rsp_valid;
  assign guaranteed.rsp_rdata = engine.rsp_rdata;
  assign guaranteed.rsp_request = engine.rsp_request;
  assign colorless.rsp_valid = engine.rsp_valid;
  assign colorless.rsp_rdata = engine.rsp_rdata;
  assign colorless.rsp_request = engine.rsp_request;
  assign surplus.rsp_valid = engine.rsp_valid;
  assign surplus.rsp_rdata = engine.rsp_rdata;
  assign surplus.rsp_request = engine.rsp_request;

endmodule
