// Joins the context accesses of the job passes onto the one engine client of sgn_ctx.
module sgn_ctx_mux
  import sgn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    sgn_ctx_if.server guaranteed,
    sgn_ctx_if.server colorless,
    sgn_ctx_if.server surplus,
    sgn_ctx_if.client engine
);

  typedef enum logic [1:0] {
    OWNER_GUARANTEED = 2'd0,
    OWNER_COLORLESS  = 2'd1,
    OWNER_SURPLUS    = 2'd2
  } owner_e;

  // REQUESTS
  // Passes run one after another and each ends once its last response is back, so at most one
  // client drives a request at a time.
  owner_e request_owner;
  owner_e answer_owner;

  always_comb begin
    if (guaranteed.req_valid) request_owner = OWNER_GUARANTEED;
    else if (colorless.req_valid) request_owner = OWNER_COLORLESS;
    else request_owner = OWNER_SURPLUS;
  end

  assign engine.req_valid = guaranteed.req_valid || colorless.req_valid || surplus.req_valid;

  always_comb begin
    unique case (request_owner)
      OWNER_GUARANTEED: begin
        engine.req_op = guaranteed.req_op;
        engine.req_ram = guaranteed.req_ram;
        engine.req_port = guaranteed.req_port;
        engine.req_local = guaranteed.req_local;
        engine.req_wdata = guaranteed.req_wdata;
        engine.req_mask = guaranteed.req_mask;
      end
      OWNER_COLORLESS: begin
        engine.req_op = colorless.req_op;
        engine.req_ram = colorless.req_ram;
        engine.req_port = colorless.req_port;
        engine.req_local = colorless.req_local;
        engine.req_wdata = colorless.req_wdata;
        engine.req_mask = colorless.req_mask;
      end
      default: begin
        engine.req_op = surplus.req_op;
        engine.req_ram = surplus.req_ram;
        engine.req_port = surplus.req_port;
        engine.req_local = surplus.req_local;
        engine.req_wdata = surplus.req_wdata;
        engine.req_mask = surplus.req_mask;
      end
    endcase
  end

  assign guaranteed.req_ready = engine.req_ready;
  assign colorless.req_ready = engine.req_ready;
  assign surplus.req_ready = engine.req_ready;

  // RESPONSES
  // Every answer in flight belongs to the client of the last accepted request.
  always_ff @(posedge clk) begin
    if (!rst_n) answer_owner <= OWNER_GUARANTEED;
    else if (engine.req_valid && engine.req_ready) answer_owner <= request_owner;
  end

  assign guaranteed.rsp_valid = engine.rsp_valid && (answer_owner == OWNER_GUARANTEED);
  assign colorless.rsp_valid = engine.rsp_valid && (answer_owner == OWNER_COLORLESS);
  assign surplus.rsp_valid = engine.rsp_valid && (answer_owner == OWNER_SURPLUS);

  assign guaranteed.rsp_rdata = engine.rsp_rdata;
  assign guaranteed.rsp_request = engine.rsp_request;
  assign colorless.rsp_rdata = engine.rsp_rdata;
  assign colorless.rsp_request = engine.rsp_request;
  assign surplus.rsp_rdata = engine.rsp_rdata;
  assign surplus.rsp_request = engine.rsp_request;

endmodule
