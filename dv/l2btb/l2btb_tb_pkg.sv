// L2 BTB reference model

package l2btb_tb_pkg;
  import dif_pkg::*;

  localparam int unsigned Sets = 1024;
  localparam int unsigned Ways = 8;
  localparam int unsigned Recent = 8;

  // One write of the training, with the way it went to
  typedef struct {
    int unsigned set;
    logic [15:0] tag;
    int unsigned way;
    bit          way_known;
    btb_entry_t  entry;
  } write_t;

  // Result of one lookup as the tables stood in its P1 cycle
  typedef struct {
    bit          hit;
    int unsigned way;
    btb_entry_t  entry;
  } lookup_t;

  // How a training decision came out, for the cover counts
  typedef enum int unsigned {
    DecideLost,
    DecideForwardWrite,
    DecideForwardSame,
    DecideMissWrite,
    DecideHitWrite,
    DecideHitSame,
    DecideCount
  } decide_e;

  class l2btb_ref;
    btb_entry_t         entry_q         [Sets] [Ways];
    logic        [15:0] tag_q           [Sets] [Ways];
    bit                 valid_q         [Sets] [Ways];
    int unsigned        pointer_q       [Sets];
    write_t             recent_q        [   $];
    bit                 pending;
    write_t             pending_write;

    // Counts of how writes chose their way
    int unsigned        pointer_writes;
    int unsigned        invalid_writes;
    int unsigned        known_writes;
    int unsigned        newest_forwards;

    function int unsigned set_of(logic [VADDR_W-1:0] start);
      return int'(start[10:1]);
    endfunction

    function logic [15:0] tag_of(logic [VADDR_W-1:0] start);
      return start[26:11] ^ start[42:27];
    endfunction

    // Reset clears the valid bits, pointers and recent writes but not the RAM
    function void reset();
      foreach (valid_q[set, way]) valid_q[set][way] = 1'b0;
      foreach (pointer_q[set]) pointer_q[set] = 0;
      recent_q.delete();
      pending = 1'b0;
    endfunction

    function void sweep_set(int unsigned set);
      for (int unsigned way = 0; way < Ways; way++) begin
        entry_q[set][way] = '0;
        tag_q[set][way]   = '0;
      end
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

    // Make the write decided in the cycle before, choosing its way now
    function bit make_write(output write_t made);
      write_t write;
      bit     chosen;
      if (!pending) return 1'b0;
      pending = 1'b0;
      write   = pending_write;
      if (write.way_known) begin
        known_writes++;
      end else begin
        chosen = 1'b0;
        for (int unsigned way = 0; way < Ways; way++) begin
          if (!valid_q[write.set][way]) begin
            write.way = way;
            chosen = 1'b1;
            break;
          end
        end
        if (chosen) begin
          invalid_writes++;
        end else begin
          write.way = pointer_q[write.set];
          pointer_q[write.set] = (pointer_q[write.set] + 1) % Ways;
          pointer_writes++;
        end
      end
      entry_q[write.set][write.way] = write.entry;
      tag_q[write.set][write.way]   = write.tag;
      valid_q[write.set][write.way] = 1'b1;
      recent_q.push_front(write);
      if (recent_q.size() > Recent) recent_q.pop_back();
      made = write;
      return 1'b1;
    endfunction

    // Decide the write of a committed block, to be made in the next cycle
    function decide_e decide(l2_train_t train, bit newest_made);
      int unsigned        set = set_of(train.start);
      logic        [15:0] tag = tag_of(train.start);
      int                 found = -1;
      bit                 write;
      decide_e            result;

      if (train.meta.lost) return DecideLost;

      foreach (recent_q[index]) begin
        if (recent_q[index].set == set && recent_q[index].tag == tag) begin
          found = index;
          break;
        end
      end

      pending_write = '{set: set, tag: tag, way: 0, way_known: 1'b0, entry: train.entry};
      if (found >= 0) begin
        write = recent_q[found].entry != train.entry;
        result = write ? DecideForwardWrite : DecideForwardSame;
        pending_write.way = recent_q[found].way;
        pending_write.way_known = 1'b1;
        if (found == 0 && newest_made) newest_forwards++;
      end else if (!train.meta.hit) begin
        write  = 1'b1;
        result = DecideMissWrite;
      end else begin
        write = train.used != train.entry;
        result = write ? DecideHitWrite : DecideHitSame;
        pending_write.way = int'(train.meta.way);
        pending_write.way_known = 1'b1;
      end
      pending = write;
      return result;
    endfunction
  endclass

endpackage
