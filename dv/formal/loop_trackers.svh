// Loop tracker rules for the repair checks

  typedef loop_hit_t [SLOTS-1:0] loop_hits_t;
  typedef loop_outcome_t [SLOTS-1:0] loop_outcomes_t;
  typedef logic [SLOTS-1:0][LOOP_KEY_W-1:0] loop_keys_t;

  // Decision of the loop predictor for each slot of the P3 block
  typedef struct packed {
    logic [SLOTS-1:0] valid;
    logic [SLOTS-1:0] dir;
  } loop_decision_t;

  // Find the valid tracker that holds a key
  function automatic logic [LOOP_TRACKERS-1:0] tracker_match(loop_ckpt_t state,
                                                             logic [LOOP_KEY_W-1:0] key);
    logic [LOOP_TRACKERS-1:0] match;
    for (int unsigned t = 0; t < LOOP_TRACKERS; t++) begin
      match[t] = state.trk[t].valid && (state.trk[t].key == key);
    end
    return match;
  endfunction

  // Pick the lowest set bit of a match
  function automatic logic [LOOP_TRK_W-1:0] tracker_first(logic [LOOP_TRACKERS-1:0] match);
    logic [LOOP_TRK_W-1:0] first;
    first = '0;
    for (int t = LOOP_TRACKERS - 1; t >= 0; t--) begin
      if (match[t]) first = LOOP_TRK_W'(t);
    end
    return first;
  endfunction

  // Count one outcome on a tracker against its own dir
  function automatic loop_tracker_t tracker_step(loop_tracker_t tracker, logic taken);
    loop_tracker_t result;
    result = tracker;
    if (taken == tracker.dir) begin
      if (tracker.count != '1) result.count = tracker.count + LOOP_CNT_W'(1);
    end else begin
      result.count = '0;
      result.begun = 1'b1;
    end
    return result;
  endfunction

  // Apply the P3 outcomes, slot 0 first. A new key takes a tracker only for a confident entry.
  function automatic loop_ckpt_t trackers_after_p3(loop_ckpt_t state, loop_hits_t hit,
                                                   loop_outcomes_t outcome);
    loop_ckpt_t                     result;
    logic       [LOOP_TRACKERS-1:0] match;
    logic       [   LOOP_TRK_W-1:0] index;
    result = state;
    for (int unsigned s = 0; s < SLOTS; s++) begin
      if (outcome[s].valid) begin
        match = tracker_match(result, outcome[s].key);
        index = tracker_first(match);
        if ((match == '0) && hit[s].hit && hit[s].confident) begin
          index = result.ptr;
          result.trk[index].valid = 1'b1;
          result.trk[index].key = outcome[s].key;
          result.trk[index].dir = hit[s].dir;
          result.trk[index].count = '0;
          result.trk[index].begun = 1'b0;
          result.ptr = result.ptr + LOOP_TRK_W'(1);
          match[index] = 1'b1;
        end
        if (match != '0) begin
          result.trk[index] = tracker_step(result.trk[index], outcome[s].taken);
        end
      end
    end
    return result;
  endfunction

  // Restore a checkpoint and apply the corrected outcomes to matching trackers only
  function automatic loop_ckpt_t trackers_after_repair(loop_ckpt_t ckpt, loop_outcomes_t outcome);
    loop_ckpt_t                     result;
    logic       [LOOP_TRACKERS-1:0] match;
    result = ckpt;
    for (int unsigned s = 0; s < SLOTS; s++) begin
      match = tracker_match(result, outcome[s].key);
      if (outcome[s].valid && (match != '0)) begin
        result.trk[tracker_first(match)] =
            tracker_step(result.trk[tracker_first(match)], outcome[s].taken);
      end
    end
    return result;
  endfunction

  // Direction of every slot that a begun tracker and a confident entry decide
  function automatic loop_decision_t loop_decide(loop_ckpt_t state, loop_keys_t key, loop_hits_t hit);
    loop_decision_t                     result;
    logic           [LOOP_TRACKERS-1:0] match;
    loop_tracker_t                      tracker;
    result = '0;
    for (int unsigned s = 0; s < SLOTS; s++) begin
      match = tracker_match(state, key[s]);
      tracker = state.trk[tracker_first(match)];
      result.valid[s] = hit[s].hit && hit[s].confident && (match != '0) && tracker.begun;
      result.dir[s] = (tracker.count == hit[s].trip) ? !hit[s].dir : hit[s].dir;
    end
    return result;
  endfunction

  // Compare two tracker states, ignoring the fields of invalid trackers
  function automatic logic trackers_same(loop_ckpt_t left, loop_ckpt_t right);
    logic same;
    same = left.ptr == right.ptr;
    for (int unsigned t = 0; t < LOOP_TRACKERS; t++) begin
      same = same && (left.trk[t].valid == right.trk[t].valid);
      if (left.trk[t].valid) begin
        same = same && (left.trk[t].key == right.trk[t].key) &&
              (left.trk[t].dir == right.trk[t].dir) && (left.trk[t].count == right.trk[t].count) &&
              (left.trk[t].begun == right.trk[t].begun);
      end
    end
    return same;
  endfunction

  // No key is held by two valid trackers
  function automatic logic keys_distinct(loop_ckpt_t state);
    logic distinct;
    distinct = 1'b1;
    for (int unsigned t = 0; t < LOOP_TRACKERS; t++) begin
      for (int unsigned u = t + 1; u < LOOP_TRACKERS; u++) begin
        if (state.trk[t].valid && state.trk[u].valid && (state.trk[t].key == state.trk[u].key)) begin
          distinct = 1'b0;
        end
      end
    end
    return distinct;
  endfunction
