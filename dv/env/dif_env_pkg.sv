// Top-level test environment

package dif_env_pkg;

  timeunit 1ns;
  timeprecision 1ps;

  import dif_pkg::*;
  import dif_mem_pkg::*;
  import dif_model_pkg::*;

  // TAGE updates between useful-counter resets, as the testbench builds the design
  int unsigned u_reset_period = 262144;

  // ITTAGE region events, counted by the cover monitor and checked by the back end
  longint unsigned itt_regions_trained;
  longint unsigned itt_stale_regions;
  longint unsigned itt_fresh_regions;
  longint unsigned itt_early_regions;

  // Cycles in which decode gives fewer than six micro-ops, by cause
  typedef enum int {
    DC_REDIRECT,
    DC_QUEUE,
    DC_CACHED_WAIT,
    DC_FETCH,
    DC_PREDICTION_EMPTY,
    DC_PREDICTION,
    DC_CACHED_F3,
    DC_SHORT_BLOCK,
    DC_WRITE_RULE,
    DC_ILLEGAL,
    DC_OTHER,
    DC_CAUSES
  } decode_cause_e;

  // Decode path window, opened by the environment and counted by the probe beside delivery
  bit              decode_window;
  longint unsigned decode_window_cycles;
  longint unsigned decode_window_uops;
  longint unsigned decode_window_cached;
  longint unsigned decode_short_cycles[DC_CAUSES];
  longint unsigned decode_short_uops[DC_CAUSES];

  // Control-flow class of an instruction on the path
  typedef enum int {
    K_PLAIN,
    K_COND,
    K_JUMP,
    K_CALL,
    K_RET,
    K_IJUMP,
    K_ICALL,
    K_FENCE_I,
    K_SFENCE,
    K_SATP,
    K_TRAP,
    K_TRAP_RETURN
  } inst_kind_e;

  // One instruction of the correct path
  typedef struct {
    bit [63:0]  pc;
    bit [31:0]  raw;
    bit         rvc;
    bit [63:0]  next_pc;
    bit         taken;
    inst_kind_e kind;
    bit         illegal;
    bit         fault;
    exc_cause_e exc_cause;
    bit [63:0]  exc_tval;
    bit         second_half_fault;
  } path_entry_t;

  // Direction rule of one conditional branch
  typedef enum int {
    DIR_ALWAYS,
    DIR_NEVER,
    DIR_PATTERN,
    DIR_BIAS,
    DIR_LOOP_FIXED,
    DIR_LOOP_VARYING,
    DIR_RECURSE,
    DIR_COPY
  } dir_rule_e;

  typedef struct {
    dir_rule_e rule;
    bit [31:0] pattern;
    int        period;
    int        bias;
    int        trip_min;
    int        trip_max;
    int        depth;
    bit [63:0] source;
  } cond_rule_t;

  // Target rule of one indirect jump or call. With selectors, the target index is made of the
  // last outcomes of the selector branches, selector 0 in bit 0.
  typedef struct {
    bit [63:0] targets[8];
    int        count;
    bit        random_order;
    bit [63:0] selectors[3];
    int        selector_count;
  } indirect_rule_t;

  // Code that a fence or a remap changes
  typedef struct {
    bit [63:0] pc;
    bit [31:0] variants[2];
    int        current;
  } patch_t;

  `include "dif_isa.svh"
  `include "dif_cfg.svh"
  `include "dif_program.svh"
  `include "dif_axi_model.svh"
  `include "dif_tlb_model.svh"
  typedef class dif_rule_monitor;
  typedef class dif_cover;
  `include "dif_uop_cache.svh"
  `include "dif_decode_rate.svh"
  `include "dif_loop_shapes.svh"
  `include "dif_backend.svh"
  `include "dif_rule_monitor.svh"
  `include "dif_train_monitor.svh"
  `include "dif_cover.svh"
  `include "dif_sweep_check.svh"
  `include "dif_env.svh"

endpackage
