// Matched filter of the FIR engine. The record is streamed one sample a
// cycle into a window of eight positions, and eight integer lanes sum the
// taps of one group of eight positions over max(N, 8) cycles. A group's sums
// are handed to a serializer for the one conversion and 1/E_s scaling per
// output, and a group only starts while the output FIFO has room for it, so
// the stream never stalls inside a group.
`include "fbk_assert.svh"

module fbk_apc_fir_mf
  import fbk_apc_pkg::*;
  import fbk_apc_fir_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input apc_set_t  [1:0] set_i,
    input apc_taps_t [1:0] taps_i,

    // Job
    input  logic     start_i,
    input  apc_tag_t tag_i,
    output logic     busy_o,
    output logic     idle_o,

    // Record bank
    output logic                      rec_rd_o,
    output logic                      rec_bank_o,
    output logic     [REC_ADDR_W-1:0] rec_addr_o,
    input  csample_t [    NUM_CH-1:0] rec_data_i,

    // Results
    output logic    mf_valid_o,
    input  logic    mf_ready_i,
    output mf_res_t mf_o
);

  localparam int unsigned BND_W = POS_W + 3;
  localparam int unsigned LEN_W = POS_W;
  localparam int unsigned NPOS_W = MF_LANE_W + 1;
  localparam int unsigned ST_DATA = REC_RD_LAT;
  localparam int unsigned ST_WIN = ST_DATA + 1;
  localparam int unsigned ST_ACC = ST_WIN + 3;
  localparam int unsigned ST_DONE = ST_ACC + 1;
  localparam logic [MF_CREDIT_W-1:0] CREDIT_MAX = MF_CREDIT_W'(MF_FIFO_DEPTH - MF_LANES);

  typedef logic signed [BND_W-1:0] bound_t;
  typedef logic signed [MF_ACC_W-1:0] acc_t;

  typedef struct packed {
    logic              mac;
    logic              first;
    logic              last;
    logic              zero;
    logic              tap_on;
    logic [TAP_W-1:0]  tap;
    logic [CH_W-1:0]   ch;
    logic              bank;
    logic [EXT_W-1:0]  pos;
    logic [NPOS_W-1:0] npos;
    logic              last_group;
    apc_tag_t          tag;
  } beat_t;

  typedef struct packed {
    apc_tag_t         tag;
    logic [EXT_W-1:0] pos;
    logic             last;
  } out_meta_t;

  // Job registers. Only some fields of the set and of the side band are
  // read at each stage.
  /* verilator lint_off UNUSEDSIGNAL */
  apc_set_t                  set;
  /* verilator lint_on UNUSEDSIGNAL */
  apc_tag_t                  tag_q;
  logic     [       N_W-1:0] n_q;
  logic     [       TAP_W:0] beats_q;
  logic     [MF_GROUP_W-1:0] groups_q;
  logic     [    NPOS_W-1:0] last_npos_q;
  logic     [     LEN_W-1:0] cap_q;
  bound_t                    lo_q;
  bound_t                    hi_q;

  assign set = set_i[tag_i.bank];

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      tag_q       <= tag_i;
      n_q         <= set.n;
      beats_q     <= (set.n > N_W'(MF_LANES)) ? (TAP_W + 1)'(set.n) : (TAP_W + 1)'(MF_LANES);
      groups_q    <= MF_GROUP_W'((LEN_W'(set.l) + (LEN_W'(set.n) << 1) + LEN_W'(5)) >> MF_LANE_W);
      last_npos_q <= NPOS_W'(MF_LANE_W'(LEN_W'(set.l) + (LEN_W'(set.n) << 1) - LEN_W'(3))) + 1'b1;
      cap_q       <= LEN_W'(set.l) + LEN_W'(set.n) * 3 - LEN_W'(3);
      lo_q        <= bound_t'(set.m) + bound_t'(set.n) - bound_t'(1) - bound_t'(set.r0);
      hi_q        <= bound_t'(set.n_rec) + bound_t'(set.n) - bound_t'(1) - bound_t'(set.r0);
    end
  end

  // Stream: a prologue of eight samples, then max(N, 8) beats per group.
  // group_q counts the prologue as 0, so a beat reads 8 group_q + beat_q.
  logic                   active_q;
  logic                   prologue_q;
  logic [ MF_GROUP_W-1:0] group_q;
  logic [        TAP_W:0] beat_q;
  logic [MF_CREDIT_W-1:0] credit_q;
  logic                   credit_ok;
  logic                   fire;
  logic                   last_beat;
  logic                   last_group;
  logic                   reserve;
  logic [     NPOS_W-1:0] npos;
  logic [      LEN_W-1:0] addr;
  logic                   in_record;
  logic                   pop;

  assign addr       = (LEN_W'(group_q) << MF_LANE_W) + LEN_W'(beat_q);
  assign last_group = group_q == groups_q;
  assign last_beat  = beat_q == (prologue_q ? (TAP_W + 1)'(MF_LANES) : beats_q) - 1'b1;
  assign credit_ok  = credit_q <= CREDIT_MAX;
  assign fire       = active_q && (prologue_q || beat_q != '0 || credit_ok);
  assign reserve    = fire && !prologue_q && beat_q == '0;
  assign npos       = last_group ? last_npos_q : NPOS_W'(MF_LANES);
  assign in_record  = addr < cap_q && bound_t'(addr) >= lo_q && bound_t'(addr) < hi_q;
  assign pop        = mf_valid_o && mf_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q   <= 1'b0;
      prologue_q <= 1'b0;
      group_q    <= '0;
      beat_q     <= '0;
      credit_q   <= '0;
    end else begin
      if (start_i) begin
        active_q   <= 1'b1;
        prologue_q <= 1'b1;
        group_q    <= '0;
        beat_q     <= '0;
      end else if (fire) begin
        if (last_beat) begin
          beat_q     <= '0;
          group_q    <= group_q + 1'b1;
          prologue_q <= 1'b0;
          if (last_group) active_q <= 1'b0;
        end else begin
          beat_q <= beat_q + 1'b1;
        end
      end
      credit_q <= credit_q + (reserve ? MF_CREDIT_W'(npos) : '0) - MF_CREDIT_W'(pop);
    end
  end

  assign busy_o     = active_q;
  assign idle_o     = !active_q && credit_q == '0;
  assign rec_rd_o   = fire && in_record;
  assign rec_bank_o = tag_q.bank;
  assign rec_addr_o = REC_ADDR_W'(addr);

  // Beat side band
  beat_t beat;
  logic  beat_valid_q[1:ST_DONE];
  beat_t beat_q_s    [1:ST_DONE];

  always_comb begin
    beat            = '0;
    beat.mac        = !prologue_q;
    beat.first      = beat_q == '0;
    beat.last       = last_beat;
    beat.zero       = !in_record;
    beat.tap_on     = N_W'(beat_q) < n_q;
    beat.tap        = TAP_W'(beat_q);
    beat.ch         = tag_q.ch;
    beat.bank       = tag_q.bank;
    beat.pos        = (EXT_W'(group_q) - 1'b1) << MF_LANE_W;
    beat.npos       = npos;
    beat.last_group = last_group;
    beat.tag        = tag_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 1; s <= ST_DONE; s++) beat_valid_q[s] <= 1'b0;
    end else begin
      beat_valid_q[1] <= fire;
      for (int unsigned s = 2; s <= ST_DONE; s++) beat_valid_q[s] <= beat_valid_q[s-1];
    end
  end

  always_ff @(posedge clk_i) begin
    beat_q_s[1] <= beat;
    for (int unsigned s = 2; s <= ST_DONE; s++) beat_q_s[s] <= beat_q_s[s-1];
  end

  // Sample and tap
  /* verilator lint_off UNUSEDSIGNAL */
  beat_t    data_beat;
  /* verilator lint_on UNUSEDSIGNAL */
  csample_t sample_q;
  csample_t tap_q;

  assign data_beat = beat_q_s[ST_DATA];

  always_ff @(posedge clk_i) begin
    sample_q <= data_beat.zero ? '0 : rec_data_i[data_beat.ch];
    tap_q    <= data_beat.tap_on ? taps_i[data_beat.bank][data_beat.tap] : '0;
  end

  // Window: lane k sees sample 8 g + k + i on beat i. The next group's first
  // window is gathered from the first eight samples of this group.
  /* verilator lint_off UNUSEDSIGNAL */
  beat_t    win_beat;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     win_step;
  csample_t win_q    [MF_LANES];
  csample_t next_q   [MF_LANES];
  csample_t operand  [MF_LANES];
  csample_t op_q     [MF_LANES];
  csample_t op_tap_q [MF_LANES];

  assign win_beat = beat_q_s[ST_WIN];
  assign win_step = beat_valid_q[ST_WIN];

  always_comb begin
    for (int unsigned k = 0; k < MF_LANES; k++) begin
      operand[k] = win_beat.first ? next_q[k] : win_q[k];
    end
  end

  always_ff @(posedge clk_i) begin
    if (win_step) begin
      for (int unsigned k = 0; k + 1 < MF_LANES; k++) win_q[k] <= operand[k+1];
      win_q[MF_LANES-1] <= sample_q;
      if (win_beat.tap < TAP_W'(MF_LANES)) begin
        for (int unsigned k = 0; k + 1 < MF_LANES; k++) next_q[k] <= next_q[k+1];
        next_q[MF_LANES-1] <= sample_q;
      end
      // One tap copy per lane keeps the broadcast off the multipliers
      for (int unsigned k = 0; k < MF_LANES; k++) op_tap_q[k] <= tap_q;
      op_q <= operand;
    end
  end

  // Lanes: conj(s[i]) y, then the running sum
  typedef struct packed {
    logic signed [MF_PROD_W-1:0] rr;
    logic signed [MF_PROD_W-1:0] ii;
    logic signed [MF_PROD_W-1:0] ri;
    logic signed [MF_PROD_W-1:0] ir;
  } prod_t;

  prod_t prod_q[MF_LANES];
  // Accumulators in two halves. The carry of the low half reaches the high
  // half one beat later, and the last one is added when the group's sums are
  // taken, so no add spans all 38 bits.
  localparam int unsigned LOW_W = MF_ACC_W / 2;
  localparam int unsigned HIGH_W = MF_ACC_W - LOW_W;
  localparam int unsigned CARRY_W = 2;

  typedef logic [LOW_W-1:0] low_t;
  typedef logic [HIGH_W-1:0] high_t;
  typedef logic [LOW_W+CARRY_W-1:0] low_sum_t;

  function automatic high_t high_part(input logic signed [MF_PROD_W-1:0] value);
    return high_t'(acc_t'(value) >>> LOW_W);
  endfunction

  low_t                acc_re_low_q [MF_LANES];
  high_t               acc_re_high_q[MF_LANES];
  logic  [CARRY_W-1:0] acc_re_cy_q  [MF_LANES];
  low_t                acc_im_low_q [MF_LANES];
  high_t               acc_im_high_q[MF_LANES];
  logic  [CARRY_W-1:0] acc_im_cy_q  [MF_LANES];
  acc_t                acc_re       [MF_LANES];
  acc_t                acc_im       [MF_LANES];


  for (genvar k = 0; k < MF_LANES; k++) begin : g_lanes
    fbk_apc_fir_mul u_rr (
        .clk_i(clk_i),
        .a_i  (op_tap_q[k].re),
        .b_i  (op_q[k].re),
        .p_o  (prod_q[k].rr)
    );

    fbk_apc_fir_mul u_ii (
        .clk_i(clk_i),
        .a_i  (op_tap_q[k].im),
        .b_i  (op_q[k].im),
        .p_o  (prod_q[k].ii)
    );

    fbk_apc_fir_mul u_ri (
        .clk_i(clk_i),
        .a_i  (op_tap_q[k].re),
        .b_i  (op_q[k].im),
        .p_o  (prod_q[k].ri)
    );

    fbk_apc_fir_mul u_ir (
        .clk_i(clk_i),
        .a_i  (op_tap_q[k].im),
        .b_i  (op_q[k].re),
        .p_o  (prod_q[k].ir)
    );
  end

  // Accumulator controls, one copy per lane and part, because a single flop
  // would drive every accumulator bit. keep stops synthesis from merging the
  // copies back into one. The bottom HEAD_W bits of the low half start its
  // carry chain, so they take a first flag of their own with a small load.
  localparam int unsigned HEAD_W = 8;

  logic [MF_LANES-1:0] acc_en_re_q;
  logic [MF_LANES-1:0] acc_en_im_q;
  logic [MF_LANES-1:0] acc_first_re_q;
  logic [MF_LANES-1:0] acc_first_im_q;
  logic [MF_LANES-1:0] acc_head_re_q;
  logic [MF_LANES-1:0] acc_head_im_q;

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_en_re_q <= '0;
      acc_en_im_q <= '0;
    end else begin
      acc_en_re_q <= {MF_LANES{beat_valid_q[ST_ACC-1] && beat_q_s[ST_ACC-1].mac}};
      acc_en_im_q <= {MF_LANES{beat_valid_q[ST_ACC-1] && beat_q_s[ST_ACC-1].mac}};
    end
  end

  (* keep *)
  always_ff @(posedge clk_i) begin
    acc_first_re_q <= {MF_LANES{beat_q_s[ST_ACC-1].first}};
    acc_first_im_q <= {MF_LANES{beat_q_s[ST_ACC-1].first}};
    acc_head_re_q  <= {MF_LANES{beat_q_s[ST_ACC-1].first}};
    acc_head_im_q  <= {MF_LANES{beat_q_s[ST_ACC-1].first}};
  end

  // Real part rr + ii, imaginary part ri - ir as ri + ~ir + 1
  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < MF_LANES; k++) begin
      logic signed [MF_PROD_W-1:0] ir_inv;
      low_t                        re_acc;
      low_t                        im_acc;
      low_sum_t                    re_low;
      low_sum_t                    im_low;
      high_t                       re_high;
      high_t                       im_high;
      ir_inv = ~prod_q[k].ir;
      re_acc = acc_re_low_q[k];
      im_acc = acc_im_low_q[k];
      if (acc_head_re_q[k]) re_acc[HEAD_W-1:0] = '0;
      if (acc_head_im_q[k]) im_acc[HEAD_W-1:0] = '0;
      if (acc_first_re_q[k]) re_acc[LOW_W-1:HEAD_W] = '0;
      if (acc_first_im_q[k]) im_acc[LOW_W-1:HEAD_W] = '0;

      re_high = acc_first_re_q[k] ? '0 : acc_re_high_q[k] + high_t'(acc_re_cy_q[k]);
      im_high = acc_first_im_q[k] ? '0 : acc_im_high_q[k] + high_t'(acc_im_cy_q[k]);
      re_low  = low_sum_t'(re_acc) + low_sum_t'(prod_q[k].rr[LOW_W-1:0]) + low_sum_t'(prod_q[k].ii[LOW_W-1:0]);
      im_low  = low_sum_t'(im_acc) + low_sum_t'(prod_q[k].ri[LOW_W-1:0]) + low_sum_t'(ir_inv[LOW_W-1:0]) + 1'b1;
      re_high = re_high + high_part(prod_q[k].rr) + high_part(prod_q[k].ii);
      im_high = im_high + high_part(prod_q[k].ri) + high_part(ir_inv);
      if (acc_en_re_q[k]) begin
        acc_re_low_q[k]  <= low_t'(re_low);
        acc_re_cy_q[k]   <= re_low[LOW_W+:CARRY_W];
        acc_re_high_q[k] <= re_high;
      end
      if (acc_en_im_q[k]) begin
        acc_im_low_q[k]  <= low_t'(im_low);
        acc_im_cy_q[k]   <= im_low[LOW_W+:CARRY_W];
        acc_im_high_q[k] <= im_high;
      end
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < MF_LANES; k++) begin
      acc_re[k] = {acc_re_high_q[k] + high_t'(acc_re_cy_q[k]), acc_re_low_q[k]};
      acc_im[k] = {acc_im_high_q[k] + high_t'(acc_im_cy_q[k]), acc_im_low_q[k]};
    end
  end

  // Serializer: one position a cycle into the conversion
  /* verilator lint_off UNUSEDSIGNAL */
  beat_t                  done_beat;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                   group_done;
  acc_t                   hold_re_q        [MF_LANES];
  acc_t                   hold_im_q        [MF_LANES];
  logic      [NPOS_W-1:0] ser_count_q;
  logic      [ EXT_W-1:0] ser_pos_q;
  logic                   ser_last_group_q;
  apc_tag_t               ser_tag_q;
  logic                   ser_valid;
  out_meta_t              ser_meta;

  assign done_beat  = beat_q_s[ST_DONE];
  assign group_done = beat_valid_q[ST_DONE] && done_beat.mac && done_beat.last;
  assign ser_valid  = ser_count_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ser_count_q <= '0;
    end else if (group_done) begin
      ser_count_q <= done_beat.npos;
    end else if (ser_valid) begin
      ser_count_q <= ser_count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (group_done) begin
      for (int unsigned k = 0; k < MF_LANES; k++) begin
        hold_re_q[k] <= acc_re[k];
        hold_im_q[k] <= acc_im[k];
      end
      ser_pos_q        <= done_beat.pos;
      ser_last_group_q <= done_beat.last_group;
      ser_tag_q        <= done_beat.tag;
    end else if (ser_valid) begin
      for (int unsigned k = 0; k + 1 < MF_LANES; k++) begin
        hold_re_q[k] <= hold_re_q[k+1];
        hold_im_q[k] <= hold_im_q[k+1];
      end
      ser_pos_q <= ser_pos_q + 1'b1;
    end
  end

  assign ser_meta.tag  = ser_tag_q;
  assign ser_meta.pos  = ser_pos_q;
  assign ser_meta.last = ser_last_group_q && ser_count_q == NPOS_W'(1);

  // Conversion and 1/E_s scaling
  logic      cvt_valid_re;
  logic      cvt_valid_im;
  cfp_t      z;
  out_meta_t mul_meta;
  logic      mul_valid;
  fp_t       inv_es;
  cfp_t      x;
  logic      x_valid_re;
  logic      x_valid_im;
  logic      x_ovf_re;
  logic      x_ovf_im;
  out_meta_t x_meta;
  logic      x_valid;
  mf_res_t   res;

  fbk_fp_cvt #(
      .IN_W(MF_ACC_W)
  ) u_cvt_re (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(ser_valid),
      .int_i  (hold_re_q[0]),
      .valid_o(cvt_valid_re),
      .r_o    (z.re)
  );

  fbk_fp_cvt #(
      .IN_W(MF_ACC_W)
  ) u_cvt_im (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(ser_valid),
      .int_i  (hold_im_q[0]),
      .valid_o(cvt_valid_im),
      .r_o    (z.im)
  );

  fbk_apc_fir_delay #(
      .WIDTH($bits(out_meta_t)),
      .DEPTH(FP_CVT_LAT)
  ) u_cvt_meta (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(ser_valid),
      .data_i (ser_meta),
      .valid_o(mul_valid),
      .data_o (mul_meta)
  );

  assign inv_es = set_i[mul_meta.tag.bank].inv_es;

  fbk_fp_mul u_scale_re (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(mul_valid),
      .a_i    (z.re),
      .b_i    (inv_es),
      .valid_o(x_valid_re),
      .prod_o (x.re),
      .ovf_o  (x_ovf_re)
  );

  fbk_fp_mul u_scale_im (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(mul_valid),
      .a_i    (z.im),
      .b_i    (inv_es),
      .valid_o(x_valid_im),
      .prod_o (x.im),
      .ovf_o  (x_ovf_im)
  );

  fbk_apc_fir_delay #(
      .WIDTH($bits(out_meta_t)),
      .DEPTH(FP_MUL_LAT)
  ) u_mul_meta (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(mul_valid),
      .data_i (mul_meta),
      .valid_o(x_valid),
      .data_o (x_meta)
  );

  assign res.tag  = x_meta.tag;
  assign res.pos  = x_meta.pos;
  assign res.x    = x;
  assign res.ovf  = x_ovf_re || x_ovf_im;
  assign res.last = x_meta.last;

  // Output FIFO, its room reserved by the credit count
  logic fifo_empty;
  logic fifo_full;
  logic [$clog2(MF_FIFO_DEPTH+1)-1:0] fifo_level;

  fbk_fifo #(
      .WIDTH($bits(mf_res_t)),
      .DEPTH(MF_FIFO_DEPTH)
  ) u_out (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (x_valid),
      .wdata_i(res),
      .pop_i  (pop),
      .rdata_o(mf_o),
      .empty_o(fifo_empty),
      .full_o (fifo_full),
      .level_o(fifo_level)
  );

  assign mf_valid_o = !fifo_empty;

  // Assertions
  `FBK_ASSERT(a_start_idle_stream, start_i |-> !active_q)
  `FBK_ASSERT(a_no_push_full, x_valid |-> !fifo_full)
  `FBK_ASSERT(a_credit_covers, 32'(fifo_level) <= 32'(credit_q))
  `FBK_ASSERT(a_serializer_free, group_done |-> ser_count_q <= NPOS_W'(1))
  `FBK_ASSERT(
      a_units_agree,
      cvt_valid_re == mul_valid && cvt_valid_im == mul_valid && x_valid_re == x_valid && x_valid_im == x_valid)
  `FBK_ASSERT(a_rec_addr_range, rec_rd_o |-> 32'(rec_addr_o) < REC_DEPTH)
  `FBK_ASSERT(a_rec_addr_window, rec_rd_o |-> addr < cap_q)
  `FBK_ASSERT_KNOWN(a_known_rd, rec_rd_o)
  `FBK_ASSERT_KNOWN(a_known_valid, mf_valid_o)

endmodule
