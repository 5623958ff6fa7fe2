// Cover-point monitor

class dif_cover;

  localparam int LINE_W = PADDR_W - 6;
  localparam int IDS = 1 << AXI_ID_W;
  localparam int PAGE_KEY_W = VPN_W + 2;

  // Cycles after a demand miss in which its own burst must appear, and the longest wait
  // while the AR channel is busy
  localparam int OWN_BURST_CYCLES = 3;
  localparam int OWN_BURST_LIMIT = 64;

  // Demand miss waiting to learn whether it sends a burst of its own
  typedef struct {
    longint unsigned cycle;
    bit              placed;
    bit              flushed;
    longint unsigned serial;
  } miss_t;

  virtual dif_ifu_if vif;

  // Predictor model, for the P2 prediction of a block that a winner flushes
  dif_pred_model pred;

  // Micro-op cache monitor, which places each lookup on its block
  dif_uop_cache_monitor uc;

  // FTQ contents as the trace shows them
  bit                 held_any;
  bit [FTQ_IDX_W-1:0] youngest;
  bit [VADDR_W-1:0]   block_start[FTQ_ENTRIES];
  bit                 start_known[FTQ_ENTRIES];
  block_pred_t        final_pred[FTQ_ENTRIES];
  bit                 final_known[FTQ_ENTRIES];
  bit                 delivered[FTQ_ENTRIES];
  bit [LINE_W-1:0]    block_line[FTQ_ENTRIES][2];
  bit                 line_known[FTQ_ENTRIES][2];

  // Predecode redirects waiting for the corrected block on the bus
  bit                 pd_pending[FTQ_ENTRIES];
  bit                 pd_branch_at_old_end[FTQ_ENTRIES];

  // Open bursts by AXI ID
  bit                 burst_open[IDS];
  bit [LINE_W-1:0]    burst_line[IDS];
  bit                 burst_data[IDS];
  longint unsigned    burst_serial[IDS];
  longint unsigned    next_serial;
  miss_t              misses[$];
  bit                 merged_burst[longint unsigned];

  // Translations seen on the TLB port, keyed by level and page number at that level
  bit [PPN_W-1:0]     page_map[bit [PAGE_KEY_W-1:0]];
  bit                 tlb_open;
  bit [VPN_W-1:0]     tlb_vpn;

  // Stalled group in a cycle that a redirect was accepted
  bit                   withdraw_check;
  logic [BUS_SLOTS-1:0] stalled_valid;
  uop_t [BUS_SLOTS-1:0] stalled_uops;

  bit was_in_reset;
  bit verbose;

  // Points and their details
  bit              cause_offset_seen[8][PARCELS];
  longint unsigned redirect_commit_same;
  longint unsigned winner_count[8];
  longint unsigned competing_cycles;
  longint unsigned ftq_65_held;
  longint unsigned ftq_65_ready_low;
  longint unsigned predecode_redirects;
  longint unsigned predecode_missed_jump;
  longint unsigned predecode_no_branch;
  longint unsigned predecode_wrong_target;
  longint unsigned predecode_other;
  longint unsigned predecode_unresolved;
  longint unsigned l0_taken_hit;
  longint unsigned p2_override;
  longint unsigned carried;
  longint unsigned carry_in_block;
  longint unsigned carry_in_line;
  longint unsigned carry_in_page;
  longint unsigned merged_misses;
  longint unsigned unplaced_misses;
  longint unsigned flushed_misses;
  longint unsigned duplicate_bursts;
  longint unsigned axi_error_first;
  longint unsigned axi_error_second;
  longint unsigned fence_i_open_fill;
  longint unsigned fence_i_open_with_data;
  bit              sfence_form_seen[4];
  longint unsigned sfence_tlb_in_flight;
  bit              exception_cause_seen[32];
  longint unsigned exception_uops;
  longint unsigned second_page_tval;
  longint unsigned bus_withdrawn;
  longint unsigned resets_with_blocks;
  longint unsigned reset_in_traffic;
  longint unsigned reset_on_cached_bus;
  bit              cached_on_bus;
  longint unsigned redirect_last_parcel;
  int              last_parcel_bubble_min;
  int              last_parcel_bubble_max;

  // Redirects accepted in the predictor sweep and in the cycle after it, by cycle after the
  // release of rst_ni
  int              cycles_out;
  int              sweep_accepts;
  int              sweep_accept_cycle;
  bit              reset_after_traffic;
  longint unsigned sweep_no_redirect;
  longint unsigned sweep_redirect_first;
  longint unsigned sweep_redirect_middle;
  longint unsigned sweep_redirect_twice;
  longint unsigned sweep_redirect_last;
  longint unsigned sweep_redirect_after;

  // History repairs
  longint unsigned repaired_cause[8];
  longint unsigned repaired_predecode;
  longint unsigned repaired_p2;
  longint unsigned repair_back_to_back;
  longint unsigned winner_in_repair_cycle;
  longint unsigned sources_meet;
  bit              repair_known;
  longint unsigned last_repair_cycle;
  bit [GHIST_PTR_W-1:0] checkpoint_head[FTQ_ENTRIES];
  bit                   repair_waiting;
  bit [FTQ_IDX_W-1:0]   repair_idx;
  longint unsigned      repair_bits[4];

  // P2 request of the block allocated in the last cycle or the one before
  bit                 last_alloc_valid;
  bit [FTQ_IDX_W-1:0] last_alloc_idx;
  block_pred_t        last_alloc_pred;
  bit                 p2_due_next;

  // Useful-counter resets and the blocks that live across one
  longint unsigned alloc_cycle[FTQ_ENTRIES];
  bit              u_reset_seen;
  longint unsigned last_u_reset_cycle;
  longint unsigned alloc_on_u_reset;
  longint unsigned u_reset_in_flight;
  longint unsigned train_due[$];
  longint unsigned train_alloc_cycle[$];
  longint unsigned table_allocations[16];
  longint unsigned tage_decays;

  // P3 overrides: the P2 target of each block, and the block whose override is due
  bit [VADDR_W-1:0]   p2_target[FTQ_ENTRIES];
  longint unsigned    p2_win_cycle[FTQ_ENTRIES];
  bit                 p2_won[FTQ_ENTRIES];
  bit                 p3_due;
  bit [FTQ_IDX_W-1:0] p3_due_idx;
  longint unsigned    p3_override;
  longint unsigned    p3_after_p2;
  longint unsigned    p3_lost;

  // Return stack and ITTAGE
  longint unsigned ras_full_wait;
  longint unsigned ras_pop_empty;
  longint unsigned ras_l0_return;
  longint unsigned ras_commit_push;
  longint unsigned ras_commit_pop;
  longint unsigned it_provider[8];
  longint unsigned it_allocations;

  // Region table as the committed ITTAGE targets fill it, with the commit cycle of each write
  typedef struct {
    longint unsigned     cycle;
    bit [VADDR_W-1:0]    target;
    bit                  stale;
  } region_train_t;
  region_train_t       region_trains[$];
  bit                  region_valid[REGIONS];
  bit [REGION_W-1:0]   region_high[REGIONS];
  longint unsigned     region_write_cycle[REGIONS];
  bit                  region_old_valid[REGIONS];
  bit [REGION_W-1:0]   region_old_high[REGIONS];
  longint unsigned     region_older_entries;
  int                  region_pointer;
  bit                  regions_seen[bit [REGION_W-1:0]];
  longint unsigned     region_writes;
  longint unsigned     fresh_distance[5];

  // Repairs of a block with a stack operation, by back-end cause (0 to 5), predecode (6), P2 (7)
  // and P3 (8). The repair applies an operation when the successor's checkpoint differs from the
  // named block's, and drops one when it differs from that of the block that followed the named
  // one before the winner.
  ras_ckpt_t          alloc_ras_of[FTQ_ENTRIES];
  longint unsigned    alloc_serial[FTQ_ENTRIES];
  longint unsigned    serial_count;
  bit                 stack_repair_pending;
  int                 stack_repair_kind;
  bit [FTQ_IDX_W-1:0] stack_repair_idx;
  ras_ckpt_t          stack_repair_old;
  bit                 stack_repair_old_valid;
  ras_ckpt_t          stack_repair_named;
  longint unsigned    stack_repairs[9];

  // Back-end redirect waiting for its first micro-op
  bit                 first_uop_pending;
  bit [VADDR_W-1:0]   first_uop_target;
  longint unsigned    first_uop_accept_cycle;

  // P4 overrides, the corrector, the loop predictor and the L2 BTB
  int                 errors;
  bit                 p3_won[FTQ_ENTRIES];
  bit                 p4_due;
  bit [FTQ_IDX_W-1:0] p4_due_idx;
  longint unsigned    p4_override;
  longint unsigned    p4_after_override;
  longint unsigned    p4_stale_after_override;
  longint unsigned    fault_branch_seen;
  longint unsigned    fault_branch_withdrawn;
  longint unsigned    l2_fault_branch_seen;
  longint unsigned    l2_fault_branch_withdrawn;
  longint unsigned    fault_branch_short;
  longint unsigned    p4_lost;
  longint unsigned    p4_meets;
  longint unsigned    p4_due_count;
  longint unsigned    p4_meets_kind[4];
  bit                 p2_due_now;
  bit                 p3_due_next;
  bit                 p3_due_now;
  longint unsigned    p3_due_count;
  bit                 last_winner;
  redirect_src_e      last_winner_src;
  bit [FTQ_IDX_W-1:0] last_winner_idx;
  longint unsigned    sc_override;
  longint unsigned    loop_override;
  longint unsigned    l2_final;
  longint unsigned    l2_read_lost;
  longint unsigned    sc_theta_up;
  longint unsigned    sc_theta_down;
  bit                 theta_known;
  bit [SC_THETA_W-1:0] last_theta;
  bit                 l2_starts[bit [VADDR_W-1:0]];
  bit                 first_due;
  bit [VADDR_W-1:0]   first_target;
  bit                 first_block[FTQ_ENTRIES];
  longint unsigned    first_after_backend_l2;
  loop_ckpt_t         last_final_loop;
  bit                 loop_known;
  longint unsigned    loop_repairs[10];

  function new(virtual dif_ifu_if vif);
    this.vif = vif;
    verbose = $test$plusargs("COVER_TRACE");
    last_parcel_bubble_min = 1 << 30;
    clear_state();
  endfunction

  function void clear_state();
    held_any = 1'b0;
    youngest = '0;
    foreach (start_known[i]) begin
      start_known[i] = 1'b0;
      final_known[i] = 1'b0;
      delivered[i] = 1'b0;
      line_known[i][0] = 1'b0;
      line_known[i][1] = 1'b0;
      pd_pending[i] = 1'b0;
    end
    foreach (burst_open[i]) burst_open[i] = 1'b0;
    misses.delete();
    page_map.delete();
    tlb_open = 1'b0;
    withdraw_check = 1'b0;
    first_uop_pending = 1'b0;
    repair_known = 1'b0;
    repair_waiting = 1'b0;
    last_alloc_valid = 1'b0;
    p2_due_next = 1'b0;
    u_reset_seen = 1'b0;
    p3_due = 1'b0;
    stack_repair_pending = 1'b0;
    foreach (alloc_serial[i]) alloc_serial[i] = 0;
    foreach (p2_won[i]) p2_won[i] = 1'b0;
    foreach (p3_won[i]) p3_won[i] = 1'b0;
    foreach (first_block[i]) first_block[i] = 1'b0;
    p4_due = 1'b0;
    p2_due_now = 1'b0;
    p3_due_next = 1'b0;
    last_winner = 1'b0;
    theta_known = 1'b0;
    first_due = 1'b0;
    loop_known = 1'b0;
    train_due.delete();
    train_alloc_cycle.delete();
    region_trains.delete();
    foreach (region_valid[i]) region_valid[i] = 1'b0;
    foreach (region_old_valid[i]) region_old_valid[i] = 1'b0;
    region_pointer = 0;
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      sample();
    end
  endtask

  function void sample();
    trace_t tr;

    // Count a reset that lands on blocks in flight and open bursts
    if (!vif.rst_n) begin
      if (!was_in_reset && cached_on_bus) reset_on_cached_bus++;
      cached_on_bus = 1'b0;
      if (!was_in_reset) reset_after_traffic = held_any;
      cycles_out = 0;
      sweep_accepts = 0;
      if (!was_in_reset && held_any) begin
        resets_with_blocks++;
        foreach (burst_open[i])
          if (burst_open[i]) begin
            reset_in_traffic++;
            break;
          end
      end
      was_in_reset = 1'b1;
      clear_state();
      return;
    end
    was_in_reset = 1'b0;
    tr = vif.trace;
    cached_on_bus = (vif.uop_valid & tr.bus_cached) != '0;

    if (verbose) print_cycle(tr);
    watch_sweep();
    watch_bus();
    watch_redirect_port();
    watch_memory();
    watch_tlb();
    watch_repairs(tr);
    watch_useful_reset(tr);
    watch_later_predictors(tr);
    watch_p4(tr);
    watch_regions(tr);
    watch_trace(tr);
  endfunction

  // Classify each sweep by the redirects accepted in it, in the cycle after it ends
  function void watch_sweep();
    bit accepted;
    if (cycles_out <= SWEEP_CYCLES + 1) cycles_out++;
    if (cycles_out > SWEEP_CYCLES + 1) return;
    accepted = vif.redirect_valid && vif.redirect_ready;
    if (cycles_out <= SWEEP_CYCLES) begin
      if (accepted) begin
        sweep_accepts++;
        sweep_accept_cycle = cycles_out;
      end
      return;
    end
    if (sweep_accepts > 1) sweep_redirect_twice++;
    if (sweep_accepts == 1 && sweep_accept_cycle == 1) sweep_redirect_first++;
    if (sweep_accepts == 1 && sweep_accept_cycle > 1 && sweep_accept_cycle < SWEEP_CYCLES)
      sweep_redirect_middle++;
    if (sweep_accepts == 1 && sweep_accept_cycle == SWEEP_CYCLES) sweep_redirect_last++;
    if (sweep_accepts == 0 && accepted) sweep_redirect_after++;
    if (sweep_accepts == 0 && !accepted && reset_after_traffic) sweep_no_redirect++;
  endfunction

  // ITTAGE region table. A commit in cycle c reports its ITTAGE training in c + 2, and the
  // region that it writes is seen by blocks whose P1 is in c + 3 or later.
  function void watch_regions(trace_t tr);
    // Settle the commit of two cycles ago
    while (region_trains.size() > 0 && region_trains[0].cycle + 2 <= vif.cycle) begin
      region_train_t train;
      bit [REGION_W-1:0] high;
      bit found;
      train = region_trains.pop_front();
      if (train.cycle + 2 != vif.cycle || !tr.train_it_valid) continue;
      high = train.target[VADDR_W-1:REGION_LOW];
      regions_seen[high] = 1'b1;
      if (train.stale) itt_stale_regions++;
      found = 1'b0;
      foreach (region_valid[i]) if (region_valid[i] && region_high[i] == high) found = 1'b1;
      if (!found) begin
        region_old_valid[region_pointer] = region_valid[region_pointer];
        region_old_high[region_pointer] = region_high[region_pointer];
        region_valid[region_pointer] = 1'b1;
        region_high[region_pointer] = high;
        region_write_cycle[region_pointer] = train.cycle;
        region_pointer = (region_pointer + 1) % REGIONS;
        region_writes++;
      end
    end
    itt_regions_trained = regions_seen.num();

    // Record a commit, and whether ITTAGE sent it to the right offset in another region
    if (tr.train_valid && vif.commit_valid && vif.commit.ftq_idx == tr.train_idx) begin
      region_train_t train;
      block_pred_t prediction;
      train.cycle = vif.cycle;
      train.target = vif.commit.target;
      train.stale = 1'b0;
      prediction = final_pred[tr.train_idx];
      if (final_known[tr.train_idx] && prediction.taken && prediction.tgt_src == TGT_ITTAGE &&
          vif.commit.taken[prediction.end_offset])
        train.stale = prediction.target[REGION_LOW-1:1] == train.target[REGION_LOW-1:1] &&
                      prediction.target[VADDR_W-1:REGION_LOW] != train.target[VADDR_W-1:REGION_LOW];
      region_trains.push_back(train);
    end

    // Count an ITTAGE target in a region written shortly before the block's P1
    if (tr.final_valid && tr.final_pred.taken && tr.final_pred.tgt_src == TGT_ITTAGE)
      foreach (region_valid[i])
        if (region_valid[i] && region_high[i] == tr.final_pred.target[VADDR_W-1:REGION_LOW] &&
            alloc_cycle[tr.final_idx] >= region_write_cycle[i] &&
            alloc_cycle[tr.final_idx] <= region_write_cycle[i] + 4) begin
          fresh_distance[alloc_cycle[tr.final_idx] - region_write_cycle[i]]++;
          if (alloc_cycle[tr.final_idx] >= region_write_cycle[i] + 3) itt_fresh_regions++;
          else if (region_visible(tr.final_pred.target[VADDR_W-1:REGION_LOW],
                                  alloc_cycle[tr.final_idx])) region_older_entries++;
          else itt_early_regions++;
        end
  endfunction

  // Find a region in the table as a block with its P1 in the given cycle sees it. An entry is
  // written at most once in 3 cycles, so its content before the last write is enough. A region
  // written again after another entry lost it is still seen there by the blocks in between.
  function bit region_visible(bit [REGION_W-1:0] high, longint unsigned p1_cycle);
    foreach (region_valid[i]) begin
      if (region_write_cycle[i] + 3 <= p1_cycle) begin
        if (region_valid[i] && region_high[i] == high) return 1'b1;
      end else if (region_old_valid[i] && region_old_high[i] == high) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // History and path bits that a prediction adds, as P2 compares them
  static function bit adds_other_history(block_pred_t first, block_pred_t second);
    return hist_update_of(first) != hist_update_of(second);
  endfunction

  // Repairs by source and cause, winners right behind a repair, and winners that meet a
  // P2 request in their cycle
  function void watch_repairs(trace_t tr);
    bit p2_due;
    bit was_held;

    p2_due = p2_due_next;
    p2_due_now = p2_due;
    p2_due_next = 1'b0;
    if (last_alloc_valid && !tr.redirect_valid && pred != null &&
        pred.blocks[last_alloc_idx].valid &&
        pred.blocks[last_alloc_idx].start == last_alloc_pred.start) begin
      block_pred_t p2;
      p2 = pred.blocks[last_alloc_idx].p2;
      p2_due_next = p2.end_offset != last_alloc_pred.end_offset ||
                    p2.taken != last_alloc_pred.taken || p2.target != last_alloc_pred.target ||
                    adds_other_history(p2, last_alloc_pred);
    end
    last_alloc_valid = tr.alloc_valid;
    last_alloc_idx = tr.alloc_idx;
    last_alloc_pred = tr.alloc_pred;

    // Bits that the repaired block added, from the checkpoint of the block after it
    if (repair_waiting && vif.cycle == last_repair_cycle) count_repair_bits(tr);
    repair_waiting = 1'b0;
    if (tr.alloc_valid) checkpoint_head[tr.alloc_idx] = tr.alloc_hist.head;

    if (!tr.redirect_valid || tr.redirect_src == RSRC_RESET) return;
    if (p2_due && tr.redirect_src inside {RSRC_BACKEND, RSRC_PREDECODE}) sources_meet++;
    if (tr.redirect_src != RSRC_BACKEND && vif.redirect_valid && !vif.redirect_ready)
      sources_meet++;
    if (repair_known && vif.cycle == last_repair_cycle + 1) repair_back_to_back++;
    if (repair_known && vif.cycle == last_repair_cycle) winner_in_repair_cycle++;

    // A back-end win into an empty queue or during the sweep leaves the history alone
    was_held = held_any;
    if (tr.sweep_busy || (tr.redirect_src == RSRC_BACKEND && !was_held)) return;
    case (tr.redirect_src)
      RSRC_BACKEND: repaired_cause[vif.redirect.cause]++;
      RSRC_PREDECODE: repaired_predecode++;
      default: repaired_p2++;
    endcase
    last_repair_cycle = tr.redirect_src == RSRC_P2 ? vif.cycle : vif.cycle + 1;
    repair_known = 1'b1;
    repair_idx = tr.redirect_idx;
    repair_waiting = 1'b1;
    if (tr.redirect_src == RSRC_P2) begin
      count_repair_bits(tr);
      repair_waiting = 1'b0;
    end
  endfunction

  function void count_repair_bits(trace_t tr);
    bit [GHIST_PTR_W-1:0] added;
    if (!tr.alloc_valid) return;
    added = tr.alloc_hist.head - checkpoint_head[repair_idx];
    repair_bits[added > 3 ? 3 : added]++;
  endfunction

  // Allocations in the reset cycle, and blocks predicted before a reset that train after it
  function void watch_useful_reset(trace_t tr);
    if (tr.alloc_valid) alloc_cycle[tr.alloc_idx] = vif.cycle;
    if (tr.train_tage_valid)
      for (int s = 0; s < SLOTS; s++) begin
        table_allocations[tr.train_alloc[s]]++;
        if (tr.train_decay[s]) tage_decays++;
      end
    if (tr.u_reset && (tr.train_alloc[0] != 0 || tr.train_alloc[1] != 0)) alloc_on_u_reset++;

    // Training of a commit in cycle c is reported in c + 2
    while (train_due.size() > 0 && train_due[0] <= vif.cycle) begin
      longint unsigned due;
      longint unsigned predicted;
      due = train_due.pop_front();
      predicted = train_alloc_cycle.pop_front();
      if (due == vif.cycle && tr.train_tage_valid && u_reset_seen &&
          predicted <= last_u_reset_cycle && last_u_reset_cycle < vif.cycle)
        u_reset_in_flight++;
    end
    if (tr.train_valid) begin
      train_due.push_back(vif.cycle + 2);
      train_alloc_cycle.push_back(alloc_cycle[tr.train_idx]);
    end
    if (tr.u_reset) begin
      u_reset_seen = 1'b1;
      last_u_reset_cycle = vif.cycle;
    end
  endfunction

  // Position, depth or next sequence number differ
  static function bit ras_state_differs(ras_ckpt_t first, ras_ckpt_t second);
    return first.pos != second.pos || first.depth != second.depth || first.nseq != second.nseq;
  endfunction

  // Slot that ends a taken prediction
  static function br_kind_e taken_kind(block_pred_t prediction);
    for (int i = 0; i < SLOTS; i++)
      if (prediction.slots[i].valid && prediction.slots[i].taken &&
          prediction.slots[i].offset == prediction.end_offset)
        return prediction.slots[i].kind;
    return BR_NONE;
  endfunction

  // P3 overrides, return stack operations and ITTAGE providers. A P3 override is due in the
  // cycle after a final prediction whose target differs from the P2 target of its block, which
  // is the P1 target unless a P2 override replaced it.
  function void watch_later_predictors(trace_t tr);
    bit p3_was_due;
    bit [FTQ_IDX_W-1:0] due_idx;

    // Settle the override due in this cycle
    p3_was_due = p3_due;
    due_idx = p3_due_idx;
    p3_due = 1'b0;
    if (tr.redirect_valid && tr.redirect_src == RSRC_P3) begin
      p3_override++;
      if (p2_won[tr.redirect_idx] && p2_win_cycle[tr.redirect_idx] + 1 == vif.cycle) p3_after_p2++;
    end else if (p3_was_due && tr.redirect_valid &&
                 tr.redirect_src inside {RSRC_BACKEND, RSRC_PREDECODE}) begin
      p3_lost++;
    end

    // Remember the successor of a repair and the checkpoint that it replaces
    if (tr.redirect_valid) stack_repair_pending = 1'b0;
    if (tr.redirect_valid && !tr.sweep_busy && tr.redirect_src != RSRC_RESET &&
        (tr.redirect_src != RSRC_BACKEND || held_any)) begin
      bit [FTQ_IDX_W-1:0] old_idx;
      old_idx = ftq_next(tr.redirect_idx);
      stack_repair_pending = 1'b1;
      stack_repair_old_valid = alloc_serial[old_idx] > alloc_serial[tr.redirect_idx];
      stack_repair_old = alloc_ras_of[old_idx];
      stack_repair_named = alloc_ras_of[tr.redirect_idx];
      stack_repair_idx = old_idx;
      case (tr.redirect_src)
        RSRC_BACKEND: begin
          stack_repair_kind = int'(vif.redirect.cause);
          if (vif.redirect.cause inside {CAUSE_EXCEPTION, CAUSE_TRAP_RETURN, CAUSE_REPLAY} &&
              vif.redirect.offset == '0)
            stack_repair_idx = tr.redirect_idx;
        end
        RSRC_PREDECODE: stack_repair_kind = 6;
        RSRC_P2: stack_repair_kind = 7;
        default: stack_repair_kind = 8;
      endcase
    end

    // Record the P2 target of each block
    if (tr.redirect_valid && tr.redirect_src == RSRC_P2) begin
      p2_target[tr.redirect_idx] = tr.redirect_target;
      p2_won[tr.redirect_idx] = 1'b1;
      p2_win_cycle[tr.redirect_idx] = vif.cycle;
    end
    if (tr.alloc_valid) begin
      if (stack_repair_pending && tr.alloc_idx == stack_repair_idx) begin
        if (stack_repair_old_valid && ras_state_differs(tr.alloc_ras, stack_repair_old) ||
            ras_state_differs(tr.alloc_ras, stack_repair_named))
          stack_repairs[stack_repair_kind]++;
        stack_repair_pending = 1'b0;
      end
      alloc_ras_of[tr.alloc_idx] = tr.alloc_ras;
      alloc_serial[tr.alloc_idx] = ++serial_count;
      p2_target[tr.alloc_idx] = tr.alloc_pred.target;
      p2_won[tr.alloc_idx] = 1'b0;
      if (taken_kind(tr.alloc_pred) == BR_RET && tr.alloc_pred.taken) begin
        if (tr.alloc_ras.depth == 0) ras_pop_empty++;
        if (tr.alloc_pred.btb_src == SRC_L0 && tr.alloc_pred.tgt_src == TGT_RAS) ras_l0_return++;
      end
    end
    if (tr.final_valid && tr.final_pred.tgt_src == TGT_ITTAGE &&
        tr.final_pred.target != p2_target[tr.final_idx]) begin
      p3_due = 1'b1;
      p3_due_idx = tr.final_idx;
    end

    // Count stack and ITTAGE events
    if (vif.events.ras_full) ras_full_wait++;
    if (tr.ras_commit && tr.ras_commit_op == RAS_PUSH) ras_commit_push++;
    if (tr.ras_commit && tr.ras_commit_op == RAS_POP) ras_commit_pop++;
    if (tr.final_valid && tr.final_pred.taken &&
        taken_kind(tr.final_pred) inside {BR_IJUMP, BR_ICALL})
      it_provider[tr.final_it_provider]++;
    if (tr.final4_valid && tr.final4_pred.taken &&
        taken_kind(tr.final4_pred) inside {BR_IJUMP, BR_ICALL})
      it_provider[tr.final4_it_provider]++;
    if (tr.train_it_valid && tr.train_it_alloc != 0) it_allocations++;
  endfunction

  function void fail(string message);
    errors++;
    $display("ERROR [%0d] cover: %s", vif.cycle, message);
  endfunction

  // Stack operation of a prediction: 1 push, 2 pop, 0 none
  static function int stack_op(block_pred_t prediction);
    if (!prediction.taken) return 0;
    case (taken_kind(prediction))
      BR_CALL, BR_ICALL: return 1;
      BR_RET: return 2;
      default: return 0;
    endcase
  endfunction

  static function bit predictions_differ(block_pred_t first, block_pred_t second);
    return first.end_offset != second.end_offset || first.taken != second.taken ||
           first.target != second.target || adds_other_history(first, second) ||
           stack_op(first) != stack_op(second);
  endfunction

  // The model's P3 prediction of a block differs from its P2 prediction
  function bit p3_differs(bit [FTQ_IDX_W-1:0] idx, bit [VADDR_W-1:0] start);
    if (pred == null || !pred.blocks[idx].valid || pred.blocks[idx].start != start) return 1'b0;
    return predictions_differ(pred.blocks[idx].p3, pred.blocks[idx].p2);
  endfunction

  // Count the commits of blocks whose image holds a branch at or past their first fetch fault.
  // The back end calls this as it drives the commit, before the model retires the block. A block
  // whose exception micro-op an earlier redirect withdrew, and whose predecode reaches the fault,
  // is the case that the model cannot learn from the bus.
  function void note_commit(commit_t c);
    block_record_t b;
    bit branch_after;
    if (pred == null || c.committed == '0) return;
    b = pred.blocks[c.ftq_idx];
    if (!b.valid || !b.scanned || b.fault_end >= PARCELS) return;
    branch_after = 1'b0;
    for (int n = b.fault_end; n < PARCELS; n++)
      if (b.inst_end[n] && b.br_kind[n] != BR_NONE) branch_after = 1'b1;
    if (!branch_after) return;
    if (b.fault_seen) fault_branch_seen++;
    else if (dif_pred_model::predecode_end(b) >= b.fault_end) fault_branch_withdrawn++;
    else fault_branch_short++;
    if (b.l2_fault && b.fault_seen) l2_fault_branch_seen++;
    else if (b.l2_fault && dif_pred_model::predecode_end(b) >= b.fault_end) l2_fault_branch_withdrawn++;
  endfunction

  // The L2 entry that a block found was last written by the block's own start, so a P4 override
  // from it comes from a stale copy rather than from an aliased block
  function bit l2_entry_own(bit [FTQ_IDX_W-1:0] idx);
    if (pred == null || !pred.blocks[idx].valid || !pred.blocks[idx].l2_hit) return 1'b0;
    return pred.blocks[idx].l2_writer == pred.blocks[idx].start;
  endfunction

  // Some tracker is inside a run of its loop
  static function bit loop_mid_run(loop_ckpt_t trackers);
    for (int i = 0; i < LOOP_TRACKERS; i++)
      if (trackers.trk[i].valid && trackers.trk[i].begun && trackers.trk[i].count != '0)
        return 1'b1;
    return 1'b0;
  endfunction

  // P4 overrides and what they meet, corrector and loop slots, L2 finals and lost reads, and
  // winners of every source while a loop runs. An accepted back-end redirect always wins, and
  // a due P4 override never loses to a P2 or P3 override.
  function void watch_p4(trace_t tr);
    bit was_due;
    bit [FTQ_IDX_W-1:0] due_idx;
    bit backend_taken;

    // Settle the P4 override due in this cycle
    was_due = p4_due;
    due_idx = p4_due_idx;
    p4_due = 1'b0;
    backend_taken = vif.redirect_valid && vif.redirect_ready && !tr.sweep_busy;
    if (backend_taken && !(tr.redirect_valid && tr.redirect_src == RSRC_BACKEND))
      fail($sformatf("back-end redirect at block %0d accepted, but the winner is %s",
                     vif.redirect.ftq_idx,
                     tr.redirect_valid ? tr.redirect_src.name() : "missing"));
    // Find a P3 override due now. A block on final4 had its P3 cycle in the cycle before.
    p3_due_now = p3_due_next;
    p3_due_next = 1'b0;
    if (tr.final4_valid && p3_differs(tr.final4_idx, tr.final4_pred.start) &&
        !(last_winner && !(last_winner_src == RSRC_P2 && last_winner_idx == tr.final4_idx)))
      p3_due_now = 1'b1;
    if (p3_due_now) p3_due_count++;

    if (was_due) begin
      p4_due_count++;
      if (backend_taken) p4_meets_kind[0]++;
      if (vif.events.redirect_predecode) p4_meets_kind[1]++;
      if (p3_due_now) p4_meets_kind[2]++;
      if (p2_due_now) p4_meets_kind[3]++;
      if (backend_taken || vif.events.redirect_predecode || p3_due_now || p2_due_now ||
          tr.redirect_valid && tr.redirect_src != RSRC_P4)
        p4_meets++;
      if (tr.redirect_valid && tr.redirect_src inside {RSRC_BACKEND, RSRC_PREDECODE}) p4_lost++;
      if (tr.redirect_valid && tr.redirect_src inside {RSRC_P2, RSRC_P3})
        fail($sformatf("%s override of block %0d won over the P4 override of block %0d",
                       tr.redirect_src.name(), tr.redirect_idx, due_idx));
    end else if (p3_due_now && tr.redirect_valid && tr.redirect_src == RSRC_P2) begin
      fail($sformatf("P2 override of block %0d won over a due P3 override", tr.redirect_idx));
    end

    // Count winners of each source while a tracker is inside a run
    if (tr.redirect_valid && !tr.sweep_busy && tr.redirect_src != RSRC_RESET && loop_known &&
        loop_mid_run(last_final_loop)) begin
      case (tr.redirect_src)
        RSRC_BACKEND: loop_repairs[vif.redirect.cause]++;
        RSRC_PREDECODE: loop_repairs[6]++;
        RSRC_P2: loop_repairs[7]++;
        RSRC_P3: loop_repairs[8]++;
        default: loop_repairs[9]++;
      endcase
    end

    // Record the winners of each block
    if (tr.alloc_valid) begin
      p3_won[tr.alloc_idx] = 1'b0;
      first_block[tr.alloc_idx] = first_due && tr.alloc_pred.start == first_target;
      first_due = 1'b0;
      if (tr.alloc_l2_lost) l2_read_lost++;
    end
    if (tr.redirect_valid) begin
      if (tr.redirect_src == RSRC_P3) p3_won[tr.redirect_idx] = 1'b1;
      if (tr.redirect_src == RSRC_P4) begin
        p4_override++;
        if (p2_won[tr.redirect_idx] || p3_won[tr.redirect_idx]) begin
          p4_after_override++;
          if (l2_entry_own(tr.redirect_idx)) p4_stale_after_override++;
        end
      end
      first_due = tr.redirect_src == RSRC_BACKEND && !tr.sweep_busy;
      first_target = tr.redirect_target;
    end

    // Look at each final prediction, the older P4 one first. A block final in its P3 cycle
    // requests a P3 override in the next cycle unless another winner took its P3 cycle.
    if (tr.final4_valid) watch_final(tr.final4_idx, tr.final4_pred, tr.final4_loop, 1'b1);
    if (tr.final_valid) begin
      watch_final(tr.final_idx, tr.final_pred, tr.final_loop, 1'b0);
      if (p3_differs(tr.final_idx, tr.final_pred.start) &&
          !(tr.redirect_valid && !(tr.redirect_src == RSRC_P2 && tr.redirect_idx == tr.final_idx)))
        p3_due_next = 1'b1;
    end
    last_winner = tr.redirect_valid;
    last_winner_src = tr.redirect_src;
    last_winner_idx = tr.redirect_idx;

    // Follow the corrector threshold
    if (theta_known && tr.sc_theta > last_theta) sc_theta_up++;
    if (theta_known && tr.sc_theta < last_theta) sc_theta_down++;
    last_theta = tr.sc_theta;
    theta_known = 1'b1;
  endfunction

  // Slots, sources and tracker state of one final prediction. A P4 override is due in the
  // cycle after a block reported on final4 whose prediction differs from its P3 one, because
  // only a back-end or predecode winner frees a block in its P4 cycle, and that block is not
  // reported.
  function void watch_final(bit [FTQ_IDX_W-1:0] idx, block_pred_t prediction,
                            loop_ckpt_t trackers, bit p4);
    longint unsigned delay;
    delay = vif.cycle - alloc_cycle[idx];
    for (int s = 0; s < SLOTS; s++) begin
      if (prediction.slots[s].valid && prediction.slots[s].kind == BR_COND) begin
        if (prediction.dir_src[s] == DIR_SC) sc_override++;
        if (prediction.dir_src[s] == DIR_LOOP) loop_override++;
      end
    end
    if (prediction.btb_src == SRC_L2) begin
      l2_final++;
      l2_starts[prediction.start] = 1'b1;
    end

    // Count a first block after a back-end redirect at a start that the L2 BTB held
    if (first_block[idx] && !p4 && delay == 2 && !(prediction.btb_src inside {SRC_L1, SRC_L2}) &&
        l2_starts.exists(prediction.start))
      first_after_backend_l2++;
    first_block[idx] = 1'b0;
    last_final_loop = trackers;
    loop_known = 1'b1;

    if (p4 && pred != null && pred.blocks[idx].valid && pred.blocks[idx].start == prediction.start &&
        predictions_differ(prediction, pred.blocks[idx].p3)) begin
      p4_due = 1'b1;
      p4_due_idx = idx;
    end
  endfunction

  // One line per cycle of fetch-side activity, for debugging a point
  function void print_cycle(trace_t tr);
    string text;
    text = "";
    if (tr.alloc_valid) text = {text, $sformatf(" alloc %0d %h", tr.alloc_idx, tr.alloc_pred.start)};
    if (tr.redirect_valid)
      text = {text, $sformatf(" win %s %0d", tr.redirect_src.name(), tr.redirect_idx)};
    if (tr.train_valid) text = {text, $sformatf(" train %0d", tr.train_idx)};
    if (vif.redirect_valid && vif.redirect_ready)
      text = {text, $sformatf(" redirect %s %0d/%0d", vif.redirect.cause.name(),
                              vif.redirect.ftq_idx, vif.redirect.offset)};
    if (vif.events.icache_access) text = {text, " lookup"};
    if (vif.events.icache_miss) text = {text, " miss"};
    if (vif.events.fill_issued) text = {text, " fill"};
    if (vif.events.prefetch_issued) text = {text, " prefetch"};
    if (vif.axi_ar_valid && vif.axi_ar_ready)
      text = {text, $sformatf(" ar %0d line %h", vif.axi_ar.id, vif.axi_ar.addr >> 6)};
    if (vif.axi_r_valid && vif.axi_r_ready && vif.axi_r.last)
      text = {text, $sformatf(" last %0d", vif.axi_r.id)};
    if (vif.uop_ready && vif.uop_valid[0])
      text = {text, $sformatf(" uop %0d %h", vif.uop[0].ftq_idx, vif.uop[0].pc)};
    if (text != "")
      $display("cover_trace %0d head %0d held %0d young %0d%s", vif.cycle, tr.head, held_any,
               youngest, text);
  endfunction

  // Translate a virtual line through the responses seen so far
  function automatic bit physical_line(bit [VADDR_W-1:0] address, output bit [LINE_W-1:0] line);
    bit [VPN_W-1:0] vpn;
    bit [PPN_W-1:0] ppn;
    bit translating;
    translating = vif.priv != PRIV_M && vif.satp[63:60] inside {SATP_SV39, SATP_SV48};
    if (!translating) begin
      line = LINE_W'(address >> 6);
      return 1'b1;
    end
    vpn = address[VADDR_W-1:PAGE_OFFSET_W];
    for (int level = 0; level < 4; level++) begin
      bit [PAGE_KEY_W-1:0] key;
      bit [VPN_W-1:0] low_mask;
      key = {2'(level), vpn >> (PAGE_LEVEL_BITS * level)};
      if (page_map.exists(key)) begin
        low_mask = (VPN_W'(1) << (PAGE_LEVEL_BITS * level)) - 1'b1;
        ppn = (page_map[key] & ~PPN_W'(low_mask)) | PPN_W'(vpn & low_mask);
        line = {ppn, address[PAGE_OFFSET_W-1:6]};
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Block in the FTQ at the start of this cycle
  function automatic bit held(bit [FTQ_IDX_W-1:0] idx, bit [FTQ_IDX_W-1:0] head);
    return held_any && ftq_age(idx, head) <= ftq_age(youngest, head);
  endfunction

  // Micro-ops that rename takes, and groups that a redirect withdraws
  function void watch_bus();
    bit redirect_taken;

    if (withdraw_check && group_changed()) bus_withdrawn++;
    if (first_uop_pending && vif.uop_valid[0]) first_uop_after_redirect(vif.uop[0]);
    redirect_taken = vif.redirect_valid && vif.redirect_ready;
    withdraw_check = redirect_taken && |vif.uop_valid && !vif.uop_ready;
    stalled_valid = vif.uop_valid;
    stalled_uops = vif.uop;

    if (!vif.uop_ready) return;
    for (int slot = 0; slot < BUS_SLOTS; slot++) begin
      uop_t uop;
      if (!vif.uop_valid[slot]) continue;
      uop = vif.uop[slot];
      delivered[uop.ftq_idx] = 1'b1;

      // Carried instructions start in the parcel before their block
      if (!uop.rvc && uop.offset == '0 && start_known[uop.ftq_idx] &&
          uop.pc + VADDR_W'(2) == block_start[uop.ftq_idx]) begin
        carried++;
        if (uop.pc[4:0] == 5'h1e) carry_in_block++;
        if (uop.pc[5:0] == 6'h3e) carry_in_line++;
        if (uop.pc[11:0] == 12'hffe) carry_in_page++;
      end

      if (uop.exc_valid) begin
        exception_uops++;
        exception_cause_seen[uop.exc_cause] = 1'b1;
        if (uop.exc_cause inside {EXC_FETCH_ACCESS, EXC_FETCH_PAGE} &&
            uop.exc_tval[VADDR_W-1:0] != uop.pc)
          second_page_tval++;
      end

      if (pd_pending[uop.ftq_idx]) classify_predecode(uop);
    end
  endfunction

  // First micro-op after a back-end redirect to a 32-bit instruction in parcel 15 of its
  // aligned window, which needs two windows and maybe two lines or pages
  function void first_uop_after_redirect(uop_t uop);
    int bubble;
    first_uop_pending = 1'b0;
    if (uop.pc != first_uop_target || uop.rvc || uop.exc_valid || uop.pc[4:0] != 5'h1e) return;
    redirect_last_parcel++;
    bubble = int'(vif.cycle - first_uop_accept_cycle);
    if (bubble < last_parcel_bubble_min) last_parcel_bubble_min = bubble;
    if (bubble > last_parcel_bubble_max) last_parcel_bubble_max = bubble;
  endfunction

  function automatic bit group_changed();
    if (vif.uop_valid != stalled_valid) return 1'b1;
    for (int slot = 0; slot < BUS_SLOTS; slot++)
      if (stalled_valid[slot] && vif.uop[slot] != stalled_uops[slot]) return 1'b1;
    return 1'b0;
  endfunction

  // Name the correction from the old final prediction and the corrected block's micro-ops
  function void classify_predecode(uop_t uop);
    block_pred_t old;
    bit old_taken;
    bit direct_taken;
    int idx;
    idx = int'(uop.ftq_idx);
    old = final_pred[idx];
    old_taken = final_known[idx] && old.taken;
    if (old_taken && uop.offset == old.end_offset && uop.br_kind != BR_NONE)
      pd_branch_at_old_end[idx] = 1'b1;
    if (!uop.block_last || uop.exc_valid) return;
    direct_taken = uop.pred_taken && uop.br_kind inside {BR_JUMP, BR_CALL};
    if (direct_taken && old_taken && old.end_offset == uop.offset) predecode_wrong_target++;
    else if (direct_taken) predecode_missed_jump++;
    else if (old_taken && !pd_branch_at_old_end[idx]) predecode_no_branch++;
    else predecode_other++;
    pd_pending[idx] = 1'b0;
  endfunction

  // Bursts, error beats and demand misses that join an open burst
  function void watch_memory();
    watch_misses();

    if (vif.axi_r_valid && vif.axi_r_ready) begin
      int id;
      id = int'(vif.axi_r.id);
      if (vif.axi_r.resp inside {AXI_RESP_SLVERR, AXI_RESP_DECERR}) begin
        if (vif.axi_r.last) axi_error_second++;
        else axi_error_first++;
      end
      if (burst_open[id]) begin
        burst_data[id] = 1'b1;
        if (vif.axi_r.last) burst_open[id] = 1'b0;
      end
    end

    if (vif.axi_ar_valid && vif.axi_ar_ready) begin
      int id;
      id = int'(vif.axi_ar.id);
      foreach (burst_open[other])
        if (burst_open[other] && burst_line[other] == vif.axi_ar.addr[PADDR_W-1:6])
          duplicate_bursts++;
      burst_open[id] = 1'b1;
      burst_line[id] = vif.axi_ar.addr[PADDR_W-1:6];
      burst_data[id] = 1'b0;
      burst_serial[id] = next_serial++;
      if (verbose) $display("cover_trace %0d burst %0d on id %0d", vif.cycle, burst_serial[id], id);
    end
  endfunction

  // A demand fill pulses its event in the cycle after its burst is accepted, so each event
  // retires the oldest waiting miss. A miss that sends no burst while the AR channel is idle
  // has joined an open burst, which is taken to be one whose line a block still waits on.
  function void watch_misses();
    int open;
    bit redirect_won;
    if (vif.events.fill_issued && misses.size() > 0) void'(misses.pop_front());

    // A redirect can cancel the burst of a miss, so its misses prove nothing
    redirect_won = vif.trace.redirect_valid;
    if (redirect_won) foreach (misses[n]) misses[n].flushed = 1'b1;

    while (misses.size() > 0 && vif.cycle >= misses[0].cycle + OWN_BURST_CYCLES &&
           (!vif.axi_ar_valid || vif.cycle >= misses[0].cycle + OWN_BURST_LIMIT)) begin
      miss_t miss;
      miss = misses.pop_front();
      if (miss.flushed) begin
        flushed_misses++;
        continue;
      end
      if (!miss.placed) begin
        unplaced_misses++;
        continue;
      end
      merged_misses++;
      merged_burst[miss.serial] = 1'b1;
      if (verbose) $display("cover_trace %0d miss of cycle %0d joined burst %0d", vif.cycle, miss.cycle,
                            miss.serial);
    end

    // Skip a miss that found every fill buffer busy, which cannot send a burst yet
    if (!vif.events.icache_miss) return;
    open = 0;
    foreach (burst_open[i]) if (burst_open[i]) open++;
    if (open < FILL_BUFFERS) begin
      miss_t miss;
      int oldest;
      miss.cycle = vif.cycle;
      miss.placed = 1'b0;
      miss.flushed = redirect_won;
      oldest = FTQ_ENTRIES;
      foreach (burst_open[i]) begin
        int age;
        if (!burst_open[i]) continue;
        age = oldest_waiting(burst_line[i]);
        if (age < oldest) begin
          oldest = age;
          miss.placed = 1'b1;
          miss.serial = burst_serial[i];
        end
      end
      misses.push_back(miss);
    end
  endfunction

  // Age of the oldest block held in the FTQ that needs the line and has delivered nothing yet
  function automatic int oldest_waiting(bit [LINE_W-1:0] line);
    int oldest;
    oldest = FTQ_ENTRIES;
    for (int idx = 0; idx < FTQ_ENTRIES; idx++) begin
      int age;
      if (!held(FTQ_IDX_W'(idx), vif.trace.head) || delivered[idx]) continue;
      if (!((line_known[idx][0] && block_line[idx][0] == line) ||
            (line_known[idx][1] && block_line[idx][1] == line)))
        continue;
      age = int'(ftq_age(FTQ_IDX_W'(idx), vif.trace.head));
      if (age < oldest) oldest = age;
    end
    return oldest;
  endfunction

  function void watch_tlb();
    if (vif.tlb_resp_valid && tlb_open) begin
      tlb_resp_t response;
      response = vif.tlb_resp;
      tlb_open = 1'b0;
      if (response.status == TLB_OK)
        page_map[{response.level, tlb_vpn >> (PAGE_LEVEL_BITS * int'(response.level))}] =
            response.ppn;
    end
    if (vif.tlb_req_valid && vif.tlb_req_ready) begin
      tlb_open = 1'b1;
      tlb_vpn = vif.tlb_req.vpn;
    end
  endfunction

  function bit any_burst_open(output bit with_data);
    bit open;
    open = 1'b0;
    with_data = 1'b0;
    foreach (burst_open[i])
      if (burst_open[i]) begin
        open = 1'b1;
        if (burst_data[i]) with_data = 1'b1;
      end
    return open;
  endfunction

  // Accepted back-end redirects
  function void watch_redirect_port();
    redirect_t redirect;
    bit with_data;
    if (!(vif.redirect_valid && vif.redirect_ready)) return;
    redirect = vif.redirect;
    cause_offset_seen[redirect.cause][redirect.offset] = 1'b1;
    first_uop_pending = 1'b1;
    first_uop_target = redirect.target;
    first_uop_accept_cycle = vif.cycle;
    if (vif.commit_valid && vif.commit.ftq_idx == redirect.ftq_idx) redirect_commit_same++;

    if (redirect.cause == CAUSE_FENCE_I && any_burst_open(with_data)) begin
      fence_i_open_fill++;
      if (with_data) fence_i_open_with_data++;
    end

    if (redirect.cause == CAUSE_SFENCE_VMA) begin
      sfence_form_seen[{redirect.sfence_addr_valid, redirect.sfence_asid_valid}] = 1'b1;
      if (tlb_open) sfence_tlb_in_flight++;
      page_map.delete();
    end
  endfunction

  // Winners, allocations, final predictions and commits on the trace
  function void watch_trace(trace_t tr);
    int sources;
    int idx;

    if (held_any && ftq_age(youngest, tr.head) == FTQ_ENTRIES - 1) begin
      ftq_65_held++;
      if (vif.redirect_valid && !vif.redirect_ready) ftq_65_ready_low++;
    end

    // Redirect sources that asked in this cycle, as far as the ports show them
    sources = 0;
    if (vif.redirect_valid && vif.redirect_ready) sources++;
    if (vif.events.redirect_predecode) sources++;
    if (vif.events.override_p2) sources++;
    if (vif.events.override_p3) sources++;
    if (vif.events.override_p4) sources++;
    if (sources >= 2) competing_cycles++;

    if (tr.final4_valid) begin
      final_pred[tr.final4_idx] = tr.final4_pred;
      final_known[tr.final4_idx] = 1'b1;
    end
    if (tr.final_valid) begin
      final_pred[tr.final_idx] = tr.final_pred;
      final_known[tr.final_idx] = 1'b1;
    end

    if (tr.alloc_valid) begin
      idx = int'(tr.alloc_idx);
      block_start[idx] = tr.alloc_pred.start;
      start_known[idx] = 1'b1;
      final_known[idx] = 1'b0;
      delivered[idx] = 1'b0;
      if (pd_pending[idx]) predecode_unresolved++;
      pd_pending[idx] = 1'b0;
      line_known[idx][0] = physical_line(tr.alloc_pred.start, block_line[idx][0]);
      line_known[idx][1] = physical_line(tr.alloc_pred.start + VADDR_W'(BLOCK_BYTES - 1),
                                         block_line[idx][1]);
      if (tr.alloc_pred.btb_src == SRC_L0 && tr.alloc_pred.taken) l0_taken_hit++;
      youngest = tr.alloc_idx;
      held_any = 1'b1;
    end

    if (tr.redirect_valid) begin
      winner_count[tr.redirect_src]++;
      case (tr.redirect_src)
        RSRC_RESET: held_any = 1'b0;
        RSRC_BACKEND: backend_win(tr);
        default: begin
          youngest = tr.redirect_idx;
          held_any = 1'b1;
        end
      endcase
      if (tr.redirect_src == RSRC_P2) p2_override++;
      if (tr.redirect_src == RSRC_PREDECODE) begin
        predecode_redirects++;
        pd_pending[tr.redirect_idx] = 1'b1;
        pd_branch_at_old_end[tr.redirect_idx] = 1'b0;
      end
    end

    // The commit retires the oldest entry, which empties the queue when it was the youngest
    if (tr.train_valid && held_any && tr.train_idx == youngest) held_any = 1'b0;
  endfunction

  // The named block stays, except for the causes that cut before offset zero
  function void backend_win(trace_t tr);
    redirect_t redirect;
    redirect = vif.redirect;
    if (!held_any) return;
    if (redirect.cause inside {CAUSE_EXCEPTION, CAUSE_TRAP_RETURN, CAUSE_REPLAY} &&
        redirect.offset == '0) begin
      if (tr.redirect_idx == tr.head) begin
        held_any = 1'b0;
      end else begin
        youngest = tr.redirect_idx == '0 ? FTQ_IDX_W'(FTQ_ENTRIES - 1) : tr.redirect_idx - 1'b1;
      end
    end else begin
      youngest = tr.redirect_idx;
    end
  endfunction

  function void report();
    int pairs;
    int sources;
    int forms;
    int causes;
    longint unsigned kinds;
    bit all_offsets;
    string offsets;

    pairs = 0;
    all_offsets = 1'b1;
    offsets = "";
    for (int cause = 0; cause < 6; cause++) begin
      int low, middle, high;
      low = cause_offset_seen[cause][0];
      high = cause_offset_seen[cause][PARCELS-1];
      middle = 0;
      for (int offset = 0; offset < PARCELS; offset++) begin
        if (cause_offset_seen[cause][offset]) pairs++;
        if (offset > 0 && offset < PARCELS - 1 && cause_offset_seen[cause][offset]) middle = 1;
      end
      if (!(low && middle && high)) all_offsets = 1'b0;
      offsets = {offsets, $sformatf(" %s %0d%0d%0d", dif_backend::cause_name(cause), low, middle,
                                    high)};
    end

    sources = 0;
    foreach (winner_count[src])
      if (src != RSRC_RESET && winner_count[src] > 0) sources++;

    forms = 0;
    foreach (sfence_form_seen[i]) if (sfence_form_seen[i]) forms++;
    causes = 0;
    foreach (exception_cause_seen[i]) if (exception_cause_seen[i]) causes++;
    // Report the rarest kind, so that the point needs all three
    kinds = predecode_missed_jump;
    if (predecode_no_branch < kinds) kinds = predecode_no_branch;
    if (predecode_wrong_target < kinds) kinds = predecode_wrong_target;

    $display("cover: redirect_cause_offset %0d", all_offsets ? pairs : 0);
    $display("cover: redirect_commit_same %0d", redirect_commit_same);
    $display("cover: arbitration_sources %0d", sources);
    $display("cover: ftq_65_held %0d", ftq_65_held);
    $display("cover: predecode_kinds %0d", kinds);
    $display("cover: l0_taken_hit %0d", l0_taken_hit);
    $display("cover: p2_override %0d", p2_override);
    $display("cover: carry_in_block %0d", carry_in_block);
    $display("cover: carry_in_line %0d", carry_in_line);
    $display("cover: carry_in_page %0d", carry_in_page);
    $display("cover: fill_merge %0d", merged_burst.num());
    $display("cover: axi_error_beat %0d", axi_error_first + axi_error_second);
    $display("cover: fence_i_open_fill %0d", fence_i_open_fill);
    $display("cover: sfence_forms %0d", forms);
    $display("cover: exception_causes %0d", causes);
    $display("cover: bus_withdrawn %0d", bus_withdrawn);
    $display("cover: reset_in_traffic %0d", reset_in_traffic);
    $display("cover: reset_on_cached_bus %0d", reset_on_cached_bus);
    $display("cover: redirect_last_parcel %0d", redirect_last_parcel);
    $display("cover: sweep_no_redirect %0d", sweep_no_redirect);
    $display("cover: sweep_redirect_first %0d", sweep_redirect_first);
    $display("cover: sweep_redirect_middle %0d", sweep_redirect_middle);
    $display("cover: sweep_redirect_twice %0d", sweep_redirect_twice);
    $display("cover: sweep_redirect_last %0d", sweep_redirect_last);
    $display("cover: sweep_redirect_after %0d", sweep_redirect_after);
    $display("cover: repair_mispredict %0d", repaired_cause[CAUSE_MISPREDICT]);
    $display("cover: repair_exception %0d", repaired_cause[CAUSE_EXCEPTION]);
    $display("cover: repair_trap_return %0d", repaired_cause[CAUSE_TRAP_RETURN]);
    $display("cover: repair_replay %0d", repaired_cause[CAUSE_REPLAY]);
    $display("cover: repair_fence_i %0d", repaired_cause[CAUSE_FENCE_I]);
    $display("cover: repair_sfence_vma %0d", repaired_cause[CAUSE_SFENCE_VMA]);
    $display("cover: repair_predecode %0d", repaired_predecode);
    $display("cover: repair_p2 %0d", repaired_p2);
    $display("cover: repair_bits_0 %0d", repair_bits[0]);
    $display("cover: repair_bits_1 %0d", repair_bits[1]);
    $display("cover: repair_bits_2 %0d", repair_bits[2]);
    $display("cover: repair_back_to_back %0d", repair_back_to_back);
    $display("cover: repair_sources_meet %0d", sources_meet);
    $display("cover: alloc_on_u_reset %0d", alloc_on_u_reset);
    $display("cover: u_reset_in_flight %0d", u_reset_in_flight);
    begin
      longint unsigned fewest;
      fewest = table_allocations[5];
      for (int table_number = 6; table_number <= 8; table_number++)
        if (table_allocations[table_number] < fewest) fewest = table_allocations[table_number];
      $display("cover: alloc_long_tables %0d", fewest);
    end
    $display("cover: tage_decay %0d", tage_decays);
    $display("cover: tage_alloc_by_epoch %0d", pred != null ? pred.epoch_allocs : 0);
    $display("cover: tage_alloc_by_stale %0d", pred != null ? pred.stale_allocs : 0);
    $display("cover: p3_override %0d", p3_override);
    $display("cover: p3_after_p2 %0d", p3_after_p2);
    $display("cover: p3_lost %0d", p3_lost);
    $display("cover: ras_full_wait %0d", ras_full_wait);
    $display("cover: ras_pop_empty %0d", ras_pop_empty);
    $display("cover: ras_l0_return %0d", ras_l0_return);
    $display("cover: ras_commit_push %0d", ras_commit_push);
    $display("cover: ras_commit_pop %0d", ras_commit_pop);
    $display("cover: ittage_base %0d", it_provider[0]);
    for (int k = 1; k <= ITTAGE_TABLES; k++)
      $display("cover: ittage_i%0d %0d", k, it_provider[k]);
    $display("cover: ittage_alloc %0d", it_allocations);
    $display("cover: ittage_regions_trained %0d",
             itt_regions_trained > REGIONS ? itt_regions_trained : 0);
    $display("cover: ittage_stale_region %0d", itt_stale_regions);
    $display("cover: ittage_region_fresh %0d", itt_fresh_regions);
    $display("stats: %0d ITTAGE targets in a rewritten region that an older entry still held at P1",
             region_older_entries);
    $display("stats: %0d target regions trained, %0d region table writes, ITTAGE targets in a region written 0 to 4 cycles before P1: %0d %0d %0d %0d %0d",
             itt_regions_trained, region_writes, fresh_distance[0], fresh_distance[1],
             fresh_distance[2], fresh_distance[3], fresh_distance[4]);
    begin
      int kinds;
      kinds = 0;
      foreach (stack_repairs[i]) if (stack_repairs[i] > 0) kinds++;
      $display("cover: ras_repair_sources %0d", kinds == 9 ? kinds : 0);
      $display("stats: repairs of a block with a stack operation: mispredict %0d, exception %0d, trap return %0d, replay %0d, FENCE.I %0d, SFENCE.VMA %0d, predecode %0d, P2 %0d, P3 %0d",
               stack_repairs[0], stack_repairs[1], stack_repairs[2], stack_repairs[3],
               stack_repairs[4], stack_repairs[5], stack_repairs[6], stack_repairs[7],
               stack_repairs[8]);
    end

    $display("cover: p4_override %0d", p4_override);
    $display("cover: p4_after_override %0d", p4_after_override);
    $display("cover: p4_stale_after_override %0d", p4_stale_after_override);
    $display("stats: %0d P4 overrides of a block that P2 or P3 overrode came from an aliased L2 entry",
             p4_after_override - p4_stale_after_override);
    $display("cover: p4_lost %0d", p4_lost);
    $display("cover: fault_branch_seen %0d", fault_branch_seen);
    $display("cover: fault_branch_withdrawn %0d", fault_branch_withdrawn);
    $display("cover: l2_fault_branch_seen %0d", l2_fault_branch_seen);
    $display("cover: l2_fault_branch_withdrawn %0d", l2_fault_branch_withdrawn);
    $display("stats: %0d committed blocks with a branch behind a fetch fault ended before it",
             fault_branch_short);
    $display("cover: p4_meets %0d", p4_meets);
    $display("cover: sc_override %0d", sc_override);
    $display("cover: loop_override %0d", loop_override);
    $display("cover: l2_final %0d", l2_final);
    $display("cover: l2_read_lost %0d", l2_read_lost);
    $display("cover: first_after_backend_l2 %0d", first_after_backend_l2);
    $display("cover: l2_window_replaced %0d", pred.l2_replaced_found);
    $display("cover: l2_rewritten_hit %0d", pred.l2_rewrite_hits);
    $display("cover: ittage_region_alias %0d", pred.itt_region_aliases);
    $display("cover: loop_not_taken_no_slot %0d", pred.loop_not_taken_no_slot);
    $display("cover: loop_taken_after_slot1 %0d", pred.loop_taken_after_slot1);
    $display("cover: sc_theta_up %0d", sc_theta_up);
    $display("cover: sc_theta_down %0d", sc_theta_down);
    begin
      int kinds;
      kinds = 0;
      foreach (loop_repairs[i]) if (loop_repairs[i] > 0) kinds++;
      $display("cover: loop_repair_sources %0d", kinds == 10 ? kinds : 0);
      $display("stats: winners while a loop runs: mispredict %0d, exception %0d, trap return %0d, replay %0d, FENCE.I %0d, SFENCE.VMA %0d, predecode %0d, P2 %0d, P3 %0d, P4 %0d",
               loop_repairs[0], loop_repairs[1], loop_repairs[2], loop_repairs[3],
               loop_repairs[4], loop_repairs[5], loop_repairs[6], loop_repairs[7],
               loop_repairs[8], loop_repairs[9]);
    end
    $display("stats: %0d P4 overrides due, %0d of them met another source: back end %0d, predecode %0d, P3 %0d, P2 %0d; %0d P3 overrides due",
             p4_due_count, p4_meets, p4_meets_kind[0], p4_meets_kind[1], p4_meets_kind[2],
             p4_meets_kind[3], p3_due_count);
    $display("stats: redirect offsets 0, middle and 15 by cause:%s", offsets);
    $display("stats: winners backend %0d, predecode %0d, P2 %0d, P3 %0d, P4 %0d, %0d cycles with two sources",
             winner_count[RSRC_BACKEND], winner_count[RSRC_PREDECODE], winner_count[RSRC_P2],
             winner_count[RSRC_P3], winner_count[RSRC_P4], competing_cycles);
    $display("stats: %0d cycles with 65 blocks held, %0d of them with a redirect waiting",
             ftq_65_held, ftq_65_ready_low);
    $display("stats: %0d predecode redirects, %0d missed jumps, %0d without a branch, %0d wrong targets, %0d unclassified, %0d not seen on the bus",
             predecode_redirects, predecode_missed_jump, predecode_no_branch,
             predecode_wrong_target, predecode_other, predecode_unresolved);
    $display("stats: %0d carried instructions, %0d across a window, %0d a line, %0d a page",
             carried, carry_in_block, carry_in_line, carry_in_page);
    $display("stats: %0d misses joined %0d open bursts, %0d sent no burst and matched no waiting block, %0d met a redirect, %0d bursts for a line already open",
             merged_misses, merged_burst.num(), unplaced_misses, flushed_misses, duplicate_bursts);
    $display("stats: error beats %0d first, %0d second, FENCE.I with bursts open %0d (%0d with data)",
             axi_error_first, axi_error_second, fence_i_open_fill, fence_i_open_with_data);
    $display("stats: SFENCE.VMA forms %0d, %0d with a TLB request in flight, %0d exception micro-ops, %0d with a second-half tval",
             forms, sfence_tlb_in_flight, exception_uops, second_page_tval);
    $display("stats: %0d resets with blocks in flight, %0d with bursts open", resets_with_blocks,
             reset_in_traffic);
    $display("stats: %0d winners in the cycle of a repair, %0d in the cycle after one",
             winner_in_repair_cycle, repair_back_to_back);
    $display("stats: repaired blocks adding 0, 1, 2 and more history bits: %0d %0d %0d %0d",
             repair_bits[0], repair_bits[1], repair_bits[2], repair_bits[3]);
    $display("stats: TAGE allocations by table T1 to T8: %0d %0d %0d %0d %0d %0d %0d %0d",
             table_allocations[1], table_allocations[2], table_allocations[3],
             table_allocations[4], table_allocations[5], table_allocations[6],
             table_allocations[7], table_allocations[8]);
    $display("stats: %0d TAGE slots found no allocation candidate and decayed", tage_decays);
    if (redirect_last_parcel > 0)
      $display("stats: %0d back-end redirects to a split 32-bit target, first micro-op after %0d to %0d cycles",
               redirect_last_parcel, last_parcel_bubble_min, last_parcel_bubble_max);
    else $display("stats: no back-end redirect to a split 32-bit target");
    if (uc != null) report_uop_cache();
  endfunction

  // ---------------------------------------------------------------------------
  // Micro-op cache points

  function void report_uop_cache();
    int forms;
    forms = 0;
    foreach (uc.sfence_form_after_hit[i]) if (uc.sfence_form_after_hit[i]) forms++;
    $display("cover: uc_hit %0d", uc.hit_blocks);
    $display("cover: uc_miss %0d", uc.lookups - uc.hits);
    $display("cover: uc_two_line_hit %0d", uc.two_line_hits);
    $display("cover: uc_end_grows %0d", uc.end_grows);
    $display("cover: uc_lookup_lost %0d", uc.lookups_lost);
    $display("cover: uc_fence_after_miss %0d", uc.fence_after_miss);
    $display("cover: uc_backend_hit_3 %0d", uc.backend_hits);
    $display("cover: uc_hit_behind_decode %0d", uc.hit_behind_decode);
    $display("cover: uc_carry_to_miss %0d", uc.carry_to_miss);
    $display("cover: uc_hit_after_wrong_path %0d", uc.hit_after_wrong_path);
    $display("cover: uc_carry_page_asid %0d", uc.carry_page_asid);
    $display("cover: uc_page_cross_again %0d", uc.page_cross_again);
    $display("cover: uc_fault_again %0d", uc.fault_again);
    $display("cover: uc_fence_from_cache %0d", uc.fence_from_cache);
    $display("cover: uc_sfence_forms %0d", forms == 4 ? forms : 0);
  endfunction

endclass
