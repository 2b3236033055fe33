// Output bin stream
`include "fbk_assert.svh"

interface fbk_axis_out_if (
  input logic clk_i,
  input logic rst_ni
);
  logic [63:0] tdata;
  logic [19:0] tuser;
  logic        tlast;
  logic        tvalid;
  logic        tready;

  `FBK_ASSERT_HOLD(a_out_hold, tvalid, tready, {tdata, tuser, tlast}, clk_i, rst_ni)
  `FBK_ASSERT_KNOWN(a_out_valid_known, tvalid, clk_i, rst_ni)
  `FBK_ASSERT(a_out_last_low, !tvalid |-> tlast == 1'b0, clk_i, rst_ni)
  `FBK_ASSERT(a_out_payload_known, !tvalid || !$isunknown({tdata, tuser, tlast}), clk_i, rst_ni)
endinterface
