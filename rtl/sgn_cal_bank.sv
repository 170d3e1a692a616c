// SImax nodes, SImin nodes and slot words of one port, behind a request register.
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
  logic sweep_word;

  logic node_enable;
  logic node_write;
  logic [LOCAL_W-1:0] node_addr;
  node_t node_data;

  logic min_node_enable;
  logic min_node_write;
  logic [LOCAL_W-1:0] min_node_addr;
  min_node_t min_node_data;

  logic [WORD_BANKS-1:0] word_enable;
  logic [WORD_BANKS-1:0] word_write;
  logic [WORD_BANKS-1:0][BANK_ADDR_W-1:0] word_addr;
  slot_word_t [WORD_BANKS-1:0] word_data;

  assign sweep_node = sweep && (32'(sweep_index) < ALLOCS_PER_PORT);
  assign sweep_word = sweep && (32'(sweep_index) < BANK_DEPTH);

  // REQUEST REGISTER
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      node_enable     <= 1'b0;
      min_node_enable <= 1'b0;
      word_enable     <= '0;
    end else begin
      node_enable <= sweep ? sweep_node : (req.node.enable && (req.node.port == BANK_PORT));
      min_node_enable <= sweep ? sweep_node
          : (req.min_node.enable && (req.min_node.port == BANK_PORT));
      for (int unsigned bank = 0; bank < WORD_BANKS; bank++) begin
        word_enable[bank] <= sweep ? sweep_word
            : (req.word[bank].enable && (req.word[bank].port == BANK_PORT));
      end
    end
  end

  always_ff @(posedge clk) begin
    node_write     <= sweep || req.node.write;
    node_addr      <= sweep ? LOCAL_W'(sweep_index) : req.node.addr;
    node_data      <= sweep ? '0 : req.node.data;
    min_node_write <= sweep || req.min_node.write;
    min_node_addr  <= sweep ? LOCAL_W'(sweep_index) : req.min_node.addr;
    min_node_data  <= sweep ? '0 : req.min_node.data;
    for (int unsigned bank = 0; bank < WORD_BANKS; bank++) begin
      word_write[bank] <= sweep || req.word[bank].write;
      word_addr[bank]  <= sweep ? BANK_ADDR_W'(sweep_index) : req.word[bank].addr;
      word_data[bank]  <= sweep ? '0 : req.word[bank].data;
    end
  end

  // SIMAX NODES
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

  // SIMIN NODES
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

  // SLOT WORDS
  for (genvar bank = 0; bank < WORD_BANKS; bank++) begin : g_word
    sgn_ram_sp #(
        .DEPTH(BANK_DEPTH),
        .WIDTH($bits(slot_word_t))
    ) u_word (
        .clk   (clk),
        .enable(word_enable[bank]),
        .write (word_write[bank]),
        .addr  (word_addr[bank]),
        .wdata (word_data[bank]),
        .rdata (rsp.word[bank])
    );
  end

endmodule
