// Shared types, number format and unit interfaces of the adaptive engine
/* verilator lint_off UNUSEDPARAM */
package fbk_apc_pkg;

  // Sizes
  localparam int unsigned NUM_CH = 8;
  localparam int unsigned CH_W = 3;
  localparam int unsigned N_MIN = 4;
  localparam int unsigned N_MAX = 32;
  localparam int unsigned N_W = 6;  // holds 0 .. 32
  localparam int unsigned TAP_W = 5;  // tap, lag or row index 0 .. 31
  localparam int unsigned K_MAX = 3;
  localparam int unsigned K_W = 2;
  localparam int unsigned LANES = 32;
  localparam int unsigned LANE_W = 5;
  localparam int unsigned L_MAX = 1024;
  localparam int unsigned L_W = 11;  // holds 1 .. 1,024
  localparam int unsigned POS_MAX = 4096;  // R0 + L limit
  localparam int unsigned POS_W = 13;  // holds 0 .. 4,096
  localparam int unsigned BATCH_MAX = L_MAX / LANES;
  localparam int unsigned BATCH_W = 5;  // batch index 0 .. 31
  localparam int unsigned SAMPLE_W = 16;
  localparam int unsigned SEQ_W = 16;
  localparam int unsigned ENERGY_W = 37;  // sum of 32 taps of |s|^2, unsigned

  // Extended window of the matched filter and the estimate RAM:
  // p = R0 - (N - 1) + pos, 0 <= pos < L + 2 (N - 1)
  localparam int unsigned EXT_MAX = L_MAX + 2 * (N_MAX - 1);
  localparam int unsigned EXT_W = 11;  // pos 0 .. 1,085

  // Record bank: samples R0 - (N - 1) <= t < R0 + L + 2 (N - 1)
  localparam int unsigned REC_MAX = L_MAX + 3 * (N_MAX - 1);
  localparam int unsigned REC_DEPTH = 1120;
  localparam int unsigned REC_ADDR_W = 11;

  // D window: per slot, one row per lag, the y row and the rho row, P + N_MAX - 1 columns
  localparam int unsigned DWIN_SLOTS = 2;
  localparam int unsigned DWIN_ROWS = N_MAX + 2;
  localparam int unsigned DWIN_ROW_Y = N_MAX;
  localparam int unsigned DWIN_ROW_RHO = N_MAX + 1;
  localparam int unsigned DWIN_ROW_W = 6;
  localparam int unsigned DWIN_COLS = LANES + N_MAX - 1;

  // Solver matrix per lane: lower triangle of the bordered matrix of size N + 2
  localparam int unsigned BORDER_MAX = N_MAX + 2;
  localparam int unsigned MAT_ENTRIES = BORDER_MAX * (BORDER_MAX + 1) / 2;  // 595

  // Channel contexts of the estimate RAM: every channel of a PRI keeps its
  // rho from stage to stage, so the scheduler uses the channel as context
  localparam int unsigned NUM_CTX = 8;
  localparam int unsigned CTX_W = 3;

  // Floating-point format: sign, biased exponent, significand with a hidden one.
  // The exponent field 0 is zero (only the all-zero word), 1 .. 255 are normal.
  localparam int unsigned FP_MANT_W = 32;  // F, hidden one included
  localparam int unsigned FP_EXP_W = 8;
  localparam int unsigned FP_BIAS = 127;
  localparam int unsigned FP_FRAC_W = FP_MANT_W - 1;
  localparam int unsigned FP_W = 1 + FP_EXP_W + FP_FRAC_W;

  typedef struct packed {
    logic                 sign;
    logic [FP_EXP_W-1:0]  exp;
    logic [FP_FRAC_W-1:0] frac;
  } fp_t;

  typedef struct packed {
    fp_t re;
    fp_t im;
  } cfp_t;

  localparam fp_t FP_ZERO = '0;
  localparam fp_t FP_ONE = '{sign: 1'b0, exp: FP_EXP_W'(FP_BIAS), frac: '0};
  localparam fp_t FP_MAX = '{sign: 1'b0, exp: '1, frac: '1};

  // Complex 16-bit sample or tap
  typedef logic signed [SAMPLE_W-1:0] sample_t;

  typedef struct packed {
    sample_t re;
    sample_t im;
  } csample_t;

  // Latencies in cycles of the floating-point units, input register to result.
  // The units are free-running pipelines that take one operation per cycle.
  localparam int unsigned FP_ADD_LAT = 5;
  localparam int unsigned FP_MUL_LAT = 5;
  localparam int unsigned FP_CMAC_LAT = FP_MUL_LAT + 2 * FP_ADD_LAT;
  localparam int unsigned FP_RECIP_LAT = 14;
  localparam int unsigned FP_SQRT_LAT = 14;
  localparam int unsigned FP_CVT_LAT = 3;  // integer to format, format to fixed point

  // Unit ports with a fixed read latency
  localparam int unsigned REC_RD_LAT = 2;
  localparam int unsigned RHO_RD_LAT = 2;
  localparam int unsigned DWIN_RD_LAT = 2;

  // Output words: 32-bit I and Q with 8 fractional bits
  localparam int unsigned OUT_W = 32;
  localparam int unsigned OUT_FRAC = 8;

  // Where a piece of work belongs: the channel context, the stage and the batch
  typedef struct packed {
    logic               bank;  // record bank, and with it the bound set
    logic [CTX_W-1:0]   ctx;
    logic [CH_W-1:0]    ch;
    logic [K_W-1:0]     stage;
    logic [BATCH_W-1:0] batch;
  } apc_tag_t;

  // Values of one PRI's bound set that the arithmetic units read
  typedef struct packed {
    logic [N_W-1:0]       n;
    logic [K_W-1:0]       k;
    logic                 alpha_half;  // rho = |x| rather than |x|^2
    logic                 gc;  // gain-constrained estimate
    fp_t                  sigma2;
    logic [POS_W-1:0]     r0;
    logic [L_W-1:0]       l;
    logic [POS_W-1:0]     m;  // blanked samples
    logic [POS_W:0]       n_rec;  // samples in the PRI, up to 8,192
    fp_t                  inv_es;  // 1 / E_s
    fp_t                  sqrt_es;  // sqrt(E_s)
    logic [NUM_CH-1:0]    chmask;
    logic [SEQ_W-1:0]     seq;  // PRI sequence number
  } apc_set_t;

  typedef csample_t [N_MAX-1:0] apc_taps_t;

  // FIR engine job: the matched filter of a channel, or the lag sums of a batch
  typedef enum logic {
    FIR_MF  = 1'b0,
    FIR_LAG = 1'b1
  } fir_kind_e;

  typedef struct packed {
    fir_kind_e kind;
    apc_tag_t  tag;
    logic      slot;  // D window slot, lag sums only
  } fir_job_t;

  // Solver batch command
  typedef struct packed {
    apc_tag_t          tag;
    logic              slot;  // D window slot to load from
    logic [LANE_W:0]   lanes;  // lanes with a cell of the window, 1 .. 32
  } solve_cmd_t;

  // One cell's result of the solver
  typedef struct packed {
    apc_tag_t          tag;
    logic [LANE_W-1:0] lane;
    fp_t               q;  // s^H A^-1 s
    cfp_t              g;  // s^H A^-1 y
    fp_t               rho;  // rho of the previous stage at the cell
    logic              clamp;  // a pivot below sigma^2 / 2
    logic              ovf;  // an operation saturated
    logic              last;  // last lane of the batch
  } solve_res_t;

  // One matched-filter output of the extended window
  typedef struct packed {
    apc_tag_t         tag;
    logic [EXT_W-1:0] pos;
    cfp_t             x;
    logic             ovf;
    logic             last;  // last position of the extended window
  } mf_res_t;

  // One final estimate, already scaled by sqrt(E_s)
  typedef struct packed {
    apc_tag_t       tag;
    logic [L_W-1:0] index;  // cell 0 .. L - 1 of the window
    cfp_t           x;
    logic           ovf;
    logic           last;  // last cell of the record
  } est_out_t;

endpackage
/* verilator lint_on UNUSEDPARAM */
