// Read, modify and write pipeline of one context bank.
module sgn_ctx_bank
  import sgn_pkg::*;
#(
    parameter int unsigned NUM_CLIENTS = 3
) (
    input logic clk,
    input logic gated_clk,
    input logic rst_n,

    // ACCEPTED OP
    input  logic                       op_valid,
    input  logic     [NUM_CLIENTS-1:0] op_client,
    input  ctx_op_e                    op_code,
    input  ctx_ram_e                   op_ram,
    input  logic     [    LOCAL_W-1:0] op_local,
    input  logic     [ CTX_DATA_W-1:0] op_wdata,
    input  logic     [ CTX_DATA_W-1:0] op_mask,
    output logic                       context_read_blocked,
    output logic                       request_read_blocked,
    output logic                       busy,

    // CONTEXT RAM
    output logic                 context_read,
    output logic                 context_write,
    output logic [  LOCAL_W-1:0] context_addr,
    output logic [CONTEXT_W-1:0] context_wdata,
    input  logic [CONTEXT_W-1:0] context_rdata,

    // REQUEST RAM
    output logic                 request_read,
    output logic                 request_write,
    output logic [  LOCAL_W-1:0] request_addr,
    output logic [REQUEST_W-1:0] request_wdata,
    input  logic [REQUEST_W-1:0] request_rdata,

    // RESPONSE
    output logic [NUM_CLIENTS-1:0] rsp_client,
    output logic [ CTX_DATA_W-1:0] rsp_data,
    output logic [  REQUEST_W-1:0] rsp_request
);

  typedef struct packed {
    logic [NUM_CLIENTS-1:0] client;
    ctx_op_e op;
    ctx_ram_e ram;
    logic [LOCAL_W-1:0] local_index;
  } tag_t;

  function automatic logic op_reads(input ctx_op_e op);
    return op != CTX_WRITE;
  endfunction

  function automatic logic op_writes(input ctx_op_e op);
    return op inside {CTX_WRITE, CTX_SWAP, CTX_MERGE, CTX_SUB_REQUEST};
  endfunction

  // CTX_READ_BOTH travels as a context op and reads the request RAM beside it.
  function automatic logic op_reads_context(input ctx_op_e op, input ctx_ram_e ram);
    return op_reads(op) && ((ram == CTX_RAM_CONTEXT) || (op == CTX_READ_BOTH));
  endfunction

  function automatic logic op_reads_request(input ctx_op_e op, input ctx_ram_e ram);
    return op_reads(op) && ((ram == CTX_RAM_REQUEST) || (op == CTX_READ_BOTH));
  endfunction

  // STAGE VALIDS
  // These stay on the free-running clock because the clock enable is built from them.
  logic s1_valid;
  logic s2_valid;
  logic s3_valid;
  logic s4_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
      s3_valid <= 1'b0;
      s4_valid <= 1'b0;
    end else begin
      s1_valid <= op_valid;
      s2_valid <= s1_valid;
      s3_valid <= s2_valid;
      s4_valid <= s3_valid;
    end
  end

  assign busy = s1_valid || s2_valid || s3_valid || s4_valid;

  // STAGE REGISTERS
  tag_t op_tag;
  tag_t s1_tag;
  tag_t s2_tag;
  tag_t s3_tag;
  tag_t s4_tag;
  logic [CTX_DATA_W-1:0] s1_wdata;
  logic [CTX_DATA_W-1:0] s1_mask;
  logic [CTX_DATA_W-1:0] s2_wdata;
  logic [CTX_DATA_W-1:0] s2_mask;
  logic [CTX_DATA_W-1:0] s3_wdata;
  logic [CTX_DATA_W-1:0] s3_mask;
  logic [CTX_DATA_W-1:0] s3_old;  // RAM word, or the write two ops ahead
  logic [CTX_DATA_W-1:0] s4_new;
  logic [CTX_DATA_W-1:0] s4_rsp;
  logic s2_near;  // the op one ahead writes this word
  logic s2_far;  // the op two ahead writes this word
  logic s3_near;
  logic [REQUEST_W-1:0] s3_request_old;  // request word beside a CTX_READ_BOTH
  logic [REQUEST_W-1:0] s4_request;
  logic s2_request_near;
  logic s2_request_far;
  logic s3_request_near;

  logic near_hit;
  logic far_hit;
  logic request_near_hit;
  logic request_far_hit;
  logic [CTX_DATA_W-1:0] read_word;
  logic [CTX_DATA_W-1:0] new_word;
  logic [CTX_DATA_W-1:0] rsp_word;
  logic [REQUEST_W-1:0] request_word;

  assign op_tag = '{
          client: op_client,
          op: op_code,
          ram: (op_code == CTX_READ_BOTH) ? CTX_RAM_CONTEXT : op_ram,
          local_index: op_local
      };

  always_ff @(posedge gated_clk) begin
    if (op_valid) begin
      s1_tag   <= op_tag;
      s1_wdata <= op_wdata;
      s1_mask  <= op_mask;
    end

    if (s1_valid) begin
      s2_tag <= s1_tag;
      s2_wdata <= s1_wdata;
      s2_mask <= s1_mask;
      s2_near <= near_hit;
      s2_far <= far_hit;
      s2_request_near <= request_near_hit;
      s2_request_far <= request_far_hit;
    end

    if (s2_valid) begin
      s3_tag <= s2_tag;
      s3_wdata <= s2_wdata;
      s3_mask <= s2_mask;
      s3_near <= s2_near;
      s3_old <= s2_far ? s4_new : read_word;
      s3_request_near <= s2_request_near;
      s3_request_old <= s2_request_far ? s4_new[REQUEST_W-1:0] : request_rdata;
    end

    if (s3_valid) begin
      s4_tag <= s3_tag;
      s4_new <= new_word;
      s4_rsp <= rsp_word;
      s4_request <= request_word;
    end
  end

  // FORWARDING
  // Writes land four cycles after the accept, so the two ops ahead of a read may still hold
  // newer data than the RAM. The far one sits in stage 4 when the read data returns, and the
  // near one reaches stage 4 a cycle later, just before the modify step.
  logic near_word;
  logic far_word;

  assign near_word = (s1_tag.ram == s2_tag.ram) && (s1_tag.local_index == s2_tag.local_index);
  assign far_word  = (s1_tag.ram == s3_tag.ram) && (s1_tag.local_index == s3_tag.local_index);
  assign near_hit  = s2_valid && op_writes(s2_tag.op) && near_word;
  assign far_hit   = s3_valid && op_writes(s3_tag.op) && far_word;

  // The request word of a CTX_READ_BOTH takes the same two forwards from writes of the request RAM.
  logic near_request;
  logic far_request;

  assign near_request = (s2_tag.ram == CTX_RAM_REQUEST) && (s1_tag.local_index == s2_tag.local_index);
  assign far_request = (s3_tag.ram == CTX_RAM_REQUEST) && (s1_tag.local_index == s3_tag.local_index);
  assign request_near_hit = s2_valid && op_writes(s2_tag.op) && near_request;
  assign request_far_hit = s3_valid && op_writes(s3_tag.op) && far_request;

  always_comb begin
    read_word = '0;
    if (s2_tag.ram == CTX_RAM_CONTEXT) begin
      read_word[CONTEXT_W-1:0] = context_rdata;
    end else begin
      read_word[REQUEST_W-1:0] = request_rdata;
    end
  end

  // MODIFY
  logic [CTX_DATA_W-1:0] old_word;
  request_t old_request;
  // Only the request field of the operand takes part.
  /* verilator lint_off UNUSEDSIGNAL */
  request_t operand;
  /* verilator lint_on UNUSEDSIGNAL */
  request_t sub_request;
  logic [REPORT_W:0] difference;

  always_comb begin
    old_word = s3_near ? s4_new : s3_old;
    old_request = request_t'(old_word[REQUEST_W-1:0]);
    operand = request_t'(s3_wdata[REQUEST_W-1:0]);

    difference = {1'b0, old_request.request} - {1'b0, operand.request};
    sub_request = old_request;
    sub_request.request = difference[REPORT_W] ? '0 : difference[REPORT_W-1:0];

    case (s3_tag.op)
      CTX_WRITE, CTX_SWAP: new_word = s3_wdata;
      CTX_MERGE: new_word = (old_word & ~s3_mask) | (s3_wdata & s3_mask);
      CTX_SUB_REQUEST: new_word = {old_word[CTX_DATA_W-1:REQUEST_W], sub_request};
      default: new_word = old_word;
    endcase

    if (s3_tag.ram == CTX_RAM_REQUEST) begin
      new_word[CTX_DATA_W-1:REQUEST_W] = '0;
    end

    rsp_word = (s3_tag.op == CTX_SUB_REQUEST) ? new_word : old_word;
    request_word = s3_request_near ? s4_new[REQUEST_W-1:0] : s3_request_old;
  end

  // RAM PORTS
  // Reads go out from stage 1 and writes from stage 4. The arbiter holds back a read that would
  // meet a write on the same RAM, which leaves a stream of read-modify-writes to one RAM at
  // three accepts in every six cycles.
  assign context_read = s1_valid && op_reads_context(s1_tag.op, s1_tag.ram);
  assign context_write = s4_valid && op_writes(s4_tag.op) && (s4_tag.ram == CTX_RAM_CONTEXT);
  assign context_addr = context_write ? s4_tag.local_index : s1_tag.local_index;
  assign context_wdata = s4_new[CONTEXT_W-1:0];

  assign request_read = s1_valid && op_reads_request(s1_tag.op, s1_tag.ram);
  assign request_write = s4_valid && op_writes(s4_tag.op) && (s4_tag.ram == CTX_RAM_REQUEST);
  assign request_addr = request_write ? s4_tag.local_index : s1_tag.local_index;
  assign request_wdata = s4_new[REQUEST_W-1:0];

  assign context_read_blocked = s3_valid && op_writes(s3_tag.op) && (s3_tag.ram == CTX_RAM_CONTEXT);
  assign request_read_blocked = s3_valid && op_writes(s3_tag.op) && (s3_tag.ram == CTX_RAM_REQUEST);

  // RESPONSE
  assign rsp_client = (s4_valid && (s4_tag.op != CTX_WRITE)) ? s4_tag.client : '0;
  assign rsp_data = s4_rsp;
  assign rsp_request = s4_request;

endmodule
