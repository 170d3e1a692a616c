// RAM wrapper that also keeps the first words of each segment in flops.
module sgn_ram_front #(
    parameter int unsigned DEPTH = 512,
    parameter int unsigned WIDTH = 32,  // bits stored in the RAM
    parameter int unsigned SEGMENTS = 1,
    parameter int unsigned FRONT = 4,  // words of each segment kept in flops
    parameter bit ONE_PORT = 1'b0,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk,

    // READ
    input  logic              read_enable,
    input  logic [ADDR_W-1:0] read_addr,
    output logic [ WIDTH-1:0] read_data,
    output logic              read_front,   // present read data came from the flops

    // WRITE
    input logic              write_enable,
    input logic [ADDR_W-1:0] write_addr,
    input logic [ WIDTH-1:0] write_data
);

  localparam int unsigned SEGMENT_W = (SEGMENTS > 1) ? $clog2(SEGMENTS) : 0;
  localparam int unsigned OFFSET_W = ADDR_W - SEGMENT_W;
  localparam int unsigned FRONT_WORDS = SEGMENTS * FRONT;
  localparam int unsigned FRONT_ADDR_W = (FRONT_WORDS > 1) ? $clog2(FRONT_WORDS) : 1;

  function automatic logic [FRONT_ADDR_W-1:0] front_index(logic [ADDR_W-1:0] addr);
    return FRONT_ADDR_W'((32'(addr) >> OFFSET_W) * FRONT + 32'(OFFSET_W'(addr)));
  endfunction

  logic write_front;
  logic read_from_front;
  logic ram_write;
  logic ram_read;
  // Packed, so synthesis keeps it as flops. The flow takes an unpacked array over 4,096 bits for a
  // RAM and refuses it.
  logic [FRONT_WORDS-1:0][WIDTH-1:0] front;
  logic [WIDTH-1:0] front_data;
  logic [WIDTH-1:0] ram_data;

  assign write_front = 32'(OFFSET_W'(write_addr)) < FRONT;
  assign read_from_front = 32'(OFFSET_W'(read_addr)) < FRONT;
  assign ram_write = write_enable && !write_front;
  assign ram_read = read_enable && !read_from_front;

  // FLOP WORDS
  always_ff @(posedge clk) begin
    if (write_enable && write_front) begin
      front[front_index(write_addr)] <= write_data;
    end
  end

  // A read of a flop word gives its copy one cycle later, as the RAM would answer.
  always_ff @(posedge clk) begin
    if (read_enable) begin
      read_front <= read_from_front;
      front_data <= front[front_index(read_addr)];
    end
  end

  assign read_data = read_front ? front_data : ram_data;

  // RAM
  // A one-port RAM gives the write priority. No user needs it for a read and a write in one cycle.
  if (ONE_PORT) begin : g_one_port
    sgn_ram_sp #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk   (clk),
        .enable(ram_write || ram_read),
        .write (ram_write),
        .addr  (ram_write ? write_addr : read_addr),
        .wdata (write_data),
        .rdata (ram_data)
    );
  end else begin : g_two_port
    sgn_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk         (clk),
        .read_enable (ram_read),
        .read_addr   (read_addr),
        .read_data   (ram_data),
        .write_enable(ram_write),
        .write_addr  (write_addr),
        .write_data  (write_data)
    );
  end

endmodule
