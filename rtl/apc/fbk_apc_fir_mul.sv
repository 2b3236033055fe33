// Signed 16 x 16 multiplier over two cycles. The first stage registers the
// four byte products, and the second adds them, because a whole 16 x 16
// product misses the clock. The low byte product fills the low 16 bits of
// the high one without overlap, so the second stage adds three words of 24
// bits.
module fbk_apc_fir_mul
  import fbk_apc_pkg::*;
(
    input  logic                         clk_i,
    input  logic signed [  SAMPLE_W-1:0] a_i,
    input  logic signed [  SAMPLE_W-1:0] b_i,
    output logic signed [2*SAMPLE_W-1:0] p_o
);

  localparam int unsigned HALF_W = SAMPLE_W / 2;
  localparam int unsigned TOP_W = SAMPLE_W + HALF_W;

  typedef logic signed [HALF_W:0] byte_t;
  typedef logic signed [SAMPLE_W-1:0] high_t;
  typedef logic signed [SAMPLE_W+1:0] cross_t;
  typedef logic signed [TOP_W-1:0] top_t;

  byte_t                 a_high;
  byte_t                 a_low;
  byte_t                 b_high;
  byte_t                 b_low;
  high_t                 high_high_q;
  cross_t                high_low_q;
  cross_t                low_high_q;
  logic   [SAMPLE_W-1:0] low_low_q;
  top_t                  top;

  assign a_high = byte_t'($signed(a_i[SAMPLE_W-1:HALF_W]));
  assign a_low  = {1'b0, a_i[HALF_W-1:0]};
  assign b_high = byte_t'($signed(b_i[SAMPLE_W-1:HALF_W]));
  assign b_low  = {1'b0, b_i[HALF_W-1:0]};

  always_ff @(posedge clk_i) begin
    high_high_q <= SAMPLE_W'(a_high * b_high);
    high_low_q  <= cross_t'(a_high * b_low);
    low_high_q  <= cross_t'(a_low * b_high);
    low_low_q   <= SAMPLE_W'(a_low * b_low);
  end

  assign top = $signed(
      {high_high_q, low_low_q[SAMPLE_W-1:HALF_W]}
  ) + top_t'(high_low_q) + top_t'(low_high_q);

  always_ff @(posedge clk_i) begin
    p_o <= {top, low_low_q[HALF_W-1:0]};
  end

endmodule
