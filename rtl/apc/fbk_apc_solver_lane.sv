// One solver lane: the matrix RAM of its cell, the pivot column (unscaled in
// the column RAM, scaled in the scaled RAM, one bank per step parity), the
// multiply-accumulate and the pivot check. The lane only follows the streams
// of the sequencer. Operands are read at issue, c ten cycles later where the
// accumulate adders take it, and the result is written back at a fixed stage.
`include "fbk_assert.svh"

module fbk_apc_solver_lane
  import fbk_apc_pkg::*;
  import fbk_apc_solver_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Streams, one register level before the lane
    input lane_issue_t issue_i,
    input lane_cread_t cread_i,
    input lane_wb_t    wb_i,
    input load_t       load_i,
    input pivot_ref_t  ref_i,

    // Window entry of this lane, with the load operation
    input cfp_t dwin_i,

    // Reciprocal group
    // whether sigma2 replaces the pivot
    output fp_t  pivot_o,
    output logic below_o,
    input  logic r_valid_i,
    input  fp_t  r_i,
    input  logic r_ovf_i,

    output lane_res_t res_o
);

  function automatic fp_t fp_neg(input fp_t value);
    fp_t result;
    result = value;
    if (value != FP_ZERO) result.sign = !value.sign;
    return result;
  endfunction

  function automatic cfp_t cfp_conj(input cfp_t value);
    return '{re: value.re, im: fp_neg(value.im)};
  endfunction

  // Stream registers
  lane_issue_t                  issue_q;
  lane_cread_t                  cread_q;
  lane_wb_t                     wb_q;
  load_t                        load_q;
  // sigma2 itself is put in place of a low pivot by the reciprocal group
  /* verilator lint_off UNUSEDSIGNAL */
  pivot_ref_t                   ref_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // Operand and accumulate path
  logic                         op_valid_q;
  logic                         op_scale_q;
  logic                         op_diag_q;
  logic                         mac_valid_q;
  logic                         mac_sub_q;
  logic                         mac_real_q;
  cfp_t                         a_q;
  cfp_t                         b_q;
  logic                         c_take_q;
  cfp_t                         c_q;
  logic                         mac_valid;
  cfp_t                         mac_r;
  logic                         mac_ovf;

  // RAM ports
  cfp_t                         col_rdata;
  cfp_t                         scaled_rdata;
  cfp_t                         mat_rdata;
  logic                         col_we;
  logic        [COL_ADDR_W-1:0] col_waddr;
  cfp_t                         col_wdata;
  logic                         mat_we;
  logic        [MAT_ADDR_W-1:0] mat_waddr;
  cfp_t                         mat_wdata;

  // Load. The rho and tap bits act a cycle earlier.
  /* verilator lint_off UNUSEDSIGNAL */
  load_ctl_t                    ld_ctl_q;
  /* verilator lint_on UNUSEDSIGNAL */
  cfp_t                         ld_data_q;

  // Pivot and flags
  logic                         pivot_load;
  fp_t                          pivot_in;
  logic                         pivot_event_q;
  fp_t                          pivot_raw_q;
  fp_t                          pivot_q;
  logic                         below_q;
  fp_t                          r_q;
  fp_t                          rho_q;
  logic                         clamp_acc_q;
  logic                         ovf_acc_q;
  logic                         clamp_event;
  lane_res_t                    res_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q <= '0;
      cread_q <= '0;
      wb_q    <= '0;
      load_q  <= '0;
      ref_q   <= '0;
    end else begin
      issue_q <= issue_i;
      cread_q <= cread_i;
      wb_q    <= wb_i;
      load_q  <= load_i;
      ref_q   <= ref_i;
    end
  end

  // Operand reads at issue
  fbk_ram_2p #(
      .DEPTH(COL_DEPTH),
      .WIDTH($bits(cfp_t))
  ) u_col (
      .clk_i  (clk_i),
      .we_i   (col_we),
      .waddr_i(col_waddr),
      .wdata_i(col_wdata),
      .re_i   (issue_q.valid),
      .raddr_i(issue_q.col_addr),
      .rdata_o(col_rdata)
  );

  fbk_ram_2p #(
      .DEPTH(COL_DEPTH),
      .WIDTH($bits(cfp_t))
  ) u_scaled (
      .clk_i  (clk_i),
      .we_i   (wb_q.valid && wb_q.to_scaled),
      .waddr_i(wb_q.col_addr),
      .wdata_i(mac_r),
      .re_i   (issue_q.valid && !issue_q.scale),
      .raddr_i(issue_q.scaled_addr),
      .rdata_o(scaled_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_valid_q  <= 1'b0;
      op_scale_q  <= 1'b0;
      op_diag_q   <= 1'b0;
      mac_valid_q <= 1'b0;
      mac_sub_q   <= 1'b0;
      mac_real_q  <= 1'b0;
      c_take_q    <= 1'b0;
    end else begin
      op_valid_q  <= issue_q.valid;
      op_scale_q  <= issue_q.scale;
      op_diag_q   <= issue_q.diag;
      mac_valid_q <= op_valid_q;
      mac_sub_q   <= !op_scale_q;
      mac_real_q  <= op_diag_q && !op_scale_q;
      c_take_q    <= cread_q.valid && !cread_q.zero;
    end
  end

  // A scaling is scale(B[i][j], r_j) as c + a * conj(b) with b = (r_j, 0)
  // and c = 0. An update is c - l_ij * conj(B[k][j]).
  always_ff @(posedge clk_i) begin
    if (op_scale_q) begin
      a_q <= col_rdata;
      b_q <= '{re: r_q, im: FP_ZERO};
    end else begin
      a_q <= scaled_rdata;
      b_q <= col_rdata;
    end
    c_q <= c_take_q ? mat_rdata : '0;
  end

  fbk_ram_2p #(
      .DEPTH(MAT_ENTRIES),
      .WIDTH($bits(cfp_t))
  ) u_mat (
      .clk_i  (clk_i),
      .we_i   (mat_we),
      .waddr_i(mat_waddr),
      .wdata_i(mat_wdata),
      .re_i   (cread_q.valid && !cread_q.zero),
      .raddr_i(cread_q.addr),
      .rdata_o(mat_rdata)
  );

  fbk_fp_cmac u_mac (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(mac_valid_q),
      .sub_i  (mac_sub_q),
      .real_i (mac_real_q),
      .a_i    (a_q),
      .b_i    (b_q),
      .c_i    (c_q),
      .valid_o(mac_valid),
      .r_o    (mac_r),
      .ovf_o  (mac_ovf)
  );

  // Load: window data is conjugated, the tap value already is
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ld_ctl_q <= '0;
    else ld_ctl_q <= load_q.ctl;
  end

  always_ff @(posedge clk_i) begin
    ld_data_q <= load_q.ctl.tap ? load_q.tap_value : cfp_conj(dwin_i);
    if (load_q.ctl.valid && load_q.ctl.rho) rho_q <= dwin_i.re;
  end

  // Write ports, shared by the load and the write-back
  always_comb begin
    col_we    = 1'b0;
    col_waddr = wb_q.col_addr;
    col_wdata = mac_r;
    if (ld_ctl_q.valid && ld_ctl_q.to_col) begin
      col_we    = 1'b1;
      col_waddr = COL_ADDR_W'(ld_ctl_q.addr);
      col_wdata = ld_data_q;
    end else if (wb_q.valid && wb_q.to_col) begin
      col_we = 1'b1;
    end

    mat_we    = 1'b0;
    mat_waddr = wb_q.mat_addr;
    mat_wdata = mac_r;
    if (ld_ctl_q.valid && ld_ctl_q.to_mat) begin
      mat_we    = 1'b1;
      mat_waddr = ld_ctl_q.addr;
      mat_wdata = ld_data_q;
    end else if (wb_q.valid && wb_q.to_mat) begin
      mat_we = 1'b1;
    end
  end

  // Pivot check, exact comparisons through the order-preserving key. The
  // pivot is registered before the check, and the group puts sigma2 in its
  // place, because neither the source mux nor the replacement fits in the
  // cycle of the comparison.
  assign pivot_load = ld_ctl_q.valid && ld_ctl_q.pivot;
  assign pivot_in = pivot_load ? ld_data_q.re : mac_r.re;
  assign clamp_event = pivot_event_q && (fp_key(pivot_raw_q) < ref_q.half_key);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) pivot_event_q <= 1'b0;
    else pivot_event_q <= pivot_load || (wb_q.valid && wb_q.pivot);
  end

  always_ff @(posedge clk_i) begin
    pivot_raw_q <= pivot_in;
    if (pivot_event_q) begin
      pivot_q <= pivot_raw_q;
      below_q <= fp_key(pivot_raw_q) < ref_q.sigma2_key;
    end
    if (r_valid_i) r_q <= r_i;
  end

  assign pivot_o = pivot_q;
  assign below_o = below_q;

  // Flags of the batch. The clamp flag is complete when the last step
  // issues, the overflow flag with the last write-back.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clamp_acc_q <= 1'b0;
      ovf_acc_q   <= 1'b0;
    end else begin
      if (issue_q.valid && issue_q.capture) clamp_acc_q <= 1'b0;
      else if (clamp_event) clamp_acc_q <= 1'b1;

      if (wb_q.valid && wb_q.res_g) ovf_acc_q <= 1'b0;
      else if ((mac_valid && mac_ovf) || (r_valid_i && r_ovf_i)) ovf_acc_q <= 1'b1;
    end
  end

  // Results
  always_ff @(posedge clk_i) begin
    if (issue_q.valid && issue_q.capture) begin
      res_q.rho   <= rho_q;
      res_q.clamp <= clamp_acc_q;
    end
    if (wb_q.valid && wb_q.res_q) res_q.q <= fp_neg(mac_r.re);
    if (wb_q.valid && wb_q.res_g) begin
      res_q.g   <= '{re: fp_neg(mac_r.re), im: mac_r.im};
      res_q.ovf <= ovf_acc_q || mac_ovf;
    end
  end

  assign res_o = res_q;

  // Checks
  `FBK_ASSERT(a_col_port_once, !(ld_ctl_q.valid && ld_ctl_q.to_col && wb_q.valid && wb_q.to_col))
  `FBK_ASSERT(a_mat_port_once, !(ld_ctl_q.valid && ld_ctl_q.to_mat && wb_q.valid && wb_q.to_mat))
  `FBK_ASSERT(a_one_pivot, !(pivot_load && wb_q.valid && wb_q.pivot))
  `FBK_ASSERT(a_wb_with_result, wb_q.valid == mac_valid)
  `FBK_ASSERT(a_no_clamp_at_capture, issue_q.valid && issue_q.capture |-> !clamp_event)
  `FBK_ASSERT(a_no_ovf_at_capture, wb_q.valid && wb_q.res_g |-> !(r_valid_i && r_ovf_i))

endmodule
