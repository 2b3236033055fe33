// Egress: takes every word of the inverse output, keeps the bins of channel
// frames that fall in the record's range window, aligns them to 32-bit I and Q
// with saturation and queues them for the output stream. The pipeline behind
// the input register never stalls, so adv drops early enough that the FIFO
// can absorb every word still in flight.
module fbk_egress
  import fbk_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    output logic              adv_o,
    input  logic              in_valid_i,
    input  logic              in_sof_i,
    input  logic              in_eof_i,
    input  cpx_inv_t          in_data_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the header also carries fields for other units
    input  inv_frame_t        in_frame_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       [63:0] m_axis_tdata_o,
    output logic       [19:0] m_axis_tuser_o,
    output logic              m_axis_tlast_o,
    output logic              m_axis_tvalid_o,
    input  logic              m_axis_tready_i,
    output logic              rec_done_o,
    output logic              rec_done_slot_o,
    output logic              sat_evt_o
);

  `include "fbk_assert.svh"

  localparam int unsigned FIFO_DEPTH = 128;
  localparam int unsigned LEVEL_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned BOUND_W = IDX_W + 1;

  // Alignment computes (O << 33) >>> k with k = 24 - E, which is O * 2^(E+8)
  // with one extra bit below the point for rounding. Outside 0 <= k <= 60 the
  // result no longer changes, so k is clamped to that range.
  localparam int unsigned PRE_SHIFT = OUT_W + 1;
  localparam int unsigned WIDE_W = INV_W + PRE_SHIFT;
  localparam int unsigned ROUND_W = WIDE_W - 1;
  localparam int unsigned SHIFT_W = $clog2(WIDE_W);
  localparam int SHIFT_BIAS = OUT_W - OUT_FRAC;
  localparam int SHIFT_MAX = WIDE_W - 1;

  // Stages from the input register to the FIFO push: input, window and four
  // alignment stages
  localparam int unsigned PIPE_STAGES = 6;
  // Words that can still be pushed after a cycle that sees the FIFO level: the
  // pipeline contents, the word taken in that cycle and the one taken while
  // the lowered adv is still on its way
  localparam int unsigned IN_FLIGHT = PIPE_STAGES + 2;

  typedef struct packed {
    logic             emit;
    logic             last;
    logic             eof;
    logic             slot;
    logic [SEQ_W-1:0] seq;
    logic [CH_W-1:0]  chan;
  } tag_t;

  typedef struct packed {
    logic             last;
    logic             sat;
    logic [SEQ_W-1:0] seq;
    logic [CH_W-1:0]  chan;
    logic [OUT_W-1:0] q;
    logic [OUT_W-1:0] i;
  } beat_t;

  logic adv_q;
  logic take;
  logic [IDX_W-1:0] bin_count_q;
  logic [IDX_W-1:0] bin;

  // Input register
  logic in_valid_q;
  cpx_inv_t in_data_q;
  logic [IDX_W-1:0] in_bin_q;
  logic in_eof_q;
  exp_t in_exp_q;
  logic in_slot_q;
  logic [SEQ_W-1:0] in_seq_q;
  logic [CH_W-1:0] in_chan_q;
  logic [REC_W-1:0] in_n_rec_q;
  logic [REC_W-2:0] in_m_q;
  logic in_zmf_q;
  logic [1:0] in_u_log2_q;

  // Window stage
  logic [BOUND_W-1:0] win_lo;
  logic [BOUND_W-1:0] win_hi;
  logic win_valid_q;
  tag_t win_tag_q;
  cpx_inv_t win_data_q;
  exp_t win_exp_q;

  // Alignment stages
  logic signed [EXP_W+1:0] shift_raw;
  logic [SHIFT_W-1:0] shift;
  logic coarse_valid_q;
  tag_t coarse_tag_q;
  logic [2:0] fine_shift_q;
  logic fine_valid_q;
  tag_t fine_tag_q;
  logic round_valid_q;
  tag_t round_tag_q;
  logic sat_valid_q;
  tag_t sat_tag_q;
  logic [1:0] sat_part;
  logic [OUT_W-1:0] sat_word[2];

  // Output queue
  beat_t push_beat;
  beat_t pop_beat;
  logic push;
  logic pop;
  logic fifo_empty;
  logic fifo_full;
  logic [LEVEL_W-1:0] fifo_level;

  // Input and bin count
  assign take = in_valid_i && adv_q && !in_frame_i.wave;
  assign bin  = in_sof_i ? '0 : bin_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bin_count_q <= '0;
      in_valid_q  <= 1'b0;
    end else begin
      if (take) bin_count_q <= bin + 1'b1;
      in_valid_q <= take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      in_data_q <= in_data_i;
      in_bin_q <= bin;
      in_eof_q <= in_eof_i;
      in_exp_q <= in_frame_i.exp;
      in_slot_q <= in_frame_i.desc.slot;
      in_seq_q <= in_frame_i.desc.seq;
      in_chan_q <= in_frame_i.desc.chan;
      in_n_rec_q <= in_frame_i.desc.rs.n_rec;
      in_m_q <= in_frame_i.desc.rs.m;
      in_zmf_q <= in_frame_i.desc.rs.zmf;
      in_u_log2_q <= in_frame_i.desc.wc.u_log2;
    end
  end

  // Range window
  assign win_hi = BOUND_W'(in_n_rec_q) << in_u_log2_q;
  assign win_lo = in_zmf_q ? '0 : BOUND_W'(in_m_q) << in_u_log2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) win_valid_q <= 1'b0;
    else win_valid_q <= in_valid_q;
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_q) begin
      win_tag_q.emit <= (BOUND_W'(in_bin_q) >= win_lo) && (BOUND_W'(in_bin_q) < win_hi);
      win_tag_q.last <= (BOUND_W'(in_bin_q) == win_hi - 1'b1);
      win_tag_q.eof  <= in_eof_q;
      win_tag_q.slot <= in_slot_q;
      win_tag_q.seq  <= in_seq_q;
      win_tag_q.chan <= in_chan_q;
      win_data_q     <= in_data_q;
      win_exp_q      <= in_exp_q;
    end
  end

  // Alignment shift amount
  assign shift_raw = (EXP_W + 2)'(SHIFT_BIAS) - (EXP_W + 2)'(win_exp_q);

  always_comb begin
    if (shift_raw < 0) shift = '0;
    else if (int'(shift_raw) > SHIFT_MAX) shift = SHIFT_W'(SHIFT_MAX);
    else shift = SHIFT_W'($unsigned(shift_raw));
  end

  // Alignment valid and tags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coarse_valid_q <= 1'b0;
      fine_valid_q   <= 1'b0;
      round_valid_q  <= 1'b0;
      sat_valid_q    <= 1'b0;
    end else begin
      coarse_valid_q <= win_valid_q;
      fine_valid_q   <= coarse_valid_q;
      round_valid_q  <= fine_valid_q;
      sat_valid_q    <= round_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (win_valid_q) begin
      coarse_tag_q <= win_tag_q;
      fine_shift_q <= shift[2:0];
    end
    if (coarse_valid_q) fine_tag_q <= coarse_tag_q;
    if (fine_valid_q) round_tag_q <= fine_tag_q;
    if (round_valid_q) sat_tag_q <= round_tag_q;
  end

  // Alignment datapath, per component
  for (genvar part = 0; part < 2; part++) begin : g_part
    logic signed [INV_W-1:0] word;
    logic signed [WIDE_W-1:0] wide;
    logic signed [WIDE_W-1:0] coarse_q;
    logic signed [WIDE_W-1:0] fine_q;
    logic signed [WIDE_W-1:0] half_up;
    logic signed [ROUND_W-1:0] round_q;
    logic fits;
    logic sat_q;
    logic [OUT_W-1:0] out_q;

    assign word = (part == 0) ? win_data_q.re : win_data_q.im;
    assign wide = $signed({word, PRE_SHIFT'(0)});
    assign half_up = fine_q + $signed(WIDE_W'(1));
    assign fits = (round_q[ROUND_W-1:OUT_W-1] == '0) || (round_q[ROUND_W-1:OUT_W-1] == '1);

    always_ff @(posedge clk_i) begin
      if (win_valid_q) coarse_q <= wide >>> {shift[SHIFT_W-1:3], 3'b000};
      if (coarse_valid_q) fine_q <= coarse_q >>> fine_shift_q;
      if (fine_valid_q) round_q <= ROUND_W'(half_up >>> 1);
      if (round_valid_q) begin
        sat_q <= !fits;
        if (fits) out_q <= round_q[OUT_W-1:0];
        else if (round_q[ROUND_W-1]) out_q <= {1'b1, {(OUT_W - 1) {1'b0}}};
        else out_q <= {1'b0, {(OUT_W - 1) {1'b1}}};
      end
    end

    assign sat_part[part] = sat_q;
    assign sat_word[part] = out_q;
  end

  // Events
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_done_o      <= 1'b0;
      rec_done_slot_o <= 1'b0;
      sat_evt_o       <= 1'b0;
    end else begin
      rec_done_o      <= sat_valid_q && sat_tag_q.eof;
      rec_done_slot_o <= sat_tag_q.slot;
      sat_evt_o       <= push && push_beat.sat;
    end
  end

  // Output FIFO and stream
  assign push = sat_valid_q && sat_tag_q.emit;
  assign push_beat = '{
          last: sat_tag_q.last,
          sat: |sat_part,
          seq: sat_tag_q.seq,
          chan: sat_tag_q.chan,
          q: sat_word[1],
          i: sat_word[0]
      };

  fbk_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (push),
      .wdata_i(push_beat),
      .pop_i  (pop),
      .rdata_o(pop_beat),
      .empty_o(fifo_empty),
      .full_o (fifo_full),
      .level_o(fifo_level)
  );

  assign pop             = m_axis_tvalid_o && m_axis_tready_i;
  assign m_axis_tvalid_o = !fifo_empty;
  assign m_axis_tdata_o  = {pop_beat.q, pop_beat.i};
  assign m_axis_tuser_o  = {pop_beat.sat, pop_beat.seq, pop_beat.chan};
  assign m_axis_tlast_o  = pop_beat.last;

  // Stall
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) adv_q <= 1'b0;
    else adv_q <= (32'(fifo_level) + IN_FLIGHT <= FIFO_DEPTH);
  end

  assign adv_o = adv_q;

  // Assertions
  `FBK_ASSERT_KNOWN(a_in_valid_known, in_valid_i)
  `FBK_ASSERT_KNOWN(a_tvalid_known, m_axis_tvalid_o)
  `FBK_ASSERT_KNOWN(a_tready_known, m_axis_tready_i)
  `FBK_ASSERT_HOLD(a_axis_hold, m_axis_tvalid_o, m_axis_tready_i, {m_axis_tdata_o, m_axis_tuser_o,
                                                                   m_axis_tlast_o})
  `FBK_ASSERT(a_fifo_no_overflow, push |-> !fifo_full)
  `FBK_ASSERT(a_headroom, adv_q |-> 32'(fifo_level) + PIPE_STAGES + 1 <= FIFO_DEPTH)
  `FBK_ASSERT(a_frame_start, take && !in_sof_i |-> bin_count_q != '0)
  `FBK_ASSERT(a_frame_length, take && in_eof_i |-> 32'(bin) == (1 << in_frame_i.n_log2) - 1)
  `FBK_ASSERT(a_frame_in_bounds, take |-> 32'(bin) < (1 << in_frame_i.n_log2))
  `FBK_ASSERT(a_window_order, in_valid_q |-> win_lo < win_hi)
  `FBK_ASSERT(a_rec_done_pulse, rec_done_o |=> !rec_done_o)
  `FBK_COVER(c_backpressure, m_axis_tvalid_o && !m_axis_tready_i)
  `FBK_COVER(c_stall, !adv_q && in_valid_i)
  `FBK_COVER(c_saturation, sat_evt_o)

endmodule
