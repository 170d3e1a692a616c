// Wheel heads, links, nodes and booking words of one port.
module sgn_cal_bank
  import sgn_pkg::*;
  import sgn_cal_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input logic clk,

    input logic              sweep,
    input logic [SLOT_W-1:0] sweep_index,

    input  ram_req_t req,
    output ram_rsp_t rsp
);

  localparam logic [PORT_W-1:0] BANK_PORT = PORT_W'(PORT);

  logic sweep_node;
  logic sweep_book;

  assign sweep_node = sweep && (32'(sweep_index) < ALLOCS_PER_PORT);
  assign sweep_book = sweep && (32'(sweep_index) < BANK_DEPTH);

  // WHEEL HEADS
  sgn_ram_1r1w #(
      .DEPTH(WHEEL_SLOTS),
      .WIDTH($bits(head_t))
  ) u_head (
      .clk         (clk),
      .read_enable (req.head.read && (req.head.read_port == BANK_PORT) && !sweep),
      .read_addr   (req.head.read_slot),
      .read_data   (rsp.head),
      .write_enable(sweep || (req.head.write && (req.head.write_port == BANK_PORT))),
      .write_addr  (sweep ? sweep_index : req.head.write_slot),
      .write_data  (sweep ? '0 : req.head.write_data)
  );

  // SIMAX LINKS
  sgn_ram_sp #(
      .DEPTH(ALLOCS_PER_PORT),
      .WIDTH(LOCAL_W)
  ) u_max_next (
      .clk   (clk),
      .enable(req.max_next.enable && (req.max_next.port == BANK_PORT) && !sweep),
      .write (req.max_next.write),
      .addr  (req.max_next.addr),
      .wdata (req.max_next.data),
      .rdata (rsp.max_next)
  );

  sgn_ram_sp #(
      .DEPTH(ALLOCS_PER_PORT),
      .WIDTH(LOCAL_W)
  ) u_max_prev (
      .clk   (clk),
      .enable(req.max_prev.enable && (req.max_prev.port == BANK_PORT) && !sweep),
      .write (req.max_prev.write),
      .addr  (req.max_prev.addr),
      .wdata (req.max_prev.data),
      .rdata (rsp.max_prev)
  );

  // SIMIN LINKS
  sgn_ram_1r1w #(
      .DEPTH(ALLOCS_PER_PORT),
      .WIDTH($bits(min_link_t))
  ) u_min_next (
      .clk         (clk),
      .read_enable (req.min_next.read && (req.min_next.read_port == BANK_PORT) && !sweep),
      .read_addr   (req.min_next.read_addr),
      .read_data   (rsp.min_next),
      .write_enable(req.min_next.write && (req.min_next.write_port == BANK_PORT) && !sweep),
      .write_addr  (req.min_next.write_addr),
      .write_data  (req.min_next.write_data)
  );

  // NODES
  sgn_ram_sp #(
      .DEPTH(ALLOCS_PER_PORT),
      .WIDTH($bits(node_t))
  ) u_node (
      .clk   (clk),
      .enable(sweep ? sweep_node : (req.node.enable && (req.node.port == BANK_PORT))),
      .write (sweep || req.node.write),
      .addr  (sweep ? LOCAL_W'(sweep_index) : req.node.addr),
      .wdata (sweep ? '0 : req.node.data),
      .rdata (rsp.node)
  );

  sgn_ram_sp #(
      .DEPTH(ALLOCS_PER_PORT),
      .WIDTH($bits(min_node_t))
  ) u_min_node (
      .clk   (clk),
      .enable(sweep ? sweep_node : (req.min_node.enable && (req.min_node.port == BANK_PORT))),
      .write (sweep || req.min_node.write),
      .addr  (sweep ? LOCAL_W'(sweep_index) : req.min_node.addr),
      .wdata (sweep ? '0 : req.min_node.data),
      .rdata (rsp.min_node)
  );

  // BOOKING
  for (genvar bank = 0; bank < BOOK_BANKS; bank++) begin : g_book
    sgn_ram_sp #(
        .DEPTH(BANK_DEPTH),
        .WIDTH($bits(book_word_t))
    ) u_book (
        .clk(clk),
        .enable(sweep ? sweep_book : (req.book[bank].enable && (req.book[bank].port == BANK_PORT))),
        .write(sweep || req.book[bank].write),
        .addr(sweep ? BANK_ADDR_W'(sweep_index) : req.book[bank].addr),
        .wdata(sweep ? '0 : req.book[bank].data),
        .rdata(rsp.book[bank])
    );
  end

endmodule
