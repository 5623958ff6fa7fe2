// ITTAGE training

`include "dif_assert.svh"

module dif_ittage_train
  import dif_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic sweep_i,

    // Committed block in T2
    /* verilator lint_off UNUSEDSIGNAL */
    input  itt_train_t              train_i,
    input  logic       [LFSR_W-1:0] lfsr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                    attempt_o,

    // Table writes in T3
    output itt_write_t  [ ITTAGE_TABLES:0] wr_o,
    output itt_region_t [     REGIONS-1:0] regions_o,
    output logic        [ITTAGE_SRC_W-1:0] alloc_o,
    output logic                           train_valid_o
);

  localparam logic [ITTAGE_CTR_W-1:0] CtrMax = '1;
  localparam logic [ITTAGE_SRC_W-1:0] TopTable = ITTAGE_SRC_W'(ITTAGE_TABLES);

  // Recent write of one table
  typedef struct packed {
    logic [ITTAGE_ROW_W-1:0] row;
    logic                    target_we;
    logic                    ctr_we;
    logic                    u_we;
    itt_target_t             target;
    logic [REGION_W-1:0]     high;
    logic [ITTAGE_CTR_W-1:0] ctr;
    logic                    u;
  } itt_forward_t;

  // Region table change on its way to prediction
  typedef struct packed {
    logic                    valid;
    logic [REGION_PTR_W-1:0] index;
    logic [REGION_W-1:0]     high;
  } region_write_t;

  // Keep the lowest set bit
  function automatic logic [ITTAGE_TABLES:1] lowest_one(logic [ITTAGE_TABLES:1] mask);
    logic [ITTAGE_TABLES:1] result;
    result = '0;
    for (int table_index = ITTAGE_TABLES; table_index >= 1; table_index--) begin
      if (mask[table_index]) begin
        result = '0;
        result[table_index] = 1'b1;
      end
    end
    return result;
  endfunction

  // Training state, as every earlier update left it
  itt_region_t [REGIONS-1:0] regions_q;
  logic [REGION_PTR_W-1:0] region_pointer_q;

  // T3 registers
  itt_write_t [ITTAGE_TABLES:0] wr_q;
  logic [REGION_W-1:0] write_high_q;
  logic [ITTAGE_SRC_W-1:0] alloc_q;
  logic train_valid_q;

  // Writes made before the one in T3
  itt_forward_t [ITTAGE_TABLES:0][TRAIN_FWD_DEPTH-1:0] history_q;
  logic [ITTAGE_TABLES:0][TRAIN_FWD_DEPTH-1:0] history_valid_q;

  // Compare the T3 write and the history as one buffer
  itt_forward_t [ITTAGE_TABLES:0][TRAIN_FWD_DEPTH:0] forward;
  logic [ITTAGE_TABLES:0][TRAIN_FWD_DEPTH:0] forward_valid;

  logic train;

  assign train = train_i.valid;

  // Look up the committed target's region
  logic [REGION_W-1:0] region_high;
  logic [REGIONS-1:0] region_match;
  logic region_hit;
  logic [REGION_PTR_W-1:0] region_index;
  itt_target_t committed;

  assign region_high = train_i.target[VADDR_W-1:REGION_LOW];

  always_comb begin
    region_index = '0;
    for (int region = REGIONS - 1; region >= 0; region--) begin
      region_match[region] = regions_q[region].valid && (regions_q[region].high == region_high);
      if (region_match[region]) begin
        region_index = REGION_PTR_W'(region);
      end
    end
  end

  assign region_hit = |region_match;
  assign committed.region = region_hit ? region_index : region_pointer_q;
  assign committed.offset = train_i.target[REGION_LOW-1:1];

  // Drop the oldest history entry while T3 holds a write of the table, to keep
  // the compare at the last 8 writes.
  always_comb begin
    for (int unsigned table_index = 0; table_index <= ITTAGE_TABLES; table_index++) begin
      forward_valid[table_index][0]     = wr_q[table_index].valid;
      forward[table_index][0].row       = wr_q[table_index].row;
      forward[table_index][0].target_we = wr_q[table_index].target_we;
      forward[table_index][0].ctr_we    = wr_q[table_index].ctr_we;
      forward[table_index][0].u_we      = wr_q[table_index].u_we;
      forward[table_index][0].target    = wr_q[table_index].data.target;
      forward[table_index][0].high      = write_high_q;
      forward[table_index][0].ctr       = wr_q[table_index].data.ctr;
      forward[table_index][0].u         = wr_q[table_index].data.u;
      for (int unsigned depth = 1; depth <= TRAIN_FWD_DEPTH; depth++) begin
        forward[table_index][depth]       = history_q[table_index][depth-1];
        forward_valid[table_index][depth] = history_valid_q[table_index][depth-1];
      end
      forward_valid[table_index][TRAIN_FWD_DEPTH] =
          history_valid_q[table_index][TRAIN_FWD_DEPTH-1] && !wr_q[table_index].valid;
    end
  end

  // Locate the provider, or the base entry without one
  logic has_provider;
  logic [ITTAGE_SRC_W-1:0] provider_table;
  logic [ITTAGE_TABLES:1] above;

  assign has_provider = (train_i.meta.provider >= ITTAGE_SRC_W'(1)) &&
                        (train_i.meta.provider <= TopTable);
  assign provider_table = has_provider ? train_i.meta.provider : ITTAGE_SRC_BASE;

  always_comb begin
    for (int unsigned table_index = 1; table_index <= ITTAGE_TABLES; table_index++) begin
      above[table_index] = ITTAGE_SRC_W'(table_index) > provider_table;
    end
  end

  // Forward the newest write of each table, row and field
  itt_target_t [ITTAGE_TABLES:0] target_read;
  logic [ITTAGE_TABLES:0][REGION_W-1:0] high_read;
  logic [ITTAGE_TABLES:0][ITTAGE_CTR_W-1:0] ctr_read;
  logic [ITTAGE_TABLES:1] u_read;
  logic base_valid_read;

  // Start from the provider's entry and altpred's target as read. The other
  // tables are never selected.
  always_comb begin
    for (int unsigned table_index = 0; table_index <= ITTAGE_TABLES; table_index++) begin
      logic u_value;
      target_read[table_index] = (ITTAGE_SRC_W'(table_index) == provider_table) ?
          train_i.meta.provider_entry.target : train_i.meta.alt_target;
      high_read[table_index] = train_i.meta.provider_high;
      ctr_read[table_index] = train_i.meta.provider_entry.ctr;
      u_value = (table_index == 0) ? 1'b0 : train_i.meta.u[table_index];
      for (int depth = TRAIN_FWD_DEPTH; depth >= 0; depth--) begin
        itt_forward_t entry;
        logic         row_match;
        entry = forward[table_index][depth];
        row_match = forward_valid[table_index][depth] &&
                    (entry.row == train_i.meta.row[table_index]);
        if (row_match && entry.target_we) begin
          target_read[table_index] = entry.target;
          high_read[table_index]   = entry.high;
        end
        if (row_match && entry.ctr_we) begin
          ctr_read[table_index] = entry.ctr;
        end
        if (row_match && entry.u_we) begin
          u_value = entry.u;
        end
      end
      if (table_index != 0) begin
        u_read[table_index] = u_value;
      end
    end
  end

  // Every base write leaves the entry valid
  always_comb begin
    base_valid_read = train_i.meta.base_valid;
    for (int depth = TRAIN_FWD_DEPTH; depth >= 0; depth--) begin
      if (forward_valid[0][depth] && (forward[0][depth].row == train_i.meta.row[0])) begin
        base_valid_read = 1'b1;
      end
    end
  end

  // Update the provider's target and confidence
  itt_target_t provider_target;
  logic [REGION_W-1:0] provider_high;
  logic [ITTAGE_CTR_W-1:0] provider_ctr;
  logic provider_right;
  logic provider_ctr_we;
  logic [ITTAGE_CTR_W-1:0] provider_ctr_next;
  logic provider_target_we;
  logic useful_we;

  always_comb begin
    provider_target = target_read[0];
    provider_high   = high_read[0];
    provider_ctr    = ctr_read[0];
    for (int unsigned table_index = 1; table_index <= ITTAGE_TABLES; table_index++) begin
      if (provider_table == ITTAGE_SRC_W'(table_index)) begin
        provider_target = target_read[table_index];
        provider_high   = high_read[table_index];
        provider_ctr    = ctr_read[table_index];
      end
    end
  end

  // Compare the full address that the target gave, with the region as the
  // block read it or as the forwarded write stored it. The region table of
  // training may have given the pointer another region since. An invalid base
  // entry is never right, so its first update writes the target and the valid
  // bit.
  assign provider_right = (provider_high == region_high) &&
                          (provider_target.offset == committed.offset) &&
                          (has_provider || base_valid_read);

  // Keep a right target only while its pointer still names the committed
  // region here. A target whose region entry was given another region since
  // would form a wrong address at its next prediction.
  logic provider_current;

  assign provider_current = provider_right && region_hit &&
                            (provider_target.region == region_index);

  // Recompute alt_differs from the forwarded targets
  itt_target_t alt_target;
  logic alt_exists;
  logic alt_differs;

  always_comb begin
    alt_target = target_read[0];
    for (int unsigned table_index = 1; table_index <= ITTAGE_TABLES; table_index++) begin
      if (train_i.meta.alt == ITTAGE_SRC_W'(table_index)) begin
        alt_target = target_read[table_index];
      end
    end
  end

  assign alt_exists  = (train_i.meta.alt != ITTAGE_SRC_BASE) || base_valid_read;
  assign alt_differs = !alt_exists || (alt_target != provider_target);

  always_comb begin
    provider_ctr_we    = 1'b1;
    provider_target_we = 1'b0;
    if (provider_current) begin
      provider_ctr_next = (provider_ctr == CtrMax) ? CtrMax : provider_ctr + 1'b1;
    end else if (provider_ctr != '0) begin
      provider_ctr_next = provider_ctr - 1'b1;
    end else begin
      provider_ctr_next  = provider_ctr;
      provider_ctr_we    = 1'b0;
      provider_target_we = 1'b1;
    end
  end

  assign useful_we = has_provider && alt_differs;

  // Find the candidates above the provider. The attempt must not wait for
  // the LFSR, which it steps.
  logic attempt;
  logic predicted_right;
  logic [ITTAGE_TABLES:1] candidate;
  logic [ITTAGE_TABLES:1] first;
  logic [ITTAGE_TABLES:1] second;
  logic [ITTAGE_TABLES:1] third;
  logic [1:0] draw;
  logic [ITTAGE_TABLES:1] allocate;
  logic decay;
  logic [ITTAGE_SRC_W-1:0] alloc_table;

  assign predicted_right = (train_i.meta.used != ITTAGE_SRC_NONE) &&
                           (train_i.meta.used_address == train_i.target[VADDR_W-1:1]);
  assign attempt = train && !predicted_right && (train_i.meta.provider != TopTable);
  assign candidate = above & ~u_read;

  // Pick C[min(k, n-1)] with k from LFSR bits 5:4
  assign first = lowest_one(candidate);
  assign second = lowest_one(candidate & ~first);
  assign third = lowest_one(candidate & ~first & ~second);
  assign draw = lfsr_i[5:4];

  always_comb begin
    allocate = first;
    if ((draw == 2'd2) && (second != '0)) begin
      allocate = second;
    end else if (draw == 2'd3) begin
      if (third != '0) begin
        allocate = third;
      end else if (second != '0) begin
        allocate = second;
      end
    end
    if (!attempt) begin
      allocate = '0;
    end
  end

  assign decay = attempt && (candidate == '0);

  // Number the allocated table for the trace
  always_comb begin
    alloc_table = '0;
    for (int unsigned table_index = 1; table_index <= ITTAGE_TABLES; table_index++) begin
      if (allocate[table_index]) begin
        alloc_table = ITTAGE_SRC_W'(table_index);
      end
    end
  end

  // Build one write per table
  itt_write_t [ITTAGE_TABLES:0] wr_d;

  always_comb begin
    for (int unsigned table_index = 0; table_index <= ITTAGE_TABLES; table_index++) begin
      wr_d[table_index]     = '0;
      wr_d[table_index].row = train ? train_i.meta.row[table_index] : '0;
      if (train && (provider_table == ITTAGE_SRC_W'(table_index))) begin
        wr_d[table_index].ctr_we      = provider_ctr_we;
        wr_d[table_index].target_we   = provider_target_we;
        wr_d[table_index].data.ctr    = provider_ctr_next;
        wr_d[table_index].data.target = provider_target_we ? committed : '0;
        wr_d[table_index].data.valid  = table_index == 0;
        if (useful_we) begin
          wr_d[table_index].u_we   = 1'b1;
          wr_d[table_index].data.u = provider_right;
        end
      end
      if (table_index != 0) begin
        if (allocate[table_index]) begin
          wr_d[table_index].tag_we      = 1'b1;
          wr_d[table_index].target_we   = 1'b1;
          wr_d[table_index].ctr_we      = 1'b1;
          wr_d[table_index].u_we        = 1'b1;
          wr_d[table_index].data.valid  = 1'b1;
          wr_d[table_index].data.tag    = train_i.meta.tag[table_index];
          wr_d[table_index].data.target = committed;
        end
        if (decay && above[table_index]) begin
          wr_d[table_index].u_we = 1'b1;
        end
      end
      wr_d[table_index].valid = wr_d[table_index].tag_we || wr_d[table_index].target_we ||
                                wr_d[table_index].ctr_we || wr_d[table_index].u_we;
    end
  end

  // Update the region table in T2, so the next commit sees the change
  region_write_t region_write;

  assign region_write.valid = train && !region_hit;
  assign region_write.index = region_pointer_q;
  assign region_write.high  = region_high;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      regions_q        <= '0;
      region_pointer_q <= '0;
    end else if (sweep_i) begin
      regions_q        <= '0;
      region_pointer_q <= '0;
    end else if (region_write.valid) begin
      regions_q[region_pointer_q] <= '{valid: 1'b1, high: region_high};
      region_pointer_q            <= region_pointer_q + 1'b1;
    end
  end

  // Register the writes in T3
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_q          <= '0;
      alloc_q       <= '0;
      train_valid_q <= 1'b0;
    end else begin
      wr_q          <= wr_d;
      alloc_q       <= alloc_table;
      train_valid_q <= train;
    end
  end

  // Keep the committed region of the T3 write for the forwarding compare
  always_ff @(posedge clk_i) begin
    if (train) begin
      write_high_q <= region_high;
    end
  end

  // Shift each table's history when its T3 write is made
  for (genvar table_index = 0; table_index <= ITTAGE_TABLES; table_index++) begin : g_history
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        history_valid_q[table_index] <= '0;
      end else if (wr_q[table_index].valid) begin
        history_valid_q[table_index] <= forward_valid[table_index][TRAIN_FWD_DEPTH-1:0];
      end
    end

    always_ff @(posedge clk_i) begin
      if (wr_q[table_index].valid) begin
        history_q[table_index] <= forward[table_index][TRAIN_FWD_DEPTH-1:0];
      end
    end
  end

  // Delay the region change by two more cycles for prediction. A change for
  // the commit of cycle c is made in the copy at the end of c+3.
  region_write_t region_write_t3_q;
  region_write_t region_write_t4_q;
  itt_region_t [REGIONS-1:0] regions_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      region_write_t3_q <= '0;
      region_write_t4_q <= '0;
      regions_out_q     <= '0;
    end else if (sweep_i) begin
      region_write_t3_q <= '0;
      region_write_t4_q <= '0;
      regions_out_q     <= '0;
    end else begin
      region_write_t3_q <= region_write;
      region_write_t4_q <= region_write_t3_q;
      if (region_write_t4_q.valid) begin
        regions_out_q[region_write_t4_q.index] <= '{valid: 1'b1, high: region_write_t4_q.high};
      end
    end
  end

  assign attempt_o     = attempt;
  assign wr_o          = wr_q;
  assign regions_o     = regions_out_q;
  assign alloc_o       = alloc_q;
  assign train_valid_o = train_valid_q;

  // Assertions
  `DIF_ASSERT_NEVER(TrainInSweep_A, sweep_i && train_i.valid, clk_i, rst_ni)
  `DIF_ASSERT(RegionUnique_A, $onehot0(region_match), clk_i, rst_ni)
  `DIF_ASSERT_KNOWN(AttemptKnown_A, attempt_o, clk_i, rst_ni)
  `DIF_ASSERT(AllocAboveProvider_A, (alloc_table != '0) |-> (alloc_table > provider_table), clk_i,
              rst_ni)
  `DIF_ASSERT(AllocOnAttempt_A, (alloc_table != '0) |-> attempt, clk_i, rst_ni)
  `DIF_ASSERT_NEVER(AllocAndDecay_A, (alloc_table != '0) && decay, clk_i, rst_ni)
  `DIF_ASSERT(AltBelowProvider_A, train && has_provider |-> train_i.meta.alt < provider_table,
              clk_i, rst_ni)
  `DIF_ASSERT(UsedLegal_A,
              train |-> (train_i.meta.used <= TopTable) || (train_i.meta.used == ITTAGE_SRC_NONE),
              clk_i, rst_ni)
  // The history of a short reset still holds the table from before it
  `DIF_ASSERT(RegionsFollowTraining_A,
              !sweep_i && $past(rst_ni && !sweep_i) && $past(rst_ni && !sweep_i, 2)
              |-> regions_o == $past(regions_q, 2), clk_i, rst_ni)

  logic [ITTAGE_TABLES:1] alloc_tables;

  always_comb begin
    for (int unsigned table_index = 1; table_index <= ITTAGE_TABLES; table_index++) begin
      alloc_tables[table_index] = wr_q[table_index].tag_we;
    end
  end

  `DIF_ASSERT(AllocOneTable_A, $onehot0(alloc_tables), clk_i, rst_ni)
  `DIF_ASSERT(AllocMatchesWrite_A, (alloc_q != '0) == (alloc_tables != '0), clk_i, rst_ni)
  `DIF_ASSERT(BaseTagNeverWritten_A, !wr_q[0].tag_we, clk_i, rst_ni)
  `DIF_ASSERT(WriteOnlyWhenTrained_A, (wr_q != '0) |-> train_valid_q, clk_i, rst_ni)
  `DIF_COVER(StalePointerRight_C, train && provider_right && !provider_current, clk_i, rst_ni)

endmodule
