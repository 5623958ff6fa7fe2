// Port bundle of dif_ifu_top

interface dif_ifu_if (
  input logic clk
);
  import dif_pkg::*;

  logic                 rst_n;
  logic [XLEN-1:0]      hart_id;
  logic [VADDR_W-1:0]   reset_vector;

  logic [BUS_SLOTS-1:0] uop_valid;
  uop_t [BUS_SLOTS-1:0] uop;
  logic                 uop_ready;

  logic                 redirect_valid;
  logic                 redirect_ready;
  redirect_t            redirect;

  logic                 commit_valid;
  commit_t              commit;

  logic                 axi_ar_valid;
  logic                 axi_ar_ready;
  axi_ar_t              axi_ar;
  logic                 axi_r_valid;
  logic                 axi_r_ready;
  axi_r_t               axi_r;

  logic                 tlb_req_valid;
  logic                 tlb_req_ready;
  tlb_req_t             tlb_req;
  logic                 tlb_resp_valid;
  tlb_resp_t            tlb_resp;

  priv_e                priv;
  logic [XLEN-1:0]      satp;

  perf_events_t         events;
  trace_t               trace;

  // Cycle count since time zero
  longint unsigned      cycle;

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

endinterface
