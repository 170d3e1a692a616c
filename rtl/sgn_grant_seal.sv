// Seal walk that turns the job tables into a list of grant records.
module sgn_grant_seal
  import sgn_pkg::*;
  import sgn_grant_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // JOB
    input  logic                                       start,
    input  logic [         PORT_W-1:0]                 port,
    input  logic [   RECORD_CNT_W-1:0]                 record_count,
    input  logic [   RECORD_CNT_W-1:0]                 burst_count,
    input  logic [   NUM_PROFILES-1:0][OVERHEAD_W-1:0] overhead,
    input  logic [ REPORT_BYTES_W-1:0]                 report_bytes,
    input  logic [ALLOCS_PER_PORT-1:0]                 alloc_flagged,
    output logic                                       done,

    // WINDOWS
    input logic          [WINDOW_CNT_W-1:0] window_count,
    input window_entry_t [WINDOW_SLOTS-1:0] windows,

    // LEDGER TABLES
    output logic                           order_read,
    output logic        [RECORD_IDX_W-1:0] order_index,
    input  logic        [       ONU_W-1:0] order_onu,
    output logic                           burst_read,
    output logic        [   ONU_IDX_W-1:0] burst_slot,
    input  ledger_ref_t                    burst_head,
    input  logic        [RECORD_CNT_W-1:0] burst_records,
    input  logic        [   PROFILE_W-1:0] burst_profile,
    output logic                           chain_read,
    output logic                           chain_follow,
    output logic                           chain_linked,
    output ledger_ref_t                    chain_index,
    input  ledger_ref_t                    chain_next,
    input  logic        [     LOCAL_W-1:0] chain_local,
    input  logic        [     BYTES_W-1:0] chain_bytes,

    // LIST BUFFER
    output logic                             list_write,
    output logic          [RECORD_IDX_W-1:0] list_index,
    output grant_record_t                    list_record
);

  localparam int unsigned QUEUE_DEPTH = 4;  // two-read fetch latency at one burst a cycle
  localparam int unsigned QUEUE_CNT_W = $clog2(QUEUE_DEPTH + 1);

  typedef struct packed {
    logic [ONU_W-1:0]        onu;
    ledger_ref_t             head;
    logic [RECORD_CNT_W-1:0] records;
    logic [PROFILE_W-1:0]    profile;
  } burst_t;

  logic running;
  logic [RECORD_CNT_W-1:0] burst_total;  // the ledger's counts, taken at the start
  logic [WINDOW_CNT_W-1:0] window_total;

  // WINDOWS
  logic [WINDOW_CNT_W-1:0] window_index;
  logic window_write;
  logic windows_laid;
  window_entry_t window;
  grant_record_t window_record;
  grant_record_t data_record;

  // BURST FETCH
  logic [RECORD_CNT_W-1:0] fetch_index;
  logic fetch_issue;
  logic order_pending;
  logic entry_pending;
  logic [ONU_W-1:0] entry_onu;

  // BURST QUEUE
  logic [QUEUE_CNT_W-1:0] queue_count;
  logic queue_push;
  logic queue_pop;
  burst_t queue_entry;
  burst_t queue_front;

  // WALK
  logic [RECORD_CNT_W-1:0] remaining;  // records of the current burst not yet issued
  logic [ONU_W-1:0] walk_onu;
  logic [PROFILE_W-1:0] walk_profile;
  logic need_burst;
  logic chain_pending;
  ledger_ref_t held_next;

  // RECORD STAGES
  logic first_valid;
  logic [LOCAL_W-1:0] first_local;
  logic [ONU_W-1:0] first_onu;
  logic [PROFILE_W-1:0] first_profile;
  logic first_leads;
  logic first_flag;
  logic [OVERHEAD_W-1:0] first_lead;
  logic [BYTES_W-1:0] first_span;

  logic place_valid;
  logic [LOCAL_W-1:0] place_local;
  logic [ONU_W-1:0] place_onu;
  logic [PROFILE_W-1:0] place_profile;
  logic place_flag;
  logic [BYTES_W-1:0] place_size;
  logic [OVERHEAD_W-1:0] place_lead;
  logic [BYTES_W-1:0] place_span;
  logic [BYTES_W-1:0] frame_end;  // first byte after the last placed record
  logic [RECORD_CNT_W-1:0] written;


  // The credit of the walk keeps the queue from overflowing, and its checker asserts it.
  /* verilator lint_off UNUSEDSIGNAL */
  logic queue_room;
  logic queue_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  // CONTROL
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else if (start) begin
      running <= 1'b1;
    end else if (done) begin
      running <= 1'b0;
    end
  end

  assign done = running && written == record_count && !first_valid && !place_valid;

  always_ff @(posedge clk) begin
    if (start) begin
      burst_total  <= burst_count;
      window_total <= window_count;
    end
  end

  // BURST FETCH
  // The order RAM gives the ONU of each burst, and that ONU's entry gives the head of its chain.
  assign fetch_issue = running && fetch_index != burst_total
      && QUEUE_CNT_W'(queue_count + order_pending + entry_pending) < QUEUE_CNT_W'(QUEUE_DEPTH);
  assign order_read = fetch_issue;
  assign order_index = RECORD_IDX_W'(fetch_index);
  assign burst_read = order_pending;
  assign burst_slot = ONU_IDX_W'(order_onu);

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      fetch_index   <= '0;
      order_pending <= 1'b0;
      entry_pending <= 1'b0;
    end else begin
      if (fetch_issue) fetch_index <= fetch_index + 1'b1;
      order_pending <= fetch_issue;
      entry_pending <= order_pending;
    end
  end

  always_ff @(posedge clk) begin
    if (order_pending) entry_onu <= order_onu;
  end

  // BURST QUEUE
  assign queue_push = entry_pending;
  assign queue_entry = '{
          onu: entry_onu,
          head: burst_head,
          records: burst_records,
          profile: burst_profile
      };

  sgn_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH($bits(burst_t))
  ) u_burst_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(queue_push),
      .push_ready(queue_room),
      .push_data (queue_entry),
      .pop_valid (queue_valid),
      .pop_ready (queue_pop),
      .pop_data  (queue_front),
      .count     (queue_count)
  );

  // WALK
  // A chain read returns the next Alloc-ID of the burst one cycle later, and that value is the
  // next read address. The RAM does not hold its output, so a walk that pauses keeps it aside.
  assign need_burst = remaining == '0;
  assign chain_read = running && windows_laid && (!need_burst || queue_count != '0);
  assign queue_pop = chain_read && need_burst;

  // The link of the last record of a burst leads nowhere, so it is not read.
  assign chain_follow = chain_read
      && (need_burst ? (queue_front.records != RECORD_CNT_W'(1)) : (remaining != RECORD_CNT_W'(1)));

  // The ledger itself reads at the link it has just returned, as chain_linked asks.
  assign chain_linked = !need_burst && chain_pending;
  assign chain_index = need_burst ? queue_front.head : held_next;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      remaining     <= '0;
      chain_pending <= 1'b0;
    end else begin
      if (queue_pop) begin
        remaining <= queue_front.records - 1'b1;
      end else if (chain_read) begin
        remaining <= remaining - 1'b1;
      end
      chain_pending <= chain_read;
    end
  end

  always_ff @(posedge clk) begin
    if (queue_pop) begin
      walk_onu     <= queue_front.onu;
      walk_profile <= queue_front.profile;
    end
    if (chain_pending && !chain_read) held_next <= chain_next;
  end

  // WINDOWS
  // Windows take the first list entries, one a cycle, before the first chain read, so their writes
  // never meet a data record in the placement stage.
  assign windows_laid = window_index == window_total;
  assign window_write = running && !windows_laid;
  assign window = windows[window_index[WINDOW_CNT_W-2:0]];

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      window_index <= '0;
    end else if (window_write) begin
      window_index <= window_index + 1'b1;
    end
  end

  // RECORD SIZE
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      first_valid <= 1'b0;
    end else begin
      first_valid <= chain_read;
    end
  end

  always_ff @(posedge clk) begin
    if (chain_read) begin
      first_onu     <= need_burst ? queue_front.onu : walk_onu;
      first_profile <= need_burst ? queue_front.profile : walk_profile;
      first_leads   <= need_burst;
    end
  end

  // The ledger gives the local index of each record with its byte sum
  assign first_local = chain_local;
  assign first_flag = alloc_flagged[first_local];
  assign first_lead = first_leads ? overhead[first_profile] : '0;
  assign first_span = BYTES_W'(first_lead) + chain_bytes + BYTES_W'(first_flag ? report_bytes : '0);

  // PLACEMENT
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      place_valid <= 1'b0;
    end else begin
      place_valid <= first_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (first_valid) begin
      place_local   <= first_local;
      place_onu     <= first_onu;
      place_profile <= first_profile;
      place_flag    <= first_flag;
      place_size    <= chain_bytes;
      place_lead    <= first_lead;
      place_span    <= first_span;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      frame_end <= '0;
      written   <= '0;
    end else if (window_write) begin
      frame_end <= frame_end + window.size;
      written   <= written + 1'b1;
    end else if (place_valid) begin
      frame_end <= frame_end + place_span;
      written   <= written + 1'b1;
    end
  end

  assign list_write = place_valid || window_write;
  assign list_index = RECORD_IDX_W'(written);

  assign data_record = '{
          spare: 1'b0,
          kind: REC_DATA,
          alloc_id: alloc_id_of(port, place_local),
          onu_id: place_onu,
          start: frame_end + BYTES_W'(place_lead),
          size: place_size,
          profile: place_profile,
          report: place_flag
      };
  assign window_record = '{
          spare: 1'b0,
          kind: window.kind,
          alloc_id: '0,
          onu_id: '0,
          start: frame_end,
          size: window.size,
          profile: '0,
          report: 1'b0
      };
  assign list_record = window_write ? window_record : data_record;
endmodule
