// Fixed-priority join of request clients onto one channel, registered both ways.
module sgn_req_mux #(
    parameter  int unsigned NUM_CLIENTS  = 2,
    parameter  int unsigned REQUEST_W    = 8,
    parameter  int unsigned RESPONSE_W   = 1,
    parameter  int unsigned ANSWER_DEPTH = 8,
    localparam int unsigned CLIENT_W     = (NUM_CLIENTS > 1) ? $clog2(NUM_CLIENTS) : 1
) (
    input logic clk,
    input logic rst_n,

    // CLIENTS
    input logic [NUM_CLIENTS-1:0] client_valid,
    output logic [NUM_CLIENTS-1:0] client_ready,
    input logic [NUM_CLIENTS-1:0][REQUEST_W-1:0] client_request,
    input logic [NUM_CLIENTS-1:0] client_answered,  // the request expects an answer
    output logic [NUM_CLIENTS-1:0] client_rsp_valid,
    output logic [RESPONSE_W-1:0] client_response,

    // CHANNEL
    output logic                  req_valid,
    input  logic                  req_ready,
    output logic [ REQUEST_W-1:0] request,
    input  logic                  rsp_valid,
    input  logic [RESPONSE_W-1:0] response
);

  localparam int unsigned ANSWER_COUNT_W = $clog2(ANSWER_DEPTH + 1);

  typedef struct packed {
    logic [REQUEST_W-1:0] request;
    logic [CLIENT_W-1:0]  owner;
    logic                 answered;
  } entry_t;

  // OWNER
  // Client 0 has the highest priority. Clients take turns, and the bound checker asserts that at
  // most one drives a request at a time, so every client can share one registered ready.
  logic [CLIENT_W-1:0] request_owner;
  entry_t incoming;
  logic accept;
  logic stage_ready;

  always_comb begin
    request_owner = CLIENT_W'(NUM_CLIENTS - 1);
    for (int client = NUM_CLIENTS - 2; client >= 0; client--) begin
      if (client_valid[client]) request_owner = CLIENT_W'(client);
    end
  end

  assign incoming = '{
          request: client_request[request_owner],
          owner: request_owner,
          answered: client_answered[request_owner]
      };
  assign accept = (|client_valid) && stage_ready;
  assign client_ready = {NUM_CLIENTS{stage_ready}};

  // SKID BUFFER
  // The head drives the channel from flops. A request taken while the head is held goes to the
  // skid entry, and ready drops only once that is full, so ready never depends on req_ready.
  logic   head_valid;
  logic   skid_valid;
  entry_t head;
  entry_t skid;
  logic   head_take;
  logic   answer_room;

  assign stage_ready = rst_n && !skid_valid;
  assign req_valid = head_valid && (answer_room || !head.answered);
  assign request = head.request;
  assign head_take = req_valid && req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_valid <= 1'b0;
      skid_valid <= 1'b0;
    end else if (!head_valid || head_take) begin
      head_valid <= skid_valid || accept;
      skid_valid <= 1'b0;
    end else if (accept) begin
      skid_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!head_valid || head_take) begin
      head <= skid_valid ? skid : incoming;
    end else if (accept) begin
      skid <= incoming;
    end
  end

  // ANSWER ORDER
  // Owners of the requests that the channel took and has not answered, oldest first.
  logic [CLIENT_W-1:0] answer_owner;
  logic answer_pending;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ANSWER_COUNT_W-1:0] answer_count;  // read by the bound checker
  /* verilator lint_on UNUSEDSIGNAL */

  sgn_fifo #(
      .DEPTH(ANSWER_DEPTH),
      .WIDTH(CLIENT_W)
  ) u_answer_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(head_take && head.answered),
      .push_ready(answer_room),
      .push_data (head.owner),
      .pop_valid (answer_pending),
      .pop_ready (rsp_valid),
      .pop_data  (answer_owner),
      .count     (answer_count)
  );

  // ANSWERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      client_rsp_valid <= '0;
    end else begin
      client_rsp_valid <= '0;
      client_rsp_valid[answer_owner] <= rsp_valid && answer_pending;
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_valid) client_response <= response;
  end

endmodule
