// Loop tracker repair proof harness

module loop_formal
  import dif_pkg::*;
#(
    parameter  int unsigned Records = 2,
    localparam int unsigned RecordW = (Records > 1) ? $clog2(Records) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [SLOTS-1:0]                 p2_cond_i,
    input logic [SLOTS-1:0][LOOP_KEY_W-1:0] p2_key_i,

    input logic          [SLOTS-1:0][LOOP_KEY_W-1:0] p3_key_i,
    input loop_hit_t     [SLOTS-1:0]                 p3_hit_i,
    input logic                                      p3_fire_i,
    input loop_outcome_t [SLOTS-1:0]                 p3_outcome_i,

    input logic                        repair_i,
    input logic          [RecordW-1:0] repair_record_i,
    input loop_outcome_t [  SLOTS-1:0] repair_outcome_i,

    input loop_train_t train_i,

    input logic               record_i,
    input logic [RecordW-1:0] record_slot_i
);

  `include "loop_trackers.svh"

  // Design under proof
  loop_hit_t  [SLOTS-1:0] p2_hit;
  logic       [SLOTS-1:0] p3_valid;
  logic       [SLOTS-1:0] p3_dir;
  loop_ckpt_t             ckpt;
  loop_ckpt_t             repair_ckpt;

  dif_loop_pred u_loop (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .p2_cond_i       (p2_cond_i),
      .p2_key_i        (p2_key_i),
      .p2_hit_o        (p2_hit),
      .p3_key_i        (p3_key_i),
      .p3_hit_i        (p3_hit_i),
      .p3_valid_o      (p3_valid),
      .p3_dir_o        (p3_dir),
      .p3_fire_i       (p3_fire_i),
      .p3_outcome_i    (p3_outcome_i),
      .ckpt_o          (ckpt),
      .repair_i        (repair_i),
      .repair_ckpt_i   (repair_ckpt),
      .repair_outcome_i(repair_outcome_i),
      .train_i         (train_i)
  );

  loop_ckpt_t trackers;

  assign trackers = u_loop.trackers_q;

  // Record checkpoints that ckpt_o gives at P3 fires, as the FTQ would
  logic       [Records-1:0] recorded_q;
  loop_ckpt_t [Records-1:0] record_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recorded_q <= '0;
    end else if (p3_fire_i && record_i) begin
      recorded_q[record_slot_i] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (p3_fire_i && record_i) begin
      record_q[record_slot_i] <= ckpt;
    end
  end

  assign repair_ckpt = record_q[repair_record_i];

  // Shadow of the trackers, moved by the rules alone
  loop_ckpt_t model_q;
  loop_ckpt_t model_d;
  loop_ckpt_t repaired;

  assign repaired = trackers_after_repair(repair_ckpt, repair_outcome_i);

  always_comb begin
    model_d = model_q;
    if (repair_i) begin
      model_d = repaired;
    end else if (p3_fire_i) begin
      model_d = trackers_after_p3(model_q, p3_hit_i, p3_outcome_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_q <= '0;
    end else begin
      model_q <= model_d;
    end
  end

  // Keep the expected trackers of a repair for the next cycle
  logic       check_q;
  loop_ckpt_t expected_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_q <= 1'b0;
    end else begin
      check_q <= repair_i;
    end
  end

  always_ff @(posedge clk_i) begin
    expected_q <= repaired;
  end

  // Start from reset
  logic started_q = 1'b0;

  always @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // Prediction side obligations
  always_comb begin
    if (!started_q) begin
      ResetFirst_M : assume (!rst_ni);
    end
    if (rst_ni) begin
      RepairNotP3_M : assume (!(repair_i && p3_fire_i));
      if (repair_i) begin
        RepairRecorded_M : assume (recorded_q[repair_record_i]);
      end
      if (p3_fire_i && p3_outcome_i[0].valid && p3_outcome_i[1].valid) begin
        OutcomeKeys_M : assume (p3_outcome_i[0].key != p3_outcome_i[1].key);
      end
      if (repair_i && repair_outcome_i[0].valid && repair_outcome_i[1].valid) begin
        RepairKeys_M : assume (repair_outcome_i[0].key != repair_outcome_i[1].key);
      end
    end
  end

  // Trackers, checkpoints and repairs
  loop_decision_t decision;

  assign decision = loop_decide(trackers, p3_key_i, p3_hit_i);

  always_comb begin
    if (rst_ni) begin
      TrackersMatch_A : assert (trackers_same(trackers, model_q));
      CkptMatches_A : assert (trackers_same(ckpt, trackers));
      KeysDistinct_A : assert (keys_distinct(trackers));
      if (check_q) begin
        RepairedTrackers_A : assert (trackers_same(trackers, expected_q));
      end
      P3Valid_A : assert (p3_valid == decision.valid);
    end
  end

  for (genvar s = 0; s < SLOTS; s++) begin : gen_slot
    always_comb begin
      if (rst_ni && p3_fire_i && p3_outcome_i[s].valid) begin
        OutcomeHit_M : assume (p3_hit_i[s].hit && (p3_outcome_i[s].key == p3_key_i[s]));
      end
      if (rst_ni && decision.valid[s]) begin
        P3Dir_A : assert (p3_dir[s] == decision.dir[s]);
      end
    end
  end

  for (genvar r = 0; r < Records; r++) begin : gen_record
    always_comb begin
      if (rst_ni && recorded_q[r]) begin
        RecordDistinct_A : assert (keys_distinct(record_q[r]));
      end
    end
  end

  // Reach the cases that make the proof meaningful
  loop_ckpt_t restored;

  assign restored = record_q[repair_record_i];

  always_comb begin
    if (rst_ni) begin
      RepairCounts_C :
      cover (repair_i && repair_outcome_i[0].valid && (tracker_match(
          restored, repair_outcome_i[0].key
      ) != '0) && !trackers_same(
          repaired, restored
      ));
      RepairNoTracker_C :
      cover (repair_i && repair_outcome_i[0].valid && (tracker_match(
          restored, repair_outcome_i[0].key
      ) == '0) && (restored.trk[restored.ptr].valid));
      RepairBothSlots_C :
      cover (repair_i && (tracker_match(
          restored, repair_outcome_i[0].key
      ) != '0) && (tracker_match(
          restored, repair_outcome_i[1].key
      ) != '0) && repair_outcome_i[0].valid && repair_outcome_i[1].valid && !trackers_same(
          restored, trackers
      ));
      RepairFull_C :
      cover (check_q && (expected_q.trk[0].valid && expected_q.trk[1].valid &&
                         expected_q.trk[2].valid && expected_q.trk[3].valid));
      P3Replace_C :
      cover (p3_fire_i && p3_outcome_i[1].valid && (trackers.ptr == 2'd3) &&
                           trackers.trk[3].valid && (tracker_match(
          trackers, p3_outcome_i[1].key
      ) == '0) && p3_hit_i[1].confident);
      P3NoAlloc_C :
      cover (p3_fire_i && p3_outcome_i[0].valid && !p3_hit_i[0].confident && (tracker_match(
          trackers, p3_outcome_i[0].key
      ) == '0));
      LoopExit_C : cover (p3_valid[0] && (p3_dir[0] != p3_hit_i[0].dir));
      LoopIterate_C : cover (p3_valid[1] && (p3_dir[1] == p3_hit_i[1].dir));
    end
  end

endmodule
