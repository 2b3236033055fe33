// x + y modulo 2^W as a Kogge-Stone prefix tree. It is written in gates
// because synthesis builds '+' as a ripple chain that does not fit the cycle.
module fbk_fp_prefix_add #(
    parameter int unsigned W = 32
) (
    input  logic [W-1:0] x_i,
    input  logic [W-1:0] y_i,
    output logic [W-1:0] sum_o
);

  always_comb begin
    logic [W-1:0] propagate;
    logic [W-1:0] group_gen;
    logic [W-1:0] group_prop;

    propagate  = x_i ^ y_i;
    group_gen  = x_i & y_i;
    group_prop = propagate;
    // Descending, so bit i - span still holds the previous level
    for (int unsigned span = 1; span < W; span = span * 2) begin
      for (int unsigned i = W - 1; i >= span; i--) begin
        group_gen[i]  = group_gen[i] | (group_prop[i] & group_gen[i-span]);
        group_prop[i] = group_prop[i] & group_prop[i-span];
      end
    end
    sum_o = propagate ^ (group_gen << 1);
  end

endmodule
