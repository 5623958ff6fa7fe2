// Single-port RAM wrapper

`include "dif_assert.svh"

module dif_ram_1rw #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 64,
    localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk_i,
    input  logic             en_i,
    input  logic             we_i,
    input  logic [   AW-1:0] addr_i,
    input  logic [WIDTH-1:0] wdata_i,
    output logic [WIDTH-1:0] rdata_o
);

  localparam int unsigned FlopBits = 4096;
  localparam int unsigned Bits = DEPTH * WIDTH;

  typedef enum int unsigned {
    Ram256x256,
    Ram64x256,
    Ram2048x39,
    Ram256x32,
    Ram128x64,
    Ram256x34,
    Ram64x21,
    Ram64x25,
    Ram64x28,
    NumMacros
  } macro_e;

  function automatic int unsigned macro_depth(macro_e macro);
    case (macro)
      Ram256x256: return 256;
      Ram64x256: return 64;
      Ram2048x39: return 2048;
      Ram256x32: return 256;
      Ram128x64: return 128;
      Ram256x34: return 256;
      Ram64x21: return 64;
      Ram64x25: return 64;
      default: return 64;
    endcase
  endfunction

  function automatic int unsigned macro_width(macro_e macro);
    case (macro)
      Ram256x256: return 256;
      Ram64x256: return 256;
      Ram2048x39: return 39;
      Ram256x32: return 32;
      Ram128x64: return 64;
      Ram256x34: return 34;
      Ram64x21: return 21;
      Ram64x25: return 25;
      default: return 28;
    endcase
  endfunction

  // Pick the macro that leaves the fewest unused bits, then the fewest macros
  function automatic macro_e pick_macro();
    macro_e best = Ram256x256;
    int unsigned best_waste = '1;
    int unsigned best_count = '1;
    for (int unsigned index = 0; index < NumMacros; index++) begin
      macro_e macro = macro_e'(index);
      int unsigned depth = macro_depth(macro);
      int unsigned width = macro_width(macro);
      int unsigned count = ((DEPTH + depth - 1) / depth) * ((WIDTH + width - 1) / width);
      int unsigned waste = count * depth * width - Bits;
      if (waste < best_waste || (waste == best_waste && count < best_count)) begin
        best = macro;
        best_waste = waste;
        best_count = count;
      end
    end
    return best;
  endfunction

  logic rd_en;

  assign rd_en = en_i && !we_i;

  `DIF_ASSERT_INIT(SizeNonZero_A, DEPTH > 0 && WIDTH > 0)
  `DIF_ASSERT(EnableKnown_A, en_i |-> !$isunknown({we_i, addr_i}), clk_i, 1'b1)

  if (DEPTH < (1 << AW)) begin : gen_range_check
    `DIF_ASSERT(AddrInRange_A, en_i |-> addr_i < AW'(DEPTH), clk_i, 1'b1)
  end

  if (Bits <= FlopBits) begin : gen_flops
    logic [WIDTH-1:0] read_table[1 << AW];
    logic [WIDTH-1:0] rdata_q;

    for (genvar entry = 0; entry < DEPTH; entry++) begin : gen_entry
      logic [WIDTH-1:0] entry_q;

      // Write one word
      always_ff @(posedge clk_i) begin
        if (en_i && we_i && addr_i == AW'(entry)) begin
          entry_q <= wdata_i;
        end
      end

      assign read_table[entry] = entry_q;
    end

    // Read zero past the last entry
    for (genvar entry = DEPTH; entry < (1 << AW); entry++) begin : gen_spare_entry
      assign read_table[entry] = '0;
    end

    // Read one word
    always_ff @(posedge clk_i) begin
      if (rd_en) begin
        rdata_q <= read_table[addr_i];
      end
    end

    assign rdata_o = rdata_q;

  end else begin : gen_macros
    localparam macro_e Macro = pick_macro();
    localparam int unsigned MacroDepth = macro_depth(Macro);
    localparam int unsigned MacroWidth = macro_width(Macro);
    localparam int unsigned MacroAw = $clog2(MacroDepth);
    localparam int unsigned Rows = (DEPTH + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Cols = (WIDTH + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowAw = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PadWidth = Cols * MacroWidth;
    localparam int unsigned RowSlots = 1 << RowAw;

    logic [RowAw+MacroAw-1:0] addr;
    logic [RowAw-1:0] row_sel;
    logic [PadWidth-1:0] wdata;
    logic [PadWidth-1:0] row_data[RowSlots];
    logic [RowAw-1:0] rd_row_q;
    logic rd_valid_q;
    logic [WIDTH-1:0] rd_word;
    logic [WIDTH-1:0] rd_hold_q;

    // Split the address into row and macro address
    always_comb begin
      addr = '0;
      addr[AW-1:0] = addr_i;
      wdata = '0;
      wdata[WIDTH-1:0] = wdata_i;
    end

    assign row_sel = addr[MacroAw+:RowAw];

    for (genvar row = 0; row < Rows; row++) begin : gen_row
      logic enable;

      assign enable = en_i && (row_sel == RowAw'(row));

      for (genvar col = 0; col < Cols; col++) begin : gen_col
        if (Macro == Ram256x256) begin : gen_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(addr[MacroAw-1:0]),
              .wd_in  (wdata[col*MacroWidth+:MacroWidth]),
              .rd_out (row_data[row][col*MacroWidth+:MacroWidth])
          );
        end else if (Macro == Ram64x256) begin : gen_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(addr[MacroAw-1:0]),
              .wd_in  (wdata[col*MacroWidth+:MacroWidth]),
              .rd_out (row_data[row][col*MacroWidth+:MacroWidth])
          );
        end else if (Macro == Ram2048x39) begin : gen_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(addr[MacroAw-1:0]),
              .wd_in  (wdata[col*MacroWidth+:MacroWidth]),
              .rd_out (row_data[row][col*MacroWidth+:MacroWidth])
          );
        end else if (Macro == Ram256x32) begin : gen_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(addr[MacroAw-1:0]),
              .wd_in  (wdata[col*MacroWidth+:MacroWidth]),
              .rd_out (row_data[row][col*MacroWidth+:MacroWidth])
          );
        end else if (Macro == Ram128x64) begin : gen_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(addr[MacroAw-1:0]),
              .wd_in  (wdata[col*MacroWidth+:MacroWidth]),
              .rd_out (row_data[row][col*MacroWidth+:MacroWidth])
          );
        end else if (Macro == Ram256x34) begin : gen_256x34
          fakeram7_256x34 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(addr[MacroAw-1:0]),
              .wd_in  (wdata[col*MacroWidth+:MacroWidth]),
              .rd_out (row_data[row][col*MacroWidth+:MacroWidth])
          );
        end else if (Macro == Ram64x21) begin : gen_64x21
          fakeram7_64x21 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(addr[MacroAw-1:0]),
              .wd_in  (wdata[col*MacroWidth+:MacroWidth]),
              .rd_out (row_data[row][col*MacroWidth+:MacroWidth])
          );
        end else if (Macro == Ram64x25) begin : gen_64x25
          fakeram7_64x25 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(addr[MacroAw-1:0]),
              .wd_in  (wdata[col*MacroWidth+:MacroWidth]),
              .rd_out (row_data[row][col*MacroWidth+:MacroWidth])
          );
        end else begin : gen_64x28
          fakeram7_64x28 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(addr[MacroAw-1:0]),
              .wd_in  (wdata[col*MacroWidth+:MacroWidth]),
              .rd_out (row_data[row][col*MacroWidth+:MacroWidth])
          );
        end
      end
    end

    // Tie off unused row slots
    // The read mux covers every value of the row index, so a stray address reads zero
    // in both simulation and the netlist.
    for (genvar row = Rows; row < RowSlots; row++) begin : gen_spare_row
      assign row_data[row] = '0;
    end

    // Track the row being read
    always_ff @(posedge clk_i) begin
      rd_valid_q <= rd_en;
      if (rd_en) begin
        rd_row_q <= row_sel;
      end
    end

    // Hold the last read word
    // The macros do not promise to keep their output after a read, so the word is
    // kept here and muxed back in on cycles that follow no read.
    assign rd_word = row_data[rd_row_q][WIDTH-1:0];

    always_ff @(posedge clk_i) begin
      if (rd_valid_q) begin
        rd_hold_q <= rd_word;
      end
    end

    assign rdata_o = rd_valid_q ? rd_word : rd_hold_q;
  end

endmodule
