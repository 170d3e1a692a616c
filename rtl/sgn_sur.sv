// Surplus phase: the two tiers with the water-fill, the leftover pass and the write-back.
module sgn_sur
  import sgn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    sgn_cfg_if.user cfg,
    sgn_job_if.surplus job,
    sgn_visit_if.sink visit,
    sgn_ledger_if.reader ledger,
    sgn_ctx_if.client ctx,
    sgn_alloc_if.client alloc,
    sgn_bitmap_if.source bits,
    sgn_insert_if.source insert
);

endmodule
