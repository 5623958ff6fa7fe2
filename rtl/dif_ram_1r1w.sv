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

  typedef enum int unsigned {
    Regfile128x64,
    Regfile64x64,
    Regfile32x46,
    NumMacros
  } macro_e;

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

  // Pick the macro that leaves the fewest unused bits, then the fewest macros
  function automatic macro_e pick_macro();
    macro_e best = Regfile128x64;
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
    localparam macro_e Macro = pick_macro();
    localparam int unsigned MacroDepth = macro_depth(Macro);
    localparam int unsigned MacroWidth = macro_width(Macro);
    localparam int unsigned MacroAw = $clog2(MacroDepth);
    localparam int unsigned Rows = (DEPTH + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Cols = (WIDTH + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowAw = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PadWidth = Cols * MacroWidth;
    localparam int unsigned RowSlots = 1 << RowAw;

    logic [RowAw+MacroAw-1:0] rd_addr;
    logic [RowAw+MacroAw-1:0] wr_addr;
    logic [        RowAw-1:0] rd_row;
    logic [        RowAw-1:0] wr_row;
    logic [     PadWidth-1:0] wr_data;
    logic [     PadWidth-1:0] wr_mask;
    logic [     PadWidth-1:0] row_data   [RowSlots];
    logic [        RowAw-1:0] rd_row_q;
    logic                     rd_valid_q;
    logic [        WIDTH-1:0] rd_word;
    logic [        WIDTH-1:0] rd_hold_q;

    // Split addresses into row and macro address
    always_comb begin
      rd_addr = '0;
      wr_addr = '0;
      rd_addr[AW-1:0] = rd_addr_i;
      wr_addr[AW-1:0] = wr_addr_i;
    end

    assign rd_row = rd_addr[MacroAw+:RowAw];
    assign wr_row = wr_addr[MacroAw+:RowAw];

    // Pad data with masked-off bits
    always_comb begin
      wr_data = '0;
      wr_mask = '0;
      wr_data[WIDTH-1:0] = wr_data_i;
      wr_mask[WIDTH-1:0] = wr_mask_i;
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
              .raddr_in (rd_addr[MacroAw-1:0]),
              .rdata_out(row_data[row][col*MacroWidth+:MacroWidth]),
              .wclk     (clk_i),
              .wen_in   (wr_enable),
              .waddr_in (wr_addr[MacroAw-1:0]),
              .wdata_in (wr_data[col*MacroWidth+:MacroWidth]),
              .wmask_in (wr_mask[col*MacroWidth+:MacroWidth])
          );
        end else if (Macro == Regfile64x64) begin : gen_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (rd_enable),
              .raddr_in (rd_addr[MacroAw-1:0]),
              .rdata_out(row_data[row][col*MacroWidth+:MacroWidth]),
              .wclk     (clk_i),
              .wen_in   (wr_enable),
              .waddr_in (wr_addr[MacroAw-1:0]),
              .wdata_in (wr_data[col*MacroWidth+:MacroWidth]),
              .wmask_in (wr_mask[col*MacroWidth+:MacroWidth])
          );
        end else begin : gen_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk_i),
              .ren_in   (rd_enable),
              .raddr_in (rd_addr[MacroAw-1:0]),
              .rdata_out(row_data[row][col*MacroWidth+:MacroWidth]),
              .wclk     (clk_i),
              .wen_in   (wr_enable),
              .waddr_in (wr_addr[MacroAw-1:0]),
              .wdata_in (wr_data[col*MacroWidth+:MacroWidth]),
              .wmask_in (wr_mask[col*MacroWidth+:MacroWidth])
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
      rd_valid_q <= rd_en_i;
      if (rd_en_i) begin
        rd_row_q <= rd_row;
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

    assign rd_data_o = rd_valid_q ? rd_word : rd_hold_q;
  end

endmodule
