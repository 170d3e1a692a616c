// Assertions on the flop FIFO: no push when full, no pop when empty, and first in first out.
module sgn_fifo_chk #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned WIDTH = 8,
    parameter int unsigned COUNT_W = $clog2(DEPTH + 1),
    parameter bit EXACT_FLAGS = 1'b1  // ready and valid follow the level alone
) (
    input logic clk,
    input logic rst_n,

    input logic               push_valid,
    input logic               push_ready,
    input logic [  WIDTH-1:0] push_data,
    input logic               pop_valid,
    input logic               pop_ready,
    input logic [  WIDTH-1:0] pop_data,
    input logic [COUNT_W-1:0] count
);

  logic write;
  logic read;

  assign write = push_valid && push_ready;
  assign read  = pop_valid && pop_ready;

  // LEVEL
  count_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) <= DEPTH);

  no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) write |-> 32'(count) < DEPTH);

  no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) read |-> count != '0);

  if (EXACT_FLAGS) begin : g_flags
    ready_unless_full :
    assert property (@(posedge clk) disable iff (!rst_n) push_ready == (32'(count) < DEPTH));

    valid_unless_empty :
    assert property (@(posedge clk) disable iff (!rst_n) pop_valid == (count != '0));
  end

  closed_in_reset :
  assert property (@(posedge clk) !rst_n |-> !push_ready && !pop_valid);

  // ORDER
  // A queue of the accepted entries is kept beside the FIFO. The head must match it in every
  // cycle that offers an entry, not only when the entry is taken.
  logic [WIDTH-1:0] expected[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      expected.delete();
    end else begin
      if (pop_valid) begin
        entry_in_order :
        assert (expected.size() > 0 && pop_data == expected[0])
        else $error("%m: head %h, expected %h", pop_data, (expected.size() > 0) ? expected[0] : '0);
      end
      level_matches :
      assert (32'(count) == expected.size())
      else $error("%m: level %0d, %0d entries accepted", count, expected.size());
      if (read && expected.size() > 0) void'(expected.pop_front());
      if (write) expected.push_back(push_data);
    end
  end

endmodule
