// Small synchronous FIFO held in flops.
module sgn_fifo #(
    parameter  int unsigned DEPTH   = 4,
    parameter  int unsigned WIDTH   = 8,
    localparam int unsigned INDEX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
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

  localparam logic [INDEX_W-1:0] LAST_INDEX = INDEX_W'(DEPTH - 1);

  logic [WIDTH-1:0] entries[DEPTH];
  logic [INDEX_W-1:0] write_index;
  logic [INDEX_W-1:0] read_index;
  logic write;
  logic read;

  // A full FIFO takes no push even in a cycle that pops, which keeps push_ready off pop_ready.
  assign push_ready = rst_n && (count != COUNT_W'(DEPTH));
  assign pop_valid = rst_n && (count != '0);
  assign pop_data = entries[read_index];
  assign write = push_valid && push_ready;
  assign read = pop_valid && pop_ready;

  // POINTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_index <= '0;
      read_index  <= '0;
      count       <= '0;
    end else begin
      if (write) write_index <= (write_index == LAST_INDEX) ? '0 : write_index + 1'b1;
      if (read) read_index <= (read_index == LAST_INDEX) ? '0 : read_index + 1'b1;
      count <= count + COUNT_W'(write) - COUNT_W'(read);
    end
  end

  // STORAGE
  always_ff @(posedge clk) begin
    if (write) entries[write_index] <= push_data;
  end

endmodule
