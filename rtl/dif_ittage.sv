// ITTAGE tables

`include "dif_assert.svh"

module dif_ittage
  import dif_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // P1 lookup
    input logic rd_en_i,
    // The hashes use bits 20 to 1 of the start, the path bits and the folds of
    // the six longest lengths only.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [VADDR_W-1:0] rd_start_i,
    input hist_ckpt_t rd_hist_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // P2 target
    input  itt_region_t [     REGIONS-1:0] regions_i,
    output logic                           p2_valid_o,
    output logic        [     VADDR_W-1:0] p2_target_o,
    output logic        [ITTAGE_SRC_W-1:0] p2_src_o,
    output itt_meta_t                      p2_meta_o,

    // Training writes
    input itt_write_t [ITTAGE_TABLES:0] wr_i,

    // Reset sweep
    input logic                    sweep_i,
    input logic [ITTAGE_ROW_W-1:0] sweep_row_i
);

  localparam int unsigned Tables = ITTAGE_TABLES + 1;
  localparam int unsigned TargetW = $bits(itt_target_t);
  localparam int unsigned BaseW = 1 + TargetW + ITTAGE_CTR_W;

  // Stored base entry
  typedef struct packed {
    logic                    valid;
    itt_target_t             target;
    logic [ITTAGE_CTR_W-1:0] ctr;
  } base_word_t;

  // P1 hashes
  logic       [     Tables-1:0][    ITTAGE_ROW_W-1:0] rd_row;
  logic       [ITTAGE_TABLES:1][ITTAGE_TAG_MAX_W-1:0] rd_tag;

  // P2 registers
  logic                                               p2_read_q;
  logic       [     Tables-1:0][    ITTAGE_ROW_W-1:0] p2_row_q;
  logic       [ITTAGE_TABLES:1][ITTAGE_TAG_MAX_W-1:0] p2_tag_q;

  // Entries as read, in the common layout
  itt_entry_t [     Tables-1:0]                       p2_entry;
  logic       [ITTAGE_TABLES:1]                       hit;
  logic       [     Tables-1:0]                       write_valid;

  // Base table
  base_word_t                                         base_wr_data;
  base_word_t                                         base_wr_mask;
  base_word_t                                         base_rd_data;

  assign rd_row[0] = rd_start_i[ITTAGE_ROW_W:1] ^ rd_start_i[2*ITTAGE_ROW_W:ITTAGE_ROW_W+1];

  // Build the base write
  always_comb begin
    base_wr_data.valid  = wr_i[0].data.valid;
    base_wr_data.target = wr_i[0].data.target;
    base_wr_data.ctr    = wr_i[0].data.ctr;
    base_wr_mask.valid  = wr_i[0].target_we;
    base_wr_mask.target = {TargetW{wr_i[0].target_we}};
    base_wr_mask.ctr    = {ITTAGE_CTR_W{wr_i[0].ctr_we}};
    if (sweep_i) begin
      base_wr_data = '0;
      base_wr_mask = '1;
    end
  end

  dif_ram_1r1w #(
      .DEPTH(ITTAGE_ROWS),
      .WIDTH(BaseW)
  ) u_base_ram (
      .clk_i    (clk_i),
      .rd_en_i  (rd_en_i),
      .rd_addr_i(rd_row[0]),
      .rd_data_o(base_rd_data),
      .wr_en_i  (sweep_i || wr_i[0].valid),
      .wr_addr_i(sweep_i ? sweep_row_i : wr_i[0].row),
      .wr_data_i(base_wr_data),
      .wr_mask_i(base_wr_mask)
  );

  // Fields a table does not store read as zero
  always_comb begin
    p2_entry[0]        = '0;
    p2_entry[0].valid  = base_rd_data.valid;
    p2_entry[0].target = base_rd_data.target;
    p2_entry[0].ctr    = base_rd_data.ctr;
  end

  assign write_valid[0] = wr_i[0].valid;

  `DIF_ASSERT_NEVER(BaseTagOrUsefulWrite_A, wr_i[0].valid && (wr_i[0].tag_we || wr_i[0].u_we),
                    clk_i, rst_ni)

  // Tagged tables
  for (genvar k = 1; k <= ITTAGE_TABLES; k++) begin : gen_table
    localparam int unsigned TagW = ittage_tag_w(k - 1);
    localparam int unsigned Length = ITTAGE_FIRST_LENGTH + k - 1;

    typedef struct packed {
      logic                    valid;
      logic [TagW-1:0]         tag;
      itt_target_t             target;
      logic [ITTAGE_CTR_W-1:0] ctr;
      logic                    u;
    } tagged_word_t;

    logic         [TagW-1:0] tag_hash;
    tagged_word_t            wr_data;
    tagged_word_t            wr_mask;
    tagged_word_t            rd_data;

    // Hash row and tag
    assign rd_row[k] = rd_row[0]
        ^ rd_hist_i.folds[Length].index_small
        ^ rd_hist_i.path[ITTAGE_ROW_W-1:0];
    assign tag_hash = rd_start_i[TagW+ITTAGE_ROW_W:ITTAGE_ROW_W+1]
        ^ rd_hist_i.folds[Length].tag[TagW-1:0]
        ^ {rd_hist_i.folds[Length].tag_short[TagW-2:0], 1'b0};

    always_comb begin
      rd_tag[k] = '0;
      rd_tag[k][TagW-1:0] = tag_hash;
    end

    // Build the field write
    always_comb begin
      wr_data.valid  = wr_i[k].data.valid;
      wr_data.tag    = wr_i[k].data.tag[TagW-1:0];
      wr_data.target = wr_i[k].data.target;
      wr_data.ctr    = wr_i[k].data.ctr;
      wr_data.u      = wr_i[k].data.u;
      wr_mask.valid  = wr_i[k].tag_we;
      wr_mask.tag    = {TagW{wr_i[k].tag_we}};
      wr_mask.target = {TargetW{wr_i[k].target_we}};
      wr_mask.ctr    = {ITTAGE_CTR_W{wr_i[k].ctr_we}};
      wr_mask.u      = wr_i[k].u_we;
      if (sweep_i) begin
        wr_data = '0;
        wr_mask = '1;
      end
    end

    dif_ram_1r1w #(
        .DEPTH(ITTAGE_ROWS),
        .WIDTH($bits(tagged_word_t))
    ) u_ram (
        .clk_i    (clk_i),
        .rd_en_i  (rd_en_i),
        .rd_addr_i(rd_row[k]),
        .rd_data_o(rd_data),
        .wr_en_i  (sweep_i || wr_i[k].valid),
        .wr_addr_i(sweep_i ? sweep_row_i : wr_i[k].row),
        .wr_data_i(wr_data),
        .wr_mask_i(wr_mask)
    );

    // Widen the entry and compare its tag
    always_comb begin
      p2_entry[k]               = '0;
      p2_entry[k].valid         = rd_data.valid;
      p2_entry[k].tag[TagW-1:0] = rd_data.tag;
      p2_entry[k].target        = rd_data.target;
      p2_entry[k].ctr           = rd_data.ctr;
      p2_entry[k].u             = rd_data.u;
    end

    assign hit[k] = rd_data.valid && (rd_data.tag == p2_tag_q[k][TagW-1:0]);
    assign write_valid[k] = wr_i[k].valid;

    if (TagW < ITTAGE_TAG_MAX_W) begin : gen_tag_check
      `DIF_ASSERT(
          WrTagPadded_A,
          wr_i[k].valid && wr_i[k].tag_we |-> wr_i[k].data.tag[ITTAGE_TAG_MAX_W-1:TagW] == '0,
          clk_i, rst_ni)
    end

    `DIF_ASSERT(AllocSetsValid_A, wr_i[k].valid && wr_i[k].tag_we |-> wr_i[k].data.valid, clk_i,
                rst_ni)
    `DIF_ASSERT(WrRowKnown_A, wr_i[k].valid |-> !$isunknown(wr_i[k].row), clk_i, rst_ni)
    `DIF_ASSERT_KNOWN(WrValidKnown_A, wr_i[k].valid, clk_i, rst_ni)
  end

  // Register the lookup
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p2_read_q <= 1'b0;
    end else begin
      p2_read_q <= rd_en_i;
    end
  end

  // Keep rows and tags of the last read
  // The RAMs hold their last word over cycles without a read, so the hashes that
  // go with it are held too.
  always_ff @(posedge clk_i) begin
    if (rd_en_i) begin
      p2_row_q <= rd_row;
      p2_tag_q <= rd_tag;
    end
  end

  // P2 target
  logic        [ ITTAGE_TABLES:1]                   provider;
  logic        [ ITTAGE_TABLES:1]                   alt_valid;
  itt_target_t [ ITTAGE_TABLES:1]                   alt_target;
  logic        [ ITTAGE_TABLES:1][ITTAGE_SRC_W-1:0] alt_src;
  logic        [ ITTAGE_TABLES:1]                   take_alt;
  itt_target_t [ ITTAGE_TABLES:1]                   chosen_target;
  logic        [ ITTAGE_TABLES:1][ITTAGE_SRC_W-1:0] chosen_src;
  logic                                             any_hit;
  logic                                             has_target;
  itt_target_t                                      used_target;
  logic        [ITTAGE_SRC_W-1:0]                   used;
  itt_target_t                                      tagged_target;
  logic        [ITTAGE_SRC_W-1:0]                   tagged_src;
  logic        [ITTAGE_SRC_W-1:0]                   provider_src;
  itt_entry_t                                       provider_entry;
  logic        [ITTAGE_SRC_W-1:0]                   provider_alt;
  itt_target_t                                      provider_alt_target;

  // Pick the highest hit
  always_comb begin
    logic higher;
    higher = 1'b0;
    for (int k = ITTAGE_TABLES; k >= 1; k--) begin
      provider[k] = hit[k] && !higher;
      higher = higher || hit[k];
    end
  end

  assign any_hit = |hit;

  // Find the altpred below each table
  assign alt_valid[1]  = p2_entry[0].valid;
  assign alt_target[1] = p2_entry[0].target;
  assign alt_src[1]    = ITTAGE_SRC_BASE;

  for (genvar k = 2; k <= ITTAGE_TABLES; k++) begin : gen_alt
    assign alt_valid[k]  = hit[k-1] || alt_valid[k-1];
    assign alt_target[k] = hit[k-1] ? p2_entry[k-1].target : alt_target[k-1];
    assign alt_src[k]    = hit[k-1] ? ITTAGE_SRC_W'(k - 1) : alt_src[k-1];
  end

  // Target if each table provides
  for (genvar k = 1; k <= ITTAGE_TABLES; k++) begin : gen_choice
    assign take_alt[k] = (p2_entry[k].ctr == '0) && alt_valid[k];
    assign chosen_target[k] = take_alt[k] ? alt_target[k] : p2_entry[k].target;
    assign chosen_src[k] = take_alt[k] ? alt_src[k] : ITTAGE_SRC_W'(k);
  end

  // Select by the one-hot provider
  always_comb begin
    tagged_target       = '0;
    tagged_src          = '0;
    provider_src        = '0;
    provider_entry      = p2_entry[0];
    provider_alt        = ITTAGE_SRC_BASE;
    provider_alt_target = p2_entry[0].target;
    for (int k = 1; k <= ITTAGE_TABLES; k++) begin
      tagged_target = tagged_target | ({TargetW{provider[k]}} & chosen_target[k]);
      tagged_src    = tagged_src | ({ITTAGE_SRC_W{provider[k]}} & chosen_src[k]);
      provider_src  = provider_src | ({ITTAGE_SRC_W{provider[k]}} & ITTAGE_SRC_W'(k));
      if (provider[k]) begin
        provider_alt        = alt_src[k];
        provider_alt_target = alt_target[k];
        provider_entry      = p2_entry[k];
      end
    end
  end

  // Fall back to the base entry
  assign has_target = p2_read_q && (any_hit || p2_entry[0].valid);
  assign used_target = any_hit ? tagged_target : p2_entry[0].target;
  assign used = !has_target ? ITTAGE_SRC_NONE : (any_hit ? tagged_src : ITTAGE_SRC_BASE);

  // Expand through the region table
  assign p2_valid_o = has_target;
  assign p2_target_o = {regions_i[used_target.region].high, used_target.offset, 1'b0};
  assign p2_src_o = used;

  // Drive the metadata
  assign p2_meta_o.row = p2_row_q;
  assign p2_meta_o.tag = p2_tag_q;
  assign p2_meta_o.hit = hit;
  assign p2_meta_o.provider = provider_src;
  assign p2_meta_o.base_valid = p2_entry[0].valid;
  assign p2_meta_o.provider_entry = provider_entry;
  assign p2_meta_o.provider_high = regions_i[provider_entry.target.region].high;
  assign p2_meta_o.alt = provider_alt;
  assign p2_meta_o.alt_target = provider_alt_target;
  assign p2_meta_o.used = used;
  assign p2_meta_o.used_address = has_target ? p2_target_o[VADDR_W-1:1] : '0;

  for (genvar k = 1; k <= ITTAGE_TABLES; k++) begin : gen_useful
    assign p2_meta_o.u[k] = p2_entry[k].u;
  end

  // Interface checks
  `DIF_ASSERT_KNOWN(RdEnKnown_A, rd_en_i, clk_i, rst_ni)
  `DIF_ASSERT(RdAddrKnown_A, rd_en_i |-> !$isunknown({rd_row, rd_tag}), clk_i, rst_ni)
  `DIF_ASSERT_KNOWN(SweepKnown_A, sweep_i, clk_i, rst_ni)
  `DIF_ASSERT_NEVER(SweepAndWrite_A, sweep_i && (write_valid != '0), clk_i, rst_ni)
  `DIF_ASSERT(P2Known_A, p2_read_q |-> !$isunknown({p2_valid_o, p2_src_o, p2_meta_o}), clk_i,
              rst_ni)
  `DIF_ASSERT(TargetKnown_A, p2_valid_o |-> !$isunknown(p2_target_o), clk_i, rst_ni)

  // Selection invariants
  `DIF_ASSERT(ProviderOneHot_A, p2_read_q |-> $onehot0(provider) && (any_hit == (provider != '0)),
              clk_i, rst_ni)
  `DIF_ASSERT(UsedAtOrBelowProvider_A, p2_valid_o && any_hit |-> p2_src_o <= provider_src, clk_i,
              rst_ni)
  `DIF_ASSERT(ValidMatchesSource_A, p2_valid_o == (p2_src_o != ITTAGE_SRC_NONE), clk_i, rst_ni)

  // Yield and write cases
  `DIF_COVER(ittage_yield_to_alt, p2_valid_o && any_hit && (p2_src_o != provider_src), clk_i,
             rst_ni)
  `DIF_COVER(ittage_yield_to_base, p2_valid_o && any_hit && (p2_src_o == ITTAGE_SRC_BASE), clk_i,
             rst_ni)
  `DIF_COVER(ittage_six_hits, p2_read_q && (hit == '1), clk_i, rst_ni)

endmodule
