// Reference models of the fetch unit

package dif_model_pkg;

  timeunit 1ns;
  timeprecision 1ps;

  import dif_pkg::*;

  // Fetch request into F1 and response to delivery, set by the probe beside the design. A netlist
  // build has no probe.
  bit          fetch_resp_probed;
  bit          fetch_req_taken;
  fetch_req_t  fetch_req;
  bit          fetch_resp_taken;
  fetch_resp_t fetch_resp;

  // Expected decode of one instruction, laid out like dif_pkg::decoded_t
  typedef struct packed {
    uop_op_e    op;
    fu_e        fu;
    reg_type_e  rd_type;
    logic [4:0] rd;
    reg_type_e  rs1_type;
    logic [4:0] rs1;
    reg_type_e  rs2_type;
    logic [4:0] rs2;
    reg_type_e  rs3_type;
    logic [4:0] rs3;
    logic [31:0] imm;
    logic [2:0] rm;
    logic       aq;
    logic       rl;
    br_kind_e   br_kind;
    logic       illegal;
  } exp_decode_t;

  localparam int unsigned L1_TAG_BITS = 16;

  // BTB slot and entry as the model keeps them
  typedef struct packed {
    logic               valid;
    br_kind_e           kind;
    logic [OFFSET_W-1:0] offset;
    logic               rvc;
    logic [VADDR_W-1:0] target;
  } model_slot_t;

  typedef struct packed {
    logic [OFFSET_W-1:0]     end_offset;
    model_slot_t [SLOTS-1:0] slots;
  } model_entry_t;

  typedef struct packed {
    logic                 valid;
    logic [VADDR_W-2:0]   tag;
    model_entry_t         entry;
    logic [SLOTS-1:0]     hint;
  } model_l0_t;

  typedef struct packed {
    logic                valid;
    logic [L1_TAG_BITS-1:0] tag;
    model_entry_t        entry;
  } model_l1_t;

  // Training write waiting to become visible
  typedef enum logic [1:0] {
    WRITE_L0,
    WRITE_L1,
    WRITE_T0
  } write_target_e;

  typedef struct packed {
    longint unsigned     cycle;
    write_target_e       target;
    int                  index;
    int                  way;
    model_l0_t           l0;
    model_l1_t           l1;
    logic [SLOTS-1:0]    mask;
    logic [SLOTS-1:0][1:0] t0;
  } pending_write_t;

  typedef struct packed {
    int                  set;
    logic [L1_TAG_BITS-1:0] tag;
    int                  way;
    model_entry_t        entry;
  } l1_forward_t;

  typedef struct packed {
    int                    row;
    logic [SLOTS-1:0]      mask;
    logic [SLOTS-1:0][1:0] ctr;
  } t0_forward_t;

  // History series and tag widths of T1 to T8
  localparam int TAGE_LENGTH[TAGE_TABLES] = '{6, 12, 26, 54, 112, 232, 481, 1000};
  localparam int TAGE_TAG_WIDTH[TAGE_TABLES] = '{8, 8, 9, 9, 10, 10, 11, 11};
  localparam int TAGE_PATH_BITS[TAGE_TABLES] = '{4, 8, 10, 10, 10, 10, 10, 10};
  localparam int TAGE_ROW_COUNT = 1024;
  localparam int TAGE_FORWARD_DEPTH = 8;

  // History bits and path bits that one block adds
  typedef struct {
    int       count;
    bit [1:0] bits;
    bit       taken;
    bit [1:0] path_bits;
  } model_hist_update_t;

  // What one slot read from T1 to T8 at prediction
  typedef struct {
    bit       hit[TAGE_TABLES];
    int       ctr[TAGE_TABLES];
    int       u[TAGE_TABLES];
    int       provider;
    int       alt;
    bit       alt_used;
    bit       taken;
    dir_src_e dir_src;
  } tage_slot_read_t;

  // Training write of one tagged table row
  typedef struct {
    bit valid;
    int row;
    bit stale;
    bit ctr_we[SLOTS];
    bit tag_we[SLOTS];
    bit u_we[SLOTS];
    int ctr[SLOTS];
    int tag[SLOTS];
    int u[SLOTS];
  } tage_row_write_t;

  // TAGE update of one commit
  typedef struct {
    longint unsigned cycle;
    int              idx;
    bit [VADDR_W-1:0] start;
    tage_row_write_t writes[TAGE_TABLES];
    bit              u_reset;
    int              use_alt;
    bit              epoch;
    int              alloc[SLOTS];
    bit              decay[SLOTS];
  } tage_update_t;

  // Committed block waiting for its allocation to be printed
  typedef struct {
    longint unsigned cycle;
    int              idx;
    block_pred_t     pred;
    dir_src_e        provider[SLOTS];
    dir_src_e        alt[SLOTS];
    bit              alt_used[SLOTS];
    int              it_provider;
  } dump_entry_t;

  // ITTAGE tables: index 0 is the base table, 1 to 6 are I1 to I6
  localparam int ITT_TABLES = ITTAGE_TABLES + 1;
  localparam int ITT_ROW_COUNT = ITTAGE_ROWS;
  localparam int ITT_FORWARD_DEPTH = 8;
  localparam int ITT_NONE = 7;

  // What a block read from ITTAGE in its P1 cycle, with the full address of each table's target
  // through the region table of its P2 cycle
  typedef struct {
    int               row[ITT_TABLES];
    int               tag[ITT_TABLES];
    itt_entry_t       entry[ITT_TABLES];
    bit [VADDR_W-1:0] address[ITT_TABLES];
    bit               hit[ITT_TABLES];
    int               provider;
    int               alt;
    int               used;
    itt_target_t      used_target;
    bit [VADDR_W-1:0] target;
  } itt_read_t;

  // Training write of one ITTAGE table row, with the committed target of its update
  typedef struct {
    bit               valid;
    int               row;
    bit               tag_we;
    bit               target_we;
    bit               ctr_we;
    bit               u_we;
    itt_entry_t       data;
    bit [VADDR_W-1:0] address;
  } itt_row_write_t;

  // ITTAGE update of one commit, with its region table change
  typedef struct {
    longint unsigned  cycle;
    int               idx;
    bit [VADDR_W-1:0] start;
    itt_row_write_t   writes[ITT_TABLES];
    bit               region_we;
    int               region_idx;
    itt_region_t      region;
    int               alloc;
  } itt_update_t;

  // Return stack operation of a commit, due two cycles later
  typedef struct {
    longint unsigned  cycle;
    int               idx;
    bit [VADDR_W-1:0] start;
    ras_op_e          op;
  } ras_commit_t;

  // Classes of fetch-stream changes that the cost checker counts
  typedef enum int {
    COST_L0_TAKEN,
    COST_RAS_RETURN,
    COST_P2,
    COST_P3_ITTAGE,
    COST_P3_SC,
    COST_P3_LOOP,
    COST_P4,
    COST_PREDECODE,
    COST_RESET,
    COST_BACKEND_HIT,
    COST_BACKEND_TLB_MISS,
    COST_BACKEND_CACHE_MISS,
    COST_BACKEND_BOTH_MISS,
    COST_SQUASHED,
    COST_SUPERSEDED,
    COST_P1_WAIT,
    COST_SWEEP
  } cost_class_e;

  localparam int COST_CLASSES = 17;

  // Corrector update of one commit, seen from P1 in c + 3
  typedef struct {
    bit               valid;
    int               row;
    bit [SLOTS-1:0]   we;
    int               ctr[SLOTS];
  } sc_row_write_t;

  typedef struct {
    longint unsigned  cycle;
    sc_row_write_t    writes[SC_TABLES];
    int               theta;
  } sc_update_t;

  // Entry found in P2 for one slot
  typedef struct {
    bit                    looked_up;
    bit                    hit;
    bit                    dir;
    int                    trip;
    bit                    confident;
    bit [LOOP_KEY_W-1:0]   key;
  } loop_read_t;

  // Loop sets written by one commit, copied whole into the prediction view. Every committed
  // branch end of a block can hit an entry, and each slot can allocate.
  localparam int LOOP_UPDATE_SETS = PARCELS + SLOTS;

  typedef struct {
    longint unsigned  cycle;
    int               count;
    int               set[LOOP_UPDATE_SETS];
    loop_entry_t      ways[LOOP_UPDATE_SETS][LOOP_WAYS];
  } loop_update_t;

  // L2 BTB update of one commit, with the way and the write that its compare cycle chose, and
  // whether a later replacement marked it in the window
  typedef struct {
    longint unsigned       cycle;
    int                    idx;
    bit [VADDR_W-1:0]      start;
    int                    set;
    bit [L2_TAG_W-1:0]     tag;
    int                    way;
    model_entry_t          entry;
    int                    mask;
    bit                    write;
    bit                    replace;
    bit [L2_TAG_W-1:0]     replaced_tag;
    bit                    marked;
  } l2_update_t;

  // Update request of a commit, checked in the cycle after it
  typedef struct {
    longint unsigned       cycle;
    int                    idx;
    bit [VADDR_W-1:0]      start;
    bit                    lost;
    bit                    hit;
    model_entry_t          hit_entry;
    model_entry_t          used_entry;
    model_entry_t          entry;
    model_entry_t          old_entry;
    bit                    l1_found;
    int                    mask;
  } l2_request_t;

  // Loop entry that training made confident, by the address of the branch's last parcel
  typedef struct {
    longint unsigned  cycle;
    bit [63:0]        last_parcel;
    bit               dir;
    int               trip;
  } loop_confirm_t;

  // One predicted block and what the model worked out for it
  typedef struct {
    bit                 valid;
    int                 idx;
    bit [VADDR_W-1:0]   start;
    bit [63:0]          start_full;
    longint unsigned    p1_cycle;
    longint unsigned    f1_cycle;
    bit                 carry_in;
    bit                 l0_hit;
    model_entry_t       l0_entry;
    bit                 l1_hit;
    int                 l1_way;
    model_entry_t       l1_entry;
    model_entry_t       used_entry;
    bit [1:0]           t0_ctr[SLOTS];
    block_pred_t        p1;
    block_pred_t        p2;
    bit                 final_got;
    block_pred_t        final_seen;
    bit                 backend_cut;
    bit [OFFSET_W-1:0]  cut_end;
    bit                 scanned;
    bit [PARCELS-1:0]   inst_end;
    bit [PARCELS-1:0]   inst_start;
    bit [PARCELS-1:0]   wide_start;
    bit                 dangling;
    br_kind_e           br_kind[PARCELS];
    bit                 br_rvc[PARCELS];
    bit [VADDR_W-1:0]   br_target[PARCELS];
    block_pred_t        ftq_pred;
    bit [GHIST_PTR_W-1:0] ckpt_head;
    bit [PHIST_W-1:0]   ckpt_path;
    int                 tage_row[TAGE_TABLES];
    int                 tage_tag[TAGE_TABLES];
    bit                 tage_epoch;
    int                 tage_use_alt;
    tage_slot_read_t    tage[SLOTS];
    ras_ckpt_t          ras_ckpt;
    ras_op_e            ras_op;
    bit                 ras_top_valid;
    bit [VADDR_W-1:0]   ras_top;
    itt_read_t          itt;
    logic [VADDR_W-1:0] itt_writer;
    block_pred_t        p3;
    int                 it_provider;
    btb_src_e           p2_src;
    bit                 p2_has_entry;
    int                 sc_row[SC_TABLES];
    int                 sc_ctr[SC_TABLES][SLOTS];
    int                 sc_sum[SLOTS];
    int                 sc_theta;
    bit                 sc_taken[SLOTS];
    bit                 sc_override[SLOTS];
    loop_read_t         loop[SLOTS];
    loop_ckpt_t         loop_ckpt;
    bit                 loop_ckpt_valid;
    bit                 first_after_backend;
    bit                 l2_lost;
    bit                 l2_hit;
    int                 l2_way;
    model_entry_t       l2_entry;
    logic [VADDR_W-1:0] l2_writer;
    int                 fault_end;
    bit                 fault_seen;
    bit                 l2_fault;
    bit                 to_p4;
    block_pred_t        p4;
    int                 p4_it_provider;
    bit                 from_l2;
    cost_class_e        p3_cause;
    bit                 early_seen;
    int                 early_end;
    bit                 early_taken;
    logic [VADDR_W-1:0] early_target;
  } block_record_t;

  // Predictor indexes. The BTB hashes fold the block alignment into set and tag, so straight code
  // spreads over every set at any alignment.
  function automatic int l1_set(logic [VADDR_W-1:0] start);
    return int'({24'b0, start[12:5] ^ {start[4:1], 4'b0000}});
  endfunction

  function automatic logic [L1_TAG_BITS-1:0] l1_tag(logic [VADDR_W-1:0] start);
    return start[28:13] ^ start[44:29] ^ {start[4:1], 12'h000};
  endfunction

  function automatic int l2_set_of(logic [VADDR_W-1:0] start);
    return int'({22'b0, start[14:5] ^ {start[4:1], 6'b000000}});
  endfunction

  function automatic logic [L2_TAG_W-1:0] l2_tag_of(logic [VADDR_W-1:0] start);
    return start[30:15] ^ start[46:31] ^ {start[4:1], 12'h000};
  endfunction

  function automatic int t0_row(logic [VADDR_W-1:0] start);
    return int'({20'b0, start[12:1] ^ start[24:13]});
  endfunction


  // First faulting parcel of a block under the regime in force, PARCELS when none faults, which
  // the environment gives from its memory and page tables
  virtual class dif_fault_map;
    pure virtual function int first_fault(bit [63:0] start);
  endclass

  `include "dif_decode_model.svh"
  `include "dif_block_starts.svh"
  `include "dif_pred_model.svh"
  `include "dif_cost_checker.svh"

endpackage
