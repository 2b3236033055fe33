// Latencies and compute-budget constants of the scheduler
/* verilator lint_off UNUSEDPARAM */
package fbk_apc_sched_pkg;
  import fbk_apc_pkg::*;

  // Closed banks waiting and solver commands queued behind their lag-sum jobs
  localparam int unsigned CLOSE_DEPTH = 2;
  localparam int unsigned CMD_DEPTH = 4;

  // Cycles from a budget request to its answer
  localparam int unsigned BUDGET_LAT = 11;

  // Issue distances of the solver's sequencer, with four lanes to a
  // reciprocal unit. The top checks them against the solver's package.
  localparam int unsigned SOLVE_GROUP = 4;
  localparam int unsigned SOLVE_D_L = SOLVE_GROUP + FP_RECIP_LAT + 3;
  localparam int unsigned SOLVE_D_P = SOLVE_GROUP + FP_RECIP_LAT + FP_CMAC_LAT + 4;
  localparam int unsigned SOLVE_D_S = FP_CMAC_LAT + 3;
  localparam int unsigned SOLVE_C = SOLVE_D_P + SOLVE_D_S;

  // Fixed parts of the FIR engine counts: T_mf = ... + L + 2N + 31, and the
  // record reads of a matched-filter job, 9 + max(N, 8) ceil(E / 8)
  localparam int unsigned MF_FIXED = 31;
  localparam int unsigned MF_READ_FIXED = 9;

  // Pipeline points of the update unit and egress, from the take of an item
  localparam int unsigned UPD_DONE_LAT = 45;
  localparam int unsigned UPD_OUT_LAT = 26;
  localparam int unsigned EGRESS_LAT = 4;
  // Solver result of the first lane after the next command could be taken
  localparam int unsigned SOLVE_RES_LAT = 22;

  // TLAST beat to the first FIR job, ingress close and scheduler start
  localparam int unsigned START_LAT = 16;
  // Cycles added to each fixed part for the ordering rules of the update
  // unit's done pulses and the one-cycle steps of the job register
  localparam int unsigned MARGIN = 16;

  // Fixed parts of the need. With K >= 1: start, matched-filter done, the
  // first batch's lag sums, the last batch's results, update and egress
  localparam int unsigned NEED_FIXED = START_LAT + UPD_DONE_LAT + SOLVE_RES_LAT - 1 +
      UPD_OUT_LAT + EGRESS_LAT + MARGIN;
  // With K = 0: start, the last matched filter, update and egress
  localparam int unsigned NEED_FIXED_K0 = START_LAT + UPD_OUT_LAT + EGRESS_LAT + MARGIN;
  // Channel change of stage 1: the lag fetch ahead of the matched filter
  // (2N + 30), its done, the scheduler's cycle and the two-cycle lag start
  localparam int unsigned MF_WAIT_FIXED = 31 + UPD_DONE_LAT + 2;
  // Stage change: results of the dependency batch with the matched filter
  // sharing the update unit's input, its done and the scheduler's cycle
  localparam int unsigned BARRIER_FIXED = SOLVE_RES_LAT + 2 * LANES + UPD_DONE_LAT - 1;

endpackage
/* verilator lint_on UNUSEDPARAM */
