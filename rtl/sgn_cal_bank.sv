// Wheel heads, links, nodes and booking words of one port, behind a request register.
module sgn_cal_bank
  import sgn_pkg::*;
  import sgn_cal_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input logic clk,
    input logic rst_n,

    input logic              sweep,
    input logic [SLOT_W-1:0] sweep_index,

    input  ram_req_t req,
    output ram_rsp_t rsp
);

  localparam logic [PORT_W-1:0] BANK_PORT = PORT_W'(PORT);

  // Every macro of the port takes its address, data and enables from the flops below, so no
  // engine path reaches a macro pin and each address net stays inside one port.
  logic sweep_node;
  logic sweep_book;

  logic head_read;
  logic [SLOT_W-1:0] head_read_slot;
  logic head_write;
  logic [SLOT_W-1:0] head_write_slot;
  head_t head_write_data;

  logic max_next_enable;
  logic max_next_write;
  logic [LOCAL_W-1:0] max_next_addr;
  logic [LOCAL_W-1:0] max_next_data;

  logic max_prev_enable;
  logic max_prev_write;
  logic [LOCAL_W-1:0] max_prev_addr;
  logic [LOCAL_W-1:0] max_prev_data;

  logic min_next_read;
  logic [LOCAL_W-1:0] min_next_read_addr;
  logic min_next_write;
  logic [LOCAL_W-1:0] min_next_write_addr;
  min_link_t min_next_write_data;

  logic node_enable;
  logic node_write;
  logic [LOCAL_W-1:0] node_addr;
  node_t node_data;

  logic min_node_enable;
  logic min_node_write;
  logic [LOCAL_W-1:0] min_node_addr;
  min_node_t min_node_data;

  logic [BOOK_BANKS-1:0] book_enable;
  logic [BOOK_BANKS-1:0] book_write;
  logic [BOOK_BANKS-1:0][BANK_ADDR_W-1:0] book_addr;
  book_word_t [BOOK_BANKS-1:0] book_data;

  assign sweep_node = sweep && (32'(sweep_index) < ALLOCS_PER_PORT);
  assign sweep_book = sweep && (32'(sweep_index) < BANK_DEPTH);

  // REQUEST REGISTER
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_read       <= 1'b0;
      head_write      <= 1'b0;
      max_next_enable <= 1'b0;
      max_prev_enable <= 1'b0;
      min_next_read   <= 1'b0;
      min_next_write  <= 1'b0;
      node_enable     <= 1'b0;
      min_node_enable <= 1'b0;
      book_enable     <= '0;
    end else begin
      head_read <= req.head.read && (req.head.read_port == BANK_PORT) && !sweep;
      head_write <= sweep || (req.head.write && (req.head.write_port == BANK_PORT));
      max_next_enable <= req.max_next.enable && (req.max_next.port == BANK_PORT) && !sweep;
      max_prev_enable <= req.max_prev.enable && (req.max_prev.port == BANK_PORT) && !sweep;
      min_next_read <= req.min_next.read && (req.min_next.read_port == BANK_PORT) && !sweep;
      min_next_write <= req.min_next.write && (req.min_next.write_port == BANK_PORT) && !sweep;
      node_enable <= sweep ? sweep_node : (req.node.enable && (req.node.port == BANK_PORT));
      min_node_enable <= sweep ? sweep_node
          : (req.min_node.enable && (req.min_node.port == BANK_PORT));
      for (int unsigned bank = 0; bank < BOOK_BANKS; bank++) begin
        book_enable[bank] <= sweep ? sweep_book
            : (req.book[bank].enable && (req.book[bank].port == BANK_PORT));
      end
    end
  end

  always_ff @(posedge clk) begin
    head_read_slot      <= req.head.read_slot;
    head_write_slot     <= sweep ? sweep_index : req.head.write_slot;
    head_write_data     <= sweep ? '0 : req.head.write_data;
    max_next_write      <= req.max_next.write;
    max_next_addr       <= req.max_next.addr;
    max_next_data       <= req.max_next.data;
    max_prev_write      <= req.max_prev.write;
    max_prev_addr       <= req.max_prev.addr;
    max_prev_data       <= req.max_prev.data;
    min_next_read_addr  <= req.min_next.read_addr;
    min_next_write_addr <= req.min_next.write_addr;
    min_next_write_data <= req.min_next.write_data;
    node_write          <= sweep || req.node.write;
    node_addr           <= sweep ? LOCAL_W'(sweep_index) : req.node.addr;
    node_data           <= sweep ? '0 : req.node.data;
    min_node_write      <= sweep || req.min_node.write;
    min_node_addr       <= sweep ? LOCAL_W'(sweep_index) : req.min_node.addr;
    min_node_data       <= sweep ? '0 : req.min_node.data;
    for (int unsigned bank = 0; bank < BOOK_BANKS; bank++) begin
      book_write[bank] <= sweep || req.book[bank].write;
      book_addr[bank]  <= sweep ? BANK_ADDR_W'(sweep_index) : req.book[bank].addr;
      book_data[bank]  <= sweep ? '0 : req.book[bank].data;
    end
  end

  // WHEEL HEADS
  sgn_ram_1r1w #(
      .DEPTH(WHEEL_SLOTS),
      .WIDTH($bits(head_t))
  ) u_head (
      .clk         (clk),
      .read_enable (head_read),
      .read_addr   (head_read_slot),
      .read_data   (rsp.head),
      .write_enable(head_write),
      .write_addr  (head_write_slot),
      .write_data  (head_write_data)
  );

  // SIMAX LINKS
  sgn_ram_sp #(
      .DEPTH(ALLOCS_PER_PORT),
      .WIDTH(LOCAL_W)
  ) u_max_next (
      .clk   (clk),
      .enable(max_next_enable),
      .write (max_next_write),
      .addr  (max_next_addr),
      .wdata (max_next_data),
      .rdata (rsp.max_next)
  );

  sgn_ram_sp #(
      .DEPTH(ALLOCS_PER_PORT),
      .WIDTH(LOCAL_W)
  ) u_max_prev (
      .clk   (clk),
      .enable(max_prev_enable),
      .write (max_prev_write),
      .addr  (max_prev_addr),
      .wdata (max_prev_data),
      .rdata (rsp.max_prev)
  );

  // SIMIN LINKS
  sgn_ram_1r1w #(
      .DEPTH(ALLOCS_PER_PORT),
      .WIDTH($bits(min_link_t))
  ) u_min_next (
      .clk         (clk),
      .read_enable (min_next_read),
      .read_addr   (min_next_read_addr),
      .read_data   (rsp.min_next),
      .write_enable(min_next_write),
      .write_addr  (min_next_write_addr),
      .write_data  (min_next_write_data)
  );

  // NODES
  sgn_ram_sp #(
      .DEPTH(ALLOCS_PER_PORT),
      .WIDTH($bits(node_t))
  ) u_node (
      .clk   (clk),
      .enable(node_enable),
      .write (node_write),
      .addr  (node_addr),
      .wdata (node_data),
      .rdata (rsp.node)
  );

  sgn_ram_sp #(
      .DEPTH(ALLOCS_PER_PORT),
      .WIDTH($bits(min_node_t))
  ) u_min_node (
      .clk   (clk),
      .enable(min_node_enable),
      .write (min_node_write),
      .addr  (min_node_addr),
      .wdata (min_node_data),
      .rdata (rsp.min_node)
  );

  // BOOKING
  for (genvar bank = 0; bank < BOOK_BANKS; bank++) begin : g_book
    sgn_ram_sp #(
        .DEPTH(BANK_DEPTH),
        .WIDTH($bits(book_word_t))
    ) u_book (
        .clk   (clk),
        .enable(book_enable[bank]),
        .write (book_write[bank]),
        .addr  (book_addr[bank]),
        .wdata (book_data[bank]),
        .rdata (rsp.book[bank])
    );
  end

endmodule
