// Noise estimator: sums I^2 + Q^2 of a record's emitted words inside the noise
// gate and counts them. The record's last emitted word publishes the sum, the
// count and the channel for one cycle and clears the accumulator, so a record
// with no word in the gate publishes zeros. The pipeline never stalls.
module fbk_noise_est
  import fbk_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               valid_i,
    input  logic               gate_i,
    input  logic               last_i,
    input  logic [   CH_W-1:0] chan_i,
    input  logic [  OUT_W-1:0] i_i,
    input  logic [  OUT_W-1:0] q_i,
    output logic               noise_pub_o,
    output logic [   CH_W-1:0] noise_chan_o,
    output logic [NOISE_W-1:0] noise_sum_o,
    output logic [  IDX_W-1:0] noise_cnt_o
);

  `include "fbk_assert.svh"

  localparam int unsigned SQ_STAGES = 4;
  localparam int unsigned SQ_W = 2 * OUT_W;

  typedef struct packed {
    logic            gate;
    logic            last;
    logic [CH_W-1:0] chan;
  } tag_t;

  logic sq_en;
  logic signed [SQ_W-1:0] sq_i;
  logic signed [SQ_W-1:0] sq_q;

  // Square stages
  logic [SQ_STAGES-1:0] sq_valid_q;
  tag_t sq_tag_q[SQ_STAGES];

  // Sum of the squares
  logic sum_valid_q;
  tag_t sum_tag_q;
  logic [SQ_W-1:0] sum_q;

  // Accumulator
  logic [NOISE_W-1:0] acc_q;
  logic [IDX_W-1:0] count_q;
  logic [NOISE_W:0] total;
  logic [IDX_W-1:0] count_next;
  logic pub_q;

  assign sq_en = valid_i || (|sq_valid_q);

  fbk_mul #(
      .A_W   (OUT_W),
      .B_W   (OUT_W),
      .STAGES(SQ_STAGES)
  ) u_square_i (
      .clk_i(clk_i),
      .en_i (sq_en),
      .a_i  (i_i),
      .b_i  (i_i),
      .p_o  (sq_i)
  );

  fbk_mul #(
      .A_W   (OUT_W),
      .B_W   (OUT_W),
      .STAGES(SQ_STAGES)
  ) u_square_q (
      .clk_i(clk_i),
      .en_i (sq_en),
      .a_i  (q_i),
      .b_i  (q_i),
      .p_o  (sq_q)
  );

  // Tags alongside the squares
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sq_valid_q  <= '0;
      sum_valid_q <= 1'b0;
    end else begin
      sq_valid_q  <= {sq_valid_q[SQ_STAGES-2:0], valid_i};
      sum_valid_q <= sq_valid_q[SQ_STAGES-1];
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) sq_tag_q[0] <= '{gate: gate_i, last: last_i, chan: chan_i};
    for (int unsigned s = 1; s < SQ_STAGES; s++) begin
      if (sq_valid_q[s-1]) sq_tag_q[s] <= sq_tag_q[s-1];
    end
  end

  // A square is at most 2^62, so the sum of two fits 64 bits unsigned
  always_ff @(posedge clk_i) begin
    if (sq_valid_q[SQ_STAGES-1]) begin
      sum_tag_q <= sq_tag_q[SQ_STAGES-1];
      sum_q     <= $unsigned(sq_i) + $unsigned(sq_q);
    end
  end

  // Accumulate and publish
  assign total = (NOISE_W + 1)'(acc_q) + (sum_tag_q.gate ? (NOISE_W + 1)'(sum_q) : '0);
  assign count_next = count_q + IDX_W'(sum_tag_q.gate);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q   <= '0;
      count_q <= '0;
      pub_q   <= 1'b0;
    end else begin
      pub_q <= sum_valid_q && sum_tag_q.last;
      if (sum_valid_q) begin
        acc_q   <= sum_tag_q.last ? '0 : total[NOISE_W-1:0];
        count_q <= sum_tag_q.last ? '0 : count_next;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (sum_valid_q && sum_tag_q.last) begin
      noise_chan_o <= sum_tag_q.chan;
      noise_sum_o  <= total[NOISE_W-1:0];
      noise_cnt_o  <= count_next;
    end
  end

  assign noise_pub_o = pub_q;

  // Assertions
  `FBK_ASSERT_KNOWN(a_valid_known, valid_i)
  `FBK_ASSERT(a_tag_known, valid_i |-> !$isunknown({gate_i, last_i}))
  `FBK_ASSERT(a_square_known, sum_valid_q && sum_tag_q.gate |-> !$isunknown(sum_q))
  `FBK_ASSERT(a_sum_no_carry, sum_valid_q |-> !total[NOISE_W])
  `FBK_ASSERT(a_count_bound, 32'(count_q) < INV_MAX_N)
  `FBK_ASSERT(a_pub_apart, noise_pub_o |=> !noise_pub_o)
  `FBK_ASSERT_KNOWN(a_pub_known, noise_pub_o)
  `FBK_COVER(c_pub_empty, noise_pub_o && noise_cnt_o == '0)
  `FBK_COVER(c_pub_full, noise_pub_o && noise_cnt_o != '0)

endmodule
