// Instruction cache fill buffers

`include "dif_assert.svh"

module dif_icache_fill
  import dif_pkg::*;
#(
    parameter int unsigned RESERVE = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Demand misses of the block's two lines
    input  logic [1:0]                req_valid_i,
    input  logic [1:0][IC_LINE_W-1:0] req_line_i,
    output logic [1:0]                req_ok_o,
    output logic [1:0][FILL_ID_W-1:0] req_id_o,

    // Prefetch misses
    input  logic                 pf_valid_i,
    input  logic [IC_LINE_W-1:0] pf_line_i,
    output logic [          1:0] pf_room_o,

    // Finished lines that a lookup finds before their install
    output logic [1:0]                  done_hit_o,
    output logic [1:0]                  done_ripe_o,
    output logic [1:0]                  done_error_o,
    output logic [1:0][2*IC_HALF_W-1:0] done_data_o,

    // Data for waiting parts
    input  logic [1:0][  FILL_ID_W-1:0] fwd_id_i,
    output logic [1:0]                  fwd_ready_o,
    output logic [1:0]                  fwd_error_o,
    output logic [1:0][2*IC_HALF_W-1:0] fwd_data_o,

    // Line install, one or both half lines a cycle
    output logic [            1:0] wr_left_o,
    input  logic [            1:0] wr_gnt_i,
    output logic [  IC_LINE_W-1:0] wr_line_o,
    output logic [   IC_WAY_W-1:0] wr_way_o,
    output logic [2*IC_HALF_W-1:0] wr_data_o,
    output logic [   IC_SET_W-1:0] victim_set_o,
    input  logic [   IC_WAY_W-1:0] victim_way_i,

    // FENCE.I
    input logic fence_i,

    // AXI4 read master
    output logic    axi_ar_valid_o,
    input  logic    axi_ar_ready_i,
    output axi_ar_t axi_ar_o,
    input  logic    axi_r_valid_i,
    output logic    axi_r_ready_o,
    input  axi_r_t  axi_r_i,

    // Events
    output logic fill_issued_o,
    output logic prefetch_issued_o
);

  localparam int unsigned CountW = $clog2(FILL_BUFFERS + 1);
  localparam logic [2:0] ArSize = 3'd5;
  localparam logic [3:0] ArCache = 4'b0010;
  localparam logic [2:0] ArProt = 3'b100;

  // Index of the first set bit
  function automatic logic [FILL_ID_W-1:0] first_id(logic [FILL_BUFFERS-1:0] bits);
    logic [FILL_ID_W-1:0] id;
    id = '0;
    for (int index = FILL_BUFFERS - 1; index >= 0; index--) begin
      if (bits[index]) begin
        id = FILL_ID_W'(index);
      end
    end
    return id;
  endfunction

  // Index of the last set bit
  function automatic logic [FILL_ID_W-1:0] last_id(logic [FILL_BUFFERS-1:0] bits);
    logic [FILL_ID_W-1:0] id;
    id = '0;
    for (int index = 0; index < FILL_BUFFERS; index++) begin
      if (bits[index]) begin
        id = FILL_ID_W'(index);
      end
    end
    return id;
  endfunction

  fill_state_e [FILL_BUFFERS-1:0] state_q;
  fill_state_e [FILL_BUFFERS-1:0] state_d;
  logic [FILL_BUFFERS-1:0][IC_LINE_W-1:0] line_q;
  logic [FILL_BUFFERS-1:0] demand_q;
  logic [FILL_BUFFERS-1:0] discard_q;
  logic [FILL_BUFFERS-1:0] error_q;
  logic [FILL_BUFFERS-1:0] beat_q;
  logic [FILL_BUFFERS-1:0][2*IC_HALF_W-1:0] data_q;

  logic ar_lock_q;
  logic [FILL_ID_W-1:0] ar_lock_id_q;

  logic [FILL_BUFFERS-1:0] free;
  logic [FILL_BUFFERS-1:0] live;
  logic [FILL_BUFFERS-1:0] pending;
  logic [FILL_BUFFERS-1:0] installable;
  logic [CountW-1:0] free_count;

  // Classify the buffers
  always_comb begin
    free_count = '0;
    for (int unsigned id = 0; id < FILL_BUFFERS; id++) begin
      free[id] = state_q[id] == FILL_FREE;
      live[id] = !free[id] && state_q[id] != FILL_LAST && !discard_q[id];
      pending[id] = state_q[id] == FILL_REQ;
      installable[id] = state_q[id] == FILL_FULL && !discard_q[id] && !error_q[id];
      free_count = free_count + CountW'(free[id]);
    end
  end

  // Room for one prefetch, and for two when a probe before it may still take a buffer
  assign pf_room_o[0] = free_count > CountW'(RESERVE);
  assign pf_room_o[1] = free_count > CountW'(RESERVE + 1);

  logic [1:0][FILL_BUFFERS-1:0] req_match;
  logic [1:0][FILL_BUFFERS-1:0] done_match;
  logic [FILL_BUFFERS-1:0] done;
  logic [FILL_BUFFERS-1:0] ripe_q;
  logic [1:0] req_merge;
  logic [1:0] req_alloc;
  logic [1:0][FILL_ID_W-1:0] alloc_id;
  logic [FILL_BUFFERS-1:0] free_after_lo;
  logic [FILL_BUFFERS-1:0] pf_match;
  logic pf_demand;
  logic pf_alloc;
  logic [FILL_ID_W-1:0] pf_id;

  // Merge a demand miss into a live buffer, else take a free one
  for (genvar port = 0; port < 2; port++) begin : gen_req
    for (genvar id = 0; id < FILL_BUFFERS; id++) begin : gen_match
      assign req_match[port][id]  = live[id] && line_q[id] == req_line_i[port];
      assign done_match[port][id] = done[id] && line_q[id] == req_line_i[port];
    end
    assign req_merge[port] = req_valid_i[port] && |req_match[port];
  end

  assign alloc_id[0]   = first_id(free);
  assign free_after_lo = req_alloc[0] ? free & ~(FILL_BUFFERS'(1) << alloc_id[0]) : free;
  assign alloc_id[1]   = first_id(free_after_lo);
  assign req_alloc[0]  = req_valid_i[0] && !req_merge[0] && |free;
  assign req_alloc[1]  = req_valid_i[1] && !req_merge[1] && |free_after_lo;

  for (genvar port = 0; port < 2; port++) begin : gen_req_resp
    assign req_ok_o[port] = req_merge[port] || req_alloc[port];
    assign req_id_o[port] = req_merge[port] ? first_id(req_match[port]) : alloc_id[port];
  end

  // Prefetch only while the reserve stays free, into the last free buffer
  // Demand misses take the first ones, so with more than two free the two never meet and the
  // prefetch does not wait for the demand allocation. A line that demand requests is left to it.
  for (genvar id = 0; id < FILL_BUFFERS; id++) begin : gen_pf_match
    assign pf_match[id] = live[id] && line_q[id] == pf_line_i;
  end

  assign pf_demand = (req_valid_i[0] && req_line_i[0] == pf_line_i) ||
      (req_valid_i[1] && req_line_i[1] == pf_line_i);
  assign pf_alloc = pf_valid_i && !(|pf_match) && !pf_demand && pf_room_o[0];
  assign pf_id = last_id(free);

  // Serve a lookup from a finished line as from an extra way. A line is ripe from its second
  // cycle in Full, which keeps a block that finds it at the fill cost of d+2.
  for (genvar id = 0; id < FILL_BUFFERS; id++) begin : gen_done
    assign done[id] = (state_q[id] == FILL_FULL || state_q[id] == FILL_LAST) && !discard_q[id];
  end

  always_comb begin
    done_hit_o   = '0;
    done_ripe_o  = '0;
    done_error_o = '0;
    done_data_o  = '0;
    for (int unsigned port = 0; port < 2; port++) begin
      for (int unsigned id = 0; id < FILL_BUFFERS; id++) begin
        if (done_match[port][id]) begin
          done_hit_o[port]   = 1'b1;
          done_ripe_o[port]  = ripe_q[id];
          done_error_o[port] = error_q[id];
          done_data_o[port]  = data_q[id];
        end
      end
    end
  end

  // Hand finished lines to waiting parts
  always_comb begin
    fwd_ready_o = '0;
    fwd_error_o = '0;
    fwd_data_o  = '0;
    for (int unsigned port = 0; port < 2; port++) begin
      for (int unsigned id = 0; id < FILL_BUFFERS; id++) begin
        if (fwd_id_i[port] == FILL_ID_W'(id)) begin
          fwd_ready_o[port] = state_q[id] == FILL_FULL || state_q[id] == FILL_LAST;
          fwd_error_o[port] = error_q[id];
          fwd_data_o[port]  = data_q[id];
        end
      end
    end
  end

  logic [FILL_ID_W-1:0] next_id;
  logic [IC_LINE_W-1:0] next_line;
  logic cand_valid_q;
  logic [FILL_ID_W-1:0] cand_id_q;
  logic [IC_LINE_W-1:0] cand_line_q;
  logic [IC_WAY_W-1:0] cand_way_q;
  logic [1:0] cand_left_q;
  logic cand_live;
  logic wr_req;
  logic wr_done;
  logic [FILL_BUFFERS-1:0] next_pool;
  logic take_next;

  // Pick the next line to install and its way one cycle ahead. Only the candidate installs, so
  // the way chosen from the valid bits cannot be taken by another line in between.
  assign next_pool = installable & ~(cand_valid_q ? FILL_BUFFERS'(1) << cand_id_q : '0);
  assign next_id   = first_id(next_pool);

  always_comb begin
    next_line = '0;
    for (int unsigned id = 0; id < FILL_BUFFERS; id++) begin
      if (next_id == FILL_ID_W'(id)) begin
        next_line = line_q[id];
      end
    end
  end

  assign victim_set_o = next_line[IC_SET_W-1:0];

  // Take the next candidate in the cycle that the last one finishes, unless both lie in one set.
  // The valid bits and the tree do not show the finishing install until the next cycle.
  assign take_next = !cand_valid_q || !cand_live ||
      (wr_done && next_line[IC_SET_W-1:0] != cand_line_q[IC_SET_W-1:0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_q <= 1'b0;
      cand_id_q <= '0;
      cand_line_q <= '0;
      cand_way_q <= '0;
      cand_left_q <= '0;
    end else if (take_next) begin
      cand_valid_q <= |next_pool;
      cand_id_q <= next_id;
      cand_line_q <= next_line;
      cand_way_q <= victim_way_i;
      cand_left_q <= 2'b11;
    end else if (wr_done) begin
      cand_valid_q <= 1'b0;
    end else begin
      cand_left_q <= cand_left_q & ~wr_gnt_i;
    end
  end

  always_comb begin
    cand_live = 1'b0;
    wr_data_o = '0;
    for (int unsigned id = 0; id < FILL_BUFFERS; id++) begin
      if (cand_id_q == FILL_ID_W'(id)) begin
        cand_live = installable[id];
        wr_data_o = data_q[id];
      end
    end
  end

  // Finish the install with its last half line
  assign wr_req = cand_valid_q && cand_live;
  assign wr_left_o = wr_req ? cand_left_q : '0;
  assign wr_done = wr_req && (cand_left_q & ~wr_gnt_i) == '0;
  assign wr_line_o = cand_line_q;
  assign wr_way_o = cand_way_q;

  logic [FILL_ID_W-1:0] ar_id;
  logic ar_fire;

  // Send bursts with demand fills first, and hold the choice until accepted
  // Prefetches go from the highest ID down. They take the highest free buffer, so this is mostly
  // the order in which they were taken, but a buffer freed and taken again goes first.
  always_comb begin
    if (ar_lock_q) begin
      ar_id = ar_lock_id_q;
    end else if (|(pending & demand_q)) begin
      ar_id = first_id(pending & demand_q);
    end else begin
      ar_id = last_id(pending);
    end
  end

  assign axi_ar_valid_o = ar_lock_q || |pending;
  assign ar_fire = axi_ar_valid_o && axi_ar_ready_i;

  logic [IC_LINE_W-1:0] ar_line;
  logic ar_demand;

  always_comb begin
    ar_line   = '0;
    ar_demand = 1'b0;
    for (int unsigned id = 0; id < FILL_BUFFERS; id++) begin
      if (ar_id == FILL_ID_W'(id)) begin
        ar_line   = line_q[id];
        ar_demand = demand_q[id];
      end
    end
  end

  always_comb begin
    axi_ar_o = '0;
    axi_ar_o.id = ar_id;
    axi_ar_o.addr = {ar_line, {IC_OFFSET_W{1'b0}}};
    axi_ar_o.len = 8'd1;
    axi_ar_o.size = ArSize;
    axi_ar_o.burst = AXI_BURST_INCR;
    axi_ar_o.cache = ArCache;
    axi_ar_o.prot = ArProt;
  end

  assign axi_r_ready_o = rst_ni;
  assign fill_issued_o = ar_fire && ar_demand;
  assign prefetch_issued_o = ar_fire && !ar_demand;

  logic [FILL_ID_W-1:0] r_id;

  assign r_id = axi_r_i.id[FILL_ID_W-1:0];

  // Advance each buffer
  always_comb begin
    state_d = state_q;
    for (int unsigned id = 0; id < FILL_BUFFERS; id++) begin
      case (state_q[id])
        FILL_FREE: begin
          if ((req_alloc[0] && alloc_id[0] == FILL_ID_W'(id)) ||
              (req_alloc[1] && alloc_id[1] == FILL_ID_W'(id)) ||
              (pf_alloc && pf_id == FILL_ID_W'(id))) begin
            state_d[id] = FILL_REQ;
          end
        end
        FILL_REQ: begin
          if (ar_fire && ar_id == FILL_ID_W'(id)) begin
            state_d[id] = FILL_WAIT;
          end
        end
        FILL_WAIT: begin
          if (axi_r_valid_i && r_id == FILL_ID_W'(id) && axi_r_i.last) begin
            state_d[id] = FILL_FULL;
          end
        end
        FILL_FULL: begin
          if (!installable[id] || (wr_done && cand_id_q == FILL_ID_W'(id))) begin
            state_d[id] = FILL_LAST;
          end
        end
        default: state_d[id] = FILL_FREE;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= {FILL_BUFFERS{FILL_FREE}};
      ripe_q <= '0;
      line_q <= '0;
      demand_q <= '0;
      discard_q <= '0;
      error_q <= '0;
      beat_q <= '0;
      ar_lock_q <= 1'b0;
      ar_lock_id_q <= '0;
    end else begin
      state_q <= state_d;
      ripe_q <= done;
      ar_lock_q <= axi_ar_valid_o && !axi_ar_ready_i;
      ar_lock_id_q <= ar_id;
      for (int unsigned id = 0; id < FILL_BUFFERS; id++) begin
        if (state_q[id] == FILL_FREE && state_d[id] == FILL_REQ) begin
          line_q[id] <= (req_alloc[0] && alloc_id[0] == FILL_ID_W'(id)) ? req_line_i[0]
                      : (req_alloc[1] && alloc_id[1] == FILL_ID_W'(id)) ? req_line_i[1]
                      : pf_line_i;
          demand_q[id] <= !(pf_alloc && pf_id == FILL_ID_W'(id));
          discard_q[id] <= 1'b0;
          error_q[id] <= 1'b0;
          beat_q[id] <= 1'b0;
        end
        if ((req_merge[0] && req_match[0][id]) || (req_merge[1] && req_match[1][id])) begin
          demand_q[id] <= 1'b1;
        end
        if (fence_i && !free[id]) begin
          discard_q[id] <= 1'b1;
        end
        if (axi_r_valid_i && r_id == FILL_ID_W'(id)) begin
          beat_q[id] <= 1'b1;
          if (axi_r_i.resp[1]) begin
            error_q[id] <= 1'b1;
          end
        end
      end
    end
  end

  // Store the beats, the lower half of the line first
  always_ff @(posedge clk_i) begin
    for (int unsigned id = 0; id < FILL_BUFFERS; id++) begin
      if (axi_r_valid_i && r_id == FILL_ID_W'(id)) begin
        data_q[id][beat_q[id]*IC_HALF_W+:IC_HALF_W] <= axi_r_i.data;
      end
    end
  end

  // AXI protocol
  `DIF_ASSERT(ArStable_A, axi_ar_valid_o && !axi_ar_ready_i |=> axi_ar_valid_o && $stable(axi_ar_o),
              clk_i, rst_ni)
  `DIF_ASSERT(ArFromPending_A, ar_fire |-> state_q[ar_id] == FILL_REQ, clk_i, rst_ni)
  `DIF_ASSERT(
      RIdKnown_A,
      axi_r_valid_i |-> r_id < FILL_ID_W'(FILL_BUFFERS) && axi_r_i.id < AXI_ID_W'(FILL_BUFFERS),
      clk_i, rst_ni)
  `DIF_ASSERT(ROutstanding_A, axi_r_valid_i |-> state_q[r_id] == FILL_WAIT, clk_i, rst_ni)
  `DIF_ASSERT(RLastOnSecondBeat_A, axi_r_valid_i |-> axi_r_i.last == beat_q[r_id], clk_i, rst_ni)

  // Buffer invariants
  `DIF_ASSERT(WriteGrantOnRequest_A, wr_gnt_i != '0 |-> wr_req && (wr_gnt_i & ~cand_left_q) == '0,
              clk_i, rst_ni)
  `DIF_ASSERT(HalfLeftOnRequest_A, wr_req |-> cand_left_q != '0, clk_i, rst_ni)
  `DIF_ASSERT(ReserveKept_A, pf_alloc |-> free_count > CountW'(RESERVE), clk_i, rst_ni)
  `DIF_ASSERT_NEVER(
      PrefetchTakesDemand_A,
      pf_alloc && ((req_alloc[0] && alloc_id[0] == pf_id) || (req_alloc[1] && alloc_id[1] == pf_id)),
      clk_i, rst_ni)
  `DIF_ASSERT(DoneMatchOneHot_A, $onehot0(done_match[0]) && $onehot0(done_match[1]), clk_i, rst_ni)

  for (genvar first = 0; first < FILL_BUFFERS; first++) begin : gen_unique
    for (genvar second = first + 1; second < FILL_BUFFERS; second++) begin : gen_pair
      `DIF_ASSERT_NEVER(LineUnique_A,
                        live[first] && live[second] && line_q[first] == line_q[second], clk_i,
                        rst_ni)
    end
  end

endmodule
