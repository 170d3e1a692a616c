// Two-port RAM wrapper, one read and one write port, with the ASAP7 macro mapping.
module sgn_ram_1r1w #(
    parameter int unsigned DEPTH = 128,
    parameter int unsigned WIDTH = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              read_enable,
    input  logic [ADDR_W-1:0] read_addr,
    output logic [ WIDTH-1:0] read_data,
    input  logic              write_enable,
    input  logic [ADDR_W-1:0] write_addr,
    input  logic [ WIDTH-1:0] write_data
);

`ifdef SYNTHESIS
  localparam int unsigned MACRO_DEPTH = 128;
  localparam int unsigned MACRO_WIDTH = 64;
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  if (DEPTH * WIDTH > 4096) begin : g_macro
    logic [ROWS-1:0][COLS*MACRO_WIDTH-1:0] row_data;
    logic [COLS*MACRO_WIDTH-1:0] wide_wdata;
    logic [ROW_W-1:0] read_row;
    logic [ROW_W-1:0] read_row_q;
    logic [ROW_W-1:0] write_row;

    logic [$clog2(MACRO_DEPTH)-1:0] macro_read_addr;
    logic [$clog2(MACRO_DEPTH)-1:0] macro_write_addr;

    assign macro_read_addr = $clog2(MACRO_DEPTH)'(read_addr);
    assign macro_write_addr = $clog2(MACRO_DEPTH)'(write_addr);
    assign wide_wdata = (COLS * MACRO_WIDTH)'(write_data);
    assign read_row = (ROWS > 1) ? ROW_W'(read_addr >> $clog2(MACRO_DEPTH)) : '0;
    assign write_row = (ROWS > 1) ? ROW_W'(write_addr >> $clog2(MACRO_DEPTH)) : '0;

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (read_enable && (read_row == ROW_W'(row))),
            .raddr_in (macro_read_addr),
            .rdata_out(row_data[row][col*MACRO_WIDTH+:MACRO_WIDTH]),
            .wen_in   (write_enable && (write_row == ROW_W'(row))),
            .waddr_in (macro_write_addr),
            .wdata_in (wide_wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ('1)
        );
      end
    end

    always_ff @(posedge clk) begin
      if (read_enable) read_row_q <= read_row;
    end

    assign read_data = WIDTH'(row_data[read_row_q]);
  end else begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (write_enable) mem[write_addr] <= write_data;
      if (read_enable) read_data <= mem[read_addr];
    end
  end
`else
  // The macros do not hold read data, so the model keeps shifting it after the cycle that follows a read.
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (write_enable) mem[write_addr] <= write_data;
    if (read_enable) begin
      read_data <= mem[read_addr];
    end else begin
      read_data <= {read_data[WIDTH-2:0], ~read_data[WIDTH-1]};
    end
  end
`endif

endmodule
