// Formal wrapper of fbk_spec_buf: a buffer the multiplier owns is never written
module fv_spec_buf
  import fbk_pkg::*;
(
    input logic                    clk_i,
    input logic                    claim_i,
    input desc_t                   claim_desc_i,
    input logic                    wr_en_i,
    input logic                    wr_last_i,
    input logic                    wr_high_i,
    input logic [FWD_MAX_LOG2-2:0] wr_row_i,
    input cpx_fwd_t                wr_data_i,
    input logic                    pass_en_i,
    input logic                    pass_we_i,
    input logic                    pass_buf_i,
    input logic [FWD_MAX_LOG2-2:0] pass_row_lo_i,
    input logic [FWD_MAX_LOG2-2:0] pass_row_hi_i,
    input cpx_fwd_t                pass_wdata_lo_i,
    input cpx_fwd_t                pass_wdata_hi_i,
    input logic                    stats_valid_i,
    input logic                    stats_buf_i,
    input stats_t                  stats_i,
    input logic                    spec_take_i,
    input logic                    spec_done_i,
    input logic                    spec_rd_en_i,
    input logic [FWD_MAX_LOG2-1:0] spec_rd_addr_i,
    input logic                    pick_i
);

  logic started_q = 1'b0;
  logic rst_ni;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_ni = started_q;

  logic ready;
  logic land_buf;
  logic land_slot;
  logic land_real;
  logic complex_soon;
  cpx_fwd_t pass_rdata_lo;
  cpx_fwd_t pass_rdata_hi;
  logic spec_valid;
  desc_t spec_desc;
  stats_t spec_stats;
  cpx_fwd_t spec_rd_data;
  logic idle;

  fbk_spec_buf u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ready_o        (ready),
      .claim_i        (claim_i),
      .claim_desc_i   (claim_desc_i),
      .wr_en_i        (wr_en_i),
      .wr_last_i      (wr_last_i),
      .wr_high_i      (wr_high_i),
      .wr_row_i       (wr_row_i),
      .wr_data_i      (wr_data_i),
      .land_buf_o     (land_buf),
      .land_slot_o    (land_slot),
      .land_real_o    (land_real),
      .complex_soon_o (complex_soon),
      .pass_en_i      (pass_en_i),
      .pass_we_i      (pass_we_i),
      .pass_buf_i     (pass_buf_i),
      .pass_row_lo_i  (pass_row_lo_i),
      .pass_row_hi_i  (pass_row_hi_i),
      .pass_wdata_lo_i(pass_wdata_lo_i),
      .pass_wdata_hi_i(pass_wdata_hi_i),
      .pass_rdata_lo_o(pass_rdata_lo),
      .pass_rdata_hi_o(pass_rdata_hi),
      .stats_valid_i  (stats_valid_i),
      .stats_buf_i    (stats_buf_i),
      .stats_i        (stats_i),
      .spec_valid_o   (spec_valid),
      .spec_desc_o    (spec_desc),
      .spec_stats_o   (spec_stats),
      .spec_take_i    (spec_take_i),
      .spec_done_i    (spec_done_i),
      .spec_rd_en_i   (spec_rd_en_i),
      .spec_rd_addr_i (spec_rd_addr_i),
      .spec_rd_data_o (spec_rd_data),
      .idle_o         (idle)
  );

  // Records counted at the ports, modulo four. Record k uses buffer k mod 2.
  logic [1:0] claimed_q;
  logic [1:0] landed_q;
  logic [1:0] taken_q;
  logic [1:0] done_q;
  logic [1:0] waiting_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      claimed_q <= '0;
      landed_q  <= '0;
      taken_q   <= '0;
      done_q    <= '0;
      waiting_q <= '0;
    end else begin
      claimed_q <= claimed_q + 2'(claim_i);
      landed_q  <= landed_q + 2'(wr_en_i && wr_last_i);
      taken_q   <= taken_q + 2'(spec_take_i);
      done_q    <= done_q + 2'(spec_done_i);
      if (wr_en_i && wr_last_i) waiting_q[landed_q[0]] <= 1'b1;
      if (stats_valid_i) waiting_q[stats_buf_i] <= 1'b0;
    end
  end

  // Neighbours: the forward pipeline lands only claimed records and passes or
  // closes only landed ones, the multiplier takes, reads and frees in order
  always_comb begin
    if (rst_ni) begin
      assume (!claim_i || ready);
      assume (!wr_en_i || claimed_q != landed_q);
      assume (!pass_en_i || waiting_q[pass_buf_i]);
      assume (!stats_valid_i || waiting_q[stats_buf_i]);
      assume (!spec_take_i || spec_valid);
      assume (!spec_done_i || taken_q != done_q);
      assume (!spec_rd_en_i || taken_q != done_q);
    end
  end

  // Buffers the multiplier holds, from the port counts
  logic [1:0] owned;

  always_comb begin
    owned = '0;
    if (taken_q != done_q) owned[done_q[0]] = 1'b1;
    if (taken_q - done_q == 2'd2) owned = 2'b11;
  end

  // Buffers holding a record, and those with their spectrum in
  logic [1:0] in_use;
  logic [1:0] filled;

  always_comb begin
    in_use = '0;
    filled = '0;
    if (claimed_q != done_q) in_use[done_q[0]] = 1'b1;
    if (2'(claimed_q - done_q) == 2'd2) in_use = 2'b11;
    if (landed_q != done_q) filled[done_q[0]] = 1'b1;
    if (2'(landed_q - done_q) == 2'd2) filled = 2'b11;
  end

  always_comb begin
    if (rst_ni) begin
      a_land_not_owned : assert (!(wr_en_i && owned[land_buf]));
      a_pass_not_owned : assert (!(pass_en_i && pass_we_i && owned[pass_buf_i]));
    end
  end

  // Helper invariants for induction: the unit's pointers follow the counts
  always_comb begin
    if (rst_ni) begin
      a_claim_ptr : assert (u_dut.claim_ptr_q == claimed_q[0]);
      a_land_ptr : assert (u_dut.land_ptr_q == landed_q[0]);
      a_take_ptr : assert (u_dut.take_ptr_q == taken_q[0]);
      a_done_ptr : assert (u_dut.done_ptr_q == done_q[0]);
      a_owned_state0 : assert (owned[0] == (u_dut.state_q[0] == 2'd3));
      a_owned_state1 : assert (owned[1] == (u_dut.state_q[1] == 2'd3));
      a_order_land : assert (2'(claimed_q - landed_q) <= 2'(claimed_q - done_q));
      a_order_take : assert (2'(taken_q - done_q) <= 2'(claimed_q - done_q));
      a_free0 : assert ((u_dut.state_q[0] == 2'd0) == !in_use[0]);
      a_free1 : assert ((u_dut.state_q[1] == 2'd0) == !in_use[1]);
      a_landed0 : assert (!in_use[0] || u_dut.landed_q[0] == filled[0]);
      a_landed1 : assert (!in_use[1] || u_dut.landed_q[1] == filled[1]);
      a_wait0 : assert (!waiting_q[0] || (filled[0] && u_dut.state_q[0] == 2'd1));
      a_wait1 : assert (!waiting_q[1] || (filled[1] && u_dut.state_q[1] == 2'd1));
      a_fill0 : assert (!(filled[0] && u_dut.state_q[0] == 2'd1) || waiting_q[0]);
      a_fill1 : assert (!(filled[1] && u_dut.state_q[1] == 2'd1) || waiting_q[1]);
      a_in_use : assert (2'(claimed_q - done_q) <= 2'd2);
      a_order_take_landed : assert (2'(taken_q - done_q) <= 2'(landed_q - done_q));
    end
  end

  // A full or taken buffer holds a landed record, a filling one is not owned
  for (genvar b = 0; b < 2; b++) begin : g_state_helpers
    always_comb begin
      if (rst_ni) begin
        a_full_filled : assert (!(u_dut.state_q[b] inside {2'd2, 2'd3}) ||
            (filled[b] && !waiting_q[b] && u_dut.landed_q[b]));
        a_fill_not_owned : assert (u_dut.state_q[b] != 2'd1 || (in_use[b] && !owned[b]));
      end
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_buf
    for (genvar h = 0; h < 2; h++) begin : g_bank
      always_comb begin
        if (rst_ni) begin
          a_taken_no_write : assert (!(u_dut.state_q[b] == 2'd3 &&
              (u_dut.g_buf[b].g_bank[h].land_hit ||
               (u_dut.g_buf[b].g_bank[h].pass_hit && pass_we_i))));
        end
      end
    end
  end

  // One claimed record picked and followed to its release: the multiplier
  // takes it with the descriptor it was claimed with, in claim order
  logic tracking_q;
  logic [1:0] track_rec_q;
  desc_t track_desc_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tracking_q <= 1'b0;
    end else if (!tracking_q && claim_i && pick_i) begin
      tracking_q   <= 1'b1;
      track_rec_q  <= claimed_q;
      track_desc_q <= claim_desc_i;
    end else if (tracking_q && spec_done_i && done_q == track_rec_q) begin
      tracking_q <= 1'b0;
    end
  end

  always_comb begin
    if (rst_ni) begin
      a_desc_order : assert (!(tracking_q && spec_take_i && taken_q == track_rec_q) ||
          spec_desc == track_desc_q);
      a_track_in_use : assert (!tracking_q || 2'(track_rec_q - done_q) < 2'(claimed_q - done_q));
      a_track_stored : assert (!tracking_q || u_dut.desc_q[track_rec_q[0]] == track_desc_q);
    end
  end

  always_comb begin
    if (rst_ni) c_land_while_taken : cover (wr_en_i && owned != '0);
  end

endmodule
