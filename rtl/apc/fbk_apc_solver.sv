// Bordered LDL^H solver of the adaptive engine: 32 lanes in lockstep, each
// solving one cell of a batch. The sequencer loads every lane's matrix from
// the D window and issues the elimination; its streams reach the lanes
// through one register copy per reciprocal group, so no root flop drives
// more than a handful of loads. Results are copied into registers at the end
// of the elimination and leave lane by lane while the next batch loads.
`include "fbk_assert.svh"

module fbk_apc_solver
  import fbk_apc_pkg::*;
  import fbk_apc_solver_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input apc_set_t  [1:0] set_i,
    input apc_taps_t [1:0] taps_i,

    input  logic       cmd_valid_i,
    output logic       cmd_ready_o,
    input  solve_cmd_t cmd_i,

    input  logic [           1:0] dwin_full_i,
    output logic [           1:0] dwin_release_o,
    output logic                  dwin_rd_o,
    output logic                  dwin_slot_o,
    output logic [DWIN_ROW_W-1:0] dwin_row_o,
    output logic [     TAP_W-1:0] dwin_off_o,
    input  cfp_t [     LANES-1:0] dwin_data_i,

    output logic       res_valid_o,
    input  logic       res_ready_i,
    output solve_res_t res_o,

    output logic idle_o
);

  // Unit reset stage
  logic rst_n;

  fbk_rst_sync #(
      .STAGES(1)
  ) u_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // Window data must arrive with the load operation at the lanes
  if (DWIN_RD_LAT != FANOUT_LAT) begin : g_dwin_lat_check
    $error("fbk_apc_solver: window read latency differs from the fan-out latency");
  end

  localparam int unsigned OPEN_W = 2;

  // Root streams
  lane_issue_t                issue;
  lane_cread_t                cread;
  lane_wb_t                   wb;
  load_t                      load;
  pivot_ref_t                 pivot_ref;
  logic                       out_pending;
  logic                       reserve;
  apc_tag_t                   reserve_tag;
  logic        [    LANE_W:0] reserve_lanes;
  logic                       done;
  logic        [FANOUT_LAT:0] avail_q;

  // Group copies
  lane_issue_t                issue_copy_q  [GROUPS];
  lane_cread_t                cread_copy_q  [GROUPS];
  lane_wb_t                   wb_copy_q     [GROUPS];
  load_t                      load_copy_q   [GROUPS];
  pivot_ref_t                 ref_copy_q    [GROUPS];

  // Lanes and groups
  fp_t         [   LANES-1:0] pivot;
  logic        [   LANES-1:0] below;
  logic        [   LANES-1:0] r_valid;
  fp_t         [  GROUPS-1:0] r;
  logic        [  GROUPS-1:0] r_ovf;
  lane_res_t   [   LANES-1:0] lane_res;

  // Batches accepted and not yet out
  logic        [  OPEN_W-1:0] open_q;
  logic                       cmd_take;
  logic                       res_last_take;

  fbk_apc_solver_seq u_seq (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .set_i          (set_i),
      .taps_i         (taps_i),
      .cmd_valid_i    (cmd_valid_i),
      .cmd_ready_o    (cmd_ready_o),
      .cmd_i          (cmd_i),
      .dwin_full_i    (dwin_full_i),
      .dwin_release_o (dwin_release_o),
      .dwin_rd_o      (dwin_rd_o),
      .dwin_slot_o    (dwin_slot_o),
      .dwin_row_o     (dwin_row_o),
      .dwin_off_o     (dwin_off_o),
      .out_pending_i  (out_pending),
      .reserve_o      (reserve),
      .reserve_tag_o  (reserve_tag),
      .reserve_lanes_o(reserve_lanes),
      .done_o         (done),
      .issue_o        (issue),
      .cread_o        (cread),
      .wb_o           (wb),
      .load_o         (load),
      .ref_o          (pivot_ref)
  );

  // Fan-out copies. keep stops synthesis from merging them back into the
  // root registers.
  (* keep *)
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned g = 0; g < GROUPS; g++) begin
        issue_copy_q[g] <= '0;
        cread_copy_q[g] <= '0;
        wb_copy_q[g]    <= '0;
        load_copy_q[g]  <= '0;
        ref_copy_q[g]   <= '0;
      end
    end else begin
      for (int unsigned g = 0; g < GROUPS; g++) begin
        issue_copy_q[g] <= issue;
        cread_copy_q[g] <= cread;
        wb_copy_q[g]    <= wb;
        load_copy_q[g]  <= load;
        ref_copy_q[g]   <= pivot_ref;
      end
    end
  end

  for (genvar g = 0; g < GROUPS; g++) begin : g_groups

    fbk_apc_solver_recip u_recip (
        .clk_i       (clk_i),
        .rst_ni      (rst_n),
        .load_pivot_i(load_copy_q[g].ctl.valid && load_copy_q[g].ctl.pivot),
        .wb_pivot_i  (wb_copy_q[g].valid && wb_copy_q[g].pivot),
        .sigma2_i    (ref_copy_q[g].sigma2),
        .pivot_i     (pivot[g*GROUP+:GROUP]),
        .below_i     (below[g*GROUP+:GROUP]),
        .r_valid_o   (r_valid[g*GROUP+:GROUP]),
        .r_o         (r[g]),
        .r_ovf_o     (r_ovf[g])
    );

    for (genvar m = 0; m < GROUP; m++) begin : g_lanes
      localparam int unsigned P = g * GROUP + m;

      fbk_apc_solver_lane u_lane (
          .clk_i    (clk_i),
          .rst_ni   (rst_n),
          .issue_i  (issue_copy_q[g]),
          .cread_i  (cread_copy_q[g]),
          .wb_i     (wb_copy_q[g]),
          .load_i   (load_copy_q[g]),
          .ref_i    (ref_copy_q[g]),
          .dwin_i   (dwin_data_i[P]),
          .pivot_o  (pivot[P]),
          .below_o  (below[P]),
          .r_valid_i(r_valid[P]),
          .r_i      (r[g]),
          .r_ovf_i  (r_ovf[g]),
          .res_o    (lane_res[P])
      );
    end
  end

  // Lane result registers are complete one cycle after the last write-back
  // reaches the lanes
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) avail_q <= '0;
    else avail_q <= {avail_q[FANOUT_LAT-1:0], done};
  end

  fbk_apc_solver_out u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .reserve_i  (reserve),
      .tag_i      (reserve_tag),
      .lanes_i    (reserve_lanes),
      .avail_i    (avail_q[FANOUT_LAT]),
      .lane_res_i (lane_res),
      .pending_o  (out_pending),
      .res_valid_o(res_valid_o),
      .res_ready_i(res_ready_i),
      .res_o      (res_o)
  );

  // Idle
  assign cmd_take = cmd_valid_i && cmd_ready_o;
  assign res_last_take = res_valid_o && res_ready_i && res_o.last;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) open_q <= '0;
    else open_q <= open_q + OPEN_W'(cmd_take) - OPEN_W'(res_last_take);
  end

  assign idle_o = open_q == '0;

  `FBK_ASSERT(a_open_bound, open_q <= OPEN_W'(2))
  `FBK_ASSERT_KNOWN(a_idle_known, idle_o)
  `FBK_COVER(c_masked_batch, cmd_take && 32'(cmd_i.lanes) < LANES)
  `FBK_COVER(c_clamp, res_valid_o && res_o.clamp)
  `FBK_COVER(c_saturation, res_valid_o && res_o.ovf)
  `FBK_COVER(c_out_stall, res_valid_o && !res_ready_i)

endmodule
