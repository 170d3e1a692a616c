module sgn_regs_chk
  import sgn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AXI4-LITE
    input logic                  s_axi_awvalid,
    input logic                  s_axi_awready,
    input logic [AXI_ADDR_W-1:0] s_axi_awaddr,
    input logic                  s_axi_wvalid,
    input logic                  s_axi_wready,
    input logic [AXI_DATA_W-1:0] s_axi_wdata,
    input logic [           3:0] s_axi_wstrb,
    input logic                  s_axi_bvalid,
    input logic                  s_axi_bready,
    input logic [           1:0] s_axi_bresp,
    input logic                  s_axi_arvalid,
    input logic                  s_axi_arready,
    input logic [AXI_ADDR_W-1:0] s_axi_araddr,
    input logic                  s_axi_rvalid,
    input logic                  s_axi_rready,
    input logic [AXI_DATA_W-1:0] s_axi_rdata,
    input logic [           1:0] s_axi_rresp,

    // SHADOW FIFOS
    input logic                                   push_valid,
    input logic [   PORT_W-1:0]                   push_port,
    input logic                                   pop_valid,
    input logic [   PORT_W-1:0]                   pop_port,
    input logic [NUM_PORTS-1:0][SHADOW_CNT_W-1:0] shadow_level,

    // TICK COMMIT
    input logic tick_commit_valid,
    input logic tick_commit_ready,
    input logic tick_commit_done,

    // CALENDAR COMMIT
    input logic                     commit_valid,
    input logic                     commit_ready,
    input logic                     commit_done,
    input commit_op_e               commit_op,
    input logic       [ PORT_W-1:0] commit_port,
    input logic       [LOCAL_W-1:0] commit_local,
    input logic       [FRAME_W-1:0] commit_list_frame,
    input logic       [BYTES_W-1:0] commit_booking,

    // CONTEXT ACCESS
    input logic                      ctx_req_valid,
    input logic                      ctx_req_ready,
    input ctx_op_e                   ctx_req_op,
    input logic        [ PORT_W-1:0] ctx_req_port,
    input logic        [LOCAL_W-1:0] ctx_req_local,
    input alloc_word_t               ctx_req_wdata,
    input logic                      ctx_rsp_valid,
    input logic                      ind_req_valid,
    input logic                      ind_req_ready,
    input ctx_op_e                   ind_req_op,
    input logic        [ PORT_W-1:0] ind_req_port,
    input logic        [LOCAL_W-1:0] ind_req_local,
    input logic                      ind_rsp_valid,
    input logic                      ind_stat_valid
);

  // OPEN TRANSACTIONS
  logic aw_done;
  logic w_done;
  logic b_done;
  logic ar_done;
  logic r_done;
  logic aw_open;
  logic w_open;
  logic ar_open;
  logic tick_open;
  logic commit_open;
  logic ctx_open;
  logic ind_open;
  logic stat_read_open;

  assign aw_done = s_axi_awvalid && s_axi_awready;
  assign w_done  = s_axi_wvalid && s_axi_wready;
  assign b_done  = s_axi_bvalid && s_axi_bready;
  assign ar_done = s_axi_arvalid && s_axi_arready;
  assign r_done  = s_axi_rvalid && s_axi_rready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_open <= 1'b0;
      w_open <= 1'b0;
      ar_open <= 1'b0;
      tick_open <= 1'b0;
      commit_open <= 1'b0;
      ctx_open <= 1'b0;
      ind_open <= 1'b0;
      stat_read_open <= 1'b0;
    end else begin
      if (aw_done) aw_open <= 1'b1;
      else if (b_done) aw_open <= 1'b0;
      if (w_done) w_open <= 1'b1;
      else if (b_done) w_open <= 1'b0;
      if (ar_done) ar_open <= 1'b1;
      else if (r_done) ar_open <= 1'b0;

      if (tick_commit_valid && tick_commit_ready) tick_open <= 1'b1;
      else if (tick_commit_done) tick_open <= 1'b0;
      if (commit_valid && commit_ready && !commit_done) commit_open <= 1'b1;
      else if (commit_done) commit_open <= 1'b0;

      if (ctx_req_valid && ctx_req_ready && ctx_req_op != CTX_WRITE) ctx_open <= 1'b1;
      else if (ctx_rsp_valid) ctx_open <= 1'b0;
      if (ind_req_valid && ind_req_ready) ind_open <= 1'b1;
      else if (ind_rsp_valid) ind_open <= 1'b0;
      if (ind_req_valid && ind_req_ready && ind_req_op == CTX_READ_STAT) stat_read_open <= 1'b1;
      else if (ind_stat_valid) stat_read_open <= 1'b0;
    end
  end

  // RESET
  assert property (@(posedge clk) !rst_n |-> !s_axi_awready && !s_axi_wready && !s_axi_arready)
  else $error("AXI ready high during reset");

  assert property (@(posedge clk) !rst_n |-> !s_axi_bvalid && !s_axi_rvalid)
  else $error("AXI response valid during reset");

  // AXI HANDSHAKES
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_awvalid && !s_axi_awready |=> s_axi_awvalid && $stable(
      s_axi_awaddr
  ))
  else $error("AW dropped or changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_wvalid && !s_axi_wready |=> s_axi_wvalid && $stable(
      s_axi_wdata
  ) && $stable(
      s_axi_wstrb
  ))
  else $error("W dropped or changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_arvalid && !s_axi_arready |=> s_axi_arvalid && $stable(
      s_axi_araddr
  ))
  else $error("AR dropped or changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(
      s_axi_bresp
  ))
  else $error("B dropped or changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid && $stable(
      s_axi_rdata
  ) && $stable(
      s_axi_rresp
  ))
  else $error("R dropped or changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n) s_axi_bvalid |-> aw_open && w_open)
  else $error("B without a complete write");

  assert property (@(posedge clk) disable iff (!rst_n) s_axi_rvalid |-> ar_open)
  else $error("R without a read");

  assert property (@(posedge clk) disable iff (!rst_n) aw_done |-> !aw_open)
  else $error("second write address taken before the B response");

  assert property (@(posedge clk) disable iff (!rst_n) w_done |-> !w_open)
  else $error("second write data taken before the B response");

  assert property (@(posedge clk) disable iff (!rst_n) ar_done |-> !ar_open)
  else $error("second read address taken before the R beat");

  assert property (@(posedge clk) disable iff (!rst_n) s_axi_bresp[0] == 1'b0 && s_axi_rresp[0] == 1'b0)
  else $error("response other than OKAY or SLVERR");

  // SHADOW FIFOS
  assert property (@(posedge clk) disable iff (!rst_n)
      push_valid |-> shadow_level[push_port] < SHADOW_CNT_W'(SHADOW_DEPTH))
  else $error("push into a full shadow FIFO");

  assert property (@(posedge clk) disable iff (!rst_n) pop_valid |-> shadow_level[pop_port] != '0)
  else $error("pop from an empty shadow FIFO");

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_level
    assert property (@(posedge clk) disable iff (!rst_n) shadow_level[port] <= SHADOW_CNT_W'(SHADOW_DEPTH))
    else $error("shadow FIFO level above its depth");
  end

  // COMMIT HANDSHAKES
  assert property (@(posedge clk) disable iff (!rst_n)
      tick_commit_valid && tick_commit_ready |-> !tick_open)
  else $error("tick commit accepted while one is in progress");

  assert property (@(posedge clk) disable iff (!rst_n) tick_commit_done |-> tick_open)
  else $error("commit_done without a tick commit");

  assert property (@(posedge clk) disable iff (!rst_n) commit_valid |-> tick_open)
  else $error("calendar commit outside a tick commit");

  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid && !commit_ready |=> commit_valid && $stable(
      commit_op
  ) && $stable(
      commit_port
  ) && $stable(
      commit_local
  ) && $stable(
      commit_list_frame
  ) && $stable(
      commit_booking
  ))
  else $error("calendar commit dropped or changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n) commit_valid |-> !commit_open)
  else $error("second calendar commit before done");

  assert property (@(posedge clk) disable iff (!rst_n)
      commit_done |-> commit_open || (commit_valid && commit_ready))
  else $error("calendar done without a commit");

  // CONTEXT AND STATISTICS CHANNELS
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_req_valid && !ctx_req_ready |=> ctx_req_valid && $stable(
      ctx_req_op
  ) && $stable(
      ctx_req_port
  ) && $stable(
      ctx_req_local
  ) && $stable(
      ctx_req_wdata
  ))
  else $error("commit context request dropped or changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n) ctx_req_valid |-> !ctx_open)
  else $error("commit context request while a response is due");

  assert property (@(posedge clk) disable iff (!rst_n)
      ind_req_valid && !ind_req_ready |=> ind_req_valid && $stable(
      ind_req_op
  ) && $stable(
      ind_req_port
  ) && $stable(
      ind_req_local
  ))
  else $error("indirect context request dropped or changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      ind_req_valid |-> !ind_open && !stat_read_open && ind_req_op inside {CTX_READ, CTX_READ_STAT})
  else $error("indirect context request while a response is due");

  assert property (@(posedge clk) disable iff (!rst_n) ind_stat_valid |-> stat_read_open)
  else $error("statistics answer without a statistics read");

endmodule
