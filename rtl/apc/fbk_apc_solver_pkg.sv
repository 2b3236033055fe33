// Solver-local types, stage offsets and issue spacing
package fbk_apc_solver_pkg;
  import fbk_apc_pkg::*;

  // Lanes per reciprocal unit, and the units
  localparam int unsigned GROUP = 4;
  localparam int unsigned GROUP_W = 2;
  localparam int unsigned GROUPS = LANES / GROUP;

  // Register levels from the sequencer's root to a lane: one copy per group,
  // then the lane's own input register
  localparam int unsigned FANOUT_LAT = 2;

  // Row or column index 0 .. N_MAX + 1, and the RAM addresses
  localparam int unsigned IDX_W = 6;
  localparam int unsigned MAT_ADDR_W = $clog2(MAT_ENTRIES);
  localparam int unsigned COL_DEPTH = 2 * (2 ** IDX_W);
  localparam int unsigned COL_ADDR_W = IDX_W + 1;

  // Root stages, in cycles after an operation issues. A lane reads c at
  // stage ST_CREAD and writes the result at stage ST_WB, both FANOUT_LAT later.
  localparam int unsigned ST_CREAD = FP_MUL_LAT + FP_ADD_LAT;
  localparam int unsigned ST_WB = 2 + FP_CMAC_LAT;
  localparam int unsigned HAZARD_WINDOW = ST_WB - ST_CREAD;

  // Issue spacing, in root cycles: first load operation to the first scaling
  // of step 0, pivot update to the first scaling of the next step, first
  // scaling to the first update of the same step
  localparam int unsigned LOAD_TO_S = GROUP + FP_RECIP_LAT + 3;
  localparam int unsigned PIVOT_TO_S = GROUP + FP_RECIP_LAT + FP_CMAC_LAT + 4;
  localparam int unsigned S_TO_A = FP_CMAC_LAT + 3;
  localparam int unsigned TIMER_W = 6;

  typedef enum logic [1:0] {
    OP_SCALE = 2'd0,  // l = scale(B[i][j], r_j) into the scaled column
    OP_NEXT  = 2'd1,  // update of column j + 1 into the next pivot column
    OP_REST  = 2'd2   // update of a later column in the matrix RAM
  } op_kind_e;

  // One lane operation as the sequencer issues it
  typedef struct packed {
    logic             valid;
    op_kind_e         kind;
    logic             diag;     // i == k, imaginary part of the result zero
    logic             bank;     // step parity
    logic [IDX_W-1:0] row;
    logic [IDX_W-1:0] col;
    logic             step0;
    logic             zero_c;   // trailing block at step 0
    logic             pivot;    // result is the next pivot
    logic             res_q;
    logic             res_g;    // also the last operation of the batch
    logic             capture;  // rho and clamp flag to the result registers
  } op_t;

  // Lane streams: operand reads at issue, c read, write-back
  typedef struct packed {
    logic                  valid;
    logic                  scale;
    logic                  diag;
    logic [COL_ADDR_W-1:0] col_addr;
    logic [COL_ADDR_W-1:0] scaled_addr;
    logic                  capture;
  } lane_issue_t;

  typedef struct packed {
    logic                  valid;
    logic                  zero;
    logic [MAT_ADDR_W-1:0] addr;
  } lane_cread_t;

  typedef struct packed {
    logic                  valid;
    logic                  to_scaled;
    logic                  to_col;
    logic                  to_mat;
    logic [COL_ADDR_W-1:0] col_addr;
    logic [MAT_ADDR_W-1:0] mat_addr;
    logic                  pivot;
    logic                  res_q;
    logic                  res_g;
  } lane_wb_t;

  // Load operation. Window data of the lane arrives with it.
  typedef struct packed {
    logic                  valid;
    logic                  pivot;
    logic                  to_col;
    logic                  to_mat;
    logic                  rho;
    logic                  tap;
    logic [MAT_ADDR_W-1:0] addr;
  } load_ctl_t;

  typedef struct packed {
    load_ctl_t ctl;
    cfp_t      tap_value;  // conj(cvt(s[k])), the same for every lane
  } load_t;

  // Order-preserving key of a word: a < b exactly when key(a) < key(b)
  typedef logic [FP_W-1:0] fp_key_t;

  function automatic fp_key_t fp_key(input fp_t value);
    if (value.sign) return {1'b0, ~{value.exp, value.frac}};
    return {1'b1, value.exp, value.frac};
  endfunction

  // Batch values every lane compares its pivots with
  typedef struct packed {
    fp_t     sigma2;
    fp_key_t sigma2_key;
    fp_key_t half_key;    // key of a word w with d < w exactly when d < sigma2 / 2
  } pivot_ref_t;

  // One lane's results of a batch
  typedef struct packed {
    fp_t  q;
    cfp_t g;
    fp_t  rho;
    logic clamp;
    logic ovf;
  } lane_res_t;

endpackage
