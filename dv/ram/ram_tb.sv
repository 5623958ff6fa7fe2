// RAM wrapper testbench

module ram_tb;
  import ram_tb_pkg::*;

  localparam int INSTANCES = 36;
  localparam int PROGRESS_STEP = 10_000;
  localparam int SPARE_CYCLES = 50_000;

  // Read and write past the end of every depth short of a power of two
  localparam int BOUNDS_CASES = 22;


  logic                 clk;
  logic [INSTANCES-1:0] done;
  int unsigned          check_floor;
  int unsigned          seed;
  int unsigned          cycles;
  string                test;

  initial clk = 1'b0;
  always #5 clk = !clk;

  ram_1r1w_check #(
      .DEPTH (4096),
      .WIDTH (4),
      .STREAM(0)
  ) two_port_4096x4 (
      .clk_i (clk),
      .done_o(done[0])
  );

  ram_1r1w_check #(
      .DEPTH (2048),
      .WIDTH (8),
      .STREAM(1)
  ) two_port_2048x8 (
      .clk_i (clk),
      .done_o(done[1])
  );

  ram_1r1w_check #(
      .DEPTH (1024),
      .WIDTH (12),
      .STREAM(2)
  ) two_port_1024x12 (
      .clk_i (clk),
      .done_o(done[2])
  );

  ram_1r1w_check #(
      .DEPTH (65),
      .WIDTH (100),
      .STREAM(3)
  ) two_port_65x100 (
      .clk_i (clk),
      .done_o(done[3])
  );

  ram_1r1w_check #(
      .DEPTH (65),
      .WIDTH (30),
      .STREAM(4)
  ) two_port_65x30 (
      .clk_i (clk),
      .done_o(done[4])
  );

  ram_1r1w_check #(
      .DEPTH (64),
      .WIDTH (46),
      .STREAM(5)
  ) two_port_64x46 (
      .clk_i (clk),
      .done_o(done[5])
  );

  ram_1r1w_check #(
      .DEPTH (128),
      .WIDTH (64),
      .STREAM(6)
  ) two_port_128x64 (
      .clk_i (clk),
      .done_o(done[6])
  );

  ram_1r1w_check #(
      .DEPTH (1024),
      .WIDTH (46),
      .STREAM(7)
  ) two_port_1024x46 (
      .clk_i (clk),
      .done_o(done[7])
  );

  ram_1r1w_check #(
      .DEPTH (256),
      .WIDTH (9),
      .STREAM(8)
  ) two_port_256x9 (
      .clk_i (clk),
      .done_o(done[8])
  );

  ram_1r1w_check #(
      .DEPTH (32),
      .WIDTH (352),
      .STREAM(9)
  ) two_port_32x352 (
      .clk_i (clk),
      .done_o(done[9])
  );

  ram_1r1w_check #(
      .DEPTH (32),
      .WIDTH (44),
      .STREAM(10)
  ) two_port_32x44 (
      .clk_i (clk),
      .done_o(done[10])
  );

  ram_1r1w_check #(
      .DEPTH (512),
      .WIDTH (64),
      .STREAM(11)
  ) two_port_512x64 (
      .clk_i (clk),
      .done_o(done[11])
  );

  ram_1r1w_check #(
      .DEPTH (4096),
      .WIDTH (3),
      .STREAM(12)
  ) two_port_4096x3 (
      .clk_i (clk),
      .done_o(done[12])
  );

  ram_1rw_check #(
      .DEPTH (2048),
      .WIDTH (78),
      .STREAM(13)
  ) one_port_2048x78 (
      .clk_i (clk),
      .done_o(done[13])
  );

  ram_1rw_check #(
      .DEPTH (1024),
      .WIDTH (40),
      .STREAM(14)
  ) one_port_1024x40 (
      .clk_i (clk),
      .done_o(done[14])
  );

  ram_1rw_check #(
      .DEPTH (64),
      .WIDTH (256),
      .STREAM(15)
  ) one_port_64x256 (
      .clk_i (clk),
      .done_o(done[15])
  );

  ram_1rw_check #(
      .DEPTH (256),
      .WIDTH (256),
      .STREAM(16)
  ) one_port_256x256 (
      .clk_i (clk),
      .done_o(done[16])
  );

  ram_1rw_check #(
      .DEPTH (64),
      .WIDTH (160),
      .STREAM(17)
  ) one_port_64x160 (
      .clk_i (clk),
      .done_o(done[17])
  );

  ram_1rw_check #(
      .DEPTH (100),
      .WIDTH (50),
      .STREAM(18)
  ) one_port_100x50 (
      .clk_i (clk),
      .done_o(done[18])
  );

  ram_1rw_check #(
      .DEPTH (4096),
      .WIDTH (2),
      .STREAM(19)
  ) one_port_4096x2 (
      .clk_i (clk),
      .done_o(done[19])
  );

  ram_1r1w_check #(
      .DEPTH (65),
      .WIDTH (118),
      .STREAM(20)
  ) two_port_65x118 (
      .clk_i (clk),
      .done_o(done[20])
  );

  ram_1r1w_check #(
      .DEPTH (65),
      .WIDTH (126),
      .STREAM(21)
  ) two_port_65x126 (
      .clk_i (clk),
      .done_o(done[21])
  );

  ram_1r1w_check #(
      .DEPTH (65),
      .WIDTH (179),
      .STREAM(22)
  ) two_port_65x179 (
      .clk_i (clk),
      .done_o(done[22])
  );

  ram_1r1w_check #(
      .DEPTH (65),
      .WIDTH (406),
      .STREAM(23)
  ) two_port_65x406 (
      .clk_i (clk),
      .done_o(done[23])
  );

  ram_1r1w_check #(
      .DEPTH (65),
      .WIDTH (806),
      .STREAM(24)
  ) two_port_65x806 (
      .clk_i (clk),
      .done_o(done[24])
  );

  ram_1r1w_check #(
      .DEPTH (512),
      .WIDTH (68),
      .STREAM(25)
  ) two_port_512x68 (
      .clk_i (clk),
      .done_o(done[25])
  );

  ram_1r1w_check #(
      .DEPTH (256),
      .WIDTH (134),
      .STREAM(26)
  ) two_port_256x134 (
      .clk_i (clk),
      .done_o(done[26])
  );

  ram_1r1w_check #(
      .DEPTH (512),
      .WIDTH (12),
      .STREAM(27)
  ) two_port_512x12 (
      .clk_i (clk),
      .done_o(done[27])
  );

  ram_1rw_check #(
      .DEPTH (1024),
      .WIDTH (136),
      .STREAM(28)
  ) one_port_1024x136 (
      .clk_i (clk),
      .done_o(done[28])
  );

  ram_1rw_check #(
      .DEPTH (64),
      .WIDTH (1280),
      .STREAM(29)
  ) one_port_64x1280 (
      .clk_i (clk),
      .done_o(done[29])
  );

  ram_1r1w_check #(
      .DEPTH (512),
      .WIDTH (26),
      .STREAM(30)
  ) two_port_512x26 (
      .clk_i (clk),
      .done_o(done[30])
  );

  ram_1r1w_check #(
      .DEPTH (512),
      .WIDTH (36),
      .STREAM(31)
  ) two_port_512x36 (
      .clk_i (clk),
      .done_o(done[31])
  );

  ram_1r1w_check #(
      .DEPTH (512),
      .WIDTH (38),
      .STREAM(32)
  ) two_port_512x38 (
      .clk_i (clk),
      .done_o(done[32])
  );

  ram_1r1w_check #(
      .DEPTH (96),
      .WIDTH (64),
      .STREAM(33)
  ) two_port_96x64 (
      .clk_i (clk),
      .done_o(done[33])
  );

  ram_1r1w_check #(
      .DEPTH (200),
      .WIDTH (64),
      .STREAM(34)
  ) two_port_200x64 (
      .clk_i (clk),
      .done_o(done[34])
  );

  ram_1rw_check #(
      .DEPTH (300),
      .WIDTH (256),
      .STREAM(35)
  ) one_port_300x256 (
      .clk_i (clk),
      .done_o(done[35])
  );

  // Print progress until every instance is done
  initial begin
    int unsigned cycle;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test)) test = "ram_unit";
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 100_000;
    check_floor = INSTANCES * cycles / 2;
    $display("ram: seed %0d, %0d random cycles on %0d wrapper instances, floor of %0d checks", seed,
             cycles, INSTANCES, check_floor);
    cycle = 0;
    while (done !== '1 && cycle < cycles + SPARE_CYCLES) begin
      @(posedge clk);
      cycle++;
      if (cycle % PROGRESS_STEP == 0)
        $display("ram: cycle %0d, %0d of %0d instances done, %0d checks, %0d errors", cycle,
                 $countones(done), INSTANCES, total_checks, total_errors);
    end
    if (done !== '1) begin
      total_errors++;
      $display("ERROR ram: %0d instances still running after %0d cycles", INSTANCES - $countones(done),
               cycle);
    end

    // Require half a check per instance and random cycle, or every case past the end
    if (test == "ram_bounds") begin
      if (bounds_cases != BOUNDS_CASES) begin
        total_errors++;
        $display("ERROR ram: %0d accesses past the end, expected %0d", bounds_cases, BOUNDS_CASES);
      end
    end else if (total_checks < check_floor || total_checks == 0) begin
      total_errors++;
      $display("ERROR ram: %0d checks, below the floor of %0d", total_checks, check_floor);
    end

    $display("cover: ram_same_address %0d", cover_same_address);
    $display("cover: ram_neighbour_rows %0d", cover_neighbour_rows);
    $display("cover: ram_read_after_write %0d", cover_read_after_write);
    $display("cover: ram_write_held %0d", cover_write_held);
    $display("cover: ram_long_hold %0d", cover_long_hold);
    $display("cover: ram_back_to_back %0d", cover_back_to_back);
    $display("cover: ram_fill_readback %0d", cover_fill_readback);
    $display("cover: ram_last_entry %0d", cover_last_entry);
    $display("ram: %0d checks, %0d of whole words, %0d errors", total_checks, total_full_checks,
             total_errors);
    if (total_errors == 0) begin
      $display("TEST PASSED %s seed %0d (%0d checks)", test, seed, total_checks);
      $finish;
    end else begin
      $display("TEST FAILED %s seed %0d (%0d errors in %0d checks)", test, seed, total_errors,
               total_checks);
      $fatal(1);
    end
  end

endmodule
