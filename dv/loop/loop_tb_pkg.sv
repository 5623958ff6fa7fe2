// Loop predictor reference model

package loop_tb_pkg;

  localparam int Sets = 16;
  localparam int Ways = 4;
  localparam int Trackers = 4;
  localparam int CountLimit = 1023;
  localparam int ConfLimit = 3;
  localparam int AgeConfirmed = 7;
  localparam int AgeAllocated = 3;

  typedef struct {
    bit valid;
    int tag;
    bit dir;
    int trip;
    int count;
    int conf;
    int age;
  } ref_entry_t;

  typedef struct {
    bit valid;
    int key;
    bit dir;
    int count;
    bit begun;
  } ref_tracker_t;

  typedef struct {
    ref_tracker_t trk[Trackers];
    int ptr;
  } ref_trackers_t;

  typedef struct {
    bit hit;
    bit dir;
    int trip;
    bit confident;
  } ref_hit_t;

  // The key is bits 18:1 of the last parcel's address
  function automatic longint unsigned key_addr(int key);
    return longint'(key) << 1;
  endfunction

  function automatic int set_of(int key);
    longint unsigned addr = key_addr(key);
    return int'(((addr >> 1) & 15) ^ ((addr >> 5) & 15));
  endfunction

  function automatic int tag_of(int key);
    longint unsigned addr = key_addr(key);
    return int'((addr >> 5) & 'h3fff);
  endfunction

  // Key of a given set and tag
  function automatic int key_for(int set, int tag);
    int low = (set ^ tag) & 15;
    return ((tag & 'h3fff) << 4) | low;
  endfunction

  // Events that the run must reach
  class ref_events;
    int unsigned entry_allocs;
    int unsigned age_decays;
    int unsigned trip_learned;
    int unsigned conf_raised;
    int unsigned conf_full;
    int unsigned conf_dropped;
    int unsigned entry_saturated;
    int unsigned trip_forgotten;
    int unsigned tracker_allocs;
    int unsigned tracker_refused;
    int unsigned tracker_saturated;
    int unsigned tracker_begun;
    int unsigned repair_applied;
    int unsigned repair_no_tracker;
    int unsigned same_set_allocs;
    int unsigned failed_runs_aged;
    int unsigned entries_aged_out;
    int unsigned first_runs_kept;
    int unsigned multi_hit_blocks;
    int unsigned far_hits;
    int unsigned alloc_beside_hit;
    int unsigned non_branch_skips;
  endclass

  class loop_ref;
    ref_entry_t    entries  [Sets][Ways];
    ref_trackers_t trackers;
    ref_events     events;

    function new();
      events = new();
      reset();
    endfunction

    function void reset();
      ref_entry_t   empty_entry;
      ref_tracker_t empty_tracker;
      empty_entry   = '{valid: 0, tag: 0, dir: 0, trip: 0, count: 0, conf: 0, age: 0};
      empty_tracker = '{valid: 0, key: 0, dir: 0, count: 0, begun: 0};
      foreach (entries[set, way]) entries[set][way] = empty_entry;
      foreach (trackers.trk[index]) trackers.trk[index] = empty_tracker;
      trackers.ptr = 0;
    endfunction

    // Lowest way holding the key, or -1
    function int find(int key);
      int set = set_of(key);
      for (int way = 0; way < Ways; way++) begin
        if (entries[set][way].valid && entries[set][way].tag == tag_of(key)) return way;
      end
      return -1;
    endfunction

    function ref_hit_t lookup(int key);
      ref_hit_t   result;
      ref_entry_t entry;
      int         way = find(key);
      result = '{hit: 0, dir: 0, trip: 0, confident: 0};
      if (way < 0) return result;
      entry            = entries[set_of(key)][way];
      result.hit       = 1;
      result.dir       = entry.dir;
      result.trip      = entry.trip;
      result.confident = entry.conf == ConfLimit;
      return result;
    endfunction

    function int tracker_of(ref_trackers_t state, int key);
      for (int index = 0; index < Trackers; index++) begin
        if (state.trk[index].valid && state.trk[index].key == key) return index;
      end
      return -1;
    endfunction

    // P3 decision from the trackers before this cycle's update
    function void decide(int key, ref_hit_t hit, output bit valid, output bit dir);
      int index = tracker_of(trackers, key);
      valid = 0;
      dir   = hit.dir;
      if (index < 0) return;
      valid = hit.hit && hit.confident && trackers.trk[index].begun;
      if (trackers.trk[index].count == hit.trip) dir = !hit.dir;
    endfunction

    // Count an outcome against the tracker's own direction
    function void count_outcome(int index, bit taken);
      if (taken == trackers.trk[index].dir) begin
        if (trackers.trk[index].count < CountLimit) trackers.trk[index].count++;
        else events.tracker_saturated++;
      end else begin
        trackers.trk[index].count = 0;
        trackers.trk[index].begun = 1;
        events.tracker_begun++;
      end
    endfunction

    // A slot without a tracker takes one only for a confident entry
    function void p3_update(int key, bit taken, ref_hit_t hit);
      int index = tracker_of(trackers, key);
      if (index < 0) begin
        if (!(hit.hit && hit.confident)) begin
          events.tracker_refused++;
          return;
        end
        index = trackers.ptr;
        trackers.trk[index] = '{valid: 1, key: key, dir: hit.dir, count: 0, begun: 0};
        trackers.ptr = (trackers.ptr + 1) % Trackers;
        events.tracker_allocs++;
      end
      count_outcome(index, taken);
    endfunction

    // Restore, then count each outcome that has a tracker
    function void repair(ref_trackers_t saved, bit valid[2], int key[2], bit taken[2]);
      trackers = saved;
      for (int slot = 0; slot < 2; slot++) begin
        int index;
        if (!valid[slot]) continue;
        index = tracker_of(trackers, key[slot]);
        if (index < 0) begin
          events.repair_no_tracker++;
          continue;
        end
        count_outcome(index, taken[slot]);
        events.repair_applied++;
      end
    endfunction

    // Count one committed outcome in the entry that holds its key
    function void train_hit(int set, int way, bit taken);
      ref_entry_t entry = entries[set][way];
      if (taken == entry.dir) begin
        if (entry.count < CountLimit) entry.count++;
        else events.entry_saturated++;
        if (entry.trip != 0 && entry.count > entry.trip) begin
          if (entry.conf != 0) events.conf_dropped++;
          entry.conf = 0;
        end
        if (entry.count == CountLimit) begin
          if (entry.trip != 0 || entry.conf != 0) events.trip_forgotten++;
          entry.trip = 0;
          entry.conf = 0;
        end
      end else if (entry.trip != 0 && entry.count == entry.trip) begin
        if (entry.conf < ConfLimit) entry.conf++;
        entry.age   = AgeConfirmed;
        entry.count = 0;
        events.conf_raised++;
        if (entry.conf == ConfLimit) events.conf_full++;
      end else begin
        // A failed run ages an entry that was not confident, down to invalid,
        // except the first run that the entry learns
        if (entry.conf != ConfLimit && entry.trip == 0 && entry.count != 0) begin
          events.first_runs_kept++;
        end else if (entry.conf != ConfLimit) begin
          if (entry.age == 0) begin
            entry.valid = 0;
            events.entries_aged_out++;
          end else begin
            entry.age--;
            events.failed_runs_aged++;
          end
        end
        entry.trip  = entry.count;
        entry.conf  = 0;
        entry.count = 0;
        events.trip_learned++;
      end
      entries[set][way] = entry;
    endfunction

    // Allocate for a mispredicted slot, or age every way of its set
    function void allocate(int key, bit taken);
      int set = set_of(key);
      for (int candidate = 0; candidate < Ways; candidate++) begin
        if (!entries[set][candidate].valid || entries[set][candidate].age == 0) begin
          entries[set][candidate] = '{
              valid: 1,
              tag: tag_of(key),
              dir: !taken,
              trip: 0,
              count: 0,
              conf: 0,
              age: AgeAllocated
          };
          events.entry_allocs++;
          return;
        end
      end
      for (int candidate = 0; candidate < Ways; candidate++) begin
        if (entries[set][candidate].age > 0) entries[set][candidate].age--;
      end
      events.age_decays++;
    endfunction

    // Train every entry whose key is a committed branch end of the block, then
    // let the mispredicted slots that no entry held allocate, slot 0 first.
    // Returns the keys that hit.
    function void train_block(int start, bit committed[16], bit branch[16], bit taken[16],
                              bit wrong[2], bit outcome[2], int key[2], ref int hit_keys[$]);
      bit held     [2];
      int hit_sets [$];
      bit allocated[2];

      hit_keys.delete();
      foreach (held[slot]) held[slot] = find(key[slot]) >= 0;
      for (int offset = 0; offset < 16; offset++) begin
        int end_key;
        int way;
        if (!committed[offset]) continue;
        end_key = (start + offset) & 'h3ffff;
        way = find(end_key);
        if (way < 0) continue;
        if (!branch[offset]) begin
          events.non_branch_skips++;
          continue;
        end
        if ((start & 15) + offset >= 16) events.far_hits++;
        train_hit(set_of(end_key), way, taken[offset]);
        hit_keys.push_back(end_key);
        hit_sets.push_back(set_of(end_key));
      end
      if (hit_keys.size() > 1) events.multi_hit_blocks++;

      for (int slot = 0; slot < 2; slot++) begin
        allocated[slot] = wrong[slot] && !held[slot];
        if (!allocated[slot]) continue;
        foreach (hit_sets[index]) if (hit_sets[index] == set_of(key[slot])) events.alloc_beside_hit++;
        allocate(key[slot], outcome[slot]);
      end
      if (allocated[0] && allocated[1] && set_of(key[0]) == set_of(key[1]))
        events.same_set_allocs++;
    endfunction
  endclass

endpackage
