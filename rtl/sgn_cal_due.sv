// Walked SImax nodes kept until their re-insert, so the insert need not read its node again.
module sgn_cal_due
  import sgn_pkg::*;
  import sgn_cal_pkg::*;
(
    input logic clk,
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

    // LOOKUP BY AN INSERT, WHICH TAKES THE ENTRY
    input  logic                take,
    input  logic  [ PORT_W-1:0] take_port,
    input  logic  [LOCAL_W-1:0] take_local,
    output logic                hit,
    output node_t               hit_node
);

  localparam int unsigned DEPTH = DUE_DEPTH;
  localparam int unsigned INDEX_W = $clog2(DEPTH);

  logic [DEPTH-1:0] valid;
  logic [DEPTH-1:0][PORT_W-1:0] port;
  logic [DEPTH-1:0][LOCAL_W-1:0] local_index;
  node_t [DEPTH-1:0] node;

  logic [DEPTH-1:0] take_match;
  logic [DEPTH-1:0] forget_match;
  logic [DEPTH-1:0] drop_match;
  logic free_found;
  logic [INDEX_W-1:0] free_index;

  // MATCHES
  always_comb begin
    hit_node = '0;
    for (int unsigned entry = 0; entry < DEPTH; entry++) begin
      take_match[entry] = valid[entry] && (port[entry] == take_port)
          && (local_index[entry] == take_local);
      forget_match[entry] = valid[entry] && (port[entry] == forget_port)
          && (local_index[entry] == forget_local);
      drop_match[entry] = valid[entry] && (port[entry] == drop_port_index);
      if (take_match[entry]) hit_node = hit_node | node[entry];
    end
  end

  assign hit = take && (take_match != '0);

  // FREE ENTRY
  always_comb begin
    free_found = 1'b0;
    free_index = '0;
    for (int entry = DEPTH - 1; entry >= 0; entry--) begin
      if (!valid[entry]) begin
        free_found = 1'b1;
        free_index = INDEX_W'(entry);
      end
    end
  end

  // A walk fills while the placement is stopped, so a fill never meets a take. A node that finds
  // no free entry is read again by its insert.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
    end else begin
      for (int unsigned entry = 0; entry < DEPTH; entry++) begin
        if ((take && take_match[entry]) || (forget && forget_match[entry])
            || (drop_port && drop_match[entry])) begin
          valid[entry] <= 1'b0;
        end
      end
      if (fill && free_found) valid[free_index] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (fill && free_found) begin
      port[free_index] <= fill_port;
      local_index[free_index] <= fill_local;
      node[free_index] <= fill_node;
    end
  end

endmodule
