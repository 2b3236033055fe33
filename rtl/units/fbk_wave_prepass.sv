// Pre-pass of a waveform computation. It reads the L_u replica samples once
// and accumulates the energy E_u and the peak and sum of |I| + |Q|, from which
// the frame bounds of x = conj(alpha) * 2^6 follow by a shift. The words from
// L_u up to the frame size are cleared on the way, so the waveform frame can
// read the whole frame from the RAM.
module fbk_wave_prepass
  import fbk_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        start_i,
    input  logic                        abort_i,
    input  logic     [       IDX_W-1:0] len_i,
    input  logic     [       IDX_W-1:0] size_i,
    output logic                        ram_en_o,
    output logic                        ram_we_o,
    output logic     [INV_MAX_LOG2-1:0] ram_addr_o,
    input  cpx_inv_t                    ram_rdata_i,
    output logic                        done_o,
    output logic     [    ENERGY_W-1:0] energy_o,
    output logic     [      PEAK_W-1:0] peak_o,
    output logic     [        L1_W-1:0] l1_o
);

  `include "fbk_assert.svh"

  localparam int unsigned ABS_W = SAMPLE_W + 1;
  localparam int unsigned SQ_W = 2 * SAMPLE_W;
  localparam int unsigned SUM_W = ABS_W + INV_MAX_LOG2;
  localparam int unsigned LOW_W = 32;
  localparam int unsigned HIGH_W = ENERGY_W - LOW_W;
  localparam int unsigned DRAIN = 7;

  logic run_q;
  logic [IDX_W-1:0] addr_q;
  logic [2:0] drain_q;
  logic draining_q;
  logic done_q;
  logic read_q;
  logic [3:0] valid_q;

  logic signed [SAMPLE_W-1:0] re_q;
  logic signed [SAMPLE_W-1:0] im_q;
  logic [SQ_W-1:0] sq_re_q;
  logic [SQ_W-1:0] sq_im_q;
  logic [ABS_W-1:0] abs_q;
  logic [SQ_W:0] sq_sum_q;
  logic [ABS_W-1:0] abs_d_q;

  logic [LOW_W-1:0] e_low_q;
  logic [HIGH_W-1:0] e_high_q;
  logic carry_q;
  logic [ABS_W-1:0] peak_q;
  logic [SUM_W-1:0] sum_q;

  logic issue_read;
  logic last_issue;

  function automatic logic [ABS_W-1:0] magnitude(input logic signed [SAMPLE_W-1:0] value);
    logic signed [ABS_W-1:0] wide;
    wide = ABS_W'(value);
    return wide[ABS_W-1] ? -wide : wide;
  endfunction

  assign issue_read = run_q && (addr_q < len_i);
  assign last_issue = run_q && (addr_q == size_i - IDX_W'(1));

  assign ram_en_o   = run_q;
  assign ram_we_o   = run_q && !issue_read;
  assign ram_addr_o = addr_q[INV_MAX_LOG2-1:0];

  // Address walk and drain
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
      addr_q <= '0;
      drain_q <= '0;
      draining_q <= 1'b0;
      done_q <= 1'b0;
      read_q <= 1'b0;
      valid_q <= '0;
    end else begin
      done_q  <= 1'b0;
      read_q  <= issue_read;
      valid_q <= {valid_q[2:0], read_q};
      if (abort_i) begin
        run_q <= 1'b0;
        draining_q <= 1'b0;
        read_q <= 1'b0;
        valid_q <= '0;
      end else if (start_i) begin
        run_q  <= 1'b1;
        addr_q <= '0;
      end else if (run_q) begin
        addr_q <= addr_q + IDX_W'(1);
        if (last_issue) begin
          run_q <= 1'b0;
          draining_q <= 1'b1;
          drain_q <= 3'(DRAIN);
        end
      end else if (draining_q) begin
        drain_q <= drain_q - 3'd1;
        if (drain_q == 3'd1) begin
          draining_q <= 1'b0;
          done_q <= 1'b1;
        end
      end
    end
  end

  // Squares and magnitudes. The RAM answers two cycles after the read, which
  // read_q accounts for ahead of the valid chain.
  always_ff @(posedge clk_i) begin
    re_q <= ram_rdata_i.re[SAMPLE_W-1:0];
    im_q <= ram_rdata_i.im[SAMPLE_W-1:0];
    sq_re_q <= SQ_W'(re_q * re_q);
    sq_im_q <= SQ_W'(im_q * im_q);
    abs_q <= magnitude(re_q) + magnitude(im_q);
    sq_sum_q <= (SQ_W + 1)'(sq_re_q) + (SQ_W + 1)'(sq_im_q);
    abs_d_q <= abs_q;
  end

  // Accumulators. The energy carry reaches the high part one cycle late.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e_low_q <= '0;
      e_high_q <= '0;
      carry_q <= 1'b0;
      peak_q <= '0;
      sum_q <= '0;
    end else if (start_i) begin
      e_low_q <= '0;
      e_high_q <= '0;
      carry_q <= 1'b0;
      peak_q <= '0;
      sum_q <= '0;
    end else begin
      e_high_q <= e_high_q + HIGH_W'(carry_q);
      carry_q  <= 1'b0;
      if (valid_q[3]) begin
        {carry_q, e_low_q} <= (LOW_W + 1)'(e_low_q) + (LOW_W + 1)'(sq_sum_q);
        sum_q <= sum_q + SUM_W'(abs_d_q);
        if (abs_d_q > peak_q) peak_q <= abs_d_q;
      end
    end
  end

  assign done_o = done_q;
  assign energy_o = {e_high_q, e_low_q};
  assign peak_o = PEAK_W'(peak_q) << WF_SHIFT;
  assign l1_o = L1_W'(sum_q) << WF_SHIFT;

  // Assertions
  `FBK_ASSERT(a_start_idle, start_i |-> !run_q && !draining_q)
  `FBK_ASSERT(a_sizes, start_i |-> len_i != '0 && len_i <= size_i && size_i <= IDX_W'(INV_MAX_N))
  `FBK_ASSERT(a_sq_sum_fits, valid_q[3] |-> !sq_sum_q[SQ_W])
  `FBK_ASSERT(a_done_drained, done_o |-> valid_q == '0 && !carry_q)
  `FBK_ASSERT_KNOWN(a_known, {ram_en_o, done_o})

endmodule
