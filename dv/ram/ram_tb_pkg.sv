// RAM wrapper testbench package

package ram_tb_pkg;

  localparam int REPORT_LIMIT = 10;

  // Totals over every instance
  int unsigned total_checks;
  int unsigned total_full_checks;
  int unsigned total_errors;
  int unsigned bounds_cases;

  // Cover counts over every instance
  int unsigned cover_same_address;
  int unsigned cover_neighbour_rows;
  int unsigned cover_read_after_write;
  int unsigned cover_write_held;
  int unsigned cover_long_hold;
  int unsigned cover_back_to_back;
  int unsigned cover_fill_readback;
  int unsigned cover_last_entry;

  // Draw stimulus from a splitmix64 stream of its own, so that both simulators
  // give an instance the same traffic for a seed
  class ram_random;
    bit [63:0] state;

    function new(int unsigned seed, int unsigned stream);
      state = {32'(seed), 32'(stream)} ^ 64'h2545_f491_4f6c_dd1d;
    endfunction

    function bit [63:0] next();
      bit [63:0] mixed;
      state += 64'h9e37_79b9_7f4a_7c15;
      mixed = state;
      mixed = (mixed ^ (mixed >> 30)) * 64'hbf58_476d_1ce4_e5b9;
      mixed = (mixed ^ (mixed >> 27)) * 64'h94d0_49bb_1331_11eb;
      return mixed ^ (mixed >> 31);
    endfunction

    function int unsigned below(int unsigned limit);
      if (limit == 0) return 0;
      return int'(next() % 64'(limit));
    endfunction

    function int unsigned range(int unsigned low, int unsigned high);
      return low + below(high - low + 1);
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction
  endclass

  // Print the word with an x in every nibble that holds an unknown bit
  function automatic string show_word(bit [2047:0] value, bit [2047:0] known, int width);
    string text;
    text = "";
    for (int nibble = (width - 1) / 4; nibble >= 0; nibble--) begin
      bit [3:0] digit;
      bit [3:0] digit_known;
      int bits;
      bits = (width - nibble * 4 >= 4) ? 4 : width - nibble * 4;
      digit = value[nibble*4+:4];
      digit_known = known[nibble*4+:4] | (4'hf << bits);
      text = {text, (digit_known == 4'hf) ? $sformatf("%h", digit) : "x"};
    end
    return text;
  endfunction

endpackage
