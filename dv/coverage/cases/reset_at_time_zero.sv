// The simulator Verilator merges the assignments of one time step. When one block drives reset high and another
// low at time zero, a reset net that starts at a random 0 shows no falling edge, and flops with an
// asynchronous reset keep their random start values until the first clock edge. Under Verilator
// 5.052 with +verilator+rand+reset+2, some seeds print a non-zero sync value at the first edge;
// with +define+LATER the second block starts 2 ps late and every seed prints "sync 00".
module reset_at_time_zero (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  logic [1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) sync_q <= '0;
    else sync_q <= {sync_q[0], 1'b1};
  end

  assign rst_no = sync_q[1];

endmodule

module tb_reset_at_time_zero;
  timeunit 1ns; timeprecision 1ps;

  logic clk = 1'b0;
  logic rst_n;
  logic rst_sync_n;

  always #(0.938ns) clk = ~clk;

  reset_at_time_zero u_case (
      .clk_i (clk),
      .rst_ni(rst_n),
      .rst_no(rst_sync_n)
  );

  // Reset edge just after time zero, as in the top-level testbench
  initial begin
    rst_n = 1'b1;
    #1ps rst_n = 1'b0;
  end

  // Test reset
  initial begin
`ifdef LATER
    #2ps;
`endif
    rst_n = 1'b0;
    #5ns rst_n = 1'b1;
    #5ns $finish;
  end

  initial begin
    @(posedge clk);
    $display("first edge: sync %b", u_case.sync_q);
  end
endmodule
