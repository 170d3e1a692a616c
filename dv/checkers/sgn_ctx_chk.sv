module sgn_ctx_chk
  import sgn_pkg::*;
#(
    parameter int unsigned NUM_CLIENTS = 5,
    parameter int unsigned INDIRECT = 4,
    parameter int unsigned MERGE = 1,
    parameter int unsigned NUM_PORT_CLIENTS = 4,
    parameter int unsigned WAIT_LIMIT = 16
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // CLIENTS
    input logic        [NUM_CLIENTS-1:0]              req_valid,
    input logic        [NUM_CLIENTS-1:0]              req_ready,
    input ctx_op_e     [NUM_CLIENTS-1:0]              req_op,
    input logic        [NUM_CLIENTS-1:0][ PORT_W-1:0] req_port,
    input logic        [NUM_CLIENTS-1:0][LOCAL_W-1:0] req_local,
    input alloc_word_t [NUM_CLIENTS-1:0]              req_wdata,
    input alloc_word_t [NUM_CLIENTS-1:0]              req_mask,
    input tally_t      [NUM_CLIENTS-1:0]              req_tally,
    input logic        [NUM_CLIENTS-1:0]              rsp_valid,

    // CLIENT PORTS
    input logic [NUM_PORT_CLIENTS-1:0] port_valid,
    input logic [NUM_PORT_CLIENTS-1:0] port_ready,
    input logic [NUM_PORT_CLIENTS-1:0] skid_valid,
    input logic                        merge_valid,
    input logic                        merge_ready,
    input logic                        merge_skid_valid,
    input logic                        stat_rsp_valid,
    input logic                        indirect_stat_valid,

    // BANKS
    input logic                                  sweeping,
    input logic                                  clock_enable,
    input logic [NUM_PORTS-1:0][NUM_CLIENTS-1:0] bank_grant,
    input logic [NUM_PORTS-1:0]                  ram_read,
    input logic [NUM_PORTS-1:0]                  ram_write,
    input logic [NUM_PORTS-1:0]                  event_full,
    input logic [NUM_PORTS-1:0]                  event_push,
    input logic [NUM_PORTS-1:0]                  event_room
);

  // The winner at a bank may wait up to three cycles for the writes ahead of it to drain.
  localparam int unsigned MAX_INDIRECT_WAIT = WAIT_LIMIT + 3;
  localparam int unsigned STALL_W = $clog2(MAX_INDIRECT_WAIT + 2);
  localparam int unsigned OP_W = $bits(ctx_op_e);
  localparam int unsigned REQUEST_BITS = OP_W + PORT_W + LOCAL_W + 2 * ALLOC_WORD_W + $bits(
      tally_t
  );

  // CLIENT HANDSHAKES
  for (genvar client = 0; client < NUM_CLIENTS; client++) begin : g_client
    logic accepted;
    logic answered;
    logic [CTX_RSP_LATENCY-1:0] rsp_due;
    logic [REQUEST_BITS-1:0] request;
    logic [REQUEST_BITS-1:0] request_q;

    assign request = {
      req_op[client],
      req_port[client],
      req_local[client],
      req_wdata[client],
      req_mask[client],
      req_tally[client]
    };
    assign accepted = req_valid[client] && req_ready[client];
    assign answered = accepted && !(req_op[client] inside {CTX_WRITE, CTX_NODE_BYTES});

    // Under Verilator 5.052, $stable of this concatenation reads stale values, so the previous
    // request is kept in a flop of our own.
    always_ff @(posedge clk) begin
      request_q <= request;
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        rsp_due <= '0;
      end else begin
        rsp_due <= {rsp_due[CTX_RSP_LATENCY-2:0], answered};
      end
    end

    request_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      req_valid[client] && !req_ready[client] |=> req_valid[client] && (request == request_q));

    op_legal :
    assert property (@(posedge clk) disable iff (!rst_n)
      req_valid[client] |-> req_op[client] inside {
        CTX_READ, CTX_WRITE, CTX_ACTIVATE, CTX_MERGE, CTX_SUB_REQUEST, CTX_READ_STAT,
        CTX_NODE_BYTES});

    node_bytes_not_empty :
    assert property (@(posedge clk) disable iff (!rst_n)
      req_valid[client] && (req_op[client] == CTX_NODE_BYTES) |-> req_wdata[client].delta.granted != '0);

    accept_after_init :
    assert property (@(posedge clk) accepted |-> rst_n && init_done);

    ready_low_until_init :
    assert property (@(posedge clk) !init_done |-> !req_ready[client]);

    response_follows_accept :
    assert property (@(posedge clk) disable iff (!rst_n)
      answered |-> ##CTX_RSP_LATENCY rsp_valid[client]);

    // Written as an equality so that a response without a matching accept, or one surviving a
    // reset, fails as well.
    response_exact :
    assert property (@(posedge clk) rsp_valid[client] == (rst_n && rsp_due[CTX_RSP_LATENCY-1]));
  end

  // SKID ENTRIES
  // A port takes a request only into an empty skid entry, and the entry leaves only through its
  // bank, so nothing accepted is lost or taken twice.
  for (genvar index = 0; index < NUM_PORT_CLIENTS; index++) begin : g_port
    ready_only_when_empty :
    assert property (@(posedge clk) disable iff (!rst_n) skid_valid[index] |-> !port_ready[index]);

    ready_after_init :
    assert property (@(posedge clk) port_ready[index] |-> rst_n && init_done);
  end

  merge_ready_only_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) merge_skid_valid |-> !merge_ready);

  merge_waits_in_skid :
  assert property (@(posedge clk) disable iff (!rst_n)
    merge_valid && merge_ready && !req_ready[MERGE] |=> merge_skid_valid);

  // The reset clears the answer flop, whatever the statistics side offered in that cycle.
  stat_answer_registered :
  assert property (@(posedge clk) disable iff (!rst_n) indirect_stat_valid == $past(
      stat_rsp_valid && rst_n
  ));

  // INDIRECT PROGRESS
  logic [STALL_W-1:0] indirect_stall;
  logic indirect_waiting;

  assign indirect_waiting = init_done && req_valid[INDIRECT] && !req_ready[INDIRECT];

  // A bank whose event FIFO has no room for another op holds every client, so the wait counts from
  // the last cycle of such a hold.
  always_ff @(posedge clk) begin
    if (!rst_n || !indirect_waiting || event_full[req_port[INDIRECT]]) begin
      indirect_stall <= '0;
    end else if (indirect_stall != STALL_W'(MAX_INDIRECT_WAIT + 1)) begin
      indirect_stall <= indirect_stall + 1'b1;
    end
  end

  indirect_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
    indirect_waiting |-> indirect_stall < STALL_W'(MAX_INDIRECT_WAIT));

  // INIT
  init_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !init_done);

  init_stays_done :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |=> init_done);

  sweep_clocked :
  assert property (@(posedge clk) disable iff (!rst_n) sweeping |-> clock_enable);

  // BANK PIPELINES
  for (genvar bank = 0; bank < NUM_PORTS; bank++) begin : g_bank
    one_accept_per_bank :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bank_grant[bank]));

    word_ram_one_access :
    assert property (@(posedge clk) disable iff (!rst_n) !(ram_read[bank] && ram_write[bank]));

    sweep_owns_ram :
    assert property (@(posedge clk) disable iff (!rst_n)
      sweeping |-> !(ram_read[bank] || ram_write[bank]));

    event_never_dropped :
    assert property (@(posedge clk) disable iff (!rst_n) event_push[bank] |-> event_room[bank]);

    access_clocked :
    assert property (@(posedge clk) disable iff (!rst_n)
      (ram_read[bank] || ram_write[bank]) |-> clock_enable);
  end

endmodule
