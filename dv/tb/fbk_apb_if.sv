// Register port
`include "fbk_assert.svh"

interface fbk_apb_if (
  input logic clk_i,
  input logic rst_ni
);
  logic [11:0] paddr;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [31:0] pwdata;
  logic [3:0]  pstrb;
  logic [2:0]  pprot;
  logic        pready;
  logic [31:0] prdata;
  logic        pslverr;

  `FBK_ASSERT(a_apb_resp_known, !(psel && penable && pready) || !$isunknown({prdata, pslverr}), clk_i, rst_ni)
endinterface
