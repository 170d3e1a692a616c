class sgn_ctx_model;
  alloc_word_t words[NUM_PORTS][int];

  // Words never written since the sweep read as zero.
  function void clear();
    for (int bank = 0; bank < NUM_PORTS; bank++) words[bank].delete();
  endfunction

  function alloc_word_t peek(int bank, int local_index);
    if (words[bank].exists(local_index)) return words[bank][local_index];
    return '0;
  endfunction

  function void poke(int bank, int local_index, alloc_word_t value);
    words[bank][local_index] = value;
  endfunction

  // Outstanding bytes move by granted - used - idle modulo 2^32, and each delta wraps at 2^24.
  function alloc_word_t tallied(alloc_word_t word, tally_t tally);
    longint outstanding;
    alloc_word_t result;
    outstanding = longint'(word.outstanding) + longint'(tally.granted) - longint'(tally.used) -
        longint'(tally.idle);
    result = word;
    result.outstanding = OUTSTANDING_W'(outstanding & 64'hFFFF_FFFF);
    result.delta.granted = DELTA_W'((longint'(word.delta.granted) + longint'(tally.granted)) % (1 << DELTA_W));
    result.delta.used = DELTA_W'((longint'(word.delta.used) + longint'(tally.used)) % (1 << DELTA_W));
    result.delta.idle = DELTA_W'((longint'(word.delta.idle) + longint'(tally.idle)) % (1 << DELTA_W));
    return result;
  endfunction

  // Request field minus the operand's, floored at zero, every other bit kept.
  function alloc_word_t subtract_request(alloc_word_t current, alloc_word_t operand);
    alloc_word_t result;
    result = current;
    if (operand.request_word.request >= current.request_word.request) result.request_word.request = '0;
    else result.request_word.request = current.request_word.request - operand.request_word.request;
    return result;
  endfunction

  // A written word with any delta at or above 2^23 sends all three to the statistics and keeps
  // them zero.
  function alloc_word_t flushed(alloc_word_t word, output bit emits, output stat_kind_e kind,
                                output delta_t delta);
    alloc_word_t result;
    result = word;
    emits  = (word.delta.granted >= (1 << (DELTA_W - 1))) || (word.delta.used >= (1 << (DELTA_W - 1))) ||
        (word.delta.idle >= (1 << (DELTA_W - 1)));
    kind   = STAT_FLUSH;
    delta  = word.delta;
    if (emits) result.delta = '0;
    return result;
  endfunction

  // Applies one accepted op and returns whether it answers, with the answer in response and the
  // statistics event it sends, if any. A statistics read adds the node bytes that the calendar
  // gave it, and a node-byte merge carries its bytes in the granted delta of its write data.
  function bit apply(ctx_op_e op, int bank, int local_index, alloc_word_t wdata, alloc_word_t mask,
                     tally_t tally, longint node_bytes, output alloc_word_t response,
                     output bit emits, output stat_kind_e kind, output delta_t delta);
    alloc_word_t current;
    alloc_word_t next;
    current  = peek(bank, local_index);
    response = '0;
    emits = 1'b0;
    kind = STAT_READ;
    delta = current.delta;

    case (op)
      CTX_READ: begin
        response = current;
        return 1'b1;
      end
      CTX_READ_STAT: begin
        response = current;
        emits = 1'b1;
        delta.granted = DELTA_W'(longint'(current.delta.granted) + node_bytes);
        return 1'b1;
      end
      CTX_NODE_BYTES: begin
        next = current;
        next.outstanding = OUTSTANDING_W'((longint'(current.outstanding) +
                                          longint'(wdata.delta.granted)) & 64'hFFFF_FFFF);
        next.delta.granted = DELTA_W'(longint'(current.delta.granted) + longint'(wdata.delta.granted));
        poke(bank, local_index, flushed(next, emits, kind, delta));
        return 1'b0;
      end
      CTX_WRITE: begin
        poke(bank, local_index, flushed(tallied(wdata, tally), emits, kind, delta));
        return 1'b0;
      end
      CTX_ACTIVATE: begin
        response = current;
        next = wdata;
        next.delta = '0;
        poke(bank, local_index, next);
        emits = 1'b1;
        kind  = STAT_ZERO;
        return 1'b1;
      end
      CTX_MERGE: begin
        response = current;
        next = (current & ~mask) | (wdata & mask);
        poke(bank, local_index, flushed(tallied(next, tally), emits, kind, delta));
        return 1'b1;
      end
      CTX_SUB_REQUEST: begin
        next = flushed(tallied(subtract_request(current, wdata), tally), emits, kind, delta);
        poke(bank, local_index, next);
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
