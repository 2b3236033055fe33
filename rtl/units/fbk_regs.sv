// APB4 slave with the shadow registers, interrupt registers, event counters and
// noise estimates. PADDR is registered in the setup phase and decoded in the
// first access cycle, so PREADY, PRDATA and PSLVERR come from flops and a
// normal access completes in its second access cycle, with one wait state. A
// CMD write is passed to the scheduler and holds PREADY low until the
// scheduler reports it done.
`include "fbk_assert.svh"

module fbk_regs
  import fbk_pkg::*;
#(
    localparam int unsigned CMD_W = 3
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4
    input  logic [11:0] paddr_i,
    input  logic        psel_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the assertions look at PENABLE, an access is answered from PSEL
    input  logic        penable_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        pwrite_i,
    input  logic [31:0] pwdata_i,
    input  logic [ 3:0] pstrb_i,
    output logic        pready_o,
    output logic [31:0] prdata_o,
    output logic        pslverr_o,

    // Shadow set
    output regset_t  sh_rs_o,
    output wavecfg_t sh_wc_o,
    input  logic     shadow_free_i,

    // Command to the scheduler, one-hot
    output logic             cmd_valid_o,
    output logic [CMD_W-1:0] cmd_o,
    input  logic             cmd_done_i,
    input  logic             cmd_err_i,

    // Scheduler state for read-back
    input logic                       act_valid_i,
    input logic                       pending_i,
    input logic                       act_slot_i,
    input slot_state_e                slot_state_i [2],
    input logic                       shadow_slot_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // The active noise gate and PRI_CYCLES have no registers of their own
    input regset_t                    act_rs_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input wavecfg_t                   act_wc_i,
    input cause_e                     cause_i,
    input logic        [ENERGY_W-1:0] energy_i     [2],
    input logic        [    GM_W-1:0] g_mant_i     [2],
    input exp_t                       g_exp_i      [2],

    // Events
    input ing_event_t ing_evt_i,
    input logic       sat_evt_i,
    input logic       tbl_refused_i,
    input logic       tbl_wlast_err_i,
    input logic       rec_done_i,
    input logic       pri_start_i,
    input logic       commit_refused_i,
    input logic       swap_done_i,
    input logic       shadow_ready_i,

    // Noise estimates
    input logic               noise_pub_i,
    input logic [   CH_W-1:0] noise_chan_i,
    input logic [NOISE_W-1:0] noise_sum_i,
    input logic [  IDX_W-1:0] noise_cnt_i,

    output logic irq_o
);

  localparam int unsigned DATA_W = 32;
  localparam logic [3:0] STRB_ALL = 4'b1111;

  // Counters
  localparam int unsigned NUM_CNT = 8;
  localparam int unsigned CNT_OVERRUN = 0;
  localparam int unsigned CNT_INACT = 1;
  localparam int unsigned CNT_FRAMING = 2;
  localparam int unsigned CNT_SHORT = 3;
  localparam int unsigned CNT_SAT = 4;
  localparam int unsigned CNT_REFUSED = 5;
  localparam int unsigned CNT_WLAST = 6;
  localparam int unsigned CNT_RECORDS = 7;
  localparam logic [CNT_W-1:0] CNT_MAX = '1;

  // Noise registers, four words per channel
  localparam int unsigned NOISE_HELD_W = NOISE_W - DATA_W;
  localparam int unsigned NOISE_TOP_W = NOISE_W - 2 * DATA_W;
  localparam int unsigned NOISE_WORD_LO = 0;
  localparam int unsigned NOISE_WORD_MID = 1;
  localparam int unsigned NOISE_WORD_HI = 2;
  localparam int unsigned NOISE_WORD_CNT = 3;

  typedef enum logic [1:0] {
    APB_IDLE   = 2'd0,
    APB_ACCESS = 2'd1,
    APB_CMD    = 2'd2,
    APB_DECODE = 2'd3
  } apb_state_e;

  apb_state_e              state_q;
  apb_state_e              state_d;
  logic       [      11:0] addr_q;
  logic                    pready_q;
  logic                    pready_d;
  logic                    pslverr_q;
  logic                    pslverr_d;
  logic       [DATA_W-1:0] prdata_q;
  logic       [DATA_W-1:0] prdata_d;
  logic                    write_ok_q;
  logic                    write_ok_d;
  logic                    refused_q;
  logic                    refused_d;
  logic                    cmd_valid_q;
  logic                    cmd_valid_d;
  logic       [ CMD_W-1:0] cmd_q;
  logic       [ CMD_W-1:0] cmd_d;

  regset_t                 sh_rs_q;
  wavecfg_t                sh_wc_q;
  logic       [ IRQ_W-1:0] irq_status_q;
  logic       [ IRQ_W-1:0] irq_status_d;
  logic       [ IRQ_W-1:0] irq_enable_q;
  logic       [ IRQ_W-1:0] irq_enable_d;
  logic                    irq_q;
  logic       [ CNT_W-1:0] cnt_q        [NUM_CNT];
  logic       [ SEQ_W-1:0] pri_seq_q;

  // Decode of the registered address
  logic                    setup;
  logic                    decode;
  logic                    mapped;
  logic                    writable;
  logic                    slot_field;
  logic                    is_cmd;
  logic                    cmd_one_hot;
  logic                    write_bad;
  logic       [DATA_W-1:0] rd_data;
  logic                    noise_hit;
  logic       [  CH_W-1:0] noise_chan;
  logic       [       1:0] noise_word;

  // Noise window at 0x100 + 16c + 4w, all of it mapped
  assign noise_hit  = (addr_q[11:7] == REG_NOISE_BASE[11:7]) && (addr_q[1:0] == 2'b00);
  assign noise_chan = addr_q[6:4];
  assign noise_word = addr_q[3:2];

  // Latest estimate and the words captured by the last NOISE_LO read
  logic [NOISE_W-1:0] noise_sum_q[NUM_CH];
  logic [IDX_W-1:0] noise_cnt_q[NUM_CH];
  logic [NOISE_HELD_W-1:0] noise_held_sum_q[NUM_CH];
  logic [IDX_W-1:0] noise_held_cnt_q[NUM_CH];

  // PENABLE is not looked at, so that an access cut by our own reset is still
  // answered and the master does not hang.
  assign setup = (state_q == APB_IDLE) && psel_i;
  assign decode = state_q == APB_DECODE;
  assign cmd_one_hot = (pwdata_i == 32'd1) || (pwdata_i == 32'd2) || (pwdata_i == 32'd4);

  always_comb begin
    mapped = 1'b1;
    writable = 1'b0;
    slot_field = 1'b0;
    is_cmd = 1'b0;
    rd_data = '0;

    unique case (addr_q)
      REG_ID: rd_data = ID_VALUE;
      REG_CMD: begin
        writable = 1'b1;
        is_cmd   = 1'b1;
      end
      REG_STATUS: begin
        rd_data[0]   = act_valid_i;
        rd_data[1]   = pending_i;
        rd_data[2]   = act_slot_i;
        rd_data[5:3] = slot_state_i[0];
        rd_data[8:6] = slot_state_i[1];
        rd_data[9]   = shadow_slot_i;
      end
      REG_IRQ_STATUS: begin
        writable = 1'b1;
        rd_data[IRQ_W-1:0] = irq_status_q;
      end
      REG_IRQ_ENABLE: begin
        writable = 1'b1;
        rd_data[IRQ_W-1:0] = irq_enable_q;
      end
      REG_CAUSE: rd_data[3:0] = cause_i;

      // Shadow set
      REG_SH_M: begin
        writable = 1'b1;
        rd_data[REC_W-2:0] = sh_rs_q.m;
      end
      REG_SH_NREC: begin
        writable = 1'b1;
        rd_data[REC_W-1:0] = sh_rs_q.n_rec;
      end
      REG_SH_MODE: begin
        writable = 1'b1;
        rd_data[1:0] = {sh_rs_q.zmf, sh_rs_q.real_mode};
      end
      REG_SH_CHMASK: begin
        writable = 1'b1;
        rd_data[NUM_CH-1:0] = sh_rs_q.ch_mask;
      end
      REG_SH_GATE_ST: begin
        writable = 1'b1;
        rd_data[IDX_W-1:0] = sh_rs_q.gate_start;
      end
      REG_SH_GATE_LEN: begin
        writable = 1'b1;
        rd_data[IDX_W-1:0] = sh_rs_q.gate_len;
      end
      REG_SH_PRI_CYC: begin
        writable = 1'b1;
        rd_data[PRI_CYC_W-1:0] = sh_rs_q.pri_cycles;
      end
      REG_SH_NFFT: begin
        writable = 1'b1;
        slot_field = 1'b1;
        rd_data[LOG2_W-1:0] = sh_wc_q.nfft_log2;
      end
      REG_SH_U: begin
        writable = 1'b1;
        slot_field = 1'b1;
        rd_data[1:0] = sh_wc_q.u_log2;
      end
      REG_SH_LU: begin
        writable = 1'b1;
        slot_field = 1'b1;
        rd_data[IDX_W-1:0] = sh_wc_q.l_u;
      end

      // Active set and slot
      REG_ACT_M: rd_data[REC_W-2:0] = act_rs_i.m;
      REG_ACT_NREC: rd_data[REC_W-1:0] = act_rs_i.n_rec;
      REG_ACT_MODE: rd_data[1:0] = {act_rs_i.zmf, act_rs_i.real_mode};
      REG_ACT_CHMASK: rd_data[NUM_CH-1:0] = act_rs_i.ch_mask;
      REG_ACT_WAVE: rd_data[IDX_W+5:0] = {act_wc_i.l_u, act_wc_i.u_log2, act_wc_i.nfft_log2};

      // Slot values
      REG_SLOT0_EU_LO: rd_data = energy_i[0][DATA_W-1:0];
      REG_SLOT0_EU_HI: rd_data[ENERGY_W-DATA_W-1:0] = energy_i[0][ENERGY_W-1:DATA_W];
      REG_SLOT0_G: rd_data[GM_W+EXP_W-1:0] = {g_exp_i[0], g_mant_i[0]};
      REG_SLOT1_EU_LO: rd_data = energy_i[1][DATA_W-1:0];
      REG_SLOT1_EU_HI: rd_data[ENERGY_W-DATA_W-1:0] = energy_i[1][ENERGY_W-1:DATA_W];
      REG_SLOT1_G: rd_data[GM_W+EXP_W-1:0] = {g_exp_i[1], g_mant_i[1]};

      // Counters
      REG_CNT_OVERRUN: rd_data[CNT_W-1:0] = cnt_q[CNT_OVERRUN];
      REG_CNT_INACT: rd_data[CNT_W-1:0] = cnt_q[CNT_INACT];
      REG_CNT_FRAMING: rd_data[CNT_W-1:0] = cnt_q[CNT_FRAMING];
      REG_CNT_SHORT: rd_data[CNT_W-1:0] = cnt_q[CNT_SHORT];
      REG_CNT_SAT: rd_data[CNT_W-1:0] = cnt_q[CNT_SAT];
      REG_CNT_REFUSED: rd_data[CNT_W-1:0] = cnt_q[CNT_REFUSED];
      REG_CNT_WLAST: rd_data[CNT_W-1:0] = cnt_q[CNT_WLAST];
      REG_CNT_RECORDS: rd_data[CNT_W-1:0] = cnt_q[CNT_RECORDS];
      REG_PRI_SEQ: rd_data[SEQ_W-1:0] = pri_seq_q;

      default: begin
        if (!noise_hit) begin
          mapped = 1'b0;
        end else begin
          unique case (noise_word)
            2'(NOISE_WORD_LO): rd_data = noise_sum_q[noise_chan][DATA_W-1:0];
            2'(NOISE_WORD_MID): rd_data = noise_held_sum_q[noise_chan][DATA_W-1:0];
            2'(NOISE_WORD_HI):
            rd_data[NOISE_TOP_W-1:0] = noise_held_sum_q[noise_chan][NOISE_HELD_W-1:DATA_W];
            2'(NOISE_WORD_CNT): rd_data[IDX_W-1:0] = noise_held_cnt_q[noise_chan];
            default: ;
          endcase
        end
      end
    endcase
  end

  assign write_bad = !writable || (pstrb_i != STRB_ALL) || (is_cmd && !cmd_one_hot) ||
      (slot_field && !shadow_free_i);

  // Access sequencing
  always_comb begin
    state_d = state_q;
    pready_d = 1'b0;
    pslverr_d = 1'b0;
    prdata_d = '0;
    write_ok_d = 1'b0;
    refused_d = 1'b0;
    cmd_valid_d = cmd_valid_q;
    cmd_d = cmd_q;

    unique case (state_q)
      APB_IDLE: begin
        if (setup) begin
          state_d = APB_DECODE;
        end
      end
      APB_DECODE: begin
        if (!mapped || (pwrite_i && write_bad)) begin
          state_d   = APB_ACCESS;
          pready_d  = 1'b1;
          pslverr_d = 1'b1;
          refused_d = 1'b1;
        end else if (pwrite_i && is_cmd) begin
          state_d = APB_CMD;
          cmd_valid_d = 1'b1;
          cmd_d = pwdata_i[CMD_W-1:0];
        end else begin
          state_d = APB_ACCESS;
          pready_d = 1'b1;
          write_ok_d = pwrite_i;
          prdata_d = pwrite_i ? '0 : rd_data;
        end
      end
      APB_ACCESS: begin
        state_d = APB_IDLE;
      end
      APB_CMD: begin
        if (cmd_done_i) begin
          state_d = APB_ACCESS;
          pready_d = 1'b1;
          pslverr_d = cmd_err_i;
          cmd_valid_d = 1'b0;
        end
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= APB_IDLE;
      addr_q <= '0;
      pready_q <= 1'b0;
      pslverr_q <= 1'b0;
      write_ok_q <= 1'b0;
      refused_q <= 1'b0;
      cmd_valid_q <= 1'b0;
      cmd_q <= '0;
      prdata_q <= '0;
    end else begin
      state_q <= state_d;
      if (setup) addr_q <= paddr_i;
      pready_q <= pready_d;
      pslverr_q <= pslverr_d;
      write_ok_q <= write_ok_d;
      refused_q <= refused_d;
      cmd_valid_q <= cmd_valid_d;
      cmd_q <= cmd_d;
      prdata_q <= prdata_d;
    end
  end

  // Writes land in the last access cycle, with PWDATA still held
  logic write_fire;
  logic apb_refused;

  assign write_fire  = (state_q == APB_ACCESS) && write_ok_q;
  assign apb_refused = (state_q == APB_ACCESS) && refused_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sh_rs_q <= '0;
      sh_wc_q <= '0;
    end else if (write_fire) begin
      unique case (addr_q)
        REG_SH_M: sh_rs_q.m <= pwdata_i[REC_W-2:0];
        REG_SH_NREC: sh_rs_q.n_rec <= pwdata_i[REC_W-1:0];
        REG_SH_MODE: begin
          sh_rs_q.real_mode <= pwdata_i[0];
          sh_rs_q.zmf <= pwdata_i[1];
        end
        REG_SH_CHMASK: sh_rs_q.ch_mask <= pwdata_i[NUM_CH-1:0];
        REG_SH_GATE_ST: sh_rs_q.gate_start <= pwdata_i[IDX_W-1:0];
        REG_SH_GATE_LEN: sh_rs_q.gate_len <= pwdata_i[IDX_W-1:0];
        REG_SH_PRI_CYC: sh_rs_q.pri_cycles <= pwdata_i[PRI_CYC_W-1:0];
        REG_SH_NFFT: sh_wc_q.nfft_log2 <= pwdata_i[LOG2_W-1:0];
        REG_SH_U: sh_wc_q.u_log2 <= pwdata_i[1:0];
        REG_SH_LU: sh_wc_q.l_u <= pwdata_i[IDX_W-1:0];
        default: ;
      endcase
    end
  end

  // Interrupts: an event wins over a clear in the same cycle
  logic [IRQ_W-1:0] irq_set;
  logic [IRQ_W-1:0] irq_clear;

  always_comb begin
    irq_set = '0;
    irq_set[IRQ_DROP_OVERRUN] = ing_evt_i.drop_overrun;
    irq_set[IRQ_DROP_INACTIVE] = ing_evt_i.drop_inactive;
    irq_set[IRQ_FRAMING] = ing_evt_i.framing;
    irq_set[IRQ_SHORT_PRI] = ing_evt_i.short_pri;
    irq_set[IRQ_SATURATION] = sat_evt_i;
    irq_set[IRQ_REFUSED_WRITE] = apb_refused || tbl_refused_i;
    irq_set[IRQ_WLAST] = tbl_wlast_err_i;
    irq_set[IRQ_COMMIT_REFUSE] = commit_refused_i;
    irq_set[IRQ_SWAP_DONE] = swap_done_i;
    irq_set[IRQ_SHADOW_READY] = shadow_ready_i;
    irq_set[IRQ_NOISE_READY] = noise_pub_i;

    irq_clear = '0;
    if (write_fire && (addr_q == REG_IRQ_STATUS)) begin
      irq_clear = pwdata_i[IRQ_W-1:0];
    end

    irq_enable_d = irq_enable_q;
    if (write_fire && (addr_q == REG_IRQ_ENABLE)) begin
      irq_enable_d = pwdata_i[IRQ_W-1:0];
    end

    irq_status_d = (irq_status_q & ~irq_clear) | irq_set;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q <= 1'b0;
    end else begin
      irq_status_q <= irq_status_d;
      irq_enable_q <= irq_enable_d;
      irq_q <= |(irq_status_d & irq_enable_d);
    end
  end

  // Saturating counters; REFUSED can take an APB and a table refusal at once
  logic [1:0] cnt_inc[NUM_CNT];

  always_comb begin
    cnt_inc[CNT_OVERRUN] = {1'b0, ing_evt_i.drop_overrun};
    cnt_inc[CNT_INACT] = {1'b0, ing_evt_i.drop_inactive};
    cnt_inc[CNT_FRAMING] = {1'b0, ing_evt_i.framing};
    cnt_inc[CNT_SHORT] = {1'b0, ing_evt_i.short_pri};
    cnt_inc[CNT_SAT] = {1'b0, sat_evt_i};
    cnt_inc[CNT_REFUSED] = {1'b0, apb_refused} + {1'b0, tbl_refused_i};
    cnt_inc[CNT_WLAST] = {1'b0, tbl_wlast_err_i};
    cnt_inc[CNT_RECORDS] = {1'b0, rec_done_i};
  end

  for (genvar i = 0; i < NUM_CNT; i++) begin : g_cnt
    logic [CNT_W:0] sum;

    assign sum = {1'b0, cnt_q[i]} + (CNT_W + 1)'(cnt_inc[i]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cnt_q[i] <= '0;
      end else if (sum[CNT_W]) begin
        cnt_q[i] <= CNT_MAX;
      end else begin
        cnt_q[i] <= sum[CNT_W-1:0];
      end
    end
  end

  // PRI sequence number, wraps like the ingress's own
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pri_seq_q <= '0;
    end else if (pri_start_i) begin
      pri_seq_q <= pri_seq_q + 1'b1;
    end
  end

  // Noise estimates. A NOISE_LO read is answered and captures the channel's
  // other words at the same edge, so the four words always belong to one
  // estimate, even when a new one lands in that cycle.
  logic noise_capture;

  assign noise_capture = decode && !pwrite_i && noise_hit && (noise_word == 2'(NOISE_WORD_LO));

  for (genvar c = 0; c < NUM_CH; c++) begin : g_noise
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        noise_sum_q[c] <= '0;
        noise_cnt_q[c] <= '0;
      end else if (noise_pub_i && (noise_chan_i == CH_W'(c))) begin
        noise_sum_q[c] <= noise_sum_i;
        noise_cnt_q[c] <= noise_cnt_i;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        noise_held_sum_q[c] <= '0;
        noise_held_cnt_q[c] <= '0;
      end else if (noise_capture && (noise_chan == CH_W'(c))) begin
        noise_held_sum_q[c] <= noise_sum_q[c][NOISE_W-1:DATA_W];
        noise_held_cnt_q[c] <= noise_cnt_q[c];
      end
    end
  end

  // Outputs
  assign pready_o    = pready_q;
  assign pslverr_o   = pslverr_q;
  assign prdata_o    = prdata_q;
  assign sh_rs_o     = sh_rs_q;
  assign sh_wc_o     = sh_wc_q;
  assign cmd_valid_o = cmd_valid_q;
  assign cmd_o       = cmd_q;
  assign irq_o       = irq_q;

  // Assertions
  `FBK_ASSERT(ReadyInAccessA, pready_o |-> psel_i && penable_i)
  `FBK_ASSERT(ErrorWithReadyA, pslverr_o |-> pready_o)
  `FBK_COVER(AccessAfterResetC, psel_i && penable_i && state_q == APB_IDLE)
  `FBK_ASSERT(AccessHeldA, psel_i && penable_i && !pready_o |=> psel_i && penable_i && $stable
                           (paddr_i) && $stable(pwrite_i) && $stable(pwdata_i))
  `FBK_ASSERT_HOLD(CmdHeldA, cmd_valid_o, cmd_done_i, cmd_o)
  `FBK_ASSERT(CmdOneHotA, cmd_valid_o |-> $onehot(cmd_o))
  `FBK_ASSERT(DoneWithCmdA, cmd_done_i |-> cmd_valid_o)
  `FBK_ASSERT_KNOWN(ReadyKnownA, pready_o)
  `FBK_ASSERT_KNOWN(ErrorKnownA, pslverr_o)
  `FBK_ASSERT_KNOWN(IrqKnownA, irq_o)
  `FBK_COVER(CmdWaitC, state_q == APB_CMD && !cmd_done_i)
  `FBK_COVER(ClearRaceC, (irq_clear & irq_set) != '0)
  `FBK_ASSERT_KNOWN(NoisePubKnownA, noise_pub_i)
  `FBK_ASSERT(NoiseCountA, noise_pub_i |-> noise_cnt_i <= IDX_W'(INV_MAX_N))
  `FBK_COVER(NoiseCaptureRaceC, noise_capture && noise_pub_i && (noise_chan_i == noise_chan))

endmodule
