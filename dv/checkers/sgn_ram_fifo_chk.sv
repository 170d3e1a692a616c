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

  assign push = push_valid && push_ready;

  // ORDER AND LEVEL
  // The flop FIFO checker follows the accepted entries. Its flags are not exact here, because the
  // head can be empty while an entry is on its way out of the RAM.
  sgn_fifo_chk #(
      .DEPTH      (DEPTH + HEAD_DEPTH),
      .WIDTH      (WIDTH),
      .COUNT_W    (COUNT_W),
      .EXACT_FLAGS(1'b0)
  ) u_order_chk (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data (push_data),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (pop_data),
      .count     (count)
  );

  ready_unless_ram_full :
  assert property (@(posedge clk) disable iff (!rst_n) push_ready == (32'(stored) < DEPTH));

  ram_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(stored) <= DEPTH);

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

endmodule
