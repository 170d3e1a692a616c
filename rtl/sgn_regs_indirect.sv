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

    // STATISTICS ZERO FROM THE COMMIT ENGINE
    input  logic               zero_valid,
    output logic               zero_ready,
    input  logic [ PORT_W-1:0] zero_port,
    input  logic [LOCAL_W-1:0] zero_local,

    sgn_ctx_if.client  ctx,
    sgn_stat_if.source stat
);

  localparam int unsigned DATA_W = IND_WORDS * AXI_DATA_W;

  typedef enum logic [2:0] {
    IND_IDLE,
    IND_WAIT_INIT,
    IND_CTX_REQUEST,
    IND_STAT_REQUEST,
    IND_WAIT_RESPONSE
  } ind_state_e;

  ind_state_e state;
  logic stat_read_ready;
  logic [DATA_W-1:0] word;

  // RESPONSE WORD
  always_comb begin
    case (space)
      IND_CONTEXT: word = DATA_W'(ctx.rsp_word.context_word);
      IND_REQUEST: word = DATA_W'(ctx.rsp_word.request_word);
      default: word = DATA_W'(stat.rsp_data);
    endcase
  end

  assign done = (state == IND_WAIT_RESPONSE) && ((space == IND_STATISTICS) ? stat.rsp_valid : ctx.rsp_valid);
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
          if (init_done) state <= (space == IND_STATISTICS) ? IND_STAT_REQUEST : IND_CTX_REQUEST;
        end
        IND_CTX_REQUEST: begin
          if (ctx.req_ready) state <= IND_WAIT_RESPONSE;
        end
        IND_STAT_REQUEST: begin
          if (stat_read_ready) state <= IND_WAIT_RESPONSE;
        end
        IND_WAIT_RESPONSE: begin
          if (done) begin
            data  <= word;
            state <= IND_IDLE;
          end
        end
        default: state <= IND_IDLE;
      endcase
    end
  end

  // CONTEXT ACCESS
  assign ctx.req_valid = (state == IND_CTX_REQUEST);
  assign ctx.req_op = CTX_READ;
  assign ctx.req_port = port;
  assign ctx.req_local = local_index;
  assign ctx.req_wdata = '0;
  assign ctx.req_mask = '0;
  assign ctx.req_tally = '0;

  // STATISTICS PORT
  // Shared with the zero requests of the commit engine. A request that is not taken keeps the port
  // until it is, so the payload stays stable while valid is high.
  logic stat_read_valid;
  logic locked;
  logic owner_read;
  logic select_read;

  assign stat_read_valid = (state == IND_STAT_REQUEST);
  assign select_read = locked ? owner_read : !zero_valid;

  assign stat.valid = select_read ? stat_read_valid : zero_valid;
  assign stat.kind = select_read ? STAT_READ : STAT_ZERO;
  assign stat.port = select_read ? port : zero_port;
  assign stat.local_index = select_read ? local_index : zero_local;
  assign stat.bytes = '0;
  assign stat.idle_bytes = '0;

  assign stat_read_ready = select_read && stat.ready;
  assign zero_ready = !select_read && stat.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      locked <= 1'b0;
      owner_read <= 1'b0;
    end else begin
      locked <= stat.valid && !stat.ready;
      if (!locked) owner_read <= select_read;
    end
  end

endmodule
