// L2 BTB reference model

package l2btb_tb_pkg;
  import dif_pkg::*;

  localparam int unsigned Sets = 1024;
  localparam int unsigned Ways = 8;
  localparam int unsigned Recent = 8;

  // One accepted update, the write its compare chose, and its place in the window
  typedef struct {
    int unsigned set;
    logic [15:0] tag;
    btb_entry_t  entry;
    logic [1:0]  mask;
    bit          made;
    int unsigned way;
    bit          round;
    bit          replace;
    bit          marking;
    bit          marked;
  } update_t;

  // Result of one lookup as the RAM stood in its P1 cycle
  typedef struct {
    bit          hit;
    int unsigned way;
    btb_entry_t  entry;
  } lookup_t;

  // How a request came out, for the cover counts
  typedef enum int unsigned {
    DecideRecentRequest,
    DecideRecentSame,
    DecideRecentReplaced,
    DecideLostRequest,
    DecideLostHeld,
    DecideLostMissed,
    DecideMissRequest,
    DecideHitRequest,
    DecideHitSame,
    DecideCount
  } decide_e;

  // How an update came out
  typedef enum int unsigned {
    UpdateSame,
    UpdateHitWay,
    UpdateInvalidWay,
    UpdatePointerWay,
    UpdateCount
  } update_e;

  class l2btb_ref;
    bit                 valid_q         [Sets] [Ways];
    bit                 round_q         [Sets] [Ways];
    logic        [15:0] tag_q           [Sets] [Ways];
    btb_entry_t         entry_q         [Sets] [Ways];
    update_t            recent_q        [   $];
    bit                 read_q;
    bit                 compare_q;
    bit                 write_q;
    update_t            update_q;
    update_t            write_update_q;
    int unsigned        outcomes        [UpdateCount];
    int unsigned        dropped;
    int unsigned        window_marks;
    int unsigned        forced_requests;
    int unsigned        compare_accepts;
    int unsigned        pointer_hits;

    function int unsigned set_of(logic [VADDR_W-1:0] start);
      return int'(start[14:5] ^ {start[4:1], 6'd0});
    endfunction

    function logic [15:0] tag_of(logic [VADDR_W-1:0] start);
      return start[30:15] ^ start[46:31] ^ {start[4:1], 12'd0};
    endfunction

    // Reset drops the updates in flight and the recent list, not the RAM
    function void reset();
      recent_q.delete();
      read_q    = 1'b0;
      compare_q = 1'b0;
      write_q   = 1'b0;
    endfunction

    function void sweep_set(int unsigned set);
      for (int unsigned way = 0; way < Ways; way++) begin
        valid_q[set][way] = 1'b0;
        round_q[set][way] = 1'b0;
        tag_q[set][way]   = '0;
        entry_q[set][way] = '0;
      end
    endfunction

    // Entries match outside the targets that ITTAGE owns
    static function bit same(btb_entry_t first, btb_entry_t second, logic [1:0] mask);
      for (int unsigned slot = 0; slot < 2; slot++) begin
        if (mask[slot]) begin
          first.slots[slot].target  = '0;
          second.slots[slot].target = '0;
        end
      end
      return first == second;
    endfunction

    function bit busy();
      return read_q || write_q;
    endfunction

    function lookup_t lookup(logic [VADDR_W-1:0] start);
      lookup_t     result;
      int unsigned set = set_of(start);
      result = '{hit: 1'b0, way: 0, entry: '0};
      for (int unsigned way = 0; way < Ways; way++) begin
        if (valid_q[set][way] && tag_q[set][way] == tag_of(start)) begin
          result = '{hit: 1'b1, way: way, entry: entry_q[set][way]};
          break;
        end
      end
      return result;
    endfunction

    // Ways of one set that hold a tag, which must never exceed one
    function int unsigned copies(int unsigned set, logic [15:0] tag);
      int unsigned count = 0;
      for (int unsigned way = 0; way < Ways; way++) begin
        if (valid_q[set][way] && tag_q[set][way] == tag) count++;
      end
      return count;
    endfunction

    function int unsigned copies_valid(int unsigned set);
      int unsigned count = 0;
      for (int unsigned way = 0; way < Ways; way++) count += valid_q[set][way];
      return count;
    endfunction

    // Replacement pointer held in the round bits
    function int unsigned pointer_of(int unsigned set);
      for (int unsigned way = 1; way < Ways; way++) begin
        if (round_q[set][way] != round_q[set][0]) return way;
      end
      return 0;
    endfunction

    // Compare cycle of the update accepted two cycles back: choose the way
    // from the set as it stands, and write nothing yet
    function void compare_cycle();
      int unsigned set;
      int          way;
      update_e     outcome;
      if (!compare_q) return;
      set = update_q.set;
      way = -1;
      for (int unsigned index = 0; index < Ways; index++) begin
        if (valid_q[set][index] && tag_q[set][index] == update_q.tag) begin
          way = index;
          break;
        end
      end
      if (way >= 0) begin
        outcome = same(entry_q[set][way], update_q.entry, update_q.mask) ? UpdateSame : UpdateHitWay;

        // A tag that hits in the pointer's way of a full set is no replacement
        if (outcome == UpdateHitWay && way == pointer_of(set) && copies_valid(set) == Ways)
          pointer_hits++;
      end else begin
        for (int unsigned index = 0; index < Ways; index++) begin
          if (!valid_q[set][index]) begin
            way = index;
            break;
          end
        end
        outcome = (way >= 0) ? UpdateInvalidWay : UpdatePointerWay;
      end
      outcomes[outcome]++;
      update_q.made = outcome != UpdateSame;
      update_q.replace = outcome == UpdatePointerWay;
      if (update_q.replace) way = pointer_of(set);

      // Mark the updates of the tag that the replacement takes. Requests see
      // the marks from the next cycle, the write cycle, on.
      if (update_q.replace) begin
        foreach (recent_q[index]) begin
          if (recent_q[index].set == set && recent_q[index].tag == tag_q[set][way]) begin
            recent_q[index].marking = 1'b1;
          end
        end
      end
      update_q.way = way;
      update_q.round = round_q[set][way] ^ update_q.replace;
    endfunction

    // Write cycle of the update accepted three cycles back
    function bit write_cycle(output update_t made);
      int unsigned set;
      int unsigned way;
      made = write_update_q;
      if (!write_q) return 1'b0;
      set = write_update_q.set;
      way = write_update_q.way;
      valid_q[set][way] = 1'b1;
      round_q[set][way] = write_update_q.round;
      tag_q[set][way]   = write_update_q.tag;
      entry_q[set][way] = write_update_q.entry;
      return 1'b1;
    endfunction

    // Request of a committed block, accepted unless an update reads now or
    // compares now and will write. A marked update of the block's set and tag
    // forces a request.
    function decide_e decide(l2_train_t train, output bit accepted);
      int unsigned        set = set_of(train.start);
      logic        [15:0] tag = tag_of(train.start);
      int                 found = -1;
      bit                 request;
      decide_e            result;

      foreach (recent_q[index]) begin
        if (recent_q[index].set == set && recent_q[index].tag == tag) begin
          found = index;
          break;
        end
      end

      if (found >= 0 && recent_q[found].marked) begin
        request = 1'b1;
        result  = DecideRecentReplaced;
        if (!train.meta.lost && train.meta.hit && train.l2_same &&
            same(train.used, train.entry, train.mask))
          forced_requests++;
      end else if (found >= 0) begin
        request = !same(recent_q[found].entry, train.entry, train.mask);
        result  = request ? DecideRecentRequest : DecideRecentSame;
      end else if (train.meta.lost) begin
        request = train.l1_found && !train.l1_holds;
        result  = !train.l1_found ? DecideLostMissed :
                  (request ? DecideLostRequest : DecideLostHeld);
      end else if (!train.meta.hit) begin
        request = 1'b1;
        result  = DecideMissRequest;
      end else begin
        request = !train.l2_same || !same(train.used, train.entry, train.mask);
        result  = request ? DecideHitRequest : DecideHitSame;
      end

      accepted = request && !read_q && !(compare_q && update_q.made);
      if (request && !accepted) dropped++;
      if (accepted && compare_q) compare_accepts++;
      if (accepted) begin
        update_q = '{
            set: set,
            tag: tag,
            entry: train.entry,
            mask: train.mask,
            made: 1'b0,
            way: 0,
            round: 1'b0,
            replace: 1'b0,
            marking: 1'b0,
            marked: 1'b0
        };
        recent_q.push_front(update_q);
        if (recent_q.size() > Recent) void'(recent_q.pop_back());
      end
      return result;
    endfunction

    // Move the updates on by one cycle
    function void step(bit accepted);
      foreach (recent_q[index]) begin
        if (recent_q[index].marking) begin
          recent_q[index].marking = 1'b0;
          if (!recent_q[index].marked) window_marks++;
          recent_q[index].marked = 1'b1;
        end
      end
      if (compare_q && update_q.made) write_update_q = update_q;
      write_q   = compare_q && update_q.made;
      compare_q = read_q;
      read_q    = accepted;
    endfunction
  endclass

endpackage
