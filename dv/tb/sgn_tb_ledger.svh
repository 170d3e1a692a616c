// CAPACITY LEDGER
`include "sgn_grant_model.sv"

// The unit testbenches' ledger model, called the way the reference model passes its requests. The
// port is named at the seal.
class sgn_ledger extends sgn_grant_model;
  function void start(port_cfg_t cfg);
    super.start(0, cfg);
  endfunction

  function bit request(int unsigned local_index, int unsigned onu, int unsigned profile, int unsigned bytes,
                       bit report, bit whole, output int unsigned granted);
    return super.request(make_request(local_index, onu, profile, bytes, report, whole), granted);
  endfunction

  function bit window(record_kind_e kind, int unsigned size);
    int unsigned granted;
    return super.request(make_window(kind, size), granted);
  endfunction

  function void seal(int unsigned port, ref grant_record_t records_out[$]);
    this.port = port;
    void'(super.seal(records_out));
  endfunction
endclass
