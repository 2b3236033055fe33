// Waveform sets of the adaptive engine: the shadow taps, the derivation for
// COMMIT, and the pending, active and per-bank sets. COMMIT loads the pending
// set from the shadow registers, the shadow taps and the derived values, a
// PRI start makes it active, and an accepted PRI copies the set it takes into
// its record bank, where it holds until the bank is accepted again.
module fbk_apc_wave
  import fbk_apc_pkg::*;
  import fbk_apc_regs_pkg::PRI_CYC_W;
#(
    parameter int unsigned RST_STAGES = 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Shadow taps through the registers
    input  logic                 tap_we_i,
    input  logic     [TAP_W-1:0] tap_addr_i,
    input  csample_t             tap_wdata_i,
    output csample_t             tap_rdata_o,
    output csample_t             act_tap_rdata_o,

    // Shadow registers, derived fields zero
    /* verilator lint_off UNUSEDSIGNAL */
    input apc_set_t                 sh_set_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     [PRI_CYC_W-1:0] sh_pri_cycles_i,

    // Derivation for COMMIT
    input  logic                derive_req_i,
    output logic                derive_done_o,
    output logic [ENERGY_W-1:0] derive_es_o,
    output fp_t                 derive_inv_o,
    output fp_t                 derive_sqrt_o,

    // Commands and swap
    input  logic commit_i,
    input  logic abort_i,
    output logic pending_o,
    output logic active_valid_o,
    output logic swap_o,

    // Set a PRI start takes
    output logic     nxt_valid_o,
    output apc_set_t nxt_set_o,

    // PRI acceptance and close
    input logic             pri_start_i,
    input logic             pri_accept_i,
    input logic             pri_bank_i,
    input logic [SEQ_W-1:0] pri_seq_i,
    input logic             close_valid_i,
    input logic             close_bank_i,
    input logic [  POS_W:0] close_nrec_i,

    // Bank sets
    output apc_set_t  [1:0] set_o,
    output apc_taps_t [1:0] taps_o,

    // Active set for read-back
    output apc_set_t                 act_set_o,
    output logic     [PRI_CYC_W-1:0] act_pri_cycles_o,
    output logic     [ ENERGY_W-1:0] act_es_o
);

  `include "fbk_assert.svh"

  localparam int unsigned NUM_BANKS = 2;

  // A set with what travels beside it
  typedef struct packed {
    apc_set_t             set;
    logic [PRI_CYC_W-1:0] pri_cycles;
    logic [ENERGY_W-1:0]  es;
  } held_set_t;

  logic rst_n;

  fbk_rst_sync #(
      .STAGES(RST_STAGES)
  ) u_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // Shadow taps
  apc_taps_t sh_taps_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      sh_taps_q <= '0;
    end else if (tap_we_i) begin
      sh_taps_q[tap_addr_i] <= tap_wdata_i;
    end
  end

  // Derivation
  logic [ENERGY_W-1:0] derive_es;
  fp_t                 derive_inv;
  fp_t                 derive_sqrt;

  fbk_apc_wave_derive u_derive (
      .clk_i (clk_i),
      .rst_ni(rst_n),
      .req_i (derive_req_i),
      .n_i   (sh_set_i.n),
      .taps_i(sh_taps_q),
      .done_o(derive_done_o),
      .es_o  (derive_es),
      .inv_o (derive_inv),
      .sqrt_o(derive_sqrt)
  );

  assign derive_es_o   = derive_es;
  assign derive_inv_o  = derive_inv;
  assign derive_sqrt_o = derive_sqrt;

  // Set that COMMIT makes pending
  held_set_t commit_set;

  always_comb begin
    commit_set.set = sh_set_i;
    commit_set.set.n_rec = '0;
    commit_set.set.inv_es = derive_inv;
    commit_set.set.sqrt_es = derive_sqrt;
    commit_set.set.seq = '0;
    commit_set.pri_cycles = sh_pri_cycles_i;
    commit_set.es = derive_es;
  end

  // Pending and active sets
  logic      pending_q;
  logic      active_valid_q;
  held_set_t pend_q;
  apc_taps_t pend_taps_q;
  held_set_t act_q;
  apc_taps_t act_taps_q;
  logic      swap;

  assign swap = pri_start_i && pending_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
      active_valid_q <= 1'b0;
    end else begin
      if (commit_i) begin
        pending_q <= 1'b1;
      end else if (abort_i || pri_start_i) begin
        pending_q <= 1'b0;
      end
      if (swap) begin
        active_valid_q <= 1'b1;
      end
    end
  end

  // The pending set is only ever read while pending_q is set
  always_ff @(posedge clk_i) begin
    if (commit_i) begin
      pend_q <= commit_set;
      pend_taps_q <= sh_taps_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      act_q <= '0;
      act_taps_q <= '0;
    end else if (swap) begin
      act_q <= pend_q;
      act_taps_q <= pend_taps_q;
    end
  end

  // Set of a PRI start in this cycle
  apc_set_t  nxt_set;
  apc_taps_t nxt_taps;

  always_comb begin
    nxt_set  = act_q.set;
    nxt_taps = act_taps_q;
    if (pending_q) begin
      nxt_set  = pend_q.set;
      nxt_taps = pend_taps_q;
    end else if (!active_valid_q) begin
      nxt_set = '0;
      nxt_set.chmask = sh_set_i.chmask;
    end
  end

  // Bank sets. A one-beat PRI is accepted and closed in the same cycle.
  apc_set_t  [NUM_BANKS-1:0] bank_set_q;
  apc_taps_t [NUM_BANKS-1:0] bank_taps_q;
  logic      [NUM_BANKS-1:0] bank_accept;
  logic      [NUM_BANKS-1:0] bank_close;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    assign bank_accept[bank] = pri_accept_i && (pri_bank_i == 1'(bank));
    assign bank_close[bank]  = close_valid_i && (close_bank_i == 1'(bank));

    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        bank_set_q[bank]  <= '0;
        bank_taps_q[bank] <= '0;
      end else if (bank_accept[bank]) begin
        bank_set_q[bank] <= nxt_set;
        bank_set_q[bank].seq <= pri_seq_i;
        bank_set_q[bank].n_rec <= bank_close[bank] ? close_nrec_i : '0;
        bank_taps_q[bank] <= nxt_taps;
      end else if (bank_close[bank]) begin
        bank_set_q[bank].n_rec <= close_nrec_i;
      end
    end

    // Under Verilator every iteration of a generate loop can share one $stable
    // register, so each bank keeps its own previous set and taps for the checks
`ifdef FBK_ASSERTIONS_ON
    apc_set_t  past_set_q;
    apc_taps_t past_taps_q;

    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        past_set_q  <= '0;
        past_taps_q <= '0;
      end else begin
        past_set_q  <= bank_set_q[bank];
        past_taps_q <= bank_taps_q[bank];
      end
    end
`endif

    `FBK_ASSERT(a_bank_set_held,
                !bank_accept[bank] && !bank_close[bank] |=> bank_set_q[bank] === past_set_q, clk_i,
                rst_n)
    `FBK_ASSERT(a_bank_taps_held, !bank_accept[bank] |=> bank_taps_q[bank] === past_taps_q, clk_i,
                rst_n)
    `FBK_COVER(c_accept_close, bank_accept[bank] && bank_close[bank], clk_i, rst_n)
  end

  // Outputs
  assign tap_rdata_o      = sh_taps_q[tap_addr_i];
  assign act_tap_rdata_o  = act_taps_q[tap_addr_i];
  assign pending_o        = pending_q;
  assign active_valid_o   = active_valid_q;
  assign swap_o           = swap;
  assign nxt_valid_o      = pending_q || active_valid_q;
  assign nxt_set_o        = nxt_set;
  assign set_o            = bank_set_q;
  assign taps_o           = bank_taps_q;
  assign act_set_o        = act_q.set;
  assign act_pri_cycles_o = act_q.pri_cycles;
  assign act_es_o         = act_q.es;

  // Assertions
  `FBK_ASSERT(a_commit_not_pending, commit_i |-> !pending_q, clk_i, rst_n)
  `FBK_ASSERT(a_one_command, !(commit_i && abort_i), clk_i, rst_n)
  `FBK_ASSERT(a_pending_from_commit, $rose(pending_q) |-> $past(commit_i), clk_i, rst_n)
  `FBK_ASSERT(a_pending_cleared, $fell(pending_q) |-> $past(abort_i || pri_start_i), clk_i, rst_n)
  `FBK_ASSERT(a_active_stays, active_valid_q |=> active_valid_q, clk_i, rst_n)
  `FBK_ASSERT(a_swap_result, swap |=> active_valid_q && !pending_q, clk_i, rst_n)
  `FBK_ASSERT(a_active_held, !swap |=> $stable(act_q) && $stable(act_taps_q), clk_i, rst_n)
  `FBK_ASSERT(a_accept_valid, pri_accept_i |-> nxt_valid_o, clk_i, rst_n)
  `FBK_ASSERT_KNOWN(a_pending_known, pending_q, clk_i, rst_n)
  `FBK_ASSERT_KNOWN(a_swap_known, swap, clk_i, rst_n)
  `FBK_ASSERT_KNOWN(a_accept_known, pri_accept_i, clk_i, rst_n)
  `FBK_ASSERT_KNOWN(a_close_known, close_valid_i, clk_i, rst_n)
  `FBK_COVER(c_swap, swap, clk_i, rst_n)
  `FBK_COVER(c_commit_at_start, commit_i && pri_start_i, clk_i, rst_n)
  `FBK_COVER(c_abort_at_start, abort_i && swap, clk_i, rst_n)
  `FBK_COVER(c_accept_inactive, pri_start_i && !pending_q && !active_valid_q, clk_i, rst_n)

endmodule
