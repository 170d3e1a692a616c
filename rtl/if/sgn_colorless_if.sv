// Alloc-IDs whose word a colorless grant updated in the running job, looked up by the write-back.
interface sgn_colorless_if;
  import sgn_pkg::*;

  logic [LOCAL_W-1:0] query_local;
  logic query_hit;  // answers the query_local of the cycle before

  modport colorless(input query_local, output query_hit);
  modport surplus(output query_local, input query_hit);
  modport monitor(input query_local, query_hit);
endinterface
