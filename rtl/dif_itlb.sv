// Instruction TLB

`include "dif_assert.svh"

module dif_itlb
  import dif_pkg::*;
#(
    parameter int unsigned PORTS = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Translation context
    input  priv_e              priv_i,
    input  logic  [       3:0] satp_mode_i,
    input  logic  [ASID_W-1:0] satp_asid_i,
    output logic               translate_o,

    // Lookup ports
    input  logic  [PORTS-1:0][XLEN-PAGE_OFFSET_W-1:0] lookup_page_i,
    output xlat_t [PORTS-1:0]                         lookup_o,
    output logic  [PORTS-1:0]                         lookup_late_o,

    // Miss from F2
    input  logic              miss_valid_i,
    input  logic  [VPN_W-1:0] miss_vpn_i,
    output logic              miss_done_o,
    output xlat_t             miss_xlat_o,

    // SFENCE.VMA
    input logic              sfence_i,
    input logic              sfence_addr_valid_i,
    input logic              sfence_asid_valid_i,
    input logic [ VPN_W-1:0] sfence_vpn_i,
    input logic [ASID_W-1:0] sfence_asid_i,

    // TLB miss port
    output logic      tlb_req_valid_o,
    input  logic      tlb_req_ready_i,
    output tlb_req_t  tlb_req_o,
    input  logic      tlb_resp_valid_i,
    input  tlb_resp_t tlb_resp_i
);

  localparam int unsigned PageW = XLEN - PAGE_OFFSET_W;
  localparam int unsigned Sv39Msb = 38 - PAGE_OFFSET_W;
  localparam int unsigned Sv48Msb = VADDR_W - 1 - PAGE_OFFSET_W;

  typedef enum logic [1:0] {
    MissIdle,
    MissRequest,
    MissWait
  } miss_state_e;

  // Mask of the VPN bits that a page of the given level compares
  function automatic logic [VPN_W-1:0] level_mask(logic [1:0] level);
    return ~((VPN_W'(1) << (PAGE_LEVEL_BITS * level)) - VPN_W'(1));
  endfunction

  // Physical page of a virtual page inside a leaf
  function automatic logic [PPN_W-1:0] leaf_ppn(logic [PPN_W-1:0] ppn, logic [1:0] level,
                                                logic [VPN_W-1:0] vpn);
    logic [PPN_W-1:0] mask;
    mask = {{(PPN_W - VPN_W) {1'b1}}, level_mask(level)};
    return (ppn & mask) | (PPN_W'(vpn) & ~mask);
  endfunction

  // Execute and user permission of a leaf
  function automatic fetch_fault_t check_perm(logic x, logic u, priv_e priv);
    fetch_fault_t fault;
    fault.valid = !x || (priv == PRIV_S && u) || (priv == PRIV_U && !u);
    fault.cause = EXC_FETCH_PAGE;
    return fault;
  endfunction

  logic [ITLB_ENTRIES-1:0] valid_q;
  itlb_entry_t [ITLB_ENTRIES-1:0] entry_q;
  logic [ITLB_IDX_W-1:0] replace_q;

  miss_state_e miss_state_q;
  miss_state_e miss_state_d;
  tlb_req_t req_q;
  logic tainted_q;

  logic resp_taken;
  logic resp_install;
  logic resp_fault;
  fetch_fault_t resp_fault_q;
  logic [ITLB_ENTRIES-1:0] overlap;
  logic [ITLB_ENTRIES-1:0] sfence_hit;
  logic [ITLB_IDX_W-1:0] victim;
  logic have_free;

  logic [3:0] satp_mode;
  logic translate;
  logic sv48;
  logic [ASID_W-1:0] asid;

  // Decode the translation context
  assign satp_mode = satp_mode_i;
  assign asid = satp_asid_i;
  assign sv48 = satp_mode == SATP_SV48;
  assign translate = priv_i != PRIV_M && (satp_mode == SATP_SV39 || sv48);
  assign translate_o = translate;

  priv_e priv_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      priv_q <= PRIV_M;
    end else begin
      priv_q <= priv_i;
    end
  end

  // Look up each port. The entries are compared in the lookup cycle and the hitting entry is
  // read and checked in the next one, so that the compare alone follows the late address.
  for (genvar port = 0; port < PORTS; port++) begin : gen_port
    logic [PageW-1:0] page;
    logic [VPN_W-1:0] vpn;
    logic [ITLB_ENTRIES-1:0] hit;
    logic [ITLB_ENTRIES-1:0] hit_q;
    logic new_match;
    logic fault_match;
    logic late_q;
    logic fault_late_q;
    logic [PageW-1:0] page_q;
    logic [VPN_W-1:0] vpn_q;
    logic translate_q;
    logic sv48_q;
    logic canonical_q;
    itlb_entry_t found;

    assign page = lookup_page_i[port];
    assign vpn = page[VPN_W-1:0];
    assign vpn_q = page_q[VPN_W-1:0];

    // Check the address bits above the page in the second cycle
    assign canonical_q = sv48_q ? (&page_q[PageW-1:Sv48Msb] || ~|page_q[PageW-1:Sv48Msb])
                                : (&page_q[PageW-1:Sv39Msb] || ~|page_q[PageW-1:Sv39Msb]);

    // Compare every entry
    always_comb begin
      for (int unsigned index = 0; index < ITLB_ENTRIES; index++) begin
        hit[index] = valid_q[index] &&
            ((entry_q[index].vpn ^ vpn) & level_mask(entry_q[index].level)) == '0 &&
            (entry_q[index].g || entry_q[index].asid == asid);
      end
    end

    // Take a translation installed at the same edge as a hit on its new entry, and drop hits on
    // the entries that the install replaces
    assign new_match = resp_install && ((req_q.vpn ^ vpn) & level_mask(
        tlb_resp_i.level
    )) == '0 && (tlb_resp_i.g || req_q.asid == asid);

    // A fault response is never installed, so hand it to a lookup of its page at the same edge
    assign fault_match = resp_fault && hit == '0 && vpn == req_q.vpn && req_q.asid == asid;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hit_q <= '0;
        late_q <= 1'b0;
        fault_late_q <= 1'b0;
        page_q <= '0;
        translate_q <= 1'b0;
        sv48_q <= 1'b0;
      end else begin
        hit_q <= !resp_install ? hit : new_match ? ITLB_ENTRIES'(1) << victim
               : hit & ~overlap & ~(ITLB_ENTRIES'(1) << victim);
        late_q <= translate && (new_match || fault_match);
        fault_late_q <= fault_match;
        page_q <= page;
        translate_q <= translate;
        sv48_q <= sv48;
      end
    end

    // Read the hitting entry
    always_comb begin
      found = '0;
      for (int unsigned index = 0; index < ITLB_ENTRIES; index++) begin
        if (hit_q[index]) begin
          found = found | entry_q[index];
        end
      end
    end

    // Classify the result
    always_comb begin
      lookup_o[port] = '0;
      lookup_o[port].fault.cause = EXC_FETCH_PAGE;
      if (!translate_q) begin
        lookup_o[port].fault.valid = page_q[PageW-1:VPN_W] != '0;
        lookup_o[port].fault.cause = EXC_FETCH_ACCESS;
        lookup_o[port].ppn = PPN_W'(vpn_q);
      end else if (!canonical_q) begin
        lookup_o[port].fault.valid = 1'b1;
      end else if (fault_late_q) begin
        lookup_o[port].fault = resp_fault_q;
      end else if (hit_q == '0) begin
        lookup_o[port].miss = 1'b1;
      end else begin
        lookup_o[port].fault = check_perm(found.x, found.u, priv_q);
        lookup_o[port].ppn   = leaf_ppn(found.ppn, found.level, vpn_q);
      end
    end

    // Leave an address that faults on its upper bits to the fault, since no translation serves it
    assign lookup_late_o[port] = late_q && canonical_q;

    `DIF_ASSERT(HitOneHot_A, $onehot0(hit), clk_i, rst_ni)
  end


  assign resp_taken   = miss_state_q == MissWait && tlb_resp_valid_i;
  assign resp_install = resp_taken && !tainted_q && !sfence_i && tlb_resp_i.status == TLB_OK;
  assign resp_fault   = resp_taken && !tainted_q && !sfence_i && tlb_resp_i.status != TLB_OK;

  // Serve the waiting fetch
  always_comb begin
    miss_xlat_o = '0;
    miss_xlat_o.ppn = leaf_ppn(tlb_resp_i.ppn, tlb_resp_i.level, req_q.vpn);
    miss_xlat_o.fault.cause = EXC_FETCH_PAGE;
    if (tlb_resp_i.status == TLB_PAGE_FAULT) begin
      miss_xlat_o.fault.valid = 1'b1;
    end else if (tlb_resp_i.status != TLB_OK) begin
      miss_xlat_o.fault.valid = 1'b1;
      miss_xlat_o.fault.cause = EXC_FETCH_ACCESS;
    end else begin
      miss_xlat_o.fault = check_perm(tlb_resp_i.x, tlb_resp_i.u, priv_i);
    end
  end

  assign miss_done_o = resp_taken && !tainted_q && miss_valid_i && miss_vpn_i == req_q.vpn &&
      req_q.asid == asid;

  // Keep the fault of a response for the lookups that it serves
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resp_fault_q <= '0;
    end else if (resp_fault) begin
      resp_fault_q <= miss_xlat_o.fault;
    end
  end

  // Send one request at a time
  always_comb begin
    miss_state_d = miss_state_q;
    tlb_req_valid_o = 1'b0;
    tlb_req_o = req_q;
    case (miss_state_q)
      MissIdle: begin
        tlb_req_valid_o = miss_valid_i;
        tlb_req_o.vpn   = miss_vpn_i;
        tlb_req_o.asid  = asid;
        tlb_req_o.sv48  = sv48;
        if (miss_valid_i) begin
          miss_state_d = tlb_req_ready_i ? MissWait : MissRequest;
        end
      end
      MissRequest: begin
        tlb_req_valid_o = 1'b1;
        if (tlb_req_ready_i) begin
          miss_state_d = MissWait;
        end
      end
      default: begin
        if (tlb_resp_valid_i) begin
          miss_state_d = MissIdle;
        end
      end
    endcase
  end

  // Taint only a request that the walker has taken. One still offered when the SFENCE.VMA
  // arrives is walked after it, so its response is current and is installed.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      miss_state_q <= MissIdle;
      req_q <= '0;
      tainted_q <= 1'b0;
    end else begin
      miss_state_q <= miss_state_d;
      if (miss_state_q == MissIdle) begin
        req_q <= tlb_req_o;
      end
      tainted_q <= (sfence_i && (miss_state_q == MissWait || (tlb_req_valid_o && tlb_req_ready_i)))
          || (tainted_q && miss_state_q != MissIdle);
    end
  end

  // Find entries that overlap the new page or that the fence selects
  always_comb begin
    for (int unsigned index = 0; index < ITLB_ENTRIES; index++) begin
      logic [1:0] wide;
      wide = (entry_q[index].level > tlb_resp_i.level) ? entry_q[index].level : tlb_resp_i.level;
      overlap[index] = valid_q[index] && ((entry_q[index].vpn ^ req_q.vpn) & level_mask(wide)) ==
          '0 && (entry_q[index].g || tlb_resp_i.g || entry_q[index].asid == req_q.asid);
      sfence_hit[index] = (!sfence_addr_valid_i || ((entry_q[index].vpn ^ sfence_vpn_i) &
          level_mask(entry_q[index].level)) == '0) &&
          (!sfence_asid_valid_i || (!entry_q[index].g && entry_q[index].asid == sfence_asid_i));
    end
  end

  // Pick the first free entry, else the round-robin pointer
  always_comb begin
    victim = replace_q;
    have_free = 1'b0;
    for (int index = ITLB_ENTRIES - 1; index >= 0; index--) begin
      if (!valid_q[index]) begin
        victim = ITLB_IDX_W'(index);
        have_free = 1'b1;
      end
    end
  end

  // Install and invalidate entries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= '0;
      replace_q <= '0;
    end else begin
      if (resp_install) begin
        valid_q <= (valid_q & ~overlap) | (ITLB_ENTRIES'(1) << victim);
        if (!have_free) begin
          replace_q <= (replace_q == ITLB_IDX_W'(ITLB_ENTRIES - 1)) ? '0 : replace_q + 1'b1;
        end
      end
      if (sfence_i) begin
        valid_q <= valid_q & ~sfence_hit;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (resp_install) begin
      entry_q[victim] <= '{
          vpn: req_q.vpn & level_mask(tlb_resp_i.level),
          level: tlb_resp_i.level,
          asid: req_q.asid,
          g: tlb_resp_i.g,
          x: tlb_resp_i.x,
          u: tlb_resp_i.u,
          ppn: tlb_resp_i.ppn
      };
    end
  end

  // Miss port protocol
  `DIF_ASSERT(ReqStable_A, tlb_req_valid_o && !tlb_req_ready_i |=> tlb_req_valid_o && $stable
                           (tlb_req_o), clk_i, rst_ni)
  `DIF_ASSERT(RespOutstanding_A, tlb_resp_valid_i |-> miss_state_q == MissWait, clk_i, rst_ni)
  `DIF_ASSERT(ReplaceInRange_A, replace_q < ITLB_IDX_W'(ITLB_ENTRIES), clk_i, rst_ni)

endmodule
