// Register map, commit causes and interrupt bits of the adaptive engine
/* verilator lint_off UNUSEDPARAM */
package fbk_apc_regs_pkg;

  localparam int unsigned ADDR_W = 12;
  localparam int unsigned DATA_W = 32;
  localparam int unsigned CNT_W = 16;
  localparam int unsigned PRI_CYC_W = 24;
  localparam int unsigned SIGMA2_W = 32;  // SH_SIGMA2 word, format at F = 24

  localparam logic [DATA_W-1:0] ID_VALUE = 32'h4642_4B02;

  // Offsets
  localparam logic [ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [ADDR_W-1:0] REG_CMD = 12'h004;
  localparam logic [ADDR_W-1:0] REG_STATUS = 12'h008;
  localparam logic [ADDR_W-1:0] REG_IRQ_STATUS = 12'h00C;
  localparam logic [ADDR_W-1:0] REG_IRQ_ENABLE = 12'h010;
  localparam logic [ADDR_W-1:0] REG_CAUSE = 12'h014;
  localparam logic [ADDR_W-1:0] REG_NEED = 12'h018;
  localparam logic [ADDR_W-1:0] REG_SH_N = 12'h020;
  localparam logic [ADDR_W-1:0] REG_SH_K = 12'h024;
  localparam logic [ADDR_W-1:0] REG_SH_MODE = 12'h028;
  localparam logic [ADDR_W-1:0] REG_SH_SIGMA2 = 12'h02C;
  localparam logic [ADDR_W-1:0] REG_SH_R0 = 12'h030;
  localparam logic [ADDR_W-1:0] REG_SH_L = 12'h034;
  localparam logic [ADDR_W-1:0] REG_SH_M = 12'h038;
  localparam logic [ADDR_W-1:0] REG_SH_CHMASK = 12'h03C;
  localparam logic [ADDR_W-1:0] REG_SH_PRI_CYC = 12'h040;
  localparam logic [ADDR_W-1:0] ACT_OFFSET = 12'h040;  // ACT_x = SH_x + 0x40
  localparam logic [ADDR_W-1:0] REG_ACT_N = REG_SH_N + ACT_OFFSET;
  localparam logic [ADDR_W-1:0] REG_ACT_K = REG_SH_K + ACT_OFFSET;
  localparam logic [ADDR_W-1:0] REG_ACT_MODE = REG_SH_MODE + ACT_OFFSET;
  localparam logic [ADDR_W-1:0] REG_ACT_SIGMA2 = REG_SH_SIGMA2 + ACT_OFFSET;
  localparam logic [ADDR_W-1:0] REG_ACT_R0 = REG_SH_R0 + ACT_OFFSET;
  localparam logic [ADDR_W-1:0] REG_ACT_L = REG_SH_L + ACT_OFFSET;
  localparam logic [ADDR_W-1:0] REG_ACT_M = REG_SH_M + ACT_OFFSET;
  localparam logic [ADDR_W-1:0] REG_ACT_CHMASK = REG_SH_CHMASK + ACT_OFFSET;
  localparam logic [ADDR_W-1:0] REG_ACT_PRI_CYC = REG_SH_PRI_CYC + ACT_OFFSET;
  localparam logic [ADDR_W-1:0] REG_ES_LO = 12'h090;
  localparam logic [ADDR_W-1:0] REG_ES_HI = 12'h094;
  localparam logic [ADDR_W-1:0] REG_INV_ES = 12'h098;
  localparam logic [ADDR_W-1:0] REG_SQRT_ES = 12'h09C;
  localparam logic [ADDR_W-1:0] REG_CNT_OVERRUN = 12'h0A0;
  localparam logic [ADDR_W-1:0] REG_CNT_INACT = 12'h0A4;
  localparam logic [ADDR_W-1:0] REG_CNT_FRAMING = 12'h0A8;
  localparam logic [ADDR_W-1:0] REG_CNT_SAT = 12'h0AC;
  localparam logic [ADDR_W-1:0] REG_CNT_REFUSED = 12'h0B0;
  localparam logic [ADDR_W-1:0] REG_CNT_COMMIT_REF = 12'h0B4;
  localparam logic [ADDR_W-1:0] REG_CNT_RECORDS = 12'h0B8;
  localparam logic [ADDR_W-1:0] REG_CNT_CLAMP = 12'h0BC;
  localparam logic [ADDR_W-1:0] REG_CNT_FPSAT = 12'h0C0;
  localparam logic [ADDR_W-1:0] REG_PRI_SEQ = 12'h0C4;
  localparam logic [ADDR_W-1:0] REG_SH_TAP0 = 12'h100;
  localparam logic [ADDR_W-1:0] REG_ACT_TAP0 = 12'h180;

  // CMD values
  localparam logic [DATA_W-1:0] CMD_COMMIT = 32'd1;
  localparam logic [DATA_W-1:0] CMD_ABORT = 32'd2;

  // STATUS bits
  localparam int unsigned STATUS_ACT_VALID = 0;
  localparam int unsigned STATUS_PENDING = 1;
  localparam int unsigned STATUS_BANK0_BUSY = 2;
  localparam int unsigned STATUS_PROCESSING = 4;

  // Commit causes, in check order
  typedef enum logic [3:0] {
    CAUSE_NONE        = 4'd0,
    CAUSE_PENDING     = 4'd1,
    CAUSE_RANGE       = 4'd2,
    CAUSE_MASK        = 4'd3,
    CAUSE_SIGMA2      = 4'd4,
    CAUSE_ZERO_ENERGY = 4'd5,
    CAUSE_BUDGET      = 4'd6
  } cause_e;

  // σ² limits as exponent fields of the F = 24 word: 2^-16 .. 2^40
  localparam logic [7:0] SIGMA2_EXP_MIN = 8'd111;
  localparam logic [7:0] SIGMA2_EXP_MAX = 8'd167;

  // Interrupt bits
  localparam int unsigned IRQ_W = 9;
  localparam int unsigned IRQ_DROP_OVERRUN = 0;
  localparam int unsigned IRQ_DROP_INACTIVE = 1;
  localparam int unsigned IRQ_FRAMING = 2;
  localparam int unsigned IRQ_SATURATION = 3;
  localparam int unsigned IRQ_REFUSED_WRITE = 4;
  localparam int unsigned IRQ_COMMIT_REFUSED = 5;
  localparam int unsigned IRQ_SWAP_DONE = 6;
  localparam int unsigned IRQ_PIVOT_CLAMP = 7;
  localparam int unsigned IRQ_FP_SATURATED = 8;

  // Counters, in register order from CNT_OVERRUN
  localparam int unsigned NUM_CNT = 9;
  localparam int unsigned CNT_OVERRUN = 0;
  localparam int unsigned CNT_INACT = 1;
  localparam int unsigned CNT_FRAMING = 2;
  localparam int unsigned CNT_SAT = 3;
  localparam int unsigned CNT_REFUSED = 4;
  localparam int unsigned CNT_COMMIT_REF = 5;
  localparam int unsigned CNT_RECORDS = 6;
  localparam int unsigned CNT_CLAMP = 7;
  localparam int unsigned CNT_FPSAT = 8;
  localparam int unsigned CNT_INC_W = 4;  // widest increment of one cycle

endpackage
/* verilator lint_on UNUSEDPARAM */
