// Seal of the burst builder proved alone against a model of the ledger's sealed tables.
module sgn_formal_seal
  import sgn_pkg::*;
  import sgn_grant_pkg::*;
(
    input logic clk,

    // FREE INPUTS
    input logic                                            start_offer,
    input logic          [PORT_W-1:0]                      next_port,
    input logic          [BYTES_W-1:0]                     next_capacity,
    input logic          [NUM_PROFILES-1:0][OVERHEAD_W-1:0] next_overhead,
    input logic          [REPORT_BYTES_W-1:0]              next_report_bytes,
    input logic          [WINDOW_CNT_W-1:0]                next_window_count,
    input window_entry_t [WINDOW_SLOTS-1:0]                next_windows,
    input logic          [RECORD_CNT_W-1:0]                next_burst_count,
    input logic          [MAX_RECORDS-1:0][ONU_W-1:0]      next_onu,
    input logic          [MAX_RECORDS-1:0][PROFILE_W-1:0]  next_profile,
    input logic          [MAX_RECORDS-1:0][RECORD_CNT_W-1:0] next_size,
    input ledger_ref_t   [MAX_RECORDS-1:0]                 next_ref,
    input logic          [MAX_RECORDS-1:0][LOCAL_W-1:0]    next_local,
    input logic          [MAX_RECORDS-1:0][BYTES_W-1:0]    next_bytes,
    input logic          [ALLOCS_PER_PORT-1:0]             next_flagged,
    input logic          [ONU_W-1:0]                       stale_onu,
    input ledger_ref_t                                     stale_head,
    input logic          [RECORD_CNT_W-1:0]                stale_records,
    input logic          [PROFILE_W-1:0]                   stale_profile,
    input ledger_ref_t                                     stale_next,
    input logic          [LOCAL_W-1:0]                     stale_local,
    input logic          [BYTES_W-1:0]                     stale_bytes
);

  localparam int unsigned SPAN_W = BYTES_W + 2;
  localparam int unsigned COUNT_W = 8;

  // RESET
  // The seal is reset in the first cycle only and starts from an unknown state.
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // SEAL
  logic start;
  logic done;
  logic order_read;
  logic [RECORD_IDX_W-1:0] order_index;
  logic [ONU_W-1:0] order_onu;
  logic burst_read;
  logic [ONU_IDX_W-1:0] burst_slot;
  ledger_ref_t burst_head;
  logic [RECORD_CNT_W-1:0] burst_records;
  logic [PROFILE_W-1:0] burst_profile;
  logic chain_read;
  logic chain_follow;
  logic chain_linked;
  ledger_ref_t chain_index;
  ledger_ref_t chain_at;
  ledger_ref_t chain_next;
  logic [LOCAL_W-1:0] chain_local;
  logic [BYTES_W-1:0] chain_bytes;
  logic list_write;
  logic [RECORD_IDX_W-1:0] list_index;
  grant_record_t list_record;

  // SEALED TABLES
  // A seal starts only once the ledger has drained, and the ledger writes its tables in no other
  // phase, so the tables stand still from a start to the next one.
  logic [PORT_W-1:0] port;
  logic [BYTES_W-1:0] capacity;
  logic [NUM_PROFILES-1:0][OVERHEAD_W-1:0] overhead;
  logic [REPORT_BYTES_W-1:0] report_bytes;
  logic [WINDOW_CNT_W-1:0] window_count;
  window_entry_t [WINDOW_SLOTS-1:0] windows;
  logic [RECORD_CNT_W-1:0] burst_count;
  logic [MAX_RECORDS-1:0][ONU_W-1:0] burst_onu;  // by burst
  logic [MAX_RECORDS-1:0][PROFILE_W-1:0] burst_prof;
  logic [MAX_RECORDS-1:0][RECORD_CNT_W-1:0] burst_size;
  ledger_ref_t [MAX_RECORDS-1:0] record_ref;  // by record in walk order
  logic [MAX_RECORDS-1:0][LOCAL_W-1:0] record_local;
  logic [MAX_RECORDS-1:0][BYTES_W-1:0] record_bytes;
  logic [ALLOCS_PER_PORT-1:0] flagged;

  always_ff @(posedge clk) begin
    if (start) begin
      port         <= next_port;
      capacity     <= next_capacity;
      overhead     <= next_overhead;
      report_bytes <= next_report_bytes;
      window_count <= next_window_count;
      windows      <= next_windows;
      burst_count  <= next_burst_count;
      burst_onu    <= next_onu;
      burst_prof   <= next_profile;
      burst_size   <= next_size;
      record_ref   <= next_ref;
      record_local <= next_local;
      record_bytes <= next_bytes;
      flagged      <= next_flagged;
    end
  end

  // WALK ORDER
  // Records are numbered in the order the seal must lay them: bursts in order of first
  // appearance, each burst along its chain. List positions put the windows first.
  logic [MAX_RECORDS:0][COUNT_W-1:0] burst_first;  // wide, so that oversized bursts cannot wrap
  logic [MAX_RECORDS-1:0] record_leads;
  logic [MAX_RECORDS-1:0] record_last;  // last record of its burst
  logic [MAX_RECORDS-1:0][PROFILE_W-1:0] record_profile;
  logic [MAX_RECORDS-1:0][ONU_W-1:0] record_onu;
  logic [MAX_RECORDS-1:0][RECORD_CNT_W-1:0] record_burst;
  logic [RECORD_CNT_W-1:0] data_count;
  logic [RECORD_CNT_W-1:0] record_count;
  logic [MAX_RECORDS-1:0][OVERHEAD_W-1:0] item_lead;  // by list position
  logic [MAX_RECORDS-1:0][BYTES_W-1:0] item_bytes;
  logic [MAX_RECORDS-1:0] item_flag;

  always_comb begin
    burst_first[0] = '0;
    for (int burst = 0; burst < MAX_RECORDS; burst++) begin
      burst_first[burst+1] = burst_first[burst]
          + ((burst < 32'(burst_count)) ? COUNT_W'(burst_size[burst]) : '0);
    end
    data_count = RECORD_CNT_W'(burst_first[MAX_RECORDS]);
    record_count = RECORD_CNT_W'(window_count) + data_count;
  end

  always_comb begin
    record_leads = '0;
    record_last = '0;
    record_profile = '0;
    record_onu = '0;
    record_burst = '0;
    for (int record = 0; record < MAX_RECORDS; record++) begin
      for (int burst = 0; burst < MAX_RECORDS; burst++) begin
        if (burst < 32'(burst_count) && COUNT_W'(record) >= burst_first[burst]
            && COUNT_W'(record) < burst_first[burst+1]) begin
          record_leads[record] = COUNT_W'(record) == burst_first[burst];
          record_last[record] = COUNT_W'(record + 1) == burst_first[burst+1];
          record_profile[record] = burst_prof[burst];
          record_onu[record] = burst_onu[burst];
          record_burst[record] = RECORD_CNT_W'(burst);
        end
      end
    end
  end

  always_comb begin
    item_lead = '0;
    item_bytes = '0;
    item_flag = '0;
    for (int item = 0; item < MAX_RECORDS; item++) begin
      if (item < 32'(window_count) && item < WINDOW_SLOTS)
        item_bytes[item] = windows[item%WINDOW_SLOTS].size;
      for (int record = 0; record < MAX_RECORDS; record++) begin
        if (record + 32'(window_count) == item) begin
          item_lead[item] = record_leads[record] ? overhead[record_profile[record]] : '0;
          item_bytes[item] = record_bytes[record];
          item_flag[item] = flagged[record_local[record]];
        end
      end
    end
  end

  // LEDGER RULES
  // Each assumption below is a fact of the ledger's tables at a seal. The charges of the list add
  // up to the ledger's used count, which ledger_room bounds by the capacity, so the charges of
  // every record and those before it in list order fit the capacity as well. That check is made
  // as each record is laid. That the tables add up to the used count is seal_matches_ledger,
  // checked in every simulation.
  //
  // ONU-IDs are drawn from 0 to 15 and 512 to 527, which holds pairs that share their low three or
  // nine bits. With every 10-bit ONU-ID the induction did not close in five minutes.
  logic tables_legal;

  always_comb begin
    tables_legal = 32'(capacity) <= MAX_CAPACITY && 32'(window_count) <= WINDOW_SLOTS
        && 32'(burst_count) <= MAX_RECORDS
        && 32'(window_count) + 32'(burst_first[MAX_RECORDS]) <= MAX_RECORDS;
    for (int index = 0; index < WINDOW_SLOTS; index++) begin
      if (windows[index].kind != REC_SN_WINDOW && windows[index].kind != REC_RANGING_WINDOW)
        tables_legal = 1'b0;
    end
    for (int burst = 0; burst < MAX_RECORDS; burst++) begin
      if (burst < 32'(burst_count)) begin
        if (burst_size[burst] == '0 || 32'(burst_onu[burst]) >= NUM_ONUS) tables_legal = 1'b0;
        if (burst_onu[burst][8:4] != '0) tables_legal = 1'b0;
        for (int other = 0; other < burst; other++) begin
          if (burst_onu[other] == burst_onu[burst]) tables_legal = 1'b0;
        end
      end
    end
    for (int record = 0; record < MAX_RECORDS; record++) begin
      for (int other = 0; other < record; other++) begin
        if (record < 32'(data_count) && record_ref[other] == record_ref[record])
          tables_legal = 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_n) assume (tables_legal);
  end

  // STARTS
  // The burst builder starts a seal only from its drain phase, never while the seal runs.
  logic running;

  assign running = u_seal.running;
  assign start = rst_n && start_offer && !running;

  // LEDGER ANSWERS
  // Every table read is answered one cycle later, as the ledger's front flops and RAMs do. A read
  // of an entry that the job never wrote returns stale data, which the free inputs stand for.
  logic order_asked;
  logic [RECORD_IDX_W-1:0] order_asked_index;
  logic burst_asked;
  logic [ONU_IDX_W-1:0] burst_asked_slot;
  logic chain_asked;
  logic chain_asked_follow;
  ledger_ref_t chain_asked_ref;

  always_ff @(posedge clk) begin
    order_asked        <= order_read;
    order_asked_index  <= order_index;
    burst_asked        <= burst_read;
    burst_asked_slot   <= burst_slot;
    chain_asked        <= chain_read;
    chain_asked_follow <= chain_follow;
    chain_asked_ref    <= chain_at;
  end

  // The ledger reads at the link it has just returned when the seal asks for it.
  assign chain_at = chain_linked ? chain_next : chain_index;

  always_comb begin
    order_onu = stale_onu;
    if (order_asked && 32'(order_asked_index) < 32'(burst_count))
      order_onu = burst_onu[order_asked_index];

    burst_head = stale_head;
    burst_records = stale_records;
    burst_profile = stale_profile;
    for (int burst = 0; burst < MAX_RECORDS; burst++) begin
      if (burst_asked && burst < 32'(burst_count)
          && ONU_IDX_W'(burst_onu[burst]) == burst_asked_slot) begin
        burst_head = record_ref[RECORD_IDX_W'(burst_first[burst])];
        burst_records = burst_size[burst];
        burst_profile = burst_prof[burst];
      end
    end

    chain_next  = stale_next;
    chain_local = stale_local;
    chain_bytes = stale_bytes;
    for (int record = 0; record < MAX_RECORDS; record++) begin
      if (chain_asked && record < 32'(data_count) && record_ref[record] == chain_asked_ref) begin
        chain_local = record_local[record];
        chain_bytes = record_bytes[record];
        if (chain_asked_follow && !record_last[record] && record + 1 < MAX_RECORDS)
          chain_next = record_ref[(record+1)%MAX_RECORDS];
      end
    end
  end

  sgn_grant_seal u_seal (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (start),
      .port         (port),
      .record_count (record_count),
      .burst_count  (start ? next_burst_count : burst_count),
      .overhead     (overhead),
      .report_bytes (report_bytes),
      .alloc_flagged(flagged),
      .done         (done),
      .window_count (start ? next_window_count : window_count),
      .windows      (windows),
      .order_read   (order_read),
      .order_index  (order_index),
      .order_onu    (order_onu),
      .burst_read   (burst_read),
      .burst_slot   (burst_slot),
      .burst_head   (burst_head),
      .burst_records(burst_records),
      .burst_profile(burst_profile),
      .chain_read   (chain_read),
      .chain_follow (chain_follow),
      .chain_linked (chain_linked),
      .chain_index  (chain_index),
      .chain_next   (chain_next),
      .chain_local  (chain_local),
      .chain_bytes  (chain_bytes),
      .list_write   (list_write),
      .list_index   (list_index),
      .list_record  (list_record)
  );

  // CHECKER
  // The same checker is bound into sgn_grant for simulation. Its settings are taken at the start
  // from the values the seal is given.
  port_cfg_t start_cfg[NUM_PORTS];

  always_comb begin
    for (int index = 0; index < NUM_PORTS; index++) begin
      start_cfg[index] = '0;
      start_cfg[index].capacity = next_capacity;
      start_cfg[index].overhead = next_overhead;
      start_cfg[index].report_bytes = next_report_bytes;
    end
  end

  sgn_formal_seal_chk u_chk (
      .clk        (clk),
      .rst_n      (rst_n),
      .port_cfg   (start_cfg),
      .job_start  (start),
      .job_port   ('0),
      .job_sealed (done),
      .list_write (list_write),
      .list_record(list_record)
  );

  // RUNNING SUMS
  // The sum of the records laid so far is kept three ways: as the seal adds it (laid_sum), as the
  // checker adds it (laid_end) and wide enough never to wrap (laid_exact). Each step then compares
  // sums of the same shape.
  localparam int unsigned EXACT_W = BYTES_W + 3;

  logic [OVERHEAD_W-1:0] write_lead;
  logic [BYTES_W-1:0] write_bytes;
  logic [REPORT_BYTES_W-1:0] write_report;
  logic [BYTES_W-1:0] laid_sum;
  logic [SPAN_W-1:0] laid_end;
  logic [EXACT_W-1:0] laid_exact;
  logic [BYTES_W-1:0] next_sum;
  logic [SPAN_W-1:0] next_end;
  logic [EXACT_W-1:0] next_exact;

  assign write_lead = item_lead[RECORD_IDX_W'(u_seal.written)];
  assign write_bytes = item_bytes[RECORD_IDX_W'(u_seal.written)];
  assign write_report = item_flag[RECORD_IDX_W'(u_seal.written)] ? report_bytes : '0;
  assign next_sum = laid_sum + (BYTES_W'(write_lead) + write_bytes + BYTES_W'(write_report));
  assign next_end = SPAN_W'(laid_sum + BYTES_W'(write_lead)) + SPAN_W'(write_bytes)
      + SPAN_W'(write_report);
  assign next_exact = laid_exact + EXACT_W'(write_lead) + EXACT_W'(write_bytes)
      + EXACT_W'(write_report);

  // Running sums fit the capacity, as the ledger rules below state
  always_comb begin
    if (rst_n && list_write && u_seal.written < record_count)
      assume (next_exact <= EXACT_W'(capacity));
  end

  always_ff @(posedge clk) begin
    if (start) begin
      laid_sum   <= '0;
      laid_end   <= '0;
      laid_exact <= '0;
    end else if (list_write) begin
      laid_sum   <= next_sum;
      laid_end   <= next_end;
      laid_exact <= next_exact;
    end
  end

  // WALK POSITION
  // Bursts taken from the queue and chain reads issued since the start
  localparam int unsigned ENTRY_W = ONU_W + LEDGER_REF_W + RECORD_CNT_W + PROFILE_W;

  logic [RECORD_CNT_W-1:0] popped;
  logic [RECORD_CNT_W-1:0] issued;
  logic [RECORD_CNT_W-1:0] in_queue;  // bursts fetched and not yet taken
  logic [MAX_RECORDS-1:0][ENTRY_W-1:0] burst_entry;
  logic queue_ok;

  always_ff @(posedge clk) begin
    if (start) begin
      popped <= '0;
      issued <= '0;
    end else begin
      if (u_seal.queue_pop) popped <= popped + 1'b1;
      if (chain_read) issued <= issued + 1'b1;
    end
  end

  assign in_queue = popped + RECORD_CNT_W'(u_seal.queue_count);

  always_comb begin
    for (int burst = 0; burst < MAX_RECORDS; burst++) begin
      burst_entry[burst] = {burst_onu[burst], record_ref[RECORD_IDX_W'(burst_first[burst])],
          burst_size[burst], burst_prof[burst]};
    end
    queue_ok = 1'b1;
    for (int index = 0; index < 4; index++) begin
      if (index < 32'(u_seal.queue_count)
          && u_seal.u_burst_queue.entries[2'(u_seal.u_burst_queue.read_index + 2'(index))]
          != burst_entry[RECORD_IDX_W'(32'(popped) + index)])
        queue_ok = 1'b0;
    end
  end

  // Bursts closed once the records laid so far are in the list
  logic [RECORD_CNT_W-1:0] laid_records;  // data records laid
  logic [RECORD_IDX_W-1:0] last_laid;
  logic [NUM_ONUS-1:0] closed_onus;

  assign laid_records = u_seal.written - RECORD_CNT_W'(window_count);
  assign last_laid = RECORD_IDX_W'(laid_records - 1'b1);

  always_comb begin
    closed_onus = '0;
    for (int burst = 0; burst < MAX_RECORDS; burst++) begin
      if (u_seal.written > RECORD_CNT_W'(window_count)
          && RECORD_CNT_W'(burst) < record_burst[last_laid])
        closed_onus[ONU_IDX_W'(burst_onu[burst])] = 1'b1;
    end
  end

  // SEAL INVARIANTS
  // These hold in every reachable state and make the properties inductive. An idle seal holds no
  // work. A running one has fetched, queued, walked and laid exactly the bursts and records that
  // come first in walk order, and its running sums match theirs. The reach task assumes them, as
  // the proof task has shown them.
`ifdef REACH
`define SEAL_INVARIANT assume
`else
`define SEAL_INVARIANT assert
`endif

  always_comb begin
    if (rst_n) begin
      seal_idle_empty :
      `SEAL_INVARIANT (running || (u_seal.queue_count == '0 && !u_seal.order_pending
          && !u_seal.entry_pending && !u_seal.first_valid && !u_seal.place_valid));
      seal_queue_pointers :
      `SEAL_INVARIANT (u_seal.u_burst_queue.count <= 3'(4) && 2'(u_seal.u_burst_queue.write_index
          - u_seal.u_burst_queue.read_index) == 2'(u_seal.u_burst_queue.count));
      seal_record_count : `SEAL_INVARIANT (!running || u_seal.written <= record_count);
      seal_burst_fetch : `SEAL_INVARIANT (!running || u_seal.fetch_index <= burst_count);
      seal_windows_first :
      `SEAL_INVARIANT (!running || u_seal.window_index <= window_count
          && (u_seal.window_index == window_count
          || u_seal.written == RECORD_CNT_W'(u_seal.window_index)));
      seal_byte_sum :
      `SEAL_INVARIANT (!running || u_seal.frame_end == laid_sum && EXACT_W'(laid_sum) == laid_exact
          && EXACT_W'(laid_end) == laid_exact && laid_exact <= EXACT_W'(capacity));
      seal_place_span :
      `SEAL_INVARIANT (!running || !u_seal.place_valid
          || u_seal.place_lead == item_lead[u_seal.written]
          && u_seal.place_size == item_bytes[u_seal.written]
          && u_seal.place_flag == item_flag[u_seal.written]);
      seal_place_sum :
      `SEAL_INVARIANT (!running || !u_seal.place_valid
          || u_seal.place_span == BYTES_W'(u_seal.place_lead)
          + u_seal.place_size + BYTES_W'(u_seal.place_flag ? u_seal.report_bytes : '0));
      seal_checker_settings :
      `SEAL_INVARIANT (!running || u_chk.capacity == capacity && u_chk.overhead == overhead
          && u_chk.report_bytes == report_bytes);
      seal_fetch_count :
      `SEAL_INVARIANT (!running || RECORD_CNT_W'(u_seal.fetch_index) == in_queue
          + RECORD_CNT_W'(u_seal.order_pending) + RECORD_CNT_W'(u_seal.entry_pending));
      seal_queue_entries : `SEAL_INVARIANT (!running || queue_ok);
      seal_order_pending :
      `SEAL_INVARIANT (!running || !u_seal.order_pending || order_asked
          && order_asked_index == RECORD_IDX_W'(in_queue + RECORD_CNT_W'(u_seal.entry_pending)));
      seal_entry_pending :
      `SEAL_INVARIANT (!running || !u_seal.entry_pending || burst_asked
          && u_seal.entry_onu == burst_onu[RECORD_IDX_W'(in_queue)]
          && burst_asked_slot == ONU_IDX_W'(burst_onu[RECORD_IDX_W'(in_queue)]));
      seal_remaining :
      `SEAL_INVARIANT (!running
          || COUNT_W'(issued) + COUNT_W'(u_seal.remaining) == burst_first[popped]
          && popped <= burst_count
          && (popped == '0 || COUNT_W'(issued) > burst_first[RECORD_IDX_W'(popped - 1'b1)]));
      seal_walk_burst :
      `SEAL_INVARIANT (!running || u_seal.remaining == '0
          || u_seal.walk_onu == burst_onu[RECORD_IDX_W'(popped - 1'b1)]
          && u_seal.walk_profile == burst_prof[RECORD_IDX_W'(popped - 1'b1)]);
      seal_counts_taken :
      `SEAL_INVARIANT (!running || u_seal.burst_total == burst_count
          && u_seal.window_total == window_count);
      seal_chain_index :
      `SEAL_INVARIANT (!running || !chain_read || chain_at == record_ref[RECORD_IDX_W'(issued)]
          && issued < data_count);
      seal_first_stage :
      `SEAL_INVARIANT (!running || !u_seal.first_valid || chain_asked
          && chain_asked_ref == record_ref[RECORD_IDX_W'(issued - 1'b1)]
          && chain_asked_follow == !record_last[RECORD_IDX_W'(issued - 1'b1)]
          && u_seal.first_leads == record_leads[RECORD_IDX_W'(issued - 1'b1)]
          && u_seal.first_profile == record_profile[RECORD_IDX_W'(issued - 1'b1)]);
      seal_stage_count :
      `SEAL_INVARIANT (!running || issued == u_seal.written - RECORD_CNT_W'(u_seal.window_index)
          + RECORD_CNT_W'(u_seal.place_valid) + RECORD_CNT_W'(u_seal.first_valid));
      seal_checker_list :
      `SEAL_INVARIANT (!running || u_chk.last_data == (u_seal.written > RECORD_CNT_W'(window_count))
          && (!u_chk.last_data || u_chk.last_onu == record_onu[last_laid])
          && u_chk.onu_done == closed_onus);
      seal_stage_onu :
      `SEAL_INVARIANT (!running || (!u_seal.place_valid
          || u_seal.place_onu == record_onu[RECORD_IDX_W'(laid_records)]
          && u_seal.place_profile == record_profile[RECORD_IDX_W'(laid_records)])
          && (!u_seal.first_valid || u_seal.first_onu == record_onu[RECORD_IDX_W'(issued - 1'b1)]));
      seal_checker_end :
      `SEAL_INVARIANT (!running || u_chk.first_record == (u_seal.written == '0)
          && u_chk.last_end == laid_end);
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_n) begin
`ifdef REACH
      // A list of every record, each in a burst of its own
      seal_full_bursts :
      assert (!(done && record_count == RECORD_CNT_W'(MAX_RECORDS) && burst_count == record_count));
`else
      seal_no_overlap : assert (!list_write || u_chk.gap_ok);
      seal_within_capacity : assert (!list_write || u_chk.capacity_ok);
      seal_burst_per_onu : assert (!list_write || u_chk.onu_ok);
`endif
    end
  end

endmodule
