// Insert queue of the calendar, with a count of queued and unfinished inserts per port.
module sgn_cal_queue
  import sgn_pkg::*;
  import sgn_cal_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic open,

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

  localparam int unsigned HEAD_DEPTH = 8;
  localparam int unsigned HEAD_COUNT_W = $clog2(HEAD_DEPTH + 1);

  logic [QUEUE_ADDR_W-1:0] write_ptr;
  logic [QUEUE_ADDR_W-1:0] read_ptr;
  logic [QUEUE_COUNT_W-1:0] stored;  // entries in the RAM
  logic fetching;  // RAM read data arrives this cycle
  logic push;
  logic bypass;
  logic ram_write;
  logic fetch;
  logic stalled;
  logic stalled_q;
  insert_entry_t ram_data;

  logic head_push;
  logic [$bits(insert_entry_t)-1:0] head_data;
  logic [HEAD_COUNT_W-1:0] head_count;
  // The head FIFO has room for every push it is offered, which the fetch rule ensures.
  /* verilator lint_off UNUSEDSIGNAL */
  logic head_room;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [NUM_PORTS-1:0][QUEUE_COUNT_W-1:0] port_count;

  assign count = stored + QUEUE_COUNT_W'(fetching) + QUEUE_COUNT_W'(head_count);
  assign push_ready = open && (count < QUEUE_COUNT_W'(INSERT_QUEUE_DEPTH));
  assign push = push_valid && push_ready;

  // An insert goes straight to the head FIFO while the RAM holds none and nothing is on its way
  // out of it, so the RAM is touched only by a backlog deeper than the FIFO. A fetch is issued
  // only with room for its data, counting the fetch already in flight.
  assign bypass = push && (stored == '0) && !fetching
      && (head_count != HEAD_COUNT_W'(HEAD_DEPTH));
  assign ram_write = push && !bypass;
  assign fetch = (stored != '0)
      && (32'(head_count) + 32'(fetching) < HEAD_DEPTH);

  // STORAGE
  sgn_ram_1r1w #(
      .DEPTH(INSERT_QUEUE_DEPTH),
      .WIDTH($bits(insert_entry_t))
  ) u_entries (
      .clk         (clk),
      .read_enable (fetch),
      .read_addr   (read_ptr),
      .read_data   (ram_data),
      .write_enable(ram_write),
      .write_addr  (write_ptr),
      .write_data  (push_entry)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      stored    <= '0;
      fetching  <= 1'b0;
    end else begin
      if (ram_write) write_ptr <= write_ptr + 1'b1;
      if (fetch) read_ptr <= read_ptr + 1'b1;
      stored   <= stored + QUEUE_COUNT_W'(ram_write) - QUEUE_COUNT_W'(fetch);
      fetching <= fetch;
    end
  end

  // HEAD FIFO
  assign head_push = fetching || bypass;
  assign head_data = fetching ? ram_data : push_entry;

  sgn_fifo #(
      .DEPTH(HEAD_DEPTH),
      .WIDTH($bits(insert_entry_t))
  ) u_head (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(head_push),
      .push_ready(head_room),
      .push_data (head_data),
      .pop_valid (head_valid),
      .pop_ready (pop),
      .pop_data  (head_entry),
      .count     (head_count)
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

    assign pending[port]  = port_count[port] != '0;
    assign overflow[port] = stalled && !stalled_q && (push_entry.port == PORT_W'(port));
  end

  // OVERFLOW
  // One error per run of cycles that an insert waits on a full queue.
  assign stalled = push_valid && open && !push_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) stalled_q <= 1'b0;
    else stalled_q <= stalled;
  end

endmodule
