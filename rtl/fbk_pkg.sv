// Shared types, number formats and register map of the pulse-compression engine
// Constants shared by every unit; a build need not use each of them
/* verilator lint_off UNUSEDPARAM */
package fbk_pkg;

  // Channels and sizes
  localparam int unsigned NUM_CH = 8;
  localparam int unsigned CH_W = 3;
  localparam int unsigned NFFT_MIN_LOG2 = 8;
  localparam int unsigned FWD_MAX_LOG2 = 12;
  localparam int unsigned INV_MAX_LOG2 = 14;
  localparam int unsigned FWD_MAX_N = 1 << FWD_MAX_LOG2;
  localparam int unsigned INV_MAX_N = 1 << INV_MAX_LOG2;
  localparam int unsigned GAIN_MAX_N = 8192;
  localparam int unsigned LOG2_W = 4;
  localparam int unsigned IDX_W = 15;  // holds 0 .. 16,384
  localparam int unsigned REC_W = 13;  // holds 0 .. 4,096

  // Reset stage of every unit, behind the top's two-stage synchronizer
  localparam int unsigned RST_UNIT_STAGES = 1;

  // Register levels from the stall root in egress to the leaves in every unit
  localparam int unsigned ADV_TREE_DEPTH = 1;

  // Number formats
  localparam int unsigned SAMPLE_W = 16;
  localparam int unsigned FWD_W = 29;
  localparam int unsigned FWD_FRAC = 12;
  localparam int unsigned TW_W = 20;
  localparam int unsigned TW_FRAC = 18;
  localparam int unsigned TW_QUARTER = INV_MAX_N / 4;
  localparam int unsigned TW_TABLE_LOG2 = 14;  // generated table, any build
  localparam int unsigned MANT_W = 24;
  localparam int unsigned MANT_PEAK_LOG2 = 22;
  localparam int unsigned INV_W = 28;
  localparam int unsigned INV_LIMIT_LOG2 = INV_W - 2;
  localparam int unsigned WF_SHIFT = 6;
  localparam int unsigned ENERGY_W = 46;
  localparam int unsigned GM_W = 18;
  localparam int unsigned EXP_W = 9;
  localparam int unsigned OUT_W = 32;
  localparam int unsigned OUT_FRAC = 8;
  localparam int unsigned FL_MANT_W = 8;
  localparam int unsigned FL_EXP_W = 5;
  localparam int unsigned MAG_W = FWD_W + 1;
  localparam int unsigned AMAG_W = MANT_W + 1;
  localparam int unsigned PEAK_W = 72;
  localparam int unsigned L1_W = 84;
  localparam int unsigned GAIN_W = 16;
  localparam int unsigned PRI_CYC_W = 24;
  localparam int unsigned SEQ_W = 16;
  localparam int unsigned CNT_W = 16;
  localparam int unsigned NOISE_W = 78;
  localparam int unsigned GAIN_FRAC = 12;
  localparam int unsigned GAIN_ADDR_W = 13;
  localparam int unsigned FWD_HOLD = 4160;
  // Forward transform: claim to the first landing write, and split read to
  // its last bin at the statistics
  localparam int unsigned FWD_LAND_LATENCY = 4144;
  localparam int unsigned SPLIT_BIN_LATENCY = 10;

  typedef logic signed [SAMPLE_W-1:0] sample_t;
  typedef logic signed [FWD_W-1:0] fwd_word_t;
  typedef logic signed [TW_W-1:0] tw_word_t;
  typedef logic signed [MANT_W-1:0] mant_t;
  typedef logic signed [INV_W-1:0] inv_word_t;
  typedef logic signed [EXP_W-1:0] exp_t;

  typedef struct packed {
    sample_t q;
    sample_t i;
  } cpx16_t;

  typedef struct packed {
    fwd_word_t im;
    fwd_word_t re;
  } cpx_fwd_t;

  typedef struct packed {
    tw_word_t im;
    tw_word_t re;
  } cpx_tw_t;

  typedef struct packed {
    mant_t im;
    mant_t re;
  } cpx_mant_t;

  typedef struct packed {
    inv_word_t im;
    inv_word_t re;
  } cpx_inv_t;

  // Short float rounded up: value = mant * 2**exp
  typedef struct packed {
    logic [FL_EXP_W-1:0] exp;
    logic [FL_MANT_W-1:0] mant;
  } fl8_t;

  // Folded replica table entry: peak and sum over the U folds
  typedef struct packed {
    fl8_t sum;
    fl8_t peak;
  } fold_t;

  // Slot life cycle
  typedef enum logic [2:0] {
    SLOT_FREE      = 3'd0,
    SLOT_COMPUTING = 3'd1,
    SLOT_READY     = 3'd2,
    SLOT_ACTIVE    = 3'd3,
    SLOT_RETIRED   = 3'd4
  } slot_state_e;

  // Register set: travels with every record
  typedef struct packed {
    logic [PRI_CYC_W-1:0] pri_cycles;
    logic [IDX_W-1:0]     gate_len;
    logic [IDX_W-1:0]     gate_start;
    logic [NUM_CH-1:0]    ch_mask;
    logic                 zmf;
    logic                 real_mode;
    logic [REC_W-1:0]     n_rec;
    logic [REC_W-2:0]     m;
  } regset_t;

  // Waveform slot sizes, fixed by a waveform commit
  typedef struct packed {
    logic [IDX_W-1:0]  l_u;
    logic [1:0]        u_log2;
    logic [LOG2_W-1:0] nfft_log2;
  } wavecfg_t;

  // Slot values published by the waveform unit once READY
  typedef struct packed {
    wavecfg_t                cfg;
    logic [ENERGY_W-1:0]     energy;
    logic [GM_W-1:0]         g_mant;
    exp_t                    g_exp;
    exp_t                    spec_exp;
    logic signed [6:0]       spec_shift;
  } slot_info_t;

  // Record descriptor, from acceptance to the last bin
  typedef struct packed {
    logic [3:0]       in_shift;
    logic [SEQ_W-1:0] seq;
    logic [CH_W-1:0]  chan;
    logic             slot;
    logic             bank;
    logic             last_in_pri;
    logic [REC_W-1:0] n_rx;
    regset_t          rs;
    wavecfg_t         wc;
  } desc_t;

  // Record statistics from the forward transform
  typedef struct packed {
    logic [L1_W-1:0]   l1;
    logic [PEAK_W-1:0] peak;
  } stats_t;

  // Frame header at the inverse input
  typedef struct packed {
    logic                    wave;
    desc_t                   desc;
    exp_t                    exp;
    logic [LOG2_W-1:0]       n_log2;
    logic [INV_MAX_LOG2-1:0] shift;
  } inv_frame_t;

  // Commit and refusal causes
  typedef enum logic [3:0] {
    CAUSE_NONE        = 4'd0,
    CAUSE_PENDING     = 4'd1,
    CAUSE_RANGE       = 4'd2,
    CAUSE_FILL        = 4'd3,
    CAUSE_MASK        = 4'd4,
    CAUSE_BUDGET      = 4'd5,
    CAUSE_NOT_LOADED  = 4'd6,
    CAUSE_SLOT_BUSY   = 4'd7,
    CAUSE_ZERO_ENERGY = 4'd8,
    CAUSE_GAIN_LEN    = 4'd9,
    CAUSE_NO_ACTIVE   = 4'd10,
    CAUSE_ABORTED     = 4'd11
  } cause_e;

  // Interrupt and status bits
  typedef enum int unsigned {
    IRQ_DROP_OVERRUN  = 0,
    IRQ_DROP_INACTIVE = 1,
    IRQ_FRAMING       = 2,
    IRQ_SHORT_PRI     = 3,
    IRQ_SATURATION    = 4,
    IRQ_REFUSED_WRITE = 5,
    IRQ_WLAST         = 6,
    IRQ_COMMIT_REFUSE = 7,
    IRQ_SWAP_DONE     = 8,
    IRQ_SHADOW_READY  = 9,
    IRQ_NOISE_READY   = 10
  } irq_bit_e;
  localparam int unsigned IRQ_W = 11;

  // Event pulses from the datapath units to the counters
  typedef struct packed {
    logic drop_overrun;
    logic drop_inactive;
    logic framing;
    logic short_pri;
  } ing_event_t;

  // APB register map (byte offsets)
  localparam logic [11:0] REG_ID          = 12'h000;
  localparam logic [11:0] REG_CMD         = 12'h004;
  localparam logic [11:0] REG_STATUS      = 12'h008;
  localparam logic [11:0] REG_IRQ_STATUS  = 12'h00C;
  localparam logic [11:0] REG_IRQ_ENABLE  = 12'h010;
  localparam logic [11:0] REG_CAUSE       = 12'h014;
  localparam logic [11:0] REG_SH_M        = 12'h020;
  localparam logic [11:0] REG_SH_NREC     = 12'h024;
  localparam logic [11:0] REG_SH_MODE     = 12'h028;
  localparam logic [11:0] REG_SH_CHMASK   = 12'h02C;
  localparam logic [11:0] REG_SH_GATE_ST  = 12'h030;
  localparam logic [11:0] REG_SH_GATE_LEN = 12'h034;
  localparam logic [11:0] REG_SH_PRI_CYC  = 12'h038;
  localparam logic [11:0] REG_SH_NFFT     = 12'h040;
  localparam logic [11:0] REG_SH_U        = 12'h044;
  localparam logic [11:0] REG_SH_LU       = 12'h048;
  localparam logic [11:0] REG_ACT_M       = 12'h060;
  localparam logic [11:0] REG_ACT_NREC    = 12'h064;
  localparam logic [11:0] REG_ACT_MODE    = 12'h068;
  localparam logic [11:0] REG_ACT_CHMASK  = 12'h06C;
  localparam logic [11:0] REG_ACT_WAVE    = 12'h070;
  localparam logic [11:0] REG_SLOT0_EU_LO = 12'h080;
  localparam logic [11:0] REG_SLOT0_EU_HI = 12'h084;
  localparam logic [11:0] REG_SLOT0_G     = 12'h088;
  localparam logic [11:0] REG_SLOT1_EU_LO = 12'h090;
  localparam logic [11:0] REG_SLOT1_EU_HI = 12'h094;
  localparam logic [11:0] REG_SLOT1_G     = 12'h098;
  localparam logic [11:0] REG_CNT_OVERRUN = 12'h0A0;
  localparam logic [11:0] REG_CNT_INACT   = 12'h0A4;
  localparam logic [11:0] REG_CNT_FRAMING = 12'h0A8;
  localparam logic [11:0] REG_CNT_SHORT   = 12'h0AC;
  localparam logic [11:0] REG_CNT_SAT     = 12'h0B0;
  localparam logic [11:0] REG_CNT_REFUSED = 12'h0B4;
  localparam logic [11:0] REG_CNT_WLAST   = 12'h0B8;
  localparam logic [11:0] REG_CNT_RECORDS = 12'h0BC;
  localparam logic [11:0] REG_PRI_SEQ     = 12'h0C0;
  localparam logic [11:0] REG_NOISE_BASE  = 12'h100;  // 8 x (NOISE_LO, NOISE_MID, NOISE_HI, NOISE_CNT)

  localparam logic [31:0] ID_VALUE = 32'h4642_4b01;

  // Command bits
  localparam int unsigned CMD_REG_COMMIT = 0;
  localparam int unsigned CMD_WAVE_COMMIT = 1;
  localparam int unsigned CMD_ABORT = 2;

  // Table port address map (byte address)
  localparam int unsigned TBL_ADDR_W = 17;
  localparam int unsigned TBL_SEL_BIT = 16;

  // Bit reversal of the low n bits
  function automatic logic [IDX_W-1:0] bitrev(input logic [IDX_W-1:0] x, input logic [LOG2_W-1:0] n);
    logic [IDX_W-1:0] r;
    int unsigned width;
    width = int'(n);
    r = '0;
    for (int unsigned b = 0; b < INV_MAX_LOG2; b++) begin
      if (b < width) r[width-1-b] = x[b];
    end
    return r;
  endfunction

endpackage
/* verilator lint_on UNUSEDPARAM */
