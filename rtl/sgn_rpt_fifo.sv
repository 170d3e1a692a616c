// Input FIFO of one port that takes a usage record and a report in the same cycle.
module sgn_rpt_fifo
  import sgn_pkg::*;
  import sgn_rpt_pkg::*;
(
    input logic gated_clk,
    input logic rst_n,
    input logic accepting,  // initialisation over, not in the first cycle after reset
    input logic [PORT_W-1:0] port,

    // STREAMS
    input  logic                usg_valid,
    output logic                usg_ready,
    input  logic [ ALLOC_W-1:0] usg_alloc_id,
    input  logic [ BYTES_W-1:0] usg_used_bytes,
    input  logic [ BYTES_W-1:0] usg_idle_bytes,
    input  logic [ FRAME_W-1:0] usg_frame,
    input  logic                rpt_valid,
    output logic                rpt_ready,
    input  logic [ ALLOC_W-1:0] rpt_alloc_id,
    input  logic [REPORT_W-1:0] rpt_bytes,
    input  logic [ FRAME_W-1:0] rpt_frame,

    // HOLDS
    input logic job_hold,
    input logic job_cut,
    input logic commit_hold,
    input logic commit_cut,
    output logic job_fenced,  // a record taken before the job cut is still here
    output logic commit_fenced,  // one taken before the commit cut will still leave
    output logic settling,  // a record came in last cycle

    // HEAD
    output logic           head_open,  // the head may leave, holds allowing
    output ingest_record_t head,
    input  logic           pop,
    output logic           push_any
);

  localparam int unsigned POINTER_W = $clog2(INGEST_DEPTH);

  typedef logic [POINTER_W-1:0] pointer_t;

  function automatic pointer_t next_pointer(input pointer_t pointer);
    return (int'(pointer) == INGEST_DEPTH - 1) ? '0 : pointer + POINTER_W'(1);
  endfunction

  function automatic logic foreign_of(input logic [ALLOC_W-1:0] alloc_id,
                                      input logic [PORT_W-1:0] own_port);
    return (alloc_id >> LOCAL_W) != ALLOC_W'(own_port);
  endfunction

  ingest_record_t storage[INGEST_DEPTH];
  pointer_t write_pointer_q;
  pointer_t read_pointer_q;
  logic [INGEST_COUNT_W-1:0] count_q;

  // READY
  // A report needs two free entries, so a usage record offered in the same cycle always fits
  // ahead of it. Both readies come from flops.
  assign usg_ready = rst_n && accepting && (count_q <= INGEST_COUNT_W'(INGEST_DEPTH - 1));
  assign rpt_ready = rst_n && accepting && (count_q <= INGEST_COUNT_W'(INGEST_DEPTH - 2));

  logic usage_push;
  logic report_push;
  ingest_record_t usage_record;
  ingest_record_t report_record;

  assign usage_push  = usg_valid && usg_ready;
  assign report_push = rpt_valid && rpt_ready;
  assign push_any    = usage_push || report_push;

  always_comb begin
    usage_record = '{
        flush: 1'b0,
        report: 1'b0,
        foreign: foreign_of(usg_alloc_id, port),
        local_index: usg_alloc_id[LOCAL_W-1:0],
        bytes: REPORT_W'(usg_used_bytes),
        idle_bytes: usg_idle_bytes,
        frame: usg_frame
    };
    report_record = '{
        flush: 1'b0,
        report: 1'b1,
        foreign: foreign_of(rpt_alloc_id, port),
        local_index: rpt_alloc_id[LOCAL_W-1:0],
        bytes: rpt_bytes,
        idle_bytes: '0,
        frame: rpt_frame
    };
  end

  // STORAGE
  // Usage goes first when both streams deliver in one cycle.
  pointer_t second_pointer;

  assign second_pointer = next_pointer(write_pointer_q);

  always_ff @(posedge gated_clk) begin
    if (usage_push) storage[write_pointer_q] <= usage_record;
    if (report_push) begin
      if (usage_push) storage[second_pointer] <= report_record;
      else storage[write_pointer_q] <= report_record;
    end
  end

  always_ff @(posedge gated_clk) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      count_q         <= '0;
    end else begin
      if (usage_push && report_push) write_pointer_q <= next_pointer(second_pointer);
      else if (push_any) write_pointer_q <= second_pointer;
      if (pop) read_pointer_q <= next_pointer(read_pointer_q);
      count_q <= count_q + INGEST_COUNT_W'(usage_push) + INGEST_COUNT_W'(report_push) -
          INGEST_COUNT_W'(pop);
    end
  end

  // HEAD
  logic head_valid;

  assign head_valid = count_q != '0;
  assign head = storage[read_pointer_q];

  // HOLD FENCES
  // Each hold counts the records at the head that were taken before it, and lets exactly those
  // leave. The records of the cycle before the cut are already in count_q, so the count is taken
  // from settled_q, which leaves them out. The head stays put in the cut cycle itself.
  // A commit cut under a job hold counts only the records that the job hold still lets out, so each
  // fence is its own count and needs no hold input. The fences show a cut from the next cycle.
  logic [INGEST_COUNT_W-1:0] settled_q;  // entries taken before last cycle
  logic [INGEST_COUNT_W-1:0] job_left_q;
  logic [INGEST_COUNT_W-1:0] commit_left_q;
  logic [INGEST_COUNT_W-1:0] commit_start;
  logic job_limits;

  assign job_limits = job_hold && !job_cut && (job_left_q < settled_q);
  assign commit_start = job_limits ? job_left_q : settled_q;
  assign job_fenced = job_left_q != '0;
  assign commit_fenced = commit_left_q != '0;
  assign head_open = head_valid && !job_cut && !commit_cut && (!job_hold || job_fenced) &&
      (!commit_hold || commit_fenced);
  assign settling = settled_q != count_q;

  always_ff @(posedge gated_clk) begin
    if (!rst_n) begin
      settled_q     <= '0;
      job_left_q    <= '0;
      commit_left_q <= '0;
    end else begin
      settled_q <= count_q - INGEST_COUNT_W'(pop);
      if (job_cut) job_left_q <= settled_q;
      else if (pop && job_fenced) job_left_q <= job_left_q - INGEST_COUNT_W'(1);
      if (commit_cut) commit_left_q <= commit_start;
      else if (pop && commit_fenced) commit_left_q <= commit_left_q - INGEST_COUNT_W'(1);
    end
  end

endmodule
