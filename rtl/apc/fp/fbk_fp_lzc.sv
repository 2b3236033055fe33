// Leading-zero count as a tree of pairwise merges; an all-zero input gives W
module fbk_fp_lzc #(
    parameter  int unsigned W       = 28,
    localparam int unsigned COUNT_W = $clog2(W + 1)
) (
    input  logic [      W-1:0] value_i,
    output logic [COUNT_W-1:0] count_o
);

  `include "fbk_assert.svh"

  localparam int unsigned LEVELS = (W > 1) ? $clog2(W) : 1;
  localparam int unsigned PAD_W = 1 << LEVELS;
  localparam int unsigned NODE_W = LEVELS + 1;

  // Ones below the input stop the count at W
  logic [PAD_W-1:0] padded;

  if (PAD_W > W) begin : g_pad
    assign padded = {value_i, {(PAD_W - W) {1'b1}}};
  end else begin : g_no_pad
    assign padded = value_i;
  end

  // Node n of a level covers bits n * 2^level and up
  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    localparam int unsigned NODES = PAD_W >> level;
    logic [NODES-1:0] zero;
    logic [NODES-1:0][NODE_W-1:0] count;

    if (level == 0) begin : g_leaf
      assign zero  = ~padded;
      assign count = '0;
    end else begin : g_merge
      for (genvar n = 0; n < NODES; n++) begin : g_node
        logic high_zero;
        assign high_zero = g_level[level-1].zero[2*n+1];
        assign zero[n] = high_zero && g_level[level-1].zero[2*n];
        assign count[n] = high_zero ? NODE_W'(g_level[level-1].count[2*n]) | NODE_W'(1 << (level - 1))
            : g_level[level-1].count[2*n+1];
      end
    end
  end

  assign count_o = g_level[LEVELS].zero[0] ? COUNT_W'(W) : COUNT_W'(g_level[LEVELS].count[0]);

  // Assertions
`ifdef FBK_ASSERTIONS_ON
  int unsigned count;

  assign count = int'(count_o);

  always_comb begin
    if (!$isunknown(value_i)) begin
      a_count :
      assert final (count <= W && (count == 0 || (value_i >> (W - count)) == '0)
          && (count == W || value_i[W-1-count]))
      else $error("%m: a_count failed");
    end
  end
`endif

endmodule
