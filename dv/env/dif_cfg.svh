// Test configuration

typedef enum int {
  READY_ALWAYS,
  READY_RANDOM,
  READY_BURSTS,
  READY_TOGGLE,
  READY_MIXED
} ready_mode_e;

// Areas of the address space, in which the upper-bits tests count their events
typedef enum int {
  AREA_LOW,
  AREA_BARE_HIGH,
  AREA_HIGH_HALF,
  AREA_OTHER
} area_e;

// Privilege and translation regime
typedef struct {
  priv_e     priv;
  bit [3:0]  mode;
  bit [15:0] asid;
} regime_t;

class dif_cfg;

  string name = "smoke";
  int unsigned seed = 1;

  // Run length and limits
  int instructions = 3000;
  int max_cycles = 200000;
  int watchdog_cycles = 8000;
  int max_errors = 20;

  // Translation
  regime_t regimes[$];
  bit identity_map = 1'b0;

  // Program shape, weights of each segment kind
  int segments = 60;
  int rvc_percent = 40;
  int w_straight = 10;
  int w_cond = 0;
  int w_cond_pair = 0;
  int w_chain = 0;
  int w_decay = 0;
  int w_loop = 0;
  int w_call = 0;
  int w_call_return_window = 0;
  int w_recursion = 0;
  int w_indirect = 0;
  int w_split = 0;
  int w_fence_i = 0;
  int w_sfence = 0;
  int w_satp = 0;
  int w_system = 0;
  int w_illegal = 0;
  int w_fault = 0;
  int w_call_return_branch = 0;
  int w_switch = 0;
  int w_virtual = 0;
  int w_itt_chain = 0;
  int w_region_switch = 0;
  int w_region_virtual = 0;
  int w_region_spin = 0;
  int w_nested_loop = 0;
  int w_biased = 0;
  int w_wide = 0;
  int w_biased_pairs = 0;
  int w_set_flood = 0;
  int w_flood_loop = 0;
  int w_fault_branch = 0;
  int w_useful_alias = 0;
  int w_l2_error_branch = 0;
  int straight_min = 4;
  int straight_max = 24;
  int start_parcel_min = 0;
  int start_parcel_max = 15;
  int random_cond_percent = 0;
  int chain_iterations = 0;
  int recursion_min = 2;
  int recursion_max = 40;
  bit recursion_branches = 1'b0;
  int switch_trips = 12;
  bit fence_call = 1'b0;
  int fault_branch_trips = 12;

  // Nested loops with fixed trip counts, and fences placed in their outer bodies
  int inner_trip_min = 3;
  int inner_trip_max = 40;
  int outer_trip_min = 2;
  int outer_trip_max = 5;
  int loop_depth_max = 3;
  int loop_fence_percent = 0;

  // Clusters of biased branches that TAGE keeps getting wrong
  int biased_branches_min = 6;
  int biased_branches_max = 12;
  int biased_passes = 24;
  int bias_margin_min = 8;
  int bias_margin_max = 20;

  // Chains of short blocks that end in a jump, more than the L1 BTB holds
  int wide_hops_min = 600;
  int wide_hops_max = 900;
  int wide_cond_percent = 5;
  bit wide_mixed_rules = 1'b0;
  int flood_passes = 16;
  int wide_switch_percent = 0;

  // Back end
  ready_mode_e ready_mode = READY_ALWAYS;
  int redirect_delay_max = 3;
  int inject_percent = 0;
  int inject_mispredict_percent = 0;
  int commit_delay_max = 4;
  int commit_pause_max = 0;
  int commit_pause_permille = 0;
  bit ftq_full_mode = 1'b0;
  bit same_cycle_commit = 1'b0;
  int sfence_wait_tlb = 0;
  int repeat_redirect_percent = 0;

  // L2 and walker
  int axi_latency_min = 4;
  int axi_latency_max = 20;
  int axi_ar_ready_percent = 80;
  int axi_error_lines = 0;
  int l2_error_percent = 0;
  // When set, every burst is answered whole and in order, its first beat no earlier than this
  // many cycles after its address cycle
  int axi_first_beat = 0;
  // Fail a second burst for any line, in tests whose code fits the cache and has no FENCE.I
  bit axi_lines_once = 1'b0;
  int tlb_latency_min = 2;
  int tlb_latency_max = 12;
  int tlb_ready_percent = 80;

  // Resets in mid-traffic, and the fewest that must land while cached micro-ops are on the bus
  int mid_resets = 0;
  int min_cached_bus_resets = 0;

  // Redirects at chosen cycles around the predictor sweep, one case after each reset
  bit sweep_cases = 1'b0;

  // Fewest prefetch fills the test must see
  int min_prefetches = 0;

  // Predictor checks of the TAGE tests
  int min_u_resets = 0;
  int min_epoch_allocs = 0;
  int min_stale_allocs = 0;
  bit check_long_tables = 1'b0;
  int copy_warmup_percent = 50;
  int copy_bound_percent = 10;

  // Return stack checks: every return that the stack can serve must be predicted from it, and
  // the share of those known to the BTB that mispredict after warm-up must stay within the bound
  bit check_return_stack = 1'b0;
  int return_warmup_percent = 30;
  int return_bound_percent = 0;
  int min_ras_full = 0;

  // ITTAGE checks on the jumps whose target follows branch outcomes
  bit check_ittage = 1'b0;
  bit check_ittage_tables = 1'b0;
  int indirect_warmup_percent = 50;
  int indirect_bound_percent = 10;
  int indirect_min_runs = 32;
  bit check_ittage_regions = 1'b0;

  // Later predictors: each block final in its P3 or P4 cycle by its source, loop exits decided
  // by the loop predictor, corrector overrides on biased branches, and L2 BTB volume
  bit check_final_timing = 1'b0;
  bit check_loops = 1'b0;
  int loop_warmup_percent = 30;
  int min_loop_exits = 100;
  bit check_corrector = 1'b0;
  int sc_warmup_percent = 30;
  int min_sc_overrides = 200;
  int sc_bound_percent = 35;
  bit check_l2 = 1'b0;
  int min_p4_overrides = 0;
  int min_l2_finals = 0;
  int min_l2_lost = 0;
  int min_p4_after_override = 0;
  int min_p4_stale_after_override = 0;

  // Blocks with branches behind a fetch fault: trained with the fault micro-op taken by rename,
  // and with it withdrawn by an earlier redirect of the same block
  int min_fault_branch_seen = 0;
  int min_fault_branch_withdrawn = 0;
  int min_l2_fault_branch_seen = 0;
  int min_l2_fault_branch_withdrawn = 0;

  // Predictor rule tests: segment weights and shapes
  int w_aligned_runs = 0;
  int w_branch_windows = 0;
  int w_coroutine = 0;
  int w_indirect_churn = 0;
  int w_l2_set_flood = 0;
  int w_swept_prologue = 0;
  int w_itt_same_offset = 0;
  int w_loop_pair = 0;
  int w_loop_alias = 0;
  int w_l2_alias = 0;
  int w_l2_stale = 0;
  int aligned_runs = 4;
  int aligned_blocks = 96;
  int window_count = 24;
  int three_branch_percent = 50;
  int coroutine_swaps_min = 1;
  int coroutine_swaps_max = 6;
  int churn_trips = 12;
  int l2_flood_blocks = 12;
  int swept_windows = 18;
  int swept_tail = 20;

  // Predictor rule checks, each after the warm-up share of the run
  int rule_warmup_percent = 30;
  bit check_aligned = 1'b0;
  bit check_windows = 1'b0;
  bit check_swaps = 1'b0;
  bit check_churn = 1'b0;
  bit check_l2_first_write = 1'b0;
  bit check_swept = 1'b0;
  bit check_decided = 1'b0;
  int min_swaps = 100;
  int min_cached_swaps = 0;
  int min_decided_exits = 10;

  // L2 update, ITTAGE and loop training tests: segment weights, and the floors and ceilings of
  // their checks
  int w_l2_quiet_loop = 0;
  int w_l2_window_group = 0;
  int w_loop_gaps = 0;
  int w_region_alias = 0;
  bit check_l2_quiet = 1'b0;
  int max_quiet_l2_writes = 0;
  int max_quiet_l2_lost = 0;
  int min_quiet_l2_finals = 0;
  int min_l2_window_replaced = 0;
  int min_l2_rewritten_hits = 0;
  int min_itt_region_aliases = 0;
  bit check_loop_trips = 1'b0;
  int max_wrong_trips = 0;
  int min_confirmed_trips = 0;
  int min_loop_not_taken_no_slot = 0;
  int min_loop_taken_after_slot1 = 0;

  // Rate measurement
  bit measure_rate = 1'b0;
  real rate_target = 6.0;

  // Decode path window in correct-path instructions, its target, whether every block must go
  // through decode, and an SFENCE.VMA at the end of each pass to clear the micro-op cache
  int decode_window_start = 0;
  int decode_window_end = 0;
  real decode_rate_target = 0.0;
  bit decode_only = 1'b0;
  bit pass_sfence = 1'b0;

  // First pass at the ports: the instruction after the top that opens the window, the fewest
  // instructions it must hold, and its target. It closes at the pass's SFENCE.VMA.
  bit measure_cold_pass = 1'b0;
  int cold_window_start = 0;
  int cold_window_min = 0;
  real cold_rate_target = 6.0;

  // Micro-op cache tests: share of segments drawn from the kinds below and their weights, kernel
  // shape, and the checks at the end of a run
  int uc_percent = 0;
  int w_uc_kernel = 0;
  int w_uc_called_loop = 0;
  int w_uc_end = 0;
  int w_uc_fence = 0;
  int w_uc_page_carry = 0;
  int uc_kernel_blocks_min = 1;
  int uc_kernel_blocks_max = 4;
  int uc_trip_min = 4;
  int uc_trip_max = 40;
  int uc_sfence_percent = 0;
  int uc_jump_patch_percent = 0;
  int uc_fence_replays = 2;
  bit uc_asid_copies = 1'b0;
  bit uc_page_loops = 1'b1;
  int uc_min_hits = 0;
  int uc_min_carry_hits = 0;
  int uc_asid_trips = 0;
  int uc_min_carry_asid = 0;
  bit uc_check_returns = 1'b0;
  bit uc_check_fences = 1'b0;
  bit uc_check_end = 1'b0;
  bit uc_measure_rate = 1'b0;
  real uc_rate_target = 8.0;
  int uc_hit_target = 85;

  // Upper-bits tests: an offset of the main loop and its functions, the regions around zero,
  // between the halves of Sv48 and below an edge where bits 63 to 47 change, and the fewest
  // events of each case that a run must see
  bit [63:0] code_offset = 64'h0;
  bit zero_region = 1'b0;
  bit [63:0] edge_address = 64'h0;
  int w_hb_zero = 0;
  int w_hb_far = 0;
  int w_hb_edge = 0;
  int w_hb_non_canonical = 0;
  bit check_hibits = 1'b0;
  area_e hb_area = AREA_LOW;
  int hb_warmup_runs = 4;
  int hb_indirect_bound_percent = 10;
  int hb_min_uops = 0;
  int hb_min_carried = 0;
  int hb_min_taken = 0;
  int hb_min_backend_entries = 0;
  int hb_min_reset_entries = 0;
  int hb_min_edge_faults = 0;
  int hb_min_wraps = 0;
  int hb_min_wrap_splits = 0;
  int hb_min_wrap_carried = 0;
  int hb_min_wrap_straddles = 0;
  int hb_min_jumps_across = 0;
  int hb_min_conds_across = 0;
  int hb_min_indirect_across = 0;
  int hb_min_far = 0;
  int hb_min_ties = 0;
  int hb_min_non_canonical = 0;

  // Loop shapes run one after another from reset: micro-ops of each block in loop order, blocks
  // per shape, and the warm-up and window of each measurement in cycles
  int uc_shape_uops[$];
  int uc_shape_blocks[$];
  int uc_shape_warmup = 600;
  int uc_shape_window = 1200;

  // Replay of a committed path
  string trace_file = "";
  string image_file = "";
  bit dump_ftq = 1'b0;

  function void add_shape(int uops[$]);
    foreach (uops[i]) uc_shape_uops.push_back(uops[i]);
    uc_shape_blocks.push_back(uops.size());
  endfunction

  function void add_regime(priv_e priv, bit [3:0] mode, bit [15:0] asid);
    regime_t regime;
    regime.priv = priv;
    regime.mode = mode;
    regime.asid = asid;
    regimes.push_back(regime);
  endfunction

  // Cold first pass of straight code, then an SFENCE.VMA and a jump back to the top
  function void set_cold_pass(int percent_rvc, int parcel_min, int parcel_max, int window_start,
                              int first_beat);
    instructions = 2100;
    segments = 1;
    straight_min = 2049;
    straight_max = 2049;
    rvc_percent = percent_rvc;
    start_parcel_min = parcel_min;
    start_parcel_max = parcel_max;
    pass_sfence = 1'b1;
    axi_first_beat = first_beat;
    axi_lines_once = 1'b1;
    axi_ar_ready_percent = 100;
    ready_mode = READY_ALWAYS;
    measure_cold_pass = 1'b1;
    cold_window_start = window_start;
    cold_window_min = straight_min - cold_window_start;
    cold_rate_target = 6.0;
    add_regime(PRIV_M, SATP_BARE, 0);
  endfunction

  // Settings of each named test
  function bit apply_test(string test);
    name = test;
    case (test)
      "smoke": begin
        instructions = 2000;
        add_regime(PRIV_M, SATP_BARE, 0);
      end
      "straight_line_rate": begin
        instructions = 12000;
        segments = 1;
        straight_min = 3000;
        straight_max = 3000;
        measure_rate = 1'b1;
        decode_window_start = instructions / 3;
        decode_window_end = instructions;
        add_regime(PRIV_M, SATP_BARE, 0);
      end
      "decode_rate": begin
        instructions = 12000;
        segments = 1;
        straight_min = 12000;
        straight_max = 12000;
        decode_window_start = 2000;
        decode_window_end = 11000;
        decode_rate_target = 6.0;
        decode_only = 1'b1;
        add_regime(PRIV_M, SATP_BARE, 0);
      end
      "decode_rate_warm": begin
        instructions = 16000;
        segments = 1;
        straight_min = 8000;
        straight_max = 8000;
        pass_sfence = 1'b1;
        decode_window_start = 9000;
        decode_window_end = 15500;
        decode_rate_target = 6.0;
        decode_only = 1'b1;
        add_regime(PRIV_M, SATP_BARE, 0);
      end
      "cold_pass_rate": set_cold_pass(0, 0, 0, 0, 6);
      "cold_pass_latency4": set_cold_pass(0, 0, 0, 0, 4);
      "cold_pass_unaligned": set_cold_pass(0, 1, 15, 0, 6);
      "cold_pass_unaligned_latency4": set_cold_pass(0, 1, 15, 0, 4);
      "cold_pass_line_cross": set_cold_pass(0, 17, 31, 0, 6);
      "cold_pass_line_cross_latency4": set_cold_pass(0, 17, 31, 0, 4);
      "cold_pass_half_rvc": set_cold_pass(50, 0, 0, 0, 6);
      "cold_pass_half_rvc_latency4": set_cold_pass(50, 0, 0, 0, 4);
      "cold_pass_rvc": set_cold_pass(100, 0, 0, 0, 6);
      "cold_pass_rvc_latency4": set_cold_pass(100, 0, 0, 0, 4);
      "loops": begin
        instructions = 8000;
        w_straight = 3;
        w_cond = 4;
        w_loop = 6;
        add_regime(PRIV_M, SATP_BARE, 0);
      end
      "calls_returns": begin
        instructions = 8000;
        w_straight = 3;
        w_call = 6;
        w_call_return_window = 3;
        w_recursion = 2;
        w_cond = 1;
        add_regime(PRIV_S, SATP_SV48, 16'h7);
      end
      "indirect": begin
        instructions = 40000;
        w_straight = 3;
        w_indirect = 6;
        w_call = 2;
        w_cond = 1;
        w_switch = 2;
        w_virtual = 2;
        switch_trips = 16;
        check_ittage = 1'b1;
        indirect_bound_percent = 20;
        add_regime(PRIV_S, SATP_SV39, 16'h11);
      end
      "indirect_history": begin
        instructions = 60000;
        segments = 16;
        w_straight = 1;
        w_cond = 1;
        w_switch = 4;
        w_virtual = 4;
        w_call = 1;
        switch_trips = 16;
        check_ittage = 1'b1;
        add_regime(PRIV_S, SATP_SV39, 16'h12);
      end
      "ittage_alloc": begin
        segments = 1;
        w_straight = 0;
        w_itt_chain = 1;
        chain_iterations = 80;
        check_ittage = 1'b1;
        check_ittage_tables = 1'b1;
        add_regime(PRIV_M, SATP_BARE, 0);
      end
      "ittage_regions": begin
        instructions = 40000;
        segments = 12;
        w_straight = 0;
        w_region_switch = 1;
        w_region_virtual = 1;
        w_region_spin = 2;
        switch_trips = 8;
        commit_delay_max = 12;
        check_ittage = 1'b1;
        indirect_bound_percent = 100;
        check_ittage_regions = 1'b1;
        add_regime(PRIV_M, SATP_BARE, 0);
      end
      "call_return_mispredict": begin
        instructions = 30000;
        w_straight = 1;
        w_call_return_branch = 6;
        w_call = 2;
        w_recursion = 1;
        w_cond = 1;
        inject_mispredict_percent = 3;
        repeat_redirect_percent = 20;
        redirect_delay_max = 1;
        check_return_stack = 1'b1;
        add_regime(PRIV_S, SATP_SV39, 16'h13);
      end
      "ras_overflow": begin
        instructions = 30000;
        segments = 20;
        w_straight = 1;
        w_recursion = 4;
        w_call_return_branch = 1;
        w_call = 1;
        recursion_min = 33;
        recursion_max = 60;
        recursion_branches = 1'b1;
        inject_percent = 2;
        inject_mispredict_percent = 2;
        commit_delay_max = 8;
        ready_mode = READY_BURSTS;
        check_return_stack = 1'b1;
        min_ras_full = 1;
        add_regime(PRIV_M, SATP_BARE, 0);
      end
      "ras_repair": begin
        instructions = 40000;
        w_straight = 1;
        w_cond = 2;
        w_call = 3;
        w_call_return_branch = 3;
        w_recursion = 2;
        w_virtual = 2;
        w_switch = 1;
        w_indirect = 1;
        w_fence_i = 1;
        w_sfence = 1;
        fence_call = 1'b1;
        recursion_branches = 1'b1;
        inject_percent = 5;
        inject_mispredict_percent = 4;
        repeat_redirect_percent = 30;
        same_cycle_commit = 1'b1;
        redirect_delay_max = 1;
        commit_delay_max = 2;
        check_return_stack = 1'b1;
        add_regime(PRIV_M, SATP_BARE, 0);
      end
      "rvc_split": begin
        instructions = 6000;
        rvc_percent = 60;
        w_straight = 3;
        w_split = 6;
        w_cond = 1;
        add_regime(PRIV_S, SATP_SV39, 16'h22);
      end
      "ftq_flush_storm": begin
        instructions = 16000;
        w_straight = 4;
        w_cond = 3;
        w_loop = 2;
        w_call = 2;
        w_indirect = 1;
        w_fence_i = 2;
        w_sfence = 2;
        inject_percent = 6;
        inject_mispredict_percent = 3;
        same_cycle_commit = 1'b1;
        redirect_delay_max = 1;
        commit_delay_max = 2;
        add_regime(PRIV_M, SATP_BARE, 0);
      end
      "prefetch_ahead": begin
        instructions = 6000;
        segments = 1;
        straight_min = 3000;
        straight_max = 3000;
        axi_latency_min = 40;
        axi_latency_max = 80;
        min_prefetches = 1;
        add_regime(PRIV_M, SATP_BARE, 0);
      end
      "ftq_full_redirect": begin
        instructions = 4000;
        segments = 1;
        straight_min = 2000;
        straight_max = 2000;
        ftq_full_mode = 1'b1;
        add_regime(PRIV_M, SATP_BARE, 0);
      end
      "fence_i": begin
        instructions = 6000;
        w_straight = 4;
        w_fence_i = 3;
        w_loop = 1;
        axi_latency_min = 20;
        axi_latency_max = 80;
        add_regime(PRIV_M, SATP_BARE, 0);
      end
      "sfence": begin
        instructions = 6000;
        w_straight = 4;
        w_sfence = 3;
        w_satp = 1;
        w_call = 1;
        tlb_latency_min = 10;
        tlb_latency_max = 40;
        sfence_wait_tlb = 60;
        add_regime(PRIV_S, SATP_SV39, 16'h31);
        add_regime(PRIV_S, SATP_SV48, 16'h32);
      end
      "satp_priv": begin
        instructions = 5000;
        w_straight = 4;
        w_satp = 3;
        w_sfence = 1;
        w_call = 1;
        add_regime(PRIV_M, SATP_BARE, 0);
        add_regime(PRIV_S, SATP_SV39, 16'h61);
        add_regime(PRIV_S, SATP_SV48, 16'h62);
        add_regime(PRIV_S, SATP_SV39, 16'h63);
      end
      "faults": begin
        instructions = 5000;
        w_straight = 4;
        w_fault = 3;
        w_split = 1;
        axi_error_lines = 4;
        add_regime(PRIV_U, SATP_SV39, 16'h44);
      end
      "fault_branches": begin
        instructions = 12000;
        segments = 40;
        rvc_percent = 70;
        w_straight = 2;
        w_cond = 1;
        w_fault_branch = 4;
        ready_mode = READY_RANDOM;
        redirect_delay_max = 1;
        inject_percent = 2;
        min_fault_branch_seen = 20;
        min_fault_branch_withdrawn = 20;
        add_regime(PRIV_U, SATP_SV39, 16'h45);
      end
      "l2_error_branches": begin
        instructions = 60000;
        segments = 40;
        rvc_percent = 70;
        w_straight = 2;
        w_cond = 1;
        w_fence_i = 2;
        w_l2_error_branch = 4;
        l2_error_percent = 90;
        ready_mode = READY_RANDOM;
        redirect_delay_max = 1;
        inject_percent = 6;
        min_l2_fault_branch_seen = 20;
        min_l2_fault_branch_withdrawn = 20;
        add_regime(PRIV_U, SATP_SV39, 16'h46);
      end
      "faults_bare": begin
        instructions = 4000;
        w_straight = 4;
        w_fault = 3;
        w_illegal = 2;
        w_system = 2;
        axi_error_lines = 4;
        add_regime(PRIV_M, SATP_BARE, 0);
      end
      "backpressure": begin
        instructions = 6000;
        w_straight = 4;
        w_cond = 2;
        w_loop = 2;
        w_call = 1;
        ready_mode = READY_MIXED;
        add_regime(PRIV_M, SATP_BARE, 0);
      end
      "reset_mid_traffic": begin
        instructions = 9000;
        segments = 500;
        w_straight = 4;
        w_cond = 2;
        w_loop = 2;
        w_call = 1;
        mid_resets = 2;
        axi_latency_min = 20;
        axi_latency_max = 80;
        add_regime(PRIV_S, SATP_SV39, 16'h55);
      end
      "sweep_redirects": begin
        instructions = 10500;
        segments = 400;
        w_straight = 4;
        w_cond = 2;
        w_loop = 2;
        w_call = 1;
        mid_resets = 6;
        sweep_cases = 1'b1;
        add_regime(PRIV_S, SATP_SV39, 16'h2a);
      end
      "history_repair": begin
        instructions = 30000;
        w_straight = 2;
        w_cond = 3;
        w_cond_pair = 4;
        w_loop = 2;
        w_call = 2;
        w_indirect = 1;
        w_fence_i = 1;
        w_sfence = 1;
        inject_percent = 5;
        inject_mispredict_percent = 4;
        repeat_redirect_percent = 30;
        same_cycle_commit = 1'b1;
        redirect_delay_max = 1;
        commit_delay_max = 2;
        add_regime(PRIV_M, SATP_BARE, 0);
      end
      "tage_useful_reset": begin
        instructions = 120000;
        max_cycles = 400000;
        w_straight = 0;
        w_cond = 3;
        w_cond_pair = 6;
        w_loop = 1;
        random_cond_percent = 80;
        min_u_resets = 4;
        add_regime(PRIV_M, SATP_BARE, 0);
      end
      "tage_alloc": begin
        segments = 1;
        w_straight = 0;
        w_chain = 1;
        chain_iterations = 60;
        check_long_tables = 1'b1;
        add_regime(PRIV_M, SATP_BARE, 0);
      end
      "tage_decay": begin
        segments = 1;
        w_straight = 0;
        w_decay = 1;
        chain_iterations = 300;
        add_regime(PRIV_M, SATP_BARE, 0);
      end
      "tage_reset_alloc": begin
        instructions = 200000;
        max_cycles = 1000000;
        segments = 2;
        w_straight = 0;
        w_useful_alias = 1;
        commit_pause_max = 200;
        commit_pause_permille = 20;
        min_u_resets = 40;
        min_epoch_allocs = 10;
        min_stale_allocs = 4;
        add_regime(PRIV_M, SATP_BARE, 0);
      end
      "loop_repair": begin
        // Run long enough that either simulator's program reaches the floor of whole-run exits
        instructions = 160000;
        max_cycles = 600000;
        segments = 24;
        w_straight = 1;
        w_nested_loop = 8;
        w_call = 1;
        w_wide = 1;
        w_flood_loop = 2;
        wide_hops_min = 300;
        wide_hops_max = 400;
        wide_cond_percent = 0;
        outer_trip_min = 3;
        outer_trip_max = 6;
        loop_fence_percent = 50;
        inject_percent = 2;
        inject_mispredict_percent = 2;
        repeat_redirect_percent = 20;
        redirect_delay_max = 1;
        commit_delay_max = 2;
        check_final_timing = 1'b1;
        check_loops = 1'b1;
        check_l2 = 1'b1;
        add_regime(PRIV_M, SATP_BARE, 0);
      end
      "late_predictors": begin
        instructions = 60000;
        max_cycles = 600000;
        segments = 12;
        w_straight = 1;
        w_wide = 3;
        w_nested_loop = 2;
        w_biased = 1;
        w_fence_i = 1;
        w_set_flood = 2;
        wide_hops_min = 500;
        wide_hops_max = 700;
        wide_cond_percent = 12;
        wide_switch_percent = 4;
        inject_percent = 1;
        inject_mispredict_percent = 2;
        redirect_delay_max = 1;
        commit_delay_max = 2;
        check_final_timing = 1'b1;
        check_l2 = 1'b1;
        min_p4_overrides = 500;
        add_regime(PRIV_M, SATP_BARE, 0);
      end
      "l2_btb": begin
        instructions = 50000;
        max_cycles = 600000;
        segments = 3;
        w_straight = 0;
        w_wide = 1;
        wide_hops_min = 700;
        wide_hops_max = 800;
        wide_cond_percent = 10;
        wide_mixed_rules = 1'b1;
        check_final_timing = 1'b1;
        check_l2 = 1'b1;
        min_p4_overrides = 2000;
        min_l2_finals = 2000;
        min_l2_lost = 1;
        add_regime(PRIV_M, SATP_BARE, 0);
      end
      "l2_alias": begin
        instructions = 30000;
        max_cycles = 400000;
        segments = 1;
        rvc_percent = 0;
        w_straight = 0;
        w_l2_alias = 1;
        check_final_timing = 1'b1;
        check_l2 = 1'b1;
        min_p4_overrides = 2000;
        min_p4_after_override = 500;
        add_regime(PRIV_M, SATP_BARE, 0);
      end
      "l2_stale": begin
        instructions = 6000;
        max_cycles = 400000;
        segments = 1;
        rvc_percent = 0;
        w_straight = 0;
        w_l2_stale = 1;
        check_final_timing = 1'b1;
        check_l2 = 1'b1;
        commit_delay_max = 30;
        min_p4_stale_after_override = 20;
        add_regime(PRIV_M, SATP_BARE, 0);
      end
      "corrector": begin
        // Run long enough that either simulator's program reaches the floor of corrector slots
        instructions = 150000;
        max_cycles = 600000;
        segments = 14;
        w_straight = 0;
        w_biased = 1;
        w_biased_pairs = 2;
        biased_branches_min = 10;
        biased_branches_max = 16;
        check_final_timing = 1'b1;
        check_corrector = 1'b1;
        add_regime(PRIV_M, SATP_BARE, 0);
      end
      "uop_cache_rate": begin
        instructions = 12000;
        segments = 1;
        rvc_percent = 0;
        uc_percent = 100;
        w_uc_kernel = 1;
        uc_kernel_blocks_min = 3;
        uc_kernel_blocks_max = 3;
        uc_trip_min = 100000;
        uc_trip_max = 100000;
        uc_min_hits = 1000;
        uc_measure_rate = 1'b1;
        add_regime(PRIV_M, SATP_BARE, 0);
      end
      "uop_cache_loop": begin
        instructions = 20000;
        segments = 24;
        w_straight = 2;
        w_cond = 1;
        w_call = 1;
        uc_percent = 60;
        w_uc_called_loop = 3;
        w_uc_kernel = 1;
        uc_trip_min = 3;
        uc_trip_max = 20;
        uc_min_hits = 200;
        uc_check_returns = 1'b1;
        add_regime(PRIV_M, SATP_BARE, 0);
      end
      "uop_cache_reset": begin
        instructions = 20000;
        segments = 24;
        w_straight = 2;
        w_cond = 1;
        w_call = 1;
        uc_percent = 60;
        w_uc_called_loop = 3;
        w_uc_kernel = 1;
        uc_trip_min = 3;
        uc_trip_max = 20;
        uc_min_hits = 200;
        mid_resets = 4;
        min_cached_bus_resets = 1;
        add_regime(PRIV_M, SATP_BARE, 0);
      end
      "uop_cache_end": begin
        instructions = 30000;
        segments = 24;
        w_straight = 1;
        w_cond = 1;
        w_fence_i = 2;
        uc_percent = 70;
        w_uc_end = 3;
        uc_min_hits = 200;
        uc_check_end = 1'b1;
        add_regime(PRIV_S, SATP_SV39, 16'h71);
      end
      "uop_cache_fence_i": begin
        instructions = 12000;
        segments = 20;
        w_straight = 2;
        w_loop = 1;
        uc_percent = 60;
        w_uc_fence = 3;
        w_uc_kernel = 1;
        uc_trip_min = 3;
        uc_trip_max = 12;
        uc_sfence_percent = 50;
        axi_latency_min = 10;
        axi_latency_max = 60;
        uc_min_hits = 100;
        uc_check_fences = 1'b1;
        add_regime(PRIV_S, SATP_SV39, 16'h72);
      end
      "uop_cache_fence_jumps": begin
        instructions = 12000;
        segments = 20;
        w_straight = 2;
        uc_percent = 70;
        w_uc_fence = 3;
        w_uc_kernel = 1;
        uc_trip_min = 3;
        uc_trip_max = 12;
        uc_jump_patch_percent = 100;
        uc_min_hits = 100;
        uc_check_fences = 1'b1;
        add_regime(PRIV_M, SATP_BARE, 0);
      end
      "uop_cache_pages": begin
        instructions = 16000;
        segments = 40;
        w_straight = 2;
        w_split = 3;
        w_fault = 2;
        w_sfence = 2;
        w_satp = 2;
        w_loop = 1;
        axi_error_lines = 8;
        uc_percent = 40;
        w_uc_page_carry = 3;
        w_uc_kernel = 1;
        uc_trip_min = 3;
        uc_trip_max = 12;
        uc_asid_copies = 1'b1;
        uc_asid_trips = 6;
        uc_min_carry_asid = 5;
        uc_min_hits = 100;
        add_regime(PRIV_S, SATP_SV39, 16'h73);
        add_regime(PRIV_S, SATP_SV39, 16'h74);
      end
      "uop_cache_fault_cost": begin
        instructions = 16000;
        segments = 40;
        w_straight = 2;
        w_split = 3;
        w_fault = 2;
        w_sfence = 2;
        w_satp = 2;
        w_loop = 1;
        axi_error_lines = 8;
        uc_percent = 40;
        w_uc_page_carry = 3;
        w_uc_kernel = 1;
        uc_trip_min = 3;
        uc_trip_max = 12;
        uc_asid_copies = 1'b1;
        uc_page_loops = 1'b0;
        add_regime(PRIV_S, SATP_SV39, 16'h73);
        add_regime(PRIV_S, SATP_SV39, 16'h74);
      end
      "uop_cache_random": begin
        instructions = 24000;
        w_straight = 3;
        w_cond = 2;
        w_loop = 2;
        w_call = 2;
        w_indirect = 1;
        w_split = 1;
        w_fence_i = 1;
        w_sfence = 1;
        uc_percent = 40;
        w_uc_kernel = 2;
        w_uc_called_loop = 1;
        w_uc_end = 1;
        w_uc_fence = 1;
        uc_trip_min = 2;
        uc_trip_max = 16;
        inject_percent = 3;
        inject_mispredict_percent = 2;
        same_cycle_commit = 1'b1;
        redirect_delay_max = 2;
        ready_mode = READY_MIXED;
        uc_min_hits = 200;
        uc_min_carry_hits = 1;
        add_regime(PRIV_S, SATP_SV48, 16'h75);
      end
      "uop_cache_loop_shapes": begin
        instructions = 1000000;
        max_cycles = 120000;
        max_errors = 60;
        commit_delay_max = 0;
        axi_latency_min = 4;
        axi_latency_max = 4;
        axi_ar_ready_percent = 100;
        add_shape('{16, 16, 16, 1, 1, 1});
        add_shape('{16, 16, 1, 1});
        add_shape('{16, 16, 16, 2, 2, 2, 2});
        add_shape('{16, 16, 16, 16, 16, 16, 16, 1, 1, 1, 1, 1, 1, 1, 1});
        add_shape('{16, 1});
        add_shape('{12, 5});
        add_shape('{8, 8});
        add_shape('{16, 16, 3, 3});
        add_shape('{16, 16, 16, 16, 16, 16, 16, 16, 9, 1, 1, 1, 1, 1, 1, 1, 1, 1, 6});
        add_shape('{16, 16, 16, 16, 16, 16, 16, 16, 16, 1, 1, 1, 1, 1, 1, 1, 1, 1, 6});
        add_shape('{16, 16, 16, 16, 16, 16, 16, 16, 9, 2, 1, 3, 1, 1, 2, 1, 1, 1, 2});
        add_regime(PRIV_M, SATP_BARE, 0);
      end
      "replay": begin
        instructions = 0;
        add_regime(PRIV_M, SATP_BARE, 0);
      end
      default: if (!apply_rule_test(test) && !apply_train_test(test) && !apply_hibits_test(test))
        return 1'b0;
    endcase
    foreach (regimes[i]) if (regimes[i].priv == PRIV_M) identity_map = 1'b1;
    return 1'b1;
  endfunction

  // Settings of the predictor rule tests
  function bit apply_rule_test(string test);
    case (test)
      "btb_alignment": begin
        instructions = 40000;
        max_cycles = 400000;
        segments = 1;
        w_straight = 0;
        w_aligned_runs = 1;
        aligned_runs = 4;
        aligned_blocks = 96;
        check_aligned = 1'b1;
        add_regime(PRIV_M, SATP_BARE, 0);
      end
      "btb_stable_end": begin
        instructions = 30000;
        max_cycles = 300000;
        segments = 4;
        w_straight = 1;
        w_branch_windows = 6;
        window_count = 32;
        check_windows = 1'b1;
        add_regime(PRIV_M, SATP_BARE, 0);
      end
      "ras_coroutine": begin
        instructions = 30000;
        w_straight = 1;
        w_coroutine = 6;
        w_call = 2;
        w_cond = 1;
        inject_percent = 3;
        inject_mispredict_percent = 3;
        repeat_redirect_percent = 20;
        same_cycle_commit = 1'b1;
        redirect_delay_max = 1;
        commit_delay_max = 2;
        check_return_stack = 1'b1;
        check_swaps = 1'b1;
        min_cached_swaps = 100;
        add_regime(PRIV_M, SATP_BARE, 0);
      end
      "l2_write_policy": begin
        instructions = 40000;
        max_cycles = 400000;
        segments = 16;
        w_straight = 1;
        w_indirect_churn = 4;
        w_branch_windows = 1;
        w_cond = 1;
        window_count = 12;
        three_branch_percent = 0;
        check_churn = 1'b1;
        check_windows = 1'b1;
        add_regime(PRIV_M, SATP_BARE, 0);
      end
      "l2_coherence": begin
        instructions = 50000;
        max_cycles = 600000;
        segments = 10;
        w_straight = 0;
        w_l2_set_flood = 3;
        w_wide = 1;
        wide_hops_min = 500;
        wide_hops_max = 700;
        wide_cond_percent = 10;
        flood_passes = 12;
        check_final_timing = 1'b1;
        check_l2 = 1'b1;
        check_l2_first_write = 1'b1;
        add_regime(PRIV_M, SATP_BARE, 0);
      end
      "swept_entries": begin
        instructions = 20000;
        segments = 1;
        w_straight = 0;
        w_swept_prologue = 1;
        check_swept = 1'b1;
        add_regime(PRIV_M, SATP_BARE, 0);
      end
      "ittage_training": begin
        instructions = 40000;
        segments = 12;
        w_straight = 0;
        w_itt_same_offset = 2;
        w_region_spin = 1;
        w_switch = 1;
        switch_trips = 8;
        commit_delay_max = 1;
        check_ittage = 1'b1;
        indirect_bound_percent = 100;
        add_regime(PRIV_M, SATP_BARE, 0);
      end
      "loop_second_slot": begin
        instructions = 60000;
        max_cycles = 600000;
        segments = 1;
        w_straight = 0;
        w_loop_pair = 1;
        inner_trip_min = 6;
        inner_trip_max = 12;
        outer_trip_min = 4;
        outer_trip_max = 8;
        check_decided = 1'b1;
        add_regime(PRIV_M, SATP_BARE, 0);
      end
      "loop_aging": begin
        instructions = 60000;
        max_cycles = 600000;
        segments = 1;
        w_straight = 0;
        w_loop_alias = 1;
        inner_trip_min = 30;
        inner_trip_max = 60;
        check_decided = 1'b1;
        add_regime(PRIV_M, SATP_BARE, 0);
      end
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  // Settings of the L2 update, ITTAGE and loop training tests
  function bit apply_train_test(string test);
    case (test)
      "l2_quiet_loop": begin
        instructions = 30000;
        max_cycles = 400000;
        segments = 1;
        w_straight = 0;
        w_l2_quiet_loop = 1;
        inner_trip_min = 6;
        inner_trip_max = 10;
        check_final_timing = 1'b1;
        check_l2 = 1'b1;
        check_l2_quiet = 1'b1;
        min_quiet_l2_finals = 1000;
        add_regime(PRIV_M, SATP_BARE, 0);
      end
      "l2_window_replace": begin
        instructions = 30000;
        max_cycles = 400000;
        segments = 8;
        w_straight = 0;
        w_l2_window_group = 1;
        mid_resets = 5;
        check_l2 = 1'b1;
        min_l2_window_replaced = 4;
        min_l2_rewritten_hits = 4;
        add_regime(PRIV_M, SATP_BARE, 0);
      end
      "ittage_region_alias": begin
        instructions = 20000;
        max_cycles = 500000;
        segments = 1;
        w_straight = 0;
        w_region_alias = 1;
        switch_trips = 8;
        commit_delay_max = 12;
        min_itt_region_aliases = 10;
        add_regime(PRIV_M, SATP_BARE, 0);
      end
      "loop_train_gaps": begin
        instructions = 80000;
        max_cycles = 800000;
        segments = 2;
        w_straight = 0;
        w_loop_gaps = 1;
        inner_trip_min = 4;
        inner_trip_max = 8;
        check_loop_trips = 1'b1;
        min_confirmed_trips = 1;
        min_loop_not_taken_no_slot = 10;
        min_loop_taken_after_slot1 = 10;
        add_regime(PRIV_M, SATP_BARE, 0);
      end
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  // Settings of the upper-bits tests
  function bit apply_hibits_test(string test);
    case (test)
      "hibits_bare_high": begin
        instructions = 20000;
        code_offset = 64'h0000_8000_0000_0000;
        rvc_percent = 50;
        w_straight = 4;
        w_split = 4;
        w_cond = 2;
        w_loop = 2;
        w_call = 3;
        w_indirect = 1;
        inject_percent = 2;
        mid_resets = 2;
        check_hibits = 1'b1;
        hb_area = AREA_BARE_HIGH;
        hb_min_uops = 10000;
        hb_min_carried = 100;
        hb_min_taken = 500;
        hb_min_backend_entries = 50;
        hb_min_reset_entries = 1;
        add_regime(PRIV_M, SATP_BARE, 0);
      end
      "hibits_bare_edge": begin
        instructions = 20000;
        segments = 40;
        code_offset = 64'h0000_ffff_0000_0000;
        edge_address = 64'h0001_0000_0000_0000;
        w_straight = 3;
        w_cond = 1;
        w_loop = 1;
        w_call = 1;
        w_hb_edge = 3;
        check_hibits = 1'b1;
        hb_area = AREA_BARE_HIGH;
        hb_min_uops = 6000;
        hb_min_edge_faults = 20;
        add_regime(PRIV_M, SATP_BARE, 0);
      end
      "hibits_sv39": begin
        instructions = 60000;
        segments = 40;
        zero_region = 1'b1;
        w_straight = 3;
        w_cond = 1;
        w_call = 1;
        w_hb_zero = 3;
        w_hb_non_canonical = 1;
        check_hibits = 1'b1;
        hb_area = AREA_HIGH_HALF;
        hb_warmup_runs = 2;
        hb_min_uops = 5000;
        hb_min_wraps = 50;
        hb_min_wrap_splits = 50;
        hb_min_wrap_carried = 20;
        hb_min_wrap_straddles = 10;
        hb_min_jumps_across = 40;
        hb_min_conds_across = 40;
        hb_min_indirect_across = 40;
        hb_min_non_canonical = 10;
        add_regime(PRIV_U, SATP_SV39, 16'h81);
      end
      "hibits_sv48": begin
        instructions = 120000;
        segments = 40;
        zero_region = 1'b1;
        edge_address = 64'h0000_8000_0000_0000;
        w_straight = 3;
        w_cond = 1;
        w_call = 1;
        w_hb_zero = 2;
        w_hb_far = 2;
        w_hb_edge = 2;
        w_hb_non_canonical = 2;
        check_hibits = 1'b1;
        hb_area = AREA_HIGH_HALF;
        hb_warmup_runs = 2;
        hb_min_uops = 5000;
        hb_min_wraps = 50;
        hb_min_wrap_splits = 50;
        hb_min_wrap_carried = 20;
        hb_min_wrap_straddles = 10;
        hb_min_jumps_across = 40;
        hb_min_conds_across = 40;
        hb_min_indirect_across = 40;
        hb_min_far = 10;
        hb_min_ties = 10;
        hb_min_non_canonical = 10;
        hb_min_edge_faults = 10;
        add_regime(PRIV_S, SATP_SV48, 16'h82);
      end
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

endclass
