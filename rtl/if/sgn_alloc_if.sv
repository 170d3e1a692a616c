// Allocation requests into the capacity ledger, answered in order.
interface sgn_alloc_if;
  import sgn_pkg::*;

  logic req_valid;
  logic req_ready;
  record_kind_e kind;
  logic [LOCAL_W-1:0] local_index;
  logic [ONU_W-1:0] onu_id;
  logic [PROFILE_W-1:0] profile;
  logic [BYTES_W-1:0] bytes;  // 0 asks for a poll
  logic report;  // report-field bytes are charged once per Alloc-ID and list
  logic whole;  // all or nothing, otherwise the largest fitting part

  logic rsp_valid;  // one pulse per request, in request order
  logic rsp_granted;  // allocation placed, a poll included
  logic [BYTES_W-1:0] rsp_bytes;

  modport client(
      output req_valid, kind, local_index, onu_id, profile, bytes, report, whole,
      input req_ready, rsp_valid, rsp_granted, rsp_bytes
  );
  modport ledger(
      input req_valid, kind, local_index, onu_id, profile, bytes, report, whole,
      output req_ready, rsp_valid, rsp_granted, rsp_bytes
  );
  modport monitor(
      input req_valid, kind, local_index, onu_id, profile, bytes, report, whole,
      input req_ready, rsp_valid, rsp_granted, rsp_bytes
  );
endinterface
