// Synchronous FIFO held in a two-port RAM behind a few entries of flops at its head.
module sgn_ram_fifo #(
    parameter  int unsigned DEPTH      = 64,
    parameter  int unsigned WIDTH      = 8,
    parameter  int unsigned HEAD_DEPTH = 8,
    localparam int unsigned ADDR_W     = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned STORED_W   = $clog2(DEPTH + 1),
    localparam int unsigned HEAD_W     = $clog2(HEAD_DEPTH + 1),
    localparam int unsigned COUNT_W    = $clog2(DEPTH + HEAD_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // PUSH
    input  logic             push_valid,
    output logic             push_ready,
    input  logic [WIDTH-1:0] push_data,

    // POP
    output logic             pop_valid,
    input  logic             pop_ready,
    output logic [WIDTH-1:0] pop_data,

    output logic [COUNT_W-1:0] count
);

  localparam logic [ADDR_W-1:0] LAST_ADDR = ADDR_W'(DEPTH - 1);

  logic [ADDR_W-1:0] write_addr;
  logic [ADDR_W-1:0] read_addr;
  logic [STORED_W-1:0] stored;  // entries in the RAM
  logic fetching;  // RAM read data arrives this cycle
  logic push;
  logic pop;
  logic bypass;
  logic ram_write;
  logic fetch;
  logic [WIDTH-1:0] ram_data;

  logic head_push;
  logic head_room;
  logic [WIDTH-1:0] head_data;
  logic [HEAD_DEPTH-1:0][WIDTH-1:0] head_q;
  logic [HEAD_DEPTH-1:0][WIDTH-1:0] head_d;
  logic [HEAD_W-1:0] head_count;
  logic [HEAD_W-1:0] head_count_d;

  // Every push that the RAM has room for is taken, because a push goes to the RAM whenever the
  // head cannot take it.
  assign push_ready = rst_n && (stored != STORED_W'(DEPTH));
  assign push = push_valid && push_ready;
  assign pop = pop_valid && pop_ready;
  assign count = COUNT_W'(stored) + COUNT_W'(fetching) + COUNT_W'(head_count);

  // ROUTING
  // A push goes straight to the head while the RAM holds none and nothing is on its way out of it,
  // so a queue that stays shallow never touches its RAM. A fetch is issued only if its data will
  // fit the head, counting the fetch in flight and a pop in the same cycle.
  assign bypass = push && (stored == '0) && !fetching && head_room;
  assign ram_write = push && !bypass;
  assign fetch = (stored != '0) && (32'(head_count) + 32'(fetching) < HEAD_DEPTH + 32'(pop));

  // STORAGE
  sgn_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk         (clk),
      .read_enable (fetch),
      .read_addr   (read_addr),
      .read_data   (ram_data),
      .write_enable(ram_write),
      .write_addr  (write_addr),
      .write_data  (push_data)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_addr <= '0;
      read_addr  <= '0;
      stored     <= '0;
      fetching   <= 1'b0;
    end else begin
      if (ram_write) write_addr <= (write_addr == LAST_ADDR) ? '0 : write_addr + 1'b1;
      if (fetch) read_addr <= (read_addr == LAST_ADDR) ? '0 : read_addr + 1'b1;
      stored   <= stored + STORED_W'(ram_write) - STORED_W'(fetch);
      fetching <= fetch;
    end
  end

  // HEAD
  // The head is a shift register, so the oldest entry always comes straight from a flop and the
  // logic behind pop_data starts at a register.
  assign head_push = fetching || bypass;
  assign head_data = fetching ? ram_data : push_data;
  assign head_room = head_count != HEAD_W'(HEAD_DEPTH);
  assign pop_valid = rst_n && (head_count != '0);
  assign pop_data  = head_q[0];

  always_comb begin
    int unsigned fill;

    head_d = head_q;
    fill   = int'(head_count);
    if (pop) begin
      for (int unsigned index = 0; index + 1 < HEAD_DEPTH; index++) begin
        head_d[index] = head_q[index+1];
      end
      fill--;
    end
    if (head_push) begin
      head_d[fill] = head_data;
      fill++;
    end
    head_count_d = HEAD_W'(fill);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) head_count <= '0;
    else head_count <= head_count_d;
  end

  always_ff @(posedge clk) begin
    head_q <= head_d;
  end

endmodule
