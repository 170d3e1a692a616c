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

  logic [QUEUE_ADDR_W-1:0] write_ptr;
  logic [QUEUE_ADDR_W-1:0] read_ptr;
  logic [QUEUE_COUNT_W-1:0] stored;  // entries in the RAM
  logic fetching;  // RAM read data arrives this cycle
  logic push;
  logic fetch;
  logic stalled;
  logic stalled_q;
  insert_entry_t ram_data;

  logic [NUM_PORTS-1:0][QUEUE_COUNT_W-1:0] port_count;

  assign count = stored + QUEUE_COUNT_W'(fetching) + QUEUE_COUNT_W'(head_valid);
  assign push_ready = open && (count < QUEUE_COUNT_W'(INSERT_QUEUE_DEPTH));
  assign push = push_valid && push_ready;

  // The head register is refilled while it is popped, so one insert can leave every other cycle.
  assign fetch = (stored != '0) && !fetching && (!head_valid || pop);

  // STORAGE
  sgn_ram_1r1w #(
      .DEPTH(INSERT_QUEUE_DEPTH),
      .WIDTH($bits(insert_entry_t))
  ) u_entries (
      .clk         (clk),
      .read_enable (fetch),
      .read_addr   (read_ptr),
      .read_data   (ram_data),
      .write_enable(push),
      .write_addr  (write_ptr),
      .write_data  (push_entry)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr  <= '0;
      read_ptr   <= '0;
      stored     <= '0;
      fetching   <= 1'b0;
      head_valid <= 1'b0;
    end else begin
      if (push) write_ptr <= write_ptr + 1'b1;
      if (fetch) read_ptr <= read_ptr + 1'b1;
      stored   <= stored + QUEUE_COUNT_W'(push) - QUEUE_COUNT_W'(fetch);
      fetching <= fetch;
      if (fetching) head_valid <= 1'b1;
      else if (pop) head_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (fetching) head_entry <= ram_data;
  end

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
