// Reciprocal square root g = sqrt(U / E_u) = gm * 2^eg with 2^17 <= gm < 2^18,
// rounded to nearest with ties up. We scale E_u by an even power of two into
// X in (1/4, 1], take a seed for 1/sqrt(X) from a small table and run three
// Newton steps on one pipelined multiplier. The estimate is then within one of
// gm, and exact integer tests of (2gm +- 1)^2 * E_u against 4U * 2^(-2eg) pick
// the correctly rounded value.
module fbk_rsqrt
  import fbk_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         start_i,
    input  logic          [ENERGY_W-1:0] energy_i,
    input  logic          [         1:0] u_log2_i,
    output logic                         busy_o,
    output logic                         done_o,
    output logic          [    GM_W-1:0] g_mant_o,
    output fbk_pkg::exp_t                g_exp_o
);

  `include "fbk_assert.svh"

  // Fixed point of the Newton iteration
  localparam int unsigned FRAC = 24;
  localparam int unsigned Y_W = FRAC + 2;
  localparam int unsigned X_W = FRAC + 1;
  localparam int unsigned SQ_W = Y_W + 1;
  localparam int unsigned NEWTON_STEPS = 3;
  localparam int unsigned SEED_IDX_W = 5;
  localparam int unsigned SEED_FRAC = 8;

  // Shared multiplier, operands zero-extended
  localparam int unsigned MUL_A_W = 41;
  localparam int unsigned MUL_B_W = 29;
  localparam int unsigned MUL_P_W = MUL_A_W + MUL_B_W;
  localparam int unsigned MUL_STAGES = 3;

  // Boundary test: (2gm +- 1)^2 * E_u split at E_u bit 23
  localparam int unsigned SPLIT = 23;
  localparam int unsigned CAND_W = GM_W + 2;
  localparam int unsigned CSQ_W = 2 * CAND_W;
  localparam int unsigned PART_W = CSQ_W + SPLIT;
  localparam int unsigned PROD_W = CSQ_W + ENERGY_W;
  localparam int unsigned HALF_ADD_W = 16;
  localparam int unsigned TOP_W = PROD_W - SPLIT - 2 * HALF_ADD_W;
  localparam int unsigned Q_W = 6;
  localparam int unsigned K_W = 7;
  localparam int unsigned GM0_W = GM_W + 1;
  localparam int unsigned GM_ONE = 1 << (GM_W - 1);
  localparam int unsigned EG_BIAS = GM_W - 1;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_DEC,
    ST_LZC,
    ST_SCALE,
    ST_SEED,
    ST_MUL,
    ST_ROUND,
    ST_ADD_LO,
    ST_ADD_HI,
    ST_TEST,
    ST_FINAL
  } state_e;

  typedef enum logic [2:0] {
    OP_YY,
    OP_XA,
    OP_YC,
    OP_CC,
    OP_CL,
    OP_CH
  } op_e;

  state_e state_q, state_d;
  op_e op_q, op_d;
  logic [1:0] wait_q, wait_d;
  logic [1:0] step_q, step_d;
  logic cand_lo_q, cand_lo_d;
  logic done_q, done_d;

  logic [ENERGY_W-1:0] energy_q;
  logic [1:0] u_q;
  logic [ENERGY_W-1:0] em1_q;
  logic [Q_W-1:0] q_q;
  logic [X_W-1:0] x_q;
  logic [Y_W-1:0] y_q;
  logic [SQ_W-1:0] a_q;
  logic [SQ_W-1:0] c_q;
  exp_t eg_q;
  logic [GM0_W-1:0] gm0_q;
  logic [CAND_W-1:0] cand_q;
  logic [CSQ_W-1:0] csq_q;
  logic [PART_W-1:0] lo_q;
  logic [PART_W-1:0] hi_q;
  logic [HALF_ADD_W:0] sum_lo_q;
  logic [HALF_ADD_W:0] sum_mid_q;
  logic mid_carry;
  logic [TOP_W-1:0] top_plain;
  // Bit 0 only carries the one in
  /* verilator lint_off UNUSEDSIGNAL */
  logic [TOP_W:0] top_carry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PROD_W-1:0] prod_q;
  logic [GM_W-1:0] g_mant_q;
  exp_t g_exp_q;

  logic signed [MUL_A_W-1:0] mul_a;
  logic signed [MUL_B_W-1:0] mul_b;
  logic signed [MUL_P_W-1:0] mul_p;
  // The products never reach the top bits of the multiplier
  /* verilator lint_off UNUSEDSIGNAL */
  logic [MUL_P_W-1:0] prod;
  /* verilator lint_on UNUSEDSIGNAL */
  logic mul_ready;

  // Seed table: round(2^8 / sqrt((i + 0.5) / 32)) for X in [i/32, (i+1)/32)
  function automatic logic [SEED_FRAC+1:0] seed(input logic [SEED_IDX_W-1:0] idx);
    case (idx)
      5'd8:    return 10'd497;
      5'd9:    return 10'd470;
      5'd10:   return 10'd447;
      5'd11:   return 10'd427;
      5'd12:   return 10'd410;
      5'd13:   return 10'd394;
      5'd14:   return 10'd380;
      5'd15:   return 10'd368;
      5'd16:   return 10'd357;
      5'd17:   return 10'd346;
      5'd18:   return 10'd337;
      5'd19:   return 10'd328;
      5'd20:   return 10'd320;
      5'd21:   return 10'd312;
      5'd22:   return 10'd305;
      5'd23:   return 10'd299;
      5'd24:   return 10'd293;
      5'd25:   return 10'd287;
      5'd26:   return 10'd281;
      5'd27:   return 10'd276;
      5'd28:   return 10'd271;
      5'd29:   return 10'd267;
      5'd30:   return 10'd262;
      default: return 10'd258;
    endcase
  endfunction

  function automatic logic [Q_W-1:0] bit_length(input logic [ENERGY_W-1:0] value);
    logic [Q_W-1:0] len;
    len = '0;
    for (int unsigned b = 0; b < ENERGY_W; b++) begin
      if (value[b]) len = Q_W'(b + 1);
    end
    return len;
  endfunction

  logic [Q_W-1:0] em1_len;

  assign em1_len = bit_length(em1_q);

  // Operand select
  always_comb begin
    mul_a = '0;
    mul_b = '0;
    unique case (op_q)
      OP_YY: begin
        mul_a = MUL_A_W'(y_q);
        mul_b = MUL_B_W'(y_q);
      end
      OP_XA: begin
        mul_a = MUL_A_W'(a_q);
        mul_b = MUL_B_W'(x_q);
      end
      OP_YC: begin
        mul_a = MUL_A_W'(y_q);
        mul_b = MUL_B_W'(c_q);
      end
      OP_CC: begin
        mul_a = MUL_A_W'(cand_q);
        mul_b = MUL_B_W'(cand_q);
      end
      OP_CL: begin
        mul_a = MUL_A_W'(csq_q);
        mul_b = MUL_B_W'(energy_q[SPLIT-1:0]);
      end
      default: begin
        mul_a = MUL_A_W'(csq_q);
        mul_b = MUL_B_W'(energy_q[ENERGY_W-1:SPLIT]);
      end
    endcase
  end

  fbk_mul #(
      .A_W   (MUL_A_W),
      .B_W   (MUL_B_W),
      .STAGES(MUL_STAGES)
  ) u_mul (
      .clk_i(clk_i),
      .en_i (1'b1),
      .a_i  (mul_a),
      .b_i  (mul_b),
      .p_o  (mul_p)
  );

  assign prod = MUL_P_W'(mul_p);
  assign mul_ready = (state_q == ST_MUL) && (wait_q == 2'(MUL_STAGES));

  // Boundary test: prod_q <= 2^(q + 36)
  logic [K_W-1:0] bound_pos;
  logic [PROD_W-1:0] below_mask;
  logic bound_above;
  logic bound_at;
  logic bound_below;
  logic bound_pass;

  assign bound_pos = K_W'(q_q) + K_W'(2 * (GM_W - 1) + 2);
  assign below_mask = ~({PROD_W{1'b1}} << bound_pos);
  assign bound_above = |(prod_q & ~below_mask & ~(PROD_W'(1) << bound_pos));
  assign bound_at = |(prod_q & (PROD_W'(1) << bound_pos));
  assign bound_below = |(prod_q & below_mask);
  assign bound_pass = !bound_above && !(bound_at && bound_below);

  // Control
  always_comb begin
    state_d = state_q;
    op_d = op_q;
    wait_d = wait_q;
    step_d = step_q;
    cand_lo_d = cand_lo_q;
    done_d = 1'b0;

    unique case (state_q)
      ST_IDLE: begin
        if (start_i) state_d = ST_DEC;
      end
      ST_DEC: state_d = ST_LZC;
      ST_LZC: state_d = ST_SCALE;
      ST_SCALE: state_d = ST_SEED;
      ST_SEED: begin
        state_d = ST_MUL;
        op_d = OP_YY;
        wait_d = '0;
        step_d = '0;
      end
      ST_MUL: begin
        wait_d = wait_q + 2'd1;
        if (mul_ready) begin
          wait_d = '0;
          unique case (op_q)
            OP_YY:   op_d = OP_XA;
            OP_XA:   op_d = OP_YC;
            OP_YC: begin
              op_d   = OP_YY;
              step_d = step_q + 2'd1;
              if (step_q == 2'(NEWTON_STEPS - 1)) state_d = ST_ROUND;
            end
            OP_CC:   op_d = OP_CL;
            OP_CL:   op_d = OP_CH;
            default: state_d = ST_ADD_LO;
          endcase
        end
      end
      ST_ROUND: begin
        state_d = ST_MUL;
        op_d = OP_CC;
        wait_d = '0;
        cand_lo_d = 1'b0;
      end
      ST_ADD_LO: state_d = ST_ADD_HI;
      ST_ADD_HI: state_d = ST_TEST;
      ST_TEST: begin
        if (!cand_lo_q && !bound_pass) begin
          state_d = ST_MUL;
          op_d = OP_CC;
          wait_d = '0;
          cand_lo_d = 1'b1;
        end else begin
          state_d = ST_FINAL;
        end
      end
      default: begin
        state_d = ST_IDLE;
        done_d  = 1'b1;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
      op_q <= OP_YY;
      wait_q <= '0;
      step_q <= '0;
      cand_lo_q <= 1'b0;
      done_q <= 1'b0;
      g_mant_q <= '0;
      g_exp_q <= '0;
    end else begin
      state_q <= state_d;
      op_q <= op_d;
      wait_q <= wait_d;
      step_q <= step_d;
      cand_lo_q <= cand_lo_d;
      done_q <= done_d;
      if (state_q == ST_FINAL) begin
        if (gm0_q == GM0_W'(2 * GM_ONE)) begin
          g_mant_q <= GM_W'(GM_ONE);
          g_exp_q  <= eg_q + exp_t'(1);
        end else begin
          g_mant_q <= gm0_q[GM_W-1:0];
          g_exp_q  <= eg_q;
        end
      end
    end
  end

  // Top of hi * 2^23 + lo for either carry out of the 32-bit middle. The
  // 33-bit add is split over ST_ADD_LO and ST_ADD_HI to meet the clock.
  assign mid_carry = sum_mid_q[HALF_ADD_W] || (&sum_mid_q[HALF_ADD_W-1:0] && sum_lo_q[HALF_ADD_W]);
  assign top_plain = TOP_W'(hi_q[PART_W-1:2*HALF_ADD_W]) +
      TOP_W'(lo_q[PART_W-1:SPLIT+2*HALF_ADD_W]);
  assign top_carry = {TOP_W'(hi_q[PART_W-1:2*HALF_ADD_W]), 1'b1} +
      {TOP_W'(lo_q[PART_W-1:SPLIT+2*HALF_ADD_W]), 1'b1};

  // Datapath
  always_ff @(posedge clk_i) begin
    unique case (state_q)
      ST_IDLE: begin
        if (start_i) begin
          energy_q <= energy_i;
          u_q <= u_log2_i;
        end
      end

      // Normalize: 2^q >= E_u with q of the parity of u, so X = E_u / 2^q
      ST_DEC:   em1_q <= energy_q - ENERGY_W'(1);
      ST_LZC:   q_q <= em1_len + Q_W'(em1_len[0] ^ u_q[0]);
      ST_SCALE: x_q <= X_W'(({energy_q, FRAC'(0)}) >> q_q);

      ST_SEED: begin
        eg_q <= ((exp_t'(u_q) - exp_t'(q_q)) >>> 1) - exp_t'(EG_BIAS);
        if (x_q[X_W-1]) begin
          y_q <= Y_W'(1) << FRAC;
        end else begin
          y_q <= Y_W'(seed(x_q[X_W-2-:SEED_IDX_W])) << (FRAC - SEED_FRAC);
        end
      end

      // Newton step y' = y (3 - X y^2) / 2, and the boundary products
      ST_MUL: begin
        if (mul_ready) begin
          unique case (op_q)
            OP_YY:   a_q <= prod[FRAC+:SQ_W];
            OP_XA:   c_q <= SQ_W'(3 << FRAC) - prod[FRAC+:SQ_W];
            OP_YC:   y_q <= prod[FRAC+1+:Y_W];
            OP_CC:   csq_q <= prod[CSQ_W-1:0];
            OP_CL:   lo_q <= prod[PART_W-1:0];
            default: hi_q <= prod[PART_W-1:0];
          endcase
        end
      end

      ST_ROUND: begin
        gm0_q <= GM0_W'((y_q + Y_W'(1 << (FRAC - GM_W))) >> (FRAC - GM_W + 1));
        cand_q <= CAND_W'(((y_q + Y_W'(1 << (FRAC - GM_W))) >> (FRAC - GM_W + 1)) << 1) + CAND_W'(1);
      end

      // prod = hi * 2^23 + lo, in two halves
      ST_ADD_LO: begin
        sum_lo_q <= (HALF_ADD_W + 1)'(hi_q[HALF_ADD_W-1:0]) +
            (HALF_ADD_W + 1)'(lo_q[SPLIT+:HALF_ADD_W]);
        sum_mid_q <= (HALF_ADD_W + 1)'(hi_q[HALF_ADD_W+:HALF_ADD_W]) +
            (HALF_ADD_W + 1)'(lo_q[SPLIT+HALF_ADD_W+:HALF_ADD_W]);
        prod_q[SPLIT-1:0] <= lo_q[SPLIT-1:0];
      end
      ST_ADD_HI: begin
        prod_q[SPLIT+:HALF_ADD_W] <= sum_lo_q[HALF_ADD_W-1:0];
        prod_q[SPLIT+HALF_ADD_W+:HALF_ADD_W] <= sum_mid_q[HALF_ADD_W-1:0] +
            HALF_ADD_W'(sum_lo_q[HALF_ADD_W]);
        prod_q[PROD_W-1-:TOP_W] <= mid_carry ? top_carry[TOP_W:1] : top_plain;
      end

      // Largest gm with (2gm - 1)^2 * E_u <= 4U * 2^(-2eg)
      ST_TEST: begin
        if (!cand_lo_q && bound_pass) begin
          gm0_q <= gm0_q + GM0_W'(1);
        end else if (!cand_lo_q) begin
          cand_q <= cand_q - CAND_W'(2);
        end else if (!bound_pass) begin
          gm0_q <= gm0_q - GM0_W'(1);
        end
      end

      default: ;
    endcase
  end

  assign busy_o   = state_q != ST_IDLE;
  assign done_o   = done_q;
  assign g_mant_o = g_mant_q;
  assign g_exp_o  = g_exp_q;

  // Assertions
  `FBK_ASSERT(a_start_idle, start_i |-> state_q == ST_IDLE)
  `FBK_ASSERT(a_start_nonzero, start_i |-> energy_i != '0)
  `FBK_ASSERT(a_done_once, done_o |-> !$past(done_o))
  `FBK_ASSERT(a_newton_positive, state_q == ST_MUL && op_q == OP_YC |-> !c_q[SQ_W-1])
  `FBK_ASSERT(a_gm_range, done_o |-> g_mant_o[GM_W-1])
  `FBK_ASSERT(a_candidate_near,
              state_q == ST_FINAL |-> gm0_q >= GM0_W'(GM_ONE) && gm0_q <= GM0_W'(2 * GM_ONE))
  `FBK_ASSERT_KNOWN(a_known, {busy_o, done_o})
  `FBK_COVER(c_round_up, state_q == ST_TEST && !cand_lo_q && bound_pass)
  `FBK_COVER(c_round_down, state_q == ST_TEST && cand_lo_q && !bound_pass)
  `FBK_COVER(c_carry, state_q == ST_FINAL && gm0_q == GM0_W'(2 * GM_ONE))

endmodule
