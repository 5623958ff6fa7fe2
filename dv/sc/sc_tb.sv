// Corrector unit testbench

module sc_tb;
  import dif_pkg::*;
  import sc_tb_pkg::*;

  localparam int Contexts = 12;
  localparam int ReportLimit = 20;
  localparam int ProgressStep = 5000;

  // Traffic modes
  typedef enum int {
    MODE_RANDOM,
    MODE_WRONG,
    MODE_RIGHT_LOW
  } mode_e;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Table ports
  logic                        rd_en;
  logic       [   VADDR_W-1:0] rd_start;
  hist_ckpt_t                  rd_hist;
  sc_part_t                    p2_part;
  sc_meta_t                    p2_meta;
  logic                        sweep;
  logic       [  SC_ROW_W-1:0] sweep_row;

  // Training ports
  sc_train_t                   train;
  sc_write_t  [ SC_TABLES-1:0] wr;
  logic       [SC_THETA_W-1:0] theta;
  logic       [SC_THETA_W-1:0] theta_now;

  dif_sc u_sc (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .rd_en_i    (rd_en),
      .rd_start_i (rd_start),
      .rd_hist_i  (rd_hist),
      .p2_part_o  (p2_part),
      .p2_meta_o  (p2_meta),
      .wr_i       (wr),
      .sweep_i    (sweep),
      .sweep_row_i(sweep_row)
  );

  dif_sc_train u_sc_train (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .train_i    (train),
      .wr_o       (wr),
      .theta_o    (theta),
      .theta_now_o(theta_now)
  );

  sc_ref model;

  // Lookups that repeat, so that writes meet reads and each other
  logic [VADDR_W-1:0] context_start[Contexts];
  hist_ckpt_t context_hist[Contexts];

  // Lookup in flight to P2, and its expected result
  bit pending;
  ref_lookup_t expected;
  // A recent lookup result, for training with real prediction-time values
  bit have_recent;
  sc_meta_t recent_meta;

  // Expected writes of the update in T2 last cycle
  bit write_due;
  ref_write_t expected_writes[Tables];

  // theta after each cycle's update, newest first
  int theta_after[5];

  string test_name;
  int unsigned seed;
  int unsigned cycles;
  int unsigned cycle;
  int unsigned errors;
  int unsigned checks;
  mode_e mode;

  // Event counts
  ref_events_t events;
  int unsigned trains;
  int unsigned reads;
  int unsigned real_meta_trains;
  int unsigned read_meets_write;
  int unsigned theta_max_seen;
  int unsigned theta_min_seen;
  int unsigned first_cycle_checks;
  int unsigned resets_checked;

  function automatic void fail(string text);
    errors++;
    if (errors <= ReportLimit) $display("ERROR: sc_tb cycle %0d: %s", cycle, text);
    else if (errors == ReportLimit + 1) $display("ERROR: sc_tb: further failures counted only");
  endfunction

  function automatic void check_int(string what, int seen, int wanted);
    checks++;
    if (seen != wanted) fail($sformatf("%s %0d, expected %0d", what, seen, wanted));
  endfunction

  function automatic logic [VADDR_W-1:0] random_address();
    return VADDR_W'({$urandom(), $urandom()});
  endfunction

  function automatic hist_ckpt_t random_hist();
    logic [$bits(hist_ckpt_t)-1:0] bits = '0;
    for (int unsigned i = 0; i < $bits(hist_ckpt_t); i += 32) begin
      bits = (bits << 32) | $bits(hist_ckpt_t)'($urandom());
    end
    return hist_ckpt_t'(bits);
  endfunction

  function automatic int random_int(int low, int high);
    return low + int'($urandom_range(high - low));
  endfunction

  // TAGE term 8 * T of a random provider, tagged or T0
  function automatic int random_tage_term();
    if ($urandom_range(3) == 0) return 8 * (2 * random_int(0, 3) - 3);
    return 8 * (2 * random_int(-4, 3) + 1);
  endfunction

  // Compare the P2 outputs with the reference
  function automatic void check_p2();
    if (!pending) return;
    for (int t = 0; t < Tables; t++) begin
      check_int($sformatf("row of C%0d", t), int'(p2_meta.row[t]), expected.row[t]);
      for (int b = 0; b < Banks; b++) begin
        check_int($sformatf("counter of C%0d bank %0d", t, b), sc_ref::signed_value(
                  p2_meta.ctr[t][b]), expected.ctr[t][b]);
      end
    end
    for (int b = 0; b < Banks; b++) begin
      check_int($sformatf("partial sum of bank %0d", b), int'($signed(p2_part[b])),
                expected.part[b]);
    end
  endfunction

  // Compare the registered writes with the reference
  function automatic void check_writes();
    for (int t = 0; t < Tables; t++) begin
      bit valid = write_due && expected_writes[t].valid;
      check_int($sformatf("write valid of C%0d", t), int'(wr[t].valid), int'(valid));
      if (!valid || !wr[t].valid) continue;
      check_int($sformatf("write row of C%0d", t), int'(wr[t].row), expected_writes[t].row);
      for (int b = 0; b < Banks; b++) begin
        check_int($sformatf("write enable of C%0d bank %0d", t, b), int'(wr[t].we[b]),
                  int'(expected_writes[t].we[b]));
        if (expected_writes[t].we[b] && wr[t].we[b]) begin
          check_int($sformatf("write data of C%0d bank %0d", t, b), sc_ref::signed_value(
                    wr[t].data[b]), expected_writes[t].data[b]);
        end
      end
    end
  endfunction

  // The trace sees a change two cycles after T2, and P3 four cycles after it
  function automatic void check_theta();
    check_int("theta_now", int'(theta_now), theta_after[1]);
    check_int("theta", int'(theta), theta_after[3]);
  endfunction

  // Drive idle inputs
  task automatic drive_idle();
    rd_en = 1'b0;
    rd_start = random_address();
    rd_hist = random_hist();
    sweep = 1'b0;
    sweep_row = '0;
    train = '0;
  endtask

  // Build a training input for the current mode
  task automatic drive_train();
    int index;
    int row[Tables];
    int read_ctr[Tables][Banks];
    bit train_slot[Banks];
    bit outcome[Banks];
    int sum[Banks];
    ref_write_t writes[Tables];
    logic [SLOTS-1:0][SC_SUM_W-1:0] sums;

    index = $urandom_range(Contexts - 1);
    train.valid = 1'b1;

    // Take the values of a real lookup now and then, else stale ones
    if (have_recent && $urandom_range(3) == 0) begin
      train.meta = recent_meta;
      real_meta_trains++;
    end else begin
      for (int t = 0; t < Tables; t++) begin
        train.meta.row[t] = SC_ROW_W'(sc_ref::row_of(t, context_start[index], context_hist[index]));
        for (int b = 0; b < Banks; b++) begin
          if ($urandom_range(1) == 0) begin
            train.meta.ctr[t][b] = SC_CTR_W'(model.table_q[t][train.meta.row[t]][b]);
          end else begin
            train.meta.ctr[t][b] = SC_CTR_W'($urandom());
          end
        end
      end
    end

    for (int b = 0; b < Banks; b++) begin
      int part = 0;
      for (int t = 0; t < Tables; t++) begin
        part += 2 * sc_ref::signed_value(train.meta.ctr[t][b]) + 1;
      end
      train_slot[b] = (mode == MODE_WRONG) || ($urandom_range(4) != 0);
      outcome[b] = 1'($urandom_range(1));
      case (mode)
        MODE_WRONG: begin
          sum[b] = outcome[b] ? -random_int(1, 308) : random_int(0, 308);
        end
        MODE_RIGHT_LOW: begin
          int limit = model.theta - 2;
          sum[b] = outcome[b] ? random_int(0, limit) : -random_int(1, limit);
          if (b == 1 && $urandom_range(3) == 0) begin
            sum[b] = outcome[b] ? model.theta - 1 : -(model.theta - 1);
          end
        end
        default: begin
          if ($urandom_range(3) == 0) sum[b] = random_int(-308, 308);
          else sum[b] = part + random_tage_term();
          // Put the sum next to theta now and then
          if ($urandom_range(7) == 0) begin
            sum[b] = model.theta + random_int(-1, 1);
            if ($urandom_range(1) == 0) sum[b] = -sum[b];
          end
        end
      endcase
      train.train[b] = train_slot[b];
      train.outcome[b] = outcome[b];
      sums[b] = SC_SUM_W'(sum[b]);
    end
    train.sum = sums;

    for (int t = 0; t < Tables; t++) begin
      row[t] = int'(train.meta.row[t]);
      for (int b = 0; b < Banks; b++) begin
        read_ctr[t][b] = sc_ref::signed_value(train.meta.ctr[t][b]);
      end
    end
    model.train(train_slot, outcome, sum, row, read_ctr, writes, events);
    expected_writes = writes;
    write_due = 1'b1;
    trains++;
  endtask

  // Shift the record of theta by one cycle
  task automatic record_theta();
    for (int i = 4; i > 0; i--) theta_after[i] = theta_after[i-1];
    theta_after[0] = model.theta;
    if (model.theta > int'(theta_max_seen)) theta_max_seen = model.theta;
    if (model.theta < int'(theta_min_seen)) theta_min_seen = model.theta;
  endtask

  // Apply the writes that the tables take at this edge
  task automatic apply_writes();
    if (write_due) begin
      for (int t = 0; t < Tables; t++) model.apply(t, expected_writes[t]);
    end
  endtask

  // Sweep every row
  task automatic run_sweep();
    $display("sc_tb: cycle %0d, sweep of %0d rows", cycle, Rows);
    for (int row = 0; row < Rows; row++) begin
      @(negedge clk);
      cycle++;
      drive_idle();
      sweep = 1'b1;
      sweep_row = SC_ROW_W'(row);
      #1;
      check_p2();
      check_writes();
      check_theta();
      @(posedge clk);
      pending   = 1'b0;
      write_due = 1'b0;
      model.sweep_row(row);
      record_theta();
    end
  endtask

  // One cycle of traffic
  task automatic traffic_cycle(bit force_read = 1'b0, bit force_train = 1'b0,
                               bit release_reset = 1'b0);
    bit read;
    bit do_train;
    int index;

    @(negedge clk);
    cycle++;
    drive_idle();
    if (release_reset) rst_n = 1'b1;

    read  = force_read || ($urandom_range(7) != 0);
    index = $urandom_range(Contexts - 1);
    rd_en = read;
    if ($urandom_range(15) == 0) begin
      rd_start = random_address();
      rd_hist  = random_hist();
    end else begin
      rd_start = context_start[index];
      rd_hist  = context_hist[index];
    end

    #1;
    check_p2();
    check_writes();
    check_theta();

    // Keep a P2 result for training later
    if (pending && $urandom_range(1) == 0) begin
      recent_meta = p2_meta;
      have_recent = 1'b1;
    end

    if (read && write_due && expected_writes[0].valid && expected_writes[0].row == sc_ref::row_of(
            0, rd_start, rd_hist
        )) begin
      read_meets_write++;
    end

    // Writes of this cycle land after the read, so sample the lookup first
    pending = read;
    if (read) begin
      expected = model.lookup(rd_start, rd_hist);
      reads++;
    end
    apply_writes();
    write_due = 1'b0;

    do_train  = force_train || (mode != MODE_RANDOM) || ($urandom_range(9) < 7);
    if (do_train) drive_train();
    @(posedge clk);
    record_theta();
  endtask

  // One cycle with idle inputs
  task automatic idle_cycle();
    @(negedge clk);
    cycle++;
    drive_idle();
    #1;
    check_p2();
    check_writes();
    check_theta();
    @(posedge clk);
    pending = 1'b0;
    apply_writes();
    write_due = 1'b0;
    record_theta();
  endtask

  // Reset in mid-traffic, then read and train in the first cycle after it
  task automatic reset_in_traffic();
    $display("sc_tb: cycle %0d, reset in traffic", cycle);
    @(negedge clk);
    cycle++;
    drive_idle();
    rst_n = 1'b0;
    #1;

    // The write due in this cycle is lost with the reset
    write_due = 1'b0;
    pending   = 1'b0;
    model.reset();
    for (int i = 0; i < 5; i++) theta_after[i] = ThetaReset;
    check_writes();
    check_theta();
    repeat (3) begin
      @(negedge clk);
      cycle++;
      #1;
      check_writes();
      check_theta();
    end
    resets_checked++;
    first_cycle_checks = checks;
    traffic_cycle(1'b1, 1'b1, 1'b1);
    traffic_cycle(1'b1, 1'b1);
    first_cycle_checks = checks - first_cycle_checks;
    idle_cycle();
  endtask

  task automatic run_phase(mode_e phase_mode, int unsigned length);
    mode = phase_mode;
    $display("sc_tb: cycle %0d, %0d cycles of %s traffic, theta %0d", cycle, length,
             phase_mode.name(), model.theta);
    repeat (length) begin
      traffic_cycle();
      if (cycle % ProgressStep == 0) begin
        $display("sc_tb: cycle %0d, %0d checks, %0d errors, theta %0d", cycle, checks, errors,
                 model.theta);
      end
    end
  endtask

  initial begin
    int unsigned random_cycles;
    seed = 1;
    test_name = "sc_unit";
    cycles = 24000;
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("CYCLES=%d", cycles));
    process::self().srandom(seed);
    $display("sc_tb: test %s seed %0d, %0d cycles", test_name, seed, cycles);

    model = new();
    for (int i = 0; i < Contexts; i++) begin
      context_start[i] = random_address();
      context_hist[i]  = random_hist();
    end
    for (int i = 0; i < 5; i++) theta_after[i] = ThetaReset;
    theta_max_seen = ThetaReset;
    theta_min_seen = ThetaReset;
    mode = MODE_RANDOM;

    // Reset and sweep
    rst_n = 1'b0;
    drive_idle();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    run_sweep();

    // Random traffic, theta to its top and bottom, then a reset and more traffic
    random_cycles = (cycles > 19400) ? (cycles - 19400) / 2 : 1000;
    run_phase(MODE_RANDOM, random_cycles);
    run_phase(MODE_WRONG, 4200);
    run_phase(MODE_RANDOM, 500);
    run_phase(MODE_RIGHT_LOW, 6000);
    run_phase(MODE_RANDOM, 500);
    reset_in_traffic();
    run_sweep();
    run_phase(MODE_RANDOM, random_cycles);
    run_phase(MODE_WRONG, 400);
    run_phase(MODE_RIGHT_LOW, 400);

    // Drain the last update
    mode = MODE_RANDOM;
    repeat (5) idle_cycle();

    $display("sc_tb: %0d reads, %0d updates, %0d with values of a real lookup", reads, trains,
             real_meta_trains);
    $display("sc_tb: slots updated %0d, slots left alone %0d", events.updated, events.skipped);
    $display("sc_tb: counters forwarded %0d, written more than 8 writes back %0d",
             events.forwarded, events.aged_out);
    $display("sc_tb: row matches that wrote only the other bank %0d", events.other_bank_only);
    $display("sc_tb: theta up %0d, down %0d, held at 255 %0d, held at 8 %0d, range %0d to %0d",
             events.theta_up, events.theta_down, events.theta_held_high, events.theta_held_low,
             theta_min_seen, theta_max_seen);
    $display("sc_tb: slot 1 sums decided by the theta that slot 0 left %0d",
             events.second_at_moved_theta);
    $display("sc_tb: reads of a row written in the same cycle %0d, checks after reset %0d",
             read_meets_write, first_cycle_checks);

    // Fail a run that missed a case it is meant to reach
    if (events.forwarded == 0) fail("no counter was forwarded");
    if (events.aged_out == 0) fail("no counter missed a write older than 8");
    if (events.other_bank_only == 0) fail("no row match wrote only the other bank");
    if (events.skipped == 0) fail("no trained slot was left alone");
    if (events.theta_held_high == 0) fail("theta never held at 255");
    if (events.theta_held_low == 0) fail("theta never held at 8");
    if (real_meta_trains == 0) fail("no update used a real lookup");
    if (events.second_at_moved_theta == 0) fail("no slot 1 sum met the theta that slot 0 left");
    if (read_meets_write == 0) fail("no read met a write of its row");
    if (resets_checked == 0 || first_cycle_checks == 0) fail("no reset in traffic");

    $display("sc_tb: %0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("TEST PASSED %s seed %0d", test_name, seed);
    else $display("TEST FAILED %s seed %0d (%0d errors)", test_name, seed, errors);
    $finish;
  end

endmodule
