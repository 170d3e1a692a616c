// Surplus phase with the water-fill of both tiers, the leftover pass and the write-back.
module sgn_sur
  import sgn_pkg::*;
  import sgn_sur_pkg::*;
(
    input logic clk,
    input logic rst_n,
    sgn_cfg_if.user cfg,
    sgn_job_if.surplus job,
    sgn_visit_if.sink visit,
    sgn_ledger_if.reader ledger,
    sgn_ctx_if.client ctx,
    sgn_colorless_if.surplus colorless,
    sgn_alloc_if.client alloc,
    sgn_bitmap_if.source bits,
    sgn_insert_if.source insert
);

  // A job with 512 visits, all contenders of one overloaded tier, takes about 1,950 cycles from
  // colorless_done to passes_done when the search needs five sweeps: 380 for the sweeps of 64 lines
  // through a 12-cycle pipeline, 520 for the final pass, 530 for the leftover pass and 515 for the
  // write-back. The bitmap clears run under the sweeps. A sixth sweep, needed when a demand is 2^15
  // or more against a weight of 1, adds 76 cycles.

  typedef enum logic [3:0] {
    PHASE_IDLE,
    PHASE_COLLECT,
    PHASE_FLUSH_NA,
    PHASE_FLUSH_BE,
    PHASE_TIER,
    PHASE_SEARCH,
    PHASE_SHARE_GO,
    PHASE_SHARE,
    PHASE_LEFTOVER_GO,
    PHASE_LEFTOVER,
    PHASE_WRITE_GO,
    PHASE_WRITE
  } phase_e;

  // CLOCK GATE
  phase_e phase;
  logic   push_valid;
  logic   grants_done;
  logic   passes_done;
  logic   gate_enable;
  logic   gated_clk;

  assign gate_enable = !rst_n || job.start || visit.valid || push_valid || job.colorless_done ||
      passes_done || (phase != PHASE_IDLE && phase != PHASE_COLLECT);

  sgn_clock_gate u_clock_gate (
      .clk      (clk),
      .enable   (gate_enable),
      .gated_clk(gated_clk)
  );

  // JOB PARAMETERS
  logic job_accept;
  logic [PORT_W-1:0] job_port;
  logic [FRAME_W-1:0] job_frame;
  logic [BYTES_W-1:0] capacity;
  logic [BYTES_W-1:0] granule_mask;
  logic [BYTES_W-1:0] min_grant;
  logic [REPORT_BYTES_W-1:0] report_bytes;
  logic [NUM_PROFILES-1:0][OVERHEAD_W-1:0] overhead;
  logic [NUM_TIERS-1:0][LOCAL_W-1:0] job_pointer;

  // Round-robin pointers of the leftover pass, per port and tier
  logic [NUM_PORTS-1:0][NUM_TIERS-1:0][LOCAL_W-1:0] pointers;

  assign job_accept = job.start && (phase == PHASE_IDLE);

  always_ff @(posedge gated_clk) begin
    if (job_accept) begin
      job_port <= job.port;
      job_frame <= job.list_frame;
      capacity <= cfg.port_cfg[job.port].capacity;
      granule_mask <= BYTES_W'((1 << cfg.port_cfg[job.port].granule_log) - 1);
      min_grant <= cfg.port_cfg[job.port].min_grant;
      report_bytes <= cfg.port_cfg[job.port].report_bytes;
      overhead <= cfg.port_cfg[job.port].overhead;
      job_pointer <= pointers[job.port];
    end
  end

  // VISIT INTAKE
  visit_t push_entry;
  tier_e push_tier;
  logic [NUM_TIERS-1:0][COUNT_W-1:0] contenders;
  logic [NUM_TIERS-1:0][COUNT_W-1:0] before_pointer;
  logic [NUM_TIERS-1:0][SWEEP_W-1:0] tier_sweeps;
  logic [SWEEP_W-1:0] push_sweeps;
  logic [COUNT_W-1:0] visit_count;
  logic [NUM_TIERS-1:0][NUM_ONUS-1:0] onu_seen;
  logic [NUM_TIERS-1:0][NUM_ONUS-1:0] onu_shared;  // more than one contender in the tier
  line_t [NUM_TIERS-1:0] assembly;
  lane_t push_lane;
  logic [LANE_W-1:0] push_lane_index;
  logic push_contender;
  logic push_line_full;
  line_t push_line;

  assign visit.ready = (phase == PHASE_COLLECT) && rst_n;

  always_ff @(posedge gated_clk) begin
    if (!rst_n) push_valid <= 1'b0;
    else push_valid <= visit.valid && visit.ready;
  end

  always_ff @(posedge gated_clk) begin
    if (visit.valid && visit.ready) push_entry <= visit.entry;
  end

  assign push_tier = tier_of(push_entry.service);
  assign push_contender = push_valid && push_entry.contender;
  assign push_lane_index = LANE_W'(contenders[push_tier]);
  assign push_line_full = push_contender && push_lane_index == LANE_W'(LANES - 1);

  assign push_lane = '{
          local_index: push_entry.local_index,
          onu_id: push_entry.onu_id,
          profile: push_entry.profile,
          reporting: push_entry.reporting,
          opener: !onu_seen[push_tier][ONU_IDX_W'(push_entry.onu_id)],
          policed: push_entry.si_min > SI_W'(1),
          weight: push_entry.weight,
          demand: push_entry.demand
      };

  always_comb begin
    push_line = assembly[push_tier];
    push_line[push_lane_index] = push_lane;
  end

  assign push_sweeps = sweeps_for(push_entry.demand, push_entry.weight);

  always_ff @(posedge gated_clk) begin
    if (!rst_n || job_accept) begin
      contenders <= '0;
      before_pointer <= '0;
      tier_sweeps <= '0;
      visit_count <= '0;
      onu_seen <= '0;
      onu_shared <= '0;
    end else if (push_valid) begin
      visit_count <= visit_count + 1'b1;
      if (push_entry.contender) begin
        contenders[push_tier] <= contenders[push_tier] + 1'b1;
        if (push_entry.local_index < job_pointer[push_tier]) begin
          before_pointer[push_tier] <= before_pointer[push_tier] + 1'b1;
        end
        onu_seen[push_tier][ONU_IDX_W'(push_entry.onu_id)] <= 1'b1;
        if (onu_seen[push_tier][ONU_IDX_W'(push_entry.onu_id)]) begin
          onu_shared[push_tier][ONU_IDX_W'(push_entry.onu_id)] <= 1'b1;
        end
        if (push_sweeps > tier_sweeps[push_tier]) tier_sweeps[push_tier] <= push_sweeps;
      end
    end
  end

  always_ff @(posedge gated_clk) begin
    if (push_contender) assembly[push_tier][push_lane_index] <= push_lane;
  end

  // PHASE CONTROL
  tier_e tier;
  logic [NUM_TIERS-1:0] tier_open;
  logic overloaded_na;
  logic [BYTES_W-1:0] room;
  logic [NUM_TIERS-1:0][COUNT_W-1:0] start_position;
  logic search_start;
  logic share_start;
  logic leftover_start;
  logic write_start;
  logic clear_start;
  logic swept;

  logic fill_busy;
  logic search_done;
  logic fill_overloaded;
  logic [CEILING_W-1:0] ceiling;
  logic [TOTAL_W-1:0] ceiling_total;
  logic pass_busy;
  logic pass_done;
  logic pointer_valid;
  logic shortfall;
  logic [NUM_TIERS-1:0] tier_short;
  logic [LOCAL_W-1:0] pointer;
  logic clear_busy;
  logic write_busy;
  logic write_done;

  // Best effort gets nothing in a job whose non-assured tier is in overload.
  assign tier_open[TIER_NA] = contenders[TIER_NA] != '0;
  assign tier_open[TIER_BE] = contenders[TIER_BE] != '0 && !overloaded_na;

  for (genvar index = 0; index < NUM_TIERS; index++) begin : g_start
    assign start_position[index] = (before_pointer[index] == contenders[index]) ?
        '0 : before_pointer[index];
  end

  assign search_start = (phase == PHASE_TIER) && tier_open[tier];
  assign share_start = phase == PHASE_SHARE_GO;
  assign leftover_start = (phase == PHASE_LEFTOVER_GO) && tier_open[tier] && tier_short[tier];
  assign write_start = (phase == PHASE_WRITE_GO) && !clear_busy;

  // Large jobs clear the other tiers' bits during the search, so that the write-back takes one
  // cycle per Alloc-ID. Small jobs skip that extra read of every visit record.
  assign swept = visit_count > COUNT_W'(EARLY_CLEAR_VISITS);
  assign clear_start = phase == PHASE_FLUSH_NA && swept;

  always_ff @(posedge gated_clk) begin
    if (!rst_n) begin
      phase <= PHASE_IDLE;
      tier <= TIER_NA;
      overloaded_na <= 1'b0;
      tier_short <= '0;
      grants_done <= 1'b0;
      passes_done <= 1'b0;
    end else begin
      grants_done <= 1'b0;
      passes_done <= 1'b0;

      case (phase)
        PHASE_IDLE: begin
          if (job_accept) begin
            phase <= PHASE_COLLECT;
            overloaded_na <= 1'b0;
            tier_short <= '0;
          end
        end

        PHASE_COLLECT: begin
          if (job.colorless_done) phase <= PHASE_FLUSH_NA;
        end

        PHASE_FLUSH_NA: phase <= PHASE_FLUSH_BE;

        PHASE_FLUSH_BE: begin
          phase <= PHASE_TIER;
          tier  <= TIER_NA;
        end

        PHASE_TIER: begin
          if (tier_open[tier]) begin
            phase <= PHASE_SEARCH;
          end else if (tier == TIER_NA) begin
            tier <= TIER_BE;
          end else begin
            phase <= PHASE_LEFTOVER_GO;
            tier  <= TIER_NA;
          end
        end

        PHASE_SEARCH: begin
          if (search_done) begin
            phase <= PHASE_SHARE_GO;
            if (tier == TIER_NA) overloaded_na <= fill_overloaded;
          end
        end

        PHASE_SHARE_GO: begin
          if (share_start) phase <= PHASE_SHARE;
        end

        PHASE_SHARE: begin
          if (pass_done) begin
            tier_short[tier] <= shortfall;
            if (tier == TIER_NA) begin
              phase <= PHASE_TIER;
              tier  <= TIER_BE;
            end else begin
              phase <= PHASE_LEFTOVER_GO;
              tier  <= TIER_NA;
            end
          end
        end

        PHASE_LEFTOVER_GO: begin
          if (leftover_start) begin
            phase <= PHASE_LEFTOVER;
          end else if (tier == TIER_NA) begin
            tier <= TIER_BE;
          end else begin
            phase <= PHASE_WRITE_GO;
            grants_done <= 1'b1;
          end
        end

        PHASE_LEFTOVER: begin
          if (pass_done) begin
            if (tier == TIER_NA) begin
              phase <= PHASE_LEFTOVER_GO;
              tier  <= TIER_BE;
            end else begin
              phase <= PHASE_WRITE_GO;
              grants_done <= 1'b1;
            end
          end
        end

        PHASE_WRITE_GO: begin
          if (write_start) phase <= PHASE_WRITE;
        end

        PHASE_WRITE: begin
          if (write_done) begin
            phase <= PHASE_IDLE;
            passes_done <= 1'b1;
          end
        end

        /* verilator coverage_off */  // unreachable, the state is reset and loaded with named states only
        default: phase <= PHASE_IDLE;
        /* verilator coverage_on */
      endcase
    end
  end

  // Every pass has its answers when it ends, so the ledger is final as the write-back starts, and
  // the seal runs beside it.
  assign job.grants_done = grants_done && rst_n;
  assign job.passes_done = passes_done && rst_n;

  // The ledger has answered every earlier request when a tier starts, so its used bytes are final.
  always_ff @(posedge gated_clk) begin
    if (phase == PHASE_TIER) room <= capacity - ledger.used;
  end

  always_ff @(posedge gated_clk) begin
    if (!rst_n) begin
      pointers <= '0;
    end else if (pointer_valid) begin
      pointers[job_port][tier] <= pointer;
    end
  end

  // CONTENDER LIST
  logic list_enable;
  logic list_write;
  logic [LINE_ADDR_W-1:0] list_addr;
  line_t list_wdata;
  line_t list_rdata;
  logic fill_read;
  logic fill_read_share;
  logic [LINE_ADDR_W-1:0] fill_read_addr;
  logic pass_read;
  logic [LINE_ADDR_W-1:0] pass_read_addr;
  logic flush_write;
  tier_e flush_tier;

  assign flush_tier = (phase == PHASE_FLUSH_BE) ? TIER_BE : TIER_NA;
  assign flush_write = (phase == PHASE_FLUSH_NA || phase == PHASE_FLUSH_BE) &&
      LANE_W'(contenders[flush_tier]) != '0;

  always_comb begin
    list_write = 1'b1;
    list_wdata = push_line;
    list_addr  = {push_tier, LINE_W'(ROUND_W'(contenders[push_tier]) >> LANE_W)};
    if (flush_write) begin
      list_wdata = assembly[flush_tier];
      list_addr  = {flush_tier, LINE_W'(ROUND_W'(contenders[flush_tier]) >> LANE_W)};
    end else if (fill_read) begin
      list_write = 1'b0;
      list_addr  = fill_read_addr;
    end else if (pass_read) begin
      list_write = 1'b0;
      list_addr  = pass_read_addr;
    end
  end

  assign list_enable = push_line_full || flush_write || fill_read || pass_read;

  sgn_ram_sp #(
      .DEPTH(LIST_DEPTH),
      .WIDTH(LINE_DATA_W)
  ) u_list_ram (
      .clk   (gated_clk),
      .enable(list_enable),
      .write (list_write),
      .addr  (list_addr),
      .wdata (list_wdata),
      .rdata (list_rdata)
  );

  // RECEIVED BYTES
  logic received_write;
  logic [LINE_ADDR_W-1:0] received_write_addr;
  received_line_t received_wdata;
  received_line_t received_rdata;
  logic write_received_read;
  logic [LINE_ADDR_W-1:0] write_received_addr;

  sgn_ram_1r1w #(
      .DEPTH(LIST_DEPTH),
      .WIDTH(RECEIVED_W)
  ) u_received_ram (
      .clk         (gated_clk),
      .read_enable (pass_read || write_received_read),
      .read_addr   (pass_read ? pass_read_addr : write_received_addr),
      .read_data   (received_rdata),
      .write_enable(received_write),
      .write_addr  (received_write_addr),
      .write_data  (received_wdata)
  );

  // VISIT RECORDS
  // The first visits of a job are also kept in flops, so a job with few visits leaves the RAM
  // alone.
  localparam int unsigned HELD_VISITS = (ALLOCS_PER_PORT < 32) ? ALLOCS_PER_PORT : 32;

  record_t push_record;
  record_t record_rdata;
  logic record_read;
  logic [LOCAL_W-1:0] record_read_addr;

  assign push_record = '{
          local_index: push_entry.local_index,
          service: push_entry.service,
          contender: push_entry.contender,
          si_min: push_entry.si_min,
          granted: push_entry.granted,
          word: push_entry.word
      };

  sgn_ram_front #(
      .DEPTH   (ALLOCS_PER_PORT),
      .WIDTH   (RECORD_W),
      .FRONT   (HELD_VISITS),
      .ONE_PORT(1'b1)
  ) u_record_ram (
      .clk         (gated_clk),
      .read_enable (record_read),
      .read_addr   (record_read_addr),
      .read_data   (record_rdata),
      /* verilator lint_off PINCONNECTEMPTY */
      .read_front  (),
      /* verilator lint_on PINCONNECTEMPTY */
      .write_enable(push_valid),
      .write_addr  (LOCAL_W'(visit_count)),
      .write_data  (push_record)
  );

  // WATER-FILL
  logic share_valid;
  logic share_last;
  logic [LINE_ADDR_W-1:0] share_addr;
  logic [LANES-1:0][BYTES_W-1:0] share_bytes;
  lane_tag_t [LANES-1:0] share_tags;
  logic [LANES-1:0] share_full;
  logic line_space;

  sgn_sur_fill u_fill (
      .clk          (gated_clk),
      .rst_n        (rst_n),
      .granule_mask (granule_mask),
      .min_grant    (min_grant),
      .report_bytes (report_bytes),
      .overhead     (overhead),
      .onu_present  (ledger.onu_present),
      .onu_shared   (onu_shared[tier]),
      .alloc_flagged(ledger.alloc_flagged),
      .search_start (search_start),
      .share_start  (share_start),
      .tier         (tier),
      .contenders   (contenders[tier]),
      .sweeps       (tier_sweeps[tier]),
      .room         (room),
      .busy         (fill_busy),
      .search_done  (search_done),
      .overloaded   (fill_overloaded),
      .ceiling      (ceiling),
      .ceiling_total(ceiling_total),
      .read_valid   (fill_read),
      .read_share   (fill_read_share),
      .read_addr    (fill_read_addr),
      .read_data    (list_rdata),
      .line_space   (line_space),
      .share_valid  (share_valid),
      .share_last   (share_last),
      .share_addr   (share_addr),
      .share_bytes  (share_bytes),
      .share_tags   (share_tags),
      .share_full   (share_full)
  );

  // FINAL AND LEFTOVER PASSES
  logic pass_clear_valid;
  logic [LOCAL_W-1:0] pass_clear_local;
  map_mask_t pass_clear_maps;

  sgn_sur_pass u_pass (
      .clk           (gated_clk),
      .rst_n         (rst_n),
      .final_start   (share_start),
      .leftover_start(leftover_start),
      .tier          (tier),
      .contenders    (contenders[tier]),
      .start_position(start_position[tier]),
      .busy          (pass_busy),
      .pass_done     (pass_done),
      .shortfall     (shortfall),
      .pointer_valid (pointer_valid),
      .pointer       (pointer),
      .line_issue    (fill_read_share),
      .line_space    (line_space),
      .share_valid   (share_valid),
      .share_addr    (share_addr),
      .share_bytes   (share_bytes),
      .share_tags    (share_tags),
      .share_full    (share_full),
      .read_valid    (pass_read),
      .read_addr     (pass_read_addr),
      .read_data     (list_rdata),
      .received_data (received_rdata),
      .received_write(received_write),
      .received_addr (received_write_addr),
      .received_wdata(received_wdata),
      .alloc         (alloc),
      .clear_valid   (pass_clear_valid),
      .clear_local   (pass_clear_local),
      .clear_maps    (pass_clear_maps)
  );

  // WRITE-BACK
  logic write_bits_valid;
  logic write_bits_set;
  logic [LOCAL_W-1:0] write_bits_local;
  map_mask_t write_bits_maps;

  sgn_sur_write u_write (
      .clk            (gated_clk),
      .rst_n          (rst_n),
      .port           (job_port),
      .bits_busy      (pass_clear_valid),
      .list_frame     (job_frame),
      .clear_start    (clear_start),
      .swept          (swept),
      .write_start    (write_start),
      .visits         (visit_count),
      .tier_served    (tier_open),
      .tier_contenders(contenders),
      .clear_busy     (clear_busy),
      .write_busy     (write_busy),
      .write_done     (write_done),
      .record_read    (record_read),
      .record_addr    (record_read_addr),
      .record_data    (record_rdata),
      .received_read  (write_received_read),
      .received_addr  (write_received_addr),
      .received_data  (received_rdata),
      .bits_valid     (write_bits_valid),
      .bits_set       (write_bits_set),
      .bits_local     (write_bits_local),
      .bits_maps      (write_bits_maps),
      .ctx            (ctx),
      .colorless      (colorless),
      .insert         (insert)
  );

  // BITMAPS
  // The passes clear eligible bits only after the other-tier clears have ended, and the write-back
  // starts after the passes, so one source drives the channel at a time.
  assign bits.valid = (pass_clear_valid || write_bits_valid) && rst_n;
  assign bits.set = !pass_clear_valid && write_bits_set;
  assign bits.port = job_port;
  assign bits.local_index = pass_clear_valid ? pass_clear_local : write_bits_local;
  assign bits.maps = pass_clear_valid ? pass_clear_maps : write_bits_maps;

  // Inputs this unit has no use for
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{
    job.active,
    ledger.records,
    cfg.init_done,
    cfg.sn_restart,
    cfg.ranging_restart,
    share_last,
    fill_busy,
    pass_busy,
    write_busy,
    ceiling,
    ceiling_total
  };
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
