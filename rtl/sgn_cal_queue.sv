// Insert queue of the calendar, with a count of queued and unfinished inserts per port.
module sgn_cal_queue
  import sgn_pkg::*;
  import sgn_cal_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic open_next, // the queue takes inserts from the next cycle

    // PUSH
    input  logic          push_valid,
    output logic          push_ready,
    input  insert_entry_t push_entry,

    // HEAD
    output logic          head_valid,
    output insert_entry_t head_entry,
    input  logic          pop,

    // RETIRE
    input logic              retire,
    input logic [PORT_W-1:0] retire_port,

    output logic [    NUM_PORTS-1:0] pending,
    output logic [    NUM_PORTS-1:0] overflow,
    output logic [QUEUE_COUNT_W-1:0] count
);

  localparam int unsigned FIFO_COUNT_W = $clog2(INSERT_QUEUE_DEPTH + QUEUE_HEAD_DEPTH + 1);

  logic push;
  logic pop_taken;
  logic [FIFO_COUNT_W-1:0] count_next;
  /* verilator lint_off UNUSEDSIGNAL */  // never low while the queue is ready
  logic room;
  /* verilator lint_on UNUSEDSIGNAL */
  logic open_q;
  logic stalled;
  logic stalled_q;
  logic [FIFO_COUNT_W-1:0] fifo_count;
  logic [$bits(insert_entry_t)-1:0] head_data;

  logic [NUM_PORTS-1:0][QUEUE_COUNT_W-1:0] port_count;

  // The FIFO has room for its head entries beyond the queue depth. The limit is kept on the total,
  // so the queue reports overflow at its own depth. Ready is registered from the count of the
  // next cycle, which keeps the push handshake and the pop off the insert port's ready.
  assign count = QUEUE_COUNT_W'(fifo_count);
  assign push = push_valid && push_ready;
  assign pop_taken = pop && head_valid;
  assign count_next = fifo_count + FIFO_COUNT_W'(push) - FIFO_COUNT_W'(pop_taken);
  assign head_entry = insert_entry_t'(head_data);

  // The reset gates the flop's output too, so the port takes no insert in the first reset cycle.
  logic ready_q;

  always_ff @(posedge clk) begin
    if (!rst_n) ready_q <= 1'b0;
    else ready_q <= open_next && (32'(count_next) < INSERT_QUEUE_DEPTH);
  end

  assign push_ready = rst_n && ready_q;

  // STORAGE
  sgn_ram_fifo #(
      .DEPTH     (INSERT_QUEUE_DEPTH),
      .WIDTH     ($bits(insert_entry_t)),
      .HEAD_DEPTH(QUEUE_HEAD_DEPTH)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push),
      .push_ready(room),
      .push_data (push_entry),
      .pop_valid (head_valid),
      .pop_ready (pop),
      .pop_data  (head_data),
      .count     (fifo_count)
  );

  // PENDING INSERTS PER PORT
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    logic added;
    logic removed;

    assign added   = push && (push_entry.port == PORT_W'(port));
    assign removed = retire && (retire_port == PORT_W'(port));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        port_count[port] <= '0;
      end else begin
        port_count[port] <= port_count[port] + QUEUE_COUNT_W'(added) - QUEUE_COUNT_W'(removed);
      end
    end

    assign pending[port] = port_count[port] != '0;

    // Registered, because the pulse goes on to the error counters of another unit.
    always_ff @(posedge clk) begin
      if (!rst_n) overflow[port] <= 1'b0;
      else overflow[port] <= stalled && !stalled_q && (push_entry.port == PORT_W'(port));
    end
  end

  // OVERFLOW
  // One error per run of cycles that an insert waits on a full queue.
  assign stalled = push_valid && open_q && !push_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q    <= 1'b0;
      stalled_q <= 1'b0;
    end else begin
      open_q    <= open_next;
      stalled_q <= stalled;
    end
  end

endmodule
