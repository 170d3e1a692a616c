// AXI4-LITE MANAGER
typedef enum {
  ORDER_AW_FIRST,
  ORDER_W_FIRST,
  ORDER_TOGETHER,
  ORDER_FREE
} axil_order_e;

localparam bit [1:0] AXI_OKAY = 2'b00;
localparam bit [1:0] AXI_SLVERR = 2'b10;

class sgn_axil_driver;
  virtual sgn_axil_if vif;
  int unsigned max_delay_aw = 3;
  int unsigned max_delay_w = 3;
  int unsigned max_delay_b = 3;
  int unsigned max_delay_ar = 3;
  int unsigned max_delay_r = 3;
  int unsigned order_weight[4] = '{1, 1, 1, 1};  // indexed by axil_order_e

  semaphore write_lock;
  semaphore read_lock;
  int unsigned writes;
  int unsigned reads;
  int unsigned order_count[4];
  string protocol_errors[$];

  function new(virtual sgn_axil_if vif);
    this.vif = vif;
    write_lock = new(1);
    read_lock = new(1);
  endfunction

  // Channels are driven with nonblocking assignments, not through the clocking block: Verilator 5.052
  // drops a clocking block output written after the edge's drives were taken and rewritten before the
  // next edge, which lost the valids of back-to-back transfers.

  // Idle channels carry noise so that the block is seen to ignore payload without valid.
  task idle();
    vif.awvalid <= 1'b0;
    vif.wvalid <= 1'b0;
    vif.bready <= 1'b0;
    vif.arvalid <= 1'b0;
    vif.rready <= 1'b0;
    vif.awaddr <= AXI_ADDR_W'($urandom);
    vif.wdata <= $urandom;
    vif.wstrb <= 4'($urandom);
    vif.araddr <= AXI_ADDR_W'($urandom);
    vif.awprot <= '0;
    vif.arprot <= '0;
  endtask

  function int unsigned draw_delay(int unsigned limit);
    return (limit == 0) ? 0 : $urandom_range(limit);
  endfunction

  function axil_order_e draw_order();
    int unsigned total;
    int unsigned draw;
    total = 0;
    foreach (order_weight[i]) total += order_weight[i];
    draw = $urandom_range(total - 1);
    foreach (order_weight[i]) begin
      if (draw < order_weight[i]) return axil_order_e'(i);
      draw -= order_weight[i];
    end
    return ORDER_FREE;
  endfunction

  function void protocol_error(string text);
    protocol_errors.push_back($sformatf("cycle %0d: %s", vif.cycle, text));
  endfunction

  // WRITE CHANNELS
  task send_address(bit [AXI_ADDR_W-1:0] address, int unsigned delay);
    repeat (delay) @(vif.cb);
    vif.awvalid <= 1'b1;
    vif.awaddr <= address;
    vif.awprot <= 3'($urandom);
    do begin
      @(vif.cb);
      if (vif.cb.bvalid) protocol_error("write response before the address was taken");
    end while (!vif.cb.awready);
    vif.awvalid <= 1'b0;
    vif.awaddr <= AXI_ADDR_W'($urandom);
  endtask

  task send_data(bit [AXI_DATA_W-1:0] data, bit [3:0] strobe, int unsigned delay);
    repeat (delay) @(vif.cb);
    vif.wvalid <= 1'b1;
    vif.wdata <= data;
    vif.wstrb <= strobe;
    do begin
      @(vif.cb);
      if (vif.cb.bvalid) protocol_error("write response before the data was taken");
    end while (!vif.cb.wready);
    vif.wvalid <= 1'b0;
    vif.wdata <= $urandom;
  endtask

  task take_response(int unsigned delay, output bit [1:0] response);
    bit seen;
    bit [1:0] held;
    seen = 0;
    held = '0;
    repeat (delay) begin
      @(vif.cb);
      if (seen && !vif.cb.bvalid) protocol_error("write response withdrawn before it was taken");
      if (seen && vif.cb.bresp != held) protocol_error("write response changed while waiting");
      if (vif.cb.bvalid) begin
        seen = 1;
        held = vif.cb.bresp;
      end
    end
    vif.bready <= 1'b1;
    do @(vif.cb); while (!vif.cb.bvalid);
    if (seen && vif.cb.bresp != held) protocol_error("write response changed while waiting");
    response = vif.cb.bresp;
    vif.bready <= 1'b0;
  endtask

  task write(bit [AXI_ADDR_W-1:0] address, bit [AXI_DATA_W-1:0] data, bit [3:0] strobe,
             output bit [1:0] response);
    axil_order_e order;
    int unsigned delay_aw;
    int unsigned delay_w;
    write_lock.get(1);
    order = draw_order();
    order_count[order]++;
    delay_aw = draw_delay(max_delay_aw);
    delay_w  = draw_delay(max_delay_w);
    case (order)
      ORDER_AW_FIRST: begin
        send_address(address, delay_aw);
        send_data(data, strobe, delay_w);
      end
      ORDER_W_FIRST: begin
        send_data(data, strobe, delay_w);
        send_address(address, delay_aw);
      end
      ORDER_TOGETHER: begin
        fork
          send_address(address, delay_aw);
          send_data(data, strobe, delay_aw);
        join
      end
      default: begin
        fork
          send_address(address, delay_aw);
          send_data(data, strobe, delay_w);
        join
      end
    endcase
    take_response(draw_delay(max_delay_b), response);
    writes++;
    write_lock.put(1);
  endtask

  // READ CHANNELS
  task read(bit [AXI_ADDR_W-1:0] address, output bit [AXI_DATA_W-1:0] data, output bit [1:0] response);
    int unsigned delay;
    bit seen;
    bit [AXI_DATA_W+1:0] held;
    read_lock.get(1);
    repeat (draw_delay(max_delay_ar)) @(vif.cb);
    vif.arvalid <= 1'b1;
    vif.araddr <= address;
    vif.arprot <= 3'($urandom);
    do begin
      @(vif.cb);
      if (vif.cb.rvalid) protocol_error("read data before the address was taken");
    end while (!vif.cb.arready);
    vif.arvalid <= 1'b0;
    vif.araddr <= AXI_ADDR_W'($urandom);

    seen = 0;
    held = '0;
    delay = draw_delay(max_delay_r);
    repeat (delay) begin
      @(vif.cb);
      if (seen && !vif.cb.rvalid) protocol_error("read data withdrawn before it was taken");
      if (seen && {vif.cb.rresp, vif.cb.rdata} != held) protocol_error("read data changed while waiting");
      if (vif.cb.rvalid) begin
        seen = 1;
        held = {vif.cb.rresp, vif.cb.rdata};
      end
    end
    vif.rready <= 1'b1;
    do @(vif.cb); while (!vif.cb.rvalid);
    if (seen && {vif.cb.rresp, vif.cb.rdata} != held) protocol_error("read data changed while waiting");
    data = vif.cb.rdata;
    response = vif.cb.rresp;
    vif.rready <= 1'b0;
    reads++;
    read_lock.put(1);
  endtask
endclass
