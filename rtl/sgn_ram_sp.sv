// One-port RAM wrapper with a simulation model and the ASAP7 macro mapping.
module sgn_ram_sp #(
    parameter int unsigned DEPTH = 512,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              enable,
    input  logic              write,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

`ifdef SYNTHESIS
  localparam int unsigned MACRO_DEPTH = 256;
  localparam int unsigned MACRO_WIDTH = 32;
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  if (DEPTH * WIDTH > 4096) begin : g_macro
    logic [ROWS-1:0][COLS*MACRO_WIDTH-1:0] row_data;
    logic [COLS*MACRO_WIDTH-1:0] wide_wdata;
    logic [ROW_W-1:0] row_sel;
    logic [ROW_W-1:0] row_sel_q;

    logic [$clog2(MACRO_DEPTH)-1:0] macro_addr;

    assign macro_addr = $clog2(MACRO_DEPTH)'(addr);
    assign wide_wdata = (COLS * MACRO_WIDTH)'(wdata);
    assign row_sel = (ROWS > 1) ? ROW_W'(addr >> $clog2(MACRO_DEPTH)) : '0;

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        fakeram7_256x32 u_macro (
            .clk    (clk),
            .ce_in  (enable && (row_sel == ROW_W'(row))),
            .we_in  (write),
            .addr_in(macro_addr),
            .wd_in  (wide_wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (row_data[row][col*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    always_ff @(posedge clk) begin
      if (enable) row_sel_q <= row_sel;
    end

    assign rdata = WIDTH'(row_data[row_sel_q]);
  end else begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (enable && write) mem[addr] <= wdata;
      if (enable && !write) rdata <= mem[addr];
    end
  end
`else
  // The macros do not hold read data, so the model keeps shifting it after the cycle that follows a read.
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (enable && write) mem[addr] <= wdata;
    if (enable && !write) begin
      rdata <= mem[addr];
    end else begin
      rdata <= {rdata[WIDTH-2:0], ~rdata[WIDTH-1]};
    end
  end
`endif

endmodule
