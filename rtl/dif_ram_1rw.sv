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
    Ram256x128,
    Ram256x64,
    Ram32x46,
    Ram512x8,
    Ram64x20,
    Ram64x22,
    NumMacros
  } macro_e;

  typedef struct packed {
    macro_e      macro;
    int unsigned rows;
    int unsigned tail_words;
  } plan_t;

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
      Ram64x28: return 64;
      Ram256x128: return 256;
      Ram256x64: return 256;
      Ram32x46: return 32;
      Ram512x8: return 512;
      Ram64x20: return 64;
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
      Ram64x28: return 28;
      Ram256x128: return 128;
      Ram256x64: return 64;
      Ram32x46: return 46;
      Ram512x8: return 8;
      Ram64x20: return 20;
      default: return 22;
    endcase
  endfunction

  // Macro sizes in nm, from the SIZE lines of the fakeram7_*.lef and fakeram_*.lef
  // files of the ASAP7 platform
  function automatic longint unsigned macro_x_nm(macro_e macro);
    case (macro)
      Ram256x256: return 33250;
      Ram64x256: return 33250;
      Ram2048x39: return 20330;
      Ram256x32: return 8360;
      Ram128x64: return 16720;
      Ram256x34: return 8930;
      Ram64x21: return 5510;
      Ram64x25: return 13110;
      Ram64x28: return 14630;
      Ram256x128: return 16720;
      Ram256x64: return 16720;
      Ram32x46: return 6080;
      Ram512x8: return 4180;
      Ram64x20: return 5320;
      default: return 5890;
    endcase
  endfunction

  function automatic longint unsigned macro_y_nm(macro_e macro);
    case (macro)
      Ram256x256: return 84000;
      Ram64x256: return 46800;
      Ram2048x39: return 166600;
      Ram256x32: return 42000;
      Ram128x64: return 21600;
      Ram256x34: return 42000;
      Ram64x21: return 11200;
      Ram64x25: return 6000;
      Ram64x28: return 6000;
      Ram256x128: return 84000;
      Ram256x64: return 42000;
      Ram32x46: return 11200;
      Ram512x8: return 42000;
      Ram64x20: return 11200;
      default: return 11200;
    endcase
  endfunction
  // Charge every macro a 5 um ring on each side, half the 10 um placement halo
  // of the ASAP7 platform, because neighbouring macros share the channel between
  // them. Without it narrow macros win at many times the count.
  localparam longint unsigned HaloNm = 5000;

  // Charge a flop bit the area of DFFHQNx1 in asap7sc7p5t_28_R_1x_220121a.lef
  localparam longint unsigned FlopBitArea = 1080 * 270;

  function automatic longint unsigned macro_area(macro_e macro);
    return (macro_x_nm(macro) + 2 * HaloNm) * (macro_y_nm(macro) + 2 * HaloNm);
  endfunction

  // Pick macro and rows by least area, then fewest macros
  // A plan may keep the words past its last full macro row in flops.
  function automatic plan_t pick_plan();
    plan_t best = '{macro: Ram256x256, rows: 1, tail_words: 0};
    longint unsigned best_area = '1;
    int unsigned best_count = '1;
    for (int unsigned index = 0; index < NumMacros; index++) begin
      macro_e macro = macro_e'(index);
      int unsigned depth = macro_depth(macro);
      int unsigned width = macro_width(macro);
      int unsigned cols = (WIDTH + width - 1) / width;
      int unsigned full_rows = DEPTH / depth;
      for (int unsigned with_tail = 0; with_tail < 2; with_tail++) begin
        int unsigned rows = (with_tail != 0) ? full_rows : (DEPTH + depth - 1) / depth;
        int unsigned tail = (with_tail != 0) ? DEPTH - full_rows * depth : 0;
        int unsigned count = rows * cols;
        longint unsigned area = count * macro_area(macro) + tail * WIDTH * FlopBitArea;
        if (with_tail != 0 && (rows == 0 || tail == 0 || tail * WIDTH > FlopBits)) begin
          continue;
        end
        if (area < best_area || (area == best_area && count < best_count)) begin
          best = '{macro: macro, rows: rows, tail_words: tail};
          best_area = area;
          best_count = count;
        end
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
    localparam plan_t Plan = pick_plan();
    localparam macro_e Macro = Plan.macro;
    localparam int unsigned Rows = Plan.rows;
    localparam int unsigned TailWords = Plan.tail_words;
    localparam int unsigned MacroDepth = macro_depth(Macro);
    localparam int unsigned MacroWidth = macro_width(Macro);
    localparam int unsigned MacroAw = $clog2(MacroDepth);
    localparam int unsigned Cols = (WIDTH + MacroWidth - 1) / MacroWidth;
    localparam int unsigned PadWidth = Cols * MacroWidth;
    localparam int unsigned AllRows = Rows + ((TailWords > 0) ? 1 : 0);
    localparam int unsigned RowAw = (AllRows > 1) ? $clog2(AllRows) : 1;
    localparam int unsigned RowSlots = 1 << RowAw;
    localparam int unsigned Groups = Cols;

    logic [RowAw+MacroAw-1:0] addr;
    logic [RowAw-1:0] row_sel;
    logic [PadWidth-1:0] wdata;
    logic [PadWidth-1:0] row_data[RowSlots];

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
        end else if (Macro == Ram64x28) begin : gen_64x28
          fakeram7_64x28 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(addr[MacroAw-1:0]),
              .wd_in  (wdata[col*MacroWidth+:MacroWidth]),
              .rd_out (row_data[row][col*MacroWidth+:MacroWidth])
          );
        end else if (Macro == Ram256x128) begin : gen_256x128
          fakeram_256x128 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(addr[MacroAw-1:0]),
              .wd_in  (wdata[col*MacroWidth+:MacroWidth]),
              .rd_out (row_data[row][col*MacroWidth+:MacroWidth])
          );
        end else if (Macro == Ram256x64) begin : gen_256x64
          fakeram_256x64 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(addr[MacroAw-1:0]),
              .wd_in  (wdata[col*MacroWidth+:MacroWidth]),
              .rd_out (row_data[row][col*MacroWidth+:MacroWidth])
          );
        end else if (Macro == Ram32x46) begin : gen_32x46
          fakeram_32x46 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(addr[MacroAw-1:0]),
              .wd_in  (wdata[col*MacroWidth+:MacroWidth]),
              .rd_out (row_data[row][col*MacroWidth+:MacroWidth])
          );
        end else if (Macro == Ram512x8) begin : gen_512x8
          fakeram_512x8 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(addr[MacroAw-1:0]),
              .wd_in  (wdata[col*MacroWidth+:MacroWidth]),
              .rd_out (row_data[row][col*MacroWidth+:MacroWidth])
          );
        end else if (Macro == Ram64x20) begin : gen_64x20
          fakeram_64x20 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(addr[MacroAw-1:0]),
              .wd_in  (wdata[col*MacroWidth+:MacroWidth]),
              .rd_out (row_data[row][col*MacroWidth+:MacroWidth])
          );
        end else begin : gen_64x22
          fakeram_64x22 u_macro (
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

    // Keep the words past the last full row in flops
    if (TailWords > 0) begin : gen_tail
      localparam int unsigned TailAw = (TailWords > 1) ? $clog2(TailWords) : 1;

      logic [ WIDTH-1:0] tail_table  [1 << TailAw];
      logic [ WIDTH-1:0] tail_data_q;
      logic [TailAw-1:0] index;

      assign index = TailAw'(addr[MacroAw-1:0]);

      for (genvar word = 0; word < TailWords; word++) begin : gen_word
        logic [WIDTH-1:0] word_q;

        // Write one word
        always_ff @(posedge clk_i) begin
          if (en_i && we_i && row_sel == RowAw'(Rows) && index == TailAw'(word)) begin
            word_q <= wdata_i;
          end
        end

        assign tail_table[word] = word_q;
      end

      for (genvar word = TailWords; word < (1 << TailAw); word++) begin : gen_spare_word
        assign tail_table[word] = '0;
      end

      // Read one word
      always_ff @(posedge clk_i) begin
        if (rd_en && row_sel == RowAw'(Rows)) begin
          tail_data_q <= tail_table[index];
        end
      end

      always_comb begin
        row_data[Rows] = '0;
        row_data[Rows][WIDTH-1:0] = tail_data_q;
      end
    end

    // Tie off unused row slots
    // The read mux covers every value of the row index, so a stray address reads zero
    // in both simulation and the netlist.
    for (genvar row = AllRows; row < RowSlots; row++) begin : gen_spare_row
      assign row_data[row] = '0;
    end

    // Select and hold the read, one macro column at a time
    // Each column has its own copy of the read state, kept apart from the other
    // copies and from equal registers of other tables, so that no one register
    // drives the hold select of every table.
    for (genvar group = 0; group < Groups; group++) begin : gen_group
      localparam int unsigned Low = group * MacroWidth;
      localparam int unsigned Width = (WIDTH - Low < MacroWidth) ? WIDTH - Low : MacroWidth;

      (* keep *) logic rd_valid_q;
      (* keep *) logic [RowAw-1:0] rd_row_q;
      logic [Width-1:0] rd_bits;
      logic [Width-1:0] rd_hold_q;

      // Track the row being read
      always_ff @(posedge clk_i) begin
        rd_valid_q <= rd_en;
        if (rd_en) begin
          rd_row_q <= row_sel;
        end
      end

      assign rd_bits = row_data[rd_row_q][Low+:Width];

      // Hold the last read word
      // The macros do not promise to keep their output after a read, so the word is
      // kept here and muxed back in on cycles that follow no read.
      always_ff @(posedge clk_i) begin
        if (rd_valid_q) begin
          rd_hold_q <= rd_bits;
        end
      end

      assign rdata_o[Low+:Width] = rd_valid_q ? rd_bits : rd_hold_q;
    end
  end

endmodule
