// One-port RAM wrapper with a simulation model and the ASAP7 macro mapping.
module sgn_ram_sp #(
    parameter  int unsigned DEPTH  = 512,
    parameter  int unsigned WIDTH  = 32,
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
  import sgn_ram_pkg::*;

  // MACRO SHAPE
  localparam macro_shape_t SHAPE = best_shape(SP_TABLE, SP_SHAPES, DEPTH, WIDTH);
  localparam int unsigned MACRO_DEPTH = SHAPE.depth;
  localparam int unsigned MACRO_WIDTH = SHAPE.width;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  if (DEPTH * WIDTH > 4096) begin : g_macro
    logic [ROWS-1:0][COLS*MACRO_WIDTH-1:0] row_data;
    logic [COLS*MACRO_WIDTH-1:0] wide_wdata;
    logic [ROW_W-1:0] row_sel;
    logic [ROW_W-1:0] row_sel_q;
    logic [MACRO_ADDR_W-1:0] macro_addr;

    assign macro_addr = MACRO_ADDR_W'(addr);
    assign wide_wdata = (COLS * MACRO_WIDTH)'(wdata);
    assign row_sel = (ROWS > 1) ? ROW_W'(addr >> MACRO_ADDR_W) : '0;

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        logic                   macro_enable;
        logic [MACRO_WIDTH-1:0] macro_wdata;
        logic [MACRO_WIDTH-1:0] macro_rdata;

        assign macro_enable = enable && (row_sel == ROW_W'(row));
        assign macro_wdata = wide_wdata[col*MACRO_WIDTH+:MACRO_WIDTH];
        assign row_data[row][col*MACRO_WIDTH+:MACRO_WIDTH] = macro_rdata;

        if (MACRO_DEPTH == 64 && MACRO_WIDTH == 256) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (macro_enable),
              .we_in  (write),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata),
              .rd_out (macro_rdata)
          );
        end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 256) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (macro_enable),
              .we_in  (write),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata),
              .rd_out (macro_rdata)
          );
        end else if (MACRO_DEPTH == 2048 && MACRO_WIDTH == 39) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (macro_enable),
              .we_in  (write),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata),
              .rd_out (macro_rdata)
          );
        end else if (MACRO_DEPTH == 128 && MACRO_WIDTH == 64) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk),
              .ce_in  (macro_enable),
              .we_in  (write),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata),
              .rd_out (macro_rdata)
          );
        end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 32) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (macro_enable),
              .we_in  (write),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata),
              .rd_out (macro_rdata)
          );
        end else begin : g_no_macro
          $error("no macro instance for the %0dx%0d shape", MACRO_DEPTH, MACRO_WIDTH);
        end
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
