// Reset synchronizer: asserts asynchronously, releases on the second rising
// edge of clk_i after rst_ni rises.
module fbk_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  `include "fbk_assert.svh"

  logic [1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) sync_q <= '0;
    else sync_q <= {sync_q[0], 1'b1};
  end

  assign rst_no = sync_q[1];

  `FBK_ASSERT(a_release_in_order, rst_no |-> sync_q[0], clk_i, rst_ni)

endmodule
