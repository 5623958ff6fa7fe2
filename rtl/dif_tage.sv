// TAGE tagged tables

`include "dif_assert.svh"

module dif_tage
  import dif_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // P1 lookup
    input logic                       rd_en_i,
    // The hashes use bits 21 to 1 of the start, and neither the head nor the
    // leaving bits of the history.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic       [  VADDR_W-1:0] rd_start_i,
    input hist_ckpt_t                 rd_hist_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                       epoch_i,
    input logic       [USE_ALT_W-1:0] use_alt_i,

    // P2 direction
    // Only the direction bit of each T0 counter is used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  t0_row_t                t0_ctr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       [SLOTS-1:0] p2_taken_o,
    output dir_src_e   [SLOTS-1:0] p2_dir_src_o,
    output tage_meta_t             p2_meta_o,

    // Training writes and useful reset
    input tage_write_t [TAGE_TABLES-1:0] wr_i,
    input logic                          u_reset_i,

    // Reset sweep
    // The sweep clears both rows of a RAM word, so the low bit of its row is
    // not used.
    input logic sweep_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [TAGE_ROW_W-1:0] sweep_row_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  typedef tage_entry_t [SLOTS-1:0] tage_row_t;

  // Two rows per RAM word, the even row in the low half
  localparam int unsigned RowsPerWord = 2;
  localparam int unsigned Words = TAGE_ROWS / RowsPerWord;
  localparam int unsigned WordAddrW = TAGE_ROW_W - 1;

  typedef tage_row_t [RowsPerWord-1:0] tage_word_t;

  localparam int unsigned DirSrcW = $bits(dir_src_e);

  // Direction source of tagged table T(index+1)
  function automatic dir_src_e table_src(int unsigned index);
    return dir_src_e'(int'(DIR_T1) + index);
  endfunction

  // P1 hashes and flags
  logic      [TAGE_TABLES-1:0][    TAGE_ROW_W-1:0] rd_row;
  logic      [TAGE_TABLES-1:0][TAGE_TAG_MAX_W-1:0] rd_tag;
  logic      [TAGE_TABLES-1:0]                     rd_flag;

  // P2 registers
  logic                                            p2_read_q;
  logic      [TAGE_TABLES-1:0][    TAGE_ROW_W-1:0] p2_row_q;
  logic      [TAGE_TABLES-1:0][TAGE_TAG_MAX_W-1:0] p2_tag_q;
  logic      [TAGE_TABLES-1:0]                     p2_flag_q;
  logic                                            p2_epoch_q;
  logic                                            p2_use_alt_q;
  logic      [TAGE_TABLES-1:0]                     p2_half_q;
  tage_row_t [TAGE_TABLES-1:0]                     p2_rows;

  // Row flags and writes
  logic      [TAGE_TABLES-1:0][     TAGE_ROWS-1:0] flag_q;
  logic      [TAGE_TABLES-1:0][     TAGE_ROWS-1:0] flag_d;
  logic      [TAGE_TABLES-1:0]                     wr_valid;
  logic      [TAGE_TABLES-1:0]                     wr_flagged;
  logic      [TAGE_TABLES-1:0]                     wr_flagged_one_bank;
  logic      [TAGE_TABLES-1:0]                     wr_alloc;

  for (genvar t = 0; t < TAGE_TABLES; t++) begin : gen_table
    localparam int unsigned TagW = tage_tag_w(t);
    localparam int unsigned PathBits = tage_path_bits(t);
    localparam logic [TAGE_ROW_W-1:0] PathMask = TAGE_ROW_W'((1 << PathBits) - 1);

    // The 9-bit row fold serves the 512-row tables only.
    /* verilator lint_off UNUSEDSIGNAL */
    hist_fold_t                 fold;
    /* verilator lint_on UNUSEDSIGNAL */
    logic       [     TagW-1:0] tag_hash;
    logic       [    SLOTS-1:0] bank_we;
    logic                       wr_en;
    logic       [WordAddrW-1:0] wr_word;
    tage_row_t                  wr_data;
    tage_row_t                  wr_mask;
    tage_word_t                 word_data;
    tage_word_t                 word_mask;
    tage_word_t                 rd_word_data;

    // Hash row and tag
    assign fold = rd_hist_i.folds[t];
    assign rd_row[t] = rd_start_i[TAGE_ROW_W:1]
        ^ rd_start_i[2*TAGE_ROW_W:TAGE_ROW_W+1]
        ^ fold.index
        ^ (rd_hist_i.path[TAGE_ROW_W-1:0] & PathMask);
    assign tag_hash = rd_start_i[TagW+TAGE_ROW_W:TAGE_ROW_W+1]
        ^ fold.tag[TagW-1:0]
        ^ {fold.tag_short[TagW-2:0], 1'b0};

    always_comb begin
      rd_tag[t] = '0;
      rd_tag[t][TagW-1:0] = tag_hash;
    end

    // Read the flag of the row
    assign rd_flag[t] = flag_q[t][rd_row[t]];

    // Clear u of a flagged row
    // A write to a flagged row also zeroes every u it does not set, in the other
    // bank too, so that a useful count from before the reset cannot come back.
    assign wr_flagged[t] = flag_q[t][wr_i[t].row];

    always_comb begin
      wr_data = wr_i[t].data;
      wr_mask = '0;
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        if (wr_i[t].ctr_we[slot]) begin
          wr_mask[slot].ctr = '1;
        end
        if (wr_i[t].tag_we[slot]) begin
          wr_mask[slot].valid = 1'b1;
          wr_mask[slot].tag   = '1;
        end
        if (wr_i[t].u_we[slot] || wr_flagged[t]) begin
          wr_mask[slot].u = '1;
        end
        if (!wr_i[t].u_we[slot]) begin
          wr_data[slot].u = '0;
        end
      end
    end

    // Mask off the other row of the word
    always_comb begin
      for (int unsigned half = 0; half < RowsPerWord; half++) begin
        word_data[half] = wr_data;
        word_mask[half] = (wr_i[t].row[0] == half[0]) ? wr_mask : '0;
      end
      if (sweep_i) begin
        word_data = '0;
        word_mask = '1;
      end
    end

    // Share the write port with the sweep
    assign wr_en   = sweep_i || wr_i[t].valid;
    assign wr_word = sweep_i ? sweep_row_i[TAGE_ROW_W-1:1] : wr_i[t].row[TAGE_ROW_W-1:1];

    dif_ram_1r1w #(
        .DEPTH(Words),
        .WIDTH($bits(tage_word_t))
    ) u_ram (
        .clk_i    (clk_i),
        .rd_en_i  (rd_en_i),
        .rd_addr_i(rd_row[t][TAGE_ROW_W-1:1]),
        .rd_data_o(rd_word_data),
        .wr_en_i  (wr_en),
        .wr_addr_i(wr_word),
        .wr_data_i(word_data),
        .wr_mask_i(word_mask)
    );

    // Select the row in P2
    assign p2_rows[t] = rd_word_data[p2_half_q[t]];

    // Update the row flags
    // The useful reset is applied after the write clear, so a flag set in the
    // cycle of a write to its row stays set.
    always_comb begin
      flag_d[t] = flag_q[t];
      if (wr_i[t].valid && !sweep_i) begin
        flag_d[t][wr_i[t].row] = 1'b0;
      end
      if (u_reset_i) begin
        flag_d[t] = '1;
      end
    end

    // Collect cover terms
    for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_bank_we
      assign bank_we[slot] = wr_i[t].ctr_we[slot] || wr_i[t].tag_we[slot] || wr_i[t].u_we[slot];
    end

    assign wr_valid[t] = wr_i[t].valid;
    assign wr_flagged_one_bank[t] = wr_i[t].valid && wr_flagged[t] && $onehot(bank_we);
    assign wr_alloc[t] = wr_i[t].valid && (wr_i[t].tag_we != '0);

    if (TagW < TAGE_TAG_MAX_W) begin : gen_tag_check
      for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_bank
        `DIF_ASSERT(WrTagPadded_A,
                    wr_i[t].valid && wr_i[t].tag_we[slot]
                    |-> wr_i[t].data[slot].tag[TAGE_TAG_MAX_W-1:TagW] == '0,
                    clk_i, rst_ni)
      end
    end

    for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_alloc_check
      `DIF_ASSERT(AllocSetsValid_A,
                  wr_i[t].valid && wr_i[t].tag_we[slot] |-> wr_i[t].data[slot].valid, clk_i, rst_ni)
    end

    `DIF_ASSERT(WrRowKnown_A, wr_i[t].valid |-> !$isunknown(wr_i[t].row), clk_i, rst_ni)
    `DIF_ASSERT_KNOWN(WrValidKnown_A, wr_i[t].valid, clk_i, rst_ni)
  end

  // Hold the row flags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flag_q <= '0;
    end else begin
      flag_q <= flag_d;
    end
  end

  // Register the lookup
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p2_read_q <= 1'b0;
    end else begin
      p2_read_q <= rd_en_i;
    end
  end

  // Keep the half of the last read
  // The RAM holds its last word over cycles without a read, so the half that
  // picks from it is held too.
  always_ff @(posedge clk_i) begin
    if (rd_en_i) begin
      for (int unsigned t = 0; t < TAGE_TABLES; t++) begin
        p2_half_q[t] <= rd_row[t][0];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    p2_row_q     <= rd_row;
    p2_tag_q     <= rd_tag;
    p2_flag_q    <= rd_flag;
    p2_epoch_q   <= epoch_i;
    p2_use_alt_q <= !use_alt_i[USE_ALT_W-1];
  end

  // Keep rows and tags for training
  assign p2_meta_o.row   = p2_row_q;
  assign p2_meta_o.tag   = p2_tag_q;
  assign p2_meta_o.epoch = p2_epoch_q;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_slot
    logic     [TAGE_TABLES-1:0]                 hit;
    logic     [TAGE_TABLES-1:0][TAGE_CTR_W-1:0] ctr;
    logic     [TAGE_TABLES-1:0][  TAGE_U_W-1:0] useful;
    logic     [TAGE_TABLES-1:0]                 entry_taken;
    logic     [TAGE_TABLES-1:0]                 new_entry;
    logic     [TAGE_TABLES-1:0]                 provider;
    logic     [TAGE_TABLES-1:0]                 alt_taken;
    dir_src_e [TAGE_TABLES-1:0]                 alt_src;
    logic     [TAGE_TABLES-1:0]                 take_alt;
    logic     [TAGE_TABLES-1:0]                 provider_taken;
    logic     [    DirSrcW-1:0]                 provider_bits;
    logic     [    DirSrcW-1:0]                 alt_bits;
    logic                                       any_hit;
    logic                                       alt_used;
    logic                                       taken;
    dir_src_e                                   provider_src;
    dir_src_e                                   alt_out;

    // Compare tags and apply the row flag
    always_comb begin
      for (int unsigned t = 0; t < TAGE_TABLES; t++) begin
        hit[t] = p2_rows[t][slot].valid && (p2_rows[t][slot].tag == p2_tag_q[t]);
        ctr[t] = p2_rows[t][slot].ctr;
        useful[t] = p2_flag_q[t] ? '0 : p2_rows[t][slot].u;
        entry_taken[t] = !ctr[t][TAGE_CTR_W-1];
        new_entry[t] = ((ctr[t] == '0) || (ctr[t] == '1)) && (useful[t] == '0);
      end
    end

    // Pick the highest hit
    always_comb begin
      logic higher;
      higher = 1'b0;
      for (int t = TAGE_TABLES - 1; t >= 0; t--) begin
        provider[t] = hit[t] && !higher;
        higher = higher || hit[t];
      end
    end

    assign any_hit = |hit;

    // Find the altpred below each table
    assign alt_taken[0] = t0_ctr_i[slot][CTR_W-1];
    assign alt_src[0] = DIR_BASE;

    for (genvar t = 1; t < TAGE_TABLES; t++) begin : gen_alt
      assign alt_taken[t] = hit[t-1] ? entry_taken[t-1] : alt_taken[t-1];
      assign alt_src[t]   = hit[t-1] ? table_src(t - 1) : alt_src[t-1];
    end

    // Direction if each table provides
    assign take_alt = new_entry & {TAGE_TABLES{p2_use_alt_q}};

    for (genvar t = 0; t < TAGE_TABLES; t++) begin : gen_dir
      assign provider_taken[t] = take_alt[t] ? alt_taken[t] : entry_taken[t];
    end

    // Select by the one-hot provider
    always_comb begin
      provider_bits = '0;
      alt_bits = '0;
      for (int unsigned t = 0; t < TAGE_TABLES; t++) begin
        provider_bits = provider_bits | ({DirSrcW{provider[t]}} & table_src(t));
        alt_bits = alt_bits | ({DirSrcW{provider[t]}} & alt_src[t]);
      end
    end

    assign provider_src                   = any_hit ? dir_src_e'(provider_bits) : DIR_BASE;
    assign alt_out                        = any_hit ? dir_src_e'(alt_bits) : DIR_BASE;
    assign alt_used                       = |(provider & take_alt);
    assign taken                          = any_hit ? |(provider & provider_taken) : alt_taken[0];

    // Drive the direction and metadata
    assign p2_taken_o[slot]               = taken;
    assign p2_dir_src_o[slot]             = alt_used ? alt_out : provider_src;

    assign p2_meta_o.slots[slot].hit      = hit;
    assign p2_meta_o.slots[slot].ctr      = ctr;
    assign p2_meta_o.slots[slot].u        = useful;
    assign p2_meta_o.slots[slot].provider = provider_src;
    assign p2_meta_o.slots[slot].alt      = alt_out;
    assign p2_meta_o.slots[slot].alt_used = alt_used;
    assign p2_meta_o.slots[slot].taken    = taken;

    `DIF_ASSERT(ProviderOneHot_A, p2_read_q |-> $onehot0(provider) && (any_hit == (provider != '0)),
                clk_i, rst_ni)
    `DIF_ASSERT(AltBelowProvider_A,
                p2_read_q && any_hit |-> (alt_out == DIR_BASE) || (alt_out < provider_src), clk_i,
                rst_ni)
    `DIF_ASSERT(AltUsedNeedsProvider_A, alt_used |-> any_hit, clk_i, rst_ni)
  end

  // Interface checks
  `DIF_ASSERT_KNOWN(RdEnKnown_A, rd_en_i, clk_i, rst_ni)
  `DIF_ASSERT(RdAddrKnown_A, rd_en_i |-> !$isunknown(rd_row), clk_i, rst_ni)
  `DIF_ASSERT(P2Known_A, p2_read_q |-> !$isunknown({p2_taken_o, p2_dir_src_o}), clk_i, rst_ni)
  `DIF_ASSERT_NEVER(SweepAndWrite_A, sweep_i && (wr_valid != '0), clk_i, rst_ni)
  `DIF_ASSERT_NEVER(SweepAndUReset_A, sweep_i && u_reset_i, clk_i, rst_ni)

  // Flag and reset cases
  `DIF_COVER(tage_flagged_one_bank, wr_flagged_one_bank != '0, clk_i, rst_ni)
  `DIF_COVER(tage_alloc_on_reset, u_reset_i && (wr_alloc != '0), clk_i, rst_ni)

endmodule
