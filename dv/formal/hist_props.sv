// History manager properties

`include "dif_assert.svh"

module hist_props
  import dif_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                            repair_i,
    input hist_ckpt_t                      repair_ckpt_i,
    input hist_update_t                    repair_update_i,
    input logic                            p1_fire_i,
    input hist_update_t                    p1_update_i,
    input hist_ckpt_t                      ckpt_o,
    input logic         [  GHIST_BITS-1:0] ghist_q,
    input logic         [ GHIST_PTR_W-1:0] head_q,
    input logic         [     PHIST_W-1:0] path_q,
    input hist_fold_t   [HIST_LENGTHS-1:0] folds_q
);

  typedef logic [GHIST_PTR_W-1:0] ptr_t;

  localparam int unsigned MaxLength = hist_length(HIST_LENGTHS - 1);
  localparam int unsigned FoldMaxW = (TAGE_ROW_W > TAGE_TAG_MAX_W) ? TAGE_ROW_W : TAGE_TAG_MAX_W;

  // Newest bits first, padded so that a chunk read never runs past the end
  typedef logic [MaxLength+FoldMaxW-1:0] history_t;
  typedef logic [FoldMaxW-1:0] fold_word_t;

  // Newest bits before a head
  function automatic history_t history_before(logic [GHIST_BITS-1:0] ghist, ptr_t head);
    history_t history;
    history = '0;
    for (int unsigned j = 0; j < MaxLength; j++) begin
      history[j] = ghist[head-ptr_t'(j+1)];
    end
    return history;
  endfunction

  // Fold of the newest length bits into width bits, a width-bit chunk at a time
  function automatic fold_word_t true_fold(history_t history, int unsigned length,
                                           int unsigned width);
    history_t   rest;
    fold_word_t mask;
    fold_word_t result;
    rest   = history & ((history_t'(1) << length) - history_t'(1));
    mask   = fold_word_t'((1 << width) - 1);
    result = '0;
    for (int unsigned first = 0; first < length; first += width) begin
      result = result ^ (rest[first+:FoldMaxW] & mask);
    end
    return result;
  endfunction

  function automatic hist_fold_t folds_of(history_t history, int unsigned i);
    hist_fold_t folds;
    folds.index     = TAGE_ROW_W'(true_fold(history, hist_length(i), TAGE_ROW_W));
    folds.tag       = TAGE_TAG_MAX_W'(true_fold(history, hist_length(i), tage_tag_w(i)));
    folds.tag_short = (TAGE_TAG_MAX_W - 1)'(true_fold(history, hist_length(i), tage_tag_w(i) - 1));
    folds.index_small = SMALL_ROW_W'(true_fold(history, hist_length(i), SMALL_ROW_W));
    return folds;
  endfunction

  // Compute the folds of the buffer behind the head, and behind the repaired head
  history_t history;
  history_t repair_history;
  history_t repaired_history;
  hist_fold_t [HIST_LENGTHS-1:0] buffer_folds;
  hist_fold_t [HIST_LENGTHS-1:0] repair_folds;
  hist_fold_t [HIST_LENGTHS-1:0] repaired_folds;

  always_comb begin
    history = history_before(ghist_q, head_q);
    for (int unsigned i = 0; i < HIST_LENGTHS; i++) begin
      buffer_folds[i] = folds_of(history, i);
    end
  end

  always_comb begin
    repair_history   = '0;
    repaired_history = '0;
    repair_folds     = '0;
    repaired_folds   = '0;
    if (repair_i) begin
      repair_history   = history_before(ghist_q, repair_ckpt_i.head);
      repaired_history = repair_history;
      for (int unsigned m = 0; m < 2; m++) begin
        if (2'(m) < repair_update_i.count) begin
          repaired_history = {repaired_history[MaxLength+FoldMaxW-2:0], repair_update_i.bits[m]};
        end
      end
      for (int unsigned i = 0; i < HIST_LENGTHS; i++) begin
        repair_folds[i]   = folds_of(repair_history, i);
        repaired_folds[i] = folds_of(repaired_history, i);
      end
    end
  end

  // Leaving bits read from the buffer at the checkpoint's head
  logic [HIST_LENGTHS-1:0][LEAVE_BITS-1:0] buffer_leave;

  always_comb begin
    for (int unsigned i = 0; i < HIST_LENGTHS; i++) begin
      for (int unsigned m = 0; m < LEAVE_BITS; m++) begin
        buffer_leave[i][m] = ghist_q[ckpt_o.head-ptr_t'(hist_length(i))+ptr_t'(m)];
      end
    end
  end

  // Expected head, path and newest bits after this cycle
  logic               expect_q;
  ptr_t               expect_head_q;
  logic [PHIST_W-1:0] expect_path_q;
  logic [        1:0] expect_count_q;
  logic [        1:0] expect_bits_q;
  logic [        1:0] p1_count;

  assign p1_count = p1_fire_i ? p1_update_i.count : 2'd0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_q       <= 1'b0;
      expect_head_q  <= '0;
      expect_path_q  <= '0;
      expect_count_q <= '0;
      expect_bits_q  <= '0;
    end else begin
      expect_q <= 1'b1;
      expect_head_q <= ckpt_o.head + ptr_t'(p1_count);
      expect_path_q  <= (p1_fire_i && p1_update_i.taken) ?
          {ckpt_o.path[PHIST_W-3:0], p1_update_i.path_bits} : ckpt_o.path;
      expect_count_q <= p1_count;
      expect_bits_q <= p1_update_i.bits;
    end
  end

  // Registers and checkpoint against the buffer
  `DIF_ASSERT(FoldsMatchBuffer_A, folds_q == buffer_folds, clk_i, rst_ni)
  `DIF_ASSERT(LeaveMatchesBuffer_A, ckpt_o.leave == buffer_leave, clk_i, rst_ni)
  `DIF_ASSERT(
      CkptIsRegisters_A,
      !repair_i |-> (ckpt_o.head == head_q) && (ckpt_o.path == path_q) && (ckpt_o.folds == folds_q),
      clk_i, rst_ni)

  // Repair from a checkpoint that still matches the buffer
  `DIF_ASSERT(RepairCkptMatchesBuffer_A, repair_i |-> repair_ckpt_i.folds == repair_folds, clk_i,
              rst_ni)
  `DIF_ASSERT(RepairedFolds_A, repair_i |-> ckpt_o.folds == repaired_folds, clk_i, rst_ni)
  `DIF_ASSERT(RepairedHead_A,
              repair_i |-> ckpt_o.head == repair_ckpt_i.head + ptr_t'(repair_update_i.count),
              clk_i, rst_ni)
  `DIF_ASSERT(
      RepairedPath_A,
      repair_i |-> ckpt_o.path == (repair_update_i.taken ? {repair_ckpt_i.path[PHIST_W-3:0], repair_update_i.path_bits} : repair_ckpt_i.path),
      clk_i, rst_ni)

  // Head, path and newest bits follow the P1 block
  `DIF_ASSERT(HeadFollows_A, expect_q |-> head_q == expect_head_q, clk_i, rst_ni)
  `DIF_ASSERT(PathFollows_A, expect_q |-> path_q == expect_path_q, clk_i, rst_ni)
  `DIF_ASSERT(
      NewestBits_A,
      expect_q && (expect_count_q != 2'd0) |-> history[expect_count_q-2'd1] == expect_bits_q[0],
      clk_i, rst_ni)
  `DIF_ASSERT(NewestTwoBits_A,
              expect_q && (expect_count_q == 2'd2) |-> history[0] == expect_bits_q[1], clk_i,
              rst_ni)

  `DIF_COVER(RepairWithBits_C, repair_i && (repair_update_i.count == 2'd2), clk_i, rst_ni)

  // Report what the checks saw
  longint cycles = 0;
  longint repairs = 0;
  longint added = 0;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      cycles  <= cycles + 1;
      repairs <= repairs + longint'(repair_i);
      added   <= added + longint'(p1_count);
    end
  end

  final begin
    $display("hist_props: %0d cycles, %0d repairs and %0d added bits checked in %m", cycles,
             repairs, added);
  end

endmodule

bind dif_hist hist_props u_hist_props (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .repair_i       (repair_i),
    .repair_ckpt_i  (repair_ckpt_i),
    .repair_update_i(repair_update_i),
    .p1_fire_i      (p1_fire_i),
    .p1_update_i    (p1_update_i),
    .ckpt_o         (ckpt_o),
    .ghist_q        (ghist_q),
    .head_q         (head_q),
    .path_q         (path_q),
    .folds_q        (folds_q)
);
