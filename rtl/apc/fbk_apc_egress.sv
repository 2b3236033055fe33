// Egress of the adaptive engine: final estimates to 32-bit I and Q words with
// saturation, TUSER from the tag and the bank's sequence number, and an
// output FIFO in front of the stream. The conversion pipeline never stalls,
// so an estimate is taken only while a FIFO entry is free for it: a credit
// count covers the FIFO and the conversions in flight.
`include "fbk_assert.svh"

module fbk_apc_egress
  import fbk_apc_pkg::*;
#(
    parameter int unsigned FIFO_DEPTH = 32
) (
    input logic clk_i,
    input logic rst_ni,

    /* verilator lint_off UNUSEDSIGNAL */  // only the sequence number is read
    input apc_set_t [1:0] set_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Final estimates
    input  logic     est_valid_i,
    output logic     est_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */  // the index and saturation flag are not sent
    input  est_out_t est_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Output stream
    output logic [63:0] m_axis_tdata_o,
    output logic [19:0] m_axis_tuser_o,
    output logic        m_axis_tlast_o,
    output logic        m_axis_tvalid_o,
    input  logic        m_axis_tready_i,

    // Events
    output logic evt_sat_beat_o,
    output logic evt_record_o
);

  // Unit reset stage
  logic rst_n;

  fbk_rst_sync #(
      .STAGES(1)
  ) u_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  localparam int unsigned CREDIT_W = $clog2(FIFO_DEPTH + 1);

  typedef struct packed {
    logic [CH_W-1:0]  ch;
    logic [SEQ_W-1:0] seq;
    logic             last;
  } side_t;

  typedef struct packed {
    logic                    sat;
    logic [SEQ_W-1:0]        seq;
    logic [CH_W-1:0]         ch;
    logic                    last;
    logic signed [OUT_W-1:0] q;
    logic signed [OUT_W-1:0] i;
  } beat_t;

  logic take;
  logic [CREDIT_W-1:0] credit_q;

  // Conversion
  side_t side_in;
  side_t side_q[FP_CVT_LAT];
  logic fixed_valid;
  logic signed [OUT_W-1:0] fixed_i;
  logic signed [OUT_W-1:0] fixed_q;
  logic sat_i;
  logic sat_q;

  // Output FIFO
  beat_t push_beat;
  beat_t head;
  logic pop;
  logic fifo_empty;
  logic fifo_full;
  logic [CREDIT_W-1:0] fifo_level;

  assign take = est_valid_i && est_ready_o;
  assign est_ready_o = credit_q != '0;

  assign side_in = '{ch: est_i.tag.ch, seq: set_i[est_i.tag.bank].seq, last: est_i.last};

  fbk_fp_to_fixed u_fixed_i (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .valid_i(take),
      .a_i    (est_i.x.re),
      .valid_o(fixed_valid),
      .fixed_o(fixed_i),
      .sat_o  (sat_i)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  fbk_fp_to_fixed u_fixed_q (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .valid_i(take),
      .a_i    (est_i.x.im),
      .valid_o(),
      .fixed_o(fixed_q),
      .sat_o  (sat_q)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Side data beside the conversion; only the valid bit is reset
  always_ff @(posedge clk_i) begin
    side_q[0] <= side_in;
    for (int s = 1; s < FP_CVT_LAT; s++) side_q[s] <= side_q[s-1];
  end

  assign push_beat = '{
          sat: sat_i || sat_q,
          seq: side_q[FP_CVT_LAT-1].seq,
          ch: side_q[FP_CVT_LAT-1].ch,
          last: side_q[FP_CVT_LAT-1].last,
          q: fixed_q,
          i: fixed_i
      };

  fbk_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .push_i (fixed_valid),
      .wdata_i(push_beat),
      .pop_i  (pop),
      .rdata_o(head),
      .empty_o(fifo_empty),
      .full_o (fifo_full),
      .level_o(fifo_level)
  );

  // Credits: one per FIFO entry, taken at the input and returned at the pop
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) credit_q <= CREDIT_W'(FIFO_DEPTH);
    else credit_q <= credit_q - CREDIT_W'(take) + CREDIT_W'(pop);
  end

  // Output stream
  assign m_axis_tvalid_o = !fifo_empty;
  assign pop = m_axis_tvalid_o && m_axis_tready_i;
  assign m_axis_tdata_o = {head.q, head.i};
  assign m_axis_tuser_o = {head.sat, head.seq, head.ch};
  assign m_axis_tlast_o = m_axis_tvalid_o && head.last;

  // Events, counted as beats leave
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      evt_sat_beat_o <= 1'b0;
      evt_record_o   <= 1'b0;
    end else begin
      evt_sat_beat_o <= pop && head.sat;
      evt_record_o   <= pop && head.last;
    end
  end

  // Assertions
  `FBK_ASSERT_HOLD(a_out_hold, m_axis_tvalid_o, m_axis_tready_i, {m_axis_tdata_o, m_axis_tuser_o,
                                                                  m_axis_tlast_o}, clk_i, rst_n)
  `FBK_ASSERT(a_last_low_idle, !m_axis_tvalid_o |-> !m_axis_tlast_o, clk_i, rst_n)
  `FBK_ASSERT(a_credit_bound, 32'(credit_q) + 32'(fifo_level) <= FIFO_DEPTH, clk_i, rst_n)
  `FBK_ASSERT(a_push_room, fixed_valid |-> !fifo_full, clk_i, rst_n)
  `FBK_ASSERT_HOLD(a_est_hold, est_valid_i, est_ready_o, est_i, clk_i, rst_n)
  `FBK_ASSERT_KNOWN(a_known_tvalid, m_axis_tvalid_o, clk_i, rst_n)
  `FBK_ASSERT_KNOWN(a_known_ready, est_ready_o, clk_i, rst_n)
  `FBK_ASSERT_KNOWN(a_known_est_valid, est_valid_i, clk_i, rst_n)
  `FBK_COVER(c_fifo_full, fifo_full, clk_i, rst_n)
  `FBK_COVER(c_no_credit, est_valid_i && !est_ready_o, clk_i, rst_n)
  `FBK_COVER(c_sat_beat, pop && head.sat, clk_i, rst_n)

endmodule
