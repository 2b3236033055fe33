// Sizes, pipeline stages and D-window ports of the FIR engine
package fbk_apc_fir_pkg;
  import fbk_apc_pkg::*;

  // Matched filter: eight positions per group, exact integer sums
  localparam int unsigned MF_LANES = 8;
  localparam int unsigned MF_LANE_W = 3;
  localparam int unsigned MF_PROD_W = 2 * SAMPLE_W;
  localparam int unsigned MF_ACC_W = MF_PROD_W + 1 + TAP_W;
  localparam int unsigned MF_GROUP_W = 8;  // up to 136 groups
  localparam int unsigned MF_FIFO_DEPTH = 32;
  localparam int unsigned MF_CREDIT_W = 6;

  // Lag sums: eight columns per block, eight blocks per row at most
  localparam int unsigned LAG_LANES = 8;
  localparam int unsigned LAG_BLOCKS = 8;
  localparam int unsigned BLOCK_W = 3;
  localparam int unsigned LAG_PROD_W = 2 * SAMPLE_W + 1;
  localparam int unsigned COL_W = 6;  // column 0 .. 62

  // Previous-stage rho of one batch, 2 N + 30 positions, in eight banks
  localparam int unsigned RHO_BANKS = 8;
  localparam int unsigned RHO_ENTRIES = 12;
  localparam int unsigned RHO_ENTRY_W = 4;
  localparam int unsigned RHO_IDX_W = 7;

  // Lag pipeline, in cycles after the issue
  localparam int unsigned LP_TAP = 1;
  localparam int unsigned LP_CVT = 6;
  localparam int unsigned LP_MUL = LP_CVT + FP_CVT_LAT;
  localparam int unsigned LP_ADD = LP_MUL + FP_MUL_LAT;
  localparam int unsigned LP_RES = LP_ADD + FP_ADD_LAT;
  localparam int unsigned LP_WR = LP_RES + 1;

  // Feedback of an accumulator: the adder output itself, its registered copy
  // or the accumulator RAM, by the number of blocks in the row
  typedef enum logic [1:0] {
    FB_LIVE = 2'd0,
    FB_REG  = 2'd1,
    FB_RAM  = 2'd2
  } lag_fb_e;

  // D window: 32 banks of 128 words. A slot keeps its words at the bottom
  // of a bank (slot 0) or at the top (slot 1), and slot 1's columns are
  // rotated by 16 banks, so both fit in one macro.
  localparam int unsigned DWIN_BANKS = LANES;
  localparam int unsigned DWIN_DEPTH = 128;
  localparam int unsigned DWIN_ADDR_W = 7;
  localparam int unsigned DWIN_LOC_Y = N_MAX;
  localparam int unsigned DWIN_LOC_HIGH = N_MAX + 2;

  // Writes into the D window: one y column, or one block of a lag row
  typedef struct packed {
    logic             valid;
    logic             slot;
    logic [COL_W-1:0] col;
    cfp_t             data;
  } dwin_col_wr_t;

  typedef struct packed {
    logic                 valid;
    logic                 slot;
    logic [TAP_W-1:0]     row;
    logic [BLOCK_W-1:0]   block;
    logic [LAG_LANES-1:0] mask;
    cfp_t [LAG_LANES-1:0] data;
  } dwin_blk_wr_t;

endpackage
