// Joins the allocation requests of the job passes onto the one ledger channel.
module sgn_alloc_mux
  import sgn_pkg::*;
(
    sgn_alloc_if.ledger guaranteed,
    sgn_alloc_if.ledger windows,
    sgn_alloc_if.ledger colorless,
    sgn_alloc_if.ledger surplus,
    sgn_alloc_if.client ledger
);

  // The passes of a job run one after another and each ends only once its last response is back,
  // so at most one client drives a request and every response belongs to that client.
  logic [3:0] valid;

  assign valid = {surplus.req_valid, colorless.req_valid, windows.req_valid, guaranteed.req_valid};

  assign ledger.req_valid = |valid;
  assign ledger.kind = guaranteed.req_valid ? guaranteed.kind : windows.req_valid ? windows.kind :
      colorless.req_valid ? colorless.kind : surplus.kind;
  assign ledger.local_index = guaranteed.req_valid ? guaranteed.local_index :
      windows.req_valid ? windows.local_index : colorless.req_valid ? colorless.local_index :
      surplus.local_index;
  assign ledger.onu_id = guaranteed.req_valid ? guaranteed.onu_id : windows.req_valid ? windows.onu_id :
      colorless.req_valid ? colorless.onu_id : surplus.onu_id;
  assign ledger.profile = guaranteed.req_valid ? guaranteed.profile :
      windows.req_valid ? windows.profile : colorless.req_valid ? colorless.profile : surplus.profile;
  assign ledger.bytes = guaranteed.req_valid ? guaranteed.bytes : windows.req_valid ? windows.bytes :
      colorless.req_valid ? colorless.bytes : surplus.bytes;
  assign ledger.report = guaranteed.req_valid ? guaranteed.report : windows.req_valid ? windows.report :
      colorless.req_valid ? colorless.report : surplus.report;
  assign ledger.whole = guaranteed.req_valid ? guaranteed.whole : windows.req_valid ? windows.whole :
      colorless.req_valid ? colorless.whole : surplus.whole;

  // RESPONSES
  assign guaranteed.req_ready = ledger.req_ready;
  assign windows.req_ready = ledger.req_ready;
  assign colorless.req_ready = ledger.req_ready;
  assign surplus.req_ready = ledger.req_ready;

  assign guaranteed.rsp_valid = ledger.rsp_valid;
  assign guaranteed.rsp_granted = ledger.rsp_granted;
  assign guaranteed.rsp_bytes = ledger.rsp_bytes;
  assign windows.rsp_valid = ledger.rsp_valid;
  assign windows.rsp_granted = ledger.rsp_granted;
  assign windows.rsp_bytes = ledger.rsp_bytes;
  assign colorless.rsp_valid = ledger.rsp_valid;
  assign colorless.rsp_granted = ledger.rsp_granted;
  assign colorless.rsp_bytes = ledger.rsp_bytes;
  assign surplus.rsp_valid = ledger.rsp_valid;
  assign surplus.rsp_granted = ledger.rsp_granted;
  assign surplus.rsp_bytes = ledger.rsp_bytes;

endmodule
