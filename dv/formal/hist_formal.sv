// History proof harness

module hist_formal
  import dif_pkg::*;
#(
    parameter int unsigned Slots = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                             repair_i,
    input logic         [$clog2(Slots)-1:0] repair_slot_i,
    input hist_update_t                     repair_update_i,
    input logic                             p1_fire_i,
    input hist_update_t                     p1_update_i,
    input logic                             store_i,
    input logic         [$clog2(Slots)-1:0] store_slot_i
);

  typedef logic [GHIST_PTR_W-1:0] ptr_t;

  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned MaxLength = hist_length(HIST_LENGTHS - 1);
  localparam int unsigned Room = GHIST_BITS - MaxLength;
  localparam int unsigned DistW = $clog2(Room + 5);
  localparam int unsigned FoldMaxW = (TAGE_ROW_W > TAGE_TAG_MAX_W) ? TAGE_ROW_W : TAGE_TAG_MAX_W;

  typedef logic [MaxLength-1:0] history_t;
  typedef logic [FoldMaxW-1:0] fold_word_t;

  // Design under proof
  hist_ckpt_t repair_ckpt;
  hist_ckpt_t ckpt;

  dif_hist u_hist (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .repair_i       (repair_i),
      .repair_ckpt_i  (repair_ckpt),
      .repair_update_i(repair_update_i),
      .p1_fire_i      (p1_fire_i),
      .p1_update_i    (p1_update_i),
      .ckpt_o         (ckpt)
  );

  // Fold of the newest bits, straight from the definition
  function automatic fold_word_t true_fold(history_t history, int unsigned length,
                                           int unsigned width);
    fold_word_t result;
    result = '0;
    for (int unsigned j = 0; j < MaxLength; j++) begin
      if (j < length) begin
        result[j%width] = result[j%width] ^ history[j];
      end
    end
    return result;
  endfunction

  // Add the bits of one update, older first
  function automatic history_t add_history(history_t history, hist_update_t update);
    history_t result;
    result = history;
    if (update.count != 2'd0) result = {result[MaxLength-2:0], update.bits[0]};
    if (update.count == 2'd2) result = {result[MaxLength-2:0], update.bits[1]};
    return result;
  endfunction

  function automatic logic [PHIST_W-1:0] add_path(logic [PHIST_W-1:0] path, hist_update_t update);
    return update.taken ? {path[PHIST_W-3:0], update.path_bits} : path;
  endfunction

  // True history, head and path
  history_t                              true_q;
  ptr_t                                  head_q;
  logic       [PHIST_W-1:0]              path_q;

  // Stored checkpoints with their true history and the bits added since
  logic       [  Slots-1:0]              stored_q;
  hist_ckpt_t [  Slots-1:0]              saved_q;
  history_t   [  Slots-1:0]              saved_true_q;
  ptr_t       [  Slots-1:0]              saved_head_q;
  logic       [  Slots-1:0][PHIST_W-1:0] saved_path_q;
  logic       [  Slots-1:0][  DistW-1:0] dist_q;

  assign repair_ckpt = saved_q[repair_slot_i];

  // State before the P1 block, after any repair
  history_t               base_true;
  ptr_t                   base_head;
  logic     [PHIST_W-1:0] base_path;
  logic     [        1:0] p1_count;
  logic     [        1:0] repair_count;

  assign repair_count = repair_update_i.count;
  assign p1_count = p1_fire_i ? p1_update_i.count : 2'd0;
  assign base_true = repair_i ? add_history(saved_true_q[repair_slot_i], repair_update_i) : true_q;
  assign base_head = repair_i ? saved_head_q[repair_slot_i] + ptr_t'(repair_count) : head_q;
  assign base_path = repair_i ? add_path(saved_path_q[repair_slot_i], repair_update_i) : path_q;

  // Distance of every stored checkpoint after this cycle, and whether it stays usable
  logic [Slots-1:0][DistW+1:0] next_dist;
  logic [Slots-1:0]            next_stored;

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      if (repair_i) begin
        next_dist[slot] = (DistW + 2)'(dist_q[slot]) - (DistW + 2)'(dist_q[repair_slot_i]) +
            (DistW + 2)'(repair_count) + (DistW + 2)'(p1_count);
        next_stored[slot] = stored_q[slot] && (dist_q[slot] >= dist_q[repair_slot_i]);
      end else begin
        next_dist[slot]   = (DistW + 2)'(dist_q[slot]) + (DistW + 2)'(p1_count);
        next_stored[slot] = stored_q[slot];
      end
      if (next_dist[slot] > (DistW + 2)'(Room)) begin
        next_stored[slot] = 1'b0;
      end
    end
  end

  // Update the shadow and store checkpoints
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      true_q   <= '0;
      head_q   <= '0;
      path_q   <= '0;
      stored_q <= '0;
    end else begin
      true_q <= p1_fire_i ? add_history(base_true, p1_update_i) : base_true;
      head_q <= base_head + ptr_t'(p1_count);
      path_q <= p1_fire_i ? add_path(base_path, p1_update_i) : base_path;
      for (int slot = 0; slot < Slots; slot++) begin
        stored_q[slot] <= next_stored[slot];
        dist_q[slot]   <= DistW'(next_dist[slot]);
        if (store_i && (store_slot_i == SlotW'(slot))) begin
          stored_q[slot]     <= 1'b1;
          saved_q[slot]      <= ckpt;
          saved_true_q[slot] <= base_true;
          saved_head_q[slot] <= base_head;
          saved_path_q[slot] <= base_path;
          dist_q[slot]       <= DistW'(p1_count);
        end
      end
    end
  end

  // Start from reset
  logic started_q = 1'b0;

  always @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // Repair only from a checkpoint that the design produced, with at most two bits
  always_comb begin
    if (!started_q) begin
      ResetFirst_M : assume (!rst_ni);
    end
    if (repair_i) begin
      RepairStored_M : assume (stored_q[repair_slot_i]);
      RepairCount_M : assume (repair_update_i.count <= 2'd2);
    end
    if (p1_fire_i) begin
      P1Count_M : assume (p1_update_i.count <= 2'd2);
    end
  end

  // The checkpoint and the registers follow the true history
  for (genvar i = 0; i < HIST_LENGTHS; i++) begin : gen_length
    localparam int unsigned Length = hist_length(i);
    localparam int unsigned TagW = tage_tag_w(i);

    always_comb begin
      if (rst_ni) begin
        CkptIndex_A :
        assert (fold_word_t'(ckpt.folds[i].index) == true_fold(base_true, Length, TAGE_ROW_W));
        CkptTag_A : assert (fold_word_t'(ckpt.folds[i].tag) == true_fold(base_true, Length, TagW));
        CkptTagShort_A :
        assert (fold_word_t'(ckpt.folds[i].tag_short) == true_fold(base_true, Length, TagW - 1));
        FoldIndex_A :
        assert (fold_word_t'(u_hist.folds_q[i].index) == true_fold(true_q, Length, TAGE_ROW_W));
        FoldTag_A : assert (fold_word_t'(u_hist.folds_q[i].tag) == true_fold(true_q, Length, TagW));
        FoldTagShort_A :
        assert (fold_word_t'(u_hist.folds_q[i].tag_short) == true_fold(true_q, Length, TagW - 1));
      end
    end

    for (genvar m = 0; m < LEAVE_BITS; m++) begin : gen_leave
      always_comb begin
        if (rst_ni) begin
          CkptLeave_A : assert (ckpt.leave[i][m] == base_true[Length-1-m]);
        end
      end
    end

    for (genvar slot = 0; slot < Slots; slot++) begin : gen_slot
      always_comb begin
        if (rst_ni && stored_q[slot]) begin
          SavedIndex_A :
          assert (fold_word_t'(saved_q[slot].folds[i].index) == true_fold(
              saved_true_q[slot], Length, TAGE_ROW_W
          ));
          SavedTag_A :
          assert (fold_word_t'(saved_q[slot].folds[i].tag) == true_fold(
              saved_true_q[slot], Length, TagW
          ));
          SavedTagShort_A :
          assert (fold_word_t'(saved_q[slot].folds[i].tag_short) == true_fold(
              saved_true_q[slot], Length, TagW - 1
          ));
        end
      end

      for (genvar m = 0; m < LEAVE_BITS; m++) begin : gen_leave
        always_comb begin
          if (rst_ni && stored_q[slot]) begin
            SavedLeave_A : assert (saved_q[slot].leave[i][m] == saved_true_q[slot][Length-1-m]);
          end
        end
      end
    end
  end

  // Head, path and the buffer behind the head
  always_comb begin
    if (rst_ni) begin
      CkptHead_A : assert (ckpt.head == base_head);
      CkptPath_A : assert (ckpt.path == base_path);
      Head_A : assert (u_hist.head_q == head_q);
      Path_A : assert (u_hist.path_q == path_q);
    end
  end

  for (genvar j = 0; j < MaxLength; j++) begin : gen_buffer
    always_comb begin
      if (rst_ni) begin
        Buffer_A : assert (u_hist.ghist_q[head_q-ptr_t'(j+1)] == true_q[j]);
      end
    end
  end

  // Every stored checkpoint and the buffer behind its head
  for (genvar slot = 0; slot < Slots; slot++) begin : gen_saved
    always_comb begin
      if (rst_ni && stored_q[slot]) begin
        SavedHead_A : assert (saved_q[slot].head == saved_head_q[slot]);
        SavedPath_A : assert (saved_q[slot].path == saved_path_q[slot]);
        SavedDist_A :
        assert ((dist_q[slot] <= DistW'(Room)) &&
                              (head_q == saved_head_q[slot] + ptr_t'(dist_q[slot])));
      end
    end

    for (genvar j = 0; j < MaxLength; j++) begin : gen_buffer
      always_comb begin
        if (rst_ni && stored_q[slot]) begin
          SavedBuffer_A :
          assert (u_hist.ghist_q[saved_head_q[slot]-ptr_t'(j+1)] == saved_true_q[slot][j]);
        end
      end
    end
  end

  // Reach the cases that make the proof meaningful
  always_comb begin
    if (rst_ni) begin
      RepairTwoThenTwo_C : cover (repair_i && (repair_count == 2'd2) && (p1_count == 2'd2));
      RepairAcrossWrap_C :
      cover (repair_i && (head_q < saved_head_q[repair_slot_i]) && (dist_q[repair_slot_i] > 4));
      RepairAtRoom_C : cover (repair_i && (dist_q[repair_slot_i] == DistW'(Room)));
      RepairWithTwoStored_C :
      cover (repair_i && stored_q[0] && stored_q[1] && (dist_q[0] != dist_q[1]));
      RepairAtHead_C : cover (repair_i && (dist_q[repair_slot_i] == '0) && (head_q != '0));
    end
  end

endmodule
