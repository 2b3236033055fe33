// Derived values of the shadow waveform for COMMIT. A request walks the first
// N taps one per cycle, squares I and Q exactly and sums them into E_s, then
// converts E_s to the format and takes its reciprocal and square root side by
// side. The results hold from done_o until the next request.
module fbk_apc_wave_derive
  import fbk_apc_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     req_i,
    input  logic      [     N_W-1:0] n_i,
    input  apc_taps_t                taps_i,
    output logic                     done_o,
    output logic      [ENERGY_W-1:0] es_o,
    output fp_t                      inv_o,
    output fp_t                      sqrt_o
);

  `include "fbk_assert.svh"

  localparam int unsigned SQ_W = 2 * SAMPLE_W;
  localparam int unsigned CVT_W = ENERGY_W + 1;

  if (FP_RECIP_LAT != FP_SQRT_LAT) begin : g_latency_check
    $error("fbk_apc_wave_derive takes the reciprocal and the root in one cycle");
  end

  // Tap walk
  logic             run_q;
  logic [TAP_W-1:0] index_q;
  logic [TAP_W-1:0] last_index_q;
  logic             empty_q;
  logic [  N_W-1:0] taps_used;

  assign taps_used = (n_i > N_W'(N_MAX)) ? N_W'(N_MAX) : n_i;

  // With no tap to sum we still send one zero through, so E_s = 0 comes out
  // of the same pipeline as any other value.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
      index_q <= '0;
      last_index_q <= '0;
      empty_q <= 1'b0;
    end else if (req_i) begin
      run_q <= 1'b1;
      index_q <= '0;
      last_index_q <= (taps_used == '0) ? '0 : TAP_W'(taps_used - 1'b1);
      empty_q <= taps_used == '0;
    end else if (run_q) begin
      run_q   <= index_q != last_index_q;
      index_q <= index_q + 1'b1;
    end
  end

  // Stage 1: tap
  logic     tap_valid_q;
  logic     tap_last_q;
  csample_t tap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tap_valid_q <= 1'b0;
      tap_last_q  <= 1'b0;
    end else begin
      tap_valid_q <= run_q;
      tap_last_q  <= run_q && (index_q == last_index_q);
    end
  end

  always_ff @(posedge clk_i) begin
    tap_q <= empty_q ? '0 : taps_i[index_q];
  end

  // Stages 2 to 4: squares
  localparam int unsigned MUL_STAGES = 3;  // latency of fbk_fp_product

  logic [MUL_STAGES-1:0] square_valid_q;
  logic [MUL_STAGES-1:0] square_last_q;
  logic signed [SQ_W-1:0] square_re;
  logic signed [SQ_W-1:0] square_im;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      square_valid_q <= '0;
      square_last_q  <= '0;
    end else begin
      square_valid_q <= {square_valid_q[MUL_STAGES-2:0], tap_valid_q};
      square_last_q  <= {square_last_q[MUL_STAGES-2:0], tap_last_q};
    end
  end

  fbk_fp_product #(
      .A_W     (SAMPLE_W),
      .B_W     (SAMPLE_W),
      .A_SIGNED(1'b1),
      .B_SIGNED(1'b1)
  ) u_square_re (
      .clk_i(clk_i),
      .a_i  (tap_q.re),
      .b_i  (tap_q.re),
      .p_o  (square_re)
  );

  fbk_fp_product #(
      .A_W     (SAMPLE_W),
      .B_W     (SAMPLE_W),
      .A_SIGNED(1'b1),
      .B_SIGNED(1'b1)
  ) u_square_im (
      .clk_i(clk_i),
      .a_i  (tap_q.im),
      .b_i  (tap_q.im),
      .p_o  (square_im)
  );

  // Stage 5: |s|^2 as two 16-bit halves. Each square is at most 2^30, so we
  // sum the halves apart and keep every add short; the halves meet once, after
  // the last tap.
  localparam int unsigned HALF_W = SQ_W / 2;
  localparam int unsigned ACC_LO_W = HALF_W + 1 + TAP_W + 1;
  localparam int unsigned ACC_HI_W = ENERGY_W - HALF_W;

  logic              power_valid_q;
  logic              power_last_q;
  logic [  HALF_W:0] power_lo_q;
  logic [HALF_W-1:0] power_hi_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      power_valid_q <= 1'b0;
      power_last_q  <= 1'b0;
    end else begin
      power_valid_q <= square_valid_q[MUL_STAGES-1];
      power_last_q  <= square_last_q[MUL_STAGES-1];
    end
  end

  always_ff @(posedge clk_i) begin
    power_lo_q <= (HALF_W + 1)'(square_re[HALF_W-1:0]) + (HALF_W + 1)'(square_im[HALF_W-1:0]);
    power_hi_q <= square_re[SQ_W-1:HALF_W] + square_im[SQ_W-1:HALF_W];
  end

  // Stage 6: sums of the halves, cleared by the request
  logic [ACC_LO_W-1:0] acc_lo_q;
  logic [ACC_HI_W-1:0] acc_hi_q;
  logic                acc_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_lo_q   <= '0;
      acc_hi_q   <= '0;
      acc_done_q <= 1'b0;
    end else begin
      acc_done_q <= power_valid_q && power_last_q;
      if (req_i) begin
        acc_lo_q <= '0;
        acc_hi_q <= '0;
      end else if (power_valid_q) begin
        acc_lo_q <= acc_lo_q + ACC_LO_W'(power_lo_q);
        acc_hi_q <= acc_hi_q + ACC_HI_W'(power_hi_q);
      end
    end
  end

  // Stage 7: E_s
  logic [ENERGY_W-1:0] energy_q;
  logic                energy_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      energy_q <= '0;
      energy_done_q <= 1'b0;
    end else begin
      energy_done_q <= acc_done_q;
      if (acc_done_q) begin
        energy_q <= {acc_hi_q, {HALF_W{1'b0}}} + ENERGY_W'(acc_lo_q);
      end
    end
  end

  // Format conversion, then reciprocal and root
  logic cvt_valid;
  fp_t  energy_fp;
  logic recip_valid;
  fp_t  recip;
  logic sqrt_valid;
  fp_t  root;
  /* verilator lint_off UNUSEDSIGNAL */
  // recip(0) saturates, and COMMIT refuses E_s = 0 before the value is used
  logic recip_ovf;
  /* verilator lint_on UNUSEDSIGNAL */

  fbk_fp_cvt #(
      .IN_W(CVT_W)
  ) u_cvt (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(energy_done_q),
      .int_i  ({1'b0, energy_q}),
      .valid_o(cvt_valid),
      .r_o    (energy_fp)
  );

  fbk_fp_recip u_recip (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(cvt_valid),
      .a_i    (energy_fp),
      .valid_o(recip_valid),
      .r_o    (recip),
      .ovf_o  (recip_ovf)
  );

  fbk_fp_sqrt u_sqrt (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(cvt_valid),
      .a_i    (energy_fp),
      .valid_o(sqrt_valid),
      .r_o    (root)
  );

  // Results
  logic done_q;
  fp_t  inv_q;
  fp_t  sqrt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
      inv_q  <= '0;
      sqrt_q <= '0;
    end else begin
      done_q <= recip_valid;
      if (recip_valid) begin
        inv_q  <= recip;
        sqrt_q <= root;
      end
    end
  end

  assign done_o = done_q;
  assign es_o   = energy_q;
  assign inv_o  = inv_q;
  assign sqrt_o = sqrt_q;

  // Assertions
  logic busy;

  assign busy = run_q || tap_valid_q || (square_valid_q != '0) || power_valid_q || acc_done_q ||
      energy_done_q;

  `FBK_ASSERT(a_req_idle, req_i |-> !busy)
  `FBK_ASSERT(a_results_together, recip_valid == sqrt_valid)
  `FBK_ASSERT_KNOWN(a_done_known, done_o)
  `FBK_COVER(c_empty, req_i && taps_used == '0)
  `FBK_COVER(c_full, req_i && taps_used == N_W'(N_MAX))

endmodule
