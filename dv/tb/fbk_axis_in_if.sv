// Input sample stream
interface fbk_axis_in_if (
  input logic clk_i,
  input logic rst_ni
);
  logic [255:0] tdata;
  logic         tuser;
  logic         tlast;
  logic         tvalid;
  logic         tready;
endinterface
