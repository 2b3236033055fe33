// Row 21: the pre-pass with carry_q set at reset against the original. The
// waveform unit reads the energy only after it has started the pre-pass, so
// the energy is compared from the first start on and everything else always.
module m21_miter
  import fbk_pkg::*;
(
    input logic                clk_i,
    input logic                start_i,
    input logic                abort_i,
    input logic    [IDX_W-1:0] len_i,
    input logic    [IDX_W-1:0] size_i,
    input cpx_inv_t            ram_rdata_i
);

  logic started_q = 1'b0;
  logic rst_ni;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_ni = started_q;

  logic gold_en;
  logic gold_we;
  logic [INV_MAX_LOG2-1:0] gold_addr;
  logic gold_done;
  logic [ENERGY_W-1:0] gold_energy;
  logic [PEAK_W-1:0] gold_peak;
  logic [L1_W-1:0] gold_l1;
  logic mutant_en;
  logic mutant_we;
  logic [INV_MAX_LOG2-1:0] mutant_addr;
  logic mutant_done;
  logic [ENERGY_W-1:0] mutant_energy;
  logic [PEAK_W-1:0] mutant_peak;
  logic [L1_W-1:0] mutant_l1;

  fbk_wave_prepass u_gold (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (start_i),
      .abort_i    (abort_i),
      .len_i      (len_i),
      .size_i     (size_i),
      .ram_en_o   (gold_en),
      .ram_we_o   (gold_we),
      .ram_addr_o (gold_addr),
      .ram_rdata_i(ram_rdata_i),
      .done_o     (gold_done),
      .energy_o   (gold_energy),
      .peak_o     (gold_peak),
      .l1_o       (gold_l1)
  );

  fbk_wave_prepass_mutant u_mutant (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (start_i),
      .abort_i    (abort_i),
      .len_i      (len_i),
      .size_i     (size_i),
      .ram_en_o   (mutant_en),
      .ram_we_o   (mutant_we),
      .ram_addr_o (mutant_addr),
      .ram_rdata_i(ram_rdata_i),
      .done_o     (mutant_done),
      .energy_o   (mutant_energy),
      .peak_o     (mutant_peak),
      .l1_o       (mutant_l1)
  );

  // Seen a start before this cycle
  logic run_once_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) run_once_q <= 1'b0;
    else if (start_i) run_once_q <= 1'b1;
  end

  // Registers without a reset power up alike in both copies
  always_comb begin
    if (!rst_ni) begin
      assume (u_gold.re_q == u_mutant.re_q && u_gold.im_q == u_mutant.im_q);
      assume (u_gold.sq_re_q == u_mutant.sq_re_q && u_gold.sq_im_q == u_mutant.sq_im_q);
      assume (u_gold.abs_q == u_mutant.abs_q && u_gold.sq_sum_q == u_mutant.sq_sum_q);
      assume (u_gold.abs_d_q == u_mutant.abs_d_q);
    end
  end

  always_comb begin
    if (rst_ni) begin
      a_ram : assert ({gold_en, gold_we, gold_addr} == {mutant_en, mutant_we, mutant_addr});
      a_done : assert (gold_done == mutant_done);
      a_bounds : assert (gold_peak == mutant_peak && gold_l1 == mutant_l1);
      a_energy : assert (!run_once_q || gold_energy == mutant_energy);
    end
  end

  // Helper invariants: the copies differ only in the energy carry and the
  // high part of the energy, and only before the first start
  always_comb begin
    if (rst_ni) begin
      a_control : assert ({u_gold.run_q, u_gold.addr_q, u_gold.drain_q, u_gold.draining_q,
                           u_gold.done_q, u_gold.valid_q} ==
                          {u_mutant.run_q, u_mutant.addr_q, u_mutant.drain_q, u_mutant.draining_q,
                           u_mutant.done_q, u_mutant.valid_q});
      a_datapath : assert ({u_gold.re_q, u_gold.im_q, u_gold.sq_re_q, u_gold.sq_im_q, u_gold.abs_q,
                            u_gold.sq_sum_q, u_gold.abs_d_q} ==
                           {u_mutant.re_q, u_mutant.im_q, u_mutant.sq_re_q, u_mutant.sq_im_q,
                            u_mutant.abs_q, u_mutant.sq_sum_q, u_mutant.abs_d_q});
      a_sums : assert ({u_gold.e_low_q, u_gold.peak_q, u_gold.sum_q} ==
                       {u_mutant.e_low_q, u_mutant.peak_q, u_mutant.sum_q});
      a_carry : assert (!run_once_q || (u_gold.carry_q == u_mutant.carry_q &&
                                        u_gold.e_high_q == u_mutant.e_high_q));
    end
  end

endmodule
