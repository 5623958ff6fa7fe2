// Loop tracker properties

`include "dif_assert.svh"

module loop_props
  import dif_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic          [SLOTS-1:0][LOOP_KEY_W-1:0] p3_key_i,
    input loop_hit_t     [SLOTS-1:0]                 p3_hit_i,
    input logic          [SLOTS-1:0]                 p3_valid_o,
    input logic          [SLOTS-1:0]                 p3_dir_o,
    input logic                                      p3_fire_i,
    input loop_outcome_t [SLOTS-1:0]                 p3_outcome_i,
    input loop_ckpt_t                                ckpt_o,
    input logic                                      repair_i,
    input loop_ckpt_t                                repair_ckpt_i,
    input loop_outcome_t [SLOTS-1:0]                 repair_outcome_i,
    input loop_ckpt_t                                trackers_q
);

  `include "loop_trackers.svh"
  typedef logic [$bits(loop_ckpt_t)-1:0] key_t;

  localparam longint unsigned KeepFires = 65536;
  localparam int unsigned PruneAt = 16384;

  // Key a checkpoint by its value, with the fields of invalid trackers cleared
  function automatic key_t key_of(loop_ckpt_t ckpt);
    loop_ckpt_t key;
    key = ckpt;
    for (int unsigned t = 0; t < LOOP_TRACKERS; t++) begin
      if (!key.trk[t].valid) key.trk[t] = '0;
    end
    return key_t'(key);
  endfunction

  // Checkpoints given at P3 fires, with the number of the newest fire that gave each
  longint unsigned recorded[key_t];
  longint unsigned fires = 0;
  longint unsigned cycles = 0;
  longint unsigned repairs = 0;
  longint unsigned repairs_applied = 0;
  longint unsigned decisions = 0;

  // Drop the records that no live block can still hold
  function automatic void prune();
    key_t key;
    key_t stale[$];
    if (recorded.first(key)) begin
      do begin if (fires - recorded[key] > KeepFires) stale.push_back(key);
          end while (recorded.next(key));
    end
    foreach (stale[i]) recorded.delete(stale[i]);
  endfunction

  // Trackers that this cycle's update must give, from the trackers as they are
  loop_ckpt_t     next_q;
  logic           check_q;
  logic           known_q;
  loop_ckpt_t     expected_q;
  loop_ckpt_t     repaired;
  loop_decision_t decision;

  assign repaired = trackers_after_repair(repair_ckpt_i, repair_outcome_i);
  assign decision = loop_decide(trackers_q, p3_key_i, p3_hit_i);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q  <= '0;
      check_q <= 1'b0;
      known_q <= 1'b0;
      recorded.delete();
    end else begin
      cycles <= cycles + 1;

      // Record the checkpoint of the P3 block
      if (p3_fire_i) begin
        fires = fires + 1;
        recorded[key_of(ckpt_o)] = fires;
        if (recorded.num() > PruneAt) prune();
      end

      // Keep the trackers that a repair of this cycle must give
      check_q    <= repair_i;
      known_q    <= repair_i && recorded.exists(key_of(repair_ckpt_i));
      expected_q <= repaired;
      if (repair_i) begin
        repairs <= repairs + 1;
        if (!trackers_same(repaired, repair_ckpt_i)) repairs_applied <= repairs_applied + 1;
      end
      if (p3_valid_o != '0) decisions <= decisions + 1;

      if (repair_i) begin
        next_q <= repaired;
      end else if (p3_fire_i) begin
        next_q <= trackers_after_p3(trackers_q, p3_hit_i, p3_outcome_i);
      end else begin
        next_q <= trackers_q;
      end
    end
  end

  // Repairs restore a recorded checkpoint with the corrected outcomes applied
  `DIF_ASSERT_NEVER(RepairWithP3_A, repair_i && p3_fire_i, clk_i, rst_ni)
  `DIF_ASSERT(RepairCkptRecorded_A, check_q |-> known_q, clk_i, rst_ni)
  `DIF_ASSERT(RepairedTrackers_A, check_q |-> trackers_same(trackers_q, expected_q), clk_i, rst_ni)

  // Every update follows the rules, and the checkpoint is the state before this cycle's update.
  // Each cycle is checked from the unit's own trackers, so one fault is reported once.
  `DIF_ASSERT(TrackersFollow_A, trackers_same(trackers_q, next_q), clk_i, rst_ni)
  `DIF_ASSERT(CkptMatches_A, trackers_same(ckpt_o, trackers_q), clk_i, rst_ni)
  `DIF_ASSERT(KeysDistinct_A, keys_distinct(trackers_q), clk_i, rst_ni)

  // P3 decisions come from the trackers and the registered lookups alone
  `DIF_ASSERT(P3Valid_A, p3_valid_o == decision.valid, clk_i, rst_ni)
  `DIF_ASSERT(P3Dir_A, (p3_dir_o & decision.valid) == (decision.dir & decision.valid), clk_i,
              rst_ni)

  `DIF_COVER(LoopRepairApplied_C, repair_i && !trackers_same(repaired, repair_ckpt_i), clk_i,
             rst_ni)

  final begin
    $display("loop_props: %0d cycles, %0d P3 checkpoints recorded, %0d loop decisions in %m",
             cycles, fires, decisions);
    $display("loop_props: %0d repairs checked, %0d with an outcome applied", repairs,
             repairs_applied);
  end

endmodule

`default_nettype none
bind dif_loop_pred loop_props u_loop_props (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .p3_key_i        (p3_key_i),
    .p3_hit_i        (p3_hit_i),
    .p3_valid_o      (p3_valid_o),
    .p3_dir_o        (p3_dir_o),
    .p3_fire_i       (p3_fire_i),
    .p3_outcome_i    (p3_outcome_i),
    .ckpt_o          (ckpt_o),
    .repair_i        (repair_i),
    .repair_ckpt_i   (repair_ckpt_i),
    .repair_outcome_i(repair_outcome_i),
    .trackers_q      (trackers_q)
);
`default_nettype wire
