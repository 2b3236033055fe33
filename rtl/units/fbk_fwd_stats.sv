// Record statistics over the spectrum as it lands. Each bin's L1 magnitude is
// rounded up to a short float and multiplied by the folded table entries of
// the record's slot. The peak bound keeps the largest product and the L1
// bound sums them. The sum runs in two halves with the carry registered in
// between, so no adder is wider than half the bound. Each spectrum buffer has
// its own bounds, so the bins of two records can arrive interleaved.
module fbk_fwd_stats
  import fbk_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     in_valid_i,
    input  logic     in_sof_i,
    input  logic     in_eof_i,
    input  logic     in_buf_i,
    input  cpx_fwd_t in_data_i,
    // Folded table entry of the bin, FOLD_LATENCY cycles after in_valid_i
    input  fold_t    fold_i,
    output logic     done_o,
    output logic     done_buf_o,
    output stats_t   stats_o
);

  `include "fbk_assert.svh"

  localparam int unsigned ABS_W = FWD_W;
  localparam int unsigned PROD_W = 2 * FL_MANT_W;
  localparam int unsigned SCALE_W = FL_EXP_W + 1;
  localparam int unsigned LO_W = L1_W / 2;
  localparam int unsigned HI_W = L1_W - LO_W;
  // Register stages of the products, the low sum, the high sum and the result
  localparam int unsigned STEP_PROD = 5;
  localparam int unsigned STEP_LOW = 6;
  localparam int unsigned STEP_HIGH = 7;
  localparam int unsigned NUM_STEPS = 9;
  // The fold entry joins the bin at its truncation step
  localparam int unsigned FOLD_LATENCY = 3;
  localparam int unsigned NUM_BUFS = 2;

  typedef struct packed {
    logic valid;
    logic sof;
    logic eof;
    logic buf_idx;
  } ctrl_t;

  // Control along the pipeline, one entry per register stage
  ctrl_t ctrl_q[NUM_STEPS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q <= '{default: '0};
    end else begin
      ctrl_q[0] <= '{
          valid: in_valid_i,
          sof: in_valid_i && in_sof_i,
          eof: in_valid_i && in_eof_i,
          buf_idx: in_buf_i
      };
      for (int unsigned i = 1; i < NUM_STEPS; i++) ctrl_q[i] <= ctrl_q[i-1];
    end
  end

  // Magnitudes
  logic [ABS_W-1:0] abs_re_q;
  logic [ABS_W-1:0] abs_im_q;
  logic [MAG_W-1:0] mag_q;

  always_ff @(posedge clk_i) begin
    abs_re_q <= in_data_i.re[FWD_W-1] ? ABS_W'(-in_data_i.re) : ABS_W'(in_data_i.re);
    abs_im_q <= in_data_i.im[FWD_W-1] ? ABS_W'(-in_data_i.im) : ABS_W'(in_data_i.im);
    mag_q <= MAG_W'(abs_re_q) + MAG_W'(abs_im_q);
  end

  // Short float, exponent first
  logic [   MAG_W-1:0] scale_mag_q;
  logic [FL_EXP_W-1:0] scale_exp_d;
  logic [FL_EXP_W-1:0] scale_exp_q;

  always_comb begin
    scale_exp_d = '0;
    for (int unsigned b = FL_MANT_W; b < MAG_W; b++) begin
      if (mag_q[b]) scale_exp_d = FL_EXP_W'(b + 1 - FL_MANT_W);
    end
  end

  always_ff @(posedge clk_i) begin
    scale_mag_q <= mag_q;
    scale_exp_q <= scale_exp_d;
  end

  // Truncated mantissa and the bits shifted out
  logic [FL_MANT_W-1:0] trunc_q;
  logic                 sticky_q;
  logic [ FL_EXP_W-1:0] trunc_exp_q;
  fl8_t                 trunc_peak_q;
  fl8_t                 trunc_sum_q;

  always_ff @(posedge clk_i) begin
    trunc_q     <= FL_MANT_W'(scale_mag_q >> scale_exp_q);
    sticky_q    <= |(scale_mag_q & ~({MAG_W{1'b1}} << scale_exp_q));
    trunc_exp_q <= scale_exp_q;
  end

  // Fold entry split as {sum, peak}
  always_ff @(posedge clk_i) begin
    {trunc_sum_q, trunc_peak_q} <= fold_i;
  end

  // Round up, a carry out of the mantissa renormalizes
  fl8_t               bin_q;
  fl8_t               bin_peak_q;
  fl8_t               bin_sum_q;
  logic [FL_MANT_W:0] mant_up;

  assign mant_up = {1'b0, trunc_q} + (FL_MANT_W + 1)'(sticky_q);

  always_ff @(posedge clk_i) begin
    if (mant_up[FL_MANT_W]) begin
      bin_q.mant <= FL_MANT_W'(1 << (FL_MANT_W - 1));
      bin_q.exp  <= trunc_exp_q + 1'b1;
    end else begin
      bin_q.mant <= mant_up[FL_MANT_W-1:0];
      bin_q.exp  <= trunc_exp_q;
    end
    bin_peak_q <= trunc_peak_q;
    bin_sum_q  <= trunc_sum_q;
  end

  // Mantissa products and scales
  logic [ PROD_W-1:0] peak_prod_q;
  logic [SCALE_W-1:0] peak_scale_q;
  logic [ PROD_W-1:0] sum_prod_q;
  logic [SCALE_W-1:0] sum_scale_q;

  always_ff @(posedge clk_i) begin
    peak_prod_q  <= bin_q.mant * bin_peak_q.mant;
    peak_scale_q <= SCALE_W'(bin_q.exp) + SCALE_W'(bin_peak_q.exp);
    sum_prod_q   <= bin_q.mant * bin_sum_q.mant;
    sum_scale_q  <= SCALE_W'(bin_q.exp) + SCALE_W'(bin_sum_q.exp);
  end

  // Products as integers
  logic [PEAK_W-1:0] peak_term_q;
  logic [  L1_W-1:0] sum_term_q;

  always_ff @(posedge clk_i) begin
    peak_term_q <= PEAK_W'(peak_prod_q) << peak_scale_q;
    sum_term_q  <= L1_W'(sum_prod_q) << sum_scale_q;
  end

  // Peak and low half of the sum, one set per buffer
  logic [  PEAK_W-1:0] peak_q   [NUM_BUFS];
  logic [    LO_W-1:0] lo_q     [NUM_BUFS];
  logic [NUM_BUFS-1:0] carry_q;
  logic [    HI_W-1:0] hi_term_q;
  logic                acc_valid;
  logic                acc_sof;
  logic                acc_buf;

  assign acc_valid = ctrl_q[STEP_LOW].valid;
  assign acc_sof   = ctrl_q[STEP_LOW].sof;
  assign acc_buf   = ctrl_q[STEP_LOW].buf_idx;

  for (genvar b = 0; b < NUM_BUFS; b++) begin : g_low
    always_ff @(posedge clk_i) begin
      if (acc_valid && acc_buf == 1'(b)) begin
        if (acc_sof || peak_term_q > peak_q[b]) peak_q[b] <= peak_term_q;
        {carry_q[b], lo_q[b]} <= (acc_sof ? (LO_W + 1)'(0) : (LO_W + 1)'(lo_q[b]))
            + (LO_W + 1)'(sum_term_q[LO_W-1:0]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (acc_valid) hi_term_q <= sum_term_q[L1_W-1:LO_W];
  end

  // High half with the carry of the word before
  logic [PEAK_W-1:0] peak_out_q;
  logic [  LO_W-1:0] lo_out_q;
  logic [  HI_W-1:0] hi_q       [NUM_BUFS];
  logic              hi_valid;
  logic              hi_sof;
  logic              hi_buf;

  assign hi_valid = ctrl_q[STEP_HIGH].valid;
  assign hi_sof   = ctrl_q[STEP_HIGH].sof;
  assign hi_buf   = ctrl_q[STEP_HIGH].buf_idx;

  for (genvar b = 0; b < NUM_BUFS; b++) begin : g_high
    always_ff @(posedge clk_i) begin
      if (hi_valid && hi_buf == 1'(b)) hi_q[b] <= (hi_sof ? '0 : hi_q[b]) + hi_term_q + HI_W'(carry_q[b]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (hi_valid) begin
      lo_out_q   <= lo_q[hi_buf];
      peak_out_q <= peak_q[hi_buf];
    end
  end

  assign done_o       = ctrl_q[NUM_STEPS-1].eof;
  assign done_buf_o   = ctrl_q[NUM_STEPS-1].buf_idx;
  assign stats_o.l1   = {hi_q[done_buf_o], lo_out_q};
  assign stats_o.peak = peak_out_q;

  // Terms must fit the bounds with room for 4,096 of them
  `FBK_ASSERT(a_peak_scale, ctrl_q[STEP_PROD].valid |-> 32'(peak_scale_q) <= PEAK_W - PROD_W)
  `FBK_ASSERT(a_sum_scale,
              ctrl_q[STEP_PROD].valid |-> 32'(sum_scale_q) <= L1_W - PROD_W - FWD_MAX_LOG2)
  `FBK_ASSERT(a_fold_known, ctrl_q[FOLD_LATENCY-1].valid |-> !$isunknown(fold_i))
  `FBK_ASSERT(a_data_known, in_valid_i |-> !$isunknown(in_data_i))
  `FBK_ASSERT_KNOWN(a_done_known, done_o)
  `FBK_ASSERT(a_done_buf_known, done_o |-> !$isunknown(done_buf_o))
  `FBK_ASSERT(a_stats_known, done_o |-> !$isunknown(stats_o))

endmodule
