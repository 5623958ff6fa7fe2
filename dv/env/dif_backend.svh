// Back-end model: rename, redirect and commit

class dif_backend;

  typedef struct {
    bit [FTQ_IDX_W-1:0] idx;
    bit [PARCELS-1:0]   committed;
    bit [PARCELS-1:0]   taken;
    bit [VADDR_W-1:0]   target;
    bit                 complete;
    longint unsigned    complete_cycle;
  } block_t;

  virtual dif_ifu_if vif;
  dif_cfg cfg;
  dif_program oracle;
  dif_mem_image mem;
  dif_axi_model axi;
  dif_tlb_model tlb;
  dif_uop_cache_monitor uc;
  dif_cover cover_monitor;

  int errors;
  longint unsigned checked;
  longint unsigned last_progress;
  bit was_active;
  bit initial_reset_done;

  // Correct-path blocks not yet committed, oldest first
  block_t blocks[$];
  bit block_first;
  bit open;
  int last_offset;
  bit idx_known;
  bit [FTQ_IDX_W-1:0] next_idx;

  // Prediction side as reported by the trace, and the full start of each block
  dif_block_starts starts;
  bit [VADDR_W-1:0] block_start[1 << FTQ_IDX_W];
  bit start_known[1 << FTQ_IDX_W];
  block_pred_t final_pred[1 << FTQ_IDX_W];
  bit final_known[1 << FTQ_IDX_W];
  bit [FTQ_IDX_W-1:0] youngest;
  bit ftq_used;

  // Cached micro-ops whose block end waits for a correction in the next cycle
  bit uop_cached;
  longint unsigned early_cuts;
  uop_t end_deferred[$];
  block_pred_t end_deferred_pred[$];
  bit end_deferred_carried[$];
  int corrected_ends;
  int backend_over_correction;

  // Redirect request
  bit pending;
  bit driving;
  redirect_t request;
  int request_delay;
  int tlb_wait;
  bit frees_block;
  bit cut_final;
  bit same_cycle_commit;
  bit discard;
  bit replay_next;
  bit measuring_bubble;
  longint unsigned accept_cycle;
  redirect_cause_e accept_cause;
  bit ready_low_seen;
  longint unsigned ready_low_since;
  bit repeating;
  int repeats;

  // Rename stall check
  bit bus_stalled;
  logic [BUS_SLOTS-1:0] stalled_valid;
  uop_t [BUS_SLOTS-1:0] stalled_uops;

  // Rename backpressure
  ready_mode_e ready_mode;
  int ready_left;
  bit ready_level;
  int mode_left;

  // Full-queue sequence
  int full_phase;
  int full_rounds;
  longint unsigned full_next_start;
  longint unsigned full_deadline;
  bit [FTQ_IDX_W-1:0] full_first_idx;
  longint unsigned full_release_cycle;
  bit commit_hold;
  longint unsigned commit_pause_end;
  longint unsigned release_commit_cycle;

  int regime_index;

  // Statistics
  int redirects_by_cause[8];
  longint bubble_sum[8];
  int bubble_count[8];
  int bubble_min[8];
  int bubble_max[8];
  int mispredicts[string];
  int mispredicts_total;
  int commits;
  int same_cycle_commits;
  int split_branch_itlb_miss;
  int block_ends_checked;
  longint unsigned rate_start_cycle;
  longint unsigned rate_start_count;
  longint unsigned rate_end_cycle;
  longint unsigned rate_end_count;

  // TAGE as the trace shows it
  longint unsigned tage_updates;
  int u_resets;
  longint unsigned providers[16];
  longint unsigned allocations[16];
  bit copy_missed[int][$];

  // Returns by stack depth, and the first return after each winner
  longint unsigned returns_total;
  longint unsigned returns_from_stack;
  longint unsigned returns_dropped;
  longint unsigned returns_late;
  longint unsigned returns_late_missed;
  longint unsigned returns_after_repair;
  longint unsigned returns_after_repair_missed;
  int returns_since_repair;
  longint unsigned returns_unknown;
  bit path_block_seen[bit [VADDR_W-1:0]];

  // Final predictions that only a predecode redirect replaces, unlike final_pred, which every
  // winner but the back end drops
  block_pred_t kept_final[1 << FTQ_IDX_W];
  bit kept_final_known[1 << FTQ_IDX_W];

  // Predictor rule checks that follow the correct path
  dif_rule_monitor rules;

  // Indirect jumps whose target follows branch outcomes, and ITTAGE as the trace shows it
  bit indirect_missed[bit [63:0]][$];
  longint unsigned it_providers[8];
  longint unsigned it_allocations[8];
  longint unsigned ras_full_cycles;

  // Loop branches: whether the current run of each one has been seen whole by the trackers
  bit loop_run_dirty[bit [63:0]];
  longint unsigned loop_exits;
  longint unsigned loop_exits_missed;
  longint unsigned loop_decided;
  longint unsigned loop_decided_missed;
  longint unsigned loop_clean;
  longint unsigned loop_clean_missed;
  longint unsigned loop_clean_exits;
  longint unsigned loop_finals;

  // Biased branches after warm-up, and those the corrector decided
  longint unsigned biased_late;
  longint unsigned biased_late_missed;
  longint unsigned sc_biased;
  longint unsigned sc_biased_missed;
  longint unsigned sc_finals;

  // L2 BTB and P4 as the trace and the events show them
  longint unsigned p4_winners;
  longint unsigned l2_finals;
  longint unsigned l2_writes;
  longint unsigned l2_lost;
  longint unsigned l2_lost_events;

  // P1 cycle of each block, and whether it is the first block after a back-end win
  longint unsigned alloc_cycle_of[1 << FTQ_IDX_W];
  bit timing_known[1 << FTQ_IDX_W];
  bit first_after_backend[1 << FTQ_IDX_W];
  bit lost_read[1 << FTQ_IDX_W];
  bit backend_first_due;
  bit [VADDR_W-1:0] backend_first_target;
  longint unsigned finals_in_p3;
  longint unsigned finals_in_p4;
  longint unsigned first_blocks_timed;

  // Upper-bits tests: micro-ops, carried instructions, predicted taken transfers and first blocks
  // after a restart by area, and the cases at the edges and between the halves
  longint unsigned hb_uops[4];
  longint unsigned hb_carried[4];
  longint unsigned hb_taken[4];
  longint unsigned hb_backend_entries[4];
  longint unsigned hb_reset_entries[4];
  longint unsigned hb_edge_faults;
  longint unsigned hb_carried_across;
  longint unsigned hb_straddles;
  longint unsigned hb_crossings;
  longint unsigned hb_split_crossings;
  longint unsigned hb_jumps_across;
  longint unsigned hb_jumps_across_missed;
  longint unsigned hb_conds_across;
  longint unsigned hb_indirect_across;
  longint unsigned hb_indirect_across_missed;
  longint unsigned hb_far;
  longint unsigned hb_far_resumed;
  longint unsigned hb_ties;
  longint unsigned hb_ties_missed;
  longint unsigned hb_non_canonical;
  int hb_runs[bit [63:0]];
  bit hb_far_pending;
  bit [63:0] hb_far_target;

  // Sweep cases
  typedef enum int {
    SWEEP_QUIET,
    SWEEP_FIRST,
    SWEEP_MIDDLE,
    SWEEP_TWICE,
    SWEEP_LAST,
    SWEEP_AFTER,
    SWEEP_KINDS
  } sweep_case_e;
  localparam int SWEEP_WALK = 4000;
  bit [63:0] sweep_entries[$];
  sweep_case_e sweep_order[$];
  sweep_case_e sweep_case;
  int sweep_resets;
  bit sweep_planned;
  bit sweep_open;
  int sweep_cycle;
  int sweep_redirect_cycles[$];
  bit [63:0] sweep_targets[$];
  bit [VADDR_W-1:0] sweep_vector;
  bit [63:0] sweep_start;
  int sweep_alloc_cycle;
  int sweep_checked[SWEEP_KINDS];

  function new(virtual dif_ifu_if vif, dif_cfg cfg, dif_program oracle, dif_mem_image mem,
               dif_axi_model axi, dif_tlb_model tlb);
    this.vif = vif;
    this.cfg = cfg;
    this.oracle = oracle;
    this.mem = mem;
    this.axi = axi;
    this.tlb = tlb;
    starts = new();
    foreach (bubble_min[i]) bubble_min[i] = 1 << 30;
  endfunction

  function void fail(string message);
    errors++;
    if (errors <= cfg.max_errors) $display("ERROR [%0d] backend: %s", vif.cycle, message);
  endfunction

  // Full address of a bus field that carries bits 47 to 0, by the start of the micro-op's block
  function bit [63:0] full_of(uop_t uop, bit [VADDR_W-1:0] low);
    if (!start_known[uop.ftq_idx]) begin
      fail($sformatf("pc %h in block %0d, which the trace never allocated", uop.pc,
                     uop.ftq_idx));
      return {{(64 - VADDR_W) {1'b0}}, low};
    end
    return starts.full(uop.ftq_idx, low);
  endfunction

  static function string cause_name(int cause);
    case (cause)
      CAUSE_MISPREDICT: return "mispredict";
      CAUSE_EXCEPTION: return "exception";
      CAUSE_TRAP_RETURN: return "trap_return";
      CAUSE_REPLAY: return "replay";
      CAUSE_FENCE_I: return "fence_i";
      CAUSE_SFENCE_VMA: return "sfence_vma";
      default: return "other";
    endcase
  endfunction

  // Regime of the privilege and satp inputs
  task apply_regime(int index);
    regime_t regime;
    regime = cfg.regimes[index];
    regime_index = index;
    vif.priv <= regime.priv;
    vif.satp <= {regime.mode, regime.asid, 44'h0_0000_8000};
    mem.priv = regime.priv;
    mem.satp_mode = regime.mode;
    oracle.uc_map_regime(index);
    oracle.invalidate();
  endtask

  task reset_state();
    blocks.delete();
    open = 1'b0;
    idx_known = 1'b0;
    pending = 1'b0;
    driving = 1'b0;
    discard = 1'b0;
    replay_next = 1'b0;
    measuring_bubble = 1'b0;
    bus_stalled = 1'b0;
    ready_low_seen = 1'b0;
    ftq_used = 1'b0;
    full_phase = 0;
    full_next_start = 600;
    commit_hold = 1'b0;
    commit_pause_end = 0;
    release_commit_cycle = 0;
    repeating = 1'b0;
    tage_updates = 0;
    foreach (start_known[i]) start_known[i] = 1'b0;
    foreach (final_known[i]) final_known[i] = 1'b0;
    foreach (kept_final_known[i]) kept_final_known[i] = 1'b0;
    foreach (timing_known[i]) timing_known[i] = 1'b0;
    backend_first_due = 1'b0;
    starts.reset(vif.reset_vector);
    loop_run_dirty.delete();
    oracle.reset();
    vif.redirect_valid <= 1'b0;
    vif.commit_valid <= 1'b0;
    vif.uop_ready <= 1'b0;
  endtask

  // Ask for a redirect at one micro-op
  function void ask(redirect_cause_e cause, uop_t uop, bit [63:0] target, bit taken);
    pending = 1'b1;
    driving = 1'b0;
    request = '0;
    request.ftq_idx = uop.ftq_idx;
    request.offset = uop.offset;
    request.cause = cause;
    request.taken = taken;
    request.target = target[VADDR_W-1:0];
    request.target_hi = target[63:VADDR_W];
    request_delay = $urandom_range(0, cfg.redirect_delay_max);
    tlb_wait = 0;
    frees_block = (cause == CAUSE_EXCEPTION || cause == CAUSE_TRAP_RETURN ||
                   cause == CAUSE_REPLAY) && uop.offset == 0;
    discard = 1'b1;
    cut_final = 1'b1;
  endfunction

  // Restart at a program entry after a reset, with an empty queue
  function void ask_restart(bit [63:0] target);
    pending = 1'b1;
    driving = 1'b0;
    request = '0;
    request.cause = CAUSE_REPLAY;
    request.target = target[VADDR_W-1:0];
    request.target_hi = target[63:VADDR_W];
    request_delay = 0;
    tlb_wait = 0;
    frees_block = 1'b0;
    discard = 1'b1;
    cut_final = 1'b0;
  endfunction

  function void on_accept();
    int position;
    position = -1;
    foreach (blocks[i]) if (blocks[i].idx == request.ftq_idx) position = i;
    if (!ftq_used) begin
      idx_known = 1'b0;
    end else if (frees_block) begin
      if (position >= 0) blocks.delete(position);
      next_idx = request.ftq_idx;
      idx_known = 1'b1;
    end else begin
      if (position >= 0) begin
        blocks[position].complete = 1'b1;
        blocks[position].complete_cycle = vif.cycle;
      end
      next_idx = ftq_next(request.ftq_idx);
      idx_known = 1'b1;
    end
    if (position >= 0 && position != blocks.size() - 1 && !frees_block)
      fail($sformatf("redirect named block %0d with younger blocks recorded", request.ftq_idx));
    open = 1'b0;
    pending = 1'b0;
    driving = 1'b0;
    discard = 1'b0;
    redirects_by_cause[request.cause]++;
    measuring_bubble = 1'b1;
    accept_cycle = vif.cycle;
    accept_cause = request.cause;
    ready_low_seen = 1'b0;

    // Send the same redirect again in one of the next two cycles, while its block is still held
    if (!repeating && ftq_used && position >= 0 && !frees_block &&
        request.cause inside {CAUSE_MISPREDICT, CAUSE_FENCE_I, CAUSE_SFENCE_VMA} &&
        $urandom_range(0, 99) < cfg.repeat_redirect_percent) begin
      pending = 1'b1;
      discard = 1'b1;
      request_delay = $urandom_range(0, 1);
      tlb_wait = 0;
      repeating = 1'b1;
      repeats++;
    end else begin
      repeating = 1'b0;
    end
  endfunction

  // Block bookkeeping for one correct-path micro-op
  function void track_block(uop_t uop);
    block_t block;
    if (open && uop.ftq_idx == blocks[$].idx) begin
      if (int'(uop.offset) <= last_offset)
        fail($sformatf("pc %h offset %0d not after %0d in block %0d", uop.pc, uop.offset,
                       last_offset, uop.ftq_idx));
    end else begin
      block_first = 1'b1;
      if (open) begin
        fail($sformatf("block %0d ended without block_last", blocks[$].idx));
        blocks[$].complete = 1'b1;
        blocks[$].complete_cycle = vif.cycle;
        next_idx = ftq_next(blocks[$].idx);
        idx_known = 1'b1;
      end
      if (idx_known && uop.ftq_idx != next_idx) begin
        int gap;
        gap = int'(ftq_age(uop.ftq_idx, next_idx));
        if (uop.ftq_idx >= FTQ_ENTRIES) begin
          fail($sformatf("ftq_idx %0d out of range", uop.ftq_idx));
        end else begin
          for (int i = 0; i < gap; i++) begin
            block = '{idx: next_idx, committed: '0, taken: '0, target: '0, complete: 1'b1,
                      complete_cycle: vif.cycle};
            blocks.push_back(block);
            next_idx = ftq_next(next_idx);
          end
        end
      end
      if (start_known[uop.ftq_idx]) path_block_seen[block_start[uop.ftq_idx]] = 1'b1;
      block = '{idx: uop.ftq_idx, committed: '0, taken: '0, target: '0, complete: 1'b0,
                complete_cycle: 0};
      blocks.push_back(block);
      open = 1'b1;
      ftq_used = 1'b1;
    end
    last_offset = uop.offset;
    if (uop.block_last) begin
      open = 1'b0;
      blocks[$].complete = 1'b1;
      blocks[$].complete_cycle = vif.cycle;
      next_idx = ftq_next(uop.ftq_idx);
      idx_known = 1'b1;
    end
  endfunction

  // Decoded fields against the decode model
  function void check_decode(uop_t uop, path_entry_t expected);
    exp_decode_t model;
    string diffs;
    model = dif_decode_model::decode(expected.raw, expected.rvc);
    diffs = "";
    if (uop.op != model.op) diffs = {diffs, $sformatf(" op %s/%s", model.op.name(), uop.op.name())};
    if (uop.fu != model.fu) diffs = {diffs, $sformatf(" fu %s/%s", model.fu.name(), uop.fu.name())};
    if (uop.rd_type != model.rd_type || uop.rd != model.rd)
      diffs = {diffs, $sformatf(" rd %0d:%0d/%0d:%0d", model.rd_type, model.rd, uop.rd_type, uop.rd)};
    if (uop.rs1_type != model.rs1_type || uop.rs1 != model.rs1)
      diffs = {diffs, $sformatf(" rs1 %0d:%0d/%0d:%0d", model.rs1_type, model.rs1, uop.rs1_type,
                                uop.rs1)};
    if (uop.rs2_type != model.rs2_type || uop.rs2 != model.rs2)
      diffs = {diffs, $sformatf(" rs2 %0d:%0d/%0d:%0d", model.rs2_type, model.rs2, uop.rs2_type,
                                uop.rs2)};
    if (uop.rs3_type != model.rs3_type || uop.rs3 != model.rs3)
      diffs = {diffs, $sformatf(" rs3 %0d:%0d/%0d:%0d", model.rs3_type, model.rs3, uop.rs3_type,
                                uop.rs3)};
    if (uop.imm != model.imm) diffs = {diffs, $sformatf(" imm %h/%h", model.imm, uop.imm)};
    if (uop.rm != model.rm) diffs = {diffs, $sformatf(" rm %0d/%0d", model.rm, uop.rm)};
    if (uop.aq != model.aq || uop.rl != model.rl) diffs = {diffs, " aq/rl"};
    if (uop.br_kind != model.br_kind)
      diffs = {diffs, $sformatf(" br_kind %s/%s", model.br_kind.name(), uop.br_kind.name())};
    if (diffs != "")
      fail($sformatf("pc %h raw %h decode (expected/seen):%s", uop.pc, expected.raw, diffs));
  endfunction

  function void check_exception_shape(uop_t uop);
    if (uop.op != OP_EXCEPTION || uop.fu != FU_NONE || uop.br_kind != BR_NONE ||
        uop.rd_type != REG_NONE || uop.rs1_type != REG_NONE || uop.rs2_type != REG_NONE ||
        uop.rs3_type != REG_NONE || uop.imm != '0)
      fail($sformatf("pc %h exception micro-op fields not cleared", uop.pc));
    if (!uop.block_last) fail($sformatf("pc %h exception micro-op without block_last", uop.pc));
  endfunction

  // An L2 error that the model injected on the line of this fetch
  function bit injected_error(bit [63:0] address);
    bit [PADDR_W-1:0] pa;
    bit [PADDR_W-1:0] line;
    if (!mem.to_pa(address, pa)) return 1'b0;
    line = dif_program::line_of(pa);
    if (!axi.failed_lines.exists(line)) return 1'b0;
    axi.failed_lines[line]--;
    if (axi.failed_lines[line] == 0) axi.failed_lines.delete(line);
    return 1'b1;
  endfunction

  // Compare one micro-op with the oracle; returns 0 when the path is lost
  function bit check_uop(uop_t uop, path_entry_t expected, output bit retry);
    bit [63:0] length;
    bit [63:0] end_pc;
    bit [VADDR_W-1:0] distance;
    bit [63:0] pc_full;
    retry = 1'b0;
    length = expected.rvc ? 2 : 4;
    if (uop.pc != expected.pc[VADDR_W-1:0]) begin
      fail($sformatf("pc %h, expected %h (raw %h)", uop.pc, expected.pc, expected.raw));
      return 1'b0;
    end
    pc_full = full_of(uop, uop.pc);
    if (pc_full != expected.pc) begin
      fail($sformatf("pc %h is %h by the full start %h of block %0d, expected %h (raw %h)",
                     uop.pc, pc_full, starts.start[uop.ftq_idx], uop.ftq_idx, expected.pc,
                     expected.raw));
      return 1'b0;
    end
    if (start_known[uop.ftq_idx]) begin
      end_pc = (expected.fault && !expected.second_half_fault) ? expected.pc :
               expected.pc + length - 2;
      distance = end_pc[VADDR_W-1:0] - block_start[uop.ftq_idx];
      if ((uop.offset != distance[OFFSET_W:1] || distance[VADDR_W-1:OFFSET_W+1] != '0) &&
          !(uop.exc_valid && !expected.fault))
        fail($sformatf("pc %h offset %0d, block %0d starts at %h", uop.pc, uop.offset,
                       uop.ftq_idx, block_start[uop.ftq_idx]));
    end

    // Check fetch faults
    if (expected.fault) begin
      if (!uop.exc_valid || uop.exc_cause != expected.exc_cause ||
          uop.exc_tval != expected.exc_tval) begin
        fail($sformatf("pc %h expected fetch fault %s tval %h, seen exc %0d %s tval %h",
                       uop.pc, expected.exc_cause.name(), expected.exc_tval, uop.exc_valid,
                       uop.exc_cause.name(), uop.exc_tval));
      end
      if (expected.second_half_fault && uop.raw[15:0] != expected.raw[15:0])
        fail($sformatf("pc %h raw %h, fetched half %h", uop.pc, uop.raw, expected.raw[15:0]));
      check_exception_shape(uop);
      return 1'b1;
    end
    if (uop.exc_valid && uop.exc_cause == EXC_FETCH_ACCESS &&
        (injected_error(expected.pc) || !expected.rvc && injected_error(expected.pc + 2))) begin
      check_exception_shape(uop);
      retry = 1'b1;
      return 1'b1;
    end

    if (uop.rvc != expected.rvc || uop.raw != expected.raw)
      fail($sformatf("pc %h raw %h rvc %0d, expected %h rvc %0d", uop.pc, uop.raw, uop.rvc,
                     expected.raw, expected.rvc));
    if (expected.illegal) begin
      if (!uop.exc_valid || uop.exc_cause != EXC_ILLEGAL ||
          uop.exc_tval != (expected.rvc ? 64'(expected.raw[15:0]) : 64'(expected.raw)))
        fail($sformatf("pc %h raw %h expected illegal-instruction micro-op, seen exc %0d cause %0d tval %h",
                       uop.pc, expected.raw, uop.exc_valid, uop.exc_cause, uop.exc_tval));
      check_exception_shape(uop);
      return 1'b1;
    end
    if (uop.exc_valid) begin
      fail($sformatf("pc %h raw %h unexpected exception %s tval %h", uop.pc, expected.raw,
                     uop.exc_cause.name(), uop.exc_tval));
      return 1'b1;
    end
    check_decode(uop, expected);

    // Check the prediction fields
    if (uop.pred_taken && !uop.block_last)
      fail($sformatf("pc %h pred_taken without block_last", uop.pc));
    if (!uop.pred_taken && uop.pred_target != uop.pc + length[VADDR_W-1:0])
      fail($sformatf("pc %h not predicted taken but pred_target %h", uop.pc, uop.pred_target));
    return 1'b1;
  endfunction

  function string provider_of(uop_t uop);
    block_pred_t prediction;
    if (!final_known[uop.ftq_idx]) return "unknown";
    prediction = final_pred[uop.ftq_idx];
    for (int i = 0; i < SLOTS; i++) begin
      if (prediction.slots[i].valid && prediction.slots[i].offset == uop.offset) begin
        if (prediction.slots[i].kind == BR_COND && uop.pred_taken == prediction.slots[i].taken &&
            uop.pred_target == prediction.target)
          return prediction.dir_src[i].name();
        if (prediction.slots[i].kind == BR_COND) return prediction.dir_src[i].name();
        return prediction.tgt_src.name();
      end
    end
    return {"btb_miss_", prediction.btb_src.name()};
  endfunction

  // SFENCE.VMA operands and whether the test may move the patched page
  function bit sfence_operands(path_entry_t expected);
    bit remap;
    bit same_asid;
    bit [63:0] page;
    page = '0;
    if (oracle.fence_patch.exists(expected.pc))
      page = {oracle.patches[oracle.fence_patch[expected.pc]].pc[63:12], 12'h000};
    request.sfence_addr_valid = expected.raw[19:15] != 5'd0;
    request.sfence_asid_valid = expected.raw[24:20] != 5'd0;
    request.sfence_vaddr = page[VADDR_W-1:0] + 12'($urandom);
    request.sfence_asid = cfg.regimes[regime_index].asid;
    remap = 1'b1;
    if (request.sfence_addr_valid && $urandom_range(0, 3) == 0) begin
      request.sfence_vaddr = dif_program::PROBE_BASE[VADDR_W-1:0];
      remap = 1'b0;
    end
    if (request.sfence_asid_valid && $urandom_range(0, 3) == 0) begin
      request.sfence_asid = ~request.sfence_asid;
      remap = 1'b0;
    end
    same_asid = 1'b1;
    foreach (cfg.regimes[i]) if (cfg.regimes[i].asid != cfg.regimes[0].asid) same_asid = 1'b0;
    if (request.sfence_asid_valid && !same_asid) remap = 1'b0;
    return remap;
  endfunction

  // Block end and predicted target against the final prediction on the trace
  function void check_block_end(uop_t uop, path_entry_t expected);
    block_pred_t prediction;
    bit [VADDR_W-1:0] end_parcel;
    bit carried;
    if (!final_known[uop.ftq_idx] || uop.exc_valid) return;
    prediction = final_pred[uop.ftq_idx];
    if (uop.block_last) block_ends_checked++;
    end_parcel = prediction.start + VADDR_W'(2 * prediction.end_offset);
    carried = uop.offset + 1 == prediction.end_offset && !prediction.taken &&
              !dif_isa::is_rvc(mem.read_parcel(full_of(uop, end_parcel)));

    // Accept an early hit cut at its lines that follows the correct path
    if (uop_cached && uop.block_last && uop.offset < prediction.end_offset && !carried &&
        early_cut(uop, expected, prediction)) begin
      early_cuts++;
      final_pred[uop.ftq_idx].end_offset = uop.offset;
      final_pred[uop.ftq_idx].taken = uop.pred_taken;
      final_pred[uop.ftq_idx].target = uop.pred_target;
      return;
    end

    // Wait one cycle for the predecode redirect of a corrected cached block
    if (uop_cached && ((uop.block_last && uop.offset != prediction.end_offset && !carried) ||
                       (!uop.block_last && uop.offset >= prediction.end_offset) ||
                       (uop.block_last && uop.offset == prediction.end_offset &&
                        (uop.pred_taken != prediction.taken ||
                         prediction.taken && uop.pred_target != prediction.target)))) begin
      end_deferred.push_back(uop);
      end_deferred_pred.push_back(prediction);
      end_deferred_carried.push_back(carried);
      return;
    end
    check_end_against(uop, prediction, carried);
  endfunction

  // Block end and target of one micro-op against a final prediction
  function void check_end_against(uop_t uop, block_pred_t prediction, bit carried);
    if (uop.block_last && uop.offset != prediction.end_offset && !carried)
      fail($sformatf("pc %h block_last at offset %0d, block %0d ends at %0d", uop.pc, uop.offset,
                     uop.ftq_idx, prediction.end_offset));
    if (!uop.block_last && uop.offset >= prediction.end_offset)
      fail($sformatf("pc %h at offset %0d without block_last, block %0d ends at %0d", uop.pc,
                     uop.offset, uop.ftq_idx, prediction.end_offset));
    if (uop.block_last && uop.offset == prediction.end_offset &&
        (uop.pred_taken != prediction.taken ||
         prediction.taken && uop.pred_target != prediction.target))
      fail($sformatf("pc %h pred_taken %0d target %h, final prediction of block %0d taken %0d target %h",
                     uop.pc, uop.pred_taken, uop.pred_target, uop.ftq_idx, prediction.taken,
                     prediction.target));
  endfunction

  // Check a cut early hit: taken at a direct jump or call to its target, else on to the next parcel
  function bit early_cut(uop_t uop, path_entry_t expected, block_pred_t prediction);
    bit direct;
    direct = expected.kind inside {K_JUMP, K_CALL};
    if (uop.pred_taken != direct) return 1'b0;
    if (direct) return full_of(uop, uop.pred_target) == expected.next_pc;
    return uop.pred_target == prediction.start + VADDR_W'(2 * (int'(uop.offset) + 1));
  endfunction

  // Check the deferred micro-ops against a predecode redirect of their block in this cycle,
  // else against the final prediction that they met
  function void check_deferred_ends();
    trace_t trace;
    trace = vif.trace;
    foreach (end_deferred[n]) begin
      uop_t uop;
      uop = end_deferred[n];
      if (trace.redirect_valid && trace.redirect_src == RSRC_PREDECODE &&
          trace.redirect_idx == uop.ftq_idx) begin
        corrected_ends++;
        if (uop.block_last && uop.pred_target != trace.redirect_target)
          fail($sformatf("pc %h block_last with target %h, predecode redirect of block %0d to %h",
                         uop.pc, uop.pred_target, uop.ftq_idx, trace.redirect_target));
      end else if (trace.redirect_valid && trace.redirect_src == RSRC_BACKEND &&
                   ftq_age(trace.redirect_idx, trace.head) <= ftq_age(uop.ftq_idx, trace.head)) begin
        // A back-end winner at this block or an older one drops the correction. The micro-op's
        // target was already compared with the program when rename took it.
        backend_over_correction++;
      end else begin
        check_end_against(uop, end_deferred_pred[n], end_deferred_carried[n]);
      end
    end
    end_deferred.delete();
    end_deferred_pred.delete();
    end_deferred_carried.delete();
  endfunction

  // A return that the stack can serve must come from it with the right target, and one that
  // finds the stack empty must not. The stack depth is that of the correct path, saturating at
  // the stack size, because deeper entries are dropped.
  function void check_return(uop_t uop, path_entry_t expected);
    block_pred_t prediction;
    bit missed;
    bit known;
    bit first_after_winner;
    int depth;
    depth = oracle.ras_depth;
    missed = full_of(uop, uop.pred_target) != expected.next_pc;
    first_after_winner = returns_since_repair == 0;
    returns_since_repair++;
    returns_total++;

    // Find whether the final prediction ends at the return
    known = 1'b0;
    if (kept_final_known[uop.ftq_idx] && uop.block_last) begin
      prediction = kept_final[uop.ftq_idx];
      if (prediction.taken && prediction.end_offset == uop.offset)
        for (int i = 0; i < SLOTS; i++)
          if (prediction.slots[i].valid && prediction.slots[i].kind == BR_RET &&
              prediction.slots[i].offset == uop.offset)
            known = 1'b1;
    end

    // Count the returns that the stack serves after warm-up
    if (depth == 0) begin
      returns_dropped++;
    end else if (checked > longint'(cfg.instructions) * cfg.return_warmup_percent / 100) begin
      if (!known) begin
        returns_unknown++;
      end else begin
        returns_late++;
        returns_late_missed += missed;
        if (first_after_winner) begin
          returns_after_repair++;
          returns_after_repair_missed += missed;
        end
      end
    end
    if (!known) return;

    // Check the target source
    if (prediction.tgt_src == TGT_RAS) begin
      returns_from_stack++;
      if (depth == 0)
        fail($sformatf("return at %h predicted from the stack to %h, but the stack is empty on the correct path",
                       expected.pc, prediction.target));
      else if (missed)
        fail($sformatf("return at %h predicted from the stack to %h, expected %h at depth %0d",
                       expected.pc, prediction.target, expected.next_pc, depth));
    end else if (cfg.check_return_stack && depth > 0) begin
      fail($sformatf("return at %h at stack depth %0d predicted from %s to %h, expected the stack",
                     expected.pc, depth, prediction.tgt_src.name(), prediction.target));
    end
  endfunction

  static function area_e area_of(bit [63:0] address);
    if (address[63:47] == '0) return AREA_LOW;
    if (address[63:48] == '0) return AREA_BARE_HIGH;
    if (address[63:47] == '1) return AREA_HIGH_HALF;
    return AREA_OTHER;
  endfunction

  // Count the cases of the upper-bits tests on one checked micro-op of the correct path
  function void watch_hibits(uop_t uop, path_entry_t expected);
    area_e area;
    bit [63:0] next_full;
    bit [63:0] second_half;
    bit missed;
    bit plain;
    int runs;
    dif_program::hb_site_e site;
    area = area_of(expected.pc);
    plain = !expected.fault && !expected.illegal;
    next_full = full_of(uop, uop.pred_target);
    missed = next_full != expected.next_pc || uop.pred_taken != expected.taken;
    hb_uops[area]++;

    // Count the first blocks after a restart and the carried instructions
    if (block_first) begin
      if (starts.origin[uop.ftq_idx] == dif_block_starts::FROM_BACKEND) hb_backend_entries[area]++;
      if (starts.origin[uop.ftq_idx] == dif_block_starts::FROM_RESET) hb_reset_entries[area]++;
    end
    if (uop.offset == 0 && !expected.rvc && expected.pc == starts.start[uop.ftq_idx] - 64'd2) begin
      hb_carried[area]++;
      if (expected.pc[63:47] != starts.start[uop.ftq_idx][63:47]) hb_carried_across++;
    end

    // Count faults at the edge that sequential fetch reached
    if (expected.fault && cfg.edge_address != 0 && expected.exc_tval == cfg.edge_address &&
        starts.origin[uop.ftq_idx] == dif_block_starts::FROM_BLOCK_BEFORE)
      hb_edge_faults++;
    if (!plain) return;

    // Count steps where bits 63 to 47 change, within an instruction or to the next one
    if (!expected.taken && expected.pc[63:47] != expected.next_pc[63:47]) hb_crossings++;
    second_half = expected.pc + 64'd2;
    if (!expected.rvc && expected.pc[63:47] != second_half[63:47]) begin
      hb_split_crossings++;
      if (expected.pc[63:47] == starts.start[uop.ftq_idx][63:47]) hb_straddles++;
    end
    if (expected.taken && !missed && area_of(expected.next_pc) == area) hb_taken[area]++;

    // Take the first micro-op at the target of a jump between the halves
    if (hb_far_pending && expected.pc == hb_far_target) begin
      hb_far_pending = 1'b0;
      if (starts.origin[uop.ftq_idx] == dif_block_starts::FROM_BACKEND) hb_far_resumed++;
    end

    // Count the transfers of each site after its warm-up
    if (!oracle.hb_sites.exists(expected.pc)) return;
    site = oracle.hb_sites[expected.pc];
    runs = hb_runs.exists(expected.pc) ? hb_runs[expected.pc] + 1 : 1;
    hb_runs[expected.pc] = runs;
    case (site)
      dif_program::HB_COND_ACROSS: if (expected.taken && !missed) hb_conds_across++;
      dif_program::HB_FAR: begin
        hb_far++;
        hb_far_pending = 1'b1;
        hb_far_target = expected.next_pc;
      end
      default: begin
        if (runs <= cfg.hb_warmup_runs) return;
        if (site == dif_program::HB_NON_CANONICAL) begin
          if (!missed) hb_non_canonical++;
          return;
        end
        if (site == dif_program::HB_TIE) begin
          hb_ties++;
          hb_ties_missed += missed;
          return;
        end
        if (site == dif_program::HB_INDIRECT_ACROSS) begin
          hb_indirect_across++;
          hb_indirect_across_missed += missed;
          return;
        end
        hb_jumps_across++;
        if (!missed) return;
        hb_jumps_across_missed++;
        fail($sformatf("jump at %h on run %0d predicted taken %0d to %h (bits 47 to 0 %h), expected %h",
                       expected.pc, runs, uop.pred_taken, next_full, uop.pred_target,
                       expected.next_pc));
      end
    endcase
  endfunction

  // Upper-bits cases against their floors
  function void check_hibits();
    $display("hibits: %0d blocks started from a restart and %0d from the block before them",
             starts.restarts, starts.chained);
    for (int a = 0; a < 4; a++) begin
      area_e area;
      area = area_e'(a);
      if (hb_uops[a] > 0)
        $display("hibits: %s %0d micro-ops, %0d carried, %0d taken transfers predicted within it, %0d first blocks after a back-end redirect and %0d after reset",
                 area.name(), hb_uops[a], hb_carried[a], hb_taken[a], hb_backend_entries[a],
                 hb_reset_entries[a]);
    end
    $display("hibits: %0d sequential steps and %0d split instructions across a change of bits 63 to 47, %0d of them carried and %0d in a block that holds both halves, %0d faults at the edge %h",
             hb_crossings, hb_split_crossings, hb_carried_across, hb_straddles, hb_edge_faults,
             cfg.edge_address);
    $display("hibits: after %0d warm-up runs, %0d of %0d jumps (bound 0) and %0d of %0d indirect jumps (bound %0d%%) between the halves mispredicted, %0d taken back edges across zero",
             cfg.hb_warmup_runs, hb_jumps_across_missed, hb_jumps_across,
             hb_indirect_across_missed, hb_indirect_across, cfg.hb_indirect_bound_percent,
             hb_conds_across);
    $display("hibits: %0d jumps 2^47 or more away, %0d resumed at their target after the redirect, %0d predicted jumps to a non-canonical address",
             hb_far, hb_far_resumed, hb_non_canonical);
    $display("hibits: after %0d warm-up runs, %0d of %0d returns from a block start exactly 2^47 above their target mispredicted (bound %0d%%)",
             cfg.hb_warmup_runs, hb_ties_missed, hb_ties, cfg.hb_indirect_bound_percent);
    if (!cfg.check_hibits) return;
    if (hb_uops[cfg.hb_area] < longint'(cfg.hb_min_uops))
      fail($sformatf("%0d micro-ops in %s, at least %0d expected", hb_uops[cfg.hb_area],
                     cfg.hb_area.name(), cfg.hb_min_uops));
    if (hb_carried[cfg.hb_area] < longint'(cfg.hb_min_carried))
      fail($sformatf("%0d carried instructions in %s, at least %0d expected",
                     hb_carried[cfg.hb_area], cfg.hb_area.name(), cfg.hb_min_carried));
    if (hb_taken[cfg.hb_area] < longint'(cfg.hb_min_taken))
      fail($sformatf("%0d predicted taken transfers in %s, at least %0d expected",
                     hb_taken[cfg.hb_area], cfg.hb_area.name(), cfg.hb_min_taken));
    if (hb_backend_entries[cfg.hb_area] < longint'(cfg.hb_min_backend_entries))
      fail($sformatf("%0d first blocks after a back-end redirect in %s, at least %0d expected",
                     hb_backend_entries[cfg.hb_area], cfg.hb_area.name(),
                     cfg.hb_min_backend_entries));
    if (hb_reset_entries[cfg.hb_area] < longint'(cfg.hb_min_reset_entries))
      fail($sformatf("%0d first blocks after reset in %s, at least %0d expected",
                     hb_reset_entries[cfg.hb_area], cfg.hb_area.name(), cfg.hb_min_reset_entries));
    if (hb_edge_faults < longint'(cfg.hb_min_edge_faults))
      fail($sformatf("%0d faults at the edge reached sequentially, at least %0d expected",
                     hb_edge_faults, cfg.hb_min_edge_faults));
    if (hb_crossings < longint'(cfg.hb_min_wraps) ||
        hb_split_crossings < longint'(cfg.hb_min_wrap_splits))
      fail($sformatf("%0d sequential steps and %0d split instructions across a change of bits 63 to 47, at least %0d and %0d expected",
                     hb_crossings, hb_split_crossings, cfg.hb_min_wraps, cfg.hb_min_wrap_splits));
    if (hb_carried_across < longint'(cfg.hb_min_wrap_carried) ||
        hb_straddles < longint'(cfg.hb_min_wrap_straddles))
      fail($sformatf("%0d carried split instructions and %0d in a block that holds both halves, at least %0d and %0d expected",
                     hb_carried_across, hb_straddles, cfg.hb_min_wrap_carried,
                     cfg.hb_min_wrap_straddles));
    if (hb_jumps_across < longint'(cfg.hb_min_jumps_across))
      fail($sformatf("%0d jumps between the halves after warm-up, at least %0d expected",
                     hb_jumps_across, cfg.hb_min_jumps_across));
    if (hb_conds_across < longint'(cfg.hb_min_conds_across))
      fail($sformatf("%0d predicted taken back edges across zero, at least %0d expected",
                     hb_conds_across, cfg.hb_min_conds_across));
    if (hb_indirect_across - hb_indirect_across_missed < longint'(cfg.hb_min_indirect_across))
      fail($sformatf("%0d indirect jumps between the halves predicted after warm-up, at least %0d expected",
                     hb_indirect_across - hb_indirect_across_missed, cfg.hb_min_indirect_across));
    else if (hb_indirect_across_missed * 100 > cfg.hb_indirect_bound_percent * hb_indirect_across)
      fail($sformatf("%0d of %0d indirect jumps between the halves mispredicted after warm-up, bound %0d%%",
                     hb_indirect_across_missed, hb_indirect_across,
                     cfg.hb_indirect_bound_percent));
    if (hb_far < longint'(cfg.hb_min_far) || hb_far_resumed < longint'(cfg.hb_min_far))
      fail($sformatf("%0d jumps 2^47 or more away and %0d resumed at their target, at least %0d expected",
                     hb_far, hb_far_resumed, cfg.hb_min_far));
    if (hb_ties - hb_ties_missed < longint'(cfg.hb_min_ties))
      fail($sformatf("%0d returns from a block start exactly 2^47 above their target predicted after warm-up, at least %0d expected",
                     hb_ties - hb_ties_missed, cfg.hb_min_ties));
    else if (hb_ties_missed * 100 > cfg.hb_indirect_bound_percent * hb_ties)
      fail($sformatf("%0d of %0d returns from a block start exactly 2^47 above their target mispredicted after warm-up, bound %0d%%",
                     hb_ties_missed, hb_ties, cfg.hb_indirect_bound_percent));
    if (hb_non_canonical < longint'(cfg.hb_min_non_canonical))
      fail($sformatf("%0d predicted jumps to a non-canonical address after warm-up, at least %0d expected",
                     hb_non_canonical, cfg.hb_min_non_canonical));
  endfunction

  // One accepted micro-op of the correct path
  task take_uop(uop_t uop);
    path_entry_t expected;
    bit retry;
    bit [63:0] predicted;
    redirect_cause_e cause;
    if (discard) return;
    if (oracle.replay && oracle.done_replay()) return;
    track_block(uop);
    expected = oracle.peek();

    // Fetch again from here after a translation change
    if (replay_next) begin
      replay_next = 1'b0;
      ask(CAUSE_REPLAY, uop, expected.pc, 1'b0);
      return;
    end

    if (!check_uop(uop, expected, retry)) begin
      ask(CAUSE_REPLAY, uop, expected.pc, 1'b0);
      return;
    end
    checked++;
    watch_hibits(uop, expected);
    block_first = 1'b0;
    last_progress = vif.cycle;
    dif_decode_rate::take(cfg, checked - 1, expected, uop_cached, vif.cycle);
    if (cfg.measure_rate && checked == cfg.instructions / 3) begin
      rate_start_cycle = vif.cycle;
      rate_start_count = checked;
    end
    if (retry) begin
      ask(CAUSE_EXCEPTION, uop, expected.pc, 1'b0);
      return;
    end

    // Cut the block before traps, faults and injected redirects
    if (expected.fault || expected.illegal || expected.kind == K_TRAP ||
        expected.kind == K_TRAP_RETURN) begin
      oracle.consume();
      ask(expected.kind == K_TRAP_RETURN ? CAUSE_TRAP_RETURN : CAUSE_EXCEPTION, uop,
          expected.next_pc, 1'b0);
      return;
    end
    if (cfg.inject_percent > 0 && $urandom_range(0, 99) < cfg.inject_percent) begin
      case ($urandom_range(0, 2))
        0: cause = CAUSE_EXCEPTION;
        1: cause = CAUSE_TRAP_RETURN;
        default: cause = CAUSE_REPLAY;
      endcase
      ask(cause, uop, expected.pc, 1'b0);
      return;
    end
    if (replay_fence(uop, expected)) return;

    check_block_end(uop, expected);
    if (uc != null)
      uc.correct_path(uop, expected, full_of(uop, uop.pred_target),
                      oracle.uc_return_sites.exists(expected.pc));
    if (expected.kind == K_RET) check_return(uop, expected);
    if (rules != null) rules.take_uop(uop, expected);
    if (expected.kind == K_COND) begin
      watch_loop_branch(uop, expected);
      watch_biased_branch(uop, expected);
    end
    if (expected.kind inside {K_IJUMP, K_ICALL} && oracle.correlated_sites.exists(expected.pc))
      indirect_missed[expected.pc].push_back(full_of(uop, uop.pred_target) != expected.next_pc);

    // Commit the instruction
    blocks[$].committed[uop.offset] = 1'b1;
    if (expected.taken) begin
      blocks[$].taken[uop.offset] = 1'b1;
      blocks[$].target = expected.next_pc[VADDR_W-1:0];
    end
    oracle.consume();

    case (expected.kind)
      K_FENCE_I: begin
        oracle.apply_patch(expected.pc, 1'b0);
        ask(CAUSE_FENCE_I, uop, expected.next_pc, 1'b0);
        return;
      end
      K_SFENCE: begin
        bit remap;
        ask(CAUSE_SFENCE_VMA, uop, expected.next_pc, 1'b0);
        remap = sfence_operands(expected);
        if (remap) oracle.apply_patch(expected.pc, 1'b1);
        tlb_wait = cfg.sfence_wait_tlb;
        return;
      end
      K_SATP: begin
        if (cfg.regimes.size() > 1) begin
          apply_regime((regime_index + 1) % cfg.regimes.size());
          replay_next = 1'b1;
        end
      end
      default: ;
    endcase

    // Redirect on a mispredict, or force one that repeats the outcome
    predicted = full_of(uop, uop.pred_target);
    foreach (oracle.copy_pcs[i])
      if (expected.pc == oracle.copy_pcs[i]) copy_missed[i].push_back(predicted != expected.next_pc);

    // A taken transfer must be the last committed instruction of its block, so a wrong direction
    // is a mispredict even where the target is the fall-through address
    if (predicted != expected.next_pc || uop.pred_taken != expected.taken) begin
      if (expected.kind == K_COND && !expected.rvc && expected.pc[11:0] == 12'hffe &&
          tlb.last_request.exists(expected.pc[VADDR_W-1:12] + 1) &&
          tlb.last_request[expected.pc[VADDR_W-1:12] + 1] + 200 > vif.cycle)
        split_branch_itlb_miss++;
      mispredicts_total++;
      mispredicts[provider_of(uop)]++;
      ask(CAUSE_MISPREDICT, uop, expected.next_pc, expected.taken);
    end else if (cfg.inject_mispredict_percent > 0 &&
                 $urandom_range(0, 99) < cfg.inject_mispredict_percent) begin
      ask(CAUSE_MISPREDICT, uop, expected.next_pc, expected.taken);
    end else if (cfg.ftq_full_mode && full_phase == 1 && uop.ftq_idx == youngest &&
                 ftq_age(youngest, vif.trace.head) == FTQ_ENTRIES - 2) begin
      ask(CAUSE_MISPREDICT, uop, expected.next_pc, expected.taken);
      request_delay = 0;
      full_phase = 2;
    end else if (cfg.ftq_full_mode && full_phase == 3 && uop.ftq_idx != full_first_idx) begin
      if (uop.ftq_idx != ftq_next(full_first_idx) || youngest != uop.ftq_idx ||
          ftq_age(youngest, vif.trace.head) != FTQ_ENTRIES - 1)
        fail($sformatf("block after the full-queue redirect is %0d, youngest %0d, %0d held",
                       uop.ftq_idx, youngest, ftq_age(youngest, vif.trace.head) + 1));
      ask(CAUSE_MISPREDICT, uop, expected.next_pc, expected.taken);
      request_delay = 0;
      ready_low_seen = 1'b0;
      full_phase = 4;
    end
  endtask

  // Slot of a prediction that ends at an offset, or -1
  static function int slot_at(block_pred_t prediction, bit [OFFSET_W-1:0] offset);
    for (int i = 0; i < SLOTS; i++)
      if (prediction.slots[i].valid && prediction.slots[i].offset == offset) return i;
    return -1;
  endfunction

  // A back edge of the nested loops. The trackers count a run exactly when every instance of
  // the branch in it, and the exit before it, was a conditional slot of its block's final
  // prediction, because an instance without a slot adds no history bit. In such a clean run a
  // slot that the loop predictor decides is always right.
  function void watch_loop_branch(uop_t uop, path_entry_t expected);
    block_pred_t prediction;
    int slot;
    bit missed;
    bit late;
    bit dirty;
    bit decided;
    bit run_dirty;
    if (!oracle.loop_sites.exists(expected.pc)) return;
    missed = full_of(uop, uop.pred_target) != expected.next_pc;
    late = checked > longint'(cfg.instructions) * cfg.loop_warmup_percent / 100;
    slot = -1;
    prediction = '0;
    if (kept_final_known[uop.ftq_idx]) begin
      prediction = kept_final[uop.ftq_idx];
      slot = slot_at(prediction, uop.offset);
    end
    dirty = slot < 0;
    if (slot >= 0) dirty |= prediction.slots[slot].kind != BR_COND;
    decided = !dirty && prediction.dir_src[slot] == DIR_LOOP;
    run_dirty = loop_run_dirty.exists(expected.pc) ? loop_run_dirty[expected.pc] : 1'b1;
    run_dirty |= dirty;
    loop_run_dirty[expected.pc] = run_dirty;

    // Count exits and the slots that the loop predictor decided
    if (late && !expected.taken) begin
      loop_exits++;
      loop_exits_missed += missed;
    end
    if (late && decided) begin
      loop_decided++;
      loop_decided_missed += missed;
      if (!run_dirty) begin
        loop_clean++;
        loop_clean_missed += missed;
        if (!expected.taken) loop_clean_exits++;
        if (missed)
          fail($sformatf("loop branch at %h %s by the loop predictor in a run the trackers saw whole (block %0d)",
                         expected.pc, expected.taken ? "predicted to exit" : "predicted to stay",
                         uop.ftq_idx));
      end
    end

    // Start the next run from this exit
    if (!expected.taken) loop_run_dirty[expected.pc] = dirty;
  endfunction

  // A biased branch after warm-up, and whether the corrector decided it
  function void watch_biased_branch(uop_t uop, path_entry_t expected);
    block_pred_t prediction;
    int slot;
    bit missed;
    if (!oracle.biased_sites.exists(expected.pc)) return;
    if (checked <= longint'(cfg.instructions) * cfg.sc_warmup_percent / 100) return;
    missed = full_of(uop, uop.pred_target) != expected.next_pc;
    biased_late++;
    biased_late_missed += missed;
    if (!kept_final_known[uop.ftq_idx]) return;
    prediction = kept_final[uop.ftq_idx];
    slot = slot_at(prediction, uop.offset);
    if (slot >= 0 && prediction.dir_src[slot] == DIR_SC) begin
      sc_biased++;
      sc_biased_missed += missed;
    end
  endfunction

  // Later predictors on the trace. A block goes on to P4 only when it missed the L1 BTB, hit the
  // L2 BTB, kept its L2 read and is not the first block after a back-end win. It is then
  // reported on final4 three cycles after its P1 with source SRC_L2, and every other block on
  // final two cycles after its P1. A lost L2 read is one whose P1 meets an L2 training write.
  function void watch_later(trace_t trace);
    if (trace.alloc_valid) begin
      alloc_cycle_of[trace.alloc_idx] = vif.cycle;
      timing_known[trace.alloc_idx] = !trace.sweep_busy;
      first_after_backend[trace.alloc_idx] = backend_first_due &&
                                             trace.alloc_pred.start == backend_first_target;
      lost_read[trace.alloc_idx] = trace.alloc_l2_lost;
      backend_first_due = 1'b0;
      if (trace.alloc_l2_lost) l2_lost++;
      if (cfg.check_l2 && trace.alloc_l2_lost != trace.l2_busy)
        fail($sformatf("block %0d at %h has alloc_l2_lost %0d in a cycle with l2_busy %0d",
                       trace.alloc_idx, trace.alloc_pred.start, trace.alloc_l2_lost,
                       trace.l2_busy));
    end
    if (trace.redirect_valid) begin
      backend_first_due = trace.redirect_src == RSRC_BACKEND && !trace.sweep_busy;
      backend_first_target = trace.redirect_target;
      if (trace.redirect_src == RSRC_P4) p4_winners++;
    end
    if (trace.l2_write) l2_writes++;
    if (vif.events.l2_read_lost) l2_lost_events++;
  endfunction

  // Stage and cycle of one final prediction
  function void time_final(trace_t trace, bit p4);
    longint unsigned delay;
    bit first;
    bit lost;
    string problem;
    for (int s = 0; s < SLOTS; s++) begin
      if (trace.final_pred.slots[s].valid && trace.final_pred.slots[s].kind == BR_COND) begin
        if (trace.final_pred.dir_src[s] == DIR_SC) sc_finals++;
        if (trace.final_pred.dir_src[s] == DIR_LOOP) loop_finals++;
      end
    end
    if (trace.final_pred.btb_src == SRC_L2) l2_finals++;
    if (!timing_known[trace.final_idx]) return;
    timing_known[trace.final_idx] = 1'b0;
    first = first_after_backend[trace.final_idx];
    lost = lost_read[trace.final_idx];
    delay = vif.cycle - alloc_cycle_of[trace.final_idx];
    if (p4) finals_in_p4++;
    else finals_in_p3++;
    if (first) first_blocks_timed++;
    if (!cfg.check_final_timing) return;
    problem = "";
    if (delay != (p4 ? 3 : 2)) problem = $sformatf("%0d cycles after its P1", delay);
    else if (p4 && trace.final_pred.btb_src != SRC_L2) problem = "without SRC_L2";
    else if (!p4 && trace.final_pred.btb_src == SRC_L2) problem = "with SRC_L2";
    else if (p4 && first) problem = "as the first block after a back-end redirect";
    else if (p4 && lost) problem = "after losing its L2 read";
    if (problem != "")
      fail($sformatf("block %0d at %h (source %0s) on final%0s %0s", trace.final_idx,
                     trace.final_pred.start, trace.final_pred.btb_src.name(), p4 ? "4" : "",
                     problem));
  endfunction

  // ITTAGE provider of a final prediction, which names no table unless the block ends taken at an
  // indirect jump or call
  function void watch_it_provider(trace_t trace);
    bit indirect_end;
    indirect_end = 1'b0;
    for (int i = 0; i < SLOTS; i++)
      if (trace.final_pred.taken && trace.final_pred.slots[i].valid &&
          trace.final_pred.slots[i].offset == trace.final_pred.end_offset &&
          trace.final_pred.slots[i].kind inside {BR_IJUMP, BR_ICALL})
        indirect_end = 1'b1;
    if (indirect_end) it_providers[trace.final_it_provider]++;
    if (!cfg.check_ittage) return;
    if (!indirect_end && trace.final_it_provider != ITTAGE_SRC_NONE)
      fail($sformatf("block %0d at %h does not end at an indirect jump but names ITTAGE provider %0d",
                     trace.final_idx, trace.final_pred.start, trace.final_it_provider));
    if (indirect_end && (trace.final_pred.tgt_src == TGT_ITTAGE) !=
                        (trace.final_it_provider != ITTAGE_SRC_NONE))
      fail($sformatf("block %0d at %h ends at an indirect jump with target from %s and ITTAGE provider %0d",
                     trace.final_idx, trace.final_pred.start, trace.final_pred.tgt_src.name(),
                     trace.final_it_provider));
  endfunction

  // Trace of the prediction side
  function void watch_trace();
    trace_t trace;
    trace = vif.trace;
    void'(starts.sample(trace, vif.redirect));
    if (trace.alloc_valid) begin
      block_start[trace.alloc_idx] = trace.alloc_pred.start;
      start_known[trace.alloc_idx] = 1'b1;
      final_known[trace.alloc_idx] = 1'b0;
      youngest = trace.alloc_idx;
      if (cfg.dump_ftq)
        $display("[%0d] ftq alloc %0d start %h end %0d taken %0d target %h src %s", vif.cycle,
                 trace.alloc_idx, trace.alloc_pred.start, trace.alloc_pred.end_offset,
                 trace.alloc_pred.taken, trace.alloc_pred.target, trace.alloc_pred.btb_src.name());
    end
    if (trace.redirect_valid && trace.redirect_src != RSRC_RESET) returns_since_repair = 0;
    if (trace.alloc_valid) kept_final_known[trace.alloc_idx] = 1'b0;
    if (trace.redirect_valid && trace.redirect_src == RSRC_PREDECODE)
      kept_final_known[trace.redirect_idx] = 1'b0;

    // Take the P4 block first, because it is the older when both report
    watch_later(trace);
    if (trace.final4_valid) watch_final(p4_view(trace), 1'b1);
    if (trace.final_valid) watch_final(trace, 1'b0);
    if (trace.final4_valid && trace.final_valid &&
        ftq_age(trace.final4_idx, trace.head) >= ftq_age(trace.final_idx, trace.head))
      fail($sformatf("final4 block %0d is not older than final block %0d (head %0d)",
                     trace.final4_idx, trace.final_idx, trace.head));

    if (trace.train_it_valid) it_allocations[trace.train_it_alloc]++;
    if (vif.events.ras_full) ras_full_cycles++;
    if (trace.redirect_valid) begin
      youngest = trace.redirect_idx;
      if (trace.redirect_src != RSRC_BACKEND) final_known[trace.redirect_idx] = 1'b0;
      if (cfg.dump_ftq)
        $display("[%0d] ftq redirect %s block %0d to %h", vif.cycle, trace.redirect_src.name(),
                 trace.redirect_idx, trace.redirect_target);
    end
    if (cfg.dump_ftq && trace.train_valid)
      $display("[%0d] ftq train %0d", vif.cycle, trace.train_idx);
    watch_tage(trace);
  endfunction

  // The final4 group in the places of the final group
  static function trace_t p4_view(trace_t trace);
    trace_t view;
    view = trace;
    view.final_valid = trace.final4_valid;
    view.final_idx = trace.final4_idx;
    view.final_pred = trace.final4_pred;
    view.final_alt = trace.final4_alt;
    view.final_alt_used = trace.final4_alt_used;
    view.final_it_provider = trace.final4_it_provider;
    view.final_loop = trace.final4_loop;
    return view;
  endfunction

  // One block made final in its P3 cycle (final) or its P4 cycle (final4)
  function void watch_final(trace_t trace, bit p4);
    final_pred[trace.final_idx] = trace.final_pred;
    final_known[trace.final_idx] = 1'b1;
    kept_final[trace.final_idx] = trace.final_pred;
    kept_final_known[trace.final_idx] = 1'b1;
    if (cfg.dump_ftq)
      $display("[%0d] ftq final%s %0d start %h end %0d taken %0d target %h src %s dir %s/%s tgt %s",
               vif.cycle, p4 ? "4" : "", trace.final_idx, trace.final_pred.start,
               trace.final_pred.end_offset, trace.final_pred.taken, trace.final_pred.target,
               trace.final_pred.btb_src.name(), trace.final_pred.dir_src[0].name(),
               trace.final_pred.dir_src[1].name(), trace.final_pred.tgt_src.name());
    if (cfg.dump_ftq)
      for (int i = 0; i < LOOP_TRACKERS; i++)
        if (trace.final_loop.trk[i].valid)
          $display("[%0d] ftq final%s %0d tracker %0d key %h dir %0d count %0d begun %0d (pointer %0d)",
                   vif.cycle, p4 ? "4" : "", trace.final_idx, i, trace.final_loop.trk[i].key,
                   trace.final_loop.trk[i].dir, trace.final_loop.trk[i].count,
                   trace.final_loop.trk[i].begun, trace.final_loop.ptr);
    watch_it_provider(trace);
    for (int s = 0; s < SLOTS; s++)
      if (trace.final_pred.slots[s].valid && trace.final_pred.slots[s].kind == BR_COND &&
          !trace.final_alt_used[s])
        providers[trace.final_pred.dir_src[s]]++;
    time_final(trace, p4);
  endfunction

  // Providers, allocations and the useful-counter reset, which must fall on every N-th update
  function void watch_tage(trace_t trace);
    if (trace.train_tage_valid) begin
      tage_updates++;
      for (int s = 0; s < SLOTS; s++) allocations[trace.train_alloc[s]]++;
    end
    if (trace.u_reset) begin
      u_resets++;
      if (!trace.train_tage_valid || tage_updates % u_reset_period != 0)
        fail($sformatf("useful reset after %0d TAGE updates (update reported now %0d), period %0d",
                       tage_updates, trace.train_tage_valid, u_reset_period));
    end else if (trace.train_tage_valid && tage_updates % u_reset_period == 0) begin
      fail($sformatf("no useful reset at TAGE update %0d, period %0d", tage_updates,
                     u_reset_period));
    end
  endfunction

  // Long tables used, and copied branches learned after their warm-up
  function void check_tage();
    for (int table_number = 5; table_number <= 8; table_number++) begin
      dir_src_e source;
      source = dir_src_e'(DIR_T1 + table_number - 1);
      $display("tage: T%0d provided %0d final slots and took %0d allocations", table_number,
               providers[source], allocations[table_number]);
      if (cfg.check_long_tables && (providers[source] == 0 || allocations[table_number] == 0))
        fail($sformatf("T%0d never provided (%0d) or was never allocated (%0d)", table_number,
                       providers[source], allocations[table_number]));
    end
    foreach (oracle.copy_pcs[i]) begin
      int runs;
      int warmup;
      int late;
      int missed_early;
      int missed_late;
      runs = copy_missed.exists(i) ? copy_missed[i].size() : 0;
      warmup = runs * cfg.copy_warmup_percent / 100;
      late = runs - warmup;
      missed_early = 0;
      missed_late = 0;
      for (int n = 0; n < runs; n++) begin
        if (n < warmup) missed_early += copy_missed[i][n];
        else missed_late += copy_missed[i][n];
      end
      $display("tage: copy %0d at %h for T%0d, %0d of %0d mispredicted in warm-up, %0d of %0d after (bound %0d%%)",
               i, oracle.copy_pcs[i], oracle.copy_tables[i], missed_early, warmup, missed_late,
               late, cfg.copy_bound_percent);
      if (late < 20)
        fail($sformatf("copy at %h ran %0d times after warm-up, 20 needed", oracle.copy_pcs[i],
                       late));
      else if (missed_late * 100 > cfg.copy_bound_percent * late)
        fail($sformatf("copy at %h for T%0d mispredicted %0d of %0d times after warm-up, bound %0d%%",
                       oracle.copy_pcs[i], oracle.copy_tables[i], missed_late, late,
                       cfg.copy_bound_percent));
    end
    $display("tage: %0d updates, %0d useful resets (period %0d)", tage_updates, u_resets,
             u_reset_period);
    if (u_resets < cfg.min_u_resets)
      fail($sformatf("%0d useful resets, at least %0d expected", u_resets, cfg.min_u_resets));
  endfunction

  // Ready of the rename bus for the next cycle
  function bit next_ready();
    if (cfg.ready_mode == READY_MIXED) begin
      if (mode_left <= 0) begin
        ready_mode = ready_mode_e'($urandom_range(0, 3));
        mode_left = $urandom_range(200, 800);
      end
      mode_left--;
    end else begin
      ready_mode = cfg.ready_mode;
    end
    case (ready_mode)
      READY_ALWAYS: return 1'b1;
      READY_RANDOM: return $urandom_range(0, 99) < 70;
      READY_TOGGLE: begin
        ready_level = !ready_level;
        return ready_level;
      end
      default: begin
        if (ready_left <= 0) begin
          ready_level = !ready_level;
          ready_left = ready_level ? $urandom_range(10, 200) : $urandom_range(5, 120);
        end
        ready_left--;
        return ready_level;
      end
    endcase
  endfunction

  // Full-queue sequence: hold commits until 64 blocks are held, redirect at the youngest, let
  // the next block take the spare entry, then redirect at that one, which must wait for a commit
  function void full_sequence(bit accepted);
    int held;
    held = int'(ftq_age(youngest, vif.trace.head)) + 1;
    case (full_phase)
      0: if (checked > full_next_start) begin
        commit_hold = 1'b1;
        full_phase = 1;
        full_deadline = vif.cycle + 3000;
        $display("[%0d] backend: full-queue round %0d, commits held", vif.cycle, full_rounds);
      end
      2: if (!pending) begin
        full_first_idx = request.ftq_idx;
        full_phase = 3;
      end
      4: begin
        if (accepted && commit_hold)
          fail($sformatf("redirect at block %0d accepted with %0d held and commits stopped",
                         request.ftq_idx, held));
        if (driving && !vif.redirect_ready && !ready_low_seen) begin
          ready_low_seen = 1'b1;
          full_release_cycle = vif.cycle + 40;
        end
        if (ready_low_seen && vif.cycle == full_release_cycle) commit_hold = 1'b0;
        if (release_commit_cycle != 0 && pending && vif.cycle > release_commit_cycle + 1)
          fail($sformatf("redirect_ready still low %0d cycles after the commit in cycle %0d",
                         vif.cycle - release_commit_cycle, release_commit_cycle));
        if (!pending) begin
          $display("[%0d] backend: full-queue round %0d done", vif.cycle, full_rounds);
          full_phase = 5;
        end
      end
      5: begin
        commit_hold = 1'b0;
        release_commit_cycle = 0;
        full_rounds++;
        full_next_start = checked + 800;
        full_phase = 0;
      end
      default: ;
    endcase
    if ((full_phase == 1 || full_phase == 3) && vif.cycle > full_deadline) begin
      fail($sformatf("full-queue round %0d stuck in step %0d with %0d held", full_rounds,
                     full_phase, held));
      commit_hold = 1'b0;
      full_phase = 5;
    end
  endfunction

  // Redirect port: ready may be low only with all 65 entries held and the youngest named
  function void check_ready_low();
    int held;
    if (!ftq_used) begin
      fail("redirect_ready low with an empty FTQ (first cycles after reset)");
      return;
    end
    held = int'(ftq_age(youngest, vif.trace.head)) + 1;
    if (!(held == FTQ_ENTRIES && request.ftq_idx == youngest))
      fail($sformatf("redirect_ready low for block %0d with %0d held, youngest %0d",
                     request.ftq_idx, held, youngest));
  endfunction

  task step(bit active);
    bit accepted;
    accepted = 1'b0;

    // Sample the cycle that ended
    if (was_active) begin
      watch_trace();
      check_deferred_ends();
      if (driving && vif.redirect_valid) begin
        if (vif.redirect_ready) begin
          accepted = 1'b1;
        end else begin
          check_ready_low();
        end
      end
      if (cfg.sweep_cases && sweep_open) watch_sweep(accepted);
      if (bus_stalled && (vif.uop_valid != stalled_valid ||
                                       vif.uop != stalled_uops))
        fail("bus group changed while rename was stalled");
      if (measuring_bubble && |vif.uop_valid) begin
        int bubble;
        bubble = int'(vif.cycle - accept_cycle);
        bubble_sum[accept_cause] += bubble;
        bubble_count[accept_cause]++;
        if (bubble < bubble_min[accept_cause]) bubble_min[accept_cause] = bubble;
        if (bubble > bubble_max[accept_cause]) bubble_max[accept_cause] = bubble;
        measuring_bubble = 1'b0;
      end
      if (vif.uop_ready && |vif.uop_valid) begin
        for (int i = 0; i < BUS_SLOTS; i++) begin
          if (vif.uop_valid[i]) begin
            uop_cached = vif.trace.bus_cached[i];
            take_uop(vif.uop[i]);
          end
        end
      end
      bus_stalled = |vif.uop_valid && !vif.uop_ready && !accepted;
      stalled_valid = vif.uop_valid;
      stalled_uops = vif.uop;
      if (accepted) on_accept();
      if (cfg.measure_rate && checked >= cfg.instructions && rate_end_cycle == 0) begin
        rate_end_cycle = vif.cycle;
        rate_end_count = checked;
      end
    end

    if (!active) begin
      reset_state();
      if (cfg.sweep_cases) plan_sweep(was_active);
      was_active = 1'b0;
      return;
    end

    // Start the first cycle out of reset
    if (!was_active) begin
      reset_state();
      apply_regime(0);
      last_progress = vif.cycle;
      if (cfg.sweep_cases) begin
        if (sweep_entries.size() == 0) find_entries();
        sweep_open = 1'b1;
        sweep_cycle = 0;
      end else if (initial_reset_done) begin
        ask_restart(oracle.start_pc);
      end
      initial_reset_done = 1'b1;
      was_active = 1'b1;
    end

    if (cfg.sweep_cases && sweep_open) drive_sweep();
    if (cfg.ftq_full_mode) full_sequence(accepted);

    // Drive the redirect until it is accepted
    if (pending && !driving) begin
      if (request_delay > 0) begin
        request_delay--;
      end else if (tlb_wait > 0 && !tlb.outstanding) begin
        tlb_wait--;
      end else begin
        driving = 1'b1;
      end
    end
    vif.redirect_valid <= driving;
    if (driving) vif.redirect <= request;

    // Commit the oldest finished block. The block that a redirect names may commit in the
    // redirect's own cycle, but only while the FTQ has room, so that ready stays high. Pauses
    // make the commits come in bursts.
    vif.commit_valid <= 1'b0;
    same_cycle_commit = cfg.same_cycle_commit && driving && cut_final && !frees_block &&
                        blocks.size() > 0 && blocks[0].idx == request.ftq_idx &&
                        vif.redirect_ready && int'(ftq_age(youngest, vif.trace.head)) < 60 &&
                        $urandom_range(0, 1);
    if (cfg.commit_pause_max > 0 && vif.cycle >= commit_pause_end &&
        $urandom_range(0, 999) < cfg.commit_pause_permille)
      commit_pause_end = vif.cycle + $urandom_range(cfg.commit_pause_max / 2, cfg.commit_pause_max);
    if (blocks.size() > 0 && (blocks[0].complete || same_cycle_commit) && !commit_hold &&
        (vif.cycle >= commit_pause_end || ftq_age(youngest, vif.trace.head) >= 48) &&
        (!(pending && blocks[0].idx == request.ftq_idx) || same_cycle_commit) &&
        vif.cycle >= blocks[0].complete_cycle + $urandom_range(0, cfg.commit_delay_max)) begin
      commit_t commit;
      commit.ftq_idx = blocks[0].idx;
      commit.committed = blocks[0].committed;
      commit.taken = blocks[0].taken;
      commit.target = blocks[0].target;
      vif.commit <= commit;
      vif.commit_valid <= 1'b1;
      if (cover_monitor != null) cover_monitor.note_commit(commit);
      if (full_phase == 4 && release_commit_cycle == 0) release_commit_cycle = vif.cycle + 1;
      void'(blocks.pop_front());
      commits++;
      if (same_cycle_commit) same_cycle_commits++;
    end

    vif.uop_ready <= next_ready();
    was_active = 1'b1;
  endtask

  // Returns against their bound after warm-up
  function void check_returns();
    $display("ras: %0d returns, %0d predicted from the stack, %0d at depth 0 on the correct path, %0d cycles waiting on a full in-flight buffer",
             returns_total, returns_from_stack, returns_dropped, ras_full_cycles);
    $display("ras: after warm-up (%0d%% of the run) %0d of %0d returns known to the BTB at a depth above 0 mispredicted, %0d of %0d first returns after a winner (bound %0d%%), %0d not known to the BTB",
             cfg.return_warmup_percent, returns_late_missed, returns_late,
             returns_after_repair_missed, returns_after_repair, cfg.return_bound_percent,
             returns_unknown);
    $display("ras: %0d block starts on the correct path", path_block_seen.num());
    if (!cfg.check_return_stack) return;
    if (returns_late < 200 || returns_after_repair < 20)
      fail($sformatf("%0d returns and %0d first returns after a winner counted after warm-up, 200 and 20 needed",
                     returns_late, returns_after_repair));
    if (returns_late_missed * 100 > cfg.return_bound_percent * returns_late)
      fail($sformatf("%0d of %0d returns mispredicted after warm-up, bound %0d%%",
                     returns_late_missed, returns_late, cfg.return_bound_percent));
    if (returns_after_repair_missed * 100 > cfg.return_bound_percent * returns_after_repair)
      fail($sformatf("%0d of %0d first returns after a winner mispredicted, bound %0d%%",
                     returns_after_repair_missed, returns_after_repair, cfg.return_bound_percent));
    if (ras_full_cycles < cfg.min_ras_full)
      fail($sformatf("%0d cycles waited on a full in-flight buffer, at least %0d expected",
                     ras_full_cycles, cfg.min_ras_full));
  endfunction

  // Split the runs of one jump at its warm-up and count the misses after it
  function void count_late(bit missed[$], output int late, output int missed_late);
    int warmup;
    warmup = missed.size() * cfg.indirect_warmup_percent / 100;
    late = missed.size() - warmup;
    missed_late = 0;
    for (int n = warmup; n < missed.size(); n++) missed_late += missed[n];
  endfunction

  // ITTAGE providers, and correlated indirect jumps against their bound after warm-up
  function void check_ittage();
    longint unsigned from_tables;
    int late_total;
    int missed_total;
    int counted;
    from_tables = 0;
    $display("ittage: final targets from base %0d, I1 to I6 %0d %0d %0d %0d %0d %0d",
             it_providers[0], it_providers[1], it_providers[2], it_providers[3],
             it_providers[4], it_providers[5], it_providers[6]);
    $display("ittage: allocations in I1 to I6 %0d %0d %0d %0d %0d %0d", it_allocations[1],
             it_allocations[2], it_allocations[3], it_allocations[4], it_allocations[5],
             it_allocations[6]);
    for (int k = 1; k <= ITTAGE_TABLES; k++) from_tables += it_providers[k];
    late_total = 0;
    missed_total = 0;
    counted = 0;
    foreach (indirect_missed[site]) begin
      int late;
      int missed_late;
      count_late(indirect_missed[site], late, missed_late);
      $display("ittage: jump at %h with %0d targets, %0d of %0d runs after warm-up mispredicted",
               site, oracle.indirect_rules[site].count, missed_late, late);
      if (indirect_missed[site].size() < cfg.indirect_min_runs) continue;
      counted++;
      late_total += late;
      missed_total += missed_late;
    end
    $display("ittage: %0d of %0d correlated jumps ran %0d times or more, %0d of %0d of their runs after warm-up (%0d%%) mispredicted (bound %0d%%)",
             counted, indirect_missed.num(), cfg.indirect_min_runs, missed_total, late_total,
             cfg.indirect_warmup_percent, cfg.indirect_bound_percent);
    foreach (oracle.itt_copy_pcs[i]) begin
      int late;
      int missed_late;
      bit [63:0] site;
      site = oracle.itt_copy_pcs[i];
      late = 0;
      missed_late = 0;
      if (indirect_missed.exists(site)) count_late(indirect_missed[site], late, missed_late);
      if (!cfg.check_ittage_tables) continue;
      if (late < 20)
        fail($sformatf("jump at %h ran %0d times after warm-up, 20 needed", site, late));
      else if (missed_late * 100 > cfg.indirect_bound_percent * late)
        fail($sformatf("jump at %h for I%0d mispredicted %0d of %0d times after warm-up, bound %0d%%",
                       site, oracle.itt_copy_tables[i], missed_late, late,
                       cfg.indirect_bound_percent));
    end
    if (!cfg.check_ittage) return;
    if (from_tables == 0) fail("ITTAGE never gave a final target from I1 to I6");
    if (late_total < 100)
      fail($sformatf("%0d runs of correlated jumps after warm-up, 100 needed", late_total));
    else if (missed_total * 100 > cfg.indirect_bound_percent * late_total)
      fail($sformatf("%0d of %0d correlated jumps mispredicted after warm-up, bound %0d%%",
                     missed_total, late_total, cfg.indirect_bound_percent));
    if (cfg.check_ittage_tables)
      for (int k = 1; k <= ITTAGE_TABLES; k++)
        if (it_providers[k] == 0 || it_allocations[k] == 0)
          fail($sformatf("I%0d never provided (%0d) or was never allocated (%0d)", k,
                         it_providers[k], it_allocations[k]));
  endfunction

  // Region-table cases that the cover monitor counted
  function void check_regions();
    if (!cfg.check_ittage_regions) return;
    if (itt_regions_trained <= REGIONS)
      fail($sformatf("%0d target regions trained, more than %0d needed", itt_regions_trained,
                     REGIONS));
    if (itt_stale_regions == 0)
      fail("no ITTAGE target at the right offset in a replaced region");
    if (itt_fresh_regions == 0)
      fail("no ITTAGE target in a region written 3 or 4 cycles before the block's P1");
    if (itt_early_regions > 0)
      fail($sformatf("%0d ITTAGE targets in a region written less than 3 cycles before the block's P1",
                     itt_early_regions));
  endfunction

  // Loop exits after warm-up. No bound is put on all exits, because a run after a replaced
  // tracker or with a cold entry is left to TAGE.
  function void check_loops();
    $display("loop: after warm-up (%0d%% of the run) %0d of %0d loop exits mispredicted",
             cfg.loop_warmup_percent, loop_exits_missed, loop_exits);
    $display("loop: %0d of %0d instances decided by the loop predictor mispredicted, %0d of %0d in runs the trackers saw whole (bound 0), %0d exits among them",
             loop_decided_missed, loop_decided, loop_clean_missed, loop_clean, loop_clean_exits);
    $display("loop: %0d final slots from the loop predictor", loop_finals);
    if (!cfg.check_loops) return;
    if (loop_finals == 0) fail("no final prediction has a slot from the loop predictor (DIR_LOOP)");
    if (loop_clean_exits < cfg.min_loop_exits)
      fail($sformatf("%0d loop exits decided by the loop predictor in whole runs after warm-up, %0d needed",
                     loop_clean_exits, cfg.min_loop_exits));
  endfunction

  // Corrector overrides, and the biased branches that it decided after warm-up
  function void check_corrector();
    $display("sc: %0d final slots from the corrector", sc_finals);
    $display("sc: after warm-up (%0d%% of the run) %0d of %0d biased branches mispredicted, %0d of %0d decided by the corrector (bound %0d%%)",
             cfg.sc_warmup_percent, biased_late_missed, biased_late, sc_biased_missed, sc_biased,
             cfg.sc_bound_percent);
    if (!cfg.check_corrector) return;
    if (sc_finals < longint'(cfg.min_sc_overrides))
      fail($sformatf("%0d final slots from the corrector, at least %0d expected", sc_finals,
                     cfg.min_sc_overrides));
    if (sc_biased < 100)
      fail($sformatf("%0d biased branches decided by the corrector after warm-up, 100 needed",
                     sc_biased));
    else if (sc_biased_missed * 100 > cfg.sc_bound_percent * sc_biased)
      fail($sformatf("%0d of %0d biased branches decided by the corrector mispredicted, bound %0d%%",
                     sc_biased_missed, sc_biased, cfg.sc_bound_percent));
  endfunction

  // P4 overrides, L2 finals and lost reads against their minimums
  function void check_l2();
    $display("l2: %0d P4 overrides, %0d final predictions from the L2 BTB, %0d L2 writes, %0d lost reads, %0d l2_read_lost events, %0d blocks in wide chains",
             p4_winners, l2_finals, l2_writes, l2_lost, l2_lost_events, oracle.wide_blocks);
    $display("l2: %0d blocks final in P3 and %0d in P4, %0d first blocks after a back-end redirect timed",
             finals_in_p3, finals_in_p4, first_blocks_timed);
    if (!cfg.check_l2) return;
    if (l2_lost_events != l2_lost)
      fail($sformatf("%0d l2_read_lost events for %0d blocks reported with a lost L2 read",
                     l2_lost_events, l2_lost));
    if (p4_winners < longint'(cfg.min_p4_overrides))
      fail($sformatf("%0d P4 overrides, at least %0d expected", p4_winners, cfg.min_p4_overrides));
    if (l2_finals < longint'(cfg.min_l2_finals))
      fail($sformatf("%0d final predictions from the L2 BTB, at least %0d expected", l2_finals,
                     cfg.min_l2_finals));
    if (l2_lost < longint'(cfg.min_l2_lost))
      fail($sformatf("%0d lost L2 reads, at least %0d expected", l2_lost, cfg.min_l2_lost));
  endfunction

  function void report();
    check_tage();
    check_returns();
    check_ittage();
    check_regions();
    check_loops();
    check_corrector();
    check_l2();
    check_hibits();
    if (cfg.sweep_cases) check_sweeps();
    if (repeats > 0) $display("backend: %0d redirects sent twice", repeats);
    $display("backend: %0d micro-ops checked, %0d blocks committed (%0d with their redirect), %0d errors",
             checked, commits, same_cycle_commits, errors);
    $display("backend: %0d block ends checked against the final prediction, %0d cached micro-ops against the correction that followed them, %0d early hits cut at their lines",
             block_ends_checked, corrected_ends, early_cuts);
    $display("backend: %0d cached micro-ops whose correction a back-end redirect dropped",
             backend_over_correction);
    for (int i = 0; i < 6; i++) begin
      if (redirects_by_cause[i] > 0)
        $display("backend: %s %6d redirects, first micro-op after %0.2f cycles (min %0d, max %0d)",
                 cause_name(i), redirects_by_cause[i],
                 bubble_count[i] ? real'(bubble_sum[i]) / bubble_count[i] : 0.0,
                 bubble_count[i] ? bubble_min[i] : 0, bubble_count[i] ? bubble_max[i] : 0);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Redirects around the predictor sweep

  // Collect starts that the oracle can run from. An instruction of the path at which no call is
  // open will do, because every return after it then finds its address on the oracle's stack.
  function void find_entries();
    bit seen[bit [63:0]];
    path_entry_t entry;
    oracle.reset();
    for (int i = 0; i < SWEEP_WALK; i++) begin
      entry = oracle.peek();
      if (entry.fault || entry.illegal) break;
      if (oracle.return_stack.size() == 0 && !seen.exists(entry.pc)) begin
        seen[entry.pc] = 1'b1;
        sweep_entries.push_back(entry.pc);
      end
      oracle.consume();
    end
    oracle.reset();
    $display("[%0d] sweep: %0d starts found on the first %0d instructions of the path", vif.cycle,
             sweep_entries.size(), SWEEP_WALK);
  endfunction

  // Choose the case of the coming sweep while rst_ni is low. The reset vector is changed from the
  // second reset cycle on, so that it never changes in a cycle with rst_ni high.
  function void plan_sweep(bit reset_begins);
    bit [63:0] picks[$];
    int first;
    if (reset_begins) begin
      sweep_resets++;
      sweep_planned = 1'b0;
      return;
    end
    if (sweep_planned) return;
    sweep_planned = 1'b1;
    sweep_redirect_cycles.delete();
    sweep_targets.delete();
    sweep_alloc_cycle = SWEEP_CYCLES + 1;

    // Start from the program entry after the first reset
    if (sweep_resets > 0 && sweep_entries.size() < 3)
      fail($sformatf("%0d starts found, three needed", sweep_entries.size()));
    if (sweep_resets == 0 || sweep_entries.size() < 3) begin
      sweep_case = SWEEP_QUIET;
      sweep_vector = oracle.start_pc[VADDR_W-1:0];
      sweep_start = oracle.start_pc;
      $display("[%0d] sweep: reset %0d, %s, reset vector %h", vif.cycle, sweep_resets,
               sweep_case.name(), sweep_vector);
      return;
    end

    // Run every case once in a random order, then again
    if (sweep_order.size() == 0) begin
      for (int c = 0; c < SWEEP_KINDS; c++) sweep_order.push_back(sweep_case_e'(c));
      sweep_order.shuffle();
    end
    sweep_case = sweep_order[(sweep_resets - 1) % sweep_order.size()];

    // Draw the reset vector and two targets, all apart
    picks = sweep_entries;
    picks.shuffle();
    if (picks[0][63:VADDR_W] != '0)
      fail($sformatf("reset vector %h drawn above bit %0d", picks[0], VADDR_W - 1));
    sweep_vector = picks[0][VADDR_W-1:0];
    sweep_start = picks[0];
    case (sweep_case)
      SWEEP_FIRST: add_sweep_redirect(1, picks[1]);
      SWEEP_MIDDLE: add_sweep_redirect($urandom_range(2, SWEEP_CYCLES - 1), picks[1]);
      SWEEP_TWICE: begin
        first = $urandom_range(1, SWEEP_CYCLES - 1);
        add_sweep_redirect(first, picks[1]);
        add_sweep_redirect($urandom_range(first + 1, SWEEP_CYCLES), picks[2]);
      end
      SWEEP_LAST: add_sweep_redirect(SWEEP_CYCLES, picks[1]);
      SWEEP_AFTER: begin
        add_sweep_redirect(SWEEP_CYCLES + 1, picks[1]);
        sweep_alloc_cycle = SWEEP_CYCLES + 2;
      end
      default: ;
    endcase
    vif.reset_vector <= sweep_vector;
    oracle.start_pc = sweep_start;
    $display("[%0d] sweep: reset %0d, %s, reset vector %h%s", vif.cycle, sweep_resets,
             sweep_case.name(), sweep_vector, describe_sweep_redirects());
  endfunction

  // Plan one redirect. The newest one in the sweep, or the one after it, gives the start.
  function void add_sweep_redirect(int cycle, bit [63:0] target);
    sweep_redirect_cycles.push_back(cycle);
    sweep_targets.push_back(target);
    sweep_start = target;
  endfunction

  function string describe_sweep_redirects();
    string text;
    text = "";
    foreach (sweep_redirect_cycles[i])
      text = {text, $sformatf(", redirect in cycle %0d to %h", sweep_redirect_cycles[i],
                              sweep_targets[i])};
    return text;
  endfunction

  // Drive the redirect planned for the coming cycle
  function void drive_sweep();
    sweep_cycle++;
    foreach (sweep_redirect_cycles[i])
      if (sweep_redirect_cycles[i] == sweep_cycle) ask_restart(sweep_targets[i]);
  endfunction

  // Check the cycle that ended against the case. The first block comes in the cycle after the
  // sweep, or a cycle later when a back-end redirect wins in that cycle, because the block in P1
  // then takes no entry.
  function void watch_sweep(bit accepted);
    trace_t trace;
    trace = vif.trace;

    // Redirects of this cycle
    foreach (sweep_redirect_cycles[i]) begin
      if (sweep_redirect_cycles[i] != sweep_cycle) continue;
      if (!accepted)
        fail($sformatf("sweep %s: redirect to %h not accepted in cycle %0d after reset",
                       sweep_case.name(), sweep_targets[i], sweep_cycle));
      else if (!trace.redirect_valid || trace.redirect_src != RSRC_BACKEND ||
               trace.redirect_target != sweep_targets[i][VADDR_W-1:0])
        fail($sformatf("sweep %s: redirect to %h accepted in cycle %0d after reset, trace reports %s",
                       sweep_case.name(), sweep_targets[i], sweep_cycle, describe_winner(trace)));
    end

    // First block after the sweep
    if (!trace.alloc_valid && sweep_cycle < sweep_alloc_cycle) return;
    sweep_open = 1'b0;
    if (!trace.alloc_valid) begin
      fail($sformatf("sweep %s: no block allocated in cycle %0d after reset, expected one at %h",
                     sweep_case.name(), sweep_cycle, sweep_start));
    end else if (sweep_cycle != sweep_alloc_cycle ||
                 trace.alloc_pred.start != sweep_start[VADDR_W-1:0]) begin
      fail($sformatf("sweep %s: first block at %h in cycle %0d after reset, expected %h in cycle %0d",
                     sweep_case.name(), trace.alloc_pred.start, sweep_cycle, sweep_start,
                     sweep_alloc_cycle));
    end else begin
      if (sweep_resets > 0) sweep_checked[sweep_case]++;
      $display("[%0d] sweep: reset %0d, %s, first block at %h in cycle %0d after reset",
               vif.cycle, sweep_resets, sweep_case.name(), trace.alloc_pred.start, sweep_cycle);
    end
  endfunction

  static function string describe_winner(trace_t trace);
    if (!trace.redirect_valid) return "no winner";
    return $sformatf("%s index %0d to %h", trace.redirect_src.name(), trace.redirect_idx,
                     trace.redirect_target);
  endfunction

  // Fail a case that was never checked
  function void check_sweeps();
    sweep_case_e kind;
    if (sweep_resets < cfg.mid_resets)
      fail($sformatf("%0d of %0d resets in mid-traffic made", sweep_resets, cfg.mid_resets));
    for (int c = 0; c < SWEEP_KINDS; c++) begin
      kind = sweep_case_e'(c);
      $display("sweep: %s checked %0d times", kind.name(), sweep_checked[c]);
      if (sweep_checked[c] == 0) fail($sformatf("sweep case %s never checked", kind.name()));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Micro-op cache tests

  int fence_attempts;

  // Replay a fence of a micro-op cache site until its block comes from the cache, so that the
  // fence meets the cache supplying its own line. The restart block starts at the fence and is
  // filled by the first replay.
  function bit replay_fence(uop_t uop, path_entry_t expected);
    if (uc == null || !oracle.uc_fence_sites.exists(expected.pc)) return 1'b0;
    if (uc.from_cache(uop.ftq_idx) || fence_attempts >= cfg.uc_fence_replays) begin
      fence_attempts = 0;
      return 1'b0;
    end
    fence_attempts++;
    uc.fence_replays++;
    ask(CAUSE_REPLAY, uop, expected.pc, 1'b0);
    return 1'b1;
  endfunction

endclass
