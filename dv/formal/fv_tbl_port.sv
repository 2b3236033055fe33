// Formal wrapper of fbk_tbl_port: AXI write ordering and the hold
module fv_tbl_port
  import fbk_pkg::*;
(
    input logic        clk_i,
    input logic [ 3:0] awid_i,
    input logic [31:0] awaddr_i,
    input logic [ 7:0] awlen_i,
    input logic [ 2:0] awsize_i,
    input logic [ 1:0] awburst_i,
    input logic        awvalid_i,
    input logic [63:0] wdata_i,
    input logic [ 7:0] wstrb_i,
    input logic        wlast_i,
    input logic        wvalid_i,
    input logic        bready_i,
    input logic [ 2:0] slot0_i,
    input logic [ 2:0] slot1_i,
    input logic        shadow_slot_i,
    input logic        tbl_hold_i
);

  logic started_q = 1'b0;
  logic rst_ni;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_ni = started_q;

  logic awready;
  logic wready;
  logic [3:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  slot_state_e slot_state[2];
  logic busy;
  logic refused;
  logic wlast_err;
  logic [IDX_W-1:0] loaded_len[2];
  logic [IDX_W-1:0] gain_len[2];
  logic wr_en;
  logic wr_slot;
  logic wr_gain;
  logic [INV_MAX_LOG2-1:0] wr_addr;
  logic [31:0] wr_data;

  assign slot_state[0] = slot_state_e'(slot0_i);
  assign slot_state[1] = slot_state_e'(slot1_i);

  fbk_tbl_port u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .s_axi_awid_i   (awid_i),
      .s_axi_awaddr_i (awaddr_i),
      .s_axi_awlen_i  (awlen_i),
      .s_axi_awsize_i (awsize_i),
      .s_axi_awburst_i(awburst_i),
      .s_axi_awvalid_i(awvalid_i),
      .s_axi_awready_o(awready),
      .s_axi_wdata_i  (wdata_i),
      .s_axi_wstrb_i  (wstrb_i),
      .s_axi_wlast_i  (wlast_i),
      .s_axi_wvalid_i (wvalid_i),
      .s_axi_wready_o (wready),
      .s_axi_bid_o    (bid),
      .s_axi_bresp_o  (bresp),
      .s_axi_bvalid_o (bvalid),
      .s_axi_bready_i (bready_i),
      .slot_state_i   (slot_state),
      .shadow_slot_i  (shadow_slot_i),
      .tbl_hold_i     (tbl_hold_i),
      .tbl_busy_o     (busy),
      .tbl_refused_o  (refused),
      .tbl_wlast_err_o(wlast_err),
      .loaded_len_o   (loaded_len),
      .gain_len_o     (gain_len),
      .wr_en_o        (wr_en),
      .wr_slot_o      (wr_slot),
      .wr_gain_o      (wr_gain),
      .wr_addr_o      (wr_addr),
      .wr_data_o      (wr_data)
  );

  logic aw_fire;
  logic w_fire;
  logic w_end;
  logic b_fire;

  assign aw_fire = awvalid_i && awready;
  assign w_fire  = wvalid_i && wready;
  assign w_end   = w_fire && wlast_i;
  assign b_fire  = bvalid && bready_i;

  // AXI master rules: a valid request holds with its payload until taken
  logic aw_wait_q;
  logic w_wait_q;
  logic [48:0] aw_prev_q;
  logic [72:0] w_prev_q;

  always_ff @(posedge clk_i) begin
    aw_wait_q <= rst_ni && awvalid_i && !awready;
    w_wait_q  <= rst_ni && wvalid_i && !wready;
    aw_prev_q <= {awid_i, awaddr_i, awlen_i, awsize_i, awburst_i};
    w_prev_q  <= {wdata_i, wstrb_i, wlast_i};
  end

  always_comb begin
    assume (slot0_i <= 3'(SLOT_RETIRED) && slot1_i <= 3'(SLOT_RETIRED));
    if (rst_ni && aw_wait_q) begin
      assume (awvalid_i);
      assume ({awid_i, awaddr_i, awlen_i, awsize_i, awburst_i} == aw_prev_q);
    end
    if (rst_ni && w_wait_q) begin
      assume (wvalid_i);
      assume ({wdata_i, wstrb_i, wlast_i} == w_prev_q);
    end
  end

  // Bursts seen at the ports: the open one and the responses owed, by ID in
  // AW order
  logic open_q;
  logic [3:0] open_id_q;
  logic [1:0] owed_q;
  logic [3:0] owed_id_q[2];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      owed_q <= '0;
    end else begin
      if (aw_fire) begin
        open_q    <= 1'b1;
        open_id_q <= awid_i;
      end else if (w_end) begin
        open_q <= 1'b0;
      end

      owed_q <= owed_q + 2'(w_end) - 2'(b_fire);
      if (b_fire) owed_id_q[0] <= owed_id_q[1];
      if (w_end) owed_id_q[2'(owed_q)-2'(b_fire)] <= open_id_q;
    end
  end

  always_comb begin
    if (rst_ni) begin
      a_hold_no_aw : assert (!tbl_hold_i || !awready);
      a_w_after_aw : assert (!wready || open_q);
      a_aw_one : assert (!aw_fire || !open_q);
      a_b_owed : assert (bvalid == (owed_q != '0));
      a_b_bound : assert (owed_q <= 2'd2);
      a_b_order : assert (!bvalid || (bid == owed_id_q[0]));
    end
  end

  // Helper invariants linking the port view to the unit
  always_comb begin
    if (rst_ni) begin
      a_open_room : assert (!open_q || owed_q < 2'd2);
      a_open_burst : assert (u_dut.burst_q == open_q);
      a_open_id : assert (!open_q || (u_dut.id_q == open_id_q));
      a_owed_level : assert (u_dut.b_level == owed_q);
      a_owed_head : assert (owed_q == '0 || u_dut.u_bfifo.g_flops.mem_q[u_dut.u_bfifo.rd_ptr_q][5:2]
                            == owed_id_q[0]);
      a_owed_next : assert (owed_q != 2'd2 || u_dut.u_bfifo.g_flops.mem_q[!u_dut.u_bfifo.rd_ptr_q][5:2]
                            == owed_id_q[1]);
      a_owed_ptr : assert (u_dut.u_bfifo.wr_ptr_q == (u_dut.u_bfifo.rd_ptr_q ^ owed_q[0]));
    end
  end

  // Scheduler rule: a slot leaves FREE only on an accepted waveform commit,
  // which holds the port and waits until the port is idle
  logic hold_prev_q;
  logic busy_prev_q;

  always_ff @(posedge clk_i) begin
    hold_prev_q <= tbl_hold_i;
    busy_prev_q <= busy;
  end

  for (genvar s = 0; s < 2; s++) begin : g_slot_rule
    always_comb begin
      if (rst_ni && u_dut.state_q[s] == SLOT_FREE && slot_state[s] != SLOT_FREE) begin
        assume (hold_prev_q && !busy_prev_q);
      end
    end
  end

  // Table writes reach only a FREE slot, so never one that records read
  always_comb begin
    if (rst_ni) begin
      a_write_free : assert (!wr_en || slot_state[wr_slot] == SLOT_FREE);
      a_burst_free : assert (!(u_dut.burst_q && !u_dut.drop_q) || slot_state[u_dut.slot_q] == SLOT_FREE);
      a_lane_free : assert (u_dut.pend_q == '0 || slot_state[u_dut.lane_slot_q] == SLOT_FREE);
    end
  end

  // Reached: two responses owed, then taken in order
  always_comb begin
    if (rst_ni) c_two_owed : cover (owed_q == 2'd2 && b_fire);
  end

endmodule
