// Two-port RAM wrapper

`include "dif_assert.svh"

module dif_ram_1r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 64,
    localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk_i,
    input  logic             rd_en_i,
    input  logic [   AW-1:0] rd_addr_i,
    output logic [WIDTH-1:0] rd_data_o,
    input  logic             wr_en_i,
    input  logic [   AW-1:0] wr_addr_i,
    input  logic [WIDTH-1:0] wr_data_i,
    input  logic [WIDTH-1:0] wr_mask_i
);

  localparam int unsigned FlopBits = 4096;
  localparam int unsigned Bits = DEPTH * WIDTH;
  localparam int unsigned MaxLanes = 64;

  typedef enum int unsigned {
    Regfile128x64,
    Regfile64x64,
    Regfile32x46,
    NumMacros
  } macro_e;

  typedef struct packed {
    macro_e      macro;
    int unsigned lanes;
    int unsigned rows;
    int unsigned tail_words;
  } plan_t;

  // Macro sizes in nm, from the SIZE lines of the ASAP7 platform's LEF files
  // (fakeregfile_128x64.lef, fakeregfile_64x64.lef, fakeregfile_32x46.lef).
  function automatic int unsigned macro_depth(macro_e macro);
    case (macro)
      Regfile128x64: return 128;
      Regfile64x64: return 64;
      default: return 32;
    endcase
  endfunction

  function automatic int unsigned macro_width(macro_e macro);
    case (macro)
      Regfile32x46: return 46;
      default: return 64;
    endcase
  endfunction

  function automatic longint unsigned macro_x_nm(macro_e macro);
    case (macro)
      Regfile128x64: return 8360;
      Regfile64x64: return 8360;
      default: return 6080;
    endcase
  endfunction

  function automatic longint unsigned macro_y_nm(macro_e macro);
    case (macro)
      Regfile128x64: return 33600;
      Regfile64x64: return 28000;
      default: return 16800;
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

  // Pick macro, lanes and rows by least area, then fewest macros
  // A plan packs a power of two of table rows into each macro word and may keep
  // the words past its last full macro row in flops.
  function automatic plan_t pick_plan();
    plan_t best = '{macro: Regfile128x64, lanes: 1, rows: 1, tail_words: 0};
    longint unsigned best_area = '1;
    int unsigned best_count = '1;
    for (int unsigned index = 0; index < NumMacros; index++) begin
      macro_e macro = macro_e'(index);
      int unsigned depth = macro_depth(macro);
      int unsigned width = macro_width(macro);
      for (int unsigned lanes = 1; lanes <= MaxLanes && lanes < (1 << AW); lanes = lanes * 2) begin
        int unsigned words = (DEPTH + lanes - 1) / lanes;
        int unsigned word_width = lanes * WIDTH;
        int unsigned cols = (word_width + width - 1) / width;
        int unsigned full_rows = words / depth;
        int unsigned tail_words = words - full_rows * depth;
        for (int unsigned with_tail = 0; with_tail < 2; with_tail++) begin
          int unsigned rows = (with_tail != 0) ? full_rows : (words + depth - 1) / depth;
          int unsigned tail = (with_tail != 0) ? tail_words : 0;
          int unsigned count = rows * cols;
          longint unsigned area = count * macro_area(macro) + tail * word_width * FlopBitArea;
          if (with_tail != 0 && (rows == 0 || tail == 0 || tail * word_width > FlopBits)) begin
            continue;
          end
          if (area < best_area || (area == best_area && count < best_count)) begin
            best = '{macro: macro, lanes: lanes, rows: rows, tail_words: tail};
            best_area = area;
            best_count = count;
          end
        end
      end
    end
    return best;
  endfunction

  `DIF_ASSERT_INIT(SizeNonZero_A, DEPTH > 0 && WIDTH > 0)
  `DIF_ASSERT(RdAddrKnown_A, rd_en_i |-> !$isunknown(rd_addr_i), clk_i, 1'b1)
  `DIF_ASSERT(WrAddrKnown_A, wr_en_i |-> !$isunknown(wr_addr_i), clk_i, 1'b1)

  if (DEPTH < (1 << AW)) begin : gen_range_check
    `DIF_ASSERT(RdAddrInRange_A, rd_en_i |-> rd_addr_i < AW'(DEPTH), clk_i, 1'b1)
    `DIF_ASSERT(WrAddrInRange_A, wr_en_i |-> wr_addr_i < AW'(DEPTH), clk_i, 1'b1)
  end

  if (Bits <= FlopBits) begin : gen_flops
    logic [WIDTH-1:0] read_table[1 << AW];
    logic [WIDTH-1:0] rd_data_q;

    for (genvar entry = 0; entry < DEPTH; entry++) begin : gen_entry
      logic [WIDTH-1:0] entry_q;

      // Write masked bits
      always_ff @(posedge clk_i) begin
        if (wr_en_i && wr_addr_i == AW'(entry)) begin
          entry_q <= (entry_q & ~wr_mask_i) | (wr_data_i & wr_mask_i);
        end
      end

      assign read_table[entry] = entry_q;
    end

    // Read zero past the last entry
    for (genvar entry = DEPTH; entry < (1 << AW); entry++) begin : gen_spare_entry
      assign read_table[entry] = '0;
    end

    // Read before the write lands
    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        rd_data_q <= read_table[rd_addr_i];
      end
    end

    assign rd_data_o = rd_data_q;

  end else begin : gen_macros
    localparam plan_t Plan = pick_plan();
    localparam macro_e Macro = Plan.macro;
    localparam int unsigned Lanes = Plan.lanes;
    localparam int unsigned Rows = Plan.rows;
    localparam int unsigned TailWords = Plan.tail_words;
    localparam int unsigned MacroDepth = macro_depth(Macro);
    localparam int unsigned MacroWidth = macro_width(Macro);
    localparam int unsigned MacroAw = $clog2(MacroDepth);
    localparam int unsigned LaneAw = $clog2(Lanes);
    localparam int unsigned LaneW = (Lanes > 1) ? LaneAw : 1;
    localparam int unsigned WordWidth = Lanes * WIDTH;
    localparam int unsigned Cols = (WordWidth + MacroWidth - 1) / MacroWidth;
    localparam int unsigned PadWidth = Cols * MacroWidth;
    localparam int unsigned AllRows = Rows + ((TailWords > 0) ? 1 : 0);
    localparam int unsigned RowAw = (AllRows > 1) ? $clog2(AllRows) : 1;
    localparam int unsigned RowSlots = 1 << RowAw;
    localparam int unsigned WordAw = RowAw + MacroAw;
    localparam int unsigned Groups = (WIDTH + MacroWidth - 1) / MacroWidth;

    logic [  WordAw-1:0] rd_word;
    logic [  WordAw-1:0] wr_word;
    logic [   RowAw-1:0] rd_row;
    logic [   RowAw-1:0] wr_row;
    logic [   LaneW-1:0] wr_lane;
    logic [PadWidth-1:0] wr_data;
    logic [PadWidth-1:0] wr_mask;
    logic [PadWidth-1:0] row_data[RowSlots];

    // Split addresses into word and lane
    always_comb begin
      rd_word = '0;
      wr_word = '0;
      rd_word[AW-LaneAw-1:0] = rd_addr_i[AW-1:LaneAw];
      wr_word[AW-LaneAw-1:0] = wr_addr_i[AW-1:LaneAw];
      wr_lane = LaneW'(wr_addr_i & AW'(Lanes - 1));
    end

    assign rd_row = rd_word[MacroAw+:RowAw];
    assign wr_row = wr_word[MacroAw+:RowAw];

    // Place the write in its lane
    always_comb begin
      wr_data = '0;
      wr_mask = '0;
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        wr_data[lane*WIDTH+:WIDTH] = wr_data_i;
        if (wr_lane == LaneW'(lane)) begin
          wr_mask[lane*WIDTH+:WIDTH] = wr_mask_i;
        end
      end
    end

    for (genvar row = 0; row < Rows; row++) begin : gen_row
      logic rd_enable;
      logic wr_enable;

      assign rd_enable = rd_en_i && (rd_row == RowAw'(row));
      assign wr_enable = wr_en_i && (wr_row == RowAw'(row));

      for (genvar col = 0; col < Cols; col++) begin : gen_col
        if (Macro == Regfile128x64) begin : gen_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (rd_enable),
              .raddr_in (rd_word[MacroAw-1:0]),
              .rdata_out(row_data[row][col*MacroWidth+:MacroWidth]),
              .wclk     (clk_i),
              .wen_in   (wr_enable),
              .waddr_in (wr_word[MacroAw-1:0]),
              .wdata_in (wr_data[col*MacroWidth+:MacroWidth]),
              .wmask_in (wr_mask[col*MacroWidth+:MacroWidth])
          );
        end else if (Macro == Regfile64x64) begin : gen_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (rd_enable),
              .raddr_in (rd_word[MacroAw-1:0]),
              .rdata_out(row_data[row][col*MacroWidth+:MacroWidth]),
              .wclk     (clk_i),
              .wen_in   (wr_enable),
              .waddr_in (wr_word[MacroAw-1:0]),
              .wdata_in (wr_data[col*MacroWidth+:MacroWidth]),
              .wmask_in (wr_mask[col*MacroWidth+:MacroWidth])
          );
        end else begin : gen_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk_i),
              .ren_in   (rd_enable),
              .raddr_in (rd_word[MacroAw-1:0]),
              .rdata_out(row_data[row][col*MacroWidth+:MacroWidth]),
              .wclk     (clk_i),
              .wen_in   (wr_enable),
              .waddr_in (wr_word[MacroAw-1:0]),
              .wdata_in (wr_data[col*MacroWidth+:MacroWidth]),
              .wmask_in (wr_mask[col*MacroWidth+:MacroWidth])
          );
        end
      end
    end

    // Keep the words past the last full row in flops
    if (TailWords > 0) begin : gen_tail
      localparam int unsigned TailAw = (TailWords > 1) ? $clog2(TailWords) : 1;

      logic [WordWidth-1:0] tail_table[1 << TailAw];
      logic [WordWidth-1:0] tail_data_q;
      logic [   TailAw-1:0] rd_index;
      logic [   TailAw-1:0] wr_index;

      assign rd_index = TailAw'(rd_word[MacroAw-1:0]);
      assign wr_index = TailAw'(wr_word[MacroAw-1:0]);

      for (genvar word = 0; word < TailWords; word++) begin : gen_word
        logic [WordWidth-1:0] word_q;

        // Write masked bits
        always_ff @(posedge clk_i) begin
          if (wr_en_i && wr_row == RowAw'(Rows) && wr_index == TailAw'(word)) begin
            word_q <= (word_q & ~wr_mask[WordWidth-1:0]) | (wr_data[WordWidth-1:0] & wr_mask[WordWidth-1:0]);
          end
        end

        assign tail_table[word] = word_q;
      end

      for (genvar word = TailWords; word < (1 << TailAw); word++) begin : gen_spare_word
        assign tail_table[word] = '0;
      end

      // Read before the write lands
      always_ff @(posedge clk_i) begin
        if (rd_en_i && rd_row == RowAw'(Rows)) begin
          tail_data_q <= tail_table[rd_index];
        end
      end

      always_comb begin
        row_data[Rows] = '0;
        row_data[Rows][WordWidth-1:0] = tail_data_q;
      end
    end

    // Tie off unused row slots
    // The read mux covers every value of the row index, so a stray address reads zero
    // in both simulation and the netlist.
    for (genvar row = AllRows; row < RowSlots; row++) begin : gen_spare_row
      assign row_data[row] = '0;
    end

    // Select and hold the read, one group of output bits at a time
    // Each group has its own copy of the read state, kept apart from the other
    // copies and from equal registers of other tables, so that no one register
    // drives the hold select of every table.
    for (genvar group = 0; group < Groups; group++) begin : gen_group
      localparam int unsigned Low = group * MacroWidth;
      localparam int unsigned Width = (WIDTH - Low < MacroWidth) ? WIDTH - Low : MacroWidth;

      (* keep *) logic rd_valid_q;
      (* keep *) logic [RowAw-1:0] rd_row_q;
      logic [Lanes-1:0][WIDTH-1:0] rd_lanes;
      logic [Width-1:0] rd_bits;
      logic [Width-1:0] rd_hold_q;

      // Track the row being read
      always_ff @(posedge clk_i) begin
        rd_valid_q <= rd_en_i;
        if (rd_en_i) begin
          rd_row_q <= rd_row;
        end
      end

      assign rd_lanes = row_data[rd_row_q][WordWidth-1:0];

      // Pick the lane of the read
      if (Lanes > 1) begin : gen_lane
        (* keep *) logic [LaneW-1:0] rd_lane_q;

        always_ff @(posedge clk_i) begin
          if (rd_en_i) begin
            rd_lane_q <= LaneW'(rd_addr_i & AW'(Lanes - 1));
          end
        end

        assign rd_bits = rd_lanes[rd_lane_q][Low+:Width];
      end else begin : gen_word
        assign rd_bits = rd_lanes[0][Low+:Width];
      end

      // Hold the last read word
      // The macros do not promise to keep their output after a read, so the word is
      // kept here and muxed back in on cycles that follow no read.
      always_ff @(posedge clk_i) begin
        if (rd_valid_q) begin
          rd_hold_q <= rd_bits;
        end
      end

      assign rd_data_o[Low+:Width] = rd_valid_q ? rd_bits : rd_hold_q;
    end
  end

endmodule
