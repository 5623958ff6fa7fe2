// Corrector unit reference model

package sc_tb_pkg;
  import dif_pkg::*;

  localparam int Tables = 4;
  localparam int Rows = 512;
  localparam int Banks = 2;
  localparam int ForwardDepth = 8;
  localparam int CounterMax = 31;
  localparam int CounterMin = -32;
  localparam int ThetaReset = 24;
  localparam int ThetaMax = 255;
  localparam int ThetaMin = 8;
  localparam int DampMax = 31;
  localparam int DampMin = -32;

  // One table write as the reference makes it
  typedef struct {
    bit valid;
    int row;
    bit we[Banks];
    int data[Banks];
  } ref_write_t;

  // Expected P2 result of one lookup
  typedef struct {
    int row[Tables];
    int ctr[Tables][Banks];
    int part[Banks];
  } ref_lookup_t;

  // Events of one training update, for the bench's counts
  typedef struct {
    int forwarded;
    int aged_out;
    int other_bank_only;
    int updated;
    int skipped;
    int theta_up;
    int theta_down;
    int theta_held_high;
    int theta_held_low;
    int second_at_moved_theta;
  } ref_events_t;

  class sc_ref;
    int table_q[Tables][Rows][Banks];
    int theta;
    int damp;

    // Writes of every table, newest last, with a running count per table
    ref_write_t recent[Tables][$];
    int write_count[Tables];
    // Write number of the newest write of each row and bank
    int last_write[Tables][Rows][Banks];

    function new();
      reset();
      for (int t = 0; t < Tables; t++) begin
        for (int r = 0; r < Rows; r++) begin
          for (int b = 0; b < Banks; b++) table_q[t][r][b] = 0;
        end
      end
    endfunction

    // Clear the training state, not the tables
    function void reset();
      theta = ThetaReset;
      damp  = 0;
      for (int t = 0; t < Tables; t++) begin
        recent[t].delete();
        write_count[t] = 0;
        for (int r = 0; r < Rows; r++) begin
          for (int b = 0; b < Banks; b++) last_write[t][r][b] = -1;
        end
      end
    endfunction

    static function int signed_value(logic [SC_CTR_W-1:0] bits);
      return int'($signed(bits));
    endfunction

    static function int start_row(logic [VADDR_W-1:0] start);
      return int'(start[9:1] ^ start[18:10]);
    endfunction

    // Row of table t: C0 takes no history, C1 to C3 the 9-bit folds of lengths 6, 12, 26
    static function int row_of(int t, logic [VADDR_W-1:0] start, hist_ckpt_t hist);
      int row = start_row(start);
      if (t > 0) row = row ^ int'(hist.folds[t-1].index_small);
      return row;
    endfunction

    function void sweep_row(int row);
      for (int t = 0; t < Tables; t++) begin
        for (int b = 0; b < Banks; b++) table_q[t][row][b] = 0;
      end
    endfunction

    function ref_lookup_t lookup(logic [VADDR_W-1:0] start, hist_ckpt_t hist);
      ref_lookup_t result;
      for (int b = 0; b < Banks; b++) result.part[b] = 0;
      for (int t = 0; t < Tables; t++) begin
        result.row[t] = row_of(t, start, hist);
        for (int b = 0; b < Banks; b++) begin
          result.ctr[t][b] = table_q[t][result.row[t]][b];
          result.part[b] += 2 * result.ctr[t][b] + 1;
        end
      end
      return result;
    endfunction

    function void apply(int t, ref_write_t write_entry);
      if (!write_entry.valid) return;
      for (int b = 0; b < Banks; b++) begin
        if (write_entry.we[b]) table_q[t][write_entry.row][b] = write_entry.data[b];
      end
    endfunction

    // Old value of a counter: the newest of the last 8 writes of the table to
    // that row and bank, else what the block read
    function int old_value(int t, int row, int bank, int read_value, ref ref_events_t events);
      int depth = recent[t].size();
      for (int i = depth - 1; i >= 0 && i >= depth - ForwardDepth; i--) begin
        if (recent[t][i].row == row && recent[t][i].we[bank]) begin
          events.forwarded++;
          return recent[t][i].data[bank];
        end
        if (recent[t][i].row == row && recent[t][i].we[1-bank]) events.other_bank_only++;
      end
      if (last_write[t][row][bank] >= 0) events.aged_out++;
      return read_value;
    endfunction

    // One committed block: returns the four table writes
    function void train(bit train_slot[Banks], bit outcome[Banks], int sum[Banks], int row[Tables],
                        int read_ctr[Tables][Banks], output ref_write_t writes[Tables],
                        ref ref_events_t events);
      bit update[Banks];
      bit any_update = 0;
      int theta_before = theta;

      for (int b = 0; b < Banks; b++) begin
        bit predicted_taken;
        bit wrong;
        bit low;
        int magnitude;
        update[b] = 0;
        if (!train_slot[b]) continue;
        predicted_taken = sum[b] >= 0;
        wrong = predicted_taken != outcome[b];
        magnitude = (sum[b] < 0) ? -sum[b] : sum[b];
        low = magnitude < theta;
        // Slot 1 sits where the theta that slot 0 left decides
        if (b == 1 && theta != theta_before && magnitude == ((theta < theta_before) ? theta : theta_before)) begin
          events.second_at_moved_theta++;
        end
        update[b] = wrong || low;
        if (update[b]) events.updated++;
        else events.skipped++;

        if (wrong) begin
          damp++;
          if (damp == DampMax) begin
            damp = 0;
            if (theta < ThetaMax) begin
              theta++;
              events.theta_up++;
            end else begin
              events.theta_held_high++;
            end
          end
        end else if (low) begin
          damp--;
          if (damp == DampMin) begin
            damp = 0;
            if (theta > ThetaMin) begin
              theta--;
              events.theta_down++;
            end else begin
              events.theta_held_low++;
            end
          end
        end
        any_update |= update[b];
      end

      for (int t = 0; t < Tables; t++) begin
        writes[t].valid = any_update;
        writes[t].row   = row[t];
        for (int b = 0; b < Banks; b++) begin
          writes[t].we[b]   = update[b];
          writes[t].data[b] = 0;
          if (update[b]) begin
            int value = old_value(t, row[t], b, read_ctr[t][b], events);
            if (outcome[b]) value = (value < CounterMax) ? value + 1 : value;
            else value = (value > CounterMin) ? value - 1 : value;
            writes[t].data[b] = value;
          end
        end
      end

      // Record the writes for later updates
      if (any_update) begin
        for (int t = 0; t < Tables; t++) begin
          recent[t].push_back(writes[t]);
          if (recent[t].size() > ForwardDepth) void'(recent[t].pop_front());
          for (int b = 0; b < Banks; b++) begin
            if (update[b]) last_write[t][row[t]][b] = write_count[t];
          end
          write_count[t]++;
        end
      end
    endfunction
  endclass

endpackage
