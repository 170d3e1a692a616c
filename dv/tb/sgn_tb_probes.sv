// verilator lint_off DECLFILENAME
// The two probe modules and their bind statements share one file.
// verilator lint_off WIDTHEXPAND
// Enable bits are added to a 64-bit counter.
// verilator lint_off BLKSEQ
// The counters are class members, which take no nonblocking assignment.

// RAM ACTIVITY PROBE
// One per RAM wrapper instance. A cycle with both ports of a 1R1W wrapper enabled counts two.
module sgn_tb_ram_probe (
    input logic clk,
    input logic first_enable,
    input logic second_enable
);
  import sgn_tb_pkg::*;

  sgn_activity_counter counter;

  initial begin
    counter = new($sformatf("%m"));
    sgn_activity_counter::rams.push_back(counter);
  end

  always @(posedge clk)
    if (sgn_activity_counter::counting && counter != null)
      counter.count += 64'(first_enable === 1'b1) + 64'(second_enable === 1'b1);
endmodule

// CLOCK-ENABLE PROBE
// One per clock gate, counting the cycles of the free-running clock in which the enable is on.
module sgn_tb_gate_probe (
    input logic clk,
    input logic enable
);
  import sgn_tb_pkg::*;

  sgn_activity_counter counter;

  initial begin
    counter = new($sformatf("%m"));
    sgn_activity_counter::gates.push_back(counter);
  end

  always @(posedge clk) if (sgn_activity_counter::counting && counter != null && enable === 1'b1) counter.count++;
endmodule

// WORD ACCESS CAUSES OF THE GUARANTEED PASSES
// Ops are seen as the context join takes them, on the free clock like the join. The node answers
// are mirrored on the cycles the pass clock runs, so the fixed-pass read of each answer knows
// whether its node was in the walked-node table.
module sgn_tb_gtd_cause_probe
  import sgn_pkg::*;
(
    input logic                clk,
    input logic                gate_enable,
    input logic                job_accept,
    input logic                demand_pass,
    input logic                req_valid,
    input logic                req_ready,
    input ctx_op_e             req_op,
    input logic [ PORT_W-1:0]  req_port,
    input logic [LOCAL_W-1:0]  req_local,
    input map_mask_t           hit_maps,
    input logic                answer_arrives,
    input logic                answer_pop
);
  import sgn_tb_pkg::*;

  sgn_word_causes::look_e answers[$];

  always @(posedge clk) begin
    sgn_word_causes::look_e head;
    int unsigned key;
    sgn_word_causes::engine_op_t entry;

    head = sgn_word_causes::LOOK_NOT_SERVED;
    if (gate_enable === 1'b1) begin
      if (job_accept === 1'b1) sgn_word_causes::job_serial++;
      if (answer_arrives === 1'b1 && sgn_word_causes::lookups.size() != 0)
        answers.push_back(sgn_word_causes::lookups.pop_front());
      if (answer_pop === 1'b1 && answers.size() != 0) head = answers.pop_front();
    end

    if (req_valid === 1'b1 && req_ready === 1'b1) begin
      key = sgn_word_causes::key(req_port, req_local);
      entry.op = req_op;
      if (req_op == CTX_WRITE) begin
        if (sgn_word_causes::missed.exists(key)) begin
          entry.cause = sgn_word_causes::missed[key];
          sgn_word_causes::missed.delete(key);
        end else begin
          entry.cause = sgn_word_causes::CAUSE_FIXED_WRITE;
        end
      end else if (demand_pass) begin
        if (hit_maps[MAP_DUE_OTHER] || (hit_maps[MAP_NONZERO_NA] && hit_maps[MAP_ELIGIBLE_NA]) ||
            (hit_maps[MAP_NONZERO_BE] && hit_maps[MAP_ELIGIBLE_BE])) begin
          entry.cause = sgn_word_causes::CAUSE_VISIT_READ;
        end else begin
          entry.cause = sgn_word_causes::CAUSE_FORCED_READ;
          sgn_word_causes::forced[key] = sgn_word_causes::job_serial + 1;
        end
      end else if (head == sgn_word_causes::LOOK_REFUSED) begin
        entry.cause = sgn_word_causes::CAUSE_MISS_READ;
        sgn_word_causes::missed[key] = sgn_word_causes::CAUSE_MISS_WRITE;
      end else if (head == sgn_word_causes::LOOK_ABSENT) begin
        entry.cause = sgn_word_causes::CAUSE_ABSENT_READ;
        sgn_word_causes::missed[key] = sgn_word_causes::CAUSE_ABSENT_WRITE;
      end else begin
        entry.cause = sgn_word_causes::CAUSE_FIXED_READ;
      end
      sgn_word_causes::engine_ops[req_port].push_back(entry);
    end
  end
endmodule

// WORD ACCESS CAUSES OF THE COLORLESS AND SURPLUS PASSES
module sgn_tb_pass_cause_probe
  import sgn_pkg::*;
#(
    parameter bit SURPLUS = 0
) (
    input logic               clk,
    input logic               req_valid,
    input logic               req_ready,
    input ctx_op_e            req_op,
    input logic [ PORT_W-1:0] req_port,
    input logic [LOCAL_W-1:0] req_local
);
  import sgn_tb_pkg::*;

  always @(posedge clk) begin
    int unsigned key;
    int unsigned stamp;
    sgn_word_causes::engine_op_t entry;

    if (req_valid === 1'b1 && req_ready === 1'b1) begin
      key = sgn_word_causes::key(req_port, req_local);
      stamp = sgn_word_causes::job_serial + 1;
      entry.op = req_op;
      if (!SURPLUS) begin
        entry.cause = sgn_word_causes::CAUSE_COLORLESS;
      end else if (sgn_word_causes::written.exists(key) && sgn_word_causes::written[key] == stamp) begin
        entry.cause = sgn_word_causes::CAUSE_LEFTOVER_WRITE;
      end else if (sgn_word_causes::forced.exists(key) && sgn_word_causes::forced[key] == stamp) begin
        entry.cause = sgn_word_causes::CAUSE_FORCED_WRITE;
      end else if (req_op == CTX_MERGE) begin
        entry.cause = sgn_word_causes::CAUSE_VISIT_MERGE;
      end else begin
        entry.cause = sgn_word_causes::CAUSE_VISIT_WRITE;
      end
      if (SURPLUS) sgn_word_causes::written[key] = stamp;
      sgn_word_causes::engine_ops[req_port].push_back(entry);
    end
  end
endmodule

// WORD ACCESS CAUSES AT THE BANK
// Follows each op through the four stages and counts its read in stage 1 and its write in stage 4,
// the cycles in which the word RAM is enabled for it.
module sgn_tb_bank_cause_probe
  import sgn_pkg::*;
#(
    parameter int unsigned NUM_CLIENTS = 4
) (
    input logic                   clk,
    input logic                   op_valid,
    input logic [NUM_CLIENTS-1:0] op_client,
    input ctx_op_e                op_code,
    input logic                   ram_read,
    input logic                   ram_write,
    input logic                   event_valid,
    input stat_kind_e             event_kind
);
  import sgn_tb_pkg::*;

  // Client order of sgn_ctx
  localparam int unsigned CLIENT_COMMIT = 0;
  localparam int unsigned CLIENT_ENGINE = 1;
  localparam int unsigned CLIENT_INGEST = 2;

  int bank;
  sgn_word_causes::cause_e stage_cause[4];

  initial begin
    string path;
    path = $sformatf("%m");
    bank = -1;
    for (int c = 0; c + 7 < path.len(); c++) begin
      if (path.substr(c, c + 6) == "g_bank[") begin
        bank = path.substr(c + 7, c + 7).atoi();
        break;
      end
    end
    if (bank < 0) $fatal(1, "bank cause probe: no bank index in %s", path);
    foreach (stage_cause[i]) stage_cause[i] = sgn_word_causes::CAUSE_NONE;
  end

  always @(posedge clk) begin
    sgn_word_causes::cause_e taken;

    if (ram_read === 1'b1) sgn_word_causes::add(stage_cause[0]);
    if (ram_write === 1'b1) sgn_word_causes::add(stage_cause[3]);
    if (event_valid === 1'b1 && event_kind == STAT_FLUSH && sgn_activity_counter::counting)
      sgn_word_causes::flushes++;

    taken = sgn_word_causes::CAUSE_NONE;
    if (op_valid === 1'b1) begin
      if (op_client[CLIENT_COMMIT]) begin
        taken = sgn_word_causes::CAUSE_COMMIT;
      end else if (op_client[CLIENT_INGEST]) begin
        taken = sgn_word_causes::CAUSE_AT_ONCE;
      end else if (!op_client[CLIENT_ENGINE]) begin
        taken = sgn_word_causes::CAUSE_INDIRECT;
      end else if (sgn_word_causes::engine_ops[bank].size() == 0) begin
        taken = sgn_word_causes::CAUSE_UNMATCHED;
      end else begin
        sgn_word_causes::engine_op_t entry;
        entry = sgn_word_causes::engine_ops[bank].pop_front();
        taken = (entry.op == op_code) ? entry.cause : sgn_word_causes::CAUSE_UNMATCHED;
      end
    end
    stage_cause[3] = stage_cause[2];
    stage_cause[2] = stage_cause[1];
    stage_cause[1] = stage_cause[0];
    stage_cause[0] = taken;
  end
endmodule

// WALKED-NODE TABLE
// Lookups are classified on the free clock, where the table matches them, and fills on the
// engine clock.
module sgn_tb_due_probe
  import sgn_pkg::*;
  import sgn_cal_pkg::*;
#(
    parameter int unsigned DEPTH = 128
) (
    input logic                            clk,
    input logic                            free_clk,
    input logic                            fill,
    input logic  [ PORT_W-1:0]             fill_port,
    input logic  [LOCAL_W-1:0]             fill_local,
    input node_t                           fill_node,
    input logic  [  DEPTH-1:0]             valid,
    input logic  [  DEPTH-1:0][ PORT_W-1:0] port,
    input logic  [  DEPTH-1:0][LOCAL_W-1:0] local_index,
    input node_t [  DEPTH-1:0]             node,
    input logic  [  DEPTH-1:0]             free_one,
    input logic                            drop_port,
    input logic  [  DEPTH-1:0]             drop_match,
    input logic                            lookup_valid,
    input logic  [ PORT_W-1:0]             lookup_port,
    input logic  [LOCAL_W-1:0]             lookup_local
);
  import sgn_tb_pkg::*;

  initial sgn_word_causes::table_depth = DEPTH;

  always @(posedge free_clk) begin
    if (lookup_valid === 1'b1) begin
      int unsigned key;
      sgn_word_causes::look_e kind;
      key = sgn_word_causes::key(lookup_port, lookup_local);
      kind = sgn_word_causes::LOOK_ABSENT;
      if (sgn_word_causes::refused.exists(key))
        kind = sgn_word_causes::refused[key] ? sgn_word_causes::LOOK_REFUSED : sgn_word_causes::LOOK_NOT_SERVED;
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (valid[entry] && port[entry] == lookup_port && local_index[entry] == lookup_local)
          kind = node[entry].fixed_service.served ? sgn_word_causes::LOOK_SERVED : sgn_word_causes::LOOK_NOT_SERVED;
      end
      sgn_word_causes::lookups.push_back(kind);
    end
  end

  // The served kind of a refused node tells a fallback from an Alloc-ID that reads its word anyway
  always @(posedge clk) begin
    if (fill === 1'b1) begin
      int unsigned key;
      key = sgn_word_causes::key(fill_port, fill_local);
      if (free_one == '0) sgn_word_causes::refused[key] = fill_node.fixed_service.served;
      else sgn_word_causes::refused.delete(key);
    end
  end

  always @(posedge clk) begin
    if (sgn_activity_counter::counting) begin
      if (drop_port === 1'b1) sgn_word_causes::dropped_unused += $countones(drop_match);
      if (fill === 1'b1) begin
        sgn_word_causes::fills++;
        if (free_one == '0) begin
          sgn_word_causes::refused_fills++;
        end else if ($countones(valid) + 1 > sgn_word_causes::table_peak) begin
          bit [NUM_PORTS-1:0] holding;
          holding = '0;
          holding[fill_port] = 1'b1;
          for (int entry = 0; entry < DEPTH; entry++) if (valid[entry]) holding[port[entry]] = 1'b1;
          sgn_word_causes::table_peak = $countones(valid) + 1;
          sgn_word_causes::table_peak_ports = $countones(holding);
        end
      end
    end
  end
endmodule

bind sgn_ram_sp sgn_tb_ram_probe u_activity_probe (
    .clk(clk),
    .first_enable(enable),
    .second_enable(1'b0)
);

bind sgn_ram_1r1w sgn_tb_ram_probe u_activity_probe (
    .clk(clk),
    .first_enable(read_enable),
    .second_enable(write_enable)
);

bind sgn_clock_gate sgn_tb_gate_probe u_enable_probe (
    .clk(clk),
    .enable(enable)
);
bind sgn_gtd sgn_tb_gtd_cause_probe u_cause_probe (
    .clk(clk),
    .gate_enable(gate_enable),
    .job_accept(job_accept),
    .demand_pass(demand_pass),
    .req_valid(ctx.req_valid),
    .req_ready(ctx.req_ready),
    .req_op(ctx.req_op),
    .req_port(ctx.req_port),
    .req_local(ctx.req_local),
    .hit_maps(hit_head.maps),
    .answer_arrives(lookup_valid[NODE_RSP_LATENCY-1]),
    .answer_pop(answer_pop)
);

bind sgn_pred sgn_tb_pass_cause_probe #(
    .SURPLUS(0)
) u_cause_probe (
    .clk(clk),
    .req_valid(ctx.req_valid),
    .req_ready(ctx.req_ready),
    .req_op(ctx.req_op),
    .req_port(ctx.req_port),
    .req_local(ctx.req_local)
);

bind sgn_sur sgn_tb_pass_cause_probe #(
    .SURPLUS(1)
) u_cause_probe (
    .clk(clk),
    .req_valid(ctx.req_valid),
    .req_ready(ctx.req_ready),
    .req_op(ctx.req_op),
    .req_port(ctx.req_port),
    .req_local(ctx.req_local)
);

bind sgn_ctx_bank sgn_tb_bank_cause_probe #(
    .NUM_CLIENTS(NUM_CLIENTS)
) u_cause_probe (
    .clk(clk),
    .op_valid(op_valid),
    .op_client(op_client),
    .op_code(op_code),
    .ram_read(ram_read),
    .ram_write(ram_write),
    .event_valid(event_valid),
    .event_kind(event_kind)
);

bind sgn_cal_due sgn_tb_due_probe #(
    .DEPTH(DEPTH)
) u_due_probe (
    .clk(engine_clk),
    .free_clk(clk),
    .fill(fill),
    .fill_port(fill_port),
    .fill_local(fill_local),
    .fill_node(fill_node),
    .valid(valid),
    .port(port),
    .local_index(local_index),
    .node(node),
    .free_one(free_one),
    .drop_port(drop_port),
    .drop_match(drop_match),
    .lookup_valid(lookup_valid),
    .lookup_port(lookup_port),
    .lookup_local(lookup_local)
);
// verilator lint_on BLKSEQ
// verilator lint_on WIDTHEXPAND
// verilator lint_on DECLFILENAME
