// Training rule checks

class dif_train_monitor;

  localparam int IDS = 1 << FTQ_IDX_W;

  virtual dif_ifu_if vif;
  dif_cfg cfg;
  dif_program oracle;
  dif_backend backend;
  dif_pred_model pred;

  int errors;
  int messages;

  // Blocks in the FTQ as the trace shows them
  bit [VADDR_W-1:0] start_of[IDS];
  bit               from_l2[IDS];
  bit               first_of[IDS];
  bit               backend_won;

  // Figures
  longint unsigned quiet_writes;
  longint unsigned quiet_lost;
  longint unsigned quiet_commits;
  longint unsigned quiet_finals;
  longint unsigned quiet_first;
  longint unsigned quiet_missed;
  longint unsigned trips_checked;
  longint unsigned trips_wrong;

  function new(virtual dif_ifu_if vif, dif_cfg cfg, dif_program oracle, dif_backend backend,
               dif_pred_model pred);
    this.vif = vif;
    this.cfg = cfg;
    this.oracle = oracle;
    this.backend = backend;
    this.pred = pred;
    backend_won = 1'b0;
  endfunction

  function void fail(string message);
    errors++;
    messages++;
    if (messages <= 20) $display("ERROR [%0d] train: %s", vif.cycle, message);
  endfunction

  function bit late();
    return backend.checked > longint'(cfg.instructions) * cfg.rule_warmup_percent / 100;
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      sample();
    end
  endtask

  function void sample();
    trace_t tr;
    if (!vif.rst_n) begin
      backend_won = 1'b0;
      return;
    end
    tr = vif.trace;

    // Count the L2 traffic of the measured window
    if (cfg.check_l2_quiet && late()) begin
      if (tr.l2_write) quiet_writes++;
      if (tr.alloc_valid && tr.alloc_l2_lost) quiet_lost++;
    end

    // Follow each block from its entry to its commit
    if (tr.final4_valid && tr.final4_pred.btb_src == SRC_L2) from_l2[tr.final4_idx] = 1'b1;
    if (tr.redirect_valid && tr.redirect_src == RSRC_BACKEND) backend_won = 1'b1;
    if (tr.alloc_valid) begin
      start_of[tr.alloc_idx] = tr.alloc_pred.start;
      from_l2[tr.alloc_idx] = 1'b0;
      first_of[tr.alloc_idx] = backend_won;
      backend_won = 1'b0;
    end
    if (tr.train_valid) close_block(int'(tr.train_idx));

    // Judge every trip that loop training confirms
    while (pred.loop_confirms.size() > 0) check_trip(pred.loop_confirms.pop_front());
  endfunction

  // A block of the quiet loop misses the L1 BTB, so it must be final from the L2 unless it is the
  // first block after a back-end redirect
  function void close_block(int idx);
    bit [63:0] start;
    start = 64'(start_of[idx]);
    if (!cfg.check_l2_quiet || !late() || !oracle.quiet_blocks.exists(start)) return;
    quiet_commits++;
    if (from_l2[idx]) begin
      quiet_finals++;
    end else if (first_of[idx]) begin
      quiet_first++;
    end else begin
      quiet_missed++;
      fail($sformatf("block %h of the quiet loop committed without a final prediction from the L2 BTB",
                     start));
    end
  endfunction

  // A confirmed entry of a loop branch with a fixed trip count must hold the taken direction and
  // the number of taken outcomes of one run
  function void check_trip(loop_confirm_t confirm);
    bit [63:0] pc;
    cond_rule_t rule;
    if (!cfg.check_loop_trips) return;
    pc = confirm.last_parcel - 64'd2;
    if (!oracle.cond_rules.exists(pc) || oracle.cond_rules[pc].rule != DIR_LOOP_FIXED) begin
      pc = confirm.last_parcel;
      if (!oracle.cond_rules.exists(pc) || oracle.cond_rules[pc].rule != DIR_LOOP_FIXED) return;
    end
    rule = oracle.cond_rules[pc];
    trips_checked++;
    if (confirm.dir == 1'b1 && confirm.trip == rule.trip_min - 1) return;
    trips_wrong++;
    fail($sformatf("loop training confirmed the branch at %h with direction %0d and trip %0d in cycle %0d, expected taken and %0d",
                   pc, confirm.dir, confirm.trip, confirm.cycle, rule.trip_min - 1));
  endfunction

  // Require a figure at or above its floor
  function void floor(string what, longint unsigned count, int minimum);
    if (count < longint'(minimum))
      fail($sformatf("%0d %s, at least %0d expected", count, what, minimum));
  endfunction

  function void report();
    if (cfg.check_l2_quiet) begin
      $display("cover: l2_quiet_final %0d", quiet_finals);
      $display("train: after warm-up %0d L2 writes (ceiling %0d) and %0d lost L2 reads (ceiling %0d); %0d quiet-loop blocks committed, %0d final from the L2, %0d first after a back-end redirect, %0d neither (ceiling 0)",
               quiet_writes, cfg.max_quiet_l2_writes, quiet_lost, cfg.max_quiet_l2_lost,
               quiet_commits, quiet_finals, quiet_first, quiet_missed);
      if (quiet_writes > longint'(cfg.max_quiet_l2_writes))
        fail($sformatf("%0d L2 writes after warm-up in the quiet loop, at most %0d allowed",
                       quiet_writes, cfg.max_quiet_l2_writes));
      if (quiet_lost > longint'(cfg.max_quiet_l2_lost))
        fail($sformatf("%0d lost L2 reads after warm-up in the quiet loop, at most %0d allowed",
                       quiet_lost, cfg.max_quiet_l2_lost));
      floor("quiet-loop blocks final from the L2 after warm-up", quiet_finals,
            cfg.min_quiet_l2_finals);
    end
    if (cfg.min_l2_window_replaced > 0 || cfg.min_l2_rewritten_hits > 0) begin
      $display("train: %0d L2 requests found their update marked replaced in the window, %0d of those blocks hit the L2 after their write",
               pred.l2_replaced_found, pred.l2_rewrite_hits);
      floor("L2 requests that found their update marked replaced in the window",
            pred.l2_replaced_found, cfg.min_l2_window_replaced);
      floor("blocks that hit the L2 after the write that their marked update asked for",
            pred.l2_rewrite_hits, cfg.min_l2_rewritten_hits);
    end
    if (cfg.min_itt_region_aliases > 0) begin
      $display("train: %0d ITTAGE updates whose provider a compare through the region table would judge otherwise",
               pred.itt_region_aliases);
      floor("ITTAGE updates judged otherwise by full address", pred.itt_region_aliases,
            cfg.min_itt_region_aliases);
    end
    if (cfg.check_loop_trips) begin
      $display("cover: loop_trip_confirmed %0d", trips_checked);
      $display("train: %0d trips of fixed loops confirmed, %0d wrong (ceiling %0d); %0d not-taken and %0d taken instances behind a trained slot 1 trained without a slot",
               trips_checked, trips_wrong, cfg.max_wrong_trips, pred.loop_not_taken_no_slot,
               pred.loop_taken_after_slot1);
      if (trips_wrong > longint'(cfg.max_wrong_trips))
        fail($sformatf("%0d wrong trips confirmed, at most %0d allowed", trips_wrong,
                       cfg.max_wrong_trips));
      floor("confirmed trips of fixed loops", trips_checked, cfg.min_confirmed_trips);
      floor("not-taken loop branch instances trained without a slot", pred.loop_not_taken_no_slot,
            cfg.min_loop_not_taken_no_slot);
      floor("taken loop branch instances trained without a slot behind a trained slot 1",
            pred.loop_taken_after_slot1, cfg.min_loop_taken_after_slot1);
    end
  endfunction

endclass
