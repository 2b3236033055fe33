// Clock, reset and interrupt seen by the testbench
interface fbk_sys_if (
  input logic clk_i
);
  logic rst_ni;
  logic irq;
endinterface
