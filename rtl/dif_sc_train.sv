// Statistical corrector training

`include "dif_assert.svh"

module dif_sc_train
  import dif_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Committed block in T2
    input sc_train_t train_i,

    // Table writes in T3
    output sc_write_t [SC_TABLES-1:0] wr_o,

    // Threshold for P3 and for the trace
    output logic [SC_THETA_W-1:0] theta_o,
    output logic [SC_THETA_W-1:0] theta_now_o
);

  localparam logic signed [SC_CTR_W-1:0] CtrMax = {1'b0, {(SC_CTR_W - 1) {1'b1}}};
  localparam logic signed [SC_CTR_W-1:0] CtrMin = {1'b1, {(SC_CTR_W - 1) {1'b0}}};
  localparam logic signed [SC_TC_W-1:0] TcMax = {1'b0, {(SC_TC_W - 1) {1'b1}}};
  localparam logic signed [SC_TC_W-1:0] TcMin = {1'b1, {(SC_TC_W - 1) {1'b0}}};

  // Recent write of one table
  typedef struct packed {
    logic [SC_ROW_W-1:0] row;
    logic [SLOTS-1:0]    we;
    sc_row_t             data;
  } sc_forward_t;

  // Threshold and damping counter after one slot
  typedef struct packed {
    logic [SC_THETA_W-1:0] theta;
    logic [SC_TC_W-1:0]    tc;
  } sc_adapt_t;

  // Move a counter one step towards the outcome
  function automatic logic [SC_CTR_W-1:0] ctr_step(logic [SC_CTR_W-1:0] value, logic taken);
    logic signed [SC_CTR_W-1:0] ctr;
    ctr = value;
    if (taken) begin
      return (ctr == CtrMax) ? ctr : ctr + 1'b1;
    end
    return (ctr == CtrMin) ? ctr : ctr - 1'b1;
  endfunction

  // Apply one slot's outcome to theta and TC
  function automatic sc_adapt_t adapt_step(sc_adapt_t state, logic missed, logic low);
    sc_adapt_t result;
    result = state;
    if (missed) begin
      if (state.tc == TcMax - 1'b1) begin
        result.tc = '0;
        if (state.theta != SC_THETA_MAX) begin
          result.theta = state.theta + 1'b1;
        end
      end else begin
        result.tc = state.tc + 1'b1;
      end
    end else if (low) begin
      if (state.tc == TcMin + 1'b1) begin
        result.tc = '0;
        if (state.theta != SC_THETA_MIN) begin
          result.theta = state.theta - 1'b1;
        end
      end else begin
        result.tc = state.tc - 1'b1;
      end
    end
    return result;
  endfunction

  // Training state, as every earlier update left it
  sc_adapt_t adapt_q;

  // T3 registers
  sc_write_t [SC_TABLES-1:0] wr_q;

  // Writes made before the one in T3
  sc_forward_t [SC_TABLES-1:0][TRAIN_FWD_DEPTH-1:0] history_q;
  logic [SC_TABLES-1:0][TRAIN_FWD_DEPTH-1:0] history_valid_q;

  // Compare the T3 write and the history as one buffer
  sc_forward_t [SC_TABLES-1:0][TRAIN_FWD_DEPTH:0] forward;
  logic [SC_TABLES-1:0][TRAIN_FWD_DEPTH:0] forward_valid;

  // Drop the oldest history entry while T3 holds a write of the table, to keep
  // the compare at the last 8 writes.
  always_comb begin
    for (int unsigned table_index = 0; table_index < SC_TABLES; table_index++) begin
      forward_valid[table_index][0] = wr_q[table_index].valid;
      forward[table_index][0].row   = wr_q[table_index].row;
      forward[table_index][0].we    = wr_q[table_index].we;
      forward[table_index][0].data  = wr_q[table_index].data;
      for (int unsigned depth = 1; depth <= TRAIN_FWD_DEPTH; depth++) begin
        forward[table_index][depth]       = history_q[table_index][depth-1];
        forward_valid[table_index][depth] = history_valid_q[table_index][depth-1];
      end
      forward_valid[table_index][TRAIN_FWD_DEPTH] =
          history_valid_q[table_index][TRAIN_FWD_DEPTH-1] && !wr_q[table_index].valid;
    end
  end

  // Forward the newest write of each table, row and bank
  sc_row_t [SC_TABLES-1:0] ctr_read;
  logic [SC_TABLES-1:0][SLOTS-1:0] forwarded;

  always_comb begin
    for (int unsigned table_index = 0; table_index < SC_TABLES; table_index++) begin
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        ctr_read[table_index][slot]  = train_i.meta.ctr[table_index][slot];
        forwarded[table_index][slot] = 1'b0;
        for (int depth = TRAIN_FWD_DEPTH; depth >= 0; depth--) begin
          if (forward_valid[table_index][depth] && forward[table_index][depth].we[slot] &&
              (forward[table_index][depth].row == train_i.meta.row[table_index])) begin
            ctr_read[table_index][slot]  = forward[table_index][depth].data[slot];
            forwarded[table_index][slot] = 1'b1;
          end
        end
      end
    end
  end

  // Judge each slot's sum
  logic [SLOTS-1:0][SC_SUM_W-1:0] sums;
  logic [SLOTS-1:0] wrong;

  assign sums = train_i.sum;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_judge
    assign wrong[slot] = sums[slot][SC_SUM_W-1] == train_i.outcome[slot];
  end

  // Compare the sums with theta and its neighbours
  // Slot 1 compares with the theta that slot 0 leaves. The three values that
  // slot 0 can leave come straight from the register, so all compares run in
  // parallel with slot 0's update and slot 1 only selects one.
  localparam int unsigned Choices = 3;
  localparam int unsigned WideW = SC_SUM_W + 1;

  logic [Choices-1:0][SC_THETA_W:0] theta_choice;
  logic [  SLOTS-1:0][ Choices-1:0] below_choice;

  assign theta_choice[0] = {1'b0, adapt_q.theta} - 1'b1;
  assign theta_choice[1] = {1'b0, adapt_q.theta};
  assign theta_choice[2] = {1'b0, adapt_q.theta} + 1'b1;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_compare
    logic signed [WideW-1:0] sum_wide;

    assign sum_wide = WideW'($signed(sums[slot]));

    for (genvar choice = 0; choice < Choices; choice++) begin : gen_choice
      logic signed [WideW-1:0] bound;

      assign bound = WideW'(theta_choice[choice]);
      assign below_choice[slot][choice] = (sum_wide < bound) && (sum_wide > -bound);
    end
  end

  // Adapt theta for slot 0, then for slot 1 with what slot 0 left
  sc_adapt_t [SLOTS:0] adapt;
  logic [SLOTS-1:0] trained;
  logic [SLOTS-1:0] below_theta;
  logic [SLOTS-1:0] update;
  logic first_raises;
  logic first_lowers;

  assign adapt[0] = adapt_q;
  assign trained = {SLOTS{train_i.valid}} & train_i.train;

  assign below_theta[0] = below_choice[0][1];
  assign first_raises = adapt[1].theta != adapt_q.theta && wrong[0];
  assign first_lowers = adapt[1].theta != adapt_q.theta && !wrong[0];
  assign below_theta[1] = first_raises ? below_choice[1][2] :
      first_lowers ? below_choice[1][0] : below_choice[1][1];

  for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_adapt
    assign update[slot] = trained[slot] && (wrong[slot] || below_theta[slot]);
    assign adapt[slot+1] = trained[slot] ? adapt_step(
        adapt[slot], wrong[slot], below_theta[slot]
    ) : adapt[slot];
  end

  // Build one write per table
  // Data is formed for both banks whatever the enables, which keeps the sums
  // off the data path.
  sc_write_t [SC_TABLES-1:0] wr_d;

  always_comb begin
    for (int unsigned table_index = 0; table_index < SC_TABLES; table_index++) begin
      wr_d[table_index].valid = update != '0;
      wr_d[table_index].row   = train_i.meta.row[table_index];
      wr_d[table_index].we    = update;
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        wr_d[table_index].data[slot] = ctr_step(ctr_read[table_index][slot], train_i.outcome[slot]);
      end
    end
  end

  // Update theta and TC in T2, so the next commit sees the change
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adapt_q.theta <= SC_THETA_RESET;
      adapt_q.tc    <= '0;
    end else begin
      adapt_q <= adapt[SLOTS];
    end
  end

  // Register the writes in T3
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_q <= '0;
    end else begin
      wr_q <= wr_d;
    end
  end

  // Shift each table's history when its T3 write is made
  for (genvar table_index = 0; table_index < SC_TABLES; table_index++) begin : g_history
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

  // Delay theta for the trace and for P3
  // The register that the trace reports changes with the table writes, in the
  // cycle after T2. P3 takes it two cycles later, when the first block that
  // sees the writes reaches P3.
  logic [SC_THETA_W-1:0] theta_now_q;
  logic [SC_THETA_W-1:0] theta_p2_q;
  logic [SC_THETA_W-1:0] theta_p3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      theta_now_q <= SC_THETA_RESET;
      theta_p2_q  <= SC_THETA_RESET;
      theta_p3_q  <= SC_THETA_RESET;
    end else begin
      theta_now_q <= adapt_q.theta;
      theta_p2_q  <= theta_now_q;
      theta_p3_q  <= theta_p2_q;
    end
  end

  assign wr_o        = wr_q;
  assign theta_o     = theta_p3_q;
  assign theta_now_o = theta_now_q;

  // Assertions
  logic [SC_THETA_W-1:0] theta_change;

  // Count a step of -1 as 0, no change as 1 and a step of +1 as 2
  assign theta_change = adapt[SLOTS].theta - adapt_q.theta + 1'b1;

  `DIF_ASSERT_KNOWN(TrainValidKnown_A, train_i.valid, clk_i, rst_ni)
  `DIF_ASSERT(TrainKnown_A, train_i.valid |-> !$isunknown({train_i.train, train_i.outcome}), clk_i,
              rst_ni)
  `DIF_ASSERT(TrainedSumKnown_A, train_i.valid && (train_i.train != '0) |-> !$isunknown
                                 ({train_i.sum, train_i.meta}), clk_i, rst_ni)
  `DIF_ASSERT(ThetaInRange_A, adapt_q.theta >= SC_THETA_MIN, clk_i, rst_ni)
  `DIF_ASSERT(TcNeverAtLimit_A, (adapt_q.tc != TcMax) && (adapt_q.tc != TcMin), clk_i, rst_ni)
  `DIF_ASSERT(ThetaMovesByOne_A, theta_change <= SC_THETA_W'(2), clk_i, rst_ni)
  `DIF_ASSERT(WriteAllTables_A,
              (wr_q[0].valid == wr_q[SC_TABLES-1].valid) && (wr_q[0].we == wr_q[SC_TABLES-1].we),
              clk_i, rst_ni)
  `DIF_ASSERT(ThetaOutFollows_A, theta_o == $past(theta_now_o, 2), clk_i, rst_ni)

  // Threshold and forwarding cases
  `DIF_COVER(sc_theta_up, adapt[SLOTS].theta > adapt_q.theta, clk_i, rst_ni)
  `DIF_COVER(sc_theta_down, adapt[SLOTS].theta < adapt_q.theta, clk_i, rst_ni)
  `DIF_COVER(sc_forward_from_t3,
             train_i.valid && forward_valid[0][0] && (forward[0][0].row == train_i.meta.row[0]),
             clk_i, rst_ni)
  `DIF_COVER(sc_forward_any, forwarded != '0, clk_i, rst_ni)

endmodule
