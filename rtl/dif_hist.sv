// History manager

`include "dif_assert.svh"

module dif_hist
  import dif_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Repair from the checkpoint of the block that the winner named
    input logic         repair_i,
    input hist_ckpt_t   repair_ckpt_i,
    input hist_update_t repair_update_i,

    // History added by the block in P1
    input logic         p1_fire_i,
    input hist_update_t p1_update_i,

    // State before the P1 block's own update
    output hist_ckpt_t ckpt_o
);

  typedef logic [GHIST_PTR_W-1:0] ptr_t;

  localparam int unsigned FoldMaxW = (TAGE_ROW_W > TAGE_TAG_MAX_W) ? TAGE_ROW_W : TAGE_TAG_MAX_W;
  localparam int unsigned ShortW = TAGE_TAG_MAX_W - 1;
  localparam int unsigned MaxBits = 2;
  localparam int unsigned WriteSpan = 2 * MaxBits;
  localparam int unsigned GroupShift = $clog2(LEAVE_BITS);
  localparam int unsigned PairShift = GroupShift + 1;
  localparam int unsigned Pairs = GHIST_BITS / (2 * LEAVE_BITS);
  localparam int unsigned PairIdxW = GHIST_PTR_W - PairShift;

  typedef logic [FoldMaxW-1:0] fold_word_t;

  // Add one bit to a fold of the given width, dropping the leaving bit at out_pos
  function automatic fold_word_t fold_add(fold_word_t fold, int unsigned width,
                                          int unsigned out_pos, logic bit_in, logic bit_out);
    fold_word_t mask;
    fold_word_t result;
    mask   = fold_word_t'((1 << width) - 1);
    result = ((fold << 1) | (fold >> (width - 1))) & mask;
    result = result ^ fold_word_t'(bit_in) ^ (fold_word_t'(bit_out) << out_pos);
    return result;
  endfunction

  // Add one bit to the row, tag, shortened tag and small row folds of one length
  function automatic hist_fold_t fold_add_all(
      hist_fold_t fold, int unsigned tag_w, int unsigned index_out, int unsigned tag_out,
      int unsigned short_out, int unsigned small_out, logic bit_in, logic bit_out);
    hist_fold_t result;
    fold_word_t small_in;
    result.index =
        TAGE_ROW_W'(fold_add(fold_word_t'(fold.index), TAGE_ROW_W, index_out, bit_in, bit_out));
    result.tag = TAGE_TAG_MAX_W'(fold_add(fold_word_t'(fold.tag), tag_w, tag_out, bit_in, bit_out));
    result.tag_short =
        ShortW'(fold_add(fold_word_t'(fold.tag_short), tag_w - 1, short_out, bit_in, bit_out));
    small_in = fold_word_t'(fold.index_small);
    result.index_small = SMALL_ROW_W'(fold_add(small_in, SMALL_ROW_W, small_out, bit_in, bit_out));
    return result;
  endfunction

  // Read LEAVE_BITS consecutive buffer bits from first onward, after = first + LEAVE_BITS.
  // The buffer is read as even and odd groups of LEAVE_BITS bits, each with a narrow tree,
  // which costs about as much as a single one-bit read of the whole buffer. Only the pair
  // number of after is used.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [LEAVE_BITS-1:0] read_window(logic [GHIST_BITS-1:0] ghist, ptr_t first,
                                                        ptr_t after);
    logic [Pairs-1:0][1:0][LEAVE_BITS-1:0] groups;
    logic [PairIdxW-1:0] even_idx;
    logic [PairIdxW-1:0] odd_idx;
    logic [LEAVE_BITS-1:0] even_group;
    logic [LEAVE_BITS-1:0] odd_group;
    logic [2*LEAVE_BITS-1:0] both;
    groups     = ghist;
    even_idx   = after[GHIST_PTR_W-1:PairShift];
    odd_idx    = first[GHIST_PTR_W-1:PairShift];
    even_group = groups[even_idx][0];
    odd_group  = groups[odd_idx][1];
    both       = first[GroupShift] ? {even_group, odd_group} : {odd_group, even_group};
    return both[{1'b0, first[GroupShift-1:0]}+:LEAVE_BITS];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // History state
  logic [GHIST_BITS-1:0] ghist_q;
  logic [GHIST_BITS-1:0] ghist_d;
  ptr_t head_q;
  ptr_t head_d;
  logic [PHIST_W-1:0] path_q;
  logic [PHIST_W-1:0] path_d;
  hist_fold_t [HIST_LENGTHS-1:0] folds_q;
  hist_fold_t [HIST_LENGTHS-1:0] folds_d;

  logic [1:0] repair_count;
  logic [1:0] p1_count;

  assign repair_count = repair_update_i.count;
  assign p1_count     = p1_fire_i ? p1_update_i.count : 2'd0;

  // Head and path after the repair
  ptr_t repaired_head;
  logic [PHIST_W-1:0] repaired_path;

  assign repaired_head = repair_ckpt_i.head + ptr_t'(repair_count);
  assign repaired_path = repair_update_i.taken ?
      {repair_ckpt_i.path[PHIST_W-3:0], repair_update_i.path_bits} : repair_ckpt_i.path;

  assign ckpt_o.head = repair_i ? repaired_head : head_q;
  assign ckpt_o.path = repair_i ? repaired_path : path_q;

  // Head and path after the P1 block
  assign head_d = ckpt_o.head + ptr_t'(p1_count);
  assign path_d = (p1_fire_i && p1_update_i.taken) ?
      {ckpt_o.path[PHIST_W-3:0], p1_update_i.path_bits} : ckpt_o.path;

  // Folds and leaving bits of every length
  for (genvar i = 0; i < HIST_LENGTHS; i++) begin : gen_length
    localparam int unsigned Length = hist_length(i);
    localparam int unsigned TagW = tage_tag_w(i);
    localparam int unsigned IndexOut = Length % TAGE_ROW_W;
    localparam int unsigned TagOut = Length % TagW;
    localparam int unsigned ShortOut = Length % (TagW - 1);
    localparam int unsigned SmallOut = Length % SMALL_ROW_W;
    localparam ptr_t HeadFirst = ptr_t'(GHIST_BITS - Length);
    localparam ptr_t HeadAfter = ptr_t'(GHIST_BITS - Length + LEAVE_BITS);
    localparam int unsigned RepairFirst = (GHIST_BITS - Length + LEAVE_BITS) % GHIST_BITS;

    logic [LEAVE_BITS-1:0] head_window;
    // Only the two bits past the checkpoint's own leaving bits are used
    /* verilator lint_off UNUSEDSIGNAL */
    logic [LEAVE_BITS-1:0] repair_window;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [LEAVE_BITS+MaxBits-1:0] repair_leave;
    logic [LEAVE_BITS-1:0] checkpoint_leave;
    logic [MaxBits-1:0] p1_leave;
    hist_fold_t repaired_fold;
    hist_fold_t p1_fold;

    // Read the buffer at the registered head
    assign head_window = read_window(ghist_q, head_q + HeadFirst, head_q + HeadAfter);

    // Read the two bits past the checkpoint's leaving bits at the repaired head, from a copy
    // of the buffer rotated by the constant offset so that no adder precedes the tree. Only
    // ckpt_o.leave uses them, so the RAM-derived head never reaches the folds.
    logic [GHIST_BITS-1:0] repair_view;

    assign repair_view = GHIST_BITS'({ghist_q, ghist_q} >> RepairFirst);
    assign repair_window = read_window(
        repair_view, repair_ckpt_i.head, repair_ckpt_i.head + ptr_t'(LEAVE_BITS)
    );
    assign repair_leave = {repair_window[MaxBits-1:0], repair_ckpt_i.leave[i]};
    assign checkpoint_leave = repair_count[1] ? repair_leave[LEAVE_BITS+1:2] :
        repair_count[0] ? repair_leave[LEAVE_BITS:1] : repair_leave[LEAVE_BITS-1:0];

    // Apply the corrected bits of the named block with its stored leaving bits
    always_comb begin
      repaired_fold = repair_ckpt_i.folds[i];
      for (int unsigned m = 0; m < MaxBits; m++) begin
        if (2'(m) < repair_count) begin
          repaired_fold = fold_add_all(
            repaired_fold,
            TagW,
            IndexOut,
            TagOut,
            ShortOut,
            SmallOut,
            repair_update_i.bits[m],
            repair_ckpt_i.leave[i][m]
          );
        end
      end
    end

    assign ckpt_o.folds[i] = repair_i ? repaired_fold : folds_q[i];
    assign ckpt_o.leave[i] = repair_i ? checkpoint_leave : head_window;

    // Take the P1 block's leaving bits from the checkpoint in a repair cycle
    always_comb begin
      if (!repair_i) begin
        p1_leave = head_window[MaxBits-1:0];
      end else if (repair_count[1]) begin
        p1_leave = repair_ckpt_i.leave[i][MaxBits+1:2];
      end else if (repair_count[0]) begin
        p1_leave = repair_ckpt_i.leave[i][MaxBits:1];
      end else begin
        p1_leave = repair_ckpt_i.leave[i][MaxBits-1:0];
      end
    end

    // Apply the P1 block's bits
    always_comb begin
      p1_fold = ckpt_o.folds[i];
      for (int unsigned m = 0; m < MaxBits; m++) begin
        if (2'(m) < p1_count) begin
          p1_fold = fold_add_all(p1_fold, TagW, IndexOut, TagOut, ShortOut, SmallOut,
                                 p1_update_i.bits[m], p1_leave[m]);
        end
      end
    end

    assign folds_d[i] = p1_fold;
  end

  // Bits written after the write base, the repaired bits first and then the P1 bits
  ptr_t write_base;
  logic [1:0] first_count;
  logic [WriteSpan-1:0] write_en;
  logic [WriteSpan-1:0] write_bit;
  logic [GHIST_BITS-1:0] base_select;

  assign write_base  = repair_i ? repair_ckpt_i.head : head_q;
  assign first_count = repair_i ? repair_count : 2'd0;

  always_comb begin
    for (int unsigned offset = 0; offset < WriteSpan; offset++) begin
      write_en[offset]  = 1'b0;
      write_bit[offset] = 1'b0;
      if (offset < 32'(first_count)) begin
        write_en[offset]  = 1'b1;
        write_bit[offset] = repair_update_i.bits[offset%MaxBits];
      end else if (offset < 32'(first_count) + 32'(p1_count)) begin
        write_en[offset]  = 1'b1;
        write_bit[offset] = p1_update_i.bits[(offset-32'(first_count))%MaxBits];
      end
    end
  end

  // Decode the write base once and rotate the select for each offset
  logic [GHIST_BITS-1:0] write_mask;
  logic [GHIST_BITS-1:0] write_data;

  assign base_select = GHIST_BITS'(1) << write_base;

  always_comb begin
    write_mask = '0;
    write_data = '0;
    for (int unsigned offset = 0; offset < WriteSpan; offset++) begin
      if (write_en[offset]) begin
        write_mask = write_mask | ((base_select << offset) | (base_select >> (GHIST_BITS - offset)));
        write_data = write_data | ({GHIST_BITS{write_bit[offset]}} &
            ((base_select << offset) | (base_select >> (GHIST_BITS - offset))));
      end
    end
  end

  assign ghist_d = (ghist_q & ~write_mask) | write_data;

  // State registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ghist_q <= '0;
      head_q  <= '0;
      path_q  <= '0;
      folds_q <= '0;
    end else begin
      ghist_q <= ghist_d;
      head_q  <= head_d;
      path_q  <= path_d;
      folds_q <= folds_d;
    end
  end

  // Assertions
  `DIF_ASSERT_INIT(ShortestLength_A, hist_length(0) >= LEAVE_BITS + MaxBits)
  `DIF_ASSERT_INIT(BufferGroups_A, GHIST_BITS % (2 * LEAVE_BITS) == 0)
  `DIF_ASSERT_INIT(BufferWraps_A, (1 << GHIST_PTR_W) == GHIST_BITS)
  `DIF_ASSERT_INIT(SmallFoldFits_A, SMALL_ROW_W <= FoldMaxW)
  `DIF_ASSERT(RepairCount_A, repair_i |-> repair_update_i.count <= 2'd2, clk_i, rst_ni)
  `DIF_ASSERT(P1Count_A, p1_fire_i |-> p1_update_i.count <= 2'd2, clk_i, rst_ni)
  `DIF_ASSERT_KNOWN(ControlKnown_A, {repair_i, p1_fire_i}, clk_i, rst_ni)
  `DIF_ASSERT(RepairKnown_A, repair_i |-> !$isunknown({repair_ckpt_i, repair_update_i}), clk_i,
              rst_ni)
  `DIF_ASSERT(P1Known_A, p1_fire_i |-> !$isunknown(p1_update_i), clk_i, rst_ni)
  `DIF_ASSERT_KNOWN(CkptKnown_A, ckpt_o, clk_i, rst_ni)
  `DIF_COVER(RepairThenTwoBits_C, repair_i && (repair_count == 2'd2) && (p1_count == 2'd2), clk_i,
             rst_ni)

endmodule
