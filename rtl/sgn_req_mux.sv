// Fixed-priority join of request clients onto one channel, with each answer steered to its asker.
module sgn_req_mux #(
    parameter  int unsigned NUM_CLIENTS = 2,
    parameter  int unsigned REQUEST_W   = 8,
    localparam int unsigned CLIENT_W    = (NUM_CLIENTS > 1) ? $clog2(NUM_CLIENTS) : 1
) (
    input logic clk,
    input logic rst_n,

    // CLIENTS
    input  logic [NUM_CLIENTS-1:0]                client_valid,
    output logic [NUM_CLIENTS-1:0]                client_ready,
    input  logic [NUM_CLIENTS-1:0][REQUEST_W-1:0] client_request,
    output logic [NUM_CLIENTS-1:0]                client_rsp_valid,

    // CHANNEL
    output logic                 req_valid,
    input  logic                 req_ready,
    output logic [REQUEST_W-1:0] request,
    input  logic                 rsp_valid
);

  logic [CLIENT_W-1:0] request_owner;
  logic [CLIENT_W-1:0] answer_owner;

  // REQUESTS
  // Clients take turns, and each has its last answer back before the next one starts, so at most
  // one drives a request at a time. Client 0 has the highest priority.
  always_comb begin
    request_owner = CLIENT_W'(NUM_CLIENTS - 1);
    for (int client = NUM_CLIENTS - 2; client >= 0; client--) begin
      if (client_valid[client]) request_owner = CLIENT_W'(client);
    end
  end

  assign req_valid = |client_valid;
  assign request = client_request[request_owner];
  assign client_ready = {NUM_CLIENTS{req_ready}};

  // RESPONSES
  // Every answer in flight therefore belongs to the client of the last accepted request.
  always_ff @(posedge clk) begin
    if (!rst_n) answer_owner <= '0;
    else if (req_valid && req_ready) answer_owner <= request_owner;
  end

  always_comb begin
    client_rsp_valid = '0;
    client_rsp_valid[answer_owner] = rsp_valid;
  end

endmodule
