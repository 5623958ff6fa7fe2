// Micro-op cache reference model

package ucache_tb_pkg;
  import dif_pkg::*;

  localparam int unsigned Sets = 64;
  localparam int unsigned Ways = 8;
  localparam int unsigned LineUops = 8;
  localparam int unsigned BlockUops = 16;

  // One line as the model keeps it
  typedef struct {
    bit                  valid;
    logic [7:0]          sig;
    logic [VADDR_W-1:0]  start;
    bit                  carry_in;
    bit                  second;
    logic [PPN_W-1:0]    ppn;
    logic [OFFSET_W-1:0] end_offset;
    int unsigned         count;
    uc_uop_t             uops[LineUops];
    pd_info_t            pd_info;
    uc_carry_t           carry_out;
  } line_t;

  // Lookup as the cache stood in its F1 cycle
  typedef struct {
    logic [VADDR_W-1:0] start;
    line_t              lines[Ways];
  } lookup_t;

  // Ways that one fill write touched
  typedef struct {
    int unsigned set;
    bit          clear[Ways];
    int unsigned first_way;
    int unsigned second_way;
    bit          two;
  } write_t;

  // Why a fill was not buffered, or what its write did, for the cover counts
  typedef enum int unsigned {
    CoverHitOne,
    CoverHitTwo,
    CoverMissNoSecond,
    CoverMissCarryFirst,
    CoverMissPage,
    CoverClearSame,
    CoverClearOther,
    CoverWayInvalid,
    CoverWayPointer,
    CoverFillBusy,
    CoverFillFence,
    CoverFillNeverCached,
    CoverFenceBuffered,
    CoverGoAfterHold,
    CoverCount
  } cover_e;

  class ucache_ref;
    line_t       lines_q        [      Sets] [Ways];
    int unsigned pointer_q      [      Sets];
    bit          buffer_valid_q;
    uc_fill_t    buffer_q;
    bit          held_q;
    bit          fence_q;
    bit          prepared_q;
    int unsigned covers         [CoverCount];

    function int unsigned set_of(logic [VADDR_W-1:0] start);
      return int'(start[10:5]);
    endfunction

    function bit same_tag(logic [VADDR_W-1:0] a, logic [VADDR_W-1:0] b);
      return a[47:11] == b[47:11] && a[4:1] == b[4:1];
    endfunction

    // XOR of the six bytes of {7'b0, start[47:11], start[4:1]}
    function logic [7:0] signature(logic [VADDR_W-1:0] start);
      logic [47:0] key;
      logic [ 7:0] folded;
      key = {7'b0, start[47:11], start[4:1]};
      folded = '0;
      for (int unsigned index = 0; index < 6; index++) folded ^= key[index*8+:8];
      return folded;
    endfunction

    function bit crosses_page(logic [VADDR_W-1:0] start);
      return start[5] && start[4:1] != 0 && start[11:6] == 6'h3f;
    endfunction

    function bit never_cached(uc_fill_t fill);
      return crosses_page(fill.start) || (fill.carry_in && fill.start[11:1] == 0);
    endfunction

    // Reset keeps the line contents and signatures
    function void reset();
      foreach (lines_q[set, way]) lines_q[set][way].valid = 1'b0;
      foreach (pointer_q[set]) pointer_q[set] = 0;
      buffer_valid_q = 1'b0;
      held_q = 1'b0;
      fence_q = 1'b0;
      prepared_q = 1'b0;
    endfunction

    // A fill writes from the second cycle after it entered the buffer
    function bit fill_go(bit hold);
      return buffer_valid_q && prepared_q && !hold;
    endfunction

    // Snapshot for a lookup in F1. A lookup in a fence cycle or the next finds nothing.
    function lookup_t lookup(logic [VADDR_W-1:0] start, bit fence);
      lookup_t result;
      result.start = start;
      result.lines = lines_q[set_of(start)];
      if (fence || fence_q) foreach (result.lines[way]) result.lines[way].valid = 1'b0;
      return result;
    endfunction

    // Hit record of the first F2 cycle
    function uc_hit_t compare(lookup_t look, bit ok, logic [PPN_W-1:0] ppn, bit first);
      uc_hit_t rec;
      int      first_way;
      int      second_way;
      line_t   line;
      bit      carry_blocked;
      bit      page_differs;

      rec = '0;
      first_way = -1;
      second_way = -1;
      carry_blocked = 1'b0;
      page_differs = 1'b0;
      for (int unsigned way = 0; way < Ways; way++) begin
        line = look.lines[way];
        if (!line.valid || !same_tag(line.start, look.start)) continue;
        if (line.ppn != ppn) begin
          page_differs = 1'b1;
          continue;
        end
        if (!line.second && first && line.carry_in) carry_blocked = 1'b1;
        else if (!line.second) first_way = way;
        else second_way = way;
      end
      if (!ok) return rec;
      if (first_way < 0) begin
        if (carry_blocked) covers[CoverMissCarryFirst]++;
        else if (page_differs) covers[CoverMissPage]++;
        return rec;
      end
      line = look.lines[first_way];
      if (line.count > LineUops && second_way < 0) begin
        covers[CoverMissNoSecond]++;
        return rec;
      end

      rec.hit = 1'b1;
      rec.carry_in = line.carry_in;
      rec.end_offset = line.end_offset;
      rec.count = UC_COUNT_W'(line.count);
      rec.pd_info = line.pd_info;
      rec.carry_out = line.carry_out;
      for (int unsigned slot = 0; slot < LineUops; slot++) rec.uops[slot] = line.uops[slot];
      if (line.count > LineUops) begin
        for (int unsigned slot = 0; slot < LineUops; slot++) begin
          rec.uops[slot+LineUops] = look.lines[second_way].uops[slot];
        end
        covers[CoverHitTwo]++;
      end else begin
        covers[CoverHitOne]++;
      end
      for (int unsigned parcel = 0; parcel < PARCELS; parcel++) begin
        rec.covered[parcel] = parcel == line.end_offset ||
            (parcel < line.end_offset && line.pd_info.inst_end[parcel]);
      end
      return rec;
    endfunction

    function line_t line_of(uc_fill_t fill, bit second);
      line_t line;
      line.valid = 1'b1;
      line.sig = signature(fill.start);
      line.start = fill.start;
      line.carry_in = fill.carry_in;
      line.second = second;
      line.ppn = fill.ppn;
      line.end_offset = fill.end_offset;
      line.count = fill.count;
      line.pd_info = fill.pd_info;
      line.carry_out = fill.carry_out;
      for (int unsigned slot = 0; slot < LineUops; slot++) begin
        int unsigned index = slot + (second ? LineUops : 0);
        line.uops[slot] = index < fill.count ? fill.uops[index] : '0;
      end
      return line;
    endfunction

    // Write the buffered fill
    function write_t write_fill();
      write_t            write;
      uc_fill_t          fill;
      logic        [7:0] sig;
      bit                free    [Ways];
      int unsigned       set;
      int unsigned       pointer;
      int                chosen;

      fill = buffer_q;
      set = set_of(fill.start);
      sig = signature(fill.start);
      pointer = pointer_q[set];
      write.set = set;
      write.two = fill.count > LineUops;

      for (int unsigned way = 0; way < Ways; way++) begin
        write.clear[way] = lines_q[set][way].valid && lines_q[set][way].sig == sig;
        if (write.clear[way]) begin
          if (same_tag(lines_q[set][way].start, fill.start) && lines_q[set][way].ppn == fill.ppn)
            covers[CoverClearSame]++;
          else covers[CoverClearOther]++;
          lines_q[set][way].valid = 1'b0;
        end
        free[way] = !lines_q[set][way].valid;
      end

      chosen = -1;
      for (int unsigned step = 0; step < Ways; step++) begin
        int unsigned way = (pointer + step) % Ways;
        if (chosen < 0 && free[way]) chosen = way;
      end
      if (chosen < 0) begin
        chosen = pointer;
        covers[CoverWayPointer]++;
      end else begin
        covers[CoverWayInvalid]++;
      end
      write.first_way  = chosen;

      write.second_way = 0;
      if (write.two) begin
        chosen = -1;
        for (int unsigned step = 0; step < Ways; step++) begin
          int unsigned way = (pointer + step) % Ways;
          if (chosen < 0 && free[way] && way != write.first_way) chosen = way;
        end
        for (int unsigned step = 0; step < Ways; step++) begin
          int unsigned way = (pointer + step) % Ways;
          if (chosen < 0 && way != write.first_way) chosen = way;
        end
        write.second_way = chosen;
      end

      lines_q[set][write.first_way] = line_of(fill, 1'b0);
      if (write.two) lines_q[set][write.second_way] = line_of(fill, 1'b1);
      pointer_q[set] = (pointer + (write.two ? 2 : 1)) % Ways;
      return write;
    endfunction

    // One clock edge: the fill write, the fence of the cycle before and the fill port
    function bit clock(bit hold, bit fence, bit fill_valid, uc_fill_t fill, output write_t write);
      bit go;
      bit was_valid;
      bit drop;
      go = fill_go(hold);
      was_valid = buffer_valid_q;
      drop = fence_q;
      fence_q = fence;
      if (go) begin
        write = write_fill();
        if (held_q) covers[CoverGoAfterHold]++;
      end
      if (drop) begin
        foreach (lines_q[set, way]) lines_q[set][way].valid = 1'b0;
        if (buffer_valid_q && !go) covers[CoverFenceBuffered]++;
      end
      held_q = buffer_valid_q && prepared_q && !go && !drop;
      prepared_q = buffer_valid_q && !go && !drop;
      if (go || drop) buffer_valid_q = 1'b0;
      if (fill_valid) begin
        if (drop) covers[CoverFillFence]++;
        else if (never_cached(fill)) covers[CoverFillNeverCached]++;
        else if (was_valid && !go) covers[CoverFillBusy]++;
        else begin
          buffer_valid_q = 1'b1;
          buffer_q = fill;
        end
      end
      return go;
    endfunction
  endclass

endpackage
