// Single-port RAM wrapper checker

module ram_1rw_check #(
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
    MODE_WALK
  } mode_e;

  logic             en;
  logic             we;
  logic [   AW-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;

  dif_ram_1rw #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk_i  (clk_i),
      .en_i   (en),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  // Reference contents, with the entries that were ever written
  bit          [WIDTH-1:0] value          [DEPTH];
  bit                      written        [DEPTH];

  // Word on the data output
  bit          [WIDTH-1:0] held_value;
  bit                      held_known;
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
  int unsigned             reads;
  int unsigned             writes;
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
  int unsigned             last_address;
  int unsigned             hot            [4];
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

  function automatic void report(int unsigned address);
    errors++;
    total_errors++;
    if (errors <= REPORT_LIMIT)
      $display(
          "ERROR ram: dif_ram_1rw %0dx%0d seed %0d cycle %0d address %0d expected %h seen %h",
          DEPTH,
          WIDTH,
          seed,
          cycle,
          address,
          held_value,
          rdata
      );
  endfunction

  // Compare the data output with the held word, once its entry was written
  function automatic void check();
    if (!held_valid || !held_known) return;
    checks++;
    total_checks++;
    total_full_checks++;
    if (rdata !== held_value) report(held_address);
  endfunction

  // Drive one cycle, follow it in the reference and check the output after the edge
  task automatic apply(bit read, bit write, int unsigned address, bit [WIDTH-1:0] data);
    en    = read || write;
    we    = write || (!read && rng.chance(50));
    addr  = AW'(address);
    wdata = data;

    // Count the cases that the table names
    if (read && last_write && (address >> 6) == (last_address >> 6)) begin
      if (address == last_address) begin
        read_after_write++;
        cover_read_after_write++;
      end else begin
        neighbour_rows++;
        cover_neighbour_rows++;
      end
    end
    if (read && last_read) begin
      back_to_back++;
      cover_back_to_back++;
    end
    if (write && held_valid && address == held_address) begin
      write_held++;
      cover_write_held++;
    end
    if ((read || write) && address == DEPTH - 1) begin
      last_entry++;
      cover_last_entry++;
    end

    if (read) begin
      reads++;
      if (held_valid && hold_cycles >= LONG_HOLD) begin
        long_holds++;
        cover_long_hold++;
      end
      held_value   = value[address];
      held_known   = written[address];
      held_valid   = 1'b1;
      held_address = address;
      hold_cycles  = 0;
    end else if (held_valid) begin
      hold_cycles++;
      if (hold_cycles > longest_hold) longest_hold = hold_cycles;
    end
    if (write) begin
      writes++;
      value[address]   = data;
      written[address] = 1'b1;
    end
    last_read    = read;
    last_write   = write;
    last_address = address;

    @(negedge clk_i);
    cycle++;
    check();
  endtask

  task automatic idle();
    apply(1'b0, 1'b0, rng.below(DEPTH), random_word());
  endtask

  task automatic read_every_entry();
    for (int unsigned address = 0; address < DEPTH; address++) begin
      apply(1'b1, 1'b0, address, random_word());
      if (held_known) readback_words++;
    end
    idle();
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
      5, 6: begin
        mode = MODE_HOLD;
        mode_left = rng.chance(50) ? rng.range(LONG_HOLD, 3 * LONG_HOLD) : rng.range(2, 30);
      end
      default: begin
        mode = MODE_WALK;
        mode_left = rng.range(10, 60);
      end
    endcase
    if (rng.chance(20)) hot[rng.below(4)] = rng.below(DEPTH);
  endfunction

  task automatic random_cycle();
    bit          read;
    bit          write;
    int unsigned address;
    if (mode_left == 0) next_mode();
    mode_left--;
    read    = 1'b0;
    write   = 1'b0;
    address = pick_address(held_address);
    case (mode)
      MODE_RANDOM: begin
        case (rng.below(3))
          0: read = 1'b1;
          1: write = 1'b1;
          default: ;
        endcase
      end

      // Read every cycle, often in order
      MODE_STREAM: begin
        read = 1'b1;
        if (rng.chance(50)) address = (held_address + 1) % DEPTH;
      end

      // Leave the word on the output and write around it, often to its own row
      MODE_HOLD: begin
        if (!held_valid) read = 1'b1;
        else write = rng.chance(70);
        if (rng.chance(40)) address = held_address;
        else if (rng.chance(30)) address = neighbour(held_address);
      end

      // Write a row, then read it or a neighbour in the next cycle, or write a neighbour
      default: begin
        if (last_write) begin
          read = rng.chance(60);
          write = !read;
          address = rng.chance(50) ? last_address : neighbour(last_address);
        end else begin
          write = 1'b1;
          address = rng.chance(50) ? neighbour(last_address) : address;
        end
      end
    endcase
    apply(read, write, address, random_word());
  endtask

  // Read and then write one address past the last entry, after some legal traffic. The
  // reference stops here, because the table leaves the contents undefined after that.
  task automatic drive_out_of_range();
    for (int count = 0; count < 50; count++) random_cycle();
    for (int write = 0; write < 2; write++) begin
      en   = 1'b1;
      we   = write[0];
      addr = AW'(rng.range(DEPTH, (1 << AW) - 1));
      if (write != 0)
        $display("bounds: expect an assertion in %s.dut for a write of address %0d at cycle %0d",
                 path, addr, cycle);
      else
        $display("bounds: expect an assertion in %s.dut for a read of address %0d at cycle %0d",
                 path, addr, cycle);
      bounds_cases++;
      @(negedge clk_i);
      en = 1'b0;
      repeat (4) @(negedge clk_i);
      cycle += 5;
    end
  endtask

  // Floors that every instance must reach
  function automatic void check_floors(int unsigned random_cycles);
    string missed;
    missed = "";
    if (checks < random_cycles / 4 + 2 * DEPTH)
      missed = {missed, $sformatf(" %0d checks (floor %0d)", checks, random_cycles / 4 + 2 * DEPTH)};
    if (readback_words < 2 * DEPTH)
      missed = {missed, $sformatf(" %0d whole words read back (floor %0d)", readback_words, 2 * DEPTH)};
    if (neighbour_rows == 0) missed = {missed, " no read of a neighbour after a write"};
    if (read_after_write == 0) missed = {missed, " no read after a write"};
    if (write_held == 0) missed = {missed, " no write to the held row"};
    if (long_holds == 0) missed = {missed, " no long hold"};
    if (back_to_back == 0) missed = {missed, " no back-to-back reads"};
    if (last_entry == 0) missed = {missed, " no access of the last entry"};
    if (missed != "") begin
      errors++;
      total_errors++;
      $display("ERROR ram: dif_ram_1rw %0dx%0d seed %0d missed its floors:%s", DEPTH, WIDTH, seed,
               missed);
    end
  endfunction

  // Cold traffic, then a fill, random traffic and a second read of every entry
  task automatic run_traffic();
    int unsigned random_cycles;
    if (!$value$plusargs("CYCLES=%d", random_cycles)) random_cycles = 100_000;
    for (int count = 0; count < COLD_CYCLES; count++) random_cycle();
    for (int unsigned address = 0; address < DEPTH; address++)
      apply(1'b0, 1'b1, address, random_word());
    read_every_entry();
    cover_fill_readback++;
    for (int count = 0; count < random_cycles; count++) random_cycle();
    read_every_entry();

    check_floors(random_cycles);
    $display(
        "ram: dif_ram_1rw %0dx%0d %0d cycles, %0d checks, %0d reads, %0d writes, %0d neighbour reads after a write, %0d reads of the written row, %0d writes to the held row, longest hold %0d, %0d errors",
        DEPTH, WIDTH, cycle, checks, reads, writes, neighbour_rows, read_after_write, write_held,
        longest_hold, errors);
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

    // Keep the port idle up to the first drive
    en    = 1'b0;
    we    = 1'b0;
    addr  = '0;
    wdata = '0;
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
