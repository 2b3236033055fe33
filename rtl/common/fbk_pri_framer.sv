// PRI framing of the input stream, shared by both engines' ingress units.
// Every AXIS beat is registered first, and the registered beat is then
// classified against the open PRI: a TUSER beat starts a PRI and cuts any PRI
// still open, TLAST ends one, and a beat outside a PRI without TUSER is stray.
// The framer keeps only the open flag, so acceptance and storage stay with
// the ingress unit, which sees the classification in the cycle after the beat.
`include "fbk_assert.svh"

module fbk_pri_framer #(
    parameter int unsigned DATA_W = 256
) (
    input logic clk_i,
    input logic rst_ni,

    // Input stream
    input logic [DATA_W-1:0] s_axis_tdata_i,
    input logic              s_axis_tuser_i,
    input logic              s_axis_tlast_i,
    input logic              s_axis_tvalid_i,

    // Registered beat
    output logic              beat_valid_o,
    output logic              beat_last_o,
    output logic [DATA_W-1:0] beat_data_o,

    // Classification of the registered beat
    output logic open_o,
    output logic start_o,
    output logic cont_o,
    output logic stray_o,
    output logic cut_o,
    output logic single_o,
    output logic close_o,
    output logic framing_o
);

  // Input register
  logic              beat_valid_q;
  logic              beat_start_q;
  logic              beat_user_q;
  logic              beat_last_q;
  logic [DATA_W-1:0] beat_data_q;

  // Open PRI
  logic              open_q;
  logic              open_d;

  // Beat decode
  logic              beat_start;
  logic              beat_cont;
  logic              beat_stray;
  logic              close_prev;
  logic              single_beat;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
      beat_start_q <= 1'b0;
      beat_user_q  <= 1'b0;
      beat_last_q  <= 1'b0;
    end else begin
      beat_valid_q <= s_axis_tvalid_i;
      beat_start_q <= s_axis_tvalid_i && s_axis_tuser_i;
      beat_user_q  <= s_axis_tuser_i;
      beat_last_q  <= s_axis_tlast_i;
    end
  end

  // The data register has no reset. Its bits drive the write data of the
  // bank macros and are used only with beat_valid_o.
  always_ff @(posedge clk_i) begin
    if (s_axis_tvalid_i) beat_data_q <= s_axis_tdata_i;
  end

  // Framing
  assign beat_start = beat_start_q;
  assign beat_cont  = beat_valid_q && !beat_user_q && open_q;
  assign beat_stray = beat_valid_q && !beat_user_q && !open_q;
  assign close_prev = beat_start && open_q;

  always_comb begin
    open_d      = open_q;
    single_beat = 1'b0;
    if (beat_start) begin
      open_d      = !beat_last_q;
      single_beat = beat_last_q;
    end else if (beat_cont && beat_last_q) begin
      open_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) open_q <= 1'b0;
    else open_q <= open_d;
  end

  assign beat_valid_o = beat_valid_q;
  assign beat_last_o  = beat_last_q;
  assign beat_data_o  = beat_data_q;
  assign open_o       = open_q;
  assign start_o      = beat_start;
  assign cont_o       = beat_cont;
  assign stray_o      = beat_stray;
  assign cut_o        = close_prev;
  assign single_o     = single_beat;
  assign close_o      = close_prev || (beat_cont && beat_last_q);
  assign framing_o    = close_prev || beat_stray;

  // Assertions
  `FBK_ASSERT(a_start_is_beat, beat_start_q == (beat_valid_q && beat_user_q), clk_i, rst_ni)
  `FBK_ASSERT(a_one_kind, $onehot0({beat_start, beat_cont, beat_stray}), clk_i, rst_ni)
  `FBK_ASSERT(a_kind_is_beat, beat_valid_q == (beat_start || beat_cont || beat_stray), clk_i,
              rst_ni)
  `FBK_ASSERT(a_cut_was_open, cut_o |-> open_q && start_o, clk_i, rst_ni)
  `FBK_ASSERT_KNOWN(a_known_valid, beat_valid_o, clk_i, rst_ni)
  `FBK_ASSERT_KNOWN(a_known_kind, {start_o, cont_o, stray_o, close_o, open_o}, clk_i, rst_ni)
  `FBK_COVER(c_cut, cut_o, clk_i, rst_ni)
  `FBK_COVER(c_stray, stray_o, clk_i, rst_ni)
  `FBK_COVER(c_one_beat, single_o, clk_i, rst_ni)

endmodule
