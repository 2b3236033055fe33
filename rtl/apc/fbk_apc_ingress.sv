// Input stream of the adaptive engine. The shared framer registers and frames
// every beat, a PRI start takes the next record bank in turn when the wave unit
// offers a set and the bank is free, and the beats of the set's extended
// window are written one word per beat into that bank, blanked below M. A
// closed bank is read by the FIR engine until the scheduler releases it.
`include "fbk_assert.svh"

module fbk_apc_ingress
  import fbk_apc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Input stream
    input  logic [255:0] s_axis_tdata_i,
    input  logic         s_axis_tuser_i,
    input  logic         s_axis_tlast_i,
    input  logic         s_axis_tvalid_i,
    output logic         s_axis_tready_o,

    // Set a PRI start in this cycle takes, of which only the window, the
    // blanking and the channel mask are read here
    input logic     nxt_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input apc_set_t nxt_set_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // PRI start and acceptance
    output logic             pri_start_o,
    output logic             pri_accept_o,
    output logic             pri_bank_o,
    output logic [SEQ_W-1:0] pri_seq_o,
    output logic [SEQ_W-1:0] seq_o,

    // PRI close and bank ownership
    output logic        close_valid_o,
    output logic        close_bank_o,
    output logic [13:0] close_nrec_o,
    output logic [ 1:0] bank_busy_o,
    input  logic [ 1:0] bank_release_i,

    // Record reads
    input  logic                      rec_rd_i,
    input  logic                      rec_bank_i,
    input  logic     [REC_ADDR_W-1:0] rec_addr_i,
    output csample_t                  rec_data_o[NUM_CH],

    // Events
    output logic       evt_drop_overrun_o,
    output logic       evt_drop_inactive_o,
    output logic [3:0] evt_drop_count_o,
    output logic       evt_framing_o
);

  localparam int unsigned RST_UNIT_STAGES = 1;
  localparam int unsigned NUM_BANKS = 2;
  localparam int unsigned BEAT_W = NUM_CH * $bits(csample_t);
  localparam int unsigned NREC_W = 14;
  localparam int unsigned NREC_MAX = 8191;
  // Signed position t - R0 + N - 1, from -(2^POS_W) up past the window
  localparam int unsigned POS_SW = POS_W + 2;
  localparam int unsigned SPAN_W = 12;
  localparam int unsigned COUNT_W = 4;
  // Macro rows share a request register, which gives the two-cycle read
  localparam int unsigned BANK_GROUP_ROWS = 8;

  // Unit reset stage
  logic rst_n;

  fbk_rst_sync #(
      .STAGES(RST_UNIT_STAGES)
  ) u_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // TREADY leaves from a copy of the reset stage that drives nothing else.
  // The unit's reset net has a large tree, too slow for an output port.
  fbk_rst_sync #(
      .STAGES(RST_UNIT_STAGES)
  ) u_ready_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(s_axis_tready_o)
  );

  // Framed beat
  logic                         beat_valid;
  logic        [    BEAT_W-1:0] beat_data;
  logic                         beat_start;
  logic                         beat_cont;
  logic                         beat_close;
  logic                         beat_single;
  logic                         beat_framing;

  // Framer outputs that this unit does not use
  /* verilator lint_off UNUSEDSIGNAL */
  logic                         framed_last;
  logic                         framed_open;
  logic                         framed_stray;
  logic                         framed_cut;
  /* verilator lint_on UNUSEDSIGNAL */

  // Open PRI
  logic                         accept;
  logic                         keep_q;
  logic                         open_bank_q;
  logic        [    NREC_W-1:0] beats_q;
  logic        [    NREC_W-1:0] beats_next;
  logic signed [    POS_SW-1:0] next_pos_q;
  logic        [    SPAN_W-1:0] span_q;
  logic        [     POS_W-1:0] blank_q;
  logic        [     SEQ_W-1:0] seq_q;
  logic                         wr_ptr_q;

  // Window of the set at a start
  logic signed [    POS_SW-1:0] start_pos;
  logic signed [    POS_SW-1:0] start_next_pos;
  logic        [    SPAN_W-1:0] start_span;
  logic                         start_in_window;
  logic                         below_end;
  logic                         cont_in_window;

  // Write stage
  logic                         store_q;
  logic                         store_bank_q;
  logic        [REC_ADDR_W-1:0] store_addr_q;
  logic        [    BEAT_W-1:0] store_data_q;
  logic                         close_open_q;
  logic                         close_open_bank_q;
  logic        [    NREC_W-1:0] close_open_nrec_q;
  logic                         close_new_q;

  // Close output
  logic                         close_valid_d;
  logic                         close_bank_d;
  logic        [    NREC_W-1:0] close_nrec_d;
  logic                         close_valid_q;
  logic                         close_bank_q;
  logic        [    NREC_W-1:0] close_nrec_q;
  logic                         close_pend_q;
  logic                         close_pend_bank_q;

  // Bank state
  logic                         bank_free_q;
  logic        [ NUM_BANKS-1:0] busy_d;
  logic        [ NUM_BANKS-1:0] busy_q;
  logic        [ NUM_BANKS-1:0] closed_q;

  // Bank ports
  logic        [ NUM_BANKS-1:0] ram_en;
  logic        [ NUM_BANKS-1:0] ram_we;
  logic        [ NUM_BANKS-1:0] ram_rd;
  logic        [REC_ADDR_W-1:0] ram_addr          [NUM_BANKS];
  logic        [    BEAT_W-1:0] ram_rdata         [NUM_BANKS];
  logic        [REC_RD_LAT-1:0] rd_bank_q;
  logic        [    BEAT_W-1:0] rd_word;

  // Events
  logic                         evt_overrun_q;
  logic                         evt_inactive_q;
  logic        [   COUNT_W-1:0] evt_count_q;
  logic                         evt_framing_q;

  function automatic logic [COUNT_W-1:0] channel_count(input logic [NUM_CH-1:0] mask);
    logic [COUNT_W-1:0] count;
    count = '0;
    for (int c = 0; c < NUM_CH; c++) count = count + COUNT_W'(mask[c]);
    return count;
  endfunction

  fbk_pri_framer #(
      .DATA_W(BEAT_W)
  ) u_framer (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .s_axis_tdata_i (s_axis_tdata_i),
      .s_axis_tuser_i (s_axis_tuser_i),
      .s_axis_tlast_i (s_axis_tlast_i),
      .s_axis_tvalid_i(s_axis_tvalid_i),
      .beat_valid_o   (beat_valid),
      .beat_last_o    (framed_last),
      .beat_data_o    (beat_data),
      .open_o         (framed_open),
      .start_o        (beat_start),
      .cont_o         (beat_cont),
      .stray_o        (framed_stray),
      .cut_o          (framed_cut),
      .single_o       (beat_single),
      .close_o        (beat_close),
      .framing_o      (beat_framing)
  );

  // Acceptance
  assign accept = beat_start && nxt_valid_i && bank_free_q;

  assign pri_start_o = beat_start;
  assign pri_accept_o = accept;
  assign pri_bank_o = wr_ptr_q;
  assign pri_seq_o = seq_q;
  assign seq_o = seq_q;

  // Window bounds, once per PRI. The start beat sits at N - 1 - R0, which is
  // always below the span L + 3 (N - 1), so it is kept exactly when R0 < N.
  assign start_pos = POS_SW'(nxt_set_i.n) + ~POS_SW'(nxt_set_i.r0);
  assign start_next_pos = POS_SW'(nxt_set_i.n) - POS_SW'(nxt_set_i.r0);
  assign start_span = SPAN_W'(nxt_set_i.l) + SPAN_W'({nxt_set_i.n, 1'b0}) + SPAN_W'(nxt_set_i.n) -
      SPAN_W'(3);
  assign start_in_window = POS_W'(nxt_set_i.r0) < POS_W'(nxt_set_i.n);
  assign below_end = next_pos_q < $signed(POS_SW'(span_q));
  assign cont_in_window = !next_pos_q[POS_SW-1] && below_end;

  assign beats_next = (beats_q == NREC_W'(NREC_MAX)) ? beats_q : beats_q + 1'b1;

  // Open PRI
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      keep_q      <= 1'b0;
      open_bank_q <= 1'b0;
      beats_q     <= '0;
      next_pos_q  <= '0;
      span_q      <= '0;
      blank_q     <= '0;
      seq_q       <= '0;
      wr_ptr_q    <= 1'b0;
    end else begin
      if (beat_start) begin
        keep_q      <= accept;
        open_bank_q <= wr_ptr_q;
        beats_q     <= NREC_W'(1);
        seq_q       <= seq_q + 1'b1;
      end else if (beat_cont) begin
        beats_q <= beats_next;
        if (below_end) next_pos_q <= next_pos_q + 1'b1;
      end
      if (accept) begin
        next_pos_q <= start_next_pos;
        span_q     <= start_span;
        blank_q    <= nxt_set_i.m;
        wr_ptr_q   <= !wr_ptr_q;
      end
    end
  end

  // Write stage
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      store_q           <= 1'b0;
      store_bank_q      <= 1'b0;
      store_addr_q      <= '0;
      close_open_q      <= 1'b0;
      close_open_bank_q <= 1'b0;
      close_open_nrec_q <= '0;
      close_new_q       <= 1'b0;
    end else begin
      store_q           <= accept && start_in_window || beat_cont && keep_q && cont_in_window;
      store_bank_q      <= beat_start ? wr_ptr_q : open_bank_q;
      store_addr_q      <= REC_ADDR_W'(beat_start ? start_pos : next_pos_q);
      close_open_q      <= beat_close && keep_q;
      close_open_bank_q <= open_bank_q;
      close_open_nrec_q <= beat_start ? beats_q : beats_next;
      close_new_q       <= accept && beat_single;
    end
  end

  // Blanked samples are written as zero
  always_ff @(posedge clk_i) begin
    if (beat_valid) begin
      if (beat_start ? (nxt_set_i.m != '0) : (beats_q < NREC_W'(blank_q))) begin
        store_data_q <= '0;
      end else begin
        store_data_q <= beat_data;
      end
    end
  end

  // Close output. A TUSER beat that cuts an open PRI and is itself a
  // one-beat PRI closes two banks, so the second close leaves a cycle later.
  // No close can follow within that cycle, because both banks are then busy.
  always_comb begin
    close_valid_d = close_open_q || close_new_q || close_pend_q;
    close_bank_d  = close_pend_bank_q;
    close_nrec_d  = NREC_W'(1);
    if (close_open_q) begin
      close_bank_d = close_open_bank_q;
      close_nrec_d = close_open_nrec_q;
    end else if (close_new_q) begin
      close_bank_d = store_bank_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      close_valid_q     <= 1'b0;
      close_bank_q      <= 1'b0;
      close_nrec_q      <= '0;
      close_pend_q      <= 1'b0;
      close_pend_bank_q <= 1'b0;
    end else begin
      close_valid_q     <= close_valid_d;
      close_pend_q      <= close_open_q && close_new_q;
      close_pend_bank_q <= store_bank_q;
      if (close_valid_d) begin
        close_bank_q <= close_bank_d;
        close_nrec_q <= close_nrec_d;
      end
    end
  end

  assign close_valid_o = close_valid_q;
  assign close_bank_o  = close_bank_q;
  assign close_nrec_o  = close_nrec_q;

  // The bank the next PRI would take is known a cycle ahead, so acceptance
  // is a single gate behind nxt_valid_i
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      busy_d[b] = busy_q[b];
      if (accept && wr_ptr_q == 1'(b)) busy_d[b] = 1'b1;
      if (bank_release_i[b]) busy_d[b] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) bank_free_q <= 1'b1;
    else bank_free_q <= !busy_d[wr_ptr_q^accept];
  end

  assign bank_busy_o = busy_q;

  // Record banks
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        busy_q[b]   <= 1'b0;
        closed_q[b] <= 1'b0;
      end else begin
        busy_q[b] <= busy_d[b];
        if (close_valid_d && close_bank_d == 1'(b)) closed_q[b] <= 1'b1;
        else if (bank_release_i[b]) closed_q[b] <= 1'b0;
      end
    end

    assign ram_we[b]   = store_q && (store_bank_q == 1'(b));
    assign ram_rd[b]   = rec_rd_i && (rec_bank_i == 1'(b));
    assign ram_en[b]   = ram_we[b] || ram_rd[b];
    assign ram_addr[b] = ram_we[b] ? store_addr_q : rec_addr_i;

    fbk_ram_1p #(
        .DEPTH     (REC_DEPTH),
        .WIDTH     (BEAT_W),
        .GROUP_ROWS(BANK_GROUP_ROWS)
    ) u_bank (
        .clk_i  (clk_i),
        .rst_ni (rst_n),
        .en_i   (ram_en[b]),
        .we_i   (ram_we[b]),
        .addr_i (ram_addr[b]),
        .wdata_i(store_data_q),
        .rdata_o(ram_rdata[b])
    );

    `FBK_ASSERT(a_one_port_use, !(ram_we[b] && ram_rd[b]), clk_i, rst_n)
    `FBK_ASSERT(a_write_only_open, ram_we[b] |-> busy_q[b] && !closed_q[b], clk_i, rst_n)
    `FBK_ASSERT(a_read_only_closed, ram_rd[b] |-> closed_q[b], clk_i, rst_n)
    `FBK_ASSERT(a_release_only_closed, bank_release_i[b] |-> closed_q[b], clk_i, rst_n)
    `FBK_ASSERT(a_closed_is_busy, closed_q[b] |-> busy_q[b], clk_i, rst_n)

    // Under Verilator every iteration of a generate loop can share one $rose
    // register, so each bank keeps its own previous closed flag for the cover
`ifdef FBK_ASSERTIONS_ON
    logic past_closed_q;

    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) past_closed_q <= 1'b0;
      else past_closed_q <= closed_q[b];
    end
`endif

    `FBK_COVER(c_release_on_close, bank_release_i[b] && closed_q[b] && !past_closed_q, clk_i, rst_n)
    `FBK_COVER(c_read, ram_rd[b], clk_i, rst_n)
  end

  // Read data, two cycles after the request
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) rd_bank_q <= '0;
    else rd_bank_q <= {rd_bank_q[REC_RD_LAT-2:0], rec_bank_i};
  end

  assign rd_word = ram_rdata[rd_bank_q[REC_RD_LAT-1]];

  // Channel c keeps I in the low half of its 32 bits
  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      rec_data_o[c].re = rd_word[32*c+:SAMPLE_W];
      rec_data_o[c].im = rd_word[32*c+SAMPLE_W+:SAMPLE_W];
    end
  end

  // Events, from a register a cycle after the decode
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      evt_overrun_q  <= 1'b0;
      evt_inactive_q <= 1'b0;
      evt_count_q    <= '0;
      evt_framing_q  <= 1'b0;
    end else begin
      evt_overrun_q  <= beat_start && nxt_valid_i && !bank_free_q;
      evt_inactive_q <= beat_start && !nxt_valid_i;
      evt_framing_q  <= beat_framing;
      if (beat_start) evt_count_q <= channel_count(nxt_set_i.chmask);
    end
  end

  assign evt_drop_overrun_o  = evt_overrun_q;
  assign evt_drop_inactive_o = evt_inactive_q;
  assign evt_drop_count_o    = evt_count_q;
  assign evt_framing_o       = evt_framing_q;

  // Assertions
  `FBK_ASSERT(a_tready_high, $past(rst_n) |-> s_axis_tready_o, clk_i, rst_n)
  `FBK_ASSERT(a_accept_on_start, pri_accept_o |-> pri_start_o, clk_i, rst_n)
  `FBK_ASSERT(a_free_is_next_bank, bank_free_q == !busy_q[wr_ptr_q], clk_i, rst_n)
  `FBK_ASSERT(
      a_accept_set,
      accept |-> nxt_set_i.n >= N_W'(N_MIN) && nxt_set_i.n <= N_W'(N_MAX) && nxt_set_i.l != '0 && nxt_set_i.chmask != '0,
      clk_i, rst_n)
  `FBK_ASSERT(a_span_fits, keep_q |-> span_q <= SPAN_W'(REC_DEPTH), clk_i, rst_n)
  `FBK_ASSERT(a_write_in_range, store_q |-> store_addr_q < REC_ADDR_W'(REC_DEPTH), clk_i, rst_n)
  `FBK_ASSERT(a_read_in_range, rec_rd_i |-> rec_addr_i < REC_ADDR_W'(REC_DEPTH), clk_i, rst_n)
  `FBK_ASSERT(a_one_drop_cause, !(evt_overrun_q && evt_inactive_q), clk_i, rst_n)
  `FBK_ASSERT(a_close_backlog, !(close_pend_q && (close_open_q || close_new_q)), clk_i, rst_n)
  `FBK_ASSERT(a_close_owned, close_valid_o |-> closed_q[close_bank_o], clk_i, rst_n)
  `FBK_ASSERT(a_close_nrec,
              close_valid_o |-> close_nrec_o != '0 && close_nrec_o <= NREC_W'(NREC_MAX), clk_i,
              rst_n)
  `FBK_ASSERT_KNOWN(a_known_start, {pri_start_o, pri_accept_o, pri_bank_o, pri_seq_o, seq_o},
                    clk_i, rst_n)
  `FBK_ASSERT_KNOWN(a_known_close, {close_valid_o, bank_busy_o, s_axis_tready_o}, clk_i, rst_n)
  `FBK_ASSERT_KNOWN(a_known_close_info, close_valid_o ? {close_bank_o, close_nrec_o} : '0, clk_i,
                    rst_n)
  `FBK_ASSERT_KNOWN(a_known_evt, {evt_drop_overrun_o, evt_drop_inactive_o, evt_framing_o}, clk_i,
                    rst_n)
  `FBK_ASSERT_KNOWN(a_known_count, evt_drop_count_o, clk_i, rst_n)

  `FBK_COVER(c_accept, accept, clk_i, rst_n)
  `FBK_COVER(c_drop_overrun, evt_drop_overrun_o, clk_i, rst_n)
  `FBK_COVER(c_drop_inactive, evt_drop_inactive_o, clk_i, rst_n)
  `FBK_COVER(c_cut_kept, beat_start && beat_close && keep_q, clk_i, rst_n)
  `FBK_COVER(c_double_close, close_pend_q, clk_i, rst_n)
  `FBK_COVER(c_full_window, store_q && store_addr_q == REC_ADDR_W'(span_q - 1'b1), clk_i, rst_n)
  `FBK_COVER(c_start_kept, accept && start_in_window, clk_i, rst_n)

endmodule
