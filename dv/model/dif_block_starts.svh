// Full block starts in FTQ order

class dif_block_starts;

  typedef enum int {
    FROM_BLOCK_BEFORE,
    FROM_BACKEND,
    FROM_RESET
  } origin_e;

  bit [63:0] start[FTQ_ENTRIES];
  origin_e   origin[FTQ_ENTRIES];
  bit        restart_due;
  origin_e   restart_origin;
  bit [63:0] restart_address;

  // Blocks whose start took its upper bits from a restart, and those that took them from the
  // block before
  longint unsigned restarts;
  longint unsigned chained;
  string           problem;

  // The address with the given bits 47 to 0 that lies nearest to a full address. A difference of
  // exactly 2^47 counts as negative.
  static function bit [63:0] nearest(bit [63:0] near, bit [VADDR_W-1:0] low);
    bit [VADDR_W-1:0] difference;
    difference = low - near[VADDR_W-1:0];
    return near + {{(64 - VADDR_W) {difference[VADDR_W-1]}}, difference};
  endfunction

  static function int ring_before(int idx);
    return (idx == 0) ? FTQ_ENTRIES - 1 : idx - 1;
  endfunction

  // Reset gives the first block bits 63 to 48 of zero
  function void reset(bit [VADDR_W-1:0] reset_vector);
    restart_due = 1'b1;
    restart_origin = FROM_RESET;
    restart_address = {{(64 - VADDR_W) {1'b0}}, reset_vector};
  endfunction

  // Take one cycle of the trace and the redirect port, which a back-end winner on the trace was
  // accepted from in the same cycle. The first block after a back-end win or the end of the sweep
  // takes its upper bits from the restart, every other block from the block before it in FTQ
  // order. Returns 0 when the first block after a restart does not start at its target.
  function bit sample(trace_t trace, redirect_t redirect);
    bit good;
    good = 1'b1;
    problem = "";
    if (trace.alloc_valid) begin
      if (restart_due) begin
        start[trace.alloc_idx] = {restart_address[63:VADDR_W], trace.alloc_pred.start};
        origin[trace.alloc_idx] = restart_origin;
        if (trace.alloc_pred.start != restart_address[VADDR_W-1:0]) begin
          problem = $sformatf("first block %0d after a restart starts at %h, restart at %h",
                              trace.alloc_idx, trace.alloc_pred.start, restart_address);
          good = 1'b0;
        end
        restarts++;
        restart_due = 1'b0;
      end else begin
        start[trace.alloc_idx] = nearest(start[ring_before(int'(trace.alloc_idx))],
                                         trace.alloc_pred.start);
        origin[trace.alloc_idx] = FROM_BLOCK_BEFORE;
        chained++;
      end
    end
    if (trace.redirect_valid && trace.redirect_src == RSRC_BACKEND) begin
      restart_due = 1'b1;
      restart_origin = FROM_BACKEND;
      restart_address = {redirect.target_hi, redirect.target};
    end
    if (trace.redirect_valid && trace.redirect_src == RSRC_RESET) begin
      restart_due = 1'b1;
      restart_origin = FROM_RESET;
      restart_address = {{(64 - VADDR_W) {1'b0}}, trace.redirect_target};
    end
    return good;
  endfunction

  // Full address of a field that carries bits 47 to 0 of an address near a block's start
  function bit [63:0] full(bit [FTQ_IDX_W-1:0] idx, bit [VADDR_W-1:0] low);
    return nearest(start[idx], low);
  endfunction

endclass
