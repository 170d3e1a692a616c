// Contender list layout and sizes of the surplus phase.
package sgn_sur_pkg;
  import sgn_pkg::*;

  // Every unit of the surplus phase imports the whole package and uses a part of it.
  /* verilator lint_off UNUSEDPARAM */

  // CONTENDER LIST
  localparam int unsigned LANES = SURPLUS_LANES;  // contenders per line
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned NUM_TIERS = 2;
  localparam int unsigned TIER_LINES = (ALLOCS_PER_PORT + LANES - 1) / LANES;
  localparam int unsigned LINE_W = (TIER_LINES > 1) ? $clog2(TIER_LINES) : 1;
  localparam int unsigned LINE_COUNT_W = $clog2(TIER_LINES + 1);
  localparam int unsigned LINE_ADDR_W = LINE_W + 1;  // {tier, line}
  localparam int unsigned LIST_DEPTH = NUM_TIERS * (1 << LINE_W);
  localparam int unsigned COUNT_W = LOCAL_W + 1;  // contenders or visits of a job, 0 to 512
  localparam int unsigned ROUND_W = COUNT_W + LANE_W;  // a count rounded up to whole lines
  localparam int unsigned EARLY_CLEAR_VISITS = ALLOCS_PER_PORT / 4;

  typedef enum logic {
    TIER_NA = 1'b0,
    TIER_BE = 1'b1
  } tier_e;

  typedef struct packed {
    logic [LOCAL_W-1:0] local_index;
    logic [ONU_W-1:0] onu_id;
    logic [PROFILE_W-1:0] profile;
    logic reporting;
    logic opener;  // first contender of its ONU in the tier, carries the burst overhead
    logic policed;  // SI_MIN above 1, so surplus makes it ineligible
    logic [WEIGHT_W-1:0] weight;
    logic [BYTES_W-1:0] demand;
  } lane_t;

  typedef lane_t [LANES-1:0] line_t;
  typedef logic [LANES-1:0][BYTES_W-1:0] received_line_t;

  localparam int unsigned LINE_DATA_W = $bits(line_t);
  localparam int unsigned RECEIVED_W = $bits(received_line_t);

  // Lane fields that travel with a share to the ledger request
  typedef struct packed {
    logic [LOCAL_W-1:0] local_index;
    logic [ONU_W-1:0] onu_id;
    logic [PROFILE_W-1:0] profile;
    logic reporting;
    logic policed;
  } lane_tag_t;

  // VISIT RECORD
  // The part of a visit that the write-back needs, kept in visit order with the whole word.
  typedef struct packed {
    logic [LOCAL_W-1:0] local_index;
    service_e service;
    logic contender;
    logic [SI_W-1:0] si_min;
    logic [BYTES_W-1:0] granted;  // guaranteed bytes
    alloc_word_t word;
  } record_t;

  localparam int unsigned RECORD_W = $bits(record_t);

  // WATER-FILL
  localparam int unsigned CEILING_W = 18;
  localparam logic [CEILING_W-1:0] CEILING_MAX = '1;
  localparam int unsigned STEP_BITS = SURPLUS_STEP_BITS;  // ceiling bits settled per sweep
  localparam int unsigned CANDIDATES = 1 << STEP_BITS;
  localparam int unsigned SWEEPS = CEILING_W / STEP_BITS;
  localparam int unsigned SWEEP_W = $clog2(SWEEPS + 1);
  localparam int unsigned PRODUCT_W = CEILING_W + WEIGHT_W;
  localparam int unsigned COST_W = OVERHEAD_W + 1;
  localparam int unsigned TERM_W = BYTES_W + 1;  // share and its cost
  localparam int unsigned TOTAL_W = TERM_W + COUNT_W;

  typedef logic [CANDIDATES-1:0][TOTAL_W-1:0] totals_t;

  // Every share equals its demand once C x w reaches it, which takes C of at least
  // 2^(bits(d) - bits(w) + 1). The search then only needs the ceiling bits below that span.
  function automatic logic [SWEEP_W-1:0] sweeps_for(input logic [BYTES_W-1:0] demand,
                                                    input logic [WEIGHT_W-1:0] weight);
    int unsigned demand_bits;
    int unsigned weight_bits;
    int unsigned span;
    logic [SWEEP_W-1:0] sweeps;
    demand_bits = 0;
    weight_bits = 0;
    for (int unsigned bit_index = 0; bit_index < BYTES_W; bit_index++) begin
      if (demand[bit_index]) demand_bits = bit_index + 1;
    end
    for (int unsigned bit_index = 0; bit_index < WEIGHT_W; bit_index++) begin
      if (weight[bit_index]) weight_bits = bit_index + 1;
    end
    span   = (demand_bits + 1 > weight_bits) ? demand_bits + 1 - weight_bits : 0;
    sweeps = 1;
    for (int unsigned sweep = 1; sweep < SWEEPS; sweep++) begin
      if (span > sweep * STEP_BITS) sweeps = SWEEP_W'(sweep + 1);
    end
    return sweeps;
  endfunction

  // HELPERS
  function automatic tier_e tier_of(input service_e service);
    return (service == SVC_BEST_EFFORT) ? TIER_BE : TIER_NA;
  endfunction

  function automatic map_e nonzero_map(input tier_e tier);
    return (tier == TIER_BE) ? MAP_NONZERO_BE : MAP_NONZERO_NA;
  endfunction

  function automatic map_e eligible_map(input tier_e tier);
    return (tier == TIER_BE) ? MAP_ELIGIBLE_BE : MAP_ELIGIBLE_NA;
  endfunction

  // Nonzero and eligible bits of every tier that is not the Alloc-ID's own
  function automatic map_mask_t other_maps_of(input service_e service);
    map_mask_t non_assured;
    map_mask_t best_effort;
    non_assured = map_mask_t'(1) << MAP_NONZERO_NA | map_mask_t'(1) << MAP_ELIGIBLE_NA;
    best_effort = map_mask_t'(1) << MAP_NONZERO_BE | map_mask_t'(1) << MAP_ELIGIBLE_BE;
    case (service)
      SVC_NON_ASSURED: return best_effort;
      SVC_BEST_EFFORT: return non_assured;
      default: return non_assured | best_effort;
    endcase
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
