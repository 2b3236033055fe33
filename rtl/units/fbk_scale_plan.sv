// Scaling plan of one inverse frame: the bounds PB = P*gm and SB = S*gm, the
// mantissa shift sh and the per-stage shift schedule. The products are formed
// one 16-bit limb per cycle, and only ceil(log2 X) of each is kept, because
// X > 2^e holds exactly when ceil(log2 X) > e. The schedule then takes one
// stage per cycle on these small numbers.
`include "fbk_assert.svh"

module fbk_scale_plan
  import fbk_pkg::*;
#(
    parameter int unsigned SH_W = 7
) (
    input logic clk_i,
    input logic rst_ni,
    input logic en_i,

    // Request
    input logic              start_i,
    input logic              clear_i,
    input logic [PEAK_W-1:0] peak_i,
    input logic [  L1_W-1:0] sum_i,
    input logic [  GM_W-1:0] gm_i,
    input logic              sh_zero_i,
    input logic [LOG2_W-1:0] n_log2_i,

    // Plan
    output logic                    busy_o,
    output logic                    done_o,
    output logic [        SH_W-1:0] sh_o,
    output logic [      LOG2_W-1:0] k_o,
    output logic [INV_MAX_LOG2-1:0] shift_o
);

  localparam int unsigned LIMB_W = 16;
  localparam int unsigned MUL_STAGES = 3;
  localparam int unsigned PROD_W = L1_W + GM_W;
  localparam int unsigned NUM_LIMBS = (PROD_W + LIMB_W - 1) / LIMB_W;
  localparam int unsigned LIMB_IDX_W = $clog2(NUM_LIMBS + MUL_STAGES + 1);
  localparam int unsigned LEN_W = $clog2(NUM_LIMBS * LIMB_W + 1);
  localparam int unsigned CARRY_W = GM_W + 2;
  localparam int unsigned ACC_W = LIMB_W + GM_W + 2;
  localparam int unsigned THR_W = 8;
  localparam int unsigned PEAK_LIMIT = MANT_PEAK_LOG2;
  localparam int unsigned WORD_LIMIT = INV_LIMIT_LOG2;

  typedef enum logic [2:0] {
    PL_IDLE,
    PL_MUL,
    PL_LOG,
    PL_SHIFT,
    PL_SCHED,
    PL_DONE
  } plan_state_e;

  plan_state_e                        state_q;
  logic        [      LIMB_IDX_W-1:0] cnt_q;
  logic        [NUM_LIMBS*LIMB_W-1:0] peak_q;
  logic        [NUM_LIMBS*LIMB_W-1:0] sum_q;
  logic        [            GM_W-1:0] gm_q;
  logic                               sh_zero_q;
  logic        [          LOG2_W-1:0] n_log2_q;

  // One bound X of the two: bit length, power of two, nonzero
  typedef struct packed {
    logic [LEN_W-1:0] len;
    logic             pow2;
    logic             nz;
  } bound_t;

  bound_t                         peak_bnd_q;
  bound_t                         sum_bnd_q;
  logic        [     CARRY_W-1:0] peak_carry_q;
  logic        [     CARRY_W-1:0] sum_carry_q;
  logic        [      LIMB_W-1:0] peak_limb_q;
  logic        [      LIMB_W-1:0] sum_limb_q;
  logic        [       ACC_W-1:0] peak_acc;
  logic        [       ACC_W-1:0] sum_acc;
  logic                           limb_vld_q;
  logic        [  LIMB_IDX_W-1:0] limb_idx_q;
  logic        [       LEN_W-1:0] peak_log_q;
  logic        [       LEN_W-1:0] sum_log_q;
  logic                           both_nz_q;

  logic        [        SH_W-1:0] sh_q;
  logic        [      LOG2_W-1:0] k_q;
  logic        [      LOG2_W-1:0] stage_q;
  logic        [INV_MAX_LOG2-1:0] shift_q;

  logic signed [        LIMB_W:0] limb_peak;
  logic signed [        LIMB_W:0] limb_sum;
  logic signed [          GM_W:0] gm_op;
  logic signed [ LIMB_W+GM_W+1:0] prod_peak;
  logic signed [ LIMB_W+GM_W+1:0] prod_sum;
  logic                           limb_out;
  logic        [  LIMB_IDX_W-1:0] out_idx;

  function automatic logic [$clog2(LIMB_W+1)-1:0] bitlen16(input logic [LIMB_W-1:0] x);
    logic [$clog2(LIMB_W+1)-1:0] len;
    len = '0;
    for (int b = 0; b < LIMB_W; b++) begin
      if (x[b]) len = ($clog2(LIMB_W + 1))'(b + 1);
    end
    return len;
  endfunction

  // Fold one result limb, counted from the bottom, into a bound
  function automatic bound_t fold(input bound_t bnd, input logic [LIMB_W-1:0] limb,
                                  input logic [LIMB_IDX_W-1:0] idx);
    bound_t next;
    next = bnd;
    if (limb != '0) begin
      next.len  = LEN_W'(idx) * LEN_W'(LIMB_W) + LEN_W'(bitlen16(limb));
      next.pow2 = !bnd.nz && ((limb & (limb - 1'b1)) == '0);
      next.nz   = 1'b1;
    end
    return next;
  endfunction

  // ceil(log2 X) for X >= 1
  function automatic logic [LEN_W-1:0] ceil_log(input logic [LEN_W-1:0] len, input logic pow2);
    return pow2 ? len - 1'b1 : len;
  endfunction

  // Limb products
  assign limb_peak = {1'b0, peak_q[LIMB_W-1:0]};
  assign limb_sum  = {1'b0, sum_q[LIMB_W-1:0]};
  assign gm_op     = {1'b0, gm_q};

  fbk_mul #(
      .A_W   (LIMB_W + 1),
      .B_W   (GM_W + 1),
      .STAGES(MUL_STAGES)
  ) u_mul_peak (
      .clk_i(clk_i),
      .en_i (en_i),
      .a_i  (limb_peak),
      .b_i  (gm_op),
      .p_o  (prod_peak)
  );

  fbk_mul #(
      .A_W   (LIMB_W + 1),
      .B_W   (GM_W + 1),
      .STAGES(MUL_STAGES)
  ) u_mul_sum (
      .clk_i(clk_i),
      .en_i (en_i),
      .a_i  (limb_sum),
      .b_i  (gm_op),
      .p_o  (prod_sum)
  );

  // Result limbs: the carry add and the bound update take one cycle each
  assign limb_out  = (state_q == PL_MUL) && (cnt_q >= LIMB_IDX_W'(MUL_STAGES))
                     && (cnt_q < LIMB_IDX_W'(MUL_STAGES + NUM_LIMBS));
  assign out_idx = cnt_q - LIMB_IDX_W'(MUL_STAGES);
  assign peak_acc = ACC_W'(prod_peak) + ACC_W'(peak_carry_q);
  assign sum_acc = ACC_W'(prod_sum) + ACC_W'(sum_carry_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limb_vld_q <= 1'b0;
    end else if (en_i) begin
      limb_vld_q <= limb_out && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      if (state_q == PL_IDLE) begin
        peak_carry_q <= '0;
        sum_carry_q  <= '0;
      end
      if (limb_out) begin
        peak_carry_q <= CARRY_W'(peak_acc >> LIMB_W);
        sum_carry_q  <= CARRY_W'(sum_acc >> LIMB_W);
        peak_limb_q  <= peak_acc[LIMB_W-1:0];
        sum_limb_q   <= sum_acc[LIMB_W-1:0];
        limb_idx_q   <= out_idx;
      end
    end
  end

  // Sequencing
  logic [THR_W-1:0] threshold;
  logic             stage_shifts;

  assign threshold = THR_W'(WORD_LIMIT) + THR_W'(sh_q) + THR_W'(k_q);
  assign stage_shifts = both_nz_q && (THR_W'(peak_log_q) + THR_W'(stage_q) > threshold)
                        && (THR_W'(sum_log_q) > threshold);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= PL_IDLE;
      cnt_q      <= '0;
      stage_q    <= '0;
      peak_bnd_q <= '0;
      sum_bnd_q  <= '0;
    end else if (clear_i) begin
      state_q <= PL_IDLE;
    end else if (en_i) begin
      unique case (state_q)
        PL_IDLE: begin
          if (start_i) begin
            state_q    <= PL_MUL;
            cnt_q      <= '0;
            peak_bnd_q <= '0;
            sum_bnd_q  <= '0;
          end
        end
        PL_MUL: begin
          cnt_q <= cnt_q + 1'b1;
          if (limb_vld_q) begin
            peak_bnd_q <= fold(peak_bnd_q, peak_limb_q, limb_idx_q);
            sum_bnd_q  <= fold(sum_bnd_q, sum_limb_q, limb_idx_q);
          end
          if (cnt_q == LIMB_IDX_W'(NUM_LIMBS + MUL_STAGES)) state_q <= PL_LOG;
        end
        PL_LOG:  state_q <= PL_SHIFT;
        PL_SHIFT: begin
          state_q <= PL_SCHED;
          stage_q <= LOG2_W'(1);
        end
        PL_SCHED: begin
          stage_q <= stage_q + 1'b1;
          if (stage_q == n_log2_q) state_q <= PL_DONE;
        end
        PL_DONE: ;
        default: state_q <= PL_IDLE;
      endcase
    end
  end

  // Operands, logs and schedule
  always_ff @(posedge clk_i) begin
    if (en_i) begin
      if (state_q == PL_IDLE && start_i) begin
        peak_q    <= (NUM_LIMBS * LIMB_W)'(peak_i);
        sum_q     <= (NUM_LIMBS * LIMB_W)'(sum_i);
        gm_q      <= gm_i;
        sh_zero_q <= sh_zero_i;
        n_log2_q  <= n_log2_i;
      end
      if (state_q == PL_MUL) begin
        peak_q <= peak_q >> LIMB_W;
        sum_q  <= sum_q >> LIMB_W;
      end
      if (state_q == PL_LOG) begin
        peak_log_q <= peak_bnd_q.nz ? ceil_log(peak_bnd_q.len, peak_bnd_q.pow2) : '0;
        sum_log_q  <= sum_bnd_q.nz ? ceil_log(sum_bnd_q.len, sum_bnd_q.pow2) : '0;
        both_nz_q  <= peak_bnd_q.nz && sum_bnd_q.nz;
      end
      if (state_q == PL_SHIFT) begin
        // Smallest sh >= 0 with PB <= 2^(22 + sh)
        if (sh_zero_q || peak_log_q <= LEN_W'(PEAK_LIMIT)) sh_q <= '0;
        else sh_q <= SH_W'(peak_log_q - LEN_W'(PEAK_LIMIT));
        k_q     <= '0;
        shift_q <= '0;
      end
      if (state_q == PL_SCHED && stage_shifts) begin
        k_q                   <= k_q + 1'b1;
        shift_q[stage_q-1'b1] <= 1'b1;
      end
    end
  end

  assign busy_o  = (state_q != PL_IDLE) && (state_q != PL_DONE);
  assign done_o  = (state_q == PL_DONE);
  assign sh_o    = sh_q;
  assign k_o     = k_q;
  assign shift_o = shift_q;

  // Assertions
  `FBK_ASSERT(a_start_idle, start_i && en_i && !clear_i |-> state_q == PL_IDLE)
  `FBK_ASSERT(a_stage_range,
              state_q == PL_SCHED |-> stage_q >= LOG2_W'(1) && stage_q <= LOG2_W'(INV_MAX_LOG2))
  `FBK_ASSERT(a_k_bound, state_q == PL_SCHED || state_q == PL_DONE |-> k_q <= n_log2_q)
  `FBK_ASSERT(a_carry_spent, state_q == PL_LOG |-> peak_carry_q == '0 && sum_carry_q == '0)
  `FBK_ASSERT_KNOWN(a_known_state, state_q)

endmodule
