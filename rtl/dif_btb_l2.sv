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

    // Request in T2, read in T3, compare in T4, write in T5
    input  l2_train_t train_i,
    output logic      write_o,

    // Reset sweep
    input logic                sweep_i,
    input logic [L2_SET_W-1:0] sweep_set_i
);

  // Accepted update, kept for the request rule
  typedef struct packed {
    logic [L2_SET_W-1:0] set;
    logic [L2_TAG_W-1:0] tag;
    btb_entry_t          entry;
  } l2_recent_t;

  l2_recent_t [L2_FWD_DEPTH-1:0] recent_q;
  logic       [L2_FWD_DEPTH-1:0] recent_valid_q;
  logic       [L2_FWD_DEPTH-1:0] recent_replaced_q;
  logic       [L2_FWD_DEPTH-1:0] recent_mark;
  logic                          read_q;
  logic                          compare_q;
  logic                          write_q;
  logic       [    L2_SET_W-1:0] update_set_q;
  logic       [    L2_TAG_W-1:0] update_tag_q;
  btb_entry_t                    update_entry_q;
  logic       [       SLOTS-1:0] update_mask_q;
  l2_line_t   [     L2_WAYS-1:0] lines;

  // Find the newest accepted update of the block's set and tag
  logic       [    L2_SET_W-1:0] train_set;
  logic       [    L2_TAG_W-1:0] train_tag;
  logic                          recent_hit;
  logic                          recent_replaced;
  btb_entry_t                    recent_entry;

  assign train_set = l2_set(train_i.start);
  assign train_tag = l2_tag(train_i.start);

  always_comb begin
    recent_hit      = 1'b0;
    recent_replaced = 1'b0;
    recent_entry    = '0;
    for (int index = L2_FWD_DEPTH - 1; index >= 0; index--) begin
      if (recent_valid_q[index] && (recent_q[index].set == train_set) &&
          (recent_q[index].tag == train_tag)) begin
        recent_hit      = 1'b1;
        recent_replaced = recent_replaced_q[index];
        recent_entry    = recent_q[index].entry;
      end
    end
  end

  // Request an update where the L2 may not hold the new entry
  logic request;
  logic accept;

  always_comb begin
    request = 1'b0;
    if (train_i.valid) begin
      if (recent_hit) begin
        request = recent_replaced || !btb_match(recent_entry, train_i.entry, train_i.mask);
      end else if (train_i.meta.lost) begin
        request = train_i.l1_found && !train_i.l1_holds;
      end else if (!train_i.meta.hit) begin
        request = 1'b1;
      end else begin
        request = !train_i.l2_same || !btb_match(train_i.used, train_i.entry, train_i.mask);
      end
    end
  end

  // Drop a request that would read before the write of the update ahead. In
  // the compare cycle this waits for the compare, which ends in registers and
  // never reaches the RAM enables in the same cycle.
  logic write_needed;

  assign accept = request && !read_q && !(compare_q && write_needed);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q            <= 1'b0;
      compare_q         <= 1'b0;
      write_q           <= 1'b0;
      recent_valid_q    <= '0;
      recent_replaced_q <= '0;
    end else begin
      read_q    <= accept;
      compare_q <= read_q;
      write_q   <= compare_q && write_needed;
      if (accept) begin
        recent_valid_q <= {recent_valid_q[L2_FWD_DEPTH-2:0], 1'b1};
        recent_replaced_q <= {
          recent_replaced_q[L2_FWD_DEPTH-2:0] | recent_mark[L2_FWD_DEPTH-2:0], 1'b0
        };
      end else begin
        recent_replaced_q <= recent_replaced_q | recent_mark;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      update_set_q   <= train_set;
      update_tag_q   <= train_tag;
      update_entry_q <= train_i.entry;
      update_mask_q  <= train_i.mask;
      recent_q <= {
        recent_q[L2_FWD_DEPTH-2:0],
        l2_recent_t'{set: train_set, tag: train_tag, entry: train_i.entry}
      };
    end
  end

  // Compare the set as read in the cycle before
  logic [L2_WAYS-1:0] update_hit;
  logic [L2_WAYS-1:0] update_same;
  logic [L2_WAYS-1:0] update_invalid;

  for (genvar way = 0; way < L2_WAYS; way++) begin : gen_check
    assign update_hit[way] = lines[way].valid && (lines[way].tag == update_tag_q);
    assign update_same[way] = btb_match(lines[way].entry, update_entry_q, update_mask_q);
    assign update_invalid[way] = !lines[way].valid;
  end

  // Take the hit way, else the lowest invalid, else the pointer's way
  logic [L2_WAY_W-1:0] pointer;
  logic [L2_WAY_W-1:0] write_way;
  logic                found_way;
  logic                use_pointer;
  logic                same_entry;
  logic                write_round;

  always_comb begin
    pointer = '0;
    for (int way = L2_WAYS - 1; way >= 1; way--) begin
      if (lines[way].round != lines[0].round) begin
        pointer = L2_WAY_W'(way);
      end
    end
  end

  always_comb begin
    write_way  = pointer;
    found_way  = 1'b0;
    same_entry = 1'b0;
    for (int way = L2_WAYS - 1; way >= 0; way--) begin
      if (update_invalid[way]) begin
        write_way = L2_WAY_W'(way);
        found_way = 1'b1;
      end
    end
    for (int way = L2_WAYS - 1; way >= 0; way--) begin
      if (update_hit[way]) begin
        write_way  = L2_WAY_W'(way);
        found_way  = 1'b1;
        same_entry = update_same[way];
      end
    end
  end

  assign use_pointer  = !found_way;
  assign write_needed = !same_entry;
  assign write_round  = lines[write_way].round ^ use_pointer;

  // Hold the chosen way for the write in the next cycle
  logic [L2_WAY_W-1:0] write_way_q;
  logic                write_round_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_way_q   <= '0;
      write_round_q <= 1'b0;
    end else if (compare_q) begin
      write_way_q   <= write_way;
      write_round_q <= write_round;
    end
  end

  assign write_o = write_q;

  // Mark the updates whose tag a replacement takes, at the end of its compare
  // cycle. A lookup made before the write can still hit that tag, so a block
  // that finds its update marked must ask again. The request of the write
  // cycle sees the mark, and one in the compare cycle is never accepted.
  for (genvar index = 0; index < L2_FWD_DEPTH; index++) begin : gen_mark
    assign recent_mark[index] = compare_q && use_pointer && recent_valid_q[index] &&
        (recent_q[index].set == update_set_q) && (recent_q[index].tag == lines[pointer].tag);
  end

  // Read in P1 unless an update or the sweep holds the port
  logic                read;
  logic [L2_SET_W-1:0] read_set;
  logic                p2_read_q;
  logic [L2_TAG_W-1:0] p2_tag_q;

  assign rd_lost_o = read_q || write_q;
  assign read      = rd_en_i && !rd_lost_o && !sweep_i;
  assign read_set  = l2_set(rd_start_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p2_read_q <= 1'b0;
    end else begin
      p2_read_q <= read;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read) begin
      p2_tag_q <= l2_tag(rd_start_i);
    end
  end

  // Keep one RAM per way, because the macros have no write mask
  for (genvar way = 0; way < L2_WAYS; way++) begin : gen_way
    logic                    write_here;
    logic                    enable;
    logic     [L2_SET_W-1:0] address;
    l2_line_t                write_data;

    assign write_here = sweep_i || (write_q && (write_way_q == L2_WAY_W'(way)));
    assign enable = sweep_i || read || read_q || write_here;
    assign address = sweep_i ? sweep_set_i : (rd_lost_o ? update_set_q : read_set);
    assign write_data = sweep_i ? '0 : l2_line_t'{
            valid: 1'b1,
            round: write_round_q,
            tag: update_tag_q,
            entry: update_entry_q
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
        .rdata_o(lines[way])
    );
  end

  // Pick the hitting way in P2
  logic [L2_WAYS-1:0] p2_hits;

  for (genvar way = 0; way < L2_WAYS; way++) begin : gen_hit
    assign p2_hits[way] = p2_read_q && lines[way].valid && (lines[way].tag == p2_tag_q);
  end

  always_comb begin
    p2_hit_o   = 1'b0;
    p2_way_o   = '0;
    p2_entry_o = '0;
    for (int way = L2_WAYS - 1; way >= 0; way--) begin
      if (p2_hits[way]) begin
        p2_hit_o   = 1'b1;
        p2_way_o   = L2_WAY_W'(way);
        p2_entry_o = lines[way].entry;
      end
    end
  end

  `DIF_ASSERT_NEVER(SweepAndUpdate_A, sweep_i && (read_q || compare_q || write_q), clk_i, rst_ni)
  `DIF_ASSERT_NEVER(TrainInSweep_A, sweep_i && train_i.valid, clk_i, rst_ni)
  `DIF_ASSERT(UpdatesOverlap_A, $onehot0({read_q, compare_q, write_q}), clk_i, rst_ni)
  `DIF_ASSERT(WriteAfterCompare_A, write_q |-> $past(compare_q), clk_i, rst_ni)
  `DIF_ASSERT_KNOWN(TrainValidKnown_A, train_i.valid, clk_i, rst_ni)
  `DIF_ASSERT_KNOWN(UpdateKnown_A, {read_q, compare_q, write_q}, clk_i, rst_ni)
  `DIF_ASSERT(WriteWayKnown_A, compare_q |-> !$isunknown({write_needed, write_way}), clk_i, rst_ni)
  `DIF_ASSERT(ReadStartKnown_A, rd_en_i |-> !$isunknown(rd_start_i), clk_i, rst_ni)
  `DIF_ASSERT(LostHasNoHit_A, train_i.valid && train_i.meta.lost |-> !train_i.meta.hit, clk_i,
              rst_ni)
  `DIF_ASSERT(HoldsImpliesFound_A, train_i.valid && train_i.l1_holds |-> train_i.l1_found, clk_i,
              rst_ni)
  `DIF_ASSERT(P2Known_A, p2_read_q |-> !$isunknown({p2_hit_o, p2_way_o}), clk_i, rst_ni)
  `DIF_ASSERT(OneTagPerSet_A, p2_read_q |-> $onehot0(p2_hits), clk_i, rst_ni)
  `DIF_ASSERT(UpdateOneHit_A, compare_q |-> $onehot0(update_hit), clk_i, rst_ni)
  `DIF_COVER(UpdateSame_C, compare_q && !write_needed, clk_i, rst_ni)
  `DIF_COVER(UpdateHitWrite_C, compare_q && write_needed && |update_hit, clk_i, rst_ni)
  `DIF_COVER(PointerReplace_C, compare_q && use_pointer, clk_i, rst_ni)
  `DIF_COVER(RecentMark_C, |(recent_mark & ~recent_replaced_q), clk_i, rst_ni)
  `DIF_COVER(
      ReplacedRequest_C,
      train_i.valid && recent_hit && recent_replaced && !train_i.meta.lost && train_i.meta.hit,
      clk_i, rst_ni)
  `DIF_ASSERT_NEVER(MarkWithAccept_A, (|recent_mark) && accept, clk_i, rst_ni)
  `DIF_COVER(AcceptInCompare_C, accept && compare_q, clk_i, rst_ni)
  `DIF_COVER(RequestDropped_C, request && !accept, clk_i, rst_ni)
  `DIF_COVER(RecentSkip_C, train_i.valid && recent_hit && !request, clk_i, rst_ni)
  `DIF_COVER(LostRequest_C, accept && train_i.meta.lost, clk_i, rst_ni)
  `DIF_COVER(LostRead_C, rd_en_i && rd_lost_o, clk_i, rst_ni)

endmodule
