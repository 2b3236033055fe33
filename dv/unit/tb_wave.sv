// Unit testbench of the waveform unit: ABORT swept across wf_start and the end of the waveform frame,
// and the spectrum shift and exponent of undisturbed computations
module tb;
  import fbk_pkg::*;

  localparam int unsigned NFFT_LOG2 = 8;
  localparam int unsigned SIZE = 1 << NFFT_LOG2;
  localparam int unsigned L_U = 40;
  localparam int unsigned START_DELAY = 5;
  localparam int unsigned FRAME_DELAY = 20;

  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = ~clk;

  // Table port
  logic [3:0] awid = '0;
  logic [31:0] awaddr = '0;
  logic [7:0] awlen = '0;
  logic awvalid = 1'b0;
  logic awready;
  logic [63:0] wdata = '0;
  logic wlast = 1'b0;
  logic wvalid = 1'b0;
  logic wready;
  logic [3:0] bid;
  logic [1:0] bresp;
  logic bvalid;

  // Scheduler side
  slot_state_e slot_state[2];
  logic tbl_busy;
  logic tbl_refused;
  logic tbl_wlast_err;
  logic [IDX_W-1:0] loaded_len[2];
  logic [IDX_W-1:0] gain_len[2];
  logic wc_start = 1'b0;
  logic wc_abort = 1'b0;
  wavecfg_t wc_cfg;
  logic wc_done;
  cause_e wc_result;
  slot_info_t slot_info[2];

  // Multiplier and inverse side
  logic wf_req;
  logic wf_slot;
  logic [PEAK_W-1:0] wf_pb;
  logic [L1_W-1:0] wf_sb;
  logic wf_start = 1'b0;
  logic adv = 1'b1;
  logic inv_valid = 1'b0;
  logic inv_sof = 1'b0;
  logic inv_eof = 1'b0;
  cpx_inv_t inv_data = '0;
  inv_frame_t inv_frame = '0;
  fold_t fold_rd_data;
  logic [GAIN_W-1:0] gain_rd_data;
  cpx_inv_t rep_rd_data;

  int passed = 0;
  int failed = 0;
  int aborted_runs = 0;
  int finished_runs = 0;

  fbk_wave dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .s_axi_awid_i   (awid),
      .s_axi_awaddr_i (awaddr),
      .s_axi_awlen_i  (awlen),
      .s_axi_awsize_i (3'd3),
      .s_axi_awburst_i(2'b01),
      .s_axi_awvalid_i(awvalid),
      .s_axi_awready_o(awready),
      .s_axi_wdata_i  (wdata),
      .s_axi_wstrb_i  (8'hFF),
      .s_axi_wlast_i  (wlast),
      .s_axi_wvalid_i (wvalid),
      .s_axi_wready_o (wready),
      .s_axi_bid_o    (bid),
      .s_axi_bresp_o  (bresp),
      .s_axi_bvalid_o (bvalid),
      .s_axi_bready_i (1'b1),
      .slot_state_i   (slot_state),
      .shadow_slot_i  (1'b0),
      .tbl_hold_i     (1'b0),
      .tbl_busy_o     (tbl_busy),
      .tbl_refused_o  (tbl_refused),
      .tbl_wlast_err_o(tbl_wlast_err),
      .loaded_len_o   (loaded_len),
      .gain_len_o     (gain_len),
      .wc_start_i     (wc_start),
      .wc_abort_i     (wc_abort),
      .wc_cfg_i       (wc_cfg),
      .wc_done_o      (wc_done),
      .wc_result_o    (wc_result),
      .slot_info_o    (slot_info),
      .fold_rd_en_i   (1'b0),
      .fold_rd_slot_i (1'b0),
      .fold_rd_addr_i ('0),
      .fold_rd_data_o (fold_rd_data),
      .gain_rd_en_i   (1'b0),
      .gain_rd_slot_i (1'b0),
      .gain_rd_addr_i ('0),
      .gain_rd_data_o (gain_rd_data),
      .rep_rd_en_i    (1'b0),
      .rep_rd_slot_i  (1'b0),
      .rep_rd_addr_i  ('0),
      .rep_rd_data_o  (rep_rd_data),
      .wf_req_o       (wf_req),
      .wf_slot_o      (wf_slot),
      .wf_pb_o        (wf_pb),
      .wf_sb_o        (wf_sb),
      .wf_start_i     (wf_start),
      .adv_i          (adv),
      .inv_valid_i    (inv_valid),
      .inv_sof_i      (inv_sof),
      .inv_eof_i      (inv_eof),
      .inv_data_i     (inv_data),
      .inv_frame_i    (inv_frame)
  );

  function automatic int bitlen(longint unsigned x);
    int n = 0;
    while (x != 0) begin
      n++;
      x >>= 1;
    end
    return n;
  endfunction

  task automatic check(bit ok, string what);
    if (ok) passed++;
    else begin
      failed++;
      $error("%s", what);
    end
  endtask

  // One replica burst of L_U samples from sample 0
  task automatic load_replica();
    bit taken;
    @(negedge clk);
    awaddr = '0;
    awlen = 8'((L_U + 1) / 2 - 1);
    awvalid = 1'b1;
    taken = 1'b0;
    while (!taken) begin
      taken = awready;
      @(negedge clk);
    end
    awvalid = 1'b0;
    for (int b = 0; b < (L_U + 1) / 2; b++) begin
      wdata = {16'($urandom), 16'($urandom), 16'($urandom), 16'($urandom)};
      wlast = (b == (L_U + 1) / 2 - 1);
      wvalid = 1'b1;
      taken = 1'b0;
      while (!taken) begin
        taken = wready;
        @(negedge clk);
      end
    end
    wvalid = 1'b0;
    wlast = 1'b0;
    while (tbl_busy) @(negedge clk);
    check(loaded_len[0] >= L_U, $sformatf("replica loaded to %0d", loaded_len[0]));
  endtask

  // Scheduler stand-in for slot 0
  logic free_slot = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) slot_state[0] <= SLOT_FREE;
    else if (free_slot) slot_state[0] <= SLOT_FREE;
    else if (wc_start) slot_state[0] <= SLOT_COMPUTING;
    else if (wc_done) slot_state[0] <= (wc_result == CAUSE_NONE) ? SLOT_READY : SLOT_FREE;
  end
  assign slot_state[1] = SLOT_FREE;

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Waveform frame of random words with a chosen peak magnitude
  int unsigned peak_log2;

  task automatic send_frame(int unsigned k_w, output longint unsigned peak);
    longint unsigned mag;
    bit taken;
    peak = 0;
    @(negedge clk);
    for (int unsigned j = 0; j < SIZE; j++) begin
      inv_valid = 1'b1;
      inv_sof = (j == 0);
      inv_eof = (j == SIZE - 1);
      inv_frame = '0;
      inv_frame.wave = 1'b1;
      inv_frame.exp = exp_t'(k_w);
      inv_data.re = inv_word_t'($urandom_range((1 << peak_log2) - 1)) * (($urandom_range(1)) ? 1 : -1);
      inv_data.im = inv_word_t'($urandom_range((1 << peak_log2) - 1)) * (($urandom_range(1)) ? 1 : -1);
      mag = (inv_data.re < 0) ? -inv_data.re : inv_data.re;
      if (mag > peak) peak = mag;
      mag = (inv_data.im < 0) ? -inv_data.im : inv_data.im;
      if (mag > peak) peak = mag;
      // The word is taken in a cycle with the unit's stall leaf high
      taken = 1'b0;
      while (!taken) begin
        adv = ($urandom_range(3) != 0);
        taken = dut.adv_q;
        @(negedge clk);
      end
    end
    inv_valid = 1'b0;
    inv_sof = 1'b0;
    inv_eof = 1'b0;
    adv = 1'b1;
  endtask

  // One computation. abort_at < 0 runs it undisturbed, otherwise ABORT is raised for one cycle at
  // that many cycles after wf_start is raised (0 is the wf_start cycle itself).
  task automatic run(int abort_at, string what);
    longint unsigned peak;
    longint unsigned t_start;
    cause_e result;
    bit aborted;
    int sa;

    load_replica();
    @(negedge clk);
    wc_cfg = '0;
    wc_cfg.nfft_log2 = LOG2_W'(NFFT_LOG2);
    wc_cfg.u_log2 = 2'd0;
    wc_cfg.l_u = IDX_W'(L_U);
    wc_start = 1'b1;
    @(negedge clk);
    wc_start = 1'b0;

    while (!wf_req) @(negedge clk);
    repeat (START_DELAY) @(negedge clk);
    aborted = 0;
    fork
      begin
        wf_start = 1'b1;
        @(negedge clk);
        wf_start = 1'b0;
        repeat (FRAME_DELAY) @(negedge clk);
        peak_log2 = $urandom_range(27, 8);
        send_frame($urandom_range(14), peak);
      end
      begin
        if (abort_at >= 0) begin
          repeat (abort_at) @(negedge clk);
          wc_abort = 1'b1;
          aborted = (dut.state_q != 0);
          @(negedge clk);
          wc_abort = 1'b0;
        end
      end
    join

    t_start = cycle;
    while (!wc_done && cycle - t_start < 20000) @(negedge clk);
    result = wc_result;
    check(wc_done, $sformatf("%s: computation reports done", what));
    if (aborted) aborted_runs++;
    else finished_runs++;
    if (aborted) begin
      check(result == CAUSE_ABORTED, $sformatf("%s: result %s, expected ABORTED", what, result.name()));
    end else begin
      check(result == CAUSE_NONE, $sformatf("%s: result %s, expected NONE", what, result.name()));
      @(negedge clk);
      sa = bitlen(peak) - 22;
      check(int'(slot_info[0].spec_shift) == sa,
            $sformatf("%s: spectrum shift %0d, expected %0d (peak %0d)", what, slot_info[0].spec_shift, sa, peak));
    end
    // Free the slot again, as the scheduler would after an ABORT or a retire
    @(negedge clk);
    free_slot = 1'b1;
    @(negedge clk);
    free_slot = 1'b0;
    repeat (3) @(negedge clk);
  endtask

  initial begin
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    for (int i = 0; i < 4; i++) run(-1, $sformatf("undisturbed %0d", i));
    // ABORT across wf_start and the first words, then through the frame to its end
    for (int a = 0; a < START_DELAY + FRAME_DELAY + 4; a++) run(a, $sformatf("ABORT %0d cycles after wf_start", a));
    for (int a = FRAME_DELAY + SIZE - 8; a < FRAME_DELAY + 2 * SIZE + 40; a += 3)
      run(a, $sformatf("ABORT %0d cycles after wf_start", a));
    run(-1, "undisturbed after the sweep");
    $display("%0d computations aborted, %0d finished", aborted_runs, finished_runs);

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #2000000;
    $error("watchdog");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
