// Forward transform of 256 to 4,096 points on a 12-stage radix-2² SDF
// pipeline. A record is taken when a spectrum buffer is free, and its
// spectrum lands in that buffer in natural order while the record statistics
// are formed from the landing bins and the slot's folded tables. Every record
// sees the same latency, so records of different sizes follow each other
// without draining the pipeline.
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

  `include "fbk_assert.svh"

  localparam int unsigned POS_W = FWD_MAX_LOG2 + 1;

  logic                        buf_ready;
  logic                        claim;
  logic                        in_record_q;
  logic                        in_valid_q;
  logic                        in_sof_q;
  logic     [      LOG2_W-1:0] n_log2_q;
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
  cpx_fwd_t                    land_data_q;
  logic                        land_slot;
  logic                        stats_done;
  stats_t                      stats;

  // Record admission
  assign claim = rd_valid_i && rd_sof_i;
  assign fwd_ready_o = buf_ready && !in_record_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_record_q <= 1'b0;
    end else if (rd_valid_i) begin
      in_record_q <= !rd_eof_i;
    end
  end

  // Input words carry 12 fractional bits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      in_sof_q   <= 1'b0;
      n_log2_q   <= '0;
    end else begin
      in_valid_q <= rd_valid_i;
      in_sof_q   <= claim;
      if (claim) n_log2_q <= rd_desc_i.wc.nfft_log2;
    end
  end

  always_ff @(posedge clk_i) begin
    in_data_q.re <= FWD_W'(rd_data_i.i) <<< FWD_FRAC;
    in_data_q.im <= FWD_W'(rd_data_i.q) <<< FWD_FRAC;
  end

  fbk_sdf_pipe #(
      .NUM_STAGES(FWD_MAX_LOG2),
      .WIDTH     (FWD_W),
      .INVERSE   (1'b0)
  ) u_pipe (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .en_i        (1'b1),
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

  // Bin index of the landing word
  assign pos = pipe_sof ? '0 : count_q;
  assign last_pos = (POS_W'(1) << pipe_n_log2) - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q      <= '0;
      land_valid_q <= 1'b0;
      land_sof_q   <= 1'b0;
      land_eof_q   <= 1'b0;
      land_addr_q  <= '0;
    end else begin
      if (pipe_valid) count_q <= pos + 1'b1;
      land_valid_q <= pipe_valid;
      land_sof_q   <= pipe_sof;
      land_eof_q   <= pipe_valid && (pos == last_pos);
      land_addr_q  <= FWD_MAX_LOG2'(pos);
    end
  end

  // Buffer write path. Real mode's split pass goes in front of this register.
  always_ff @(posedge clk_i) begin
    land_data_q <= pipe_data;
  end

  // Folded table of the record's slot, read as each bin lands
  assign fold_rd_en_o   = land_valid_q;
  assign fold_rd_slot_o = land_slot;
  assign fold_rd_addr_o = land_addr_q;

  fbk_fwd_stats u_stats (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .in_valid_i(land_valid_q),
      .in_sof_i  (land_sof_q),
      .in_eof_i  (land_eof_q),
      .in_data_i (land_data_q),
      .fold_i    (fold_rd_data_i),
      .done_o    (stats_done),
      .stats_o   (stats)
  );

  fbk_spec_buf u_buf (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ready_o       (buf_ready),
      .claim_i       (claim),
      .claim_desc_i  (rd_desc_i),
      .wr_en_i       (land_valid_q),
      .wr_last_i     (land_eof_q),
      .wr_addr_i     (land_addr_q),
      .wr_data_i     (land_data_q),
      .land_slot_o   (land_slot),
      .stats_valid_i (stats_done),
      .stats_i       (stats),
      .spec_valid_o  (spec_valid_o),
      .spec_desc_o   (spec_desc_o),
      .spec_stats_o  (spec_stats_o),
      .spec_take_i   (spec_take_i),
      .spec_done_i   (spec_done_i),
      .spec_rd_en_i  (spec_rd_en_i),
      .spec_rd_addr_i(spec_rd_addr_i),
      .spec_rd_data_o(spec_rd_data_o),
      .idle_o        (idle_o)
  );

  // Record framing at the input: a size in range, then exactly 2^n words
  logic [POS_W-1:0] in_left_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_left_q <= '0;
    end else if (rd_valid_i) begin
      in_left_q <= rd_sof_i ? (POS_W'(1) << rd_desc_i.wc.nfft_log2) - 1'b1 : in_left_q - 1'b1;
    end
  end

  `FBK_ASSERT(a_start_when_ready, claim |-> fwd_ready_o)
  `FBK_ASSERT(a_in_size,
              claim |-> 32'(rd_desc_i.wc.nfft_log2) inside {[NFFT_MIN_LOG2 : FWD_MAX_LOG2]})
  `FBK_ASSERT(a_in_sof_at_start, rd_valid_i |-> rd_sof_i == (in_left_q == '0))
  `FBK_ASSERT(a_in_contiguous, in_left_q != '0 |-> rd_valid_i)
  `FBK_ASSERT(a_in_eof_at_end, rd_valid_i |-> rd_eof_i == (!rd_sof_i && in_left_q == POS_W'(1)))

  `FBK_COVER(c_back_to_back_records, claim && in_valid_q)
  `FBK_COVER(c_size_change_back_to_back, claim && in_valid_q && rd_desc_i.wc.nfft_log2 != n_log2_q)

  // Landing framing
  `FBK_ASSERT(a_land_sof_first, land_valid_q && land_sof_q |-> land_addr_q == '0)
  `FBK_ASSERT(a_pipe_shift_spent, pipe_valid |-> pipe_shift == '0)

  // Known values
  `FBK_ASSERT_KNOWN(a_rd_valid_known, rd_valid_i)
  `FBK_ASSERT(a_rd_known, rd_valid_i |-> !$isunknown({rd_sof_i, rd_eof_i, rd_data_i}))
  `FBK_ASSERT(a_rd_desc_known, claim |-> !$isunknown(rd_desc_i))
  `FBK_ASSERT_KNOWN(a_ctrl_in_known, {spec_take_i, spec_done_i, spec_rd_en_i})
  `FBK_ASSERT_KNOWN(a_ctrl_out_known, {fwd_ready_o, fold_rd_en_o, spec_valid_o, idle_o})
  `FBK_ASSERT(a_fold_rd_known, fold_rd_en_o |-> !$isunknown({fold_rd_slot_o, fold_rd_addr_o}))

endmodule
