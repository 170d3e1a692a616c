// Ledger state of the running job, read by the surplus phase to settle tier costs.
interface sgn_ledger_if;
  import sgn_pkg::*;

  // All fields are flops and include every request answered so far.
  logic [BYTES_W-1:0] used;  // bytes charged, overheads and report fields included
  logic [RECORD_CNT_W-1:0] records;
  logic [NUM_ONUS-1:0] onu_present;  // indexed by ONU-ID
  logic [ALLOCS_PER_PORT-1:0] alloc_flagged;  // report field already charged

  modport ledger(output used, records, onu_present, alloc_flagged);
  modport reader(input used, records, onu_present, alloc_flagged);
endinterface
