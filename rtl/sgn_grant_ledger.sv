// Capacity ledger and per-job tables of the burst builder.
module sgn_grant_ledger
  import sgn_pkg::*;
  import sgn_grant_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // JOB
    input  logic                                       job_start,
    input  logic [         PORT_W-1:0]                 job_port,
    input  logic                                       idle,
    input  logic                                       open,
    input  logic                                       sealing,
    input  logic [      NUM_PORTS-1:0][   BYTES_W-1:0] port_capacity,
    input  logic [        BYTES_W-1:0]                 min_grant,
    input  logic [        BYTES_W-1:0]                 min_grant_up,
    input  logic [        BYTES_W-1:0]                 granule_mask,
    input  logic [ REPORT_BYTES_W-1:0]                 report_bytes,
    input  logic [   NUM_PROFILES-1:0][OVERHEAD_W-1:0] overhead,
    input  logic [   NUM_PROFILES-1:0][  OVERHEAD_W:0] overhead_report,
    output logic                                       drained,
    output logic [   RECORD_CNT_W-1:0]                 record_count,
    output logic [   RECORD_CNT_W-1:0]                 burst_count,
    output logic [ALLOCS_PER_PORT-1:0]                 alloc_flagged,
    output logic [        BYTES_W-1:0]                 used,
    output logic [       NUM_ONUS-1:0]                 onu_present,

    // WINDOWS
    output logic          [WINDOW_CNT_W-1:0] window_count,
    output window_entry_t [WINDOW_SLOTS-1:0] windows,

    // REQUESTS
    sgn_alloc_if.ledger alloc,

    // SEAL READS
    input  logic                           order_read,
    input  logic        [RECORD_IDX_W-1:0] order_index,
    output logic        [       ONU_W-1:0] order_onu,
    input  logic                           burst_read,
    input  logic        [   ONU_IDX_W-1:0] burst_slot,
    output ledger_ref_t                    burst_head,
    output logic        [RECORD_CNT_W-1:0] burst_records,
    output logic        [   PROFILE_W-1:0] burst_profile,
    input  logic                           chain_read,
    input  logic                           chain_follow,
    input  logic                           chain_linked,
    input  ledger_ref_t                    chain_index,
    output ledger_ref_t                    chain_next,
    output logic        [     LOCAL_W-1:0] chain_local,
    output logic        [     BYTES_W-1:0] chain_bytes
);

  localparam int unsigned BASE_W = OVERHEAD_W + 1;  // overhead and report field
  localparam int unsigned COST_W = BYTES_W + 1;  // overhead, report field and grant together
  localparam int unsigned VARIANTS = 4;  // bit 0 opens a burst, bit 1 charges the report field
  localparam int unsigned ORDER_DEPTH = MAX_RECORDS - LEDGER_FRONT;  // bursts past the front
  localparam int unsigned ORDER_ADDR_W = (ORDER_DEPTH > 1) ? $clog2(ORDER_DEPTH) : 1;

  typedef struct packed {
    ledger_ref_t head;
    ledger_ref_t tail;
    logic [RECORD_CNT_W-1:0] records;
    logic [PROFILE_W-1:0] profile;
  } burst_entry_t;

  localparam int unsigned BURST_ENTRY_W = $bits(burst_entry_t);

  // JOB START
  logic start;
  logic [BYTES_W-1:0] start_capacity;

  // PRESENT BITS
  logic [ALLOCS_PER_PORT-1:0] alloc_present;

  // FRONT TABLES
  // Slot n holds the n-th Alloc-ID and the n-th burst of the job. A valid bit is set with the key
  // in the decision stage, the data follow in the update stage.
  logic [LEDGER_FRONT-1:0] front_alloc_valid;
  logic [LEDGER_FRONT-1:0][LOCAL_W-1:0] front_local;
  logic [LEDGER_FRONT-1:0][BYTES_W-1:0] front_sum;
  ledger_ref_t [LEDGER_FRONT-1:0] front_next;
  logic [LEDGER_FRONT-1:0] front_burst_valid;
  logic [LEDGER_FRONT-1:0][ONU_W-1:0] front_onu;
  burst_entry_t [LEDGER_FRONT-1:0] front_entry;
  logic [RECORD_CNT_W-1:0] alloc_count;  // Alloc-IDs listed so far

  // LOOKUP STAGE
  logic accepted;
  logic lookup_valid;
  logic [LOCAL_W-1:0] lookup_local;
  logic [ONU_W-1:0] lookup_onu;
  logic [PROFILE_W-1:0] lookup_profile;
  logic [BYTES_W-1:0] lookup_bytes;
  logic lookup_report;
  logic lookup_whole;
  logic lookup_data;
  logic lookup_window;
  record_kind_e lookup_kind;

  logic [ONU_IDX_W-1:0] lookup_slot;
  logic seen_alloc;
  logic seen_onu;
  logic seen_flag;
  logic new_alloc;
  logic opens;
  logic charge_report;
  logic [$clog2(VARIANTS)-1:0] variant;
  logic poll;
  logic [BYTES_W-1:0] amount;
  logic [BYTES_W-1:0] plain_extra;
  logic [BYTES_W-1:0] opening_extra;
  logic [VARIANTS-1:0][BASE_W-1:0] variant_base;
  logic [VARIANTS-1:0][COST_W-1:0] variant_need;
  logic [VARIANTS-1:0][COST_W-1:0] variant_floor;

  logic [LEDGER_FRONT-1:0] alloc_hits;
  logic [LEDGER_FRONT-1:0] burst_hits;
  logic alloc_forward;
  logic burst_forward;
  ledger_ref_t lookup_ref;  // where a listed Alloc-ID keeps its byte sum
  logic lookup_burst_front;
  logic [FRONT_IDX_W-1:0] lookup_burst_slot;

  // DECISION STAGE
  logic decide_valid;
  logic [LOCAL_W-1:0] decide_local;
  logic [ONU_W-1:0] decide_onu;
  logic [ONU_IDX_W-1:0] decide_slot;
  logic [PROFILE_W-1:0] decide_profile;
  logic decide_report;
  logic decide_new_alloc;
  logic decide_opens;
  logic decide_poll;
  logic decide_whole;
  logic decide_data;
  logic decide_window;
  record_kind_e decide_kind;
  logic decide_amount_ok;
  logic [BYTES_W-1:0] decide_amount;
  logic [BASE_W-1:0] decide_base;
  logic [COST_W-1:0] decide_need;
  logic [COST_W-1:0] decide_floor;
  ledger_ref_t decide_ref;
  logic decide_burst_front;
  logic [FRONT_IDX_W-1:0] decide_burst_slot;

  logic [BYTES_W-1:0] room;  // capacity minus every byte charged so far
  logic [BYTES_W-1:0] capacity;
  logic [BYTES_W-1:0] used_after;
  logic [MAX_GRANULE_LOG-1:0] cut_left;  // room under one granule after a cut-down part
  logic record_room;
  logic data_granted;
  logic window_granted;
  logic [COST_W:0] need_left;
  logic [BYTES_W-1:0] base_left;  // valid where the fixed cost fits
  logic fits;
  logic floor_fits;
  logic cut;
  logic accept;
  logic granted;
  logic [BYTES_W-1:0] cut_bytes;
  logic [BYTES_W-1:0] grant_bytes;
  logic [BYTES_W-1:0] room_after;
  logic [BYTES_W-1:0] prior_bytes;
  burst_entry_t prior_entry;
  logic alloc_front_room;
  logic burst_front_room;
  ledger_ref_t new_ref;

  // UPDATE STAGE
  logic update_valid;
  logic [LOCAL_W-1:0] update_local;
  logic [ONU_W-1:0] update_onu;
  logic [ONU_IDX_W-1:0] update_slot;
  logic [PROFILE_W-1:0] update_profile;
  logic update_new_alloc;
  logic update_opens;
  logic [BYTES_W-1:0] update_bytes;
  logic [BYTES_W-1:0] update_prior;
  burst_entry_t update_entry;
  ledger_ref_t update_ref;
  logic update_burst_front;
  logic [FRONT_IDX_W-1:0] update_burst_slot;
  logic [RECORD_IDX_W-1:0] update_order;

  logic [BYTES_W-1:0] update_base;
  logic [BYTES_W-1:0] update_sum;
  burst_entry_t burst_prior;
  logic entry_write;
  burst_entry_t entry_data;
  logic link_write;
  logic order_write;
  logic bytes_lookup;
  logic entry_lookup;

  // WRITTEN STAGE
  logic written_valid;
  logic [LOCAL_W-1:0] written_local;
  logic [BYTES_W-1:0] written_sum;
  logic written_entry_valid;
  logic [ONU_IDX_W-1:0] written_slot;
  burst_entry_t written_entry;

  // SEAL READ STAGE
  logic order_from_front;
  logic order_front_read;
  logic [ONU_W-1:0] order_held_onu;
  ledger_ref_t order_held_head;
  logic [RECORD_CNT_W-1:0] order_held_records;
  logic [PROFILE_W-1:0] order_held_profile;
  logic burst_from_front;
  ledger_ref_t burst_held_head;
  logic [RECORD_CNT_W-1:0] burst_held_records;
  logic [PROFILE_W-1:0] burst_held_profile;
  ledger_ref_t chain_at;
  logic chain_from_front;
  ledger_ref_t chain_held_next;
  logic [BYTES_W-1:0] chain_held_sum;
  logic [LOCAL_W-1:0] chain_front_local;

  // RAM PORTS
  logic [BYTES_W-1:0] bytes_read_data;
  logic [BURST_ENTRY_W-1:0] entry_read_data;
  burst_entry_t entry_read;
  logic [LEDGER_REF_W-1:0] chain_read_data;
  logic [ONU_W-1:0] order_read_data;
  logic chain_ram_write;
  logic order_ram_write;

  // JOB START
  // The start and the port's capacity are decoded here rather than in the burst builder, so that
  // the job port and the configuration reach the ledger's flops with no logic outside it.
  assign start = job_start && idle;
  assign start_capacity = port_capacity[job_port];

  // ACCEPT
  // Ready comes from a flop that follows the start and drops a cycle after the open phase ends,
  // which is harmless because no pass asks once the passes are done. It is masked by the reset
  // because the flop is unknown until the first edge of a reset.
  logic open_q;

  always_ff @(posedge clk) begin
    if (!rst_n) open_q <= 1'b0;
    else open_q <= start || (open_q && open);
  end

  assign alloc.req_ready = open_q && rst_n;
  assign accepted = alloc.req_valid && alloc.req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      lookup_valid <= 1'b0;
    end else begin
      lookup_valid <= accepted;
    end
  end

  always_ff @(posedge clk) begin
    if (accepted) begin
      lookup_local   <= alloc.local_index;
      lookup_onu     <= alloc.onu_id;
      lookup_profile <= alloc.profile;
      lookup_bytes   <= alloc.bytes;
      lookup_report  <= alloc.report;
      lookup_whole   <= alloc.whole;
      lookup_data    <= alloc.kind == REC_DATA;
      lookup_window  <= alloc.kind == REC_SN_WINDOW || alloc.kind == REC_RANGING_WINDOW;
      lookup_kind    <= alloc.kind;
    end
  end

  // LOOKUP
  // The request one ahead is decided in this cycle and its present bits are not in the flops yet,
  // so its outcome is folded in here and the cost variant is picked late.
  assign lookup_slot = ONU_IDX_W'(lookup_onu);
  assign seen_alloc = alloc_present[lookup_local] || (data_granted && decide_local == lookup_local);
  assign seen_onu = onu_present[lookup_slot]
      || (data_granted && decide_opens && decide_slot == lookup_slot);
  assign seen_flag = alloc_flagged[lookup_local]
      || (data_granted && decide_report && decide_local == lookup_local);
  assign new_alloc = lookup_data && !seen_alloc;

  // An Alloc-ID already listed stays in its burst, so only a new one can open a burst. A window
  // takes the plain variant, its size whole and unrounded.
  assign opens = !seen_onu && new_alloc;
  assign charge_report = lookup_data && lookup_report && !seen_flag;
  assign variant = {charge_report, opens};

  // Cost variants
  assign poll = lookup_bytes == '0;
  assign amount = (lookup_whole || lookup_window) ? lookup_bytes : lookup_bytes & ~granule_mask;
  assign plain_extra = poll ? '0 : amount;
  assign opening_extra = poll ? min_grant : amount;

  assign variant_base[0] = '0;
  assign variant_base[1] = BASE_W'(overhead[lookup_profile]);
  assign variant_base[2] = BASE_W'(report_bytes);
  assign variant_base[3] = overhead_report[lookup_profile];

  for (genvar index = 0; index < VARIANTS; index++) begin : g_variant
    localparam bit OPENING = (index % 2) == 1;

    assign variant_need[index] = COST_W'(variant_base[index])
        + COST_W'(OPENING ? opening_extra : plain_extra);
    assign variant_floor[index] = COST_W'(variant_base[index]) + COST_W'(min_grant_up);
  end

  // Front slots
  // The keys of the front are matched against the request, and the request one ahead is folded in
  // as above. Each key appears at most once in a job, so the hits are one-hot.
  for (genvar slot = 0; slot < LEDGER_FRONT; slot++) begin : g_match
    assign alloc_hits[slot] = front_alloc_valid[slot] && front_local[slot] == lookup_local;
    assign burst_hits[slot] = front_burst_valid[slot] && ONU_IDX_W'(front_onu[slot]) == lookup_slot;
  end

  assign alloc_forward = data_granted && decide_new_alloc && decide_local == lookup_local;
  assign burst_forward = data_granted && decide_opens && decide_slot == lookup_slot;

  always_comb begin
    lookup_ref = '{front: |alloc_hits, index: '0};
    lookup_burst_front = |burst_hits;
    lookup_burst_slot = '0;
    for (int slot = 0; slot < LEDGER_FRONT; slot++) begin
      if (alloc_hits[slot]) lookup_ref.index |= LOCAL_W'(slot);
      if (burst_hits[slot]) lookup_burst_slot |= FRONT_IDX_W'(slot);
    end
    if (!lookup_ref.front) lookup_ref.index = lookup_local;

    if (alloc_forward) lookup_ref = new_ref;
    if (burst_forward) begin
      lookup_burst_front = burst_front_room;
      lookup_burst_slot  = FRONT_IDX_W'(burst_count);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      decide_valid <= 1'b0;
    end else begin
      decide_valid <= lookup_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_valid) begin
      decide_local       <= lookup_local;
      decide_onu         <= lookup_onu;
      decide_slot        <= lookup_slot;
      decide_profile     <= lookup_profile;
      decide_report      <= lookup_report;
      decide_new_alloc   <= new_alloc;
      decide_opens       <= opens;
      decide_poll        <= poll;
      decide_whole       <= lookup_whole || lookup_window;
      decide_data        <= lookup_data;
      decide_window      <= lookup_window;
      decide_kind        <= lookup_kind;
      decide_amount      <= amount;
      decide_amount_ok   <= amount >= min_grant;
      decide_base        <= variant_base[variant];
      decide_need        <= variant_need[variant];
      decide_floor       <= variant_floor[variant];
      decide_ref         <= lookup_ref;
      decide_burst_front <= lookup_burst_front;
      decide_burst_slot  <= lookup_burst_slot;
    end
  end

  // DECISION
  // One compare per candidate cost against the room register keeps back-to-back requests at one
  // per cycle. A cut-down part is the room left after the fixed cost, rounded down to the granule.
  assign need_left = (COST_W + 1)'(room) - (COST_W + 1)'(decide_need);
  assign base_left = room - BYTES_W'(decide_base);
  assign fits = !need_left[COST_W];
  assign floor_fits = COST_W'(room) >= decide_floor;
  assign cut = !decide_poll && !decide_whole && !fits;

  always_comb begin
    if (decide_poll || decide_window) begin
      accept = fits;
    end else if (decide_whole || fits) begin
      accept = decide_amount_ok && fits;
    end else begin
      accept = floor_fits;
    end
  end

  // A request of the empty-list kind is refused. A window also needs a free window slot, which a
  // job with one window of each kind always has.
  assign record_room = record_count != RECORD_CNT_W'(MAX_RECORDS);
  assign data_granted = decide_valid && decide_data && accept && (!decide_new_alloc || record_room);
  assign window_granted = decide_valid && decide_window && accept && record_room
      && window_count != WINDOW_CNT_W'(WINDOW_SLOTS);
  assign granted = data_granted || window_granted;

  assign cut_bytes = base_left & ~granule_mask;

  // The used count runs beside the room, each case from its own flops, so the export costs no
  // extra adder on the room path. A cut-down part leaves less than one granule of room.
  assign cut_left = MAX_GRANULE_LOG'(room - BYTES_W'(decide_base)) & MAX_GRANULE_LOG'(granule_mask);

  always_comb begin
    if (decide_poll && !decide_window) begin
      grant_bytes = '0;
      room_after  = base_left;
      used_after  = used + BYTES_W'(decide_base);
    end else if (cut) begin
      grant_bytes = cut_bytes;
      room_after  = base_left & granule_mask;
      used_after  = capacity - BYTES_W'(cut_left);
    end else begin
      grant_bytes = decide_amount;
      room_after  = need_left[BYTES_W-1:0];
      used_after  = used + decide_need[BYTES_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      room         <= '0;
      used         <= '0;
      capacity     <= '0;
      record_count <= '0;
    end else if (start) begin
      room         <= start_capacity;
      used         <= '0;
      capacity     <= start_capacity;
      record_count <= '0;
    end else if (granted) begin
      room <= room_after;
      used <= used_after;
      if (decide_new_alloc || decide_window) record_count <= record_count + 1'b1;
    end
  end

  // WINDOW LIST
  // Granted windows wait here for the seal, which lays them first in the order granted.
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      window_count <= '0;
    end else if (window_granted) begin
      window_count <= window_count + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (window_granted)
      windows[window_count[WINDOW_CNT_W-2:0]] <= '{kind: decide_kind, size: decide_amount};
  end

  // PRESENT BITS AND FRONT KEYS
  // A new Alloc-ID takes the next Alloc-ID slot and an opening one the next burst slot, in the front
  // while there is room and in RAM by its own index after that.
  assign alloc_front_room = 32'(alloc_count) < LEDGER_FRONT;
  assign burst_front_room = 32'(burst_count) < LEDGER_FRONT;
  assign new_ref = '{
          front: alloc_front_room,
          index: alloc_front_room ? LOCAL_W'(alloc_count) : decide_local
      };

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      alloc_present     <= '0;
      alloc_flagged     <= '0;
      onu_present       <= '0;
      front_alloc_valid <= '0;
      front_burst_valid <= '0;
      alloc_count       <= '0;
      burst_count       <= '0;
    end else if (data_granted) begin
      alloc_present[decide_local] <= 1'b1;
      if (decide_report) alloc_flagged[decide_local] <= 1'b1;
      if (decide_opens) onu_present[decide_slot] <= 1'b1;
      if (decide_new_alloc) begin
        alloc_count <= alloc_count + 1'b1;
        if (alloc_front_room) front_alloc_valid[FRONT_IDX_W'(alloc_count)] <= 1'b1;
      end
      if (decide_opens) begin
        burst_count <= burst_count + 1'b1;
        if (burst_front_room) front_burst_valid[FRONT_IDX_W'(burst_count)] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (data_granted && decide_new_alloc && alloc_front_room)
      front_local[FRONT_IDX_W'(alloc_count)] <= decide_local;
    if (data_granted && decide_opens && burst_front_room)
      front_onu[FRONT_IDX_W'(burst_count)] <= decide_onu;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc.rsp_valid   <= 1'b0;
      alloc.rsp_granted <= 1'b0;
      alloc.rsp_bytes   <= '0;
    end else begin
      alloc.rsp_valid   <= decide_valid;
      alloc.rsp_granted <= granted;
      alloc.rsp_bytes   <= granted ? grant_bytes : '0;
    end
  end

  // TABLE FORWARDING
  // The RAM tables were read in the lookup stage, before the writes of the two requests ahead had
  // landed, so those writes take the place of the RAM data. Front tables need none, as the update
  // stage reads and writes them in one cycle.
  assign entry_read = burst_entry_t'(entry_read_data);

  always_comb begin
    if (update_valid && update_local == decide_local) begin
      prior_bytes = update_sum;
    end else if (written_valid && written_local == decide_local) begin
      prior_bytes = written_sum;
    end else begin
      prior_bytes = bytes_read_data;
    end

    if (entry_write && update_slot == decide_slot) begin
      prior_entry = entry_data;
    end else if (written_entry_valid && written_slot == decide_slot) begin
      prior_entry = written_entry;
    end else begin
      prior_entry = entry_read;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      update_valid <= 1'b0;
    end else begin
      update_valid <= data_granted;
    end
  end

  always_ff @(posedge clk) begin
    if (decide_valid) begin
      update_local       <= decide_local;
      update_onu         <= decide_onu;
      update_slot        <= decide_slot;
      update_profile     <= decide_profile;
      update_new_alloc   <= decide_new_alloc;
      update_opens       <= decide_opens;
      update_bytes       <= grant_bytes;
      update_prior       <= decide_new_alloc ? '0 : prior_bytes;
      update_entry       <= prior_entry;
      update_ref         <= decide_new_alloc ? new_ref : decide_ref;
      update_burst_front <= decide_opens ? burst_front_room : decide_burst_front;
      update_burst_slot  <= decide_opens ? FRONT_IDX_W'(burst_count) : decide_burst_slot;
      update_order       <= RECORD_IDX_W'(burst_count);
    end
  end

  // UPDATE
  assign update_sum  = update_base + update_bytes;
  assign entry_write = update_valid && update_new_alloc;
  assign link_write  = entry_write && !update_opens;
  assign order_write = update_valid && update_opens;

  always_comb begin
    if (update_opens) begin
      entry_data = '{
          head: update_ref,
          tail: update_ref,
          records: RECORD_CNT_W'(1),
          profile: update_profile
      };
    end else begin
      entry_data = '{
          head: burst_prior.head,
          tail: update_ref,
          records: burst_prior.records + 1'b1,
          profile: burst_prior.profile
      };
    end
  end

  // A front Alloc-ID or burst is read here, in the cycle of its write
  assign update_base = (update_ref.front && !update_new_alloc)
      ? front_sum[FRONT_IDX_W'(update_ref.index)] : update_prior;
  assign burst_prior = update_burst_front ? front_entry[update_burst_slot] : update_entry;

  always_ff @(posedge clk) begin
    if (update_valid && update_ref.front) front_sum[FRONT_IDX_W'(update_ref.index)] <= update_sum;
    if (entry_write && update_burst_front) front_entry[update_burst_slot] <= entry_data;
    if (link_write && burst_prior.tail.front)
      front_next[FRONT_IDX_W'(burst_prior.tail.index)] <= update_ref;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_valid       <= 1'b0;
      written_entry_valid <= 1'b0;
    end else begin
      written_valid       <= update_valid;
      written_entry_valid <= entry_write;
    end
  end

  always_ff @(posedge clk) begin
    written_local <= update_local;
    written_sum   <= update_sum;
    written_slot  <= update_slot;
    written_entry <= entry_data;
  end

  assign drained = !lookup_valid && !decide_valid && !update_valid;

  // RAM TABLES
  // RAM entries are only meaningful where the present bits say so. Everything else is left over
  // from earlier jobs or from power-up and is never read as valid.
  //
  // A lookup reads the byte sum only for an Alloc-ID already listed, and the burst entry only for
  // a new Alloc-ID of an ONU already listed, which is when the update stage uses them. The
  // present bits of the request one ahead are folded in, so both reads are never needed at once.
  // Neither read is made when the front holds the answer.
  assign bytes_lookup = lookup_valid && lookup_data && seen_alloc && !lookup_ref.front;
  assign entry_lookup = lookup_valid && new_alloc && seen_onu && !lookup_burst_front;
  assign chain_ram_write = link_write && !burst_prior.tail.front;
  assign order_ram_write = order_write && !update_burst_front;

  sgn_ram_1r1w #(
      .DEPTH(ALLOCS_PER_PORT),
      .WIDTH(BYTES_W)
  ) u_bytes_ram (
      .clk         (clk),
      .read_enable (sealing ? (chain_read && !chain_at.front) : bytes_lookup),
      .read_addr   (sealing ? chain_at.index : lookup_local),
      .read_data   (bytes_read_data),
      .write_enable(update_valid && !update_ref.front),
      .write_addr  (update_local),
      .write_data  (update_sum)
  );

  sgn_ram_1r1w #(
      .DEPTH(NUM_ONUS),
      .WIDTH(BURST_ENTRY_W)
  ) u_burst_ram (
      .clk         (clk),
      .read_enable (sealing ? (burst_read && !order_from_front) : entry_lookup),
      .read_addr   (sealing ? burst_slot : lookup_slot),
      .read_data   (entry_read_data),
      .write_enable(entry_write && !update_burst_front),
      .write_addr  (update_slot),
      .write_data  (entry_data)
  );

  sgn_ram_sp #(
      .DEPTH(ALLOCS_PER_PORT),
      .WIDTH(LEDGER_REF_W)
  ) u_chain_ram (
      .clk   (clk),
      .enable(sealing ? (chain_follow && !chain_at.front) : chain_ram_write),
      .write (!sealing),
      .addr  (sealing ? chain_at.index : burst_prior.tail.index),
      .wdata (update_ref),
      .rdata (chain_read_data)
  );

  // Bursts past the front keep their ONU here, by position in the order
  sgn_ram_sp #(
      .DEPTH(ORDER_DEPTH),
      .WIDTH(ONU_W)
  ) u_order_ram (
      .clk   (clk),
      .enable(sealing ? (order_read && !order_front_read) : order_ram_write),
      .write (!sealing),
      .addr  (ORDER_ADDR_W'(sealing ? order_index : update_order) - ORDER_ADDR_W'(LEDGER_FRONT)),
      .wdata (update_onu),
      .rdata (order_read_data)
  );

  // SEAL READS
  // Front reads answer one cycle later, as the RAMs do, so the seal sees one latency for both.
  assign order_front_read = 32'(order_index) < LEDGER_FRONT;

  always_ff @(posedge clk) begin
    if (order_read) begin
      order_from_front   <= order_front_read;
      order_held_onu     <= front_onu[FRONT_IDX_W'(order_index)];
      order_held_head    <= front_entry[FRONT_IDX_W'(order_index)].head;
      order_held_records <= front_entry[FRONT_IDX_W'(order_index)].records;
      order_held_profile <= front_entry[FRONT_IDX_W'(order_index)].profile;
    end
    if (burst_read) begin
      burst_from_front   <= order_from_front;
      burst_held_head    <= order_held_head;
      burst_held_records <= order_held_records;
      burst_held_profile <= order_held_profile;
    end
  end

  assign order_onu = order_from_front ? order_held_onu : order_read_data;
  assign burst_head = burst_from_front ? burst_held_head : entry_read.head;
  assign burst_records = burst_from_front ? burst_held_records : entry_read.records;
  assign burst_profile = burst_from_front ? burst_held_profile : entry_read.profile;

  // A walk that runs on reads at the link it has just read. The link is chosen here, so that it
  // does not leave the ledger and come back within the cycle.
  assign chain_next = chain_from_front ? chain_held_next : ledger_ref_t'(chain_read_data);
  assign chain_at = chain_linked ? chain_next : chain_index;
  assign chain_front_local = front_local[FRONT_IDX_W'(chain_at.index)];

  always_ff @(posedge clk) begin
    if (chain_read) begin
      chain_from_front <= chain_at.front;
      chain_held_next  <= front_next[FRONT_IDX_W'(chain_at.index)];
      chain_held_sum   <= front_sum[FRONT_IDX_W'(chain_at.index)];
      chain_local      <= chain_at.front ? chain_front_local : chain_at.index;
    end
  end

  assign chain_bytes = chain_from_front ? chain_held_sum : bytes_read_data;

endmodule
