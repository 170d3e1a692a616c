// Two-port RAM wrapper, one read and one write port, with the ASAP7 macro mapping.
module sgn_ram_1r1w #(
    parameter  int unsigned DEPTH  = 128,
    parameter  int unsigned WIDTH  = 64,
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
  import sgn_ram_pkg::*;

  // MACRO SHAPE
  localparam macro_shape_t SHAPE = best_shape(REGFILE_TABLE, REGFILE_SHAPES, DEPTH, WIDTH);
  localparam int unsigned MACRO_DEPTH = SHAPE.depth;
  localparam int unsigned MACRO_WIDTH = SHAPE.width;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  if (DEPTH * WIDTH > 4096) begin : g_macro
    logic [ROWS-1:0][COLS*MACRO_WIDTH-1:0] row_data;
    logic [COLS*MACRO_WIDTH-1:0] wide_wdata;
    logic [ROW_W-1:0] read_row;
    logic [ROW_W-1:0] read_row_q;
    logic [ROW_W-1:0] write_row;
    logic [MACRO_ADDR_W-1:0] macro_read_addr;
    logic [MACRO_ADDR_W-1:0] macro_write_addr;

    assign macro_read_addr = MACRO_ADDR_W'(read_addr);
    assign macro_write_addr = MACRO_ADDR_W'(write_addr);
    assign wide_wdata = (COLS * MACRO_WIDTH)'(write_data);
    assign read_row = (ROWS > 1) ? ROW_W'(read_addr >> MACRO_ADDR_W) : '0;
    assign write_row = (ROWS > 1) ? ROW_W'(write_addr >> MACRO_ADDR_W) : '0;

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        logic                   macro_read;
        logic                   macro_write;
        logic [MACRO_WIDTH-1:0] macro_wdata;
        logic [MACRO_WIDTH-1:0] macro_rdata;

        assign macro_read = read_enable && (read_row == ROW_W'(row));
        assign macro_write = write_enable && (write_row == ROW_W'(row));
        assign macro_wdata = wide_wdata[col*MACRO_WIDTH+:MACRO_WIDTH];
        assign row_data[row][col*MACRO_WIDTH+:MACRO_WIDTH] = macro_rdata;

        if (MACRO_DEPTH == 32 && MACRO_WIDTH == 46) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (macro_read),
              .raddr_in (macro_read_addr),
              .rdata_out(macro_rdata),
              .wen_in   (macro_write),
              .waddr_in (macro_write_addr),
              .wdata_in (macro_wdata),
              .wmask_in ('1)
          );
        end else if (MACRO_DEPTH == 64 && MACRO_WIDTH == 64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (macro_read),
              .raddr_in (macro_read_addr),
              .rdata_out(macro_rdata),
              .wen_in   (macro_write),
              .waddr_in (macro_write_addr),
              .wdata_in (macro_wdata),
              .wmask_in ('1)
          );
        end else if (MACRO_DEPTH == 128 && MACRO_WIDTH == 64) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (macro_read),
              .raddr_in (macro_read_addr),
              .rdata_out(macro_rdata),
              .wen_in   (macro_write),
              .waddr_in (macro_write_addr),
              .wdata_in (macro_wdata),
              .wmask_in ('1)
          );
        end else begin : g_no_macro
          $error("no macro instance for the %0dx%0d shape", MACRO_DEPTH, MACRO_WIDTH);
        end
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
