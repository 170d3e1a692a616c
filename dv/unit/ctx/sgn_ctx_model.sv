class sgn_ctx_model;
  typedef logic [CTX_DATA_W-1:0] word_t;

  word_t context_words[NUM_PORTS][int];
  word_t request_words[NUM_PORTS][int];

  // Words never written since the sweep read as zero.
  function void clear();
    for (int bank = 0; bank < NUM_PORTS; bank++) begin
      context_words[bank].delete();
      request_words[bank].delete();
    end
  endfunction

  function word_t width_mask(ctx_ram_e ram);
    word_t mask;
    mask = '0;
    for (int bit_index = 0; bit_index < CTX_DATA_W; bit_index++) begin
      if (ram == CTX_RAM_CONTEXT) mask[bit_index] = bit_index < CONTEXT_W;
      else mask[bit_index] = bit_index < REQUEST_W;
    end
    return mask;
  endfunction

  function word_t peek(ctx_ram_e ram, int bank, int local_index);
    if (ram == CTX_RAM_CONTEXT) begin
      if (context_words[bank].exists(local_index)) return context_words[bank][local_index];
    end else begin
      if (request_words[bank].exists(local_index)) return request_words[bank][local_index];
    end
    return '0;
  endfunction

  function void poke(ctx_ram_e ram, int bank, int local_index, word_t value);
    if (ram == CTX_RAM_CONTEXT) context_words[bank][local_index] = value;
    else request_words[bank][local_index] = value;
  endfunction

  // Request field minus the operand's, floored at zero, every other bit kept.
  function word_t subtract_request(word_t current, word_t operand);
    request_t current_fields;
    request_t operand_fields;
    longint unsigned remaining;
    word_t result;
    current_fields = request_t'(current[REQUEST_W-1:0]);
    operand_fields = request_t'(operand[REQUEST_W-1:0]);
    if (longint'(operand_fields.request) >= longint'(current_fields.request)) remaining = 0;
    else remaining = longint'(current_fields.request) - longint'(operand_fields.request);
    current_fields.request = REPORT_W'(remaining);
    result = current;
    result[REQUEST_W-1:0] = current_fields;
    return result;
  endfunction

  // Applies one accepted op and returns whether it answers, with the answer in response. The
  // request word of CTX_READ_BOTH comes back in request_response.
  function bit apply(ctx_op_e op, ctx_ram_e ram, int bank, int local_index, word_t wdata,
                     word_t mask, output word_t response, output request_t request_response);
    word_t current;
    word_t next;
    word_t keep;
    keep = width_mask(ram);
    current = peek(ram, bank, local_index);
    response = '0;
    request_response = '0;
    case (op)
      CTX_READ_BOTH: begin
        response = peek(CTX_RAM_CONTEXT, bank, local_index);
        next = peek(CTX_RAM_REQUEST, bank, local_index);
        request_response = request_t'(next[REQUEST_W-1:0]);
        return 1'b1;
      end
      CTX_READ: begin
        response = current;
        return 1'b1;
      end
      CTX_WRITE: begin
        poke(ram, bank, local_index, wdata & keep);
        return 1'b0;
      end
      CTX_SWAP: begin
        response = current;
        poke(ram, bank, local_index, wdata & keep);
        return 1'b1;
      end
      CTX_MERGE: begin
        response = current;
        next = (current & ~mask) | (wdata & mask);
        poke(ram, bank, local_index, next & keep);
        return 1'b1;
      end
      CTX_SUB_REQUEST: begin
        next = subtract_request(current, wdata) & keep;
        poke(ram, bank, local_index, next);
        response = next;
        return 1'b1;
      end
      default: begin
        $fatal(1, "TEST FAILED: tb_ctx: model given op %0d", op);
        return 1'b0;
      end
    endcase
  endfunction
endclass
