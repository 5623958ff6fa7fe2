// Micro-op cache fills from decode

`include "dif_assert.svh"

module dif_uop_fill
  import dif_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input flush_t                 flush_i,
    input logic   [FTQ_IDX_W-1:0] ftq_head_i,

    // Block leaving predecode for the aligner, of which only the key and the end serve here
    input logic                  block_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input pd_block_t             block_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                  block_no_fill_i,
    input logic      [PPN_W-1:0] block_ppn_i,

    // Its predecode information, one cycle later
    input logic                     pd_info_valid_i,
    input logic     [FTQ_IDX_W-1:0] pd_info_idx_i,
    input pd_info_t                 pd_info_i,

    // Decode group taken by the queue
    input logic [DECODE_WIDTH-1:0] dec_valid_i,
    input uop_t [DECODE_WIDTH-1:0] dec_uops_i,

    output logic     fill_valid_o,
    output uc_fill_t fill_o,

    // Block skipped because both collectors were busy, for the trace
    output logic                 busy_skip_o,
    output logic [FTQ_IDX_W-1:0] busy_skip_idx_o
);

  localparam int unsigned Collectors = 2;

  typedef enum logic [1:0] {
    COL_IDLE    = 2'd0,
    COL_COLLECT = 2'd1,
    COL_DONE    = 2'd2
  } col_state_e;

  // Keep the decoded fields, and mark an illegal instruction, whose other exception fields follow
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic uc_uop_t store(uop_t uop);
    uc_uop_t stored;
    stored          = '0;
    stored.offset   = uop.offset;
    stored.rvc      = uop.rvc;
    stored.raw      = uop.raw;
    stored.op       = uop.op;
    stored.fu       = uop.fu;
    stored.rd_type  = uop.rd_type;
    stored.rd       = uop.rd;
    stored.rs1_type = uop.rs1_type;
    stored.rs1      = uop.rs1;
    stored.rs2_type = uop.rs2_type;
    stored.rs2      = uop.rs2;
    stored.rs3_type = uop.rs3_type;
    stored.rs3      = uop.rs3;
    stored.imm      = uop.imm;
    stored.rm       = uop.rm;
    stored.aq       = uop.aq;
    stored.rl       = uop.rl;
    stored.br_kind  = uop.br_kind;
    stored.illegal  = uop.exc_valid && uop.exc_cause == EXC_ILLEGAL;
    return stored;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  col_state_e [Collectors-1:0]                state_q;
  logic       [Collectors-1:0][FTQ_IDX_W-1:0] idx_q;
  uc_fill_t   [Collectors-1:0]                fill_q;
  logic       [Collectors-1:0]                info_seen_q;
  logic       [Collectors-1:0]                faulted_q;

  // Skip blocks that may not be cached or hold no instruction
  logic                                       eligible;
  logic                                       carry_out;

  assign eligible  = !block_no_fill_i && |block_i.inst_end &&
                     !(block_i.carry_in && block_i.start[PAGE_OFFSET_W-1:0] == '0);
  assign carry_out = !block_i.taken && !block_i.inst_end[block_i.end_offset];

  // Pick the first idle collector
  logic [Collectors-1:0] capture;

  always_comb begin
    logic found;
    found = 1'b0;
    for (int c = 0; c < Collectors; c++) begin
      capture[c] = block_valid_i && eligible && !found && state_q[c] == COL_IDLE &&
          !flush_drops(flush_i, ftq_head_i, block_i.ftq_idx);
      found = found || state_q[c] == COL_IDLE;
    end
  end

  assign busy_skip_o = block_valid_i && eligible && !(|capture) && !flush_drops(
      flush_i, ftq_head_i, block_i.ftq_idx
  );
  assign busy_skip_idx_o = block_i.ftq_idx;

  // Send the first finished collector
  logic [Collectors-1:0] send;

  always_comb begin
    logic found;
    found        = 1'b0;
    fill_valid_o = 1'b0;
    fill_o       = '0;
    for (int c = 0; c < Collectors; c++) begin
      send[c] = !found && state_q[c] == COL_DONE;
      if (send[c]) begin
        fill_valid_o = 1'b1;
        fill_o       = fill_q[c];
      end
      found = found || state_q[c] == COL_DONE;
    end
  end

  // Collect each block's lanes in order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= {Collectors{COL_IDLE}};
      idx_q       <= '0;
      fill_q      <= '0;
      info_seen_q <= '0;
      faulted_q   <= '0;
    end else begin
      for (int c = 0; c < Collectors; c++) begin
        logic [UC_COUNT_W-1:0] count;
        logic                  ended;
        logic                  faulted;

        count   = fill_q[c].count;
        ended   = 1'b0;
        faulted = faulted_q[c];
        if (state_q[c] == COL_COLLECT) begin
          for (int k = 0; k < DECODE_WIDTH; k++) begin
            if (dec_valid_i[k] && dec_uops_i[k].ftq_idx == idx_q[c] && !ended) begin
              fill_q[c].uops[count[$clog2(UC_BLOCK_UOPS)-1:0]] <= store(dec_uops_i[k]);
              count = count + 1'b1;
              ended = dec_uops_i[k].block_last;
              faulted = faulted || (dec_uops_i[k].exc_valid && dec_uops_i[k].exc_cause != EXC_ILLEGAL);
            end
          end
          fill_q[c].count <= count;
          faulted_q[c]    <= faulted;
          if (pd_info_valid_i && pd_info_idx_i == idx_q[c]) begin
            fill_q[c].pd_info <= pd_info_i;
            info_seen_q[c]    <= 1'b1;
          end
          if (ended) state_q[c] <= faulted ? COL_IDLE : COL_DONE;
        end

        if (send[c]) state_q[c] <= COL_IDLE;

        // Drop a block that the flush drops, and every block on a flush of all
        if (state_q[c] != COL_IDLE && flush_drops(flush_i, ftq_head_i, idx_q[c])) begin
          state_q[c] <= COL_IDLE;
        end

        if (capture[c]) begin
          state_q[c]                 <= COL_COLLECT;
          idx_q[c]                   <= block_i.ftq_idx;
          info_seen_q[c]             <= 1'b0;
          faulted_q[c]               <= 1'b0;
          fill_q[c]                  <= '0;
          fill_q[c].start            <= block_i.start;
          fill_q[c].carry_in         <= block_i.carry_in;
          fill_q[c].ppn              <= block_ppn_i;
          fill_q[c].end_offset       <= block_i.end_offset;
          fill_q[c].carry_out.valid  <= carry_out;
          fill_q[c].carry_out.parcel <= carry_out ? block_i.parcels[block_i.end_offset] : '0;
        end
      end
    end
  end

  // Assertions
  logic [Collectors-1:0] busy_same;

  always_comb begin
    for (int c = 0; c < Collectors; c++) begin
      busy_same[c] = state_q[c] != COL_IDLE && state_q[(c+1)%Collectors] != COL_IDLE &&
                     idx_q[c] == idx_q[(c+1)%Collectors];
    end
  end

  `DIF_ASSERT(FillInfoFirst_A, fill_valid_o |-> |(send & info_seen_q), clk_i, rst_ni)
  `DIF_ASSERT(FillCountRange_A,
              fill_valid_o |-> fill_o.count != '0 && fill_o.count <= UC_COUNT_W'(UC_BLOCK_UOPS),
              clk_i, rst_ni)
  `DIF_ASSERT_NEVER(FillTwoCollectorsOneBlock_A, |busy_same, clk_i, rst_ni)

endmodule
