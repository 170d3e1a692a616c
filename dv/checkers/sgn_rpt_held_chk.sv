// Assertions on the report buffer.
module sgn_rpt_held_chk
  import sgn_pkg::*;
  import sgn_rpt_pkg::*;
#(
    parameter int unsigned BACKLOG_W = 6
) (
    input logic clk,
    input logic rst_n,

    input logic [   NUM_PORTS-1:0][HELD_ENTRIES-1:0] entry_valid,
    input logic [   NUM_PORTS-1:0][HELD_ENTRIES-1:0] look_hits,
    input logic [   NUM_PORTS-1:0]                   look_release,
    input logic [   NUM_PORTS-1:0][      HELD_W-1:0] look_index,
    input logic [HELD_ENTRIES-1:0]                   query_hits,
    input logic [      PORT_W-1:0]                   query_port,
    input logic                                      query_hit,
    input logic                                      query_closed,
    input logic                                      put_valid,
    input logic [      HELD_W-1:0]                   put_index,
    input logic                                      close_valid,
    input logic [   NUM_PORTS-1:0]                   port_held,
    input logic [   NUM_PORTS-1:0]                   writing,
    input logic [   NUM_PORTS-1:0]                   orphan_valid,
    input logic                                      orphan_take,
    input logic [      PORT_W-1:0]                   orphan_port,
    input logic [   NUM_PORTS-1:0][   BACKLOG_W-1:0] backlog,
    input logic [   NUM_PORTS-1:0]                   drop_pulse,
    input logic                                      clock_enable
);

  // ONE ENTRY PER ALLOC-ID
  query_one_entry :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(query_hits));

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    look_one_entry :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(look_hits[p]));

    // A record joins an entry only while no write of its word can take the entry out.
    no_put_and_release :
    assert property (@(posedge clk) disable iff (!rst_n)
      put_valid && query_port == PORT_W'(p) && look_release[p] |-> look_index[p] != put_index);

    backlog_room :
    assert property (@(posedge clk) disable iff (!rst_n) int'(backlog[p]) <= (1 << BACKLOG_W) - 5);

    drops_clocked :
    assert property (@(posedge clk) disable iff (!rst_n) backlog[p] != '0 |-> clock_enable);

    drop_pulse_counted :
    assert property (@(posedge clk) disable iff (!rst_n) drop_pulse[p] |-> backlog[p] != '0);
  end

  // INGEST ACTIONS
  put_into_open_entry :
  assert property (@(posedge clk) disable iff (!rst_n) put_valid && query_hit |-> !query_closed);

  close_on_hit :
  assert property (@(posedge clk) disable iff (!rst_n) close_valid |-> query_hit && !query_closed);

  orphan_taken_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    orphan_take |-> orphan_valid[orphan_port] && !port_held[orphan_port] && !writing[orphan_port]);

  // A commit or job write still on its way to the bank would take a new entry out without
  // applying it, so the sequencer must have let every such write reach the bank before it lets
  // the port's records in.
  put_after_writes :
  assert property (@(posedge clk) disable iff (!rst_n) put_valid |-> !writing[query_port]);

  // A record applied at once by its read-modify-write takes the entry along, and a commit or job
  // write still on its way could write an older copy of the word over both.
  close_after_writes :
  assert property (@(posedge clk) disable iff (!rst_n) close_valid |-> !writing[query_port]);

  put_or_close :
  assert property (@(posedge clk) disable iff (!rst_n) !(put_valid && close_valid));

  // RESET
  empty_after_reset :
  assert property (@(posedge clk) !$past(rst_n) && rst_n |-> entry_valid == '0);

endmodule
