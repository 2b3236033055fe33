// Forward transform of 256 to 4,096 points on a 12-stage radix-2² SDF
// pipeline. A record is taken when a spectrum buffer is free, and its
// spectrum lands in that buffer in natural order. A complex record's
// statistics are formed from the landing bins, while a real record is split in
// place after landing and its statistics come from the split, which pauses
// while a complex record lands. Every record sees the same latency, so records
// of different sizes follow each other without draining the pipeline.
module fbk_fwd
  import fbk_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    output logic                        fwd_ready_o,
    input  logic                        rd_valid_i,
    input  logic                        rd_sof_i,
    input  logic                        rd_eof_i,
    input  cpx16_t                      rd_data_i,
    input  desc_t                       rd_desc_i,
    output logic                        fold_rd_en_o,
    output logic                        fold_rd_slot_o,
    output logic     [FWD_MAX_LOG2-1:0] fold_rd_addr_o,
    input  fold_t                       fold_rd_data_i,
    output logic                        spec_valid_o,
    output desc_t                       spec_desc_o,
    output stats_t                      spec_stats_o,
    input  logic                        spec_take_i,
    input  logic                        spec_done_i,
    input  logic                        spec_rd_en_i,
    input  logic     [FWD_MAX_LOG2-1:0] spec_rd_addr_i,
    output cpx_fwd_t                    spec_rd_data_o,
    output logic                        idle_o
);

  // Unit reset stage
  logic rst_n;

  fbk_rst_sync #(
      .STAGES(RST_UNIT_STAGES)
  ) u_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  `include "fbk_assert.svh"

  localparam int unsigned POS_W = FWD_MAX_LOG2 + 1;
  localparam int unsigned ROW_W = FWD_MAX_LOG2 - 1;

  logic                        buf_ready;
  logic                        claim;
  logic                        in_record_q;
  logic                        in_valid_q;
  logic                        in_sof_q;
  logic     [      LOG2_W-1:0] n_log2_q;
  logic     [             3:0] in_shift_q;
  logic     [             3:0] in_shift;
  cpx_fwd_t                    in_data_q;
  logic                        pipe_valid;
  logic                        pipe_sof;
  logic     [      LOG2_W-1:0] pipe_n_log2;
  logic     [FWD_MAX_LOG2-1:0] pipe_shift;
  cpx_fwd_t                    pipe_data;
  logic     [       POS_W-1:0] count_q;
  logic     [       POS_W-1:0] pos;
  logic     [       POS_W-1:0] last_pos;
  logic                        land_valid_q;
  logic                        land_sof_q;
  logic                        land_eof_q;
  logic     [FWD_MAX_LOG2-1:0] land_addr_q;
  logic                        land_high_q;
  logic     [       ROW_W-1:0] land_row_q;
  logic     [      LOG2_W-1:0] land_n_log2_q;
  cpx_fwd_t                    land_data_q;
  logic                        land_buf;
  logic                        land_slot;
  logic                        land_real;
  logic                        land_stats;
  logic                        complex_soon;
  logic                        pass_en;
  logic                        pass_we;
  logic                        pass_buf;
  logic     [       ROW_W-1:0] pass_row_lo;
  logic     [       ROW_W-1:0] pass_row_hi;
  cpx_fwd_t                    pass_wdata_lo;
  cpx_fwd_t                    pass_wdata_hi;
  cpx_fwd_t                    pass_rdata_lo;
  cpx_fwd_t                    pass_rdata_hi;
  logic                        bin_valid;
  logic                        bin_sof;
  logic                        bin_eof;
  logic                        bin_buf;
  logic                        bin_slot;
  logic     [FWD_MAX_LOG2-1:0] bin_addr;
  cpx_fwd_t                    bin_data;
  logic                        stats_valid;
  logic                        stats_eof;
  logic                        stats_done;
  logic                        stats_done_buf;
  stats_t                      stats;

  // Record admission
  assign claim = rd_valid_i && rd_sof_i;
  assign fwd_ready_o = buf_ready && !in_record_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      in_record_q <= 1'b0;
    end else if (rd_valid_i) begin
      in_record_q <= !rd_eof_i;
    end
  end

  // Input words carry 12 fractional bits, plus the record's input shift
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
      in_sof_q   <= 1'b0;
      n_log2_q   <= '0;
      in_shift_q <= '0;
    end else begin
      in_valid_q <= rd_valid_i;
      in_sof_q   <= claim;
      if (claim) n_log2_q <= rd_desc_i.wc.nfft_log2;
      if (claim) in_shift_q <= rd_desc_i.in_shift;
    end
  end

  assign in_shift = claim ? rd_desc_i.in_shift : in_shift_q;

  always_ff @(posedge clk_i) begin
    in_data_q.re <= (FWD_W'(rd_data_i.i) <<< FWD_FRAC) <<< in_shift;
    in_data_q.im <= (FWD_W'(rd_data_i.q) <<< FWD_FRAC) <<< in_shift;
  end

  `FBK_ASSERT(a_shifted_input_fits,
              rd_valid_i |-> ((32'(signed'(rd_data_i.i)) <<< in_shift) <= 32768) &&
                             ((32'(signed'(rd_data_i.i)) <<< in_shift) >= -32768) &&
                             ((32'(signed'(rd_data_i.q)) <<< in_shift) <= 32768) &&
                             ((32'(signed'(rd_data_i.q)) <<< in_shift) >= -32768), clk_i, rst_n)

  fbk_sdf_pipe #(
      .NUM_STAGES(FWD_MAX_LOG2),
      .WIDTH     (FWD_W),
      .INVERSE   (1'b0)
  ) u_pipe (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .stage_en_i  ('1),
      .line_en_i   ('1),
      .twiddle_en_i('1),
      .mul_en_i    ('1),
      .in_valid_i  (in_valid_q),
      .in_sof_i    (in_sof_q),
      .in_n_log2_i (n_log2_q),
      .in_shift_i  ('1),
      .in_data_i   (in_data_q),
      .out_valid_o (pipe_valid),
      .out_sof_o   (pipe_sof),
      .out_n_log2_o(pipe_n_log2),
      .out_shift_o (pipe_shift),
      .out_data_o  (pipe_data)
  );

  // Bin index of the landing word, and its bank and row in the buffer
  logic [POS_W-1:0] half_pos;

  assign pos = pipe_sof ? '0 : count_q;
  assign last_pos = (POS_W'(1) << pipe_n_log2) - 1'b1;
  assign half_pos = POS_W'(1) << (pipe_n_log2 - 1'b1);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      count_q       <= '0;
      land_valid_q  <= 1'b0;
      land_sof_q    <= 1'b0;
      land_eof_q    <= 1'b0;
      land_addr_q   <= '0;
      land_high_q   <= 1'b0;
      land_row_q    <= '0;
      land_n_log2_q <= '0;
    end else begin
      if (pipe_valid) count_q <= pos + 1'b1;
      land_valid_q  <= pipe_valid;
      land_sof_q    <= pipe_sof;
      land_eof_q    <= pipe_valid && (pos == last_pos);
      land_addr_q   <= FWD_MAX_LOG2'(pos);
      land_high_q   <= |(pos & half_pos);
      land_row_q    <= ROW_W'(pos & ~half_pos);
      land_n_log2_q <= pipe_n_log2;
    end
  end

  always_ff @(posedge clk_i) begin
    land_data_q <= pipe_data;
  end

  // Real-input split
  fbk_fwd_split u_split (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .req_i         (land_valid_q && land_eof_q && land_real),
      .req_buf_i     (land_buf),
      .req_n_log2_i  (land_n_log2_q),
      .req_slot_i    (land_slot),
      .hold_i        (complex_soon),
      .ram_en_o      (pass_en),
      .ram_we_o      (pass_we),
      .ram_buf_o     (pass_buf),
      .ram_row_lo_o  (pass_row_lo),
      .ram_row_hi_o  (pass_row_hi),
      .ram_wdata_lo_o(pass_wdata_lo),
      .ram_wdata_hi_o(pass_wdata_hi),
      .ram_rdata_lo_i(pass_rdata_lo),
      .ram_rdata_hi_i(pass_rdata_hi),
      .bin_valid_o   (bin_valid),
      .bin_sof_o     (bin_sof),
      .bin_eof_o     (bin_eof),
      .bin_buf_o     (bin_buf),
      .bin_slot_o    (bin_slot),
      .bin_addr_o    (bin_addr),
      .bin_data_o    (bin_data)
  );

  // Statistics from the landing bins of a complex record or from the split
  // of a real one, with the folded table of the record's slot
  assign land_stats = land_valid_q && !land_real;
  assign stats_valid = land_stats || bin_valid;
  assign stats_eof = bin_valid ? bin_eof : land_eof_q;

  // Fold read request register. The entry returns three cycles after
  // stats_valid, which the statistics expect.
  logic                    fold_rd_en_q;
  logic                    fold_rd_slot_q;
  logic [FWD_MAX_LOG2-1:0] fold_rd_addr_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      fold_rd_en_q <= 1'b0;
    end else begin
      fold_rd_en_q <= stats_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stats_valid) begin
      fold_rd_slot_q <= bin_valid ? bin_slot : land_slot;
      fold_rd_addr_q <= bin_valid ? bin_addr : land_addr_q;
    end
  end

  assign fold_rd_en_o   = fold_rd_en_q;
  assign fold_rd_slot_o = fold_rd_slot_q;
  assign fold_rd_addr_o = fold_rd_addr_q;

  fbk_fwd_stats u_stats (
      .clk_i     (clk_i),
      .rst_ni    (rst_n),
      .in_valid_i(stats_valid),
      .in_sof_i  (bin_valid ? bin_sof : land_sof_q),
      .in_eof_i  (stats_eof),
      .in_buf_i  (bin_valid ? bin_buf : land_buf),
      .in_data_i (bin_valid ? bin_data : land_data_q),
      .fold_i    (fold_rd_data_i),
      .done_o    (stats_done),
      .done_buf_o(stats_done_buf),
      .stats_o   (stats)
  );

  fbk_spec_buf u_buf (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .ready_o        (buf_ready),
      .claim_i        (claim),
      .claim_desc_i   (rd_desc_i),
      .wr_en_i        (land_valid_q),
      .wr_last_i      (land_eof_q),
      .wr_high_i      (land_high_q),
      .wr_row_i       (land_row_q),
      .wr_data_i      (land_data_q),
      .land_buf_o     (land_buf),
      .land_slot_o    (land_slot),
      .land_real_o    (land_real),
      .complex_soon_o (complex_soon),
      .pass_en_i      (pass_en),
      .pass_we_i      (pass_we),
      .pass_buf_i     (pass_buf),
      .pass_row_lo_i  (pass_row_lo),
      .pass_row_hi_i  (pass_row_hi),
      .pass_wdata_lo_i(pass_wdata_lo),
      .pass_wdata_hi_i(pass_wdata_hi),
      .pass_rdata_lo_o(pass_rdata_lo),
      .pass_rdata_hi_o(pass_rdata_hi),
      .stats_valid_i  (stats_done),
      .stats_buf_i    (stats_done_buf),
      .stats_i        (stats),
      .spec_valid_o   (spec_valid_o),
      .spec_desc_o    (spec_desc_o),
      .spec_stats_o   (spec_stats_o),
      .spec_take_i    (spec_take_i),
      .spec_done_i    (spec_done_i),
      .spec_rd_en_i   (spec_rd_en_i),
      .spec_rd_addr_i (spec_rd_addr_i),
      .spec_rd_data_o (spec_rd_data_o),
      .idle_o         (idle_o)
  );

  // Record framing at the input: a size in range, then exactly 2^n words
  logic [POS_W-1:0] in_left_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      in_left_q <= '0;
    end else if (rd_valid_i) begin
      in_left_q <= rd_sof_i ? (POS_W'(1) << rd_desc_i.wc.nfft_log2) - 1'b1 : in_left_q - 1'b1;
    end
  end

  `FBK_ASSERT(a_start_when_ready, claim |-> fwd_ready_o, clk_i, rst_n)
  `FBK_ASSERT(a_in_size,
              claim |-> 32'(rd_desc_i.wc.nfft_log2) inside {[NFFT_MIN_LOG2 : FWD_MAX_LOG2]}, clk_i, rst_n)
  `FBK_ASSERT(a_in_sof_at_start, rd_valid_i |-> rd_sof_i == (in_left_q == '0), clk_i, rst_n)
  `FBK_ASSERT(a_in_contiguous, in_left_q != '0 |-> rd_valid_i, clk_i, rst_n)
  `FBK_ASSERT(a_in_eof_at_end, rd_valid_i |-> rd_eof_i == (!rd_sof_i && in_left_q == POS_W'(1)), clk_i, rst_n)

  `FBK_COVER(c_back_to_back_records, claim && in_valid_q, clk_i, rst_n)
  `FBK_COVER(c_size_change_back_to_back, claim && in_valid_q && rd_desc_i.wc.nfft_log2 != n_log2_q, clk_i, rst_n)

  // Landing framing
  `FBK_ASSERT(a_land_sof_first, land_valid_q && land_sof_q |-> land_addr_q == '0, clk_i, rst_n)
  `FBK_ASSERT(a_pipe_shift_spent, pipe_valid |-> pipe_shift == '0, clk_i, rst_n)

  // A split pass never feeds the statistics while a complex record lands,
  // and the hold rises early enough for the split's last bins to drain
  `FBK_ASSERT(a_one_stats_source, !(land_stats && bin_valid), clk_i, rst_n)
  `FBK_ASSERT(a_hold_ahead_of_landing, land_stats && land_sof_q |-> $past(complex_soon, SPLIT_BIN_LATENCY), clk_i,
              rst_n)
  `FBK_COVER(c_real_after_complex, land_valid_q && land_sof_q && land_real && !$past(land_real), clk_i, rst_n)

  // Known values
  `FBK_ASSERT_KNOWN(a_rd_valid_known, rd_valid_i, clk_i, rst_n)
  `FBK_ASSERT(a_rd_known, rd_valid_i |-> !$isunknown({rd_sof_i, rd_eof_i, rd_data_i}), clk_i, rst_n)
  `FBK_ASSERT(a_rd_desc_known, claim |-> !$isunknown(rd_desc_i), clk_i, rst_n)
  `FBK_ASSERT_KNOWN(a_ctrl_in_known, {spec_take_i, spec_done_i, spec_rd_en_i}, clk_i, rst_n)
  `FBK_ASSERT_KNOWN(a_ctrl_out_known, {fwd_ready_o, fold_rd_en_o, spec_valid_o, idle_o}, clk_i, rst_n)
  `FBK_ASSERT(a_fold_rd_known, fold_rd_en_o |-> !$isunknown({fold_rd_slot_o, fold_rd_addr_o}), clk_i, rst_n)

endmodule
