// Indirect reads of context, request and statistics words for the register file.
module sgn_regs_indirect
  import sgn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // COMMAND
    input  logic                                       start,
    input  ind_space_e                                 space,
    input  logic       [   PORT_W-1:0]                 port,
    input  logic       [  LOCAL_W-1:0]                 local_index,
    output logic                                       busy,
    output logic                                       done,
    output logic       [IND_WORDS-1:0][AXI_DATA_W-1:0] data,

    sgn_ctx_if.client ctx
);

  localparam int unsigned DATA_W = IND_WORDS * AXI_DATA_W;

  typedef enum logic [1:0] {
    IND_IDLE,
    IND_WAIT_INIT,
    IND_ISSUE,
    IND_WAIT_RESPONSE
  } ind_state_e;

  ind_state_e state;
  logic [DATA_W-1:0] word;

  // RESPONSE WORD
  // A statistics read passes through the bank of its Alloc-ID like any other access. The bank
  // answers with the word at once and sends the read on behind its own flushes, so the counters
  // come back later with the deltas still held in the word added.
  always_comb begin
    case (space)
      IND_CONTEXT: word = DATA_W'(ctx.rsp_word.context_word);
      IND_REQUEST: word = DATA_W'(ctx.rsp_word.request_word);
      default: word = DATA_W'(ctx.stat_word);
    endcase
  end

  assign done = (state == IND_WAIT_RESPONSE) &&
      ((space == IND_STATISTICS) ? ctx.stat_valid : ctx.rsp_valid);
  assign busy = (state != IND_IDLE);

  // SEQUENCE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= IND_IDLE;
      data  <= '0;
    end else begin
      case (state)
        IND_IDLE: begin
          if (start) state <= IND_WAIT_INIT;
        end
        IND_WAIT_INIT: begin
          if (init_done) state <= IND_ISSUE;
        end
        IND_ISSUE: begin
          if (ctx.req_ready) state <= IND_WAIT_RESPONSE;
        end
        IND_WAIT_RESPONSE: begin
          if (done) begin
            data  <= word;
            state <= IND_IDLE;
          end
        end
        /* verilator coverage_off */  // unreachable, the state is reset and loaded with named states only
        default: state <= IND_IDLE;
        /* verilator coverage_on */
      endcase
    end
  end

  // CONTEXT ACCESS
  assign ctx.req_valid = (state == IND_ISSUE);
  assign ctx.req_op = (space == IND_STATISTICS) ? CTX_READ_STAT : CTX_READ;
  assign ctx.req_port = port;
  assign ctx.req_local = local_index;
  assign ctx.req_wdata = '0;
  assign ctx.req_mask = '0;
  assign ctx.req_tally = '0;

endmodule
