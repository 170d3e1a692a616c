// Walked-node table proved alone to hold one node per Alloc-ID and to answer every lookup from it.
module sgn_formal_cal_due
  import sgn_pkg::*;
  import sgn_cal_pkg::*;
(
    input logic clk,

    // FREE INPUTS
    input logic                fill,
    input logic  [ PORT_W-1:0] fill_port,
    input logic  [LOCAL_W-1:0] fill_local,
    input node_t               fill_node,
    input logic                drop_port,
    input logic  [ PORT_W-1:0] drop_port_index,
    input logic                forget,
    input logic  [ PORT_W-1:0] forget_port,
    input logic  [LOCAL_W-1:0] forget_local,
    input logic                take,
    input logic  [ PORT_W-1:0] take_port,
    input logic  [LOCAL_W-1:0] take_local,
    input logic                read,
    input logic  [ PORT_W-1:0] read_port,
    input logic  [LOCAL_W-1:0] read_local,
    input logic                lookup_req_valid,
    input logic  [ PORT_W-1:0] lookup_req_port,
    input logic  [LOCAL_W-1:0] lookup_req_local
);

  localparam int unsigned DEPTH = DUE_DEPTH;
  localparam int unsigned COUNT_W = $clog2(NUM_PORTS * ALLOCS_PER_PORT + 1);

  typedef logic [NUM_PORTS-1:0][ALLOCS_PER_PORT-1:0] key_set_t;
  typedef node_t [NUM_PORTS-1:0][ALLOCS_PER_PORT-1:0] key_nodes_t;

  // RESET
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // TABLE
  // The engine clock runs on every edge, as in every harness.
  logic present;
  node_t hit_node;
  logic lookup_rsp_valid;
  logic lookup_rsp_hit;
  node_service_t lookup_rsp_fixed_service;
  service_e lookup_rsp_service;
  logic [SI_W-1:0] lookup_rsp_si_max;
  logic [SI_W-1:0] lookup_rsp_offset;
  logic [RANGE_W-1:0] lookup_rsp_range;

  sgn_cal_due u_due (
      .clk                     (clk),
      .engine_clk              (clk),
      .rst_n                   (rst_n),
      .fill                    (fill),
      .fill_port               (fill_port),
      .fill_local              (fill_local),
      .fill_node               (fill_node),
      .drop_port               (drop_port),
      .drop_port_index         (drop_port_index),
      .forget                  (forget),
      .forget_port             (forget_port),
      .forget_local            (forget_local),
      .take                    (take),
      .take_port               (take_port),
      .take_local              (take_local),
      .read                    (read),
      .read_port               (read_port),
      .read_local              (read_local),
      .present                 (present),
      .hit_node                (hit_node),
      .lookup_req_valid        (lookup_req_valid),
      .lookup_req_port         (lookup_req_port),
      .lookup_req_local        (lookup_req_local),
      .lookup_rsp_valid        (lookup_rsp_valid),
      .lookup_rsp_hit          (lookup_rsp_hit),
      .lookup_rsp_fixed_service(lookup_rsp_fixed_service),
      .lookup_rsp_service      (lookup_rsp_service),
      .lookup_rsp_si_max       (lookup_rsp_si_max),
      .lookup_rsp_offset       (lookup_rsp_offset),
      .lookup_rsp_range        (lookup_rsp_range)
  );

  // MODEL
  // The contract as a set of held Alloc-IDs, each with the node of its last fill. The removals of
  // a cycle are applied first and its fill after them, and a fill is kept only when the table had
  // fewer than DEPTH nodes at the start of the cycle.
  key_set_t held;
  key_nodes_t held_node;
  key_set_t removed;
  logic [COUNT_W-1:0] held_count;
  logic room;
  logic [PORT_W-1:0] key_port;
  logic [LOCAL_W-1:0] key_local;

  always_comb begin
    held_count = '0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      for (int unsigned local_index = 0; local_index < ALLOCS_PER_PORT; local_index++) begin
        held_count = held_count + COUNT_W'(held[port][local_index]);
        removed[port][local_index] =
            take && take_port == PORT_W'(port) && take_local == LOCAL_W'(local_index)
            || forget && forget_port == PORT_W'(port) && forget_local == LOCAL_W'(local_index)
            || drop_port && drop_port_index == PORT_W'(port);
      end
    end
  end

  assign room = 32'(held_count) < DEPTH;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      held <= held & ~removed;
      if (fill && room) begin
        held[fill_port][fill_local] <= 1'b1;
        held_node[fill_port][fill_local] <= fill_node;
      end
    end
  end

  // ENVIRONMENT
  // A walk drops its port's nodes before its first fill and reads each node of the port at most
  // once, so no fill finds its Alloc-ID held. The placement takes only while it is busy, which is
  // never during a statistics read.
  always_comb begin
    if (rst_n) begin
      if (fill) assume (!held[fill_port][fill_local] || removed[fill_port][fill_local]);
      assume (!(take && read));
    end
  end

  // TABLE AS KEYS
  key_set_t table_held;
  key_nodes_t table_node;
  logic one_per_key;

  always_comb begin
    table_held = '0;
    table_node = '0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      for (int unsigned local_index = 0; local_index < ALLOCS_PER_PORT; local_index++) begin
        for (int unsigned entry = 0; entry < DEPTH; entry++) begin
          if (u_due.valid[entry] && u_due.port[entry] == PORT_W'(port)
              && u_due.local_index[entry] == LOCAL_W'(local_index)) begin
            table_held[port][local_index] = 1'b1;
            table_node[port][local_index] = table_node[port][local_index] | u_due.node[entry];
          end
        end
      end
    end
  end

  always_comb begin
    one_per_key = 1'b1;
    for (int unsigned entry = 0; entry < DEPTH; entry++) begin
      for (int unsigned other = entry + 1; other < DEPTH; other++) begin
        if (u_due.valid[entry] && u_due.valid[other] && u_due.port[entry] == u_due.port[other]
            && u_due.local_index[entry] == u_due.local_index[other]) begin
          one_per_key = 1'b0;
        end
      end
    end
  end

  // LAST CYCLE
  logic past_take;
  logic [PORT_W-1:0] past_take_port;
  logic [LOCAL_W-1:0] past_take_local;
  logic past_forget;
  logic [PORT_W-1:0] past_forget_port;
  logic [LOCAL_W-1:0] past_forget_local;
  logic past_drop;
  logic [PORT_W-1:0] past_drop_port;
  logic past_fill;
  logic [PORT_W-1:0] past_fill_port;
  logic [LOCAL_W-1:0] past_fill_local;
  node_t past_fill_node;
  logic past_free;
  key_set_t past_held;
  logic answer_present;
  node_t answer_node;

  assign key_port  = read ? read_port : take_port;
  assign key_local = read ? read_local : take_local;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      past_take <= 1'b0;
      past_forget <= 1'b0;
      past_drop <= 1'b0;
      past_fill <= 1'b0;
      answer_present <= 1'b0;
    end else begin
      past_take <= take;
      past_forget <= forget;
      past_drop <= drop_port;
      past_fill <= fill;
      answer_present <= held[key_port][key_local];
    end
    past_take_port <= take_port;
    past_take_local <= take_local;
    past_forget_port <= forget_port;
    past_forget_local <= forget_local;
    past_drop_port <= drop_port_index;
    past_fill_port <= fill_port;
    past_fill_local <= fill_local;
    past_fill_node <= fill_node;
    past_free <= u_due.valid != '1;
    past_held <= table_held;
    answer_node <= held_node[key_port][key_local];
  end

  // FIXED-PASS LOOKUP
  // The key is matched in the cycle after the request, against the table of that cycle.
  logic lookup_step;
  logic lookup_answer;
  logic [PORT_W-1:0] lookup_port;
  logic [LOCAL_W-1:0] lookup_local;
  logic lookup_hit;
  node_t lookup_node;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup_step   <= 1'b0;
      lookup_answer <= 1'b0;
    end else begin
      lookup_step   <= lookup_req_valid;
      lookup_answer <= lookup_step;
    end
    lookup_port  <= lookup_req_port;
    lookup_local <= lookup_req_local;
    lookup_hit   <= held[lookup_port][lookup_local];
    lookup_node  <= held_node[lookup_port][lookup_local];
  end

`ifndef REACH
  // INVARIANTS
  // The lookup stages hold the key and the answer of the request on its way.
  always_comb begin
    if (rst_n) begin
      due_lookup_stages : assert (u_due.lookup_valid == lookup_step
          && u_due.answer_valid == lookup_answer
          && (!lookup_step || u_due.lookup_port == lookup_port && u_due.lookup_local == lookup_local)
          && (!lookup_answer || u_due.answer_hit == lookup_hit));
    end
  end

  logic nodes_as_filled;
  logic drop_cleared;

  always_comb begin
    nodes_as_filled = 1'b1;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      for (int unsigned local_index = 0; local_index < ALLOCS_PER_PORT; local_index++) begin
        if (held[port][local_index]
            && table_node[port][local_index] != held_node[port][local_index]) begin
          nodes_as_filled = 1'b0;
        end
      end
    end
    drop_cleared = 1'b1;
    for (int unsigned local_index = 0; local_index < ALLOCS_PER_PORT; local_index++) begin
      if (table_held[past_drop_port][local_index] && !(past_fill && past_fill_port == past_drop_port
          && past_fill_local == LOCAL_W'(local_index))) begin
        drop_cleared = 1'b0;
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_n) begin
      due_one_per_key : assert (one_per_key);
      due_as_model : assert (table_held == held);
      due_node_as_filled : assert (nodes_as_filled);

      // Removals, unless the same cycle filled the Alloc-ID again
      if (past_take && !(past_fill && past_fill_port == past_take_port
          && past_fill_local == past_take_local)) begin
        due_take_removes : assert (!table_held[past_take_port][past_take_local]);
      end
      if (past_forget && !(past_fill && past_fill_port == past_forget_port
          && past_fill_local == past_forget_local)) begin
        due_forget_removes : assert (!table_held[past_forget_port][past_forget_local]);
      end
      if (past_drop) due_drop_removes : assert (drop_cleared);

      // Fills
      if (past_fill && past_free) begin
        due_fill_adds : assert (table_held[past_fill_port][past_fill_local]
            && table_node[past_fill_port][past_fill_local] == past_fill_node);
      end
      if (past_fill && !past_free) due_fill_refused : assert ((table_held & ~past_held) == '0);

      // Answers
      due_take_answer : assert (present == answer_present && (!present || hit_node == answer_node));
      due_lookup_answer : assert (lookup_rsp_valid == lookup_answer
          && (!lookup_rsp_valid || lookup_rsp_hit == lookup_hit)
          && (!lookup_rsp_hit || lookup_rsp_fixed_service == lookup_node.fixed_service
          && lookup_rsp_service == lookup_node.service && lookup_rsp_si_max == lookup_node.si_max
          && lookup_rsp_offset == lookup_node.offset && lookup_rsp_range == lookup_node.range));
    end
  end
`else
  // REACH
  // Expected to fail, which shows that a fill refused by a full table, a take that frees an entry
  // and a later fill end in a fixed-pass hit on the Alloc-ID filled last.
  logic refused;
  logic freed;
  logic refilled;
  logic [PORT_W-1:0] refill_port;
  logic [LOCAL_W-1:0] refill_local;
  logic [PORT_W-1:0] answer_port;
  logic [LOCAL_W-1:0] answer_local;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refused  <= 1'b0;
      freed    <= 1'b0;
      refilled <= 1'b0;
    end else begin
      if (fill && !room) refused <= 1'b1;
      if (refused && take && held[take_port][take_local]) freed <= 1'b1;
      if (freed && fill && room) begin
        refilled <= 1'b1;
        refill_port <= fill_port;
        refill_local <= fill_local;
      end
    end
    answer_port  <= lookup_port;
    answer_local <= lookup_local;
  end

  always_comb begin
    if (rst_n) begin
      due_refill_hit : assert (!(refilled && lookup_rsp_hit && answer_port == refill_port
          && answer_local == refill_local));
    end
  end
`endif

endmodule
