// RAMs of one waveform slot: replica and spectrum, gain table and folded
// table. Each RAM has one port, shared by the table port, the waveform passes
// and the reads of the other units. The slot state keeps these apart, so the
// port mux is a plain priority select that the assertions check. The replica
// and gain RAMs register the request beside their macro groups, so their reads
// return two cycles after the request.
module fbk_wave_slot
  import fbk_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  slot_state_e                    state_i,
    // Table port
    input  logic                           tbl_en_i,
    input  logic                           tbl_gain_i,
    input  logic        [INV_MAX_LOG2-1:0] tbl_addr_i,
    input  logic        [            31:0] tbl_data_i,
    // Waveform passes
    input  logic                           pass_en_i,
    input  logic                           pass_we_i,
    input  logic        [INV_MAX_LOG2-1:0] pass_addr_i,
    input  cpx_inv_t                       pass_wdata_i,
    input  logic                           fold_we_i,
    input  logic        [FWD_MAX_LOG2-1:0] fold_waddr_i,
    input  fold_t                          fold_wdata_i,
    // Reads from other units
    input  logic                           rep_rd_en_i,
    input  logic        [INV_MAX_LOG2-1:0] rep_rd_addr_i,
    input  logic                           fold_rd_en_i,
    input  logic        [FWD_MAX_LOG2-1:0] fold_rd_addr_i,
    input  logic                           gain_rd_en_i,
    input  logic        [ GAIN_ADDR_W-1:0] gain_rd_addr_i,
    output cpx_inv_t                       rep_rdata_o,
    output fold_t                          fold_rdata_o,
    output logic        [      GAIN_W-1:0] gain_rdata_o
);

  `include "fbk_assert.svh"

  // Macro rows behind one request register, eight macros in either RAM
  localparam int unsigned REP_GROUP_ROWS = 8;
  localparam int unsigned GAIN_GROUP_ROWS = 4;

  // Replica and spectrum
  logic tbl_rep;
  logic rep_en;
  logic rep_we;
  logic [INV_MAX_LOG2-1:0] rep_addr;
  cpx_inv_t rep_wdata;
  cpx_inv_t tbl_sample;

  assign tbl_rep = tbl_en_i && !tbl_gain_i;
  assign tbl_sample.re = INV_W'($signed(tbl_data_i[SAMPLE_W-1:0]));
  assign tbl_sample.im = INV_W'($signed(tbl_data_i[2*SAMPLE_W-1:SAMPLE_W]));

  always_comb begin
    rep_en = 1'b1;
    rep_we = 1'b0;
    rep_addr = rep_rd_addr_i;
    rep_wdata = pass_wdata_i;
    if (tbl_rep) begin
      rep_we = 1'b1;
      rep_addr = tbl_addr_i;
      rep_wdata = tbl_sample;
    end else if (pass_en_i) begin
      rep_we   = pass_we_i;
      rep_addr = pass_addr_i;
    end else begin
      rep_en = rep_rd_en_i;
    end
  end

  fbk_ram_1p #(
      .DEPTH     (INV_MAX_N),
      .WIDTH     ($bits(cpx_inv_t)),
      .GROUP_ROWS(REP_GROUP_ROWS)
  ) u_rep_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (rep_en),
      .we_i   (rep_we),
      .addr_i (rep_addr),
      .wdata_i(rep_wdata),
      .rdata_o(rep_rdata_o)
  );

  // Gain table
  logic tbl_gain;

  assign tbl_gain = tbl_en_i && tbl_gain_i;

  fbk_ram_1p #(
      .DEPTH     (GAIN_MAX_N),
      .WIDTH     (GAIN_W),
      .GROUP_ROWS(GAIN_GROUP_ROWS)
  ) u_gain_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (tbl_gain || gain_rd_en_i),
      .we_i   (tbl_gain),
      .addr_i (tbl_gain ? tbl_addr_i[GAIN_ADDR_W-1:0] : gain_rd_addr_i),
      .wdata_i(tbl_data_i[GAIN_W-1:0]),
      .rdata_o(gain_rdata_o)
  );

  // Folded table
  fbk_ram_1p #(
      .DEPTH(FWD_MAX_N),
      .WIDTH($bits(fold_t))
  ) u_fold_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (fold_we_i || fold_rd_en_i),
      .we_i   (fold_we_i),
      .addr_i (fold_we_i ? fold_waddr_i : fold_rd_addr_i),
      .wdata_i(fold_wdata_i),
      .rdata_o(fold_rdata_o)
  );

  // Assertions
  `FBK_ASSERT(a_tbl_free, tbl_en_i |-> state_i == SLOT_FREE)
  `FBK_ASSERT(a_pass_computing, pass_en_i || fold_we_i |-> state_i == SLOT_COMPUTING)
  `FBK_ASSERT(a_tbl_pass_apart, !(tbl_rep && pass_en_i))
  `FBK_ASSERT(a_rep_read_no_write, rep_rd_en_i |-> !tbl_rep && !(pass_en_i && pass_we_i))
  `FBK_ASSERT(a_rep_read_no_pass, rep_rd_en_i |-> !pass_en_i)
  `FBK_ASSERT(a_fold_read_no_write, fold_rd_en_i |-> !fold_we_i)
  `FBK_ASSERT(a_gain_read_no_write, gain_rd_en_i |-> !tbl_gain)
  `FBK_ASSERT(a_gain_read_in_use, gain_rd_en_i |-> state_i inside {SLOT_ACTIVE, SLOT_RETIRED})

endmodule
