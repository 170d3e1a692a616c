// Water-fill of one surplus tier, which searches the ceiling and then sends the shares at it.
module sgn_sur_fill
  import sgn_pkg::*;
  import sgn_sur_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // SETTINGS
    input logic [        BYTES_W-1:0]                 granule_mask,
    input logic [        BYTES_W-1:0]                 min_grant,
    input logic [ REPORT_BYTES_W-1:0]                 report_bytes,
    input logic [   NUM_PROFILES-1:0][OVERHEAD_W-1:0] overhead,
    input logic [       NUM_ONUS-1:0]                 onu_present,
    input logic [       NUM_ONUS-1:0]                 onu_shared,
    input logic [ALLOCS_PER_PORT-1:0]                 alloc_flagged,

    // TIER
    input  logic                  search_start,
    input  logic                  share_start,
    input  tier_e                 tier,
    input  logic  [  COUNT_W-1:0] contenders,
    input  logic  [  SWEEP_W-1:0] sweeps,
    input  logic  [  BYTES_W-1:0] room,
    output logic                  busy,
    output logic                  search_done,
    output logic                  overloaded,
    output logic  [CEILING_W-1:0] ceiling,
    output logic  [  TOTAL_W-1:0] ceiling_total,

    // LIST READS
    output logic                    read_valid,
    output logic                    read_share,
    output logic  [LINE_ADDR_W-1:0] read_addr,
    input  line_t                   read_data,
    input  logic                    line_space,

    // SHARE LINES
    output logic                                     share_valid,
    output logic                                     share_last,
    output logic      [LINE_ADDR_W-1:0]              share_addr,
    output logic      [      LANES-1:0][BYTES_W-1:0] share_bytes,
    output lane_tag_t [      LANES-1:0]              share_tags,
    output logic      [      LANES-1:0]              share_full
);

  localparam int unsigned MULTIPLE_W = WEIGHT_W + STEP_BITS;
  localparam int unsigned PAIR_W = TERM_W + 1;
  localparam int unsigned QUAD_W = TERM_W + 2;
  localparam int unsigned LINE_SUM_W = TERM_W + 3;

  typedef enum logic [1:0] {
    FILL_IDLE,
    FILL_SEARCH,
    FILL_DECIDE,
    FILL_SHARE
  } fill_state_e;

  // A product at or above 2^18 exceeds every demand, so it is kept as one flag above the low bits.
  localparam int unsigned CAP_W = BYTES_W + 1;

  typedef logic [CANDIDATES-1:0][CAP_W-1:0] caps_t;

  function automatic logic [CAP_W-1:0] clipped(input logic [PRODUCT_W-1:0] product);
    return {|product[PRODUCT_W-1:BYTES_W], product[BYTES_W-1:0]};
  endfunction
  typedef logic [CANDIDATES-1:0][BYTES_W-1:0] shares_t;

  // CONTROL
  fill_state_e fill_state;
  logic [LINE_COUNT_W-1:0] line_total;
  logic [LINE_COUNT_W-1:0] issue_line;
  logic issuing;
  logic issue_last;
  logic [SWEEP_W-1:0] sweeps_left;
  logic first_sweep;
  logic [CEILING_W-1:0] prefix;
  logic [$clog2(CEILING_W)-1:0] shift;
  logic [ROUND_W-1:0] lane_room;
  logic [LANES-1:0] issue_mask;
  logic sum_valid;
  logic sum_last;
  totals_t totals;
  logic [CANDIDATES-1:0] feasible;
  logic [STEP_BITS-1:0] step;

  assign line_total = LINE_COUNT_W'((ROUND_W'(contenders) + ROUND_W'(LANES - 1)) >> LANE_W);
  assign issue_last = issue_line == line_total - 1'b1;
  assign shift = $clog2(CEILING_W)'(STEP_BITS * int'(sweeps_left));

  always_comb begin
    read_valid = 1'b0;
    if (issuing) begin
      read_valid = (fill_state == FILL_SEARCH) || line_space;
    end
  end

  assign read_share = read_valid && (fill_state == FILL_SHARE);
  assign read_addr = {tier, LINE_W'(issue_line)};
  assign busy = fill_state != FILL_IDLE;

  // Lanes past the last contender hold stale data and count as empty.
  assign lane_room = ROUND_W'(contenders) - (ROUND_W'(issue_line) << LANE_W);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_issue_mask
    assign issue_mask[lane] = lane_room > ROUND_W'(lane);
  end

  // The highest feasible candidate settles the next bits, because the total grows with the ceiling.
  always_comb begin
    for (int candidate = 0; candidate < int'(CANDIDATES); candidate++) begin
      feasible[candidate] = totals[candidate] <= TOTAL_W'(room);
    end

    step = '0;
    for (int candidate = 1; candidate < int'(CANDIDATES); candidate++) begin
      if (feasible[candidate]) step = STEP_BITS'(candidate);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_state <= FILL_IDLE;
      issuing <= 1'b0;
      issue_line <= '0;
      sweeps_left <= '0;
      first_sweep <= 1'b0;
      prefix <= '0;
      search_done <= 1'b0;
      overloaded <= 1'b0;
      ceiling <= '0;
      ceiling_total <= '0;
    end else begin
      search_done <= 1'b0;

      if (read_valid) begin
        issue_line <= issue_line + 1'b1;
        if (issue_last) issuing <= 1'b0;
      end

      case (fill_state)
        FILL_IDLE: begin
          if (search_start) begin
            fill_state <= FILL_SEARCH;
            issuing <= 1'b1;
            issue_line <= '0;
            sweeps_left <= sweeps - 1'b1;
            first_sweep <= 1'b1;
            prefix <= '0;
            overloaded <= 1'b0;
            ceiling_total <= '0;
          end else if (share_start) begin
            fill_state <= FILL_SHARE;
            issuing <= 1'b1;
            issue_line <= '0;
            first_sweep <= 1'b0;
            prefix <= ceiling;
          end
        end

        FILL_SEARCH: begin
          if (sum_valid && sum_last) fill_state <= FILL_DECIDE;
        end

        FILL_DECIDE: begin
          if (first_sweep && feasible[0]) begin
            fill_state <= FILL_IDLE;
            search_done <= 1'b1;
            ceiling <= CEILING_MAX;
            ceiling_total <= totals[0];
          end else begin
            if (step != '0) ceiling_total <= totals[step];
            overloaded <= 1'b1;
            first_sweep <= 1'b0;
            prefix <= prefix | (CEILING_W'(step) << shift);
            if (sweeps_left == '0) begin
              fill_state <= FILL_IDLE;
              search_done <= 1'b1;
              ceiling <= prefix | (CEILING_W'(step) << shift);
            end else begin
              fill_state <= FILL_SEARCH;
              sweeps_left <= sweeps_left - 1'b1;
              issuing <= 1'b1;
              issue_line <= '0;
            end
          end
        end

        FILL_SHARE: begin
          if (share_valid && share_last) fill_state <= FILL_IDLE;
        end

        /* verilator coverage_off */  // unreachable, the state is reset and loaded with named states only
        default: fill_state <= FILL_IDLE;
        /* verilator coverage_on */
      endcase
    end
  end

  // PIPELINE VALIDS
  localparam int unsigned STAGES = 11;

  logic [STAGES-1:0] stage_valid;
  logic [STAGES-1:0] stage_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
      stage_last  <= '0;
    end else begin
      stage_valid <= {stage_valid[STAGES-2:0], read_valid};
      stage_last  <= {stage_last[STAGES-2:0], read_valid && issue_last};
    end
  end

  // LINE CAPTURE
  // The list RAM holds its read data for one cycle only.
  line_t line_lanes;
  logic [LANES-1:0] line_mask;
  logic [LINE_ADDR_W-1:0] line_addr;
  logic [LANES-1:0] read_mask;
  logic [LINE_ADDR_W-1:0] read_addr_q;

  always_ff @(posedge clk) begin
    read_mask   <= issue_mask;
    read_addr_q <= read_addr;
  end

  always_ff @(posedge clk) begin
    line_lanes <= read_data;
    line_mask  <= read_mask;
    line_addr  <= read_addr_q;
  end

  // MULTIPLY AND LOOK UP
  logic [CEILING_W-1:0] base;
  logic [LANES-1:0][PRODUCT_W-1:0] product;
  logic [LANES-1:0][CANDIDATES-1:1][MULTIPLE_W-1:0] multiple;
  logic [LANES-1:0] charge_overhead;
  logic [LANES-1:0] hold_overhead;
  logic [LANES-1:0] charge_report;
  logic [LANES-1:0][PROFILE_W-1:0] product_profile;
  logic [LANES-1:0][BYTES_W-1:0] product_demand;
  logic [LANES-1:0] product_mask;
  lane_tag_t [LANES-1:0] product_tags;
  logic [LINE_ADDR_W-1:0] product_addr;

  assign base = first_sweep ? CEILING_MAX : prefix;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < int'(LANES); lane++) begin
      product[lane] <= PRODUCT_W'(base) * PRODUCT_W'(line_lanes[lane].weight);
      for (int candidate = 1; candidate < int'(CANDIDATES); candidate++) begin
        multiple[lane][candidate] <= MULTIPLE_W'(line_lanes[lane].weight) * MULTIPLE_W'(candidate);
      end
      charge_overhead[lane] <= line_lanes[lane].opener &&
          !onu_present[ONU_IDX_W'(line_lanes[lane].onu_id)];
      hold_overhead[lane] <= onu_shared[ONU_IDX_W'(line_lanes[lane].onu_id)];
      charge_report[lane] <= line_lanes[lane].reporting &&
          !alloc_flagged[line_lanes[lane].local_index];
      product_profile[lane] <= line_lanes[lane].profile;
      product_demand[lane] <= line_lanes[lane].demand;
      product_tags[lane] <= '{
          local_index: line_lanes[lane].local_index,
          onu_id: line_lanes[lane].onu_id,
          profile: line_lanes[lane].profile,
          reporting: line_lanes[lane].reporting,
          policed: line_lanes[lane].policed
      };
    end
    product_mask <= line_mask;
    product_addr <= line_addr;
  end

  // CEILINGS
  // Candidate 0 is the prefix itself, or the top ceiling in the first sweep, which tells overload.
  caps_t [LANES-1:0] cap;
  logic [LANES-1:0][COST_W-1:0] cap_cost;
  logic [LANES-1:0][OVERHEAD_W-1:0] cap_held;  // overhead counted even when the share drops
  logic [LANES-1:0][BYTES_W-1:0] cap_demand;
  logic [LANES-1:0] cap_mask;
  lane_tag_t [LANES-1:0] cap_tags;
  logic [LINE_ADDR_W-1:0] cap_addr;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < int'(LANES); lane++) begin
      cap[lane][0] <= clipped(product[lane]);
      for (int candidate = 1; candidate < int'(CANDIDATES); candidate++) begin
        cap[lane][candidate] <= clipped((first_sweep ? '0 : product[lane]) +
                                        (PRODUCT_W'(multiple[lane][candidate]) << shift));
      end
      cap_cost[lane] <= (charge_overhead[lane] ? COST_W'(overhead[product_profile[lane]]) : '0) +
          (charge_report[lane] ? COST_W'(report_bytes) : '0);
      cap_held[lane] <= (product_mask[lane] && charge_overhead[lane] && hold_overhead[lane]) ?
          overhead[product_profile[lane]] : '0;
    end
    cap_demand <= product_demand;
    cap_mask   <= product_mask;
    cap_tags   <= product_tags;
    cap_addr   <= product_addr;
  end

  // MINIMUM WITH DEMAND
  shares_t [LANES-1:0] raw;
  logic [LANES-1:0][COST_W-1:0] raw_cost;
  logic [LANES-1:0][OVERHEAD_W-1:0] raw_held;
  lane_tag_t [LANES-1:0] raw_tags;
  logic [LINE_ADDR_W-1:0] raw_addr;
  logic [LANES-1:0] raw_whole;  // share at the ceiling is the whole demand

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < int'(LANES); lane++) begin
      for (int candidate = 0; candidate < int'(CANDIDATES); candidate++) begin
        if (!cap_mask[lane]) begin
          raw[lane][candidate] <= '0;
        end else if (cap[lane][candidate] < CAP_W'(cap_demand[lane])) begin
          raw[lane][candidate] <= BYTES_W'(cap[lane][candidate]);
        end else begin
          raw[lane][candidate] <= cap_demand[lane];
        end
      end
      raw_whole[lane] <= !cap_mask[lane] || cap[lane][0] >= CAP_W'(cap_demand[lane]);
    end
    raw_cost <= cap_cost;
    raw_held <= cap_held;
    raw_tags <= cap_tags;
    raw_addr <= cap_addr;
  end

  // ROUNDING
  shares_t [LANES-1:0] rounded;
  logic [LANES-1:0][COST_W-1:0] rounded_cost;
  logic [LANES-1:0][OVERHEAD_W-1:0] rounded_held;
  lane_tag_t [LANES-1:0] rounded_tags;
  logic [LINE_ADDR_W-1:0] rounded_addr;
  logic [LANES-1:0] rounded_whole;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < int'(LANES); lane++) begin
      for (int candidate = 0; candidate < int'(CANDIDATES); candidate++) begin
        rounded[lane][candidate] <= raw[lane][candidate] & ~granule_mask;
      end
    end
    rounded_whole <= raw_whole;
    rounded_cost  <= raw_cost;
    rounded_held  <= raw_held;
    rounded_tags  <= raw_tags;
    rounded_addr  <= raw_addr;
  end

  // MINIMUM GRANT
  shares_t [LANES-1:0] kept;
  logic [LANES-1:0][CANDIDATES-1:0] keep;
  logic [LANES-1:0][COST_W-1:0] kept_cost;
  logic [LANES-1:0][OVERHEAD_W-1:0] kept_held;
  lane_tag_t [LANES-1:0] kept_tags;
  logic [LINE_ADDR_W-1:0] kept_addr;
  logic [LANES-1:0] kept_whole;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < int'(LANES); lane++) begin
      for (int candidate = 0; candidate < int'(CANDIDATES); candidate++) begin
        keep[lane][candidate] <= rounded[lane][candidate] != '0 &&
            rounded[lane][candidate] >= min_grant;
      end
    end
    kept <= rounded;
    kept_whole <= rounded_whole;
    kept_cost <= rounded_cost;
    kept_held <= rounded_held;
    kept_tags <= rounded_tags;
    kept_addr <= rounded_addr;
  end

  // TERMS
  // A dropped share drops the cost it carries, except the overhead of an ONU with other contenders
  // in the tier. One of those can still open the burst, and the ledger then charges it the overhead.
  // A lane is full when its request is its demand, or when there is nothing to ask for, so the
  // leftover pass has nothing to offer it.
  logic [LANES-1:0][CANDIDATES-1:0][TERM_W-1:0] term;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < int'(LANES); lane++) begin
      for (int candidate = 0; candidate < int'(CANDIDATES); candidate++) begin
        term[lane][candidate] <= keep[lane][candidate] ?
            TERM_W'(kept[lane][candidate]) + TERM_W'(kept_cost[lane]) : TERM_W'(kept_held[lane]);
      end
      share_bytes[lane] <= keep[lane][0] ? kept[lane][0] : '0;
      share_full[lane]  <= kept_whole[lane] && (keep[lane][0] || kept[lane][0] == '0);
    end
    share_tags <= kept_tags;
    share_addr <= kept_addr;
  end

  assign share_valid = stage_valid[7] && (fill_state == FILL_SHARE);
  assign share_last  = stage_last[7];

  // LANE SUMS
  // The tree has three adder stages for eight lanes. A layout size with fewer lanes sums zeros in
  // the lanes it lacks, which keeps the pipeline depth.
  localparam int unsigned TREE_LANES = 8;

  logic [TREE_LANES-1:0][CANDIDATES-1:0][TERM_W-1:0] tree_term;
  logic [CANDIDATES-1:0][TREE_LANES/2-1:0][PAIR_W-1:0] pair_sum;
  logic [CANDIDATES-1:0][TREE_LANES/4-1:0][QUAD_W-1:0] quad_sum;
  logic [CANDIDATES-1:0][LINE_SUM_W-1:0] line_sum;

  for (genvar lane = 0; lane < TREE_LANES; lane++) begin : g_tree_term
    if (lane < LANES) begin : g_lane
      assign tree_term[lane] = term[lane];
    end else begin : g_empty
      assign tree_term[lane] = '0;
    end
  end

  always_ff @(posedge clk) begin
    for (int candidate = 0; candidate < int'(CANDIDATES); candidate++) begin
      for (int pair = 0; pair < int'(TREE_LANES / 2); pair++) begin
        pair_sum[candidate][pair] <= PAIR_W'(tree_term[2*pair][candidate]) +
            PAIR_W'(tree_term[2*pair+1][candidate]);
      end
      for (int quad = 0; quad < int'(TREE_LANES / 4); quad++) begin
        quad_sum[candidate][quad] <= QUAD_W'(pair_sum[candidate][2*quad]) +
            QUAD_W'(pair_sum[candidate][2*quad+1]);
      end
      line_sum[candidate] <= LINE_SUM_W'(quad_sum[candidate][0]) +
          LINE_SUM_W'(quad_sum[candidate][1]);
    end
  end

  // TOTALS
  assign sum_valid = stage_valid[STAGES-1] && (fill_state == FILL_SEARCH);
  assign sum_last  = stage_last[STAGES-1];

  always_ff @(posedge clk) begin
    if (fill_state == FILL_DECIDE || fill_state == FILL_IDLE) begin
      totals <= '0;
    end else if (sum_valid) begin
      for (int candidate = 0; candidate < int'(CANDIDATES); candidate++) begin
        totals[candidate] <= totals[candidate] + TOTAL_W'(line_sum[candidate]);
      end
    end
  end

endmodule
