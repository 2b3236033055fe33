// AXI4 write slave of the table port. It takes one burst at a time, decides at
// AW whether the burst is accepted or refused, and splits every accepted beat
// into per-entry writes to the shadow slot (two replica samples or four gain
// entries, one per cycle). It also keeps the contiguous loaded length of each
// slot's replica and gain table.
module fbk_tbl_port
  import fbk_pkg::*;
(
    input  logic                           clk_i,
    // AWREADY is gated by the synchronized reset, so it is low in reset and
    // can be high in the first cycle after it
    input  logic                           rst_ni,
    // AXI4 write
    input  logic        [             3:0] s_axi_awid_i,
    input  logic        [            31:0] s_axi_awaddr_i,
    input  logic        [             7:0] s_axi_awlen_i,
    input  logic        [             2:0] s_axi_awsize_i,
    input  logic        [             1:0] s_axi_awburst_i,
    input  logic                           s_axi_awvalid_i,
    output logic                           s_axi_awready_o,
    input  logic        [            63:0] s_axi_wdata_i,
    input  logic        [             7:0] s_axi_wstrb_i,
    input  logic                           s_axi_wlast_i,
    input  logic                           s_axi_wvalid_i,
    output logic                           s_axi_wready_o,
    output logic        [             3:0] s_axi_bid_o,
    output logic        [             1:0] s_axi_bresp_o,
    output logic                           s_axi_bvalid_o,
    input  logic                           s_axi_bready_i,
    // Scheduler
    input  slot_state_e                    slot_state_i   [2],
    input  logic                           shadow_slot_i,
    input  logic                           tbl_hold_i,
    output logic                           tbl_busy_o,
    output logic                           tbl_refused_o,
    output logic                           tbl_wlast_err_o,
    output logic        [       IDX_W-1:0] loaded_len_o   [2],
    output logic        [       IDX_W-1:0] gain_len_o     [2],
    // Entry writes
    output logic                           wr_en_o,
    output logic                           wr_slot_o,
    output logic                           wr_gain_o,
    output logic        [INV_MAX_LOG2-1:0] wr_addr_o,
    output logic        [            31:0] wr_data_o
);

  `include "fbk_assert.svh"

  localparam int unsigned BEAT_W = INV_MAX_LOG2 - 1;
  localparam logic [BEAT_W-1:0] REP_LAST_BEAT = '1;
  localparam logic [BEAT_W-1:0] GAIN_LAST_BEAT = BEAT_W'((GAIN_MAX_N / 4) - 1);
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [2:0] SIZE_64 = 3'd3;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam int unsigned B_DEPTH = 2;

  // Burst state
  logic burst_q;
  logic drop_q;
  logic tail_q;
  logic err_q;
  logic [3:0] id_q;
  logic slot_q;
  logic gain_q;
  logic [BEAT_W-1:0] beat_q;
  logic [7:0] left_q;
  logic [IDX_W-1:0] start_q;
  logic [IDX_W-1:0] end_q;

  // Entry splitter
  logic [63:0] hold_q;
  logic [2:0] pend_q;
  logic [1:0] lane_q;
  logic lane_slot_q;
  logic lane_gain_q;
  logic [BEAT_W-1:0] lane_beat_q;
  logic wr_en_q;
  logic wr_slot_q;
  logic wr_gain_q;
  logic [INV_MAX_LOG2-1:0] wr_addr_q;
  logic [31:0] wr_data_q;

  logic [IDX_W-1:0] rep_len_q[2];
  logic [IDX_W-1:0] gain_len_q[2];
  slot_state_e state_q[2];

  logic refused_q;
  logic wlast_err_q;

  // AW checks
  logic aw_fire;
  logic aw_gain;
  logic [BEAT_W-1:0] aw_beat;
  logic [BEAT_W:0] aw_last_beat;
  logic aw_ok;

  logic b_full;
  logic b_empty;
  logic [$clog2(B_DEPTH+1)-1:0] b_level;
  logic [5:0] b_rdata;
  logic b_push;
  logic [1:0] b_resp;

  assign aw_gain = s_axi_awaddr_i[TBL_SEL_BIT];
  assign aw_beat = aw_gain ? BEAT_W'(s_axi_awaddr_i[TBL_SEL_BIT-3:3] & GAIN_LAST_BEAT)
                           : s_axi_awaddr_i[TBL_SEL_BIT-1:3];
  assign aw_last_beat = (BEAT_W + 1)'(s_axi_awaddr_i[TBL_SEL_BIT-1:3]) + (BEAT_W + 1)'(s_axi_awlen_i);
  assign aw_ok = (slot_state_i[shadow_slot_i] == SLOT_FREE) &&
      (s_axi_awaddr_i[31:TBL_ADDR_W] == '0) && (s_axi_awsize_i == SIZE_64) &&
      (s_axi_awburst_i == BURST_INCR) && (s_axi_awaddr_i[2:0] == '0) &&
      (aw_last_beat <= (BEAT_W + 1)'(aw_gain ? GAIN_LAST_BEAT : REP_LAST_BEAT));

  // One burst at a time, and room for its response
  assign s_axi_awready_o = rst_ni && !burst_q && !tbl_hold_i && !b_full;
  assign aw_fire = s_axi_awvalid_i && s_axi_awready_o;

  // W beats
  logic w_fire;
  logic w_expect_last;
  logic w_early;
  logic w_late;
  logic w_end;
  logic w_write;

  assign s_axi_wready_o = burst_q && (pend_q <= 3'd1);
  assign w_fire = s_axi_wvalid_i && s_axi_wready_o;
  assign w_expect_last = (left_q == '0);
  assign w_early = !tail_q && s_axi_wlast_i && !w_expect_last;
  assign w_late = !tail_q && !s_axi_wlast_i && w_expect_last;
  assign w_end = w_fire && s_axi_wlast_i;
  assign w_write = w_fire && !drop_q && !tail_q && !w_early && !w_late && (s_axi_wstrb_i == '1);

  assign b_push = w_end;
  assign b_resp = (drop_q || err_q || tail_q || w_early || (s_axi_wstrb_i != '1)) ? RESP_SLVERR
                                                                                 : RESP_OKAY;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_q <= 1'b0;
      drop_q <= 1'b0;
      tail_q <= 1'b0;
      err_q <= 1'b0;
      id_q <= '0;
      slot_q <= 1'b0;
      gain_q <= 1'b0;
      beat_q <= '0;
      left_q <= '0;
      start_q <= '0;
      end_q <= '0;
    end else begin
      if (aw_fire) begin
        burst_q <= 1'b1;
        drop_q <= !aw_ok;
        tail_q <= 1'b0;
        err_q <= 1'b0;
        id_q <= s_axi_awid_i;
        slot_q <= shadow_slot_i;
        gain_q <= aw_gain;
        beat_q <= aw_beat;
        left_q <= s_axi_awlen_i;
        if (aw_gain) begin
          start_q <= IDX_W'(aw_beat) << 2;
          end_q   <= (IDX_W'(aw_beat) + IDX_W'(s_axi_awlen_i) + IDX_W'(1)) << 2;
        end else begin
          start_q <= IDX_W'(aw_beat) << 1;
          end_q   <= (IDX_W'(aw_beat) + IDX_W'(s_axi_awlen_i) + IDX_W'(1)) << 1;
        end
      end else if (w_fire) begin
        beat_q <= beat_q + BEAT_W'(1);
        left_q <= left_q - 8'd1;
        if (s_axi_wstrb_i != '1) err_q <= 1'b1;
        if (w_late) tail_q <= 1'b1;
        if (w_end) burst_q <= 1'b0;
      end
    end
  end

  // Beat split into entries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q <= '0;
      lane_q <= '0;
      lane_slot_q <= 1'b0;
      lane_gain_q <= 1'b0;
      lane_beat_q <= '0;
    end else if (w_write) begin
      pend_q <= gain_q ? 3'd4 : 3'd2;
      lane_q <= '0;
      lane_slot_q <= slot_q;
      lane_gain_q <= gain_q;
      lane_beat_q <= beat_q;
    end else if (pend_q != '0) begin
      pend_q <= pend_q - 3'd1;
      lane_q <= lane_q + 2'd1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_write) hold_q <= s_axi_wdata_i;
  end

  // Entry write register. The outputs fan out to the write ports of every
  // replica and gain macro, so the lane select stays on this side of it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_en_q   <= 1'b0;
      wr_slot_q <= 1'b0;
      wr_gain_q <= 1'b0;
      wr_addr_q <= '0;
    end else begin
      wr_en_q <= pend_q != '0;
      wr_slot_q <= lane_slot_q;
      wr_gain_q <= lane_gain_q;
      wr_addr_q <= lane_gain_q ? INV_MAX_LOG2'({lane_beat_q, lane_q})
                               : INV_MAX_LOG2'({lane_beat_q, lane_q[0]});
    end
  end

  always_ff @(posedge clk_i) begin
    wr_data_q <= lane_gain_q ? 32'(hold_q[16*lane_q+:16]) : hold_q[32*lane_q[0]+:32];
  end

  assign wr_en_o   = wr_en_q;
  assign wr_slot_o = wr_slot_q;
  assign wr_gain_o = wr_gain_q;
  assign wr_addr_o = wr_addr_q;
  assign wr_data_o = wr_data_q;

  // Responses
  fbk_fifo #(
      .WIDTH(6),
      .DEPTH(B_DEPTH)
  ) u_bfifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (b_push),
      .wdata_i({id_q, b_resp}),
      .pop_i  (s_axi_bvalid_o && s_axi_bready_i),
      .rdata_o(b_rdata),
      .empty_o(b_empty),
      .full_o (b_full),
      .level_o(b_level)
  );

  assign s_axi_bvalid_o = !b_empty;
  assign s_axi_bid_o = b_rdata[5:2];
  assign s_axi_bresp_o = b_rdata[1:0];

  // Events, registered
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refused_q   <= 1'b0;
      wlast_err_q <= 1'b0;
    end else begin
      refused_q   <= b_push && (b_resp == RESP_SLVERR);
      wlast_err_q <= w_fire && (w_early || w_late);
    end
  end

  assign tbl_refused_o = refused_q;
  assign tbl_wlast_err_o = wlast_err_q;
  assign tbl_busy_o = burst_q || !b_empty || (pend_q != '0) || wr_en_q;

  // Loaded lengths. A slot that turns FREE starts from zero, and a WLAST error
  // of an accepted burst clears both tables of its slot.
  for (genvar s = 0; s < 2; s++) begin : g_len
    logic freed;
    logic extend;
    logic wlast_clear;

    assign freed = (slot_state_i[s] == SLOT_FREE) && (state_q[s] != SLOT_FREE);
    assign wlast_clear = w_fire && !drop_q && (slot_q == 1'(s)) && (w_early || w_late);
    assign extend = b_push && (b_resp == RESP_OKAY) && (slot_q == 1'(s));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        state_q[s] <= SLOT_FREE;
        rep_len_q[s] <= '0;
        gain_len_q[s] <= '0;
      end else begin
        state_q[s] <= slot_state_i[s];
        if (freed || wlast_clear) begin
          rep_len_q[s]  <= '0;
          gain_len_q[s] <= '0;
        end else if (extend && !gain_q) begin
          if (start_q <= rep_len_q[s] && end_q > rep_len_q[s]) rep_len_q[s] <= end_q;
        end else if (extend && gain_q) begin
          if (start_q <= gain_len_q[s] && end_q > gain_len_q[s]) gain_len_q[s] <= end_q;
        end
      end
    end

    assign loaded_len_o[s] = rep_len_q[s];
    assign gain_len_o[s]   = gain_len_q[s];

    `FBK_ASSERT(a_len_max, rep_len_q[s] <= IDX_W'(INV_MAX_N) && gain_len_q[s] <= IDX_W'(GAIN_MAX_N))
  end

  // Assertions
  `FBK_ASSERT_HOLD(a_aw_hold, s_axi_awvalid_i, s_axi_awready_o, {
                   s_axi_awid_i, s_axi_awaddr_i, s_axi_awlen_i, s_axi_awsize_i, s_axi_awburst_i})
  `FBK_ASSERT_HOLD(a_w_hold, s_axi_wvalid_i, s_axi_wready_o, {s_axi_wdata_i, s_axi_wstrb_i,
                                                              s_axi_wlast_i})
  `FBK_ASSERT_HOLD(a_b_hold, s_axi_bvalid_o, s_axi_bready_i, {s_axi_bid_o, s_axi_bresp_o})
  `FBK_ASSERT(a_no_aw_on_hold, tbl_hold_i |-> !s_axi_awready_o)
  `FBK_ASSERT(a_w_after_aw, s_axi_wready_o |-> burst_q)
  `FBK_ASSERT(a_b_room, b_push |-> !b_full)
  `FBK_ASSERT(a_b_level, 32'(b_level) <= B_DEPTH)
  `FBK_ASSERT(a_write_free, wr_en_o |-> slot_state_i[wr_slot_o] == SLOT_FREE)
  `FBK_ASSERT(a_write_range, wr_en_o && wr_gain_o |-> 32'(wr_addr_o) < GAIN_MAX_N)
  `FBK_ASSERT(a_busy_b, s_axi_bvalid_o |-> tbl_busy_o)
  `FBK_ASSERT_KNOWN(a_known, {s_axi_awready_o, s_axi_wready_o, s_axi_bvalid_o, wr_en_o, tbl_busy_o})
  `FBK_COVER(c_refused, b_push && drop_q)
  `FBK_COVER(c_early, w_fire && w_early)
  `FBK_COVER(c_late, w_fire && w_late)
  `FBK_COVER(c_strobe, w_fire && !drop_q && s_axi_wstrb_i != '1)

`ifdef FBK_ASSERTIONS_ON
  // One B per accepted or refused burst, in AW order
  logic [3:0] aw_ids_q[16];
  int unsigned aw_count_q;
  int unsigned b_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_count_q <= 0;
      b_count_q  <= 0;
    end else begin
      if (aw_fire) begin
        aw_ids_q[aw_count_q%16] <= s_axi_awid_i;
        aw_count_q <= aw_count_q + 1;
      end
      if (s_axi_bvalid_o && s_axi_bready_i) b_count_q <= b_count_q + 1;
    end
  end

  `FBK_ASSERT(a_b_after_aw, s_axi_bvalid_o |-> b_count_q < aw_count_q)
  `FBK_ASSERT(a_b_in_order, s_axi_bvalid_o |-> s_axi_bid_o == aw_ids_q[b_count_q%16])
  `FBK_ASSERT(a_outstanding_bound, aw_count_q - b_count_q <= 16)
`endif

endmodule
