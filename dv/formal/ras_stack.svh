// Return stack contents for the repair checks

  typedef logic [RAS_ADDR_W-1:0] addr_t;
  typedef logic [RAS_SEQ_W-1:0] seq_t;
  typedef logic [RAS_POS_W-1:0] pos_t;
  typedef logic [RAS_DEPTH_W-1:0] depth_t;

  // Addresses that d successive pops return, zero past the depth
  typedef struct packed {
    depth_t                               depth;
    logic [RAS_DEPTH-1:0][RAS_ADDR_W-1:0] addr;
  } stack_t;

  function automatic logic in_flight(seq_t seq, seq_t first, seq_t next);
    return seq_t'(seq - first) < seq_t'(next - first);
  endfunction

  function automatic pos_t pos_down(pos_t pos);
    return (pos == '0) ? pos_t'(RAS_SLOTS - 1) : pos - pos_t'(1);
  endfunction

  // Stack after one operation. A swap pops, then pushes.
  function automatic stack_t stack_after(stack_t stack, ras_update_t update);
    stack_t result;
    stack_t popped;
    popped = stack;
    if (((update.op == RAS_POP) || (update.op == RAS_SWAP)) && (stack.depth != '0)) begin
      for (int unsigned k = 0; k + 1 < RAS_DEPTH; k++) begin
        popped.addr[k] = (depth_t'(k + 1) < stack.depth) ? stack.addr[k+1] : '0;
      end
      popped.addr[RAS_DEPTH-1] = '0;
      popped.depth = stack.depth - depth_t'(1);
    end

    result = popped;
    if ((update.op == RAS_PUSH) || (update.op == RAS_SWAP)) begin
      result.addr[0] = update.addr;
      for (int unsigned k = 1; k < RAS_DEPTH; k++) begin
        result.addr[k] = popped.addr[k-1];
      end
      if (popped.depth != depth_t'(RAS_DEPTH)) begin
        result.depth = popped.depth + depth_t'(1);
      end
    end
    return result;
  endfunction
