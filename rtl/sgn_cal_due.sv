// Walked SImax nodes kept for their re-insert and looked up by the fixed pass.
module sgn_cal_due
  import sgn_pkg::*;
  import sgn_cal_pkg::*;
(
    input logic clk,
    input logic engine_clk,
    input logic rst_n,

    // NODES AS WALKED
    input logic                fill,
    input logic  [ PORT_W-1:0] fill_port,
    input logic  [LOCAL_W-1:0] fill_local,
    input node_t               fill_node,

    // ENTRIES DROPPED
    input logic               drop_port,        // the port starts a walk
    input logic [ PORT_W-1:0] drop_port_index,
    input logic               forget,           // a commit rewrites the node
    input logic [ PORT_W-1:0] forget_port,
    input logic [LOCAL_W-1:0] forget_local,

    // LOOKUP BY AN INSERT, WHICH TAKES THE ENTRY, OR BY A STATISTICS READ
    input  logic                take,
    input  logic  [ PORT_W-1:0] take_port,
    input  logic  [LOCAL_W-1:0] take_local,
    input  logic                read,        // the statistics read holds the key
    input  logic  [ PORT_W-1:0] read_port,
    input  logic  [LOCAL_W-1:0] read_local,
    output logic                present,     // for the key and table of the last cycle
    output node_t               hit_node,

    // LOOKUP BY THE FIXED PASS
    input  logic                        lookup_req_valid,
    input  logic          [ PORT_W-1:0] lookup_req_port,
    input  logic          [LOCAL_W-1:0] lookup_req_local,
    output logic                        lookup_rsp_valid,
    output logic                        lookup_rsp_hit,
    output node_service_t               lookup_rsp_fixed_service,
    output service_e                    lookup_rsp_service,
    output logic          [   SI_W-1:0] lookup_rsp_si_max,
    output logic          [   SI_W-1:0] lookup_rsp_offset,
    output logic          [RANGE_W-1:0] lookup_rsp_range
);

  localparam int unsigned DEPTH = DUE_DEPTH;

  typedef struct packed {
    node_service_t fixed_service;
    service_e service;
    logic [SI_W-1:0] si_max;
    logic [SI_W-1:0] offset;
    logic [RANGE_W-1:0] range;
  } answer_t;

  if (NODE_RSP_LATENCY != 2) begin : g_latency_check
    $error("the lookup answers in two cycles, NODE_RSP_LATENCY is %0d", NODE_RSP_LATENCY);
  end

  logic [DEPTH-1:0] valid;
  logic [DEPTH-1:0][PORT_W-1:0] port;
  logic [DEPTH-1:0][LOCAL_W-1:0] local_index;
  node_t [DEPTH-1:0] node;

  logic [DEPTH-1:0] take_match;
  logic [DEPTH-1:0] forget_match;
  logic [DEPTH-1:0] drop_match;
  logic [DEPTH-1:0] free_below;
  logic [DEPTH-1:0] free_one;

  logic [PORT_W-1:0] key_port;
  logic [LOCAL_W-1:0] key_local;
  logic take_present;
  node_t take_node;

  // MATCHES
  assign key_port  = read ? read_port : take_port;
  assign key_local = read ? read_local : take_local;

  always_comb begin
    take_node = '0;
    for (int unsigned entry = 0; entry < DEPTH; entry++) begin
      take_match[entry] = valid[entry] && (port[entry] == key_port)
          && (local_index[entry] == key_local);
      forget_match[entry] = valid[entry] && (port[entry] == forget_port)
          && (local_index[entry] == forget_local);
      drop_match[entry] = valid[entry] && (port[entry] == drop_port_index);
      if (take_match[entry]) take_node = take_node | node[entry];
    end
  end

  assign take_present = take_match != '0;

  // Every output of the table comes from a flop. The answer to a take lookup is therefore a cycle
  // old, and the caller takes an entry only while the key and the table are those of the cycle
  // before. The entry is cleared through the match of its own cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) present <= 1'b0;
    else present <= take_present;
  end

  always_ff @(posedge clk) begin
    hit_node <= take_node;
  end

  // FREE ENTRY
  // The lowest free entry as a one-hot mask, found by a prefix OR so that the search is
  // logarithmic in the depth of the table.
  always_comb begin
    free_below = ~valid << 1;
    for (int unsigned step = 1; step < DEPTH; step = step * 2) begin
      free_below = free_below | (free_below << step);
    end
    free_one = ~valid & ~free_below;
  end


  // A walk fills while the placement is stopped, so a fill never meets a take. A node that finds
  // no free entry is read again by its insert.
  always_ff @(posedge engine_clk) begin
    if (!rst_n) begin
      valid <= '0;
    end else begin
      for (int unsigned entry = 0; entry < DEPTH; entry++) begin
        if ((take && take_match[entry]) || (forget && forget_match[entry])
            || (drop_port && drop_match[entry])) begin
          valid[entry] <= 1'b0;
        end
      end
      for (int unsigned entry = 0; entry < DEPTH; entry++) begin
        if (fill && free_one[entry]) valid[entry] <= 1'b1;
      end
    end
  end

  always_ff @(posedge engine_clk) begin
    for (int unsigned entry = 0; entry < DEPTH; entry++) begin
      if (fill && free_one[entry]) begin
        port[entry] <= fill_port;
        local_index[entry] <= fill_local;
        node[entry] <= fill_node;
      end
    end
  end

  // FIXED PASS LOOKUP
  // Runs on the free clock, because the fixed pass looks up while the calendar engines are
  // stopped. The request is registered and matched in the next cycle, so the associative match
  // and the answer mux are the only logic between two flops.
  logic lookup_valid;
  logic [PORT_W-1:0] lookup_port;
  logic [LOCAL_W-1:0] lookup_local;
  logic [DEPTH-1:0] lookup_match;
  answer_t lookup_answer;
  logic answer_valid;
  logic answer_hit;
  answer_t answer;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup_valid <= 1'b0;
      answer_valid <= 1'b0;
    end else begin
      lookup_valid <= lookup_req_valid;
      answer_valid <= lookup_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_req_valid) begin
      lookup_port  <= lookup_req_port;
      lookup_local <= lookup_req_local;
    end
  end

  always_comb begin
    lookup_answer = '0;
    for (int unsigned entry = 0; entry < DEPTH; entry++) begin
      lookup_match[entry] = valid[entry] && (port[entry] == lookup_port)
          && (local_index[entry] == lookup_local);
      if (lookup_match[entry]) begin
        lookup_answer = lookup_answer | answer_t'({
          node[entry].fixed_service,
          node[entry].service,
          node[entry].si_max,
          node[entry].offset,
          node[entry].range
        });
      end
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_valid) begin
      answer_hit <= lookup_match != '0;
      answer <= lookup_answer;
    end
  end

  assign lookup_rsp_valid = answer_valid;
  assign lookup_rsp_hit = answer_valid && answer_hit;
  assign lookup_rsp_fixed_service = answer.fixed_service;
  assign lookup_rsp_service = answer.service;
  assign lookup_rsp_si_max = answer.si_max;
  assign lookup_rsp_offset = answer.offset;
  assign lookup_rsp_range = answer.range;

endmodule
