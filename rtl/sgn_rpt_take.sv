// Take stage of report ingest: the port FIFOs, the pick of the next record and its rate step.
module sgn_rpt_take
  import sgn_pkg::*;
  import sgn_rpt_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic gated_clk, // ingest clock, which runs while active is set

    sgn_cfg_if.user cfg,

    // REPORT STREAMS
    input  logic [NUM_PORTS-1:0]               rpt_valid,
    output logic [NUM_PORTS-1:0]               rpt_ready,
    input  logic [NUM_PORTS-1:0][ ALLOC_W-1:0] rpt_alloc_id,
    input  logic [NUM_PORTS-1:0][REPORT_W-1:0] rpt_bytes,
    input  logic [NUM_PORTS-1:0][ FRAME_W-1:0] rpt_frame,

    // USAGE STREAMS
    input  logic [NUM_PORTS-1:0]              usg_valid,
    output logic [NUM_PORTS-1:0]              usg_ready,
    input  logic [NUM_PORTS-1:0][ALLOC_W-1:0] usg_alloc_id,
    input  logic [NUM_PORTS-1:0][BYTES_W-1:0] usg_used_bytes,
    input  logic [NUM_PORTS-1:0][BYTES_W-1:0] usg_idle_bytes,
    input  logic [NUM_PORTS-1:0][FRAME_W-1:0] usg_frame,

    // PORT STATE
    input logic [NUM_PORTS-1:0] job_hold,
    input logic [NUM_PORTS-1:0] job_cut,
    input logic [NUM_PORTS-1:0] commit_hold,
    input logic [NUM_PORTS-1:0] commit_cut,
    output logic [NUM_PORTS-1:0] job_busy,  // a record taken before the job cut is not through
    output logic [NUM_PORTS-1:0] commit_busy,  // the same for the commit cut
    output logic active,  // a record arrives or waits in a stage

    // ORPHANS
    // A take is registered, and the report buffer closes the entry a cycle later.
    input  logic [NUM_PORTS-1:0]              orphan_valid,
    input  logic [NUM_PORTS-1:0][LOCAL_W-1:0] orphan_local,
    input  logic [NUM_PORTS-1:0][ HELD_W-1:0] orphan_entry,
    output logic                              orphan_take,
    output logic [   PORT_W-1:0]              orphan_port,
    output logic [   HELD_W-1:0]              orphan_taken_entry,
    output logic [  LOCAL_W-1:0]              orphan_taken_local,

    // RECORD TAKEN
    output logic [PORT_W-1:0] next_port,  // the record that follows into the pop stage
    output logic [LOCAL_W-1:0] next_local,
    output logic pop_valid,
    output logic pop_new,  // taken into the pop stage in the last cycle
    output logic [PORT_W-1:0] pop_port,
    output ingest_record_t pop_record,
    output logic [BYTES_W-1:0] pop_rate_step,
    input logic pop_done
);

  logic accepting_q;
  logic [NUM_PORTS-1:0] held_q;  // the port was held in the last cycle

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepting_q <= 1'b0;
      held_q <= '1;
    end else begin
      accepting_q <= cfg.init_done;
      held_q <= job_hold | commit_hold;
    end
  end

  // INPUT FIFOS
  logic [NUM_PORTS-1:0] head_open;
  ingest_record_t [NUM_PORTS-1:0] head;
  logic [NUM_PORTS-1:0] pop;
  logic [NUM_PORTS-1:0] push_any;
  logic [NUM_PORTS-1:0] job_fenced;
  logic [NUM_PORTS-1:0] commit_fenced;
  logic [NUM_PORTS-1:0] settling;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_fifo
    sgn_rpt_fifo u_fifo (
        .gated_clk     (gated_clk),
        .rst_n         (rst_n),
        .accepting     (accepting_q),
        .port          (PORT_W'(port)),
        .usg_valid     (usg_valid[port]),
        .usg_ready     (usg_ready[port]),
        .usg_alloc_id  (usg_alloc_id[port]),
        .usg_used_bytes(usg_used_bytes[port]),
        .usg_idle_bytes(usg_idle_bytes[port]),
        .usg_frame     (usg_frame[port]),
        .rpt_valid     (rpt_valid[port]),
        .rpt_ready     (rpt_ready[port]),
        .rpt_alloc_id  (rpt_alloc_id[port]),
        .rpt_bytes     (rpt_bytes[port]),
        .rpt_frame     (rpt_frame[port]),
        .job_hold      (job_hold[port]),
        .job_cut       (job_cut[port]),
        .commit_hold   (commit_hold[port]),
        .commit_cut    (commit_cut[port]),
        .job_fenced    (job_fenced[port]),
        .commit_fenced (commit_fenced[port]),
        .settling      (settling[port]),
        .head_open     (head_open[port]),
        .head          (head[port]),
        .pop           (pop[port]),
        .push_any      (push_any[port])
    );
  end

  // TAKE
  // A port's next record is its FIFO head, or a flush of an entry left behind by its last job. An
  // orphan is taken once the port has been free for two cycles, and not again in the cycle
  // before the buffer closes the entry of the last one.
  // A port whose job or commit waits for its fenced records goes ahead of every other port, so the
  // wait does not grow with the traffic of the others. Under a hold the head is open only while
  // the fence of that hold lasts, so an open head of a held port marks exactly such a port.
  logic [NUM_PORTS-1:0] orphan_ready;
  logic orphan_take_q;
  logic [PORT_W-1:0] orphan_port_q;
  logic [HELD_W-1:0] orphan_entry_q;
  logic [LOCAL_W-1:0] orphan_local_q;
  logic take_valid_q;
  logic [PORT_W-1:0] take_port_q;
  ingest_record_t take_record_q;
  logic [PORT_W-1:0] take_pointer_q;
  logic take_advance;
  logic [NUM_PORTS-1:0] urgent;  // the port's hold waits for its fenced records
  logic urgent_found;
  logic [PORT_W-1:0] urgent_port;
  logic any_found;
  logic [PORT_W-1:0] any_port;
  logic pick_found;
  logic [PORT_W-1:0] pick_port;
  logic pick_orphan;
  ingest_record_t pick_record;
  logic pop_valid_q;
  logic pop_advance;

  assign take_advance = !take_valid_q || pop_advance;
  assign pop_advance  = !pop_valid_q || pop_done;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      orphan_ready[p] = orphan_valid[p] && !job_hold[p] && !commit_hold[p] && !held_q[p] &&
          !(orphan_take_q && (orphan_port_q == PORT_W'(p)));
    end

    urgent = head_open & (job_hold | commit_hold);

    // Both picks rotate from the same pointer
    urgent_found = 1'b0;
    urgent_port = take_pointer_q;
    any_found = 1'b0;
    any_port = take_pointer_q;
    for (int offset = 0; offset < NUM_PORTS; offset++) begin
      int unsigned index;
      index = int'(take_pointer_q) + offset;
      if (index >= NUM_PORTS) index -= NUM_PORTS;
      if (!urgent_found && urgent[index]) begin
        urgent_found = 1'b1;
        urgent_port  = PORT_W'(index);
      end
      if (!any_found && (head_open[index] || orphan_ready[index])) begin
        any_found = 1'b1;
        any_port  = PORT_W'(index);
      end
    end

    // A held port has no orphan ready
    pick_found  = any_found;
    pick_port   = urgent_found ? urgent_port : any_port;
    pick_orphan = !urgent_found && orphan_ready[any_port];

    pick_record = head[pick_port];
    if (pick_orphan) begin
      pick_record = '0;
      pick_record.flush = 1'b1;
      pick_record.local_index = orphan_local[pick_port];
    end

    for (int p = 0; p < NUM_PORTS; p++) begin
      pop[p] = take_advance && pick_found && !pick_orphan && (pick_port == PORT_W'(p));
    end
  end

  always_ff @(posedge gated_clk) begin
    if (!rst_n) begin
      take_valid_q   <= 1'b0;
      take_pointer_q <= '0;
      orphan_take_q  <= 1'b0;
    end else begin
      if (take_advance) begin
        take_valid_q <= pick_found;
        if (pick_found) begin
          take_pointer_q <= (int'(pick_port) == NUM_PORTS - 1) ? '0 : pick_port + PORT_W'(1);
        end
      end
      orphan_take_q <= take_advance && pick_found && pick_orphan;
    end
  end

  always_ff @(posedge gated_clk) begin
    if (take_advance && pick_found && pick_orphan) begin
      orphan_port_q  <= pick_port;
      orphan_entry_q <= orphan_entry[pick_port];
      orphan_local_q <= orphan_local[pick_port];
    end
  end

  assign orphan_take = orphan_take_q;
  assign orphan_port = orphan_port_q;
  assign orphan_taken_entry = orphan_entry_q;
  assign orphan_taken_local = orphan_local_q;

  always_ff @(posedge gated_clk) begin
    if (take_advance && pick_found) begin
      take_port_q   <= pick_port;
      take_record_q <= pick_record;
    end
  end

  // RATE STEP
  // A usage record that goes into the report buffer carries the rate it sets when it has idle
  // bytes, or the granule that a full burst grows the rate by, both from the registers of the
  // cycle it is taken. The reciprocal product is split over this stage and the next.
  localparam int unsigned LOW_W = 8;
  localparam int unsigned HIGH_W = RECIP_W - LOW_W;
  localparam int unsigned PRODUCT_W = BYTES_W + RECIP_W;

  logic [RECIP_W-1:0] take_recip;
  logic [BYTES_W-1:0] take_used;

  assign take_recip = RECIP[cfg.port_cfg[take_port_q].loop_delay];
  assign take_used  = take_record_q.bytes[BYTES_W-1:0];

  assign next_port  = take_port_q;
  assign next_local = take_record_q.local_index;

  // POP
  logic pop_new_q;
  logic [PORT_W-1:0] pop_port_q;
  ingest_record_t pop_record_q;
  logic [BYTES_W+LOW_W-1:0] pop_low_q;
  logic [BYTES_W+HIGH_W-1:0] pop_high_q;
  logic [MAX_GRANULE_LOG:0] pop_granule_q;

  always_ff @(posedge gated_clk) begin
    if (!rst_n) begin
      pop_valid_q <= 1'b0;
      pop_new_q   <= 1'b0;
    end else begin
      if (pop_advance) pop_valid_q <= take_valid_q;
      pop_new_q <= pop_advance && take_valid_q;
    end
  end

  always_ff @(posedge gated_clk) begin
    if (pop_advance && take_valid_q) begin
      pop_port_q <= take_port_q;
      pop_record_q <= take_record_q;
      pop_low_q <= (BYTES_W + LOW_W)'(take_used) * (BYTES_W + LOW_W)'(take_recip[LOW_W-1:0]);
      pop_high_q <= (BYTES_W + HIGH_W)'(take_used) *
          (BYTES_W + HIGH_W)'(take_recip[RECIP_W-1:LOW_W]);
      pop_granule_q <= (MAX_GRANULE_LOG + 1)'(1) << cfg.port_cfg[take_port_q].granule_log;
    end
  end

  // The low half of the product lies below the 2^16 scale of the reciprocals
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PRODUCT_W-1:0] pop_product;
  /* verilator lint_on UNUSEDSIGNAL */

  assign pop_product = PRODUCT_W'(pop_low_q) + (PRODUCT_W'(pop_high_q) << LOW_W);

  // RECORD TAKEN
  assign pop_valid = pop_valid_q;
  assign pop_new = pop_new_q;
  assign pop_port = pop_port_q;
  assign pop_record = pop_record_q;
  assign pop_rate_step = (pop_record_q.idle_bytes != '0) ? BYTES_W'(pop_product[PRODUCT_W-1:16]) :
      BYTES_W'(pop_granule_q);

  // BUSY AND CLOCK ENABLE
  // A hold only lets out records taken before it, so every record in a stage here counts.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic staged;
      staged = (take_valid_q && (take_port_q == PORT_W'(p))) ||
          (pop_valid_q && (pop_port_q == PORT_W'(p)));
      job_busy[p] = job_fenced[p] || staged;
      commit_busy[p] = commit_fenced[p] || staged;
    end
  end

  // The FIFOs are clocked in a cut cycle and in the cycle after a push, so that their fence
  // counts are right when the clock has been off.
  assign active = (|push_any) || (|head_open) || (|orphan_ready) || orphan_take_q || take_valid_q ||
      pop_valid_q || (|job_cut) || (|commit_cut) || (|settling);

endmodule
