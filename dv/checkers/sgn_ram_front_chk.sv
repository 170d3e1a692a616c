// Assertions on a RAM behind a flop front.
module sgn_ram_front_chk #(
    parameter bit ONE_PORT = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic read_enable,
    input logic write_enable,
    input logic same_address,
    /* verilator lint_off UNUSEDSIGNAL */  // read by the one-port check only
    input logic ram_read,
    input logic ram_write
    /* verilator lint_on UNUSEDSIGNAL */
);

  // The one-port RAM takes the write and drops a read of the same cycle.
  if (ONE_PORT) begin : g_one_port
    one_access_per_cycle :
    assert property (@(posedge clk) disable iff (!rst_n) !(ram_read && ram_write));
  end

  // A read and a write of one word in one cycle would get old data from the flops and the model,
  // and an undefined word from a register-file macro. Every user keeps them apart.
  no_read_of_written_word :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(read_enable && write_enable && same_address));

endmodule
