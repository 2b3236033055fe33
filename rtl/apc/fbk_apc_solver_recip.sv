// Reciprocal unit shared by a group of lanes. The lanes' pivots are ready in
// the same cycle, so they enter the unit one after the other and come back in
// the same order, one cycle apart.
`include "fbk_assert.svh"

module fbk_apc_solver_recip
  import fbk_apc_pkg::*;
  import fbk_apc_solver_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Pivot events of the streams, one register level before the group
    input logic load_pivot_i,
    input logic wb_pivot_i,

    input  fp_t              sigma2_i,
    input  fp_t  [GROUP-1:0] pivot_i,
    input  logic [GROUP-1:0] below_i,
    output logic [GROUP-1:0] r_valid_o,
    output fp_t              r_o,
    output logic             r_ovf_o
);

  logic               load_pivot_q;
  logic               load_pivot_d1_q;
  logic               load_pivot_d2_q;
  logic               wb_pivot_q;
  logic               wb_pivot_d1_q;
  logic               start_q;
  logic               busy_q;
  logic [GROUP_W-1:0] in_sel_q;
  logic [GROUP_W-1:0] in_sel;
  logic               in_valid_q;
  fp_t                in_q;
  logic               out_valid;
  logic [GROUP_W-1:0] out_sel_q;

  // The lanes' checked pivots are ready three cycles after a loaded pivot and
  // two cycles after a written-back one
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_pivot_q    <= 1'b0;
      load_pivot_d1_q <= 1'b0;
      load_pivot_d2_q <= 1'b0;
      wb_pivot_q      <= 1'b0;
      wb_pivot_d1_q   <= 1'b0;
      start_q         <= 1'b0;
    end else begin
      load_pivot_q    <= load_pivot_i;
      load_pivot_d1_q <= load_pivot_q;
      load_pivot_d2_q <= load_pivot_d1_q;
      wb_pivot_q      <= wb_pivot_i;
      wb_pivot_d1_q   <= wb_pivot_q;
      start_q         <= load_pivot_d2_q || wb_pivot_d1_q;
    end
  end

  // Lane after lane into the unit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q     <= 1'b0;
      in_sel_q   <= '0;
      in_valid_q <= 1'b0;
    end else if (start_q) begin
      busy_q     <= 1'b1;
      in_sel_q   <= GROUP_W'(1);
      in_valid_q <= 1'b1;
    end else if (busy_q) begin
      busy_q     <= in_sel_q != GROUP_W'(GROUP - 1);
      in_sel_q   <= in_sel_q + 1'b1;
      in_valid_q <= 1'b1;
    end else begin
      in_valid_q <= 1'b0;
    end
  end

  // A pivot below sigma2 is replaced by it
  assign in_sel = start_q ? '0 : in_sel_q;

  always_ff @(posedge clk_i) begin
    in_q <= below_i[in_sel] ? sigma2_i : pivot_i[in_sel];
  end

  fbk_fp_recip u_recip (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(in_valid_q),
      .a_i    (in_q),
      .valid_o(out_valid),
      .r_o    (r_o),
      .ovf_o  (r_ovf_o)
  );

  // Results in the same order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) out_sel_q <= '0;
    else if (out_valid) out_sel_q <= out_sel_q + 1'b1;
  end

  always_comb begin
    r_valid_o = '0;
    r_valid_o[out_sel_q] = out_valid;
  end

  `FBK_ASSERT(a_no_restart, start_q |-> !busy_q)
  `FBK_ASSERT(a_group_size, 2 ** GROUP_W == GROUP)

endmodule
