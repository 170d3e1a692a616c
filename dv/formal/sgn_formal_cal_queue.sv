// Insert queue of the calendar proved alone: every insert leaves once, in order and unchanged.
module sgn_formal_cal_queue
  import sgn_pkg::*;
  import sgn_cal_pkg::*;
(
    input logic clk,

    // FREE INPUTS
    input logic          open_offer,
    input logic          push_valid,
    input insert_entry_t push_entry,
    input logic          pop,
    input logic          retire_offer,
    input logic          watch_offer  // follow the insert pushed in this cycle
);

  localparam int unsigned FIFO_DEPTH = INSERT_QUEUE_DEPTH;
  localparam int unsigned HEAD_DEPTH = QUEUE_HEAD_DEPTH;
  localparam int unsigned FLIGHT_DEPTH = 2;
  localparam int unsigned POS_W = 6;

  // RESET
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // QUEUE
  logic open_next;
  logic open_q;
  logic push_ready;
  logic head_valid;
  insert_entry_t head_entry;
  logic retire;
  logic [PORT_W-1:0] retire_port;
  logic [NUM_PORTS-1:0] pending;
  logic [NUM_PORTS-1:0] overflow;
  logic [QUEUE_COUNT_W-1:0] count;

  // The queue opens once, after the sweep, and stays open.
  always_ff @(posedge clk) begin
    if (!rst_n) open_q <= 1'b0;
    else open_q <= open_next;
  end

  assign open_next = open_q || open_offer;

  sgn_cal_queue u_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .open_next  (open_next),
      .push_valid (push_valid),
      .push_ready (push_ready),
      .push_entry (push_entry),
      .head_valid (head_valid),
      .head_entry (head_entry),
      .pop        (pop),
      .retire     (retire),
      .retire_port(retire_port),
      .pending    (pending),
      .overflow   (overflow),
      .count      (count)
  );

  // A push is held with its entry until it is taken.
  logic push_held;
  insert_entry_t held_entry;

  always_ff @(posedge clk) begin
    if (!rst_n) push_held <= 1'b0;
    else push_held <= push_valid && !push_ready;
    held_entry <= push_entry;
  end

  always_comb begin
    if (rst_n && push_held) assume (push_valid && push_entry == held_entry);
  end

  // PLACEMENT
  // The placement retires its inserts in the order it pops them, at any later cycle. It pops an
  // insert as it loads it and issues only while its read and pick stages are empty, so at most two
  // are on their way, and a third is popped only in the cycle the first retires.
  logic [FLIGHT_DEPTH-1:0] flight_valid;
  logic [FLIGHT_DEPTH-1:0][PORT_W-1:0] flight_port;
  logic popped;

  assign popped = pop && head_valid;
  assign retire = flight_valid[0] && retire_offer;
  assign retire_port = flight_port[0];

  always_comb begin
    if (rst_n) assume (!popped || !flight_valid[FLIGHT_DEPTH-1] || retire);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flight_valid <= '0;
    end else begin
      if (retire) begin
        flight_valid <= {1'b0, flight_valid[FLIGHT_DEPTH-1:1]};
        flight_port  <= {flight_port[FLIGHT_DEPTH-1], flight_port[FLIGHT_DEPTH-1:1]};
      end
      if (popped) begin
        if (retire) begin
          flight_valid[flight_valid[1] ? 1 : 0] <= 1'b1;
          flight_port[flight_valid[1] ? 1 : 0]  <= head_entry.port;
        end else begin
          flight_valid[flight_valid[0] ? 1 : 0] <= 1'b1;
          flight_port[flight_valid[0] ? 1 : 0]  <= head_entry.port;
        end
      end
    end
  end

  // WATCHED INSERT
  // One insert, pushed in a free cycle, is followed by the number of inserts ahead of it.
  logic pushed;
  logic watching;
  logic watch_out;  // popped, not yet retired
  logic [POS_W-1:0] ahead;
  insert_entry_t watched;

  assign pushed = push_valid && push_ready;

  logic watch_at;  // its place among the inserts on their way

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watching  <= 1'b0;
      watch_out <= 1'b0;
    end else if (!watching && !watch_out && pushed && watch_offer) begin
      watching <= 1'b1;
      watched  <= push_entry;
      ahead    <= POS_W'(count) - POS_W'(popped);
    end else if (watching && popped) begin
      if (ahead == '0) begin
        watching  <= 1'b0;
        watch_out <= 1'b1;
        watch_at  <= retire ? flight_valid[1] : flight_valid[0];
      end
      ahead <= ahead - 1'b1;
    end else if (watch_out && retire) begin
      if (!watch_at) watch_out <= 1'b0;
      watch_at <= 1'b0;
    end
  end

`ifndef REACH
  // INVARIANTS
  // The FIFO's pointers agree with its counts, the watched insert sits where the count ahead of it
  // says, in the head flops, in the RAM read data or in the RAM, and each port's pending count is
  // its inserts queued and on their way.
  localparam int unsigned ADDR_W = $clog2(FIFO_DEPTH);

  logic [$clog2(HEAD_DEPTH+1)-1:0] head_count;
  logic [$clog2(FIFO_DEPTH+1)-1:0] stored;
  logic fetching;
  logic [ADDR_W-1:0] read_addr;
  logic [ADDR_W-1:0] write_addr;
  logic [POS_W-1:0] in_ram;
  logic [ADDR_W-1:0] ram_index;
  insert_entry_t [HEAD_DEPTH-1:0] head_q;
  insert_entry_t ram_read;
  insert_entry_t ram_entry;
  logic [NUM_PORTS-1:0][POS_W-1:0] port_queued;
  logic [POS_W-1:0] total;

  assign head_count = u_queue.u_fifo.head_count;
  assign stored = u_queue.u_fifo.stored;
  assign fetching = u_queue.u_fifo.fetching;
  assign read_addr = u_queue.u_fifo.read_addr;
  assign write_addr = u_queue.u_fifo.write_addr;
  assign head_q = u_queue.u_fifo.head_q;
  assign ram_read = u_queue.u_fifo.u_ram.read_data;
  assign total = POS_W'(head_count) + POS_W'(fetching) + POS_W'(stored);
  assign in_ram = ahead - POS_W'(head_count) - POS_W'(fetching);
  assign ram_index = read_addr + ADDR_W'(in_ram);
  assign ram_entry = u_queue.u_fifo.u_ram.mem[ram_index];

  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      port_queued[port] = '0;
      for (int unsigned index = 0; index < HEAD_DEPTH; index++) begin
        if (index < 32'(head_count) && head_q[index].port == PORT_W'(port)) begin
          port_queued[port] = port_queued[port] + 1'b1;
        end
      end
      if (fetching && ram_read.port == PORT_W'(port)) port_queued[port] = port_queued[port] + 1'b1;
      for (int unsigned index = 0; index < FIFO_DEPTH; index++) begin
        if (index < 32'(stored)
            && insert_entry_t'(u_queue.u_fifo.u_ram.mem[read_addr+ADDR_W'(index)]).port == PORT_W'(port)) begin
          port_queued[port] = port_queued[port] + 1'b1;
        end
      end
      for (int unsigned slot = 0; slot < FLIGHT_DEPTH; slot++) begin
        if (flight_valid[slot] && flight_port[slot] == PORT_W'(port)) begin
          port_queued[port] = port_queued[port] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      queue_fifo_counts : assert (32'(head_count) <= HEAD_DEPTH && 32'(stored) <= FIFO_DEPTH
          && write_addr == read_addr + ADDR_W'(stored) && total == POS_W'(count)
          && 32'(total) <= FIFO_DEPTH && (32'(head_count) + 32'(fetching) <= HEAD_DEPTH));
      queue_flight : assert (flight_valid != 2'b10);
      queue_ready_room : assert (!u_queue.ready_q || 32'(total) < FIFO_DEPTH);
      if (watching) begin
        queue_watch_place : assert (ahead < total
            && ((32'(ahead) < 32'(head_count)) ? head_q[ahead] == watched
            : (ahead == POS_W'(head_count) && fetching) ? ram_read == watched
            : ram_entry == watched));
      end
      queue_watch_flight : assert (!watch_out || !watching && flight_valid[watch_at]
          && flight_port[watch_at] == watched.port);
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    always_comb begin
      if (rst_n) begin
        queue_port_count : assert (POS_W'(u_queue.port_count[port]) == port_queued[port]
            && 32'(port_queued[port]) <= FIFO_DEPTH + FLIGHT_DEPTH);
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_n) begin
      queue_no_drop : assert (!pushed || u_queue.room);
      queue_in_order : assert (!(watching && popped && ahead == '0) || head_entry == watched);
      queue_pending : assert (!(watching || watch_out) || pending[watched.port]);
      queue_closed : assert (open_q || !push_ready);
      queue_head_counted : assert (!head_valid || count != '0);
    end
  end
`else
  // REACH
  // Expected to fail, which shows that an insert can pass a full head and the RAM and leave.
  logic went_through_ram;

  always_ff @(posedge clk) begin
    if (!watching) went_through_ram <= 1'b0;
    else if (u_queue.u_fifo.stored != '0 && ahead > POS_W'(u_queue.u_fifo.head_count)) went_through_ram <= 1'b1;
  end

  always_comb begin
    if (rst_n) begin
      queue_through_ram : assert (!(watching && popped && ahead == '0 && went_through_ram));
    end
  end
`endif

endmodule
