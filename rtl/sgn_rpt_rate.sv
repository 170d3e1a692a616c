// Rate estimate of a usage record, with the reciprocal product split over two stages.
module sgn_rpt_rate
  import sgn_pkg::*;
  import sgn_rpt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                     in_valid,
    input logic [      ENTRY_W-1:0] in_entry,
    input logic [      BYTES_W-1:0] in_used,
    input logic [      BYTES_W-1:0] in_idle,
    input logic [      BYTES_W-1:0] in_rate,
    input logic [      BYTES_W-1:0] in_cap,
    input logic [      RECIP_W-1:0] in_recip,
    input logic [MAX_GRANULE_LOG:0] in_granule,  // granule in bytes
    input logic                     in_infer,

    output logic               out_valid,
    output logic [ENTRY_W-1:0] out_entry,
    output logic               out_counted,  // used or idle bytes present
    output logic               out_idle,     // idle bytes present
    output logic               out_infer,
    output logic [BYTES_W-1:0] out_rate,
    output logic               busy
);

  localparam int unsigned LOW_W = 8;
  localparam int unsigned HIGH_W = RECIP_W - LOW_W;
  localparam int unsigned PRODUCT_W = BYTES_W + RECIP_W;
  localparam int unsigned QUOTIENT_W = PRODUCT_W - 16;  // product >> 16
  localparam int unsigned GROW_W = BYTES_W + 2;

  logic first_valid_q;
  logic second_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_valid_q  <= 1'b0;
      second_valid_q <= 1'b0;
    end else begin
      first_valid_q  <= in_valid;
      second_valid_q <= first_valid_q;
    end
  end

  // PARTIAL PRODUCTS
  logic [ENTRY_W-1:0] first_entry_q;
  logic [BYTES_W+LOW_W-1:0] first_low_q;
  logic [BYTES_W+HIGH_W-1:0] first_high_q;
  logic [GROW_W-1:0] first_grow_q;
  logic [MAX_GRANULE_LOG:0] first_granule_q;
  logic [BYTES_W-1:0] first_cap_q;
  logic first_counted_q;
  logic first_idle_q;
  logic first_infer_q;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      first_entry_q <= in_entry;
      first_low_q <= (BYTES_W + LOW_W)'(in_used) * (BYTES_W + LOW_W)'(in_recip[LOW_W-1:0]);
      first_high_q <= (BYTES_W + HIGH_W)'(in_used) * (BYTES_W + HIGH_W)'(in_recip[RECIP_W-1:LOW_W]);
      first_grow_q <= GROW_W'(in_rate) + GROW_W'(in_rate >> 1);
      first_granule_q <= in_granule;
      first_cap_q <= in_cap;
      first_counted_q <= (in_used != '0) || (in_idle != '0);
      first_idle_q <= in_idle != '0;
      first_infer_q <= in_infer;
    end
  end

  // SUMS
  logic [ENTRY_W-1:0] second_entry_q;
  logic [QUOTIENT_W-1:0] second_quotient_q;
  // The low half of the product lies below the 2^16 scale of the reciprocals
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PRODUCT_W-1:0] product;
  /* verilator lint_on UNUSEDSIGNAL */

  assign product = PRODUCT_W'(first_low_q) + (PRODUCT_W'(first_high_q) << LOW_W);
  logic [GROW_W-1:0] second_grow_q;
  logic [BYTES_W-1:0] second_cap_q;
  logic second_counted_q;
  logic second_idle_q;
  logic second_infer_q;

  always_ff @(posedge clk) begin
    if (first_valid_q) begin
      second_entry_q <= first_entry_q;
      second_quotient_q <= product[PRODUCT_W-1:16];
      second_grow_q <= first_grow_q + GROW_W'(first_granule_q);
      second_cap_q <= first_cap_q;
      second_counted_q <= first_counted_q;
      second_idle_q <= first_idle_q;
      second_infer_q <= first_infer_q;
    end
  end

  // CAP
  // Idle fill shows that the allocation exceeded the arrivals, so the used bytes over the loop
  // delay replace the estimate. A full burst grows it by half plus one granule.
  logic [GROW_W-1:0] candidate;

  always_comb begin
    if (second_idle_q) candidate = GROW_W'(second_quotient_q);
    else candidate = second_grow_q;
    out_rate = (candidate > GROW_W'(second_cap_q)) ? second_cap_q : BYTES_W'(candidate);
  end

  assign out_valid = second_valid_q;
  assign out_entry = second_entry_q;
  assign out_counted = second_counted_q;
  assign out_idle = second_idle_q;
  assign out_infer = second_infer_q;
  assign busy = first_valid_q || second_valid_q;

endmodule
