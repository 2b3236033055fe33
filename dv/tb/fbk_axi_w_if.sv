// Table write port
`include "fbk_assert.svh"

interface fbk_axi_w_if (
  input logic clk_i,
  input logic rst_ni
);
  logic [3:0]  awid;
  logic [31:0] awaddr;
  logic [7:0]  awlen;
  logic [2:0]  awsize;
  logic [1:0]  awburst;
  logic        awvalid;
  logic        awready;
  logic [63:0] wdata;
  logic [7:0]  wstrb;
  logic        wlast;
  logic        wvalid;
  logic        wready;
  logic [3:0]  bid;
  logic [1:0]  bresp;
  logic        bvalid;
  logic        bready;

  `FBK_ASSERT_HOLD(a_b_hold, bvalid, bready, {bid, bresp}, clk_i, rst_ni)
endinterface
