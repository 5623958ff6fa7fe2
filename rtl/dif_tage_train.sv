// TAGE training

`include "dif_assert.svh"

module dif_tage_train
  import dif_pkg::*;
#(
    parameter int unsigned U_RESET_PERIOD = U_RESET_PERIOD_DEFAULT
) (
    input logic clk_i,
    input logic rst_ni,

    // Allocation LFSR seed
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [XLEN-1:0] hart_id_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic            sweep_i,

    // Committed block in T2
    /* verilator lint_off UNUSEDSIGNAL */
    input tage_train_t train_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Allocation LFSR shared with ITTAGE training
    input  logic              itt_attempt_i,
    output logic [LFSR_W-1:0] lfsr_o,

    // Table writes and training state in T3
    output tage_write_t [TAGE_TABLES-1:0]      wr_o,
    output logic                               u_reset_o,
    output logic                               epoch_o,
    output logic        [  USE_ALT_W-1:0]      use_alt_o,
    output logic        [      SLOTS-1:0][3:0] alloc_o,
    output logic        [      SLOTS-1:0]      decay_o,
    output logic                               train_valid_o
);

  localparam int unsigned TableIndexW = $clog2(TAGE_TABLES);
  localparam int unsigned ResetCountW = $clog2(U_RESET_PERIOD);
  localparam logic [ResetCountW-1:0] ResetCountLast = ResetCountW'(U_RESET_PERIOD - 1);
  localparam logic [TAGE_CTR_W-1:0] CtrMax = {1'b0, {(TAGE_CTR_W - 1) {1'b1}}};
  localparam logic [TAGE_CTR_W-1:0] CtrMin = {1'b1, {(TAGE_CTR_W - 1) {1'b0}}};
  localparam logic [TAGE_CTR_W-1:0] CtrWeakNotTaken = '1;
  localparam logic [TAGE_U_W-1:0] UsefulMax = '1;
  localparam logic [USE_ALT_W-1:0] UseAltMax = {1'b0, {(USE_ALT_W - 1) {1'b1}}};
  localparam logic [USE_ALT_W-1:0] UseAltMin = {1'b1, {(USE_ALT_W - 1) {1'b0}}};

  // Recent write of one table
  typedef struct packed {
    logic [TAGE_ROW_W-1:0]            row;
    logic [SLOTS-1:0]                 ctr_we;
    logic [SLOTS-1:0]                 u_we;
    logic [SLOTS-1:0][TAGE_CTR_W-1:0] ctr;
    logic [SLOTS-1:0][TAGE_U_W-1:0]   u;
    logic                             stale;
  } tage_forward_t;

  // Move a signed counter one step toward the outcome
  function automatic logic [TAGE_CTR_W-1:0] ctr_step(logic [TAGE_CTR_W-1:0] ctr, logic taken);
    if (taken) begin
      return (ctr == CtrMax) ? ctr : ctr + 1'b1;
    end
    return (ctr == CtrMin) ? ctr : ctr - 1'b1;
  endfunction

  // Move USE_ALT one step when enabled
  function automatic logic [USE_ALT_W-1:0] use_alt_step(logic [USE_ALT_W-1:0] value, logic enable,
                                                        logic up);
    if (!enable) begin
      return value;
    end
    if (up) begin
      return (value == UseAltMax) ? value : value + 1'b1;
    end
    return (value == UseAltMin) ? value : value - 1'b1;
  endfunction

  // Keep the lowest set bit
  function automatic logic [TAGE_TABLES-1:0] lowest_one(logic [TAGE_TABLES-1:0] mask);
    logic [TAGE_TABLES-1:0] result;
    result = '0;
    for (int table_index = TAGE_TABLES - 1; table_index >= 0; table_index--) begin
      if (mask[table_index]) begin
        result = '0;
        result[table_index] = 1'b1;
      end
    end
    return result;
  endfunction

  // Sequential training state, as every earlier update left it
  logic          [  USE_ALT_W-1:0]                      use_alt_q;
  logic                                                 epoch_q;
  logic          [     LFSR_W-1:0]                      lfsr_q;
  logic          [ResetCountW-1:0]                      reset_count_q;

  // T3 registers
  tage_write_t   [TAGE_TABLES-1:0]                      wr_q;
  logic                                                 u_reset_q;
  logic          [      SLOTS-1:0][                3:0] alloc_q;
  logic          [      SLOTS-1:0]                      decay_q;
  logic                                                 train_valid_q;

  // Writes made before the one in T3
  tage_forward_t [TAGE_TABLES-1:0][TRAIN_FWD_DEPTH-1:0] history_q;
  logic          [TAGE_TABLES-1:0][TRAIN_FWD_DEPTH-1:0] history_valid_q;
  logic          [TAGE_TABLES-1:0][TRAIN_FWD_DEPTH-1:0] history_stale_q;

  // Compare the T3 write and the history as one buffer
  tage_forward_t [TAGE_TABLES-1:0][  TRAIN_FWD_DEPTH:0] forward;
  logic          [TAGE_TABLES-1:0][  TRAIN_FWD_DEPTH:0] forward_valid;

  // Qualify the trained slots
  logic          [      SLOTS-1:0]                      slot_train;
  logic                                                 block_train;

  assign slot_train  = {SLOTS{train_i.valid}} & train_i.train;
  assign block_train = |slot_train;

  logic [SLOTS-1:0][TAGE_TABLES-1:0][TAGE_CTR_W-1:0] ctr_read;
  logic [SLOTS-1:0][TAGE_TABLES-1:0][  TAGE_U_W-1:0] u_read;

  // Drop the oldest history entry while T3 holds a write of the table, to keep
  // the compare at the last 8 writes.
  always_comb begin
    for (int unsigned table_index = 0; table_index < TAGE_TABLES; table_index++) begin
      forward_valid[table_index][0]  = wr_q[table_index].valid;
      forward[table_index][0].row    = wr_q[table_index].row;
      forward[table_index][0].ctr_we = wr_q[table_index].ctr_we;
      forward[table_index][0].u_we   = wr_q[table_index].u_we;
      forward[table_index][0].stale  = u_reset_q;
      for (int unsigned bank = 0; bank < SLOTS; bank++) begin
        forward[table_index][0].ctr[bank] = wr_q[table_index].data[bank].ctr;
        forward[table_index][0].u[bank]   = wr_q[table_index].data[bank].u;
      end
      for (int unsigned depth = 1; depth <= TRAIN_FWD_DEPTH; depth++) begin
        forward[table_index][depth]       = history_q[table_index][depth-1];
        forward[table_index][depth].stale = history_stale_q[table_index][depth-1] || u_reset_q;
        forward_valid[table_index][depth] = history_valid_q[table_index][depth-1];
      end
      forward_valid[table_index][TRAIN_FWD_DEPTH] =
          history_valid_q[table_index][TRAIN_FWD_DEPTH-1] && !wr_q[table_index].valid;
    end
  end

  // Forward the newest write of each table, row, bank and field
  always_comb begin
    for (int unsigned bank = 0; bank < SLOTS; bank++) begin
      for (int unsigned table_index = 0; table_index < TAGE_TABLES; table_index++) begin
        logic [TAGE_U_W-1:0] u_value;
        logic                u_cleared;
        ctr_read[bank][table_index] = train_i.meta.slots[bank].ctr[table_index];
        u_value = train_i.meta.slots[bank].u[table_index];
        u_cleared = train_i.meta.epoch != epoch_q;
        for (int depth = TRAIN_FWD_DEPTH; depth >= 0; depth--) begin
          tage_forward_t entry;
          logic          row_match;
          entry = forward[table_index][depth];
          row_match = forward_valid[table_index][depth] &&
                      (entry.row == train_i.meta.row[table_index]);
          if (row_match && entry.ctr_we[bank]) begin
            ctr_read[bank][table_index] = entry.ctr[bank];
          end
          if (row_match && entry.u_we[bank]) begin
            u_value   = entry.u[bank];
            u_cleared = entry.stale;
          end
        end

        // A u read before the last reset, or forwarded from before any reset since, reads as 0.
        u_read[bank][table_index] = u_cleared ? '0 : u_value;
      end
    end
  end

  // Update the provider and choose allocations per slot
  logic [SLOTS-1:0]                  has_provider;
  logic [SLOTS-1:0][TableIndexW-1:0] provider_index;
  logic [SLOTS-1:0][TAGE_TABLES-1:0] above;
  logic [SLOTS-1:0][ TAGE_CTR_W-1:0] provider_ctr;
  logic [SLOTS-1:0][   TAGE_U_W-1:0] provider_u;
  logic [SLOTS-1:0]                  provider_taken;
  logic [SLOTS-1:0]                  alt_taken;
  logic [SLOTS-1:0][ TAGE_CTR_W-1:0] provider_ctr_next;
  logic [SLOTS-1:0]                  useful_we;
  logic [SLOTS-1:0][   TAGE_U_W-1:0] provider_u_next;
  logic [SLOTS-1:0]                  use_alt_we;
  logic [SLOTS-1:0]                  use_alt_up;
  logic [SLOTS-1:0]                  attempt;
  logic [SLOTS-1:0][TAGE_TABLES-1:0] candidate;
  logic [SLOTS-1:0][TAGE_TABLES-1:0] allocate;
  logic [SLOTS-1:0]                  decay;
  logic [SLOTS-1:0][            3:0] alloc_table;
  logic [SLOTS-1:0][            3:0] provider_table;

  always_comb begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      dir_src_e                   provider;
      dir_src_e                   alt;
      logic                       outcome;
      logic     [TableIndexW-1:0] alt_index;
      logic     [TAGE_TABLES-1:0] first;
      logic     [TAGE_TABLES-1:0] second;
      logic     [TAGE_TABLES-1:0] third;
      logic     [            1:0] draw;
      provider             = train_i.meta.slots[slot].provider;
      alt                  = train_i.meta.slots[slot].alt;
      outcome              = train_i.outcome[slot];

      // Locate the provider and the tables above it
      has_provider[slot]   = (provider >= DIR_T1) && (provider <= DIR_T8);
      provider_index[slot] = TableIndexW'(provider - DIR_T1);
      provider_table[slot] = has_provider[slot] ? 4'(provider_index[slot]) + 4'd1 : 4'd0;
      for (int unsigned table_index = 0; table_index < TAGE_TABLES; table_index++) begin
        above[slot][table_index] = !has_provider[slot] ||
                                   (TableIndexW'(table_index) > provider_index[slot]);
      end

      // Read the provider and altpred directions
      provider_ctr[slot]   = ctr_read[slot][provider_index[slot]];
      provider_u[slot]     = u_read[slot][provider_index[slot]];
      provider_taken[slot] = !provider_ctr[slot][TAGE_CTR_W-1];
      alt_index            = TableIndexW'(alt - DIR_T1);
      if (alt == DIR_BASE) begin
        alt_taken[slot] = train_i.t0_ctr[slot][CTR_W-1];
      end else begin
        alt_taken[slot] = !ctr_read[slot][alt_index][TAGE_CTR_W-1];
      end

      // Update the provider counter and useful counter
      provider_ctr_next[slot] = ctr_step(provider_ctr[slot], outcome);
      useful_we[slot] = slot_train[slot] && has_provider[slot] &&
                        (provider_taken[slot] != alt_taken[slot]);
      if (provider_taken[slot] == outcome) begin
        provider_u_next[slot] = (provider_u[slot] == UsefulMax) ?
                                provider_u[slot] : provider_u[slot] + 1'b1;
      end else begin
        provider_u_next[slot] = (provider_u[slot] == '0) ?
                                provider_u[slot] : provider_u[slot] - 1'b1;
      end

      // Train USE_ALT on a new provider
      use_alt_we[slot] = useful_we[slot] && (provider_u[slot] == '0) &&
                         ((provider_ctr[slot] == '0) || (provider_ctr[slot] == CtrWeakNotTaken));
      use_alt_up[slot] = (alt_taken[slot] == outcome);

      // Find the candidates above the provider
      attempt[slot] = slot_train[slot] && (train_i.meta.slots[slot].taken != outcome) &&
                      (provider != DIR_T8);
      for (int unsigned table_index = 0; table_index < TAGE_TABLES; table_index++) begin
        candidate[slot][table_index] = above[slot][table_index] &&
                                       (u_read[slot][table_index] == '0);
      end

      // Pick C[min(k, n-1)] with k from the two LFSR bits of the slot
      first = lowest_one(candidate[slot]);
      second = lowest_one(candidate[slot] & ~first);
      third = lowest_one(candidate[slot] & ~first & ~second);
      draw = lfsr_q[2*slot+:2];
      allocate[slot] = first;
      if ((draw == 2'd2) && (second != '0)) begin
        allocate[slot] = second;
      end else if (draw == 2'd3) begin
        if (third != '0) begin
          allocate[slot] = third;
        end else if (second != '0) begin
          allocate[slot] = second;
        end
      end
      if (!attempt[slot]) begin
        allocate[slot] = '0;
      end
      decay[slot] = attempt[slot] && (candidate[slot] == '0);

      // Number the allocated table for the trace
      alloc_table[slot] = 4'd0;
      for (int unsigned table_index = 0; table_index < TAGE_TABLES; table_index++) begin
        if (allocate[slot][table_index]) begin
          alloc_table[slot] = 4'(table_index + 1);
        end
      end
    end
  end

  // Merge both slots into one write per table
  tage_write_t [TAGE_TABLES-1:0] wr_d;

  always_comb begin
    for (int unsigned table_index = 0; table_index < TAGE_TABLES; table_index++) begin
      wr_d[table_index]     = '0;
      wr_d[table_index].row = train_i.meta.row[table_index];
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        if (slot_train[slot] && has_provider[slot] &&
            (provider_index[slot] == TableIndexW'(table_index))) begin
          wr_d[table_index].ctr_we[slot]   = 1'b1;
          wr_d[table_index].data[slot].ctr = provider_ctr_next[slot];
          if (useful_we[slot]) begin
            wr_d[table_index].u_we[slot]   = 1'b1;
            wr_d[table_index].data[slot].u = provider_u_next[slot];
          end
        end
        if (allocate[slot][table_index]) begin
          wr_d[table_index].ctr_we[slot]     = 1'b1;
          wr_d[table_index].tag_we[slot]     = 1'b1;
          wr_d[table_index].u_we[slot]       = 1'b1;
          wr_d[table_index].data[slot].valid = 1'b1;
          wr_d[table_index].data[slot].ctr   = train_i.outcome[slot] ? '0 : CtrWeakNotTaken;
          wr_d[table_index].data[slot].tag   = train_i.meta.tag[table_index];
          wr_d[table_index].data[slot].u     = '0;
        end

        // No candidate means every u above the provider is nonzero, so the decrement cannot wrap.
        if (decay[slot] && above[slot][table_index]) begin
          wr_d[table_index].u_we[slot]   = 1'b1;
          wr_d[table_index].data[slot].u = u_read[slot][table_index] - 1'b1;
        end
      end
      wr_d[table_index].valid = |{wr_d[table_index].ctr_we, wr_d[table_index].tag_we,
                                  wr_d[table_index].u_we};
    end
  end

  // Apply slot 0 to USE_ALT before slot 1
  logic [USE_ALT_W-1:0] use_alt_after_first;
  logic [USE_ALT_W-1:0] use_alt_d;

  assign use_alt_after_first = use_alt_step(use_alt_q, use_alt_we[0], use_alt_up[0]);
  assign use_alt_d = use_alt_step(use_alt_after_first, use_alt_we[1], use_alt_up[1]);

  // Count trained updates toward the useful reset
  logic u_reset_d;

  assign u_reset_d = block_train && (reset_count_q == ResetCountLast);

  // Step the LFSR after the choices of an update in which TAGE or ITTAGE made an attempt
  logic [LFSR_W-1:0] lfsr_seed;
  logic [LFSR_W-1:0] lfsr_next;

  assign lfsr_seed = LFSR_SEED ^ {{(LFSR_W - 8) {1'b0}}, hart_id_i[7:0]};
  assign lfsr_next = {lfsr_q[LFSR_W-2:0], lfsr_q[15] ^ lfsr_q[13] ^ lfsr_q[12] ^ lfsr_q[10]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      use_alt_q     <= '0;
      epoch_q       <= 1'b0;
      lfsr_q        <= LFSR_SEED;
      reset_count_q <= '0;
    end else begin
      use_alt_q <= use_alt_d;
      if (u_reset_d) begin
        epoch_q       <= !epoch_q;
        reset_count_q <= '0;
      end else if (block_train) begin
        reset_count_q <= reset_count_q + 1'b1;
      end
      if (sweep_i) begin
        lfsr_q <= lfsr_seed;
      end else if ((|attempt) || itt_attempt_i) begin
        lfsr_q <= lfsr_next;
      end
    end
  end

  // Register the writes in T3
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_q          <= '0;
      u_reset_q     <= 1'b0;
      alloc_q       <= '0;
      decay_q       <= '0;
      train_valid_q <= 1'b0;
    end else begin
      wr_q          <= wr_d;
      u_reset_q     <= u_reset_d;
      alloc_q       <= alloc_table;
      decay_q       <= decay;
      train_valid_q <= block_train;
    end
  end

  // Shift each table's history when its T3 write is made
  for (genvar table_index = 0; table_index < TAGE_TABLES; table_index++) begin : g_history
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        history_valid_q[table_index] <= '0;
        history_stale_q[table_index] <= '0;
      end else if (wr_q[table_index].valid) begin
        history_valid_q[table_index] <= forward_valid[table_index][TRAIN_FWD_DEPTH-1:0];
        for (int depth = 0; depth < TRAIN_FWD_DEPTH; depth++) begin
          history_stale_q[table_index][depth] <= forward[table_index][depth].stale;
        end
      end else if (u_reset_q) begin
        history_stale_q[table_index] <= '1;
      end
    end

    always_ff @(posedge clk_i) begin
      if (wr_q[table_index].valid) begin
        history_q[table_index] <= forward[table_index][TRAIN_FWD_DEPTH-1:0];
      end
    end
  end

  // Hand USE_ALT and the epoch to prediction after the write cycle
  logic [USE_ALT_W-1:0] use_alt_out_q;
  logic                 epoch_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      use_alt_out_q <= '0;
      epoch_out_q   <= 1'b0;
    end else begin
      use_alt_out_q <= use_alt_q;
      epoch_out_q   <= epoch_q;
    end
  end

  assign wr_o          = wr_q;
  assign u_reset_o     = u_reset_q;
  assign epoch_o       = epoch_out_q;
  assign use_alt_o     = use_alt_out_q;
  assign alloc_o       = alloc_q;
  assign decay_o       = decay_q;
  assign train_valid_o = train_valid_q;
  assign lfsr_o        = lfsr_q;

  // Assertions
  `DIF_ASSERT_INIT(UResetPeriodMin_A, U_RESET_PERIOD >= 128)
  `DIF_ASSERT_NEVER(LfsrZero_A, lfsr_q == '0, clk_i, rst_ni)
  `DIF_ASSERT_NEVER(TrainInSweep_A, sweep_i && train_i.valid, clk_i, rst_ni)

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot_assert
    logic [TAGE_TABLES-1:0] alloc_tables;

    always_comb begin
      for (int unsigned table_index = 0; table_index < TAGE_TABLES; table_index++) begin
        alloc_tables[table_index] = wr_q[table_index].tag_we[slot];
      end
    end

    `DIF_ASSERT(AllocAboveProvider_A,
                (alloc_table[slot] != '0) |-> (alloc_table[slot] > provider_table[slot]), clk_i,
                rst_ni)
    `DIF_ASSERT(AllocOnePerSlot_A, $onehot0(alloc_tables), clk_i, rst_ni)
    `DIF_ASSERT(AllocMatchesWrite_A, (alloc_q[slot] != '0) == (alloc_tables != '0), clk_i, rst_ni)
    `DIF_ASSERT_NEVER(AllocAndDecay_A, (alloc_q[slot] != '0) && decay_q[slot], clk_i, rst_ni)
    `DIF_ASSERT(ProviderLegal_A,
                slot_train[slot] |-> train_i.meta.slots[slot].provider inside {[DIR_BASE : DIR_T8]},
                clk_i, rst_ni)
    `DIF_ASSERT(AltBelowProvider_A,
                slot_train[slot] && has_provider[slot] |->
                train_i.meta.slots[slot].alt inside {[DIR_BASE : DIR_T7]} &&
                train_i.meta.slots[slot].alt < train_i.meta.slots[slot].provider,
                clk_i, rst_ni)
  end

endmodule
