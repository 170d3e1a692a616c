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

  localparam int unsigned NUM_CLIENTS = 3;
  localparam int unsigned CLIENT_GUARANTEED = 0;
  localparam int unsigned CLIENT_COLORLESS = 1;
  localparam int unsigned CLIENT_SURPLUS = 2;

  typedef struct packed {
    ctx_op_e            op;
    logic [PORT_W-1:0]  port;
    logic [LOCAL_W-1:0] local_index;
    alloc_word_t        wdata;
    alloc_word_t        mask;
    tally_t             tally;
  } ctx_request_t;

  logic [NUM_CLIENTS-1:0] client_valid;
  logic [NUM_CLIENTS-1:0] client_ready;
  ctx_request_t [NUM_CLIENTS-1:0] client_request;
  logic [NUM_CLIENTS-1:0] client_rsp_valid;
  ctx_request_t request;

  // CLIENTS
  assign client_valid[CLIENT_GUARANTEED] = guaranteed.req_valid;
  assign client_valid[CLIENT_COLORLESS] = colorless.req_valid;
  assign client_valid[CLIENT_SURPLUS] = surplus.req_valid;

  assign client_request[CLIENT_GUARANTEED] = {
    guaranteed.req_op,
    guaranteed.req_port,
    guaranteed.req_local,
    guaranteed.req_wdata,
    guaranteed.req_mask,
    guaranteed.req_tally
  };
  assign client_request[CLIENT_COLORLESS] = {
    colorless.req_op,
    colorless.req_port,
    colorless.req_local,
    colorless.req_wdata,
    colorless.req_mask,
    colorless.req_tally
  };
  assign client_request[CLIENT_SURPLUS] = {
    surplus.req_op,
    surplus.req_port,
    surplus.req_local,
    surplus.req_wdata,
    surplus.req_mask,
    surplus.req_tally
  };

  // JOIN
  // Every op but a plain write or a node-byte merge is answered, and answers return in request
  // order.
  logic [NUM_CLIENTS-1:0] client_answered;
  alloc_word_t response;

  assign client_answered[CLIENT_GUARANTEED] = !(guaranteed.req_op inside {CTX_WRITE, CTX_NODE_BYTES});
  assign client_answered[CLIENT_COLORLESS] = !(colorless.req_op inside {CTX_WRITE, CTX_NODE_BYTES});
  assign client_answered[CLIENT_SURPLUS] = !(surplus.req_op inside {CTX_WRITE, CTX_NODE_BYTES});

  sgn_req_mux #(
      .NUM_CLIENTS (NUM_CLIENTS),
      .REQUEST_W   ($bits(ctx_request_t)),
      .RESPONSE_W  ($bits(alloc_word_t)),
      .ANSWER_DEPTH(CTX_RSP_LATENCY + 2)
  ) u_join (
      .clk             (clk),
      .rst_n           (rst_n),
      .client_valid    (client_valid),
      .client_ready    (client_ready),
      .client_request  (client_request),
      .client_answered (client_answered),
      .client_rsp_valid(client_rsp_valid),
      .client_response (response),
      .req_valid       (engine.req_valid),
      .req_ready       (engine.req_ready),
      .request         (request),
      .rsp_valid       (engine.rsp_valid),
      .response        (engine.rsp_word)
  );

  // ENGINE
  assign engine.req_op = request.op;
  assign engine.req_port = request.port;
  assign engine.req_local = request.local_index;
  assign engine.req_wdata = request.wdata;
  assign engine.req_mask = request.mask;
  assign engine.req_tally = request.tally;

  // ANSWERS
  assign guaranteed.req_ready = client_ready[CLIENT_GUARANTEED];
  assign colorless.req_ready = client_ready[CLIENT_COLORLESS];
  assign surplus.req_ready = client_ready[CLIENT_SURPLUS];

  assign guaranteed.rsp_valid = client_rsp_valid[CLIENT_GUARANTEED];
  assign colorless.rsp_valid = client_rsp_valid[CLIENT_COLORLESS];
  assign surplus.rsp_valid = client_rsp_valid[CLIENT_SURPLUS];

  assign guaranteed.rsp_word = response;
  assign colorless.rsp_word = response;
  assign surplus.rsp_word = response;

  // The passes read no statistics, so their answers stay idle.
  assign guaranteed.stat_valid = 1'b0;
  assign guaranteed.stat_word = '0;
  assign colorless.stat_valid = 1'b0;
  assign colorless.stat_word = '0;
  assign surplus.stat_valid = 1'b0;
  assign surplus.stat_word = '0;

endmodule
