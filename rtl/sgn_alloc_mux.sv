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

  typedef enum logic [1:0] {
    OWNER_GUARANTEED = 2'd0,
    OWNER_WINDOWS    = 2'd1,
    OWNER_COLORLESS  = 2'd2,
    OWNER_SURPLUS    = 2'd3
  } owner_e;

  // REQUESTS
  // The passes of a job run one after another and each ends only once its last response is back,
  // so at most one client drives a request at a time.
  owner_e request_owner;
  owner_e answer_owner;

  always_comb begin
    if (guaranteed.req_valid) request_owner = OWNER_GUARANTEED;
    else if (windows.req_valid) request_owner = OWNER_WINDOWS;
    else if (colorless.req_valid) request_owner = OWNER_COLORLESS;
    else request_owner = OWNER_SURPLUS;
  end

  assign ledger.req_valid = guaranteed.req_valid || windows.req_valid || colorless.req_valid ||
      surplus.req_valid;

  always_comb begin
    unique case (request_owner)
      OWNER_GUARANTEED: begin
        ledger.kind = guaranteed.kind;
        ledger.local_index = guaranteed.local_index;
        ledger.onu_id = guaranteed.onu_id;
        ledger.profile = guaranteed.profile;
        ledger.bytes = guaranteed.bytes;
        ledger.report = guaranteed.report;
        ledger.whole = guaranteed.whole;
      end
      OWNER_WINDOWS: begin
        ledger.kind = windows.kind;
        ledger.local_index = windows.local_index;
        ledger.onu_id = windows.onu_id;
        ledger.profile = windows.profile;
        ledger.bytes = windows.bytes;
        ledger.report = windows.report;
        ledger.whole = windows.whole;
      end
      OWNER_COLORLESS: begin
        ledger.kind = colorless.kind;
        ledger.local_index = colorless.local_index;
        ledger.onu_id = colorless.onu_id;
        ledger.profile = colorless.profile;
        ledger.bytes = colorless.bytes;
        ledger.report = colorless.report;
        ledger.whole = colorless.whole;
      end
      default: begin
        ledger.kind = surplus.kind;
        ledger.local_index = surplus.local_index;
        ledger.onu_id = surplus.onu_id;
        ledger.profile = surplus.profile;
        ledger.bytes = surplus.bytes;
        ledger.report = surplus.report;
        ledger.whole = surplus.whole;
      end
    endcase
  end

  assign guaranteed.req_ready = ledger.req_ready;
  assign windows.req_ready = ledger.req_ready;
  assign colorless.req_ready = ledger.req_ready;
  assign surplus.req_ready = ledger.req_ready;

  // RESPONSES
  // Every answer in flight belongs to the client of the last accepted request, because a pass
  // starts only after the previous one has taken its last answer.
  always_ff @(posedge clk) begin
    if (!rst_n) answer_owner <= OWNER_GUARANTEED;
    else if (ledger.req_valid && ledger.req_ready) answer_owner <= request_owner;
  end

  assign guaranteed.rsp_valid = ledger.rsp_valid && (answer_owner == OWNER_GUARANTEED);
  assign windows.rsp_valid = ledger.rsp_valid && (answer_owner == OWNER_WINDOWS);
  assign colorless.rsp_valid = ledger.rsp_valid && (answer_owner == OWNER_COLORLESS);
  assign surplus.rsp_valid = ledger.rsp_valid && (answer_owner == OWNER_SURPLUS);

  assign guaranteed.rsp_granted = ledger.rsp_granted;
  assign guaranteed.rsp_bytes = ledger.rsp_bytes;
  assign windows.rsp_granted = ledger.rsp_granted;
  assign windows.rsp_bytes = ledger.rsp_bytes;
  assign colorless.rsp_granted = ledger.rsp_granted;
  assign colorless.rsp_bytes = ledger.rsp_bytes;
  assign surplus.rsp_granted = ledger.rsp_granted;
  assign surplus.rsp_bytes = ledger.rsp_bytes;

endmodule
