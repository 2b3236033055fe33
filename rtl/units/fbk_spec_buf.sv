// Two spectrum buffers used in turn. A buffer is claimed when its record
// enters the forward pipeline, filled as the spectrum lands, full once the
// statistics are in, taken by the multiplier and freed when it is done. All
// of this happens in record order, so one pointer per step names the buffer.
module fbk_spec_buf
  import fbk_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // Claim at record start
    output logic                        ready_o,
    input  logic                        claim_i,
    input  desc_t                       claim_desc_i,
    // Landing spectrum
    input  logic                        wr_en_i,
    input  logic                        wr_last_i,
    input  logic     [FWD_MAX_LOG2-1:0] wr_addr_i,
    input  cpx_fwd_t                    wr_data_i,
    output logic                        land_slot_o,
    input  logic                        stats_valid_i,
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
  localparam int unsigned WORD_W = $bits(cpx_fwd_t);

  typedef enum logic [1:0] {
    BUF_FREE  = 2'd0,
    BUF_FILL  = 2'd1,
    BUF_FULL  = 2'd2,
    BUF_TAKEN = 2'd3
  } buf_state_e;

  buf_state_e state_d[NUM_BUFS];
  buf_state_e state_q[NUM_BUFS];
  logic claim_ptr_q;
  logic land_ptr_q;
  logic stats_ptr_q;
  logic take_ptr_q;
  logic done_ptr_q;
  logic rd_sel_q;
  desc_t desc_q[NUM_BUFS];
  stats_t stats_q[NUM_BUFS];
  logic [WORD_W-1:0] rdata[NUM_BUFS];

  // Buffer states
  always_comb begin
    state_d = state_q;
    if (claim_i) state_d[claim_ptr_q] = BUF_FILL;
    if (stats_valid_i) state_d[stats_ptr_q] = BUF_FULL;
    if (spec_take_i) state_d[take_ptr_q] = BUF_TAKEN;
    if (spec_done_i) state_d[done_ptr_q] = BUF_FREE;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= '{default: BUF_FREE};
      claim_ptr_q <= 1'b0;
      land_ptr_q  <= 1'b0;
      stats_ptr_q <= 1'b0;
      take_ptr_q  <= 1'b0;
      done_ptr_q  <= 1'b0;
      rd_sel_q    <= 1'b0;
    end else begin
      state_q <= state_d;
      if (claim_i) claim_ptr_q <= !claim_ptr_q;
      if (wr_en_i && wr_last_i) land_ptr_q <= !land_ptr_q;
      if (stats_valid_i) stats_ptr_q <= !stats_ptr_q;
      if (spec_take_i) take_ptr_q <= !take_ptr_q;
      if (spec_done_i) done_ptr_q <= !done_ptr_q;
      if (spec_rd_en_i) rd_sel_q <= done_ptr_q;
    end
  end

  // Record descriptors and statistics
  always_ff @(posedge clk_i) begin
    if (claim_i) desc_q[claim_ptr_q] <= claim_desc_i;
    if (stats_valid_i) stats_q[stats_ptr_q] <= stats_i;
  end

  assign ready_o      = (state_q[claim_ptr_q] == BUF_FREE);
  assign land_slot_o  = desc_q[land_ptr_q].slot;
  assign spec_valid_o = (state_q[take_ptr_q] == BUF_FULL);
  assign spec_desc_o  = desc_q[take_ptr_q];
  assign spec_stats_o = stats_q[take_ptr_q];
  assign idle_o       = (state_q[0] == BUF_FREE) && (state_q[1] == BUF_FREE);

  // Buffer RAMs, written by the landing spectrum and read by the multiplier
  for (genvar b = 0; b < NUM_BUFS; b++) begin : g_buf
    logic write;
    logic read;

    assign write = wr_en_i && (land_ptr_q == 1'(b));
    assign read  = spec_rd_en_i && (done_ptr_q == 1'(b));

    fbk_ram_1p #(
        .DEPTH(FWD_MAX_N),
        .WIDTH(WORD_W)
    ) u_ram (
        .clk_i  (clk_i),
        .en_i   (write || read),
        .we_i   (write),
        .addr_i (write ? wr_addr_i : spec_rd_addr_i),
        .wdata_i(wr_data_i),
        .rdata_o(rdata[b])
    );

    `FBK_ASSERT(a_one_access, !(write && read))
  end

  assign spec_rd_data_o = rd_sel_q ? rdata[1] : rdata[0];

  // Ownership
  `FBK_ASSERT(a_claim_free, claim_i |-> ready_o)
  `FBK_ASSERT(a_write_filling, wr_en_i |-> state_q[land_ptr_q] == BUF_FILL)
  `FBK_ASSERT(a_stats_filling, stats_valid_i |-> state_q[stats_ptr_q] == BUF_FILL)
  `FBK_ASSERT(a_take_full, spec_take_i |-> spec_valid_o)
  `FBK_ASSERT(a_done_taken, spec_done_i |-> state_q[done_ptr_q] == BUF_TAKEN)
  `FBK_ASSERT(a_read_taken, spec_rd_en_i |-> state_q[done_ptr_q] == BUF_TAKEN)
  `FBK_ASSERT(a_read_known, spec_rd_en_i |-> !$isunknown(spec_rd_addr_i))
  `FBK_COVER(c_both_waiting, state_q[0] == BUF_FULL && state_q[1] == BUF_FULL)
  `FBK_COVER(c_fill_while_taken, wr_en_i && state_q[!land_ptr_q] == BUF_TAKEN)
  `FBK_COVER(c_claim_on_done, claim_i && spec_done_i)
  `FBK_ASSERT_KNOWN(a_ctrl_known, {claim_i, wr_en_i, stats_valid_i, spec_take_i, spec_done_i,
                                   spec_rd_en_i})
  `FBK_ASSERT_KNOWN(a_out_known, {ready_o, spec_valid_o, idle_o})
  `FBK_ASSERT(a_spec_known, spec_valid_o |-> !$isunknown({spec_desc_o, spec_stats_o}))

endmodule
