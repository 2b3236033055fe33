// Two spectrum buffers used in turn. A buffer is claimed when its record
// enters the forward pipeline, filled as the spectrum lands, split in place in
// real mode, full once the statistics are in, taken by the multiplier and freed
// when it is done. Claims, landings, takes and releases go in record order,
// while statistics name their buffer because a complex record can finish ahead
// of an older real one that waits for its split. A countdown from each claim
// tells the split when a complex record is about to land.
module fbk_spec_buf
  import fbk_pkg::*;
#(
    localparam int unsigned ROW_W = FWD_MAX_LOG2 - 1,
    // Claim to the cycle before complex_soon_o rises
    localparam int unsigned LAND_DUE = FWD_LAND_LATENCY - SPLIT_BIN_LATENCY - 1,
    localparam int unsigned DUE_W = $clog2(LAND_DUE + 1)
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // Claim at record start
    output logic                        ready_o,
    input  logic                        claim_i,
    input  desc_t                       claim_desc_i,
    // Landing spectrum
    input  logic                        wr_en_i,
    input  logic                        wr_last_i,
    input  logic                        wr_high_i,
    input  logic     [       ROW_W-1:0] wr_row_i,
    input  cpx_fwd_t                    wr_data_i,
    output logic                        land_buf_o,
    output logic                        land_slot_o,
    output logic                        land_real_o,
    output logic                        complex_soon_o,
    // Split pass, both banks of one buffer
    input  logic                        pass_en_i,
    input  logic                        pass_we_i,
    input  logic                        pass_buf_i,
    input  logic     [       ROW_W-1:0] pass_row_lo_i,
    input  logic     [       ROW_W-1:0] pass_row_hi_i,
    input  cpx_fwd_t                    pass_wdata_lo_i,
    input  cpx_fwd_t                    pass_wdata_hi_i,
    output cpx_fwd_t                    pass_rdata_lo_o,
    output cpx_fwd_t                    pass_rdata_hi_o,
    // Record statistics
    input  logic                        stats_valid_i,
    input  logic                        stats_buf_i,
    input  stats_t                      stats_i,
    // Hand-over to the multiplier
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

  localparam int unsigned NUM_BUFS = 2;
  localparam int unsigned NUM_BANKS = 2;
  localparam int unsigned WORD_W = $bits(cpx_fwd_t);

  typedef enum logic [1:0] {
    BUF_FREE  = 2'd0,
    BUF_FILL  = 2'd1,
    BUF_FULL  = 2'd2,
    BUF_TAKEN = 2'd3
  } buf_state_e;

  buf_state_e                    state_d     [NUM_BUFS];
  buf_state_e                    state_q     [NUM_BUFS];
  logic       [    NUM_BUFS-1:0] landed_q;
  logic                          claim_ptr_q;
  logic                          land_ptr_q;
  logic                          take_ptr_q;
  logic                          done_ptr_q;
  logic       [   NUM_BANKS-1:0] rd_pick_q   [NUM_BUFS];
  cpx_fwd_t                      rd_hold_q;
  cpx_fwd_t                      rd_word;
  logic                          rd_fresh;
  logic                          pass_sel_q;
  logic       [       DUE_W-1:0] due_q       [NUM_BUFS];
  logic       [    NUM_BUFS-1:0] soon_q;
  desc_t                         desc_q      [NUM_BUFS];
  stats_t                        stats_q     [NUM_BUFS];
  logic       [FWD_MAX_LOG2-1:0] half_q      [NUM_BUFS];
  logic       [      WORD_W-1:0] rdata       [NUM_BUFS] [NUM_BANKS];
  logic                          rd_high;
  logic       [       ROW_W-1:0] rd_row;

  // Buffer states
  always_comb begin
    state_d = state_q;
    if (claim_i) state_d[claim_ptr_q] = BUF_FILL;
    if (stats_valid_i) state_d[stats_buf_i] = BUF_FULL;
    if (spec_take_i) state_d[take_ptr_q] = BUF_TAKEN;
    if (spec_done_i) state_d[done_ptr_q] = BUF_FREE;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= '{default: BUF_FREE};
      landed_q    <= '0;
      claim_ptr_q <= 1'b0;
      land_ptr_q  <= 1'b0;
      take_ptr_q  <= 1'b0;
      done_ptr_q  <= 1'b0;
      rd_pick_q   <= '{default: '0};
      pass_sel_q  <= 1'b0;
      due_q       <= '{default: '0};
      soon_q      <= '0;
    end else begin
      state_q <= state_d;
      if (claim_i) begin
        claim_ptr_q <= !claim_ptr_q;
        landed_q[claim_ptr_q] <= 1'b0;
      end
      if (wr_en_i && wr_last_i) begin
        land_ptr_q <= !land_ptr_q;
        landed_q[land_ptr_q] <= 1'b1;
      end
      if (spec_take_i) take_ptr_q <= !take_ptr_q;
      if (spec_done_i) done_ptr_q <= !done_ptr_q;
      for (int unsigned b = 0; b < NUM_BUFS; b++) begin
        for (int unsigned h = 0; h < NUM_BANKS; h++) begin
          rd_pick_q[b][h] <= spec_rd_en_i && (done_ptr_q == 1'(b)) && (rd_high == 1'(h));
        end
      end
      if (pass_en_i && !pass_we_i) pass_sel_q <= pass_buf_i;

      // Landing countdown, and a complex record about to land or landing
      for (int unsigned b = 0; b < NUM_BUFS; b++) begin
        if (claim_i && claim_ptr_q == 1'(b)) begin
          due_q[b]  <= DUE_W'(LAND_DUE);
          soon_q[b] <= 1'b0;
        end else begin
          if (due_q[b] != '0) due_q[b] <= due_q[b] - 1'b1;
          if (due_q[b] == DUE_W'(1)) soon_q[b] <= !desc_q[b].rs.real_mode && !landed_q[b];
          if (wr_en_i && wr_last_i && land_ptr_q == 1'(b)) soon_q[b] <= 1'b0;
        end
      end
    end
  end

  // Record descriptors and statistics
  always_ff @(posedge clk_i) begin
    if (claim_i) begin
      desc_q[claim_ptr_q] <= claim_desc_i;
      half_q[claim_ptr_q] <= FWD_MAX_LOG2'(1) << (claim_desc_i.wc.nfft_log2 - 1'b1);
    end
    if (stats_valid_i) stats_q[stats_buf_i] <= stats_i;
  end

  assign ready_o      = (state_q[claim_ptr_q] == BUF_FREE);
  assign land_buf_o   = land_ptr_q;
  assign land_slot_o  = desc_q[land_ptr_q].slot;
  assign land_real_o  = desc_q[land_ptr_q].rs.real_mode;
  assign spec_valid_o = (state_q[take_ptr_q] == BUF_FULL);
  assign spec_desc_o  = desc_q[take_ptr_q];
  assign spec_stats_o = stats_q[take_ptr_q];
  assign idle_o       = (state_q[0] == BUF_FREE) && (state_q[1] == BUF_FREE);

  assign complex_soon_o = |soon_q;

  // The multiplier's bin selects the bank by the top bit of its record's size
  assign rd_high = |(spec_rd_addr_i & half_q[done_ptr_q]);
  assign rd_row  = ROW_W'(spec_rd_addr_i & ~half_q[done_ptr_q]);

  // Buffer banks: bins 0 to N/2 - 1 low, N/2 to N - 1 high
  for (genvar b = 0; b < NUM_BUFS; b++) begin : g_buf
    for (genvar h = 0; h < NUM_BANKS; h++) begin : g_bank
      logic                 land_hit;
      logic                 pass_hit;
      logic                 read_hit;
      logic     [ROW_W-1:0] pass_row;
      cpx_fwd_t             pass_wdata;

      assign land_hit   = wr_en_i && (land_ptr_q == 1'(b)) && (wr_high_i == 1'(h));
      assign pass_hit   = pass_en_i && (pass_buf_i == 1'(b));
      assign read_hit   = spec_rd_en_i && (done_ptr_q == 1'(b)) && (rd_high == 1'(h));
      assign pass_row   = (h == 0) ? pass_row_lo_i : pass_row_hi_i;
      assign pass_wdata = (h == 0) ? pass_wdata_lo_i : pass_wdata_hi_i;

      fbk_ram_1p #(
          .DEPTH(FWD_MAX_N / NUM_BANKS),
          .WIDTH(WORD_W)
      ) u_ram (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .en_i   (land_hit || pass_hit || read_hit),
          .we_i   (land_hit || (pass_hit && pass_we_i)),
          .addr_i (land_hit ? wr_row_i : (pass_hit ? pass_row : rd_row)),
          .wdata_i(land_hit ? wr_data_i : pass_wdata),
          .rdata_o(rdata[b][h])
      );

      `FBK_ASSERT(a_one_access, $onehot0({land_hit, pass_hit, read_hit}))
      `FBK_ASSERT(a_taken_no_write, state_q[b] == BUF_TAKEN |-> !(land_hit || (pass_hit && pass_we_i)))
    end
  end

  // Multiplier read data. The word is taken from its bank into a register
  // the cycle after the read and leaves from there, two cycles after the
  // read. The register also holds it until the next read returns, because a
  // split pass can read the bank once that buffer is freed and refilled.
  always_comb begin
    rd_fresh = 1'b0;
    rd_word  = rd_hold_q;
    for (int unsigned b = 0; b < NUM_BUFS; b++) begin
      for (int unsigned h = 0; h < NUM_BANKS; h++) begin
        if (rd_pick_q[b][h]) begin
          rd_fresh = 1'b1;
          rd_word  = rdata[b][h];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_fresh) rd_hold_q <= rd_word;
  end

  assign spec_rd_data_o  = rd_hold_q;

  assign pass_rdata_lo_o = rdata[pass_sel_q][0];
  assign pass_rdata_hi_o = rdata[pass_sel_q][1];

  // Ownership
  `FBK_ASSERT(a_claim_free, claim_i |-> ready_o)
  `FBK_ASSERT(a_write_filling, wr_en_i |-> state_q[land_ptr_q] == BUF_FILL && !landed_q[land_ptr_q])
  `FBK_ASSERT(a_pass_landed, pass_en_i |-> state_q[pass_buf_i] == BUF_FILL && landed_q[pass_buf_i])
  `FBK_ASSERT(a_pass_real, pass_en_i |-> desc_q[pass_buf_i].rs.real_mode)
  `FBK_ASSERT(a_stats_landed,
              stats_valid_i |-> state_q[stats_buf_i] == BUF_FILL && landed_q[stats_buf_i])
  `FBK_ASSERT(a_take_full, spec_take_i |-> spec_valid_o)
  `FBK_ASSERT(a_done_taken, spec_done_i |-> state_q[done_ptr_q] == BUF_TAKEN)
  `FBK_ASSERT(a_read_taken, spec_rd_en_i |-> state_q[done_ptr_q] == BUF_TAKEN)
  `FBK_ASSERT(a_read_in_record,
              spec_rd_en_i |-> (spec_rd_addr_i & ~((half_q[done_ptr_q] << 1) - 1'b1)) == '0)
  `FBK_ASSERT(a_read_known, spec_rd_en_i |-> !$isunknown(spec_rd_addr_i))
  `FBK_ASSERT(a_read_holds, !rd_fresh |=> $stable(spec_rd_data_o))
  `FBK_ASSERT(a_pass_known, pass_en_i |-> !$isunknown({pass_we_i, pass_buf_i}))
  `FBK_COVER(c_both_waiting, state_q[0] == BUF_FULL && state_q[1] == BUF_FULL)
  `FBK_COVER(c_fill_while_taken, wr_en_i && state_q[!land_ptr_q] == BUF_TAKEN)
  `FBK_COVER(c_land_during_pass, wr_en_i && pass_en_i)
  `FBK_COVER(c_full_ahead_of_older,
             stats_valid_i && stats_buf_i != take_ptr_q && state_q[take_ptr_q] == BUF_FILL)
  `FBK_COVER(c_claim_on_done, claim_i && spec_done_i)

  // The split hold ends with the landing
  for (genvar b = 0; b < NUM_BUFS; b++) begin : g_soon
    `FBK_ASSERT(a_soon_not_landed, soon_q[b] |-> !landed_q[b])
  end
  `FBK_ASSERT_KNOWN(a_ctrl_known, {claim_i, wr_en_i, pass_en_i, stats_valid_i, spec_take_i,
                                   spec_done_i, spec_rd_en_i})
  `FBK_ASSERT_KNOWN(a_out_known, {ready_o, spec_valid_o, idle_o, complex_soon_o})
  `FBK_ASSERT(a_spec_known, spec_valid_o |-> !$isunknown({spec_desc_o, spec_stats_o}))

`ifdef FBK_ASSERTIONS_ON
  // Descriptors reach the multiplier in claim order
  desc_t claimed_desc_q[NUM_BUFS];
  logic  claim_count_q;
  logic  take_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claim_count_q <= 1'b0;
      take_count_q  <= 1'b0;
    end else begin
      if (claim_i) claim_count_q <= !claim_count_q;
      if (spec_take_i) take_count_q <= !take_count_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (claim_i) claimed_desc_q[claim_count_q] <= claim_desc_i;
  end

  `FBK_ASSERT(a_desc_in_order, spec_take_i |-> spec_desc_o == claimed_desc_q[take_count_q])
`endif

endmodule
