// Pipelined signed multiplier with a latency of STAGES enabled cycles. The
// operands are split into 16-bit limbs (the top limb signed, up to 17 bits)
// and the limb products are registered in the second stage. The adder tree
// that sums them takes one level per stage, and the last stage takes all the
// levels that are left. Spare stages delay the result.
module fbk_mul #(
    parameter  int unsigned A_W    = 16,
    parameter  int unsigned B_W    = 16,
    parameter  int unsigned STAGES = 3,
    localparam int unsigned P_W    = A_W + B_W
) (
    input  logic                  clk_i,
    input  logic                  en_i,
    input  logic signed [A_W-1:0] a_i,
    input  logic signed [B_W-1:0] b_i,
    output logic signed [P_W-1:0] p_o
);

  `include "fbk_assert.svh"

  localparam int unsigned LIMB_W = 16;
  localparam int unsigned NUM_A = (A_W > LIMB_W + 1) ? (A_W - 2) / LIMB_W + 1 : 1;
  localparam int unsigned NUM_B = (B_W > LIMB_W + 1) ? (B_W - 2) / LIMB_W + 1 : 1;
  localparam int unsigned NUM_PP = NUM_A * NUM_B;
  localparam int unsigned LEVELS = $clog2(NUM_PP);
  localparam int unsigned LIMB_PROD_W = (P_W < 2 * LIMB_W + 2) ? P_W : 2 * LIMB_W + 2;

  // Adder level l sits in stage min(l + 2, STAGES)
  function automatic bit level_registered(input int unsigned level);
    return (level == LEVELS) || (level + 2 < STAGES);
  endfunction

  function automatic int unsigned tree_stages();
    int unsigned used;
    used = 0;
    for (int unsigned level = 1; level <= LEVELS; level++) begin
      if (level_registered(level)) used++;
    end
    return used;
  endfunction

  localparam int unsigned TREE_STAGES = tree_stages();
  localparam int unsigned DELAY_STAGES = STAGES - 2 - TREE_STAGES;

  if (STAGES < 3) begin : g_stages_check
    $error("fbk_mul needs STAGES >= 3");
  end

  logic signed [A_W-1:0] a_q;
  logic signed [B_W-1:0] b_q;
  logic signed [P_W-1:0] partial  [NUM_PP];
  logic signed [P_W-1:0] tree_out;

  // Operand registers
  always_ff @(posedge clk_i) begin
    if (en_i) begin
      a_q <= a_i;
      b_q <= b_i;
    end
  end

  // Limb products
  for (genvar i = 0; i < NUM_A; i++) begin : g_a
    localparam int unsigned A_LO = i * LIMB_W;
    localparam int unsigned A_LEN = (i == NUM_A - 1) ? A_W - A_LO : LIMB_W;
    logic signed [LIMB_W:0] limb_a;

    if (i == NUM_A - 1) begin : g_top
      assign limb_a = (LIMB_W + 1)'($signed(a_q[A_LO+:A_LEN]));
    end else begin : g_low
      assign limb_a = $signed({1'b0, a_q[A_LO+:LIMB_W]});
    end

    for (genvar j = 0; j < NUM_B; j++) begin : g_b
      localparam int unsigned B_LO = j * LIMB_W;
      localparam int unsigned B_LEN = (j == NUM_B - 1) ? B_W - B_LO : LIMB_W;
      logic signed [LIMB_W:0] limb_b;
      logic signed [LIMB_PROD_W-1:0] limb_prod_q;

      if (j == NUM_B - 1) begin : g_b_top
        assign limb_b = (LIMB_W + 1)'($signed(b_q[B_LO+:B_LEN]));
      end else begin : g_b_low
        assign limb_b = $signed({1'b0, b_q[B_LO+:LIMB_W]});
      end

      always_ff @(posedge clk_i) begin
        if (en_i) limb_prod_q <= limb_a * limb_b;
      end

      assign partial[i*NUM_B+j] = P_W'(limb_prod_q) <<< (A_LO + B_LO);
    end
  end

  // Adder tree
  if (LEVELS == 0) begin : g_no_tree
    assign tree_out = partial[0];
  end else begin : g_tree
    for (genvar level = 1; level <= LEVELS; level++) begin : g_level
      localparam int unsigned N_IN = (NUM_PP + (1 << (level - 1)) - 1) >> (level - 1);
      localparam int unsigned N_OUT = (N_IN + 1) / 2;
      logic signed [P_W-1:0] sum_in [ N_IN];
      logic signed [P_W-1:0] sum_d  [N_OUT];
      logic signed [P_W-1:0] sum_out[N_OUT];

      if (level == 1) begin : g_first
        assign sum_in = partial;
      end else begin : g_next
        assign sum_in = g_level[level-1].sum_out;
      end

      always_comb begin
        for (int unsigned k = 0; k < N_OUT; k++) begin
          if (2 * k + 1 < N_IN) sum_d[k] = sum_in[2*k] + sum_in[2*k+1];
          else sum_d[k] = sum_in[2*k];
        end
      end

      if (level_registered(level)) begin : g_reg
        logic signed [P_W-1:0] sum_q[N_OUT];

        always_ff @(posedge clk_i) begin
          if (en_i) sum_q <= sum_d;
        end

        assign sum_out = sum_q;
      end else begin : g_comb
        assign sum_out = sum_d;
      end
    end

    assign tree_out = g_level[LEVELS].sum_out[0];
  end

  // Spare stages
  if (DELAY_STAGES == 0) begin : g_no_delay
    assign p_o = tree_out;
  end else begin : g_delay
    logic signed [P_W-1:0] delay_q[DELAY_STAGES];

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        delay_q[0] <= tree_out;
        for (int unsigned k = 1; k < DELAY_STAGES; k++) delay_q[k] <= delay_q[k-1];
      end
    end

    assign p_o = delay_q[DELAY_STAGES-1];
  end

  `FBK_ASSERT_KNOWN(a_en_known, en_i, clk_i, 1'b1)

endmodule
