// Joins the allocation requests of the job passes onto the one ledger channel.
module sgn_alloc_mux
  import sgn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    sgn_alloc_if.ledger guaranteed,
    sgn_alloc_if.ledger windows,
    sgn_alloc_if.ledger colorless,
    sgn_alloc_if.ledger surplus,
    sgn_alloc_if.client ledger
);

  localparam int unsigned NUM_CLIENTS = 4;
  localparam int unsigned CLIENT_GUARANTEED = 0;
  localparam int unsigned CLIENT_WINDOWS = 1;
  localparam int unsigned CLIENT_COLORLESS = 2;
  localparam int unsigned CLIENT_SURPLUS = 3;

  typedef struct packed {
    record_kind_e         kind;
    logic [LOCAL_W-1:0]   local_index;
    logic [ONU_W-1:0]     onu_id;
    logic [PROFILE_W-1:0] profile;
    logic [BYTES_W-1:0]   bytes;
    logic                 report;
    logic                 whole;
  } alloc_request_t;

  logic [NUM_CLIENTS-1:0] client_valid;
  logic [NUM_CLIENTS-1:0] client_ready;
  alloc_request_t [NUM_CLIENTS-1:0] client_request;
  logic [NUM_CLIENTS-1:0] client_rsp_valid;
  alloc_request_t request;

  // CLIENTS
  assign client_valid[CLIENT_GUARANTEED] = guaranteed.req_valid;
  assign client_valid[CLIENT_WINDOWS] = windows.req_valid;
  assign client_valid[CLIENT_COLORLESS] = colorless.req_valid;
  assign client_valid[CLIENT_SURPLUS] = surplus.req_valid;

  assign client_request[CLIENT_GUARANTEED] = {
    guaranteed.kind,
    guaranteed.local_index,
    guaranteed.onu_id,
    guaranteed.profile,
    guaranteed.bytes,
    guaranteed.report,
    guaranteed.whole
  };
  assign client_request[CLIENT_WINDOWS] = {
    windows.kind,
    windows.local_index,
    windows.onu_id,
    windows.profile,
    windows.bytes,
    windows.report,
    windows.whole
  };
  assign client_request[CLIENT_COLORLESS] = {
    colorless.kind,
    colorless.local_index,
    colorless.onu_id,
    colorless.profile,
    colorless.bytes,
    colorless.report,
    colorless.whole
  };
  assign client_request[CLIENT_SURPLUS] = {
    surplus.kind,
    surplus.local_index,
    surplus.onu_id,
    surplus.profile,
    surplus.bytes,
    surplus.report,
    surplus.whole
  };

  // JOIN
  // The ledger answers every request, in order. Its decision pipeline holds at most a few, so
  // eight owners in flight never hold the channel back.
  typedef struct packed {
    logic               granted;
    logic [BYTES_W-1:0] bytes;
  } alloc_response_t;

  alloc_response_t response;

  sgn_req_mux #(
      .NUM_CLIENTS (NUM_CLIENTS),
      .REQUEST_W   ($bits(alloc_request_t)),
      .RESPONSE_W  ($bits(alloc_response_t)),
      .ANSWER_DEPTH(8)
  ) u_join (
      .clk             (clk),
      .rst_n           (rst_n),
      .client_valid    (client_valid),
      .client_ready    (client_ready),
      .client_request  (client_request),
      .client_answered ({NUM_CLIENTS{1'b1}}),
      .client_rsp_valid(client_rsp_valid),
      .client_response (response),
      .req_valid       (ledger.req_valid),
      .req_ready       (ledger.req_ready),
      .request         (request),
      .rsp_valid       (ledger.rsp_valid),
      .response        ({ledger.rsp_granted, ledger.rsp_bytes})
  );

  // LEDGER
  assign ledger.kind = request.kind;
  assign ledger.local_index = request.local_index;
  assign ledger.onu_id = request.onu_id;
  assign ledger.profile = request.profile;
  assign ledger.bytes = request.bytes;
  assign ledger.report = request.report;
  assign ledger.whole = request.whole;

  // ANSWERS
  assign guaranteed.req_ready = client_ready[CLIENT_GUARANTEED];
  assign windows.req_ready = client_ready[CLIENT_WINDOWS];
  assign colorless.req_ready = client_ready[CLIENT_COLORLESS];
  assign surplus.req_ready = client_ready[CLIENT_SURPLUS];

  assign guaranteed.rsp_valid = client_rsp_valid[CLIENT_GUARANTEED];
  assign windows.rsp_valid = client_rsp_valid[CLIENT_WINDOWS];
  assign colorless.rsp_valid = client_rsp_valid[CLIENT_COLORLESS];
  assign surplus.rsp_valid = client_rsp_valid[CLIENT_SURPLUS];

  assign guaranteed.rsp_granted = response.granted;
  assign guaranteed.rsp_bytes = response.bytes;
  assign windows.rsp_granted = response.granted;
  assign windows.rsp_bytes = response.bytes;
  assign colorless.rsp_granted = response.granted;
  assign colorless.rsp_bytes = response.bytes;
  assign surplus.rsp_granted = response.granted;
  assign surplus.rsp_bytes = response.bytes;

endmodule
