// L2 BTB

`include "dif_assert.svh"

module dif_btb_l2
  import dif_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Lookup in P1, result in P2
    input  logic                      rd_en_i,
    input  logic       [ VADDR_W-1:0] rd_start_i,
    output logic                      rd_lost_o,
    output logic                      p2_hit_o,
    output logic       [L2_WAY_W-1:0] p2_way_o,
    output btb_entry_t                p2_entry_o,

    // Training in T2, write in T3
    input  l2_train_t train_i,
    output logic      write_o,

    // Reset sweep
    input logic                sweep_i,
    input logic [L2_SET_W-1:0] sweep_set_i
);

  // Recent L2 write. way is final once the write has left T3.
  typedef struct packed {
    logic [L2_SET_W-1:0] set;
    logic [L2_TAG_W-1:0] tag;
    logic [L2_WAY_W-1:0] way;
    btb_entry_t          entry;
  } l2_forward_t;

  logic        [     L2_SETS-1:0][ L2_WAYS-1:0] valid_q;
  logic        [     L2_SETS-1:0][L2_WAY_W-1:0] pointer_q;
  l2_forward_t [L2_FWD_DEPTH-1:0]               forward_q;
  logic        [L2_FWD_DEPTH-1:0]               forward_valid_q;
  logic                                         t3_valid_q;
  logic                                         t3_way_known_q;
  logic        [     L2_WAYS-1:0]               t3_set_valid_q;
  logic        [    L2_WAY_W-1:0]               t3_pointer_q;

  // Choose the way of the write in T3
  logic        [    L2_WAY_W-1:0]               write_way;
  logic                                         use_pointer;

  always_comb begin
    write_way   = t3_pointer_q;
    use_pointer = 1'b1;
    if (t3_way_known_q) begin
      write_way   = forward_q[0].way;
      use_pointer = 1'b0;
    end else begin
      for (int way = L2_WAYS - 1; way >= 0; way--) begin
        if (!t3_set_valid_q[way]) begin
          write_way   = L2_WAY_W'(way);
          use_pointer = 1'b0;
        end
      end
    end
  end

  assign write_o   = t3_valid_q;
  assign rd_lost_o = t3_valid_q;

  // Find the newest write of the block's set and tag
  // The newest entry may still be in T3, where its way is chosen in this cycle.
  logic        [L2_SET_W-1:0] train_set;
  logic        [L2_TAG_W-1:0] train_tag;
  l2_forward_t                forward_newest;
  logic                       forward_hit;
  logic        [L2_WAY_W-1:0] forward_way;
  btb_entry_t                 forward_entry;

  assign train_set = l2_set(train_i.start);
  assign train_tag = l2_tag(train_i.start);

  always_comb begin
    forward_newest = forward_q[0];
    if (t3_valid_q) begin
      forward_newest.way = write_way;
    end
  end

  always_comb begin
    forward_hit   = 1'b0;
    forward_way   = '0;
    forward_entry = '0;
    for (int index = L2_FWD_DEPTH - 1; index >= 0; index--) begin
      l2_forward_t candidate;
      candidate = (index == 0) ? forward_newest : forward_q[index];
      if (forward_valid_q[index] && (candidate.set == train_set) &&
          (candidate.tag == train_tag)) begin
        forward_hit   = 1'b1;
        forward_way   = candidate.way;
        forward_entry = candidate.entry;
      end
    end
  end

  // Decide the write in T2
  logic                train_write;
  logic                train_way_known;
  logic [L2_WAY_W-1:0] train_way;

  always_comb begin
    train_write = 1'b0;
    if (train_i.valid && !train_i.meta.lost) begin
      if (forward_hit) begin
        train_write = forward_entry != train_i.entry;
      end else if (!train_i.meta.hit) begin
        train_write = 1'b1;
      end else begin
        train_write = train_i.used != train_i.entry;
      end
    end
  end

  assign train_way_known = forward_hit || train_i.meta.hit;
  assign train_way       = forward_hit ? forward_way : train_i.meta.way;

  // Read the set's valid bits and pointer in T2, bypassing the write in T3
  // This keeps the 1,024-set select off the path to the RAM enables in T3.
  logic [ L2_WAYS-1:0] train_set_valid;
  logic [L2_WAY_W-1:0] train_pointer;

  always_comb begin
    train_set_valid = valid_q[train_set];
    train_pointer   = pointer_q[train_set];
    if (t3_valid_q && (forward_q[0].set == train_set)) begin
      train_set_valid[write_way] = 1'b1;
      if (use_pointer) begin
        train_pointer = t3_pointer_q + 1'b1;
      end
    end
  end

  // Update the write buffer, valid bits and pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t3_valid_q      <= 1'b0;
      forward_valid_q <= '0;
      valid_q         <= '0;
      pointer_q       <= '0;
    end else begin
      t3_valid_q <= train_write;
      if (train_write) begin
        forward_valid_q <= {forward_valid_q[L2_FWD_DEPTH-2:0], 1'b1};
      end
      if (t3_valid_q) begin
        valid_q[forward_q[0].set][write_way] <= 1'b1;
        if (use_pointer) begin
          pointer_q[forward_q[0].set] <= t3_pointer_q + 1'b1;
        end
      end
    end
  end

  // Load the set state on every block, because the write decision is late
  always_ff @(posedge clk_i) begin
    if (train_i.valid) begin
      t3_set_valid_q <= train_set_valid;
      t3_pointer_q   <= train_pointer;
    end
  end

  // Shift the write buffer, filling in the way chosen in T3
  always_ff @(posedge clk_i) begin
    if (train_write) begin
      t3_way_known_q <= train_way_known;
      forward_q <= {
        forward_q[L2_FWD_DEPTH-2:1],
        forward_newest,
        l2_forward_t'{set: train_set, tag: train_tag, way: train_way, entry: train_i.entry}
      };
    end else if (t3_valid_q) begin
      forward_q[0].way <= write_way;
    end
  end

  // Read the set in P1 unless a write or the sweep holds the port
  logic                read;
  logic [L2_SET_W-1:0] read_set;
  logic                p2_read_q;
  logic [L2_TAG_W-1:0] p2_tag_q;
  logic [ L2_WAYS-1:0] p2_valid_q;

  assign read     = rd_en_i && !t3_valid_q && !sweep_i;
  assign read_set = l2_set(rd_start_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p2_read_q  <= 1'b0;
      p2_valid_q <= '0;
    end else begin
      p2_read_q  <= read;
      p2_valid_q <= valid_q[read_set];
    end
  end

  always_ff @(posedge clk_i) begin
    if (read) begin
      p2_tag_q <= l2_tag(rd_start_i);
    end
  end

  // Keep one RAM per way, because the macros have no write mask
  l2_line_t [L2_WAYS-1:0] p2_lines;

  for (genvar way = 0; way < L2_WAYS; way++) begin : gen_way
    logic                    write_here;
    logic                    enable;
    logic     [L2_SET_W-1:0] address;
    l2_line_t                write_data;

    assign write_here = sweep_i || (t3_valid_q && (write_way == L2_WAY_W'(way)));
    assign enable = write_here || read;
    assign address = sweep_i ? sweep_set_i : (t3_valid_q ? forward_q[0].set : read_set);
    assign write_data = sweep_i ? '0 : l2_line_t'{
            tag: forward_q[0].tag,
            entry: forward_q[0].entry
        };

    dif_ram_1rw #(
        .DEPTH(L2_SETS),
        .WIDTH($bits(l2_line_t))
    ) u_ram (
        .clk_i  (clk_i),
        .en_i   (enable),
        .we_i   (write_here),
        .addr_i (address),
        .wdata_i(write_data),
        .rdata_o(p2_lines[way])
    );
  end

  // Pick the lowest hitting way in P2
  always_comb begin
    p2_hit_o   = 1'b0;
    p2_way_o   = '0;
    p2_entry_o = '0;
    for (int way = L2_WAYS - 1; way >= 0; way--) begin
      if (p2_read_q && p2_valid_q[way] && (p2_lines[way].tag == p2_tag_q)) begin
        p2_hit_o   = 1'b1;
        p2_way_o   = L2_WAY_W'(way);
        p2_entry_o = p2_lines[way].entry;
      end
    end
  end

  `DIF_ASSERT_NEVER(SweepAndWrite_A, sweep_i && t3_valid_q, clk_i, rst_ni)
  `DIF_ASSERT_NEVER(TrainInSweep_A, sweep_i && train_i.valid, clk_i, rst_ni)
  `DIF_ASSERT_KNOWN(TrainValidKnown_A, train_i.valid, clk_i, rst_ni)
  `DIF_ASSERT_KNOWN(WriteKnown_A, t3_valid_q, clk_i, rst_ni)
  `DIF_ASSERT(WriteWayKnown_A, t3_valid_q |-> !$isunknown(write_way), clk_i, rst_ni)
  `DIF_ASSERT(ReadStartKnown_A, rd_en_i |-> !$isunknown(rd_start_i), clk_i, rst_ni)
  `DIF_ASSERT(LostHasNoHit_A, train_i.valid && train_i.meta.lost |-> !train_i.meta.hit, clk_i,
              rst_ni)
  `DIF_ASSERT(P2Known_A, p2_read_q |-> !$isunknown({p2_hit_o, p2_way_o}), clk_i, rst_ni)
  `DIF_COVER(ForwardedWrite_C, train_write && forward_hit, clk_i, rst_ni)
  `DIF_COVER(ForwardedSkip_C, train_i.valid && !train_i.meta.lost && forward_hit && !train_write,
             clk_i, rst_ni)
  `DIF_COVER(PointerReplace_C, t3_valid_q && use_pointer, clk_i, rst_ni)
  `DIF_COVER(LostRead_C, rd_en_i && rd_lost_o, clk_i, rst_ni)

endmodule
