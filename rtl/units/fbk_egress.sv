// Egress: takes every word of the inverse output, keeps the bins of channel
// frames that fall in the record's range window, applies the blind-range gain
// and aligns them to 32-bit I and Q with saturation, then queues them for the
// output stream and the noise estimator. The gain read is issued with the take,
// and its data arrives three cycles later, when the word has moved from the
// input register through two gain wait registers. The pipeline behind the
// input register never stalls, so adv drops early enough that the FIFO can
// absorb every word still in flight.
module fbk_egress
  import fbk_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    output logic                         adv_o,
    input  logic                         in_valid_i,
    input  logic                         in_sof_i,
    input  logic                         in_eof_i,
    input  cpx_inv_t                     in_data_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the header also carries fields for other units
    input  inv_frame_t                   in_frame_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       [           63:0] m_axis_tdata_o,
    output logic       [           19:0] m_axis_tuser_o,
    output logic                         m_axis_tlast_o,
    output logic                         m_axis_tvalid_o,
    input  logic                         m_axis_tready_i,
    output logic                         gain_rd_en_o,
    output logic                         gain_rd_slot_o,
    output logic       [GAIN_ADDR_W-1:0] gain_rd_addr_o,
    input  logic       [     GAIN_W-1:0] gain_rd_data_i,
    output logic                         noise_pub_o,
    output logic       [       CH_W-1:0] noise_chan_o,
    output logic       [    NOISE_W-1:0] noise_sum_o,
    output logic       [      IDX_W-1:0] noise_cnt_o,
    output logic                         rec_done_o,
    output logic                         rec_done_slot_o,
    output logic                         sat_evt_o
);

  // Unit reset stage
  logic rst_n;

  fbk_rst_sync #(
      .STAGES(RST_UNIT_STAGES)
  ) u_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  `include "fbk_assert.svh"

  localparam int unsigned FIFO_DEPTH = 128;
  localparam int unsigned LEVEL_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned BOUND_W = IDX_W + 1;

  // Stages from the input register to the FIFO push: input, two gain waits,
  // then three multiply and four alignment stages in the gain stage
  localparam int unsigned GAIN_STAGES = 7;
  localparam int unsigned PIPE_STAGES = GAIN_STAGES + 3;
  // Words that can still be pushed after a cycle that sees the FIFO level: the
  // pipeline contents, the word taken in that cycle and those taken while the
  // lowered adv is still on its way through the root and the leaves
  localparam int unsigned IN_FLIGHT = PIPE_STAGES + 2 + ADV_TREE_DEPTH;

  typedef struct packed {
    logic             emit;
    logic             last;
    logic             eof;
    logic             gate;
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

  // Stall leaves: the input data register and the rest of the front
  localparam int unsigned ADV_FRONT = 0;
  localparam int unsigned ADV_DATA = 1;
  localparam int unsigned ADV_LEAVES = 2;

  logic adv_root_q;
  logic [ADV_LEAVES-1:0] adv_q;
  logic take_data;
  logic take;
  logic [IDX_W-1:0] bin_count_q;
  logic [IDX_W-1:0] bin;
  logic [BOUND_W-1:0] blind_len;
  logic use_gain;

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
  logic [IDX_W-1:0] in_gate_start_q;
  logic [IDX_W-1:0] in_gate_len_q;
  logic in_gain_q;

  // Window
  logic [BOUND_W-1:0] win_lo;
  logic [BOUND_W-1:0] win_hi;
  logic [BOUND_W-1:0] gate_end;
  tag_t win_tag;

  // Gain wait registers
  logic wait_valid_q;
  tag_t wait_tag_q;
  cpx_inv_t wait_data_q;
  exp_t wait_exp_q;
  logic wait_gain_q;
  logic late_valid_q;
  tag_t late_tag_q;
  cpx_inv_t late_data_q;
  exp_t late_exp_q;
  logic late_gain_q;

  // Gain and alignment
  logic scaled_valid;
  tag_t scaled_tag;
  logic [OUT_W-1:0] scaled_i;
  logic [OUT_W-1:0] scaled_q;
  logic scaled_sat;

  // Output queue
  beat_t push_beat;
  beat_t pop_beat;
  logic push;
  logic pop;
  logic fifo_empty;
  logic fifo_full;
  logic [LEVEL_W-1:0] fifo_level;

  // Input and bin count
  assign take = in_valid_i && adv_q[ADV_FRONT] && !in_frame_i.wave;
  assign take_data = in_valid_i && adv_q[ADV_DATA] && !in_frame_i.wave;
  assign bin  = in_sof_i ? '0 : bin_count_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      bin_count_q <= '0;
      in_valid_q  <= 1'b0;
    end else begin
      if (take) bin_count_q <= bin + 1'b1;
      in_valid_q <= take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_data) in_data_q <= in_data_i;
    if (take) begin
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
      in_gate_start_q <= in_frame_i.desc.rs.gate_start;
      in_gate_len_q <= in_frame_i.desc.rs.gate_len;
      in_gain_q <= use_gain;
    end
  end

  // Gain read, ahead of the word
  assign blind_len = BOUND_W'(in_frame_i.desc.rs.m) << in_frame_i.desc.wc.u_log2;
  assign use_gain = in_frame_i.desc.rs.zmf && (BOUND_W'(bin) < blind_len);
  assign gain_rd_en_o = take && use_gain;
  assign gain_rd_slot_o = in_frame_i.desc.slot;
  assign gain_rd_addr_o = bin[GAIN_ADDR_W-1:0];

  // Range window and noise gate
  assign win_hi = BOUND_W'(in_n_rec_q) << in_u_log2_q;
  assign win_lo = in_zmf_q ? '0 : BOUND_W'(in_m_q) << in_u_log2_q;
  assign gate_end = BOUND_W'(in_gate_start_q) + BOUND_W'(in_gate_len_q);

  assign win_tag = '{
          emit: (BOUND_W'(in_bin_q) >= win_lo) && (BOUND_W'(in_bin_q) < win_hi),
          last: BOUND_W'(in_bin_q) == win_hi - 1'b1,
          eof: in_eof_q,
          gate: (in_bin_q >= in_gate_start_q) && (BOUND_W'(in_bin_q) < gate_end),
          slot: in_slot_q,
          seq: in_seq_q,
          chan: in_chan_q
      };

  // Gain wait
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      wait_valid_q <= 1'b0;
      late_valid_q <= 1'b0;
    end else begin
      wait_valid_q <= in_valid_q;
      late_valid_q <= wait_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    wait_tag_q  <= win_tag;
    wait_data_q <= in_data_q;
    wait_exp_q  <= in_exp_q;
    wait_gain_q <= in_gain_q;
    late_tag_q  <= wait_tag_q;
    late_data_q <= wait_data_q;
    late_exp_q  <= wait_exp_q;
    late_gain_q <= wait_gain_q;
  end

  // Gain and alignment
  fbk_egress_gain #(
      .TAG_W  ($bits(tag_t)),
      .LATENCY(GAIN_STAGES)
  ) u_gain (
      .clk_i    (clk_i),
      .rst_ni   (rst_n),
      .valid_i  (late_valid_q),
      .tag_i    (late_tag_q),
      .data_i   (late_data_q),
      .exp_i    (late_exp_q),
      .gain_en_i(late_gain_q),
      .gain_i   (gain_rd_data_i),
      .valid_o  (scaled_valid),
      .tag_o    (scaled_tag),
      .i_o      (scaled_i),
      .q_o      (scaled_q),
      .sat_o    (scaled_sat)
  );

  // Events
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      rec_done_o      <= 1'b0;
      rec_done_slot_o <= 1'b0;
      sat_evt_o       <= 1'b0;
    end else begin
      rec_done_o      <= scaled_valid && scaled_tag.eof;
      rec_done_slot_o <= scaled_tag.slot;
      sat_evt_o       <= push && push_beat.sat;
    end
  end

  // Output FIFO and stream
  assign push = scaled_valid && scaled_tag.emit;
  assign push_beat = '{
          last: scaled_tag.last,
          sat: scaled_sat,
          seq: scaled_tag.seq,
          chan: scaled_tag.chan,
          q: scaled_q,
          i: scaled_i
      };

  // Noise estimate of the emitted words
  fbk_noise_est u_noise (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .valid_i     (push),
      .gate_i      (scaled_tag.gate),
      .last_i      (scaled_tag.last),
      .chan_i      (scaled_tag.chan),
      .i_i         (scaled_i),
      .q_i         (scaled_q),
      .noise_pub_o (noise_pub_o),
      .noise_chan_o(noise_chan_o),
      .noise_sum_o (noise_sum_o),
      .noise_cnt_o (noise_cnt_o)
  );

  fbk_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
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
  // TLAST is held low without a beat, so that it is never unknown even though
  // the FIFO's data words are not reset
  assign m_axis_tlast_o  = m_axis_tvalid_o && pop_beat.last;

  // Stall root and this unit's leaves
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) adv_root_q <= 1'b0;
    else adv_root_q <= (32'(fifo_level) + IN_FLIGHT <= FIFO_DEPTH);
  end

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) adv_q <= '0;
    else adv_q <= {ADV_LEAVES{adv_root_q}};
  end

  assign adv_o = adv_root_q;

  // Assertions
  `FBK_ASSERT_KNOWN(a_in_valid_known, in_valid_i, clk_i, rst_n)
  `FBK_ASSERT_KNOWN(a_tvalid_known, m_axis_tvalid_o, clk_i, rst_n)
  `FBK_ASSERT_KNOWN(a_tlast_known, m_axis_tlast_o, clk_i, rst_n)
  `FBK_ASSERT_KNOWN(a_tready_known, m_axis_tready_i, clk_i, rst_n)
  `FBK_ASSERT_HOLD(a_axis_hold, m_axis_tvalid_o, m_axis_tready_i, {m_axis_tdata_o, m_axis_tuser_o,
                                                                   m_axis_tlast_o}, clk_i, rst_n)
  `FBK_ASSERT(a_fifo_no_overflow, push |-> !fifo_full, clk_i, rst_n)
  `FBK_ASSERT(a_adv_leaves_agree, adv_q == {ADV_LEAVES{adv_q[0]}}, clk_i, rst_n)
  `FBK_ASSERT(a_take_data, take_data == take, clk_i, rst_n)
  `FBK_ASSERT(a_headroom, adv_q[ADV_FRONT] |-> 32'(fifo_level) + PIPE_STAGES + 1 <= FIFO_DEPTH,
              clk_i, rst_n)
  `FBK_ASSERT(a_frame_start, take && !in_sof_i |-> bin_count_q != '0, clk_i, rst_n)
  `FBK_ASSERT(a_frame_length, take && in_eof_i |-> 32'(bin) == (1 << in_frame_i.n_log2) - 1, clk_i, rst_n)
  `FBK_ASSERT(a_frame_in_bounds, take |-> 32'(bin) < (1 << in_frame_i.n_log2), clk_i, rst_n)
  `FBK_ASSERT(a_window_order, in_valid_q |-> win_lo < win_hi, clk_i, rst_n)
  `FBK_ASSERT(a_rec_done_pulse, rec_done_o |=> !rec_done_o, clk_i, rst_n)
  `FBK_ASSERT_KNOWN(a_gain_rd_known, gain_rd_en_o, clk_i, rst_n)
  `FBK_ASSERT(a_gain_rd_in_table, gain_rd_en_o |-> 32'(bin) < GAIN_MAX_N, clk_i, rst_n)
  `FBK_ASSERT(a_last_emitted, scaled_valid && scaled_tag.last |-> scaled_tag.emit, clk_i, rst_n)
  `FBK_COVER(c_backpressure, m_axis_tvalid_o && !m_axis_tready_i, clk_i, rst_n)
  `FBK_COVER(c_stall, !adv_q[ADV_FRONT] && in_valid_i, clk_i, rst_n)
  `FBK_COVER(c_saturation, sat_evt_o, clk_i, rst_n)
  `FBK_COVER(c_gain_read, gain_rd_en_o, clk_i, rst_n)
  `FBK_COVER(c_gain_read_after_stall, gain_rd_en_o && !$past(adv_q[ADV_FRONT]), clk_i, rst_n)

endmodule
