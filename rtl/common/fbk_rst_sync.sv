// Reset synchronizer: asserts asynchronously and releases on the STAGES-th
// rising edge of clk_i after rst_ni rises. The top puts two stages on the
// asynchronous reset pin, and every unit puts one more behind them, so each
// unit drives its own reset tree from a flop inside it.
module fbk_rst_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  `include "fbk_assert.svh"

  logic [STAGES-1:0] sync_q;

`ifdef FBK_SYNC_CELLS
  // Library flops, defined by the layout flow for synthesis and for its
  // equivalence reference. The checker pairs a flop that drives clears only
  // with a library flop of the reference, never with an inferred register,
  // so we place the cells by hand. The cell stores D and has only an
  // inverted output. Simulation and lint take the plain registers below.
  logic [STAGES-1:0] sync_qn;

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    logic data;

    if (stage == 0) begin : g_first
      assign data = 1'b1;
    end else begin : g_next
      assign data = sync_q[stage-1];
    end

    DFFASRHQNx1_ASAP7_75t_R u_flop (
        .CLK   (clk_i),
        .D     (data),
        .RESETN(rst_ni),
        .SETN  (1'b1),
        .QN    (sync_qn[stage])
    );
  end

  assign sync_q = ~sync_qn;
`else
  if (STAGES > 1) begin : g_chain
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) sync_q <= '0;
      // Every stage but the last is data for the next, and only the last drives
      // the reset net. Lint takes the vector for one net and flags this shift.
      /* verilator lint_off SYNCASYNCNET */
      else sync_q <= {sync_q[STAGES-2:0], 1'b1};
      /* verilator lint_on SYNCASYNCNET */
    end

    `FBK_ASSERT(a_release_in_order, rst_no |-> sync_q[STAGES-2], clk_i, rst_ni)
  end else begin : g_single
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) sync_q <= '0;
      else sync_q <= 1'b1;
    end
  end
`endif

  assign rst_no = sync_q[STAGES-1];

endmodule
