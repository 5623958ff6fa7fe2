// Two-port RAM wrapper checker

module ram_1r1w_check #(
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned WIDTH  = 64,
    parameter int unsigned STREAM = 0
) (
    input  logic clk_i,
    output logic done_o
);
  import ram_tb_pkg::*;

  localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int COLD_CYCLES = 1_000;
  localparam int LONG_HOLD = 100;

  typedef enum int {
    MODE_RANDOM,
    MODE_STREAM,
    MODE_HOLD,
    MODE_COLLIDE,
    MODE_FOLLOW
  } mode_e;

  logic             rd_en;
  logic [   AW-1:0] rd_addr;
  logic [WIDTH-1:0] rd_data;
  logic             wr_en;
  logic [   AW-1:0] wr_addr;
  logic [WIDTH-1:0] wr_data;
  logic [WIDTH-1:0] wr_mask;

  dif_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk_i    (clk_i),
      .rd_en_i  (rd_en),
      .rd_addr_i(rd_addr),
      .rd_data_o(rd_data),
      .wr_en_i  (wr_en),
      .wr_addr_i(wr_addr),
      .wr_data_i(wr_data),
      .wr_mask_i(wr_mask)
  );

  // Reference contents, with the bits that were ever written
  bit          [WIDTH-1:0] value       [DEPTH];
  bit          [WIDTH-1:0] known       [DEPTH];

  // Word on the data output
  bit          [WIDTH-1:0] held_value;
  bit          [WIDTH-1:0] held_known;
  bit                      held_valid;
  int unsigned             held_address;
  int unsigned             hold_cycles;

  ram_random               rng;
  string                   test;
  string                   path;
  int unsigned             seed;
  int unsigned             cycle;
  int unsigned             errors;
  int unsigned             checks;
  int unsigned             full_checks;
  int unsigned             reads;
  int unsigned             writes;
  int unsigned             same_address;
  int unsigned             neighbour_rows;
  int unsigned             read_after_write;
  int unsigned             write_held;
  int unsigned             long_holds;
  int unsigned             longest_hold;
  int unsigned             back_to_back;
  int unsigned             last_entry;
  int unsigned             readback_words;
  bit                      last_read;
  bit                      last_write;
  int unsigned             last_write_address;
  int unsigned             hot          [4];
  mode_e                   mode;
  int unsigned             mode_left;

  function automatic bit [WIDTH-1:0] random_word();
    bit [WIDTH-1:0] word;
    word = '0;
    for (int chunk = 0; chunk < (WIDTH + 63) / 64; chunk++) word = WIDTH'({word, rng.next()});
    case (rng.below(10))
      0: word = '0;
      1: word = '1;
      default: ;
    endcase
    return word;
  endfunction

  function automatic bit [WIDTH-1:0] random_mask();
    bit [WIDTH-1:0] mask;
    int unsigned low;
    int unsigned high;
    case (rng.below(20))
      0, 1, 2, 3, 4: mask = '1;
      5, 6: mask = '0;
      7, 8: begin
        mask = '0;
        mask[rng.below(WIDTH)] = 1'b1;
      end
      9, 10, 11, 12: begin
        low  = rng.below(WIDTH);
        high = rng.range(low, WIDTH - 1);
        mask = '0;
        for (int bit_index = low; bit_index <= high; bit_index++) mask[bit_index] = 1'b1;
      end
      default: mask = random_word();
    endcase
    return mask;
  endfunction

  // Pick an address near the given one, in the same group of 64 rows where it can
  function automatic int unsigned neighbour(int unsigned address);
    int unsigned other;
    case (rng.below(3))
      0: other = address ^ (1 << rng.below(6));
      1: other = address + 1;
      default: other = address - 1;
    endcase
    if (other >= DEPTH || other == address) other = (address == 0) ? DEPTH - 1 : address - 1;
    return other;
  endfunction

  // Pick an address, weighted towards the ends, the hot set and the given base
  function automatic int unsigned pick_address(int unsigned base);
    case (rng.below(10))
      0, 1, 2: return rng.below(DEPTH);
      3, 4: return DEPTH - 1 - rng.below(DEPTH < 8 ? DEPTH : 8);
      5: return rng.below(DEPTH < 8 ? DEPTH : 8);
      6, 7: return neighbour(base);
      default: return hot[rng.below(4)];
    endcase
  endfunction

  function automatic bit same_group(int unsigned first, int unsigned second);
    return first != second && (first >> 6) == (second >> 6);
  endfunction

  function automatic void report(int unsigned address);
    errors++;
    total_errors++;
    if (errors <= REPORT_LIMIT)
      $display(
          "ERROR ram: dif_ram_1r1w %0dx%0d seed %0d cycle %0d address %0d expected %s seen %h",
          DEPTH,
          WIDTH,
          seed,
          cycle,
          address,
          show_word(
              2048'(held_value), 2048'(held_known), WIDTH
          ),
          rd_data
      );
  endfunction

  // Compare the data output with the held word, on the bits ever written
  function automatic void check();
    logic [WIDTH-1:0] difference;
    if (!held_valid || held_known == '0) return;
    difference = (rd_data ^ held_value) & held_known;
    checks++;
    total_checks++;
    if (held_known == '1) begin
      full_checks++;
      total_full_checks++;
    end
    if (difference !== '0) report(held_address);
  endfunction

  // Drive one cycle, follow it in the reference and check the output after the edge
  task automatic apply(bit read, int unsigned read_address, bit write, int unsigned write_address,
                       bit [WIDTH-1:0] data, bit [WIDTH-1:0] mask);
    rd_en   = read;
    rd_addr = AW'(read ? read_address : rng.below(DEPTH));
    wr_en   = write;
    wr_addr = AW'(write ? write_address : rng.below(DEPTH));
    wr_data = write ? data : random_word();
    wr_mask = write ? mask : random_mask();

    // Count the cases that the table names
    if (read && write && read_address == write_address) begin
      same_address++;
      cover_same_address++;
    end
    if (read && write && same_group(read_address, write_address)) begin
      neighbour_rows++;
      cover_neighbour_rows++;
    end
    if (read && last_write && read_address == last_write_address) begin
      read_after_write++;
      cover_read_after_write++;
    end
    if (read && last_read) begin
      back_to_back++;
      cover_back_to_back++;
    end
    if (write && mask != '0 && held_valid && !read && write_address == held_address) begin
      write_held++;
      cover_write_held++;
    end
    if ((read && read_address == DEPTH - 1) || (write && write_address == DEPTH - 1)) begin
      last_entry++;
      cover_last_entry++;
    end

    // Read before the write, since a read of the written row returns the old word
    if (read) begin
      reads++;
      if (held_valid && hold_cycles >= LONG_HOLD) begin
        long_holds++;
        cover_long_hold++;
      end
      held_value   = value[read_address];
      held_known   = known[read_address];
      held_valid   = 1'b1;
      held_address = read_address;
      hold_cycles  = 0;
    end else if (held_valid) begin
      hold_cycles++;
      if (hold_cycles > longest_hold) longest_hold = hold_cycles;
    end
    if (write) begin
      writes++;
      value[write_address] = (value[write_address] & ~mask) | (data & mask);
      known[write_address] |= mask;
    end
    last_read          = read;
    last_write         = write && mask != '0;
    last_write_address = write_address;

    @(negedge clk_i);
    cycle++;
    check();
  endtask

  task automatic idle();
    apply(1'b0, 0, 1'b0, 0, '0, '0);
  endtask

  // Write every entry in order while reading at random, then read every entry back to back
  task automatic fill_and_read();
    for (int unsigned address = 0; address < DEPTH; address++)
      apply(rng.chance(50), pick_address(address), 1'b1, address, random_word(), '1);
    for (int unsigned address = 0; address < DEPTH; address++) begin
      apply(1'b1, address, 1'b0, 0, '0, '0);
      if (held_known == '1) readback_words++;
    end
    idle();
    cover_fill_readback++;
  endtask

  // Choose the next kind of traffic and how long it lasts
  function automatic void next_mode();
    case (rng.below(10))
      0, 1, 2: begin
        mode = MODE_RANDOM;
        mode_left = rng.range(20, 200);
      end
      3, 4: begin
        mode = MODE_STREAM;
        mode_left = rng.range(10, 100);
      end
      5: begin
        mode = MODE_HOLD;
        mode_left = rng.chance(50) ? rng.range(LONG_HOLD, 3 * LONG_HOLD) : rng.range(2, 30);
      end
      6, 7: begin
        mode = MODE_COLLIDE;
        mode_left = rng.range(10, 60);
      end
      default: begin
        mode = MODE_FOLLOW;
        mode_left = rng.range(10, 60);
      end
    endcase
    if (rng.chance(20)) hot[rng.below(4)] = rng.below(DEPTH);
  endfunction

  task automatic random_cycle();
    bit          read;
    bit          write;
    int unsigned read_address;
    int unsigned write_address;
    if (mode_left == 0) next_mode();
    mode_left--;
    read          = 1'b0;
    write         = 1'b0;
    read_address  = pick_address(held_address);
    write_address = pick_address(read_address);
    case (mode)
      MODE_RANDOM: begin
        read  = rng.chance(50);
        write = rng.chance(50);
      end

      // Read every cycle, often in order
      MODE_STREAM: begin
        read = 1'b1;
        write = rng.chance(40);
        if (rng.chance(50)) read_address = (held_address + 1) % DEPTH;
      end

      // Leave the word on the output and write around it, often to its own row
      MODE_HOLD: begin
        if (!held_valid) read = 1'b1;
        write = rng.chance(70);
        if (rng.chance(40)) write_address = held_address;
        else if (rng.chance(30)) write_address = neighbour(held_address);
      end

      // Read and write one row, or two rows of one group, in the same cycle
      MODE_COLLIDE: begin
        read = 1'b1;
        write = 1'b1;
        write_address = rng.chance(50) ? read_address : neighbour(read_address);
      end

      // Read the row written in the cycle before, or its neighbour
      default: begin
        write = rng.chance(80);
        read = last_write;
        if (last_write)
          read_address = rng.chance(70) ? last_write_address : neighbour(last_write_address);
      end
    endcase
    apply(read, read_address, write, write_address, random_word(), random_mask());
  endtask

  // Read and then write one address past the last entry, after some legal traffic. The
  // reference stops here, because the table leaves the contents undefined after that.
  task automatic drive_out_of_range();
    for (int count = 0; count < 50; count++) random_cycle();
    rd_en   = 1'b1;
    rd_addr = AW'(rng.range(DEPTH, (1 << AW) - 1));
    wr_en   = 1'b0;
    $display("bounds: expect an assertion in %s.dut for a read of address %0d at cycle %0d",
             path, rd_addr, cycle);
    bounds_cases++;
    @(negedge clk_i);
    cycle++;
    rd_en = 1'b0;
    repeat (4) @(negedge clk_i);
    cycle += 4;
    wr_en   = 1'b1;
    wr_addr = AW'(rng.range(DEPTH, (1 << AW) - 1));
    wr_mask = '1;
    $display("bounds: expect an assertion in %s.dut for a write of address %0d at cycle %0d",
             path, wr_addr, cycle);
    bounds_cases++;
    @(negedge clk_i);
    cycle++;
    wr_en = 1'b0;
    repeat (4) @(negedge clk_i);
  endtask

  // Floors that every instance must reach
  function automatic void check_floors(int unsigned random_cycles);
    string missed;
    missed = "";
    if (checks < random_cycles / 2 + 2 * DEPTH)
      missed = {missed, $sformatf(" %0d checks (floor %0d)", checks, random_cycles / 2 + 2 * DEPTH)};
    if (readback_words < 2 * DEPTH)
      missed = {missed, $sformatf(" %0d whole words read back (floor %0d)", readback_words, 2 * DEPTH)};
    if (same_address == 0) missed = {missed, " no read and write of one row"};
    if (neighbour_rows == 0) missed = {missed, " no read and write of neighbouring rows"};
    if (read_after_write == 0) missed = {missed, " no read after a write"};
    if (write_held == 0) missed = {missed, " no write to the held row"};
    if (long_holds == 0) missed = {missed, " no long hold"};
    if (back_to_back == 0) missed = {missed, " no back-to-back reads"};
    if (last_entry == 0) missed = {missed, " no access of the last entry"};
    if (missed != "") begin
      errors++;
      total_errors++;
      $display("ERROR ram: dif_ram_1r1w %0dx%0d seed %0d missed its floors:%s", DEPTH, WIDTH, seed,
               missed);
    end
  endfunction

  // Cold traffic, then a fill, random traffic and a second read of every entry
  task automatic run_traffic();
    int unsigned random_cycles;
    if (!$value$plusargs("CYCLES=%d", random_cycles)) random_cycles = 100_000;
    for (int count = 0; count < COLD_CYCLES; count++) random_cycle();
    fill_and_read();
    for (int count = 0; count < random_cycles; count++) random_cycle();
    for (int unsigned address = 0; address < DEPTH; address++) begin
      apply(1'b1, address, 1'b0, 0, '0, '0);
      if (held_known == '1) readback_words++;
    end
    idle();

    check_floors(random_cycles);
    $display(
        "ram: dif_ram_1r1w %0dx%0d %0d cycles, %0d checks (%0d whole words), %0d reads, %0d writes, %0d same row, %0d neighbours, %0d read after write, %0d writes to the held row, longest hold %0d, %0d errors",
        DEPTH, WIDTH, cycle, checks, full_checks, reads, writes, same_address, neighbour_rows,
        read_after_write, write_held, longest_hold, errors);
  endtask

  initial begin
    done_o = 1'b0;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test)) test = "ram_unit";
    path = $sformatf("%m");
    rng = new(seed, STREAM);
    for (int index = 0; index < 4; index++) hot[index] = rng.below(DEPTH);
    hot[0] = DEPTH - 1;
    held_valid = 1'b0;
    held_address = 0;
    mode_left = 0;

    // Keep both ports idle up to the first drive
    rd_en   = 1'b0;
    rd_addr = '0;
    wr_en   = 1'b0;
    wr_addr = '0;
    wr_data = '0;
    wr_mask = '0;
    @(negedge clk_i);

    // Only a depth short of a power of two can take an address past its end
    if (test == "ram_bounds") begin
      if (DEPTH < (1 << AW)) drive_out_of_range();
    end else begin
      run_traffic();
    end
    done_o = 1'b1;
  end

endmodule
