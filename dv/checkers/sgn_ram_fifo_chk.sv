// Assertions on the RAM FIFO: order end to end, levels, and RAM access only behind a backlog.
module sgn_ram_fifo_chk #(
    parameter int unsigned DEPTH      = 64,
    parameter int unsigned WIDTH      = 8,
    parameter int unsigned HEAD_DEPTH = 8,
    parameter int unsigned STORED_W   = $clog2(DEPTH + 1),
    parameter int unsigned HEAD_W     = $clog2(HEAD_DEPTH + 1),
    parameter int unsigned COUNT_W    = $clog2(DEPTH + HEAD_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // PORTS
    input logic               push_valid,
    input logic               push_ready,
    input logic [  WIDTH-1:0] push_data,
    input logic               pop_valid,
    input logic               pop_ready,
    input logic [  WIDTH-1:0] pop_data,
    input logic [COUNT_W-1:0] count,

    // INTERNALS
    input logic                ram_write,
    input logic                fetch,
    input logic                fetching,
    input logic                head_push,
    input logic                head_room,
    input logic [STORED_W-1:0] stored,
    input logic [  HEAD_W-1:0] head_count
);

  logic push;
  logic pop;

  assign push = push_valid && push_ready;
  assign pop  = pop_valid && pop_ready;

  // LEVELS
  ready_unless_ram_full :
  assert property (@(posedge clk) disable iff (!rst_n) push_ready == (32'(stored) < DEPTH));

  ram_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(stored) <= DEPTH);

  no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> count != '0);

  closed_in_reset :
  assert property (@(posedge clk) !rst_n |-> !push_ready && !pop_valid);

  // RAM TRAFFIC
  ram_write_is_push :
  assert property (@(posedge clk) disable iff (!rst_n) ram_write |-> push);

  // A push the head can take while the RAM is idle must not cost a RAM write.
  bypass_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    push && (stored == '0) && !fetching && head_room |-> !ram_write);

  bypass_only_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    push && !ram_write |-> (stored == '0) && !fetching);

  fetch_only_when_stored :
  assert property (@(posedge clk) disable iff (!rst_n) fetch |-> stored != '0);

  fetched_data_fits :
  assert property (@(posedge clk) disable iff (!rst_n) head_push |-> head_room);

  // The head runs dry only when the RAM has nothing for it.
  head_kept_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    (stored != '0) && (32'(head_count) + 32'(fetching) < HEAD_DEPTH) |-> fetch);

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
        else
          $error(
              "sgn_ram_fifo: head %h, expected %h",
              pop_data,
              (expected.size() > 0) ? expected[0] : '0
          );
      end
      level_matches :
      assert (32'(count) == expected.size())
      else $error("sgn_ram_fifo: level %0d, %0d entries accepted", count, expected.size());
      if (pop && expected.size() > 0) void'(expected.pop_front());
      if (push) expected.push_back(push_data);
    end
  end

endmodule
