// FTQ testbench classes

package ftq_tb_pkg;

  import dif_pkg::*;

  localparam int RING = FTQ_ENTRIES;

  // Random payloads
  function automatic logic [1023:0] random_bits();
    logic [1023:0] value;
    for (int i = 0; i < 32; i++) value[32*i+:32] = $urandom;
    return value;
  endfunction

  function automatic block_pred_t random_pred();
    logic [1023:0] value;
    value = random_bits();
    return value[$bits(block_pred_t)-1:0];
  endfunction

  function automatic pred_meta_t random_meta();
    logic [1023:0] value;
    value = random_bits();
    return value[$bits(pred_meta_t)-1:0];
  endfunction

  function automatic pd_info_t random_pd_info();
    logic [1023:0] value;
    value = random_bits();
    return value[$bits(pd_info_t)-1:0];
  endfunction

  function automatic redirect_t random_redirect();
    logic [1023:0] value;
    value = random_bits();
    return value[$bits(redirect_t)-1:0];
  endfunction

  function automatic pred_final_t random_final_meta();
    logic [1023:0] value;
    value = random_bits();
    return value[$bits(pred_final_t)-1:0];
  endfunction

  function automatic loop_ckpt_t random_loop_ckpt();
    logic [1023:0] value;
    value = random_bits();
    return value[$bits(loop_ckpt_t)-1:0];
  endfunction

  function automatic ckpt_t random_ckpt();
    logic [1023:0] value;
    value = random_bits();
    return value[$bits(ckpt_t)-1:0];
  endfunction

  // Traffic mix of one phase of the test
  class ftq_profile;
    rand int unsigned alloc_pct;
    rand int unsigned commit_pct;
    rand int unsigned win_pct;
    rand int unsigned fetch_ready_pct;
    rand int unsigned prefetch_ready_pct;
    rand int unsigned p2_pct;
    rand int unsigned p3_pct;
    rand int unsigned p4_pct;
    rand int unsigned final_pct;
    rand int unsigned pd_pct;
    rand int unsigned youngest_pct;
    rand int unsigned older_override_pct;
    rand int unsigned ckpt_held_pct;
    rand int unsigned backend_weight;
    rand int unsigned predecode_weight;
    rand int unsigned p2_weight;
    rand int unsigned p3_weight;
    rand int unsigned p4_weight;
    rand int unsigned reset_permille;

    constraint ranges_c {
      alloc_pct inside {[40:100]};
      commit_pct inside {[0:100]};
      win_pct inside {[0:25]};
      fetch_ready_pct inside {[10:100]};
      prefetch_ready_pct inside {[0:100]};
      p2_pct inside {[50:100]};
      p3_pct inside {[30:100]};
      p4_pct inside {[20:90]};
      final_pct inside {[20:100]};
      pd_pct inside {[0:60]};
      youngest_pct inside {[0:90]};
      older_override_pct inside {[20:80]};
      ckpt_held_pct inside {[50:95]};
      backend_weight inside {[1:10]};
      predecode_weight inside {[0:5]};
      p2_weight inside {[0:8]};
      p3_weight inside {[0:6]};
      p4_weight inside {[0:6]};
      reset_permille inside {[0:3]};
    }

    // Phases that fill the queue, drain it, or storm it with redirects
    constraint shape_c {
      commit_pct dist {[0:10] :/ 3, [30:70] :/ 4, [90:100] :/ 3};
      win_pct dist {[0:2] :/ 4, [3:10] :/ 4, [20:25] :/ 2};
    }

    function string describe();
      return $sformatf("alloc %0d%% commit %0d%% win %0d%% (back end %0d, predecode %0d, P2 %0d, P3 %0d, P4 %0d) fetch %0d%% prefetch %0d%%",
                       alloc_pct, commit_pct, win_pct, backend_weight, predecode_weight,
                       p2_weight, p3_weight, p4_weight, fetch_ready_pct, prefetch_ready_pct);
    endfunction
  endclass

  // One entry of the reference queue
  typedef struct {
    bit                    held;
    longint                uid;
    longint unsigned       alloc_cycle;
    block_pred_t           pred;
    bit                    final_flag;
    bit                    pd_valid;
    pd_info_t              pd_info;
    bit                    cached;
    bit                    restart;
    bit [VADDR_HI_W-1:0]   start_hi;
    ckpt_t                 ckpt;
    ras_op_e               ras_op;
    bit                    meta_valid;
    pred_meta_t            meta;
    bit                    final_meta_valid;
    pred_final_t           final_meta;
    bit                    loop_valid;
    loop_ckpt_t            loop_ckpt;
    bit                    cut_over_write;
  } entry_t;

  // Inputs of one cycle
  typedef struct {
    bit                    rst_n;
    bit                    alloc_valid;
    bit                    alloc_restart;
    bit [VADDR_HI_W-1:0]   alloc_start_hi;
    block_pred_t           alloc_pred;
    ckpt_t                 alloc_ckpt;
    ras_op_e               alloc_ras_op;
    int                    ckpt_rd_idx;
    bit                    p2_write;
    int                    p2_idx;
    block_pred_t           p2_pred;
    pred_meta_t            p2_meta;
    bit                    p3_write;
    int                    p3_idx;
    block_pred_t           p3_pred;
    bit                    final_set;
    int                    final_idx;
    pred_final_t           final_meta;
    bit                    p4_write;
    int                    p4_idx;
    block_pred_t           p4_pred;
    bit                    p4_final;
    pred_final_t           p4_final_meta;
    bit                    loop_write;
    int                    loop_idx;
    loop_ckpt_t            loop_ckpt;
    int                    final_rd_idx;
    bit                    pd_info_valid;
    int                    pd_info_idx;
    pd_info_t              pd_info;
    bit                    pd_info_cached;
    int                    redirect_idx;
    win_t                  win;
    redirect_t             redirect;
    block_pred_t           pd_pred;
    bit                    ras_op_write;
    int                    ras_op_idx;
    ras_op_e               ras_op;
    bit                    commit_valid;
    int                    commit_idx;
    bit                    fetch_ready;
    bit                    prefetch_ready;
  } stimulus_t;

  // What the rules make of one cycle's inputs, before any state moves
  typedef struct {
    int     held_count;
    bit     commit_fire;
    bit     frees;
    bit     override_cut;
    longint win_seq;
    int     keep;
    int     alloc_count;
    longint alloc_seq;
    bit     alloc_ready;
    bit     alloc_allowed;
  } plan_t;

  // Quiet inputs of one cycle
  function automatic stimulus_t idle_stimulus();
    stimulus_t v;
    v.rst_n = 1;
    v.alloc_valid = 0;
    v.alloc_restart = 0;
    v.alloc_start_hi = '0;
    v.alloc_pred = '0;
    v.alloc_ckpt = '0;
    v.alloc_ras_op = RAS_NONE;
    v.ckpt_rd_idx = 0;
    v.p2_write = 0;
    v.p2_idx = 0;
    v.p2_pred = '0;
    v.p2_meta = '0;
    v.p3_write = 0;
    v.p3_idx = 0;
    v.p3_pred = '0;
    v.final_set = 0;
    v.final_idx = 0;
    v.final_meta = '0;
    v.p4_write = 0;
    v.p4_idx = 0;
    v.p4_pred = '0;
    v.p4_final = 0;
    v.p4_final_meta = '0;
    v.loop_write = 0;
    v.loop_idx = 0;
    v.loop_ckpt = '0;
    v.final_rd_idx = 0;
    v.pd_info_valid = 0;
    v.pd_info_idx = 0;
    v.pd_info = '0;
    v.pd_info_cached = 0;
    v.redirect_idx = 0;
    v.win = '0;
    v.redirect = '0;
    v.pd_pred = '0;
    v.ras_op_write = 0;
    v.ras_op_idx = 0;
    v.ras_op = RAS_NONE;
    v.commit_valid = 0;
    v.commit_idx = 0;
    v.fetch_ready = 0;
    v.prefetch_ready = 0;
    return v;
  endfunction

  function automatic entry_t empty_entry();
    entry_t v;
    v.held = 0;
    v.uid = -1;
    v.alloc_cycle = 0;
    v.pred = '0;
    v.final_flag = 0;
    v.pd_valid = 0;
    v.pd_info = '0;
    v.cached = 0;
    v.restart = 0;
    v.start_hi = '0;
    v.ckpt = '0;
    v.ras_op = RAS_NONE;
    v.meta_valid = 0;
    v.meta = '0;
    v.final_meta_valid = 0;
    v.final_meta = '0;
    v.loop_valid = 0;
    v.loop_ckpt = '0;
    v.cut_over_write = 0;
    return v;
  endfunction

  class ftq_bench;

    virtual ftq_if vif;
    ftq_profile profile;
    int unsigned seed;
    string name;
    int cycles;
    int errors;
    int max_messages;
    bit verbose;
    longint unsigned cycle;

    // Reference queue, positions are sequence numbers and index = seq % RING
    entry_t entries[RING];
    longint head_seq;
    longint tail_seq;
    longint fetch_seq;
    longint prefetch_seq;
    bit     after_reset;
    bit     need_restart;
    bit     tail_open;
    longint last_alloc_seq;
    longint last_alloc_uid;
    longint p2_last_seq;
    longint p2_last_uid;
    longint p3_last_seq;
    longint p3_last_uid;
    longint p4_last_seq;
    longint p4_last_uid;
    longint next_uid;
    bit     last_cycle_redirect;
    bit     last_cycle_override;
    bit     last_cycle_p3;

    // Retire expected in the next cycle
    bit     retire_due;
    entry_t retire_entry;

    // Checkpoint read expected in the next cycle
    bit         ckpt_due;
    int         ckpt_due_idx;
    longint     ckpt_due_uid;
    ckpt_t      ckpt_due_value;
    bit         ckpt_due_loop_valid;
    loop_ckpt_t ckpt_due_loop;

    // Scoreboard of every block
    longint allocated;
    longint committed;
    longint flushed;
    int     status[longint];

    // Coverage
    int cover_cut[6][PARCELS];
    int cover_full;
    int cover_two_free_reject;
    int cover_last_entry;
    int cover_ready_low;
    int cover_bypass;
    int cover_commit_with_win;
    int cover_win_takes_head;
    int cover_empty_win;
    int cover_mid_reset;
    int cover_alloc_after_reset;
    int cover_p2_win;
    int cover_pd_win;
    int cover_prefetch;
    int cover_cut_over_p2;
    int cover_p3_win;
    int cover_p3_frees_two;
    int cover_p3_alloc;
    int cover_p3_bypass;
    int cover_p3_final_read;
    int cover_p4_win;
    int cover_p4_frees_three;
    int cover_p4_alloc;
    int cover_p4_bypass;
    int cover_p4_final_read;
    int cover_p4_after_p3;
    int cover_two_finals;
    int cover_retire_from_l2;
    int cover_loop_ckpt_reads;
    int cover_ras_op_slot;
    int cover_ras_op_pd;
    int cover_ras_op_replayed;
    int cover_ras_op_commit_write;
    int cover_override_youngest;
    int cover_override_older;
    int cover_override_alloc;
    int cover_override_reuse;
    int cover_override_bypass;
    int cover_override_commit;
    int cover_override_full;
    int cover_alloc_cancelled;
    int cover_override_after_redirect;
    int cover_redirect_after_override;
    int cover_ckpt_reads;
    int cover_ckpt_fresh;
    int cover_retire_pd;
    int cover_commit_cached;

    stimulus_t s;
    plan_t     p;

    function new(virtual ftq_if bus);
      vif = bus;
      profile = new();
      seed = 1;
      name = "ftq_unit";
      cycles = 50000;
      errors = 0;
      max_messages = 30;
      void'($value$plusargs("SEED=%d", seed));
      void'($value$plusargs("TEST=%s", name));
      void'($value$plusargs("CYCLES=%d", cycles));
      verbose = $test$plusargs("FTQ_TRACE");
      void'($urandom(seed));
      allocated = 0;
      committed = 0;
      flushed = 0;
      next_uid = 0;
      foreach (cover_cut[c, o]) cover_cut[c][o] = 0;
      cover_full = 0;
      cover_two_free_reject = 0;
      cover_last_entry = 0;
      cover_ready_low = 0;
      cover_bypass = 0;
      cover_commit_with_win = 0;
      cover_win_takes_head = 0;
      cover_empty_win = 0;
      cover_mid_reset = 0;
      cover_alloc_after_reset = 0;
      cover_p2_win = 0;
      cover_pd_win = 0;
      cover_prefetch = 0;
      cover_cut_over_p2 = 0;
      cover_p3_win = 0;
      cover_p3_frees_two = 0;
      cover_p3_alloc = 0;
      cover_p3_bypass = 0;
      cover_p3_final_read = 0;
      cover_p4_win = 0;
      cover_p4_frees_three = 0;
      cover_p4_alloc = 0;
      cover_p4_bypass = 0;
      cover_p4_final_read = 0;
      cover_p4_after_p3 = 0;
      cover_two_finals = 0;
      cover_retire_from_l2 = 0;
      cover_loop_ckpt_reads = 0;
      cover_ras_op_slot = 0;
      cover_ras_op_pd = 0;
      cover_ras_op_replayed = 0;
      cover_ras_op_commit_write = 0;
      cover_override_youngest = 0;
      cover_override_older = 0;
      cover_override_alloc = 0;
      cover_override_reuse = 0;
      cover_override_bypass = 0;
      cover_override_commit = 0;
      cover_override_full = 0;
      cover_alloc_cancelled = 0;
      cover_override_after_redirect = 0;
      cover_redirect_after_override = 0;
      cover_ckpt_reads = 0;
      cover_ckpt_fresh = 0;
      cover_retire_pd = 0;
      cover_commit_cached = 0;
      foreach (entries[i]) entries[i] = empty_entry();
      clear_queue(0);
    endfunction

    // Report and count, the run ends with $fatal so that every simulator runs to the end
    function void fail(string text);
      errors++;
      if (errors <= max_messages) $display("ERROR: ftq_tb cycle %0d: %s", cycle, text);
      else if (errors == max_messages + 1) $display("ERROR: ftq_tb: further failures counted only");
    endfunction

    // Ring helpers
    function automatic int idx_of(longint seq);
      return int'(seq % RING);
    endfunction

    function automatic int count();
      return int'(tail_seq - head_seq);
    endfunction

    // Sequence number of a held index
    function automatic longint seq_of(int idx);
      return head_seq + longint'(ftq_age(FTQ_IDX_W'(idx), FTQ_IDX_W'(idx_of(head_seq))));
    endfunction

    function automatic bit held(int idx);
      return entries[idx].held;
    endfunction

    function void clear_queue(longint base);
      foreach (entries[i]) entries[i].held = 0;
      head_seq = base;
      tail_seq = base;
      fetch_seq = base;
      prefetch_seq = base + 1;
      retire_due = 0;
      ckpt_due = 0;
      need_restart = 1;
      tail_open = 1;
      last_alloc_seq = -1;
      last_alloc_uid = -1;
      p2_last_seq = -1;
      p2_last_uid = -1;
      p3_last_seq = -1;
      p3_last_uid = -1;
      p4_last_seq = -1;
      p4_last_uid = -1;
      last_cycle_redirect = 0;
      last_cycle_override = 0;
      last_cycle_p3 = 0;
    endfunction

    // Move every pointer to the index the design shows for an empty queue
    function void resync_empty(int tail_idx);
      longint base;
      base = (tail_seq / RING + 1) * RING + tail_idx;
      head_seq = base;
      tail_seq = base;
      fetch_seq = base;
      prefetch_seq = base + 1;
    endfunction

    // Stimulus

    function automatic int pick_held();
      return idx_of(head_seq + longint'($urandom_range(count() - 1)));
    endfunction

    function automatic bit roll(int unsigned pct);
      return $urandom_range(99) < pct;
    endfunction

    // A held block that still sits at the given sequence number
    function automatic bit still_held(longint seq, longint uid);
      if (seq < head_seq || seq >= tail_seq) return 0;
      return entries[idx_of(seq)].uid == uid;
    endfunction

    function void choose_stimulus();
      int n;
      s = idle_stimulus();
      s.rst_n = 1;
      s.alloc_pred = random_pred();
      s.alloc_start_hi = VADDR_HI_W'($urandom);
      s.alloc_ckpt = random_ckpt();
      s.alloc_ras_op = ras_op_e'($urandom_range(2));
      s.p2_pred = random_pred();
      s.p2_meta = random_meta();
      s.pd_info = random_pd_info();
      s.pd_info_cached = 1'($urandom);
      s.pd_pred = random_pred();
      s.redirect = random_redirect();
      s.final_rd_idx = $urandom_range(RING - 1);
      s.ckpt_rd_idx = $urandom_range(RING - 1);
      s.redirect_idx = $urandom_range(RING - 1);
      s.fetch_ready = roll(profile.fetch_ready_pct);
      s.prefetch_ready = roll(profile.prefetch_ready_pct);
      n = count();

      // Name the youngest often so that a full queue holds off redirects
      if (n > 0) begin
        s.redirect_idx = roll(profile.youngest_pct) ? idx_of(tail_seq - 1) : pick_held();
        if (roll(70)) s.final_rd_idx = pick_held();
      end

      // Commit the head once fetch has taken it
      if (n > 0 && fetch_seq > head_seq && roll(profile.commit_pct)) begin
        s.commit_valid = 1;
        s.commit_idx = idx_of(head_seq);
      end

      // Winner of arbitration
      if (roll(profile.win_pct)) choose_win(n);

      // P1 offers a block, which an override lets in and any other winner cancels
      if (roll(profile.alloc_pct)) begin
        s.alloc_valid = 1;
        s.alloc_restart = need_restart;
        if (s.win.valid && s.win.src inside {RSRC_P2, RSRC_P3, RSRC_P4} && roll(90))
          s.alloc_restart = 1;
        if (after_reset) cover_alloc_after_reset++;
      end

      // Read back a checkpoint, often one just written or the winner's
      if (n > 0 && roll(profile.ckpt_held_pct)) s.ckpt_rd_idx = pick_held();
      if (still_held(last_alloc_seq, last_alloc_uid) && roll(30))
        s.ckpt_rd_idx = idx_of(last_alloc_seq);
      if (s.win.valid && n > 0 && roll(40)) s.ckpt_rd_idx = int'(s.win.ftq_idx);

      // P2 rewrite, mostly of the block allocated last cycle
      if (n > 0 && roll(profile.p2_pct)) begin
        int idx;
        idx = (still_held(last_alloc_seq, last_alloc_uid) && roll(80)) ?
            idx_of(last_alloc_seq) : pick_held();
        if (s.win.valid && s.win.src == RSRC_BACKEND && roll(10)) idx = int'(s.win.ftq_idx);
        if (p2_allowed(idx)) begin
          s.p2_write = 1;
          s.p2_idx = idx;
          s.p2_pred.start = entries[idx].pred.start;
        end
      end

      // P3 rewrite, mostly of the block that P2 rewrote last cycle
      if (n > 0 && roll(profile.p3_pct)) begin
        int idx;
        idx = (still_held(p2_last_seq, p2_last_uid) && roll(80)) ? idx_of(p2_last_seq) :
            pick_held();
        if (s.win.valid && s.win.src == RSRC_BACKEND && roll(10)) idx = int'(s.win.ftq_idx);
        if (held(s.final_rd_idx) && roll(20)) idx = s.final_rd_idx;
        if (p2_allowed(idx) && !(s.p2_write && s.p2_idx == idx)) begin
          s.p3_write = 1;
          s.p3_idx = idx;
          s.p3_pred = random_pred();
          s.p3_pred.start = entries[idx].pred.start;
        end
      end

      // P4 rewrite, mostly of the block that P3 rewrote last cycle, and its final mark
      if (n > 0 && roll(profile.p4_pct)) begin
        int idx;
        idx = (still_held(p3_last_seq, p3_last_uid) && roll(80)) ? idx_of(p3_last_seq) :
            pick_held();
        if (held(s.final_rd_idx) && roll(20)) idx = s.final_rd_idx;
        if (p2_allowed(idx) && !(s.p2_write && s.p2_idx == idx) &&
            !(s.p3_write && s.p3_idx == idx)) begin
          s.p4_write = 1;
          s.p4_idx = idx;
          s.p4_pred = random_pred();
          s.p4_pred.start = entries[idx].pred.start;
          if (!freed_by_override(idx) && roll(80)) begin
            s.p4_final = 1;
            s.p4_final_meta = random_final_meta();
          end
        end
      end

      // Tracker checkpoint, mostly of the block in P3
      if (n > 0 && roll(profile.p3_pct)) begin
        int idx;
        idx = s.p3_write ? s.p3_idx : pick_held();
        if (p2_allowed(idx)) begin
          s.loop_write = 1;
          s.loop_idx = idx;
          s.loop_ckpt = random_loop_ckpt();
        end
      end

      // Record a stack operation, mostly for the winner's block, sometimes the head as it commits
      if (n > 0 && roll(s.win.valid ? 80 : 10)) begin
        int idx;
        idx = pick_held();
        if (s.win.valid && s.win.src != RSRC_RESET && held(int'(s.win.ftq_idx)) && roll(80))
          idx = int'(s.win.ftq_idx);
        if (s.commit_valid && roll(20)) idx = s.commit_idx;
        if (!reused_by_override(idx)) begin
          s.ras_op_write = 1;
          s.ras_op_idx = idx;
          s.ras_op = ras_op_e'($urandom_range(2));
        end
      end

      // Final flags and predecode information
      if (n > 0 && roll(profile.final_pct)) begin
        int idx;
        idx = roll(30) ? s.final_rd_idx : pick_held();
        if (!freed_by_override(idx) && !(s.p4_final && s.p4_idx == idx)) begin
          s.final_set = 1;
          s.final_idx = idx;
          s.final_meta = random_final_meta();
          s.final_meta.from_l2 = 0;
        end
      end
      if (n > 0 && roll(profile.pd_pct)) begin
        int idx;
        idx = pick_held();
        if (!(s.commit_valid && idx == s.commit_idx) && !reused_by_override(idx)) begin
          s.pd_info_valid = 1;
          s.pd_info_idx = idx;
        end
      end
    endfunction

    // Drive no write to the entry that an override frees while P1 offers a block. The order
    // of that write and the allocation into the same entry is not defined.
    function automatic bit reused_by_override(int idx);
      longint win_seq;
      if (!(s.win.valid && s.win.src inside {RSRC_P2, RSRC_P3, RSRC_P4} && s.alloc_valid &&
            count() > 0))
        return 0;
      win_seq = seq_of(int'(s.win.ftq_idx));
      return win_seq + 1 < tail_seq && idx == idx_of(win_seq + 1);
    endfunction

    // The final mark never names a block that an override frees in the same cycle
    function automatic bit freed_by_override(int idx);
      if (!(s.win.valid && s.win.src inside {RSRC_P2, RSRC_P3, RSRC_P4} && count() > 0)) return 0;
      return held(idx) && seq_of(idx) > seq_of(int'(s.win.ftq_idx));
    endfunction

    // Avoid same-cycle writes whose outcome is left open
    function automatic bit p2_allowed(int idx);
      if (s.commit_valid && idx == s.commit_idx) return 0;
      if (s.win.valid && int'(s.win.ftq_idx) == idx && s.win.src == RSRC_PREDECODE) return 0;
      if (reused_by_override(idx)) return 0;
      return 1;
    endfunction

    function void choose_win(int n);
      int pick;
      int total;
      s.win = '0;
      s.win.valid = 1;
      s.win.target = random_pred().target;
      if (n == 0) begin
        s.win.src = roll(50) ? RSRC_RESET : RSRC_BACKEND;
        s.win.ftq_idx = FTQ_IDX_W'($urandom_range(RING - 1));
        s.redirect_idx = int'(s.win.ftq_idx);
        return;
      end
      s.win.ftq_idx = FTQ_IDX_W'(roll(profile.youngest_pct) ? idx_of(tail_seq - 1) : pick_held());
      total = profile.backend_weight + profile.predecode_weight + profile.p2_weight +
          profile.p3_weight + profile.p4_weight;
      pick = $urandom_range(total - 1);
      if (pick < profile.backend_weight) begin
        s.win.src = RSRC_BACKEND;
        s.redirect_idx = int'(s.win.ftq_idx);
        s.redirect.ftq_idx = s.win.ftq_idx;
        s.redirect.cause = redirect_cause_e'($urandom_range(5));
        s.redirect.offset = OFFSET_W'($urandom_range(PARCELS - 1));
        s.redirect.target = s.win.target;

        // A full queue holds off a redirect that names its youngest block
        if (!expected_redirect_ready(s.redirect_idx)) s.win = '0;
      end else if (pick < profile.backend_weight + profile.predecode_weight) begin
        s.win.src = RSRC_PREDECODE;
        s.pd_pred.start = entries[s.win.ftq_idx].pred.start;
      end else if (pick < profile.backend_weight + profile.predecode_weight + profile.p2_weight) begin
        longint named;

        // An override names the youngest block or the one before it, often the one
        // that P2 rewrote in the cycle before
        s.win.src = RSRC_P2;
        named = tail_seq - 1;
        if (n >= 2 && roll(profile.older_override_pct)) named = tail_seq - 2;
        if (still_held(p2_last_seq, p2_last_uid) && p2_last_seq >= tail_seq - 2 && roll(50))
          named = p2_last_seq;
        s.win.ftq_idx = FTQ_IDX_W'(idx_of(named));
      end else if (pick < total - profile.p4_weight) begin
        longint named;

        // A P3 override names one of the three youngest blocks, often the one that
        // P3 rewrote in the cycle before
        s.win.src = RSRC_P3;
        named = tail_seq - 1 - longint'($urandom_range(n >= 3 ? 2 : n - 1));
        if (still_held(p3_last_seq, p3_last_uid) && p3_last_seq >= tail_seq - 3 && roll(50))
          named = p3_last_seq;
        s.win.ftq_idx = FTQ_IDX_W'(idx_of(named));
      end else begin
        longint named;

        // A P4 override names one of the four youngest blocks, often the one that
        // P4 rewrote in the cycle before
        s.win.src = RSRC_P4;
        named = tail_seq - 1 - longint'($urandom_range(n >= 4 ? 3 : n - 1));
        if (still_held(p4_last_seq, p4_last_uid) && p4_last_seq >= tail_seq - 4 && roll(50))
          named = p4_last_seq;
        s.win.ftq_idx = FTQ_IDX_W'(idx_of(named));
      end
    endfunction

    function automatic bit expected_redirect_ready(int idx);
      return !(count() == RING && idx == idx_of(tail_seq - 1));
    endfunction

    function void drive();
      vif.rst_n <= s.rst_n;
      vif.alloc_valid <= s.alloc_valid;
      vif.alloc_restart <= s.alloc_restart;
      vif.alloc_start_hi <= s.alloc_start_hi;
      vif.alloc_pred <= s.alloc_pred;
      vif.alloc_ckpt <= s.alloc_ckpt;
      vif.alloc_ras_op <= s.alloc_ras_op;
      vif.ckpt_rd_idx <= FTQ_IDX_W'(s.ckpt_rd_idx);
      vif.p2_write <= s.p2_write;
      vif.p2_idx <= FTQ_IDX_W'(s.p2_idx);
      vif.p2_pred <= s.p2_pred;
      vif.p2_meta <= s.p2_meta;
      vif.p3_write <= s.p3_write;
      vif.p3_idx <= FTQ_IDX_W'(s.p3_idx);
      vif.p3_pred <= s.p3_pred;
      vif.final_set <= s.final_set;
      vif.final_idx <= FTQ_IDX_W'(s.final_idx);
      vif.final_meta <= s.final_meta;
      vif.p4_write <= s.p4_write;
      vif.p4_idx <= FTQ_IDX_W'(s.p4_idx);
      vif.p4_pred <= s.p4_pred;
      vif.p4_final <= s.p4_final;
      vif.p4_final_meta <= s.p4_final_meta;
      vif.loop_write <= s.loop_write;
      vif.loop_idx <= FTQ_IDX_W'(s.loop_idx);
      vif.loop_ckpt <= s.loop_ckpt;
      vif.final_rd_idx <= FTQ_IDX_W'(s.final_rd_idx);
      vif.pd_info_valid <= s.pd_info_valid;
      vif.pd_info_idx <= FTQ_IDX_W'(s.pd_info_idx);
      vif.pd_info <= s.pd_info;
      vif.pd_info_cached <= s.pd_info_cached;
      vif.redirect_idx <= FTQ_IDX_W'(s.redirect_idx);
      vif.win <= s.win;
      vif.redirect <= s.redirect;
      vif.pd_pred <= s.pd_pred;
      vif.ras_op_write <= s.ras_op_write;
      vif.ras_op_idx <= FTQ_IDX_W'(s.ras_op_idx);
      vif.ras_op <= s.ras_op;
      vif.commit_valid <= s.commit_valid;
      vif.commit_idx <= FTQ_IDX_W'(s.commit_idx);
      vif.fetch_req_ready <= s.fetch_ready;
      vif.prefetch_req_ready <= s.prefetch_ready;
    endfunction

    // Expected outputs and the model's end of cycle

    // Apply the rules of the queue to this cycle's inputs
    function void plan_cycle();
      int n;
      n = count();
      p.held_count = n;
      p.commit_fire = s.commit_valid && n > 0 && s.commit_idx == idx_of(head_seq);
      p.frees = 0;
      p.override_cut = 0;
      p.win_seq = 0;
      p.keep = n;
      if (s.win.valid && n > 0 && s.win.src != RSRC_RESET) begin
        p.win_seq = seq_of(int'(s.win.ftq_idx));
        p.frees = 1;
        p.override_cut = s.win.src inside {RSRC_P2, RSRC_P3, RSRC_P4};
        p.keep = int'(p.win_seq - head_seq) + 1;
        if (s.win.src == RSRC_BACKEND && s.redirect.offset == 0 &&
            !(s.redirect.cause inside {CAUSE_MISPREDICT, CAUSE_FENCE_I, CAUSE_SFENCE_VMA}))
          p.keep--;
      end

      // An override lets P1's block in after its cut, other winners cancel it
      p.alloc_count = p.override_cut ? p.keep : n;
      p.alloc_seq = head_seq + p.alloc_count;
      p.alloc_ready = (RING - p.alloc_count >= 2) || (s.alloc_restart && RING - p.alloc_count >= 1);
      p.alloc_allowed = !s.win.valid || p.override_cut;
    endfunction

    bit     fetch_expected;
    bit     prefetch_expected;
    longint fetch_after_cut;

    function void check_fetch_request();
      bit expect_valid;
      bit bypass;
      fetch_req_t expected;
      bit dont_care;

      // An override moves the fetch pointer back before the bypass is decided
      fetch_after_cut = fetch_seq;
      if (p.override_cut && fetch_after_cut > p.alloc_seq) fetch_after_cut = p.alloc_seq;
      bypass = 0;
      dont_care = 0;
      expect_valid = fetch_after_cut < p.alloc_seq;
      // Bypass the block that P1 allocates, also the new block of an override
      if (!expect_valid && fetch_after_cut == p.alloc_seq && s.alloc_valid && vif.alloc_ready) begin
        expect_valid = 1;
        bypass = 1;
      end

      // A request that another winner frees may drop in the same cycle
      if (expect_valid && !bypass && !p.override_cut && fetch_after_cut >= head_seq + p.keep)
        dont_care = 1;
      fetch_expected = expect_valid && !dont_care;
      if (dont_care) return;
      if (vif.fetch_req_valid != expect_valid) begin
        fail($sformatf("fetch_req_valid %0d, expected %0d (fetch at seq %0d idx %0d, %0d held%s%s)",
                       vif.fetch_req_valid, expect_valid, fetch_after_cut,
                       idx_of(fetch_after_cut), count(), p.override_cut ? ", override" : "",
                       bypass ? ", bypass" : ""));
        return;
      end
      if (!expect_valid) return;
      if (bypass) begin
        expected.ftq_idx = FTQ_IDX_W'(idx_of(p.alloc_seq));
        expected.start = s.alloc_pred.start;
        expected.start_hi = s.alloc_start_hi;
        expected.restart = s.alloc_restart;
      end else begin
        entry_t e;
        e = entries[idx_of(fetch_after_cut)];
        expected.ftq_idx = FTQ_IDX_W'(idx_of(fetch_after_cut));
        expected.start = e.pred.start;
        expected.start_hi = e.start_hi;
        expected.restart = e.restart;
      end
      if (vif.fetch_req != expected)
        fail($sformatf("fetch_req idx %0d start %h hi %h restart %0d, expected idx %0d start %h hi %h restart %0d%s%s",
                       vif.fetch_req.ftq_idx, vif.fetch_req.start, vif.fetch_req.start_hi,
                       vif.fetch_req.restart, expected.ftq_idx, expected.start,
                       expected.start_hi, expected.restart, bypass ? " (bypass)" : "",
                       p.override_cut ? " (override)" : ""));
      if (bypass && s.fetch_ready) begin
        cover_bypass++;
        if (p.override_cut) cover_override_bypass++;
        if (p.override_cut && s.win.src == RSRC_P3) cover_p3_bypass++;
        if (p.override_cut && s.win.src == RSRC_P4) cover_p4_bypass++;
      end
    endfunction

    // Prefetch offers blocks already held, younger than the fetch pointer, each once
    function void check_prefetch_request();
      bit expect_valid;
      longint seq;
      seq = prefetch_seq;
      expect_valid = seq > fetch_seq && seq < tail_seq;
      prefetch_expected = 0;
      if (expect_valid && seq >= head_seq + p.keep) return;
      prefetch_expected = expect_valid;
      if (vif.prefetch_req_valid != expect_valid) begin
        fail($sformatf("prefetch_req_valid %0d, expected %0d (prefetch seq %0d, fetch seq %0d, tail seq %0d)",
                       vif.prefetch_req_valid, expect_valid, seq, fetch_seq, tail_seq));
        return;
      end
      if (!expect_valid) return;
      if (vif.prefetch_req.ftq_idx != FTQ_IDX_W'(idx_of(seq)) ||
          vif.prefetch_req.start != entries[idx_of(seq)].pred.start)
        fail($sformatf("prefetch_req idx %0d start %h, expected idx %0d start %h",
                       vif.prefetch_req.ftq_idx, vif.prefetch_req.start, idx_of(seq),
                       entries[idx_of(seq)].pred.start));
    endfunction

    function void check_outputs();
      int n;
      bit [FTQ_ENTRIES-1:0] held_mask;
      bit ready;
      n = p.held_count;

      // Queue state
      held_mask = '0;
      foreach (entries[i]) held_mask[i] = entries[i].held;
      if (vif.count != (FTQ_IDX_W + 1)'(n)) fail($sformatf("count %0d, expected %0d", vif.count, n));
      if (vif.held != held_mask) fail($sformatf("held %h, expected %h", vif.held, held_mask));
      if (n > 0 && vif.head != FTQ_IDX_W'(idx_of(head_seq)))
        fail($sformatf("head %0d, expected %0d", vif.head, idx_of(head_seq)));
      if (vif.alloc_idx != FTQ_IDX_W'(idx_of(p.alloc_seq)))
        fail($sformatf("alloc_idx %0d, expected %0d (%0d held, winner %0d %s idx %0d)",
                       vif.alloc_idx, idx_of(p.alloc_seq), n, s.win.valid, s.win.src.name(),
                       s.win.ftq_idx));

      // Allocation needs two free entries, one for a restart, counted after an override's cut
      if (vif.alloc_ready != p.alloc_ready)
        fail($sformatf("alloc_ready %0d with %0d held (%0d after the cut) and restart %0d, expected %0d",
                       vif.alloc_ready, n, p.alloc_count, s.alloc_restart, p.alloc_ready));
      if (s.alloc_valid && !p.alloc_ready && p.alloc_count == RING - 1) cover_two_free_reject++;
      if (s.alloc_valid && p.alloc_ready && p.alloc_count == RING - 1) cover_last_entry++;
      if (n == RING) cover_full++;

      // Redirect handshake
      ready = expected_redirect_ready(s.redirect_idx);
      if (vif.redirect_ready != ready)
        fail($sformatf("redirect_ready %0d naming idx %0d with %0d held, expected %0d",
                       vif.redirect_ready, s.redirect_idx, n, ready));
      if (!ready) cover_ready_low++;

      // Prediction of the entry the redirect port names, for its history repair
      if (held(s.redirect_idx) && !entries[s.redirect_idx].cut_over_write &&
          vif.redirect_pred != entries[s.redirect_idx].pred)
        fail($sformatf("redirect_pred of idx %0d start %h end %0d, expected start %h end %0d",
                       s.redirect_idx, vif.redirect_pred.start, vif.redirect_pred.end_offset,
                       entries[s.redirect_idx].pred.start, entries[s.redirect_idx].pred.end_offset));

      // Stack operation at the redirect's offset, from the slots, else from predecode
      if (held(s.redirect_idx) && !entries[s.redirect_idx].cut_over_write) begin
        ras_op_e expected_op;
        expected_op = expected_ras_op(entries[s.redirect_idx], s.redirect.offset);
        if (vif.redirect_ras_op != expected_op)
          fail($sformatf("redirect_ras_op %s for idx %0d offset %0d, expected %s",
                         vif.redirect_ras_op.name(), s.redirect_idx, s.redirect.offset,
                         expected_op.name()));
      end

      // Readback of a prediction
      if (vif.final_rd.valid != held(s.final_rd_idx))
        fail($sformatf("final_rd.valid %0d for idx %0d, expected %0d", vif.final_rd.valid,
                       s.final_rd_idx, held(s.final_rd_idx)));
      else if (held(s.final_rd_idx)) begin
        entry_t e;
        bit final_flag;
        e = entries[s.final_rd_idx];

        // P3 and P4 reach the read in their own cycle
        if (s.p4_write && s.p4_idx == s.final_rd_idx) begin
          e.pred = s.p4_pred;
          e.cut_over_write = 0;
          cover_p4_final_read++;
        end else if (s.p3_write && s.p3_idx == s.final_rd_idx) begin
          e.pred = s.p3_pred;
          e.cut_over_write = 0;
          cover_p3_final_read++;
        end
        final_flag = e.final_flag || (s.final_set && s.final_idx == s.final_rd_idx) ||
                     (s.p4_final && s.p4_idx == s.final_rd_idx);
        if (e.cut_over_write ? (vif.final_rd.pred.end_offset != e.pred.end_offset ||
                             vif.final_rd.pred.taken != e.pred.taken ||
                             vif.final_rd.pred.target != e.pred.target) :
                            vif.final_rd.pred != e.pred)
          fail($sformatf("final_rd.pred of idx %0d start %h end %0d taken %0d target %h, expected start %h end %0d taken %0d target %h",
                         s.final_rd_idx, vif.final_rd.pred.start, vif.final_rd.pred.end_offset,
                         vif.final_rd.pred.taken, vif.final_rd.pred.target, e.pred.start,
                         e.pred.end_offset, e.pred.taken, e.pred.target));
        if (vif.final_rd.final_pred != final_flag)
          fail($sformatf("final_rd.final_pred %0d for idx %0d, expected %0d",
                         vif.final_rd.final_pred, s.final_rd_idx, final_flag));
      end

      // Winner and commit
      if (vif.keep != (FTQ_IDX_W + 1)'(p.keep))
        fail($sformatf("keep %0d, expected %0d (%0d held, winner %s idx %0d cause %s offset %0d, commit %0d)",
                       vif.keep, p.keep, n, s.win.src.name(), s.win.ftq_idx, s.redirect.cause.name(),
                       s.redirect.offset, s.commit_valid));
      if (vif.commit_fire != p.commit_fire)
        fail($sformatf("commit_fire %0d, expected %0d", vif.commit_fire, p.commit_fire));
      if (vif.commit_cached != (p.commit_fire && entries[idx_of(head_seq)].cached))
        fail($sformatf("commit_cached %0d, expected %0d", vif.commit_cached,
                       p.commit_fire && entries[idx_of(head_seq)].cached));
      if (vif.commit_cached) cover_commit_cached++;

      check_fetch_request();
      check_prefetch_request();
      check_retire();
      check_ckpt();
    endfunction

    // Operation of the branch ending at an offset, from the slots, else from the call and
    // return masks of predecode, which both mark a swap
    function automatic ras_op_e expected_ras_op(entry_t e, logic [OFFSET_W-1:0] offset);
      br_kind_e kind;
      bit found;
      kind = BR_NONE;
      found = 0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (!found && e.pred.slots[slot].valid && e.pred.slots[slot].offset == offset) begin
          kind = e.pred.slots[slot].kind;
          found = 1;
        end
      end
      if (!found && e.pd_valid) begin
        if (e.pd_info.call_end[offset] && e.pd_info.ret_end[offset]) kind = BR_SWAP;
        else if (e.pd_info.call_end[offset]) kind = BR_CALL;
        else if (e.pd_info.ret_end[offset]) kind = BR_RET;
        if (kind != BR_NONE) cover_ras_op_pd++;
      end else if (found) begin
        cover_ras_op_slot++;
      end
      case (kind)
        BR_CALL, BR_ICALL: return RAS_PUSH;
        BR_RET: return RAS_POP;
        BR_SWAP: return RAS_SWAP;
        default: return RAS_NONE;
      endcase
    endfunction

    // Registered retire of last cycle's commit
    function void check_retire();
      if (vif.retire_valid != retire_due) begin
        fail($sformatf("retire_valid %0d, expected %0d", vif.retire_valid, retire_due));
        return;
      end
      if (!retire_due) return;
      if (vif.retire.start != retire_entry.pred.start)
        fail($sformatf("retire start %h, expected %h (block %0d)", vif.retire.start,
                       retire_entry.pred.start, retire_entry.uid));
      if (!retire_entry.cut_over_write && vif.retire.slots !== retire_entry.pred.slots)
        fail($sformatf("retire slots %h, expected %h (block %0d)", vif.retire.slots,
                       retire_entry.pred.slots, retire_entry.uid));
      if (vif.retire.pd_valid != retire_entry.pd_valid)
        fail($sformatf("retire pd_valid %0d, expected %0d (block %0d)", vif.retire.pd_valid,
                       retire_entry.pd_valid, retire_entry.uid));
      else if (retire_entry.pd_valid && vif.retire.pd_info !== retire_entry.pd_info)
        fail($sformatf("retire pd_info of block %0d differs", retire_entry.uid));
      if (retire_entry.pd_valid) cover_retire_pd++;
      if (retire_entry.meta_valid && vif.retire.meta !== retire_entry.meta)
        fail($sformatf("retire meta of block %0d differs", retire_entry.uid));

      // Final slots and the L2 entry of a block made final from the L2
      if (vif.retire.final_meta.from_l2 != retire_entry.final_meta.from_l2)
        fail($sformatf("retire from_l2 %0d of block %0d, expected %0d",
                       vif.retire.final_meta.from_l2, retire_entry.uid,
                       retire_entry.final_meta.from_l2));
      else if (retire_entry.final_meta_valid &&
               vif.retire.final_meta.slots !== retire_entry.final_meta.slots)
        fail($sformatf("retire final slots of block %0d differ", retire_entry.uid));
      else if (retire_entry.final_meta.from_l2) begin
        cover_retire_from_l2++;
        if (vif.retire.final_meta.l2_entry !== retire_entry.final_meta.l2_entry)
          fail($sformatf("retire L2 entry of block %0d differs", retire_entry.uid));
      end else if (vif.retire.final_meta.l2_entry != '0)
        fail($sformatf("retire L2 entry of block %0d is not zero without from_l2",
                       retire_entry.uid));
      if (vif.retire.ras_op != retire_entry.ras_op)
        fail($sformatf("retire ras_op %s of block %0d, expected %s", vif.retire.ras_op.name(),
                       retire_entry.uid, retire_entry.ras_op.name()));
      else if (retire_entry.ras_op != RAS_NONE) cover_ras_op_replayed++;
    endfunction

    // Registered checkpoint read of last cycle's index
    function void check_ckpt();
      if (!ckpt_due) return;
      cover_ckpt_reads++;
      if (ckpt_due_loop_valid) begin
        cover_loop_ckpt_reads++;
        if (vif.loop_ckpt_rd !== ckpt_due_loop)
          fail($sformatf("loop_ckpt_rd for idx %0d (block %0d) ptr %0d, expected ptr %0d",
                         ckpt_due_idx, ckpt_due_uid, vif.loop_ckpt_rd.ptr, ckpt_due_loop.ptr));
      end
      if (vif.ckpt_rd !== ckpt_due_value)
        fail($sformatf("ckpt_rd for idx %0d (block %0d) head %h path %h nseq %0d, expected head %h path %h nseq %0d",
                       ckpt_due_idx, ckpt_due_uid, vif.ckpt_rd.hist.head, vif.ckpt_rd.hist.path,
                       vif.ckpt_rd.ras.nseq, ckpt_due_value.hist.head, ckpt_due_value.hist.path,
                       ckpt_due_value.ras.nseq));
    endfunction

    // Apply the cycle to the reference queue
    function void update();
      bit alloc_fire;
      bit fetch_fire;

      // Transfers follow the design's valid, so that one wrong request is reported once
      alloc_fire = s.alloc_valid && vif.alloc_ready && p.alloc_allowed;
      fetch_fire = fetch_expected && s.fetch_ready && vif.fetch_req_valid;
      retire_due = 0;

      // Only a held entry that no allocation rewrites in this cycle reads back defined
      ckpt_due = held(s.ckpt_rd_idx) && !(alloc_fire && s.ckpt_rd_idx == idx_of(p.alloc_seq));
      if (ckpt_due) begin
        ckpt_due_idx = s.ckpt_rd_idx;
        ckpt_due_uid = entries[s.ckpt_rd_idx].uid;
        ckpt_due_value = entries[s.ckpt_rd_idx].ckpt;
        ckpt_due_loop_valid = entries[s.ckpt_rd_idx].loop_valid;
        ckpt_due_loop = entries[s.ckpt_rd_idx].loop_ckpt;
        if (entries[s.ckpt_rd_idx].alloc_cycle + 1 == cycle) cover_ckpt_fresh++;
      end

      // Writes to held entries
      p2_last_seq = -1;
      if (s.p2_write && held(s.p2_idx)) begin
        entries[s.p2_idx].pred = s.p2_pred;
        entries[s.p2_idx].meta = s.p2_meta;
        entries[s.p2_idx].meta_valid = 1;
        entries[s.p2_idx].cut_over_write = 0;
        p2_last_seq = seq_of(s.p2_idx);
        p2_last_uid = entries[s.p2_idx].uid;
      end
      p3_last_seq = -1;
      if (s.p3_write && held(s.p3_idx)) begin
        entries[s.p3_idx].pred = s.p3_pred;
        entries[s.p3_idx].cut_over_write = 0;
        p3_last_seq = seq_of(s.p3_idx);
        p3_last_uid = entries[s.p3_idx].uid;
      end
      p4_last_seq = -1;
      if (s.p4_write && held(s.p4_idx)) begin
        entries[s.p4_idx].pred = s.p4_pred;
        entries[s.p4_idx].cut_over_write = 0;
        p4_last_seq = seq_of(s.p4_idx);
        p4_last_uid = entries[s.p4_idx].uid;
      end
      if (s.final_set && held(s.final_idx)) begin
        entries[s.final_idx].final_flag = 1;
        entries[s.final_idx].final_meta_valid = 1;
        entries[s.final_idx].final_meta = s.final_meta;
        entries[s.final_idx].final_meta.l2_entry = '0;
      end
      if (s.p4_final && held(s.p4_idx)) begin
        entries[s.p4_idx].final_flag = 1;
        entries[s.p4_idx].final_meta_valid = 1;
        entries[s.p4_idx].final_meta = s.p4_final_meta;
        if (!s.p4_final_meta.from_l2) entries[s.p4_idx].final_meta.l2_entry = '0;
        if (s.final_set && held(s.final_idx)) cover_two_finals++;
      end
      if (s.loop_write && held(s.loop_idx)) begin
        entries[s.loop_idx].loop_valid = 1;
        entries[s.loop_idx].loop_ckpt = s.loop_ckpt;
      end
      if (s.ras_op_write && held(s.ras_op_idx)) begin
        entries[s.ras_op_idx].ras_op = s.ras_op;
        if (p.commit_fire && s.ras_op_idx == idx_of(head_seq)) cover_ras_op_commit_write++;
      end
      if (s.pd_info_valid && held(s.pd_info_idx)) begin
        entries[s.pd_info_idx].pd_valid = 1;
        entries[s.pd_info_idx].pd_info = s.pd_info;
        entries[s.pd_info_idx].cached = s.pd_info_cached;
      end

      // Fetch and prefetch transfers
      fetch_seq = fetch_after_cut;
      if (fetch_fire) fetch_seq++;
      if (prefetch_expected && s.prefetch_ready && vif.prefetch_req_valid) begin
        prefetch_seq++;
        cover_prefetch++;
      end

      // Winner cuts its block and frees the younger ones
      if (s.win.valid && p.held_count == 0) cover_empty_win++;
      if (s.win.valid && !p.alloc_allowed && s.alloc_valid && vif.alloc_ready)
        cover_alloc_cancelled++;
      if (p.frees) begin
        int w;
        w = int'(s.win.ftq_idx);
        case (s.win.src)
          RSRC_BACKEND: begin
            cover_cut[s.redirect.cause][s.redirect.offset]++;

            // Only the cut's fields are defined when P2 or P3 writes the same entry
            if ((s.p2_write && s.p2_idx == w) || (s.p3_write && s.p3_idx == w) ||
                (s.p4_write && s.p4_idx == w)) begin
              entries[w].cut_over_write = 1;
              cover_cut_over_p2++;
            end
            if (s.redirect.cause inside {CAUSE_MISPREDICT, CAUSE_FENCE_I, CAUSE_SFENCE_VMA}) begin
              entries[w].pred.end_offset = s.redirect.offset;
              entries[w].pred.taken = s.redirect.taken;
              entries[w].pred.target = s.redirect.target;
            end else if (s.redirect.offset != 0) begin
              entries[w].pred.end_offset = s.redirect.offset - 1'b1;
              entries[w].pred.taken = 0;
              entries[w].pred.target = entries[w].pred.start +
                                       {{(VADDR_W - OFFSET_W - 1) {1'b0}}, s.redirect.offset, 1'b0};
            end
          end
          RSRC_PREDECODE: begin
            entries[w].pred = s.pd_pred;
            entries[w].cut_over_write = 0;
            cover_pd_win++;
          end
          RSRC_P2: begin
            cover_p2_win++;
            if (p.win_seq == tail_seq - 1) cover_override_youngest++;
            else cover_override_older++;
            if (alloc_fire) cover_override_alloc++;
            if (alloc_fire && p.win_seq == tail_seq - 2) cover_override_reuse++;
            if (p.commit_fire) cover_override_commit++;
            if (p.held_count == RING) cover_override_full++;
          end
          RSRC_P3: begin
            cover_p3_win++;
            if (p.win_seq == tail_seq - 3) cover_p3_frees_two++;
            if (alloc_fire) cover_p3_alloc++;
            if (p.commit_fire) cover_override_commit++;
            if (p.held_count == RING) cover_override_full++;
          end
          RSRC_P4: begin
            cover_p4_win++;
            if (p.win_seq == tail_seq - 4) cover_p4_frees_three++;
            if (alloc_fire) cover_p4_alloc++;
            if (last_cycle_p3) cover_p4_after_p3++;
            if (p.commit_fire) cover_override_commit++;
            if (p.held_count == RING) cover_override_full++;
          end
          default: ;
        endcase
        if (p.override_cut && last_cycle_redirect) cover_override_after_redirect++;
        if (!p.override_cut && last_cycle_override) cover_redirect_after_override++;
        if (p.commit_fire) cover_commit_with_win++;
        if (p.commit_fire && p.keep == 0) cover_win_takes_head++;
        for (longint q = head_seq + p.keep; q < tail_seq; q++) begin
          if (q == head_seq && p.commit_fire) continue;
          entries[idx_of(q)].held = 0;
          retire_block(entries[idx_of(q)].uid, 0);
        end
        tail_seq = head_seq + p.keep;
        if (p.commit_fire && p.keep == 0) tail_seq = head_seq + 1;
      end

      // Commit frees the head
      if (p.commit_fire) begin
        retire_due = 1;
        retire_entry = entries[idx_of(head_seq)];
        entries[idx_of(head_seq)].held = 0;
        retire_block(retire_entry.uid, 1);
        head_seq++;
      end

      // Allocation at the tail, after an override's cut
      if (alloc_fire) begin
        entry_t e;
        if (tail_seq != p.alloc_seq)
          fail($sformatf("model: allocation at seq %0d, planned %0d", tail_seq, p.alloc_seq));
        e = empty_entry();
        e.held = 1;
        e.uid = next_uid++;
        e.alloc_cycle = cycle;
        e.pred = s.alloc_pred;
        e.restart = s.alloc_restart;
        e.start_hi = s.alloc_start_hi;
        e.ckpt = s.alloc_ckpt;
        e.ras_op = s.alloc_ras_op;
        entries[idx_of(tail_seq)] = e;
        status[e.uid] = 1;
        allocated++;
        last_alloc_seq = tail_seq;
        last_alloc_uid = e.uid;
        tail_seq++;
        need_restart = 0;
        tail_open = 0;
      end

      last_cycle_override = p.override_cut;
      last_cycle_p3 = p.override_cut && s.win.src == RSRC_P3;
      last_cycle_redirect = p.frees && !p.override_cut;

      // Pointers fall back after a winner
      if (s.win.valid) begin
        if (!(p.override_cut && alloc_fire)) need_restart = 1;
        if (fetch_seq > tail_seq) fetch_seq = tail_seq;
        prefetch_seq = fetch_seq + 1;
      end
      if (fetch_seq < head_seq) fetch_seq = head_seq;
      if (prefetch_seq <= fetch_seq) prefetch_seq = fetch_seq + 1;
      after_reset = 0;
    endfunction

    // Every block leaves exactly once
    function void retire_block(longint uid, bit by_commit);
      if (!status.exists(uid) || status[uid] != 1) begin
        fail($sformatf("block %0d leaves twice or was never allocated", uid));
        return;
      end
      if (by_commit) committed++;
      else flushed++;
      status.delete(uid);
    endfunction

    // Reset checks
    function void check_in_reset();
      if (vif.fetch_req_valid) fail("fetch_req_valid high in reset");
      if (vif.prefetch_req_valid) fail("prefetch_req_valid high in reset");
      if (vif.retire_valid) fail("retire_valid high in reset");
      if (vif.redirect_ready) fail("redirect_ready high in reset");
      if (vif.commit_fire) fail("commit_fire high in reset");
      if (vif.count != '0) fail($sformatf("count %0d in reset", vif.count));
      if (vif.held != '0) fail("held bits set in reset");
    endfunction

    function void flush_for_reset();
      for (longint q = head_seq; q < tail_seq; q++) retire_block(entries[idx_of(q)].uid, 0);
      clear_queue(tail_seq);
    endfunction

    task reset_phase(int length);
      s = idle_stimulus();
      s.rst_n = 0;
      drive();
      vif.rst_n <= 1'b0;
      flush_for_reset();
      for (int i = 0; i < length; i++) begin
        #4;
        check_in_reset();
        @(posedge vif.clk);
        cycle++;
        #2;
      end
      after_reset = 1;
      need_restart = 1;
    endtask

    task run();
      int phase_length;
      $display("ftq_tb: test %s seed %0d, %0d cycles", name, seed, cycles);
      cycle = 0;
      s = idle_stimulus();
      s.rst_n = 0;
      drive();
      @(posedge vif.clk);
      #2;
      reset_phase(3);
      phase_length = 0;
      while (cycle < longint'(cycles)) begin
        if (phase_length == 0) begin
          if (!profile.randomize()) fail("profile randomize failed");
          phase_length = 200 + $urandom_range(800);
          $display("ftq_tb: cycle %0d, %0d held, phase %s", cycle, count(), profile.describe());
        end
        phase_length--;

        // Reset in the middle of traffic now and then
        if (count() > 0 && $urandom_range(999) < profile.reset_permille) begin
          cover_mid_reset++;
          reset_phase(1 + $urandom_range(2));
          continue;
        end

        // Drive after the edge, check before the next one
        choose_stimulus();
        drive();
        #4;

        // Reset leaves the ring position to the design
        if (count() == 0 && tail_open) resync_empty(int'(vif.alloc_idx));
        plan_cycle();
        if (verbose)
          $display("ftq_trace %0d held %0d head %0d fetch %0d prefetch %0d | alloc %0d/%0d win %0d %s %0d commit %0d fetch_rdy %0d pf_rdy %0d ckpt_rd %0d | dut fetch %0d:%0d pf %0d:%0d",
                   cycle, count(), idx_of(head_seq), idx_of(fetch_seq), idx_of(prefetch_seq),
                   s.alloc_valid, vif.alloc_ready, s.win.valid, s.win.src.name(), s.win.ftq_idx,
                   s.commit_valid, s.fetch_ready, s.prefetch_ready, s.ckpt_rd_idx,
                   vif.fetch_req_valid, vif.fetch_req.ftq_idx, vif.prefetch_req_valid,
                   vif.prefetch_req.ftq_idx);
        check_outputs();
        update();
        @(posedge vif.clk);
        cycle++;
        #2;
      end
      finish();
    endtask

    function void finish();
      int missing;
      int held_now;
      held_now = count();
      $display("ftq_tb: %0d blocks allocated, %0d committed, %0d flushed, %0d held", allocated,
               committed, flushed, held_now);
      if (allocated != committed + flushed + held_now)
        fail($sformatf("%0d blocks allocated, but %0d committed, %0d flushed and %0d held",
                       allocated, committed, flushed, held_now));

      // Required coverage
      missing = 0;
      foreach (cover_cut[c, o]) if (cover_cut[c][o] == 0) missing++;
      $display("ftq_tb: cover back-end cuts, %0d of %0d cause and offset pairs hit", 96 - missing, 96);
      $display("ftq_tb: cover full %0d, two-free rejects %0d, last entry %0d, ready low %0d",
               cover_full, cover_two_free_reject, cover_last_entry, cover_ready_low);
      $display("ftq_tb: cover bypass %0d, commit with winner %0d, winner at head %0d, empty winner %0d, cancelled allocations %0d",
               cover_bypass, cover_commit_with_win, cover_win_takes_head, cover_empty_win,
               cover_alloc_cancelled);
      $display("ftq_tb: cover P2 winners %0d, predecode winners %0d, prefetches %0d, resets %0d, alloc after reset %0d, cut over P2 write %0d",
               cover_p2_win, cover_pd_win, cover_prefetch, cover_mid_reset, cover_alloc_after_reset,
               cover_cut_over_p2);
      $display("ftq_tb: cover overrides of the youngest %0d, of the one before %0d, with allocation %0d, reusing the freed entry %0d, bypassed %0d, with commit %0d, full %0d",
               cover_override_youngest, cover_override_older, cover_override_alloc,
               cover_override_reuse, cover_override_bypass, cover_override_commit,
               cover_override_full);
      $display("ftq_tb: cover P3 winners %0d, freeing two %0d, with allocation %0d, bypassed %0d, P3 writes read in their cycle %0d",
               cover_p3_win, cover_p3_frees_two, cover_p3_alloc, cover_p3_bypass,
               cover_p3_final_read);
      $display("ftq_tb: cover P4 winners %0d, freeing three %0d, with allocation %0d, bypassed %0d, right after a P3 winner %0d, P4 writes read in their cycle %0d, P3 and P4 finals in one cycle %0d",
               cover_p4_win, cover_p4_frees_three, cover_p4_alloc, cover_p4_bypass,
               cover_p4_after_p3, cover_p4_final_read, cover_two_finals);
      $display("ftq_tb: cover retires made final from the L2 %0d, tracker checkpoint reads %0d",
               cover_retire_from_l2, cover_loop_ckpt_reads);
      $display("ftq_tb: cover stack operations from slots %0d, from predecode %0d, replayed %0d, recorded at commit %0d",
               cover_ras_op_slot, cover_ras_op_pd, cover_ras_op_replayed,
               cover_ras_op_commit_write);
      $display("ftq_tb: cover overrides right after a back-end or predecode cut %0d, cuts right after an override %0d",
               cover_override_after_redirect, cover_redirect_after_override);
      $display("ftq_tb: cover checkpoint reads %0d, of the block allocated the cycle before %0d, retires with predecode information %0d",
               cover_ckpt_reads, cover_ckpt_fresh, cover_retire_pd);
      $display("ftq_tb: cover commits with the cached bit set %0d", cover_commit_cached);
      if (missing != 0) fail($sformatf("%0d cause and offset pairs never cut a block", missing));
      if (cover_full == 0) fail("the queue never filled");
      if (cover_two_free_reject == 0) fail("no allocation met the two-free rule");
      if (cover_last_entry == 0) fail("no restart took the last entry");
      if (cover_ready_low == 0) fail("redirect_ready never held off a redirect");
      if (cover_bypass == 0) fail("no block went through the bypass");
      if (cover_commit_with_win == 0) fail("no commit met a winner");
      if (cover_alloc_cancelled == 0) fail("no winner cancelled an allocation");
      if (cover_override_youngest == 0) fail("no override named the youngest block");
      if (cover_override_older == 0) fail("no override named the block before the youngest");
      if (cover_override_reuse == 0) fail("no allocation took the entry an override freed");
      if (cover_override_bypass == 0) fail("no block was bypassed to fetch under an override");
      if (cover_override_commit == 0) fail("no commit met an override");
      if (cover_override_full == 0) fail("no override met a full queue");
      if (cover_p3_win == 0) fail("no P3 override won");
      if (cover_p3_frees_two == 0) fail("no P3 override freed two blocks");
      if (cover_p3_alloc == 0) fail("no block was allocated under a P3 override");
      if (cover_p3_bypass == 0) fail("no block was bypassed to fetch under a P3 override");
      if (cover_p3_final_read == 0) fail("no final read met the P3 write of its entry");
      if (cover_p4_win == 0) fail("no P4 override won");
      if (cover_p4_frees_three == 0) fail("no P4 override freed three blocks");
      if (cover_p4_alloc == 0) fail("no block was allocated under a P4 override");
      if (cover_p4_bypass == 0) fail("no block was bypassed to fetch under a P4 override");
      if (cover_p4_after_p3 == 0) fail("no P4 override followed a P3 override");
      if (cover_p4_final_read == 0) fail("no final read met the P4 write of its entry");
      if (cover_two_finals == 0) fail("no cycle made blocks final from P3 and P4 at once");
      if (cover_retire_from_l2 == 0) fail("no block made final from the L2 retired");
      if (cover_loop_ckpt_reads == 0) fail("no tracker checkpoint was read back");
      if (cover_ras_op_slot == 0) fail("no redirect found its stack operation in a slot");
      if (cover_ras_op_pd == 0) fail("no redirect found its stack operation in predecode");
      if (cover_ras_op_replayed == 0) fail("no retire replayed a stack operation");
      if (cover_ras_op_commit_write == 0) fail("no stack operation was recorded as its block committed");
      if (cover_override_after_redirect == 0) fail("no override followed a back-end or predecode cut");
      if (cover_redirect_after_override == 0) fail("no back-end or predecode cut followed an override");
      if (cover_ckpt_reads == 0) fail("no checkpoint was read back");
      if (cover_ckpt_fresh == 0) fail("no checkpoint was read in the cycle after its write");
      if (cover_retire_pd == 0) fail("no block retired with predecode information");
      if (cover_commit_cached == 0) fail("no block committed with its cached bit set");

      if (errors == 0) $display("TEST PASSED %s seed %0d", name, seed);
      else $display("TEST FAILED %s seed %0d (%0d errors)", name, seed, errors);
      if (errors != 0) $fatal(1, "ftq_tb: %0d errors", errors);
    endfunction

  endclass

endpackage
