// Loop predictor

`include "dif_assert.svh"

module dif_loop_pred
  import dif_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // P2 lookup
    input  logic      [SLOTS-1:0]                 p2_cond_i,
    input  logic      [SLOTS-1:0][LOOP_KEY_W-1:0] p2_key_i,
    output loop_hit_t [SLOTS-1:0]                 p2_hit_o,

    // P3 decision and tracker update
    input  logic          [SLOTS-1:0][LOOP_KEY_W-1:0] p3_key_i,
    input  loop_hit_t     [SLOTS-1:0]                 p3_hit_i,
    output logic          [SLOTS-1:0]                 p3_valid_o,
    output logic          [SLOTS-1:0]                 p3_dir_o,
    input  logic                                      p3_fire_i,
    input  loop_outcome_t [SLOTS-1:0]                 p3_outcome_i,
    output loop_ckpt_t                                ckpt_o,

    // Tracker repair
    input logic                      repair_i,
    input loop_ckpt_t                repair_ckpt_i,
    input loop_outcome_t [SLOTS-1:0] repair_outcome_i,

    // Training
    input loop_train_t train_i
);

  typedef logic [LOOP_SET_W-1:0] set_t;
  typedef logic [LOOP_WAY_W-1:0] way_t;
  typedef logic [LOOP_WAYS-1:0] ways_t;
  typedef logic [LOOP_TAG_W-1:0] tag_t;
  typedef logic [LOOP_KEY_W-1:0] key_t;
  typedef logic [LOOP_CNT_W-1:0] count_t;
  typedef logic [LOOP_CONF_W-1:0] conf_t;
  typedef logic [LOOP_AGE_W-1:0] age_t;
  typedef logic [LOOP_TRACKERS-1:0] trackers_t;
  typedef loop_entry_t [LOOP_WAYS-1:0] row_t;

  localparam count_t CountMax = '1;
  localparam conf_t ConfMax = '1;
  localparam conf_t ConfConfident = conf_t'(3);
  localparam age_t AgeConfirmed = age_t'(7);
  localparam age_t AgeAllocated = age_t'(3);

  // Ways of a row holding a tag
  function automatic ways_t tag_match(row_t row, tag_t tag);
    ways_t match;
    for (int way = 0; way < LOOP_WAYS; way++) begin
      match[way] = row[way].valid && (row[way].tag == tag);
    end
    return match;
  endfunction

  function automatic way_t lowest_way(ways_t ways);
    way_t lowest;
    lowest = '0;
    for (int way = LOOP_WAYS - 1; way >= 0; way--) begin
      if (ways[way]) begin
        lowest = way_t'(way);
      end
    end
    return lowest;
  endfunction

  // Look up a key in its row
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic loop_hit_t lookup(row_t row, key_t key);
    ways_t       match;
    loop_entry_t entry;
    loop_hit_t   hit;
    match = tag_match(row, loop_tag(key));
    entry = row[lowest_way(match)];
    hit   = '0;
    if (|match) begin
      hit.hit       = 1'b1;
      hit.dir       = entry.dir;
      hit.trip      = entry.trip;
      hit.confident = entry.conf == ConfConfident;
    end
    return hit;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Count one committed outcome in an entry that holds its key
  function automatic loop_entry_t train_hit(loop_entry_t entry, logic taken);
    logic first_run;

    if (taken == entry.dir) begin
      if (entry.count != CountMax) begin
        entry.count = entry.count + count_t'(1);
      end
      if ((entry.trip != '0) && (entry.count > entry.trip)) begin
        entry.conf = '0;
      end

      // Forget the trip of a loop that saturates the count, which could never be predicted
      if (entry.count == CountMax) begin
        entry.trip = '0;
        entry.conf = '0;
      end
    end else begin
      first_run = (entry.trip == '0) && (entry.count != '0);
      if ((entry.trip != '0) && (entry.count == entry.trip)) begin
        if (entry.conf != ConfMax) begin
          entry.conf = entry.conf + conf_t'(1);
        end
        entry.age = AgeConfirmed;
      end else begin
        // Age an entry that keeps failing, such as one allocated with the
        // wrong direction on a mispredicted iteration, until it frees its way.
        // The first run that an entry learns has nothing to fail against.
        if ((entry.conf != ConfConfident) && !first_run) begin
          if (entry.age == '0) begin
            entry.valid = 1'b0;
          end else begin
            entry.age = entry.age - age_t'(1);
          end
        end
        entry.trip = entry.count;
        entry.conf = '0;
      end
      entry.count = '0;
    end
    return entry;
  endfunction

  // Allocate for a mispredicted slot, or age the whole row when no way is free
  function automatic row_t allocate_row(row_t row, key_t key, logic taken);
    ways_t       free;
    loop_entry_t entry;

    for (int index = 0; index < LOOP_WAYS; index++) begin
      free[index] = !row[index].valid || (row[index].age == '0);
    end
    if (|free) begin
      entry.valid = 1'b1;
      entry.tag = loop_tag(key);
      entry.dir = !taken;
      entry.trip = '0;
      entry.count = '0;
      entry.conf = '0;
      entry.age = AgeAllocated;
      row[lowest_way(free)] = entry;
    end else begin
      // Age every way, none of which is at zero here
      for (int index = 0; index < LOOP_WAYS; index++) begin
        row[index].age = row[index].age - age_t'(1);
      end
    end
    return row;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic trackers_t tracker_match(loop_ckpt_t trackers, key_t key);
    trackers_t match;
    for (int index = 0; index < LOOP_TRACKERS; index++) begin
      match[index] = trackers.trk[index].valid && (trackers.trk[index].key == key);
    end
    return match;
  endfunction

  // Count one outcome in its tracker, allocating one for a confident entry when asked
  function automatic loop_ckpt_t tracker_step(loop_ckpt_t trackers, loop_outcome_t outcome,
                                              loop_hit_t hit, logic allocate);
    trackers_t match;
    logic      found;
    logic      claim;
    logic      selected;

    match = tracker_match(trackers, outcome.key);
    found = |match;
    claim = allocate && !found && hit.hit && hit.confident;

    for (int index = 0; index < LOOP_TRACKERS; index++) begin
      selected = match[index] || (claim && (trackers.ptr == LOOP_TRK_W'(index)));
      if (selected && !found) begin
        trackers.trk[index].valid = 1'b1;
        trackers.trk[index].key   = outcome.key;
        trackers.trk[index].dir   = hit.dir;
        trackers.trk[index].count = '0;
        trackers.trk[index].begun = 1'b0;
      end
      if (selected) begin
        if (outcome.taken == trackers.trk[index].dir) begin
          if (trackers.trk[index].count != CountMax) begin
            trackers.trk[index].count = trackers.trk[index].count + count_t'(1);
          end
        end else begin
          trackers.trk[index].count = '0;
          trackers.trk[index].begun = 1'b1;
        end
      end
    end

    if (claim) begin
      trackers.ptr = trackers.ptr + LOOP_TRK_W'(1);
    end
    return trackers;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Entries
  logic        [LOOP_SETS-1:0][LOOP_WAYS-1:0] valid_q;
  loop_entry_t [LOOP_SETS-1:0][LOOP_WAYS-1:0] entry_q;
  row_t        [LOOP_SETS-1:0]                rows;

  // Take the valid bits from their own reset flops
  always_comb begin
    for (int set = 0; set < LOOP_SETS; set++) begin
      for (int way = 0; way < LOOP_WAYS; way++) begin
        rows[set][way]       = entry_q[set][way];
        rows[set][way].valid = valid_q[set][way];
      end
    end
  end

  // P2 lookup
  for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_p2
    assign p2_hit_o[slot] = p2_cond_i[slot] ? lookup(
        rows[loop_set(p2_key_i[slot])], p2_key_i[slot]
    ) : '0;
  end

  // P3 decision
  loop_ckpt_t trackers_q;
  loop_ckpt_t trackers_d;

  assign ckpt_o = trackers_q;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_p3
    trackers_t match;
    logic      begun;
    count_t    count;

    assign match = tracker_match(trackers_q, p3_key_i[slot]);

    always_comb begin
      begun = 1'b0;
      count = '0;
      for (int index = 0; index < LOOP_TRACKERS; index++) begin
        begun |= match[index] && trackers_q.trk[index].begun;
        count |= {LOOP_CNT_W{match[index]}} & trackers_q.trk[index].count;
      end
    end

    assign p3_valid_o[slot] = p3_hit_i[slot].hit && p3_hit_i[slot].confident && begun;
    assign p3_dir_o[slot] = (count == p3_hit_i[slot].trip) ?
        !p3_hit_i[slot].dir : p3_hit_i[slot].dir;
  end

  // Tracker update
  always_comb begin
    trackers_d = trackers_q;
    if (repair_i) begin
      trackers_d = repair_ckpt_i;
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (repair_outcome_i[slot].valid) begin
          trackers_d = tracker_step(trackers_d, repair_outcome_i[slot], '0, 1'b0);
        end
      end
    end else if (p3_fire_i) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (p3_outcome_i[slot].valid) begin
          trackers_d = tracker_step(trackers_d, p3_outcome_i[slot], p3_hit_i[slot], 1'b1);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trackers_q <= '0;
    end else begin
      trackers_q <= trackers_d;
    end
  end

  // Training
  tag_t near_tag;
  tag_t far_tag;
  logic [LOOP_SET_W-1:0] start_low;

  // Split the block's keys at the 32-byte boundary. Keys past it carry into
  // the tag, and in either half each set holds at most one key.
  assign near_tag  = loop_tag(train_i.start);
  assign far_tag   = near_tag + tag_t'(1);
  assign start_low = train_i.start[LOOP_SET_W-1:0];

  // Update every entry whose key is a committed branch end of the block
  logic  [  PARCELS-1:0] train_end;
  row_t  [LOOP_SETS-1:0] hit_rows;
  ways_t [LOOP_SETS-1:0] hit_ways;

  assign train_end = train_i.committed & train_i.branch_end;

  for (genvar set = 0; set < LOOP_SETS; set++) begin : gen_hits
    logic [LOOP_SET_W-1:0] near_low;
    logic [LOOP_SET_W-1:0] far_low;
    logic [LOOP_SET_W-1:0] near_offset;
    logic [LOOP_SET_W-1:0] far_offset;
    logic near_end;
    logic far_end;

    assign near_low    = LOOP_SET_W'(set) ^ near_tag[LOOP_SET_W-1:0];
    assign far_low     = LOOP_SET_W'(set) ^ far_tag[LOOP_SET_W-1:0];
    assign near_offset = near_low - start_low;
    assign far_offset  = far_low - start_low;
    assign near_end    = (near_low >= start_low) && train_end[near_offset];
    assign far_end     = (far_low < start_low) && train_end[far_offset];

    for (genvar way = 0; way < LOOP_WAYS; way++) begin : gen_ways
      logic near_hit;
      logic far_hit;

      assign near_hit = rows[set][way].valid && (rows[set][way].tag == near_tag) && near_end;
      assign far_hit  = rows[set][way].valid && (rows[set][way].tag == far_tag) && far_end;
      assign hit_ways[set][way] = train_i.valid && (near_hit || far_hit);
      assign hit_rows[set][way] = hit_ways[set][way] ? train_hit(
          rows[set][way], near_hit ? train_i.taken[near_offset] : train_i.taken[far_offset]
      ) : rows[set][way];
    end
  end

  // Allocate for mispredicted slots that no entry held, slot 0 first
  set_t [SLOTS-1:0] alloc_set;
  logic [SLOTS-1:0] alloc;
  row_t [SLOTS-1:0] alloc_rows;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_alloc
    row_t base;
    row_t after;

    assign alloc_set[slot] = loop_set(train_i.key[slot]);
    assign alloc[slot] = train_i.valid && train_i.wrong[slot] &&
        !(|tag_match(rows[alloc_set[slot]], loop_tag(train_i.key[slot])));

    if (slot == 0) begin : gen_first
      assign base = hit_rows[alloc_set[slot]];
    end else begin : gen_later
      assign base = (alloc[slot-1] && (alloc_set[slot-1] == alloc_set[slot])) ?
          gen_alloc[slot-1].after : hit_rows[alloc_set[slot]];
    end

    assign after = allocate_row(base, train_i.key[slot], train_i.outcome[slot]);
    assign alloc_rows[slot] = after;
  end

  // Merge the trained rows, the later slot last
  row_t [LOOP_SETS-1:0] train_rows;
  logic [LOOP_SETS-1:0] train_write;

  always_comb begin
    for (int set = 0; set < LOOP_SETS; set++) begin
      train_rows[set]  = hit_rows[set];
      train_write[set] = |hit_ways[set];
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (alloc[slot] && (alloc_set[slot] == set_t'(set))) begin
          train_rows[set]  = alloc_rows[slot];
          train_write[set] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      for (int set = 0; set < LOOP_SETS; set++) begin
        if (train_write[set]) begin
          for (int way = 0; way < LOOP_WAYS; way++) begin
            valid_q[set][way] <= train_rows[set][way].valid;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int set = 0; set < LOOP_SETS; set++) begin
      if (train_write[set]) begin
        entry_q[set] <= train_rows[set];
      end
    end
  end

  // Checks
`ifndef SYNTHESIS
  // Slot 1 reads only slot 0's row, which covers every pair of two slots
  `DIF_ASSERT_INIT(TwoSlots_A, SLOTS == 2)

  // Offset arithmetic runs on the low key bits that pick the set
  `DIF_ASSERT_INIT(BlockSpansSets_A, PARCELS == LOOP_SETS)

  logic tracker_key_twice;
  logic row_tag_twice;

  always_comb begin
    tracker_key_twice = 1'b0;
    for (int first = 0; first < LOOP_TRACKERS; first++) begin
      for (int second = first + 1; second < LOOP_TRACKERS; second++) begin
        tracker_key_twice |= trackers_q.trk[first].valid && trackers_q.trk[second].valid &&
            (trackers_q.trk[first].key == trackers_q.trk[second].key);
      end
    end
  end

  always_comb begin
    row_tag_twice = 1'b0;
    for (int set = 0; set < LOOP_SETS; set++) begin
      for (int first = 0; first < LOOP_WAYS; first++) begin
        for (int second = first + 1; second < LOOP_WAYS; second++) begin
          row_tag_twice |= rows[set][first].valid && rows[set][second].valid &&
              (rows[set][first].tag == rows[set][second].tag);
        end
      end
    end
  end

  `DIF_ASSERT_NEVER(RepairWithFire_A, repair_i && p3_fire_i, clk_i, rst_ni)
  `DIF_ASSERT_NEVER(TrackerKeyTwice_A, tracker_key_twice, clk_i, rst_ni)
  `DIF_ASSERT_NEVER(RowTagTwice_A, row_tag_twice, clk_i, rst_ni)
  `DIF_ASSERT_KNOWN(CkptKnown_A, ckpt_o, clk_i, rst_ni)

  for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_checks
    `DIF_ASSERT(OutcomeHit_A, p3_fire_i && p3_outcome_i[slot].valid |-> p3_hit_i[slot].hit, clk_i,
                rst_ni)
    `DIF_COVER(ExitPredicted_C, p3_valid_o[slot] && (p3_dir_o[slot] != p3_hit_i[slot].dir), clk_i,
               rst_ni)
    `DIF_COVER(RepairApplied_C, repair_i && repair_outcome_i[slot].valid && |tracker_match(
               repair_ckpt_i, repair_outcome_i[slot].key), clk_i, rst_ni)
  end

  localparam int unsigned HitCountW = $clog2(LOOP_ENTRIES + 1);

  logic [HitCountW-1:0] hit_count;

  always_comb begin
    hit_count = '0;
    for (int set = 0; set < LOOP_SETS; set++) begin
      for (int way = 0; way < LOOP_WAYS; way++) begin
        hit_count += HitCountW'(hit_ways[set][way]);
      end
    end
  end

  // A set holds at most one key of each half of the block
  for (genvar set = 0; set < LOOP_SETS; set++) begin : gen_set_checks
    `DIF_ASSERT(TrainTwoPerSet_A, $countones(hit_ways[set]) <= 2, clk_i, rst_ni)
  end

  // A mispredicted slot lies at a committed branch end, so an entry holding its key is trained
  for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_slot_checks
    ways_t held;

    assign held = tag_match(rows[alloc_set[slot]], loop_tag(train_i.key[slot]));

    `DIF_ASSERT(TrainSlotHits_A, train_i.valid && train_i.wrong[slot] && (held != '0)
                |-> ((hit_ways[alloc_set[slot]] & held) == held), clk_i, rst_ni)
  end

  `DIF_ASSERT(TrainEmptyNoHit_A, train_i.valid && (train_end == '0) |-> (hit_count == '0), clk_i,
              rst_ni)
  `DIF_COVER(TrainSameSet_C, &alloc && (alloc_set[0] == alloc_set[SLOTS-1]), clk_i, rst_ni)
  `DIF_COVER(TrainManyHits_C, hit_count > 2, clk_i, rst_ni)
  `DIF_COVER(TrainAllocBesideHit_C, alloc[0] && (|hit_ways[alloc_set[0]]), clk_i, rst_ni)
`endif

endmodule
