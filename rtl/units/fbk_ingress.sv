// Input framer with two record banks. Every AXIS beat is registered and framed
// into PRIs by the shared framer and, for an accepted PRI, written at its beat
// index into the bank taken at the PRI start. Banks are taken and freed in
// turn, so the reader follows the same alternation and always finds the
// oldest closed PRI next.
`include "fbk_assert.svh"

module fbk_ingress
  import fbk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Input stream
    input  logic [255:0] s_axis_tdata_i,
    input  logic         s_axis_tuser_i,
    input  logic         s_axis_tlast_i,
    input  logic         s_axis_tvalid_i,
    output logic         s_axis_tready_o,

    // Configuration a PRI start would take
    input logic     nxt_valid_i,
    input regset_t  nxt_rs_i,
    input wavecfg_t nxt_wc_i,
    input logic     nxt_slot_i,

    // PRI acceptance and events
    output logic       pri_start_o,
    output logic       pri_accept_o,
    output ing_event_t evt_o,

    // Record stream
    input  logic   fwd_ready_i,
    output logic   rd_valid_o,
    output logic   rd_sof_o,
    output logic   rd_eof_o,
    output cpx16_t rd_data_o,
    output desc_t  rd_desc_o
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

  localparam int unsigned NUM_BANKS = 2;
  localparam int unsigned BANK_DEPTH = FWD_MAX_N;
  localparam int unsigned BANK_W = NUM_CH * $bits(cpx16_t);
  localparam int unsigned ADDR_W = FWD_MAX_LOG2;
  // Eight macro rows share a request register, as in the replica RAM
  localparam int unsigned BANK_GROUP_ROWS = 8;

  // Framed beat
  logic                  beat_last;
  logic  [   BANK_W-1:0] beat_data;
  logic                  pri_open;

  // Framer outputs that this unit does not use
  /* verilator lint_off UNUSEDSIGNAL */
  logic                  framed_valid;
  logic                  framed_single;
  logic                  framed_close;
  logic                  framed_error;
  /* verilator lint_on UNUSEDSIGNAL */

  // Open PRI
  logic                  keep_q;
  logic                  keep_d;
  logic                  open_bank_q;
  logic                  open_bank_d;
  logic  [    REC_W-1:0] open_nrec_q;
  logic  [    REC_W-1:0] open_nrec_d;
  logic  [    REC_W-2:0] open_m_q;
  logic  [    REC_W-2:0] open_m_d;
  logic  [    REC_W-1:0] count_q;
  logic  [    REC_W-1:0] count_d;
  logic  [    SEQ_W-1:0] seq_q;
  logic                  wr_ptr_q;
  logic                  short_pend_q;
  logic                  short_pend_d;

  // Bank state
  logic                  bank_free_q;
  logic  [NUM_BANKS-1:0] busy_d;
  logic  [NUM_BANKS-1:0] busy_q;
  logic  [NUM_BANKS-1:0] closed_q;
  logic  [NUM_BANKS-1:0] release_bank;
  desc_t                 bank_desc_q   [NUM_BANKS];
  logic  [NUM_BANKS-1:0] closed_d1_q;
  logic  [NUM_BANKS-1:0] closed_d2_q;
  logic  [NUM_BANKS-1:0] bank_ready;

  // Largest kept sample magnitude per bank and channel
  logic  [ SAMPLE_W-1:0] beat_re_mag_q [   NUM_CH];
  logic  [ SAMPLE_W-1:0] beat_im_mag_q [   NUM_CH];
  logic  [ SAMPLE_W-1:0] mag_q         [   NUM_CH];
  logic                  mag_valid_q;
  logic                  mag_bank_q;
  logic  [ SAMPLE_W-1:0] bank_max_q    [NUM_BANKS] [NUM_CH];
  desc_t                 reader_desc;

  // Beat decode
  logic                  beat_start;
  logic                  beat_cont;
  logic                  beat_stray;
  logic                  close_prev;
  logic                  accept;
  logic                  store;
  logic  [   ADDR_W-1:0] store_addr;
  logic                  store_bank;
  logic                  close_open;
  logic  [    REC_W-1:0] open_rx;
  logic                  close_new;
  logic                  short_open;
  logic                  short_new;

  // Bank ports
  logic  [NUM_BANKS-1:0] ram_en;
  logic  [NUM_BANKS-1:0] ram_we;
  logic  [   ADDR_W-1:0] ram_addr      [NUM_BANKS];
  logic  [   BANK_W-1:0] ram_rdata     [NUM_BANKS];
  logic  [NUM_BANKS-1:0] rd_ram_en;
  logic  [   ADDR_W-1:0] rd_ram_addr;

  // |x| of a 16-bit part, with |-32768| = 32768
  function automatic logic [SAMPLE_W-1:0] part_magnitude(input logic [15:0] part);
    return part[15] ? SAMPLE_W'(-part) : SAMPLE_W'(part);
  endfunction

  // Left shift that brings the largest sample to 2^14 or above
  function automatic logic [3:0] input_shift(input logic [SAMPLE_W-1:0] magnitude);
    logic [3:0] shift;
    shift = 4'd15;
    for (int b = 0; b < SAMPLE_W - 1; b++) begin
      if (magnitude[b]) shift = 4'(14 - b);
    end
    if (magnitude[SAMPLE_W-1]) shift = 4'd0;
    return shift;
  endfunction

  // TREADY follows the synchronized reset so that the first cycle after its
  // release already takes a beat.
  assign s_axis_tready_o = rst_n;

  fbk_pri_framer #(
      .DATA_W(BANK_W)
  ) u_framer (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .s_axis_tdata_i (s_axis_tdata_i),
      .s_axis_tuser_i (s_axis_tuser_i),
      .s_axis_tlast_i (s_axis_tlast_i),
      .s_axis_tvalid_i(s_axis_tvalid_i),
      .beat_valid_o   (framed_valid),
      .beat_last_o    (beat_last),
      .beat_data_o    (beat_data),
      .open_o         (pri_open),
      .start_o        (beat_start),
      .cont_o         (beat_cont),
      .stray_o        (beat_stray),
      .cut_o          (close_prev),
      .single_o       (framed_single),
      .close_o        (framed_close),
      .framing_o      (framed_error)
  );

  // The magnitudes are taken at the input and not from the framed beat, whose
  // bits also drive the write data of every bank macro. They load on every
  // cycle, because with the beat's enable the lowest magnitude bit is the same
  // flop as a data bit and synthesis merges the two, which puts the bank load
  // back on the compare. Only the magnitudes of valid beats are used.
  always_ff @(posedge clk_i) begin
    for (int c = 0; c < NUM_CH; c++) begin
      beat_re_mag_q[c] <= part_magnitude(s_axis_tdata_i[32*c+:16]);
      beat_im_mag_q[c] <= part_magnitude(s_axis_tdata_i[32*c+16+:16]);
    end
  end

  // Acceptance
  assign accept = beat_start && nxt_valid_i && bank_free_q;

  always_comb begin
    keep_d      = keep_q;
    open_bank_d = open_bank_q;
    open_nrec_d = open_nrec_q;
    open_m_d    = open_m_q;
    count_d     = count_q;
    store       = 1'b0;
    store_addr  = count_q[ADDR_W-1:0];
    store_bank  = open_bank_q;
    close_open  = 1'b0;
    open_rx     = count_q;
    close_new   = 1'b0;

    if (beat_start) begin
      // The TUSER beat closes whatever is open, then opens the new PRI
      close_open  = pri_open && keep_q;
      keep_d      = accept;
      open_bank_d = wr_ptr_q;
      open_nrec_d = nxt_rs_i.n_rec;
      open_m_d    = nxt_rs_i.m;
      count_d     = REC_W'(accept);
      store       = accept;
      store_addr  = '0;
      store_bank  = wr_ptr_q;
      close_new   = accept && beat_last;
    end else if (beat_cont) begin
      store = keep_q && (count_q < open_nrec_q);
      if (store) count_d = count_q + 1'b1;
      open_rx = count_d;
      if (beat_last) begin
        close_open = keep_q;
      end
    end
  end

  assign short_open = close_open && (open_rx < open_nrec_q);
  assign short_new  = close_new && (nxt_rs_i.n_rec > REC_W'(1));

  ing_event_t evt_d;
  ing_event_t evt_q;

  // Two short PRIs can close on one beat (an open PRI cut by a one-beat PRI),
  // so the second event is sent a cycle later. The beat after that cannot
  // close two PRIs, so one pending flag is enough.
  always_comb begin
    evt_d.drop_overrun  = beat_start && nxt_valid_i && !bank_free_q;
    evt_d.drop_inactive = beat_start && !nxt_valid_i;
    evt_d.framing       = close_prev || beat_stray;
    evt_d.short_pri     = short_open || short_new || short_pend_q;
    short_pend_d        = (32'(short_open) + 32'(short_new) + 32'(short_pend_q)) > 1;
  end

  // The events leave from a register. Their decode sits behind open_nrec_q
  // and the nxt_* inputs, too deep for the output budget, and the counters
  // and interrupt bits only need them a cycle later.
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) evt_q <= '0;
    else evt_q <= evt_d;
  end

  assign evt_o        = evt_q;
  assign pri_start_o  = beat_start;
  assign pri_accept_o = accept;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      keep_q       <= 1'b0;
      open_bank_q  <= 1'b0;
      open_nrec_q  <= '0;
      open_m_q     <= '0;
      count_q      <= '0;
      seq_q        <= '0;
      wr_ptr_q     <= 1'b0;
      short_pend_q <= 1'b0;
    end else begin
      keep_q       <= keep_d;
      open_bank_q  <= open_bank_d;
      open_nrec_q  <= open_nrec_d;
      open_m_q     <= open_m_d;
      count_q      <= count_d;
      short_pend_q <= short_pend_d;
      if (beat_start) seq_q <= seq_q + 1'b1;
      if (accept) wr_ptr_q <= !wr_ptr_q;
    end
  end

  // The bank that the next PRI would take is known a cycle ahead, so the
  // acceptance is a single gate behind nxt_valid_i.
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      busy_d[b] = busy_q[b];
      if (accept && wr_ptr_q == 1'(b)) busy_d[b] = 1'b1;
      if (release_bank[b]) busy_d[b] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) bank_free_q <= 1'b1;
    else bank_free_q <= !busy_d[wr_ptr_q^accept];
  end

  // Bank state and descriptors
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        busy_q[b]      <= 1'b0;
        closed_q[b]    <= 1'b0;
        bank_desc_q[b] <= '0;
      end else begin
        busy_q[b] <= busy_d[b];
        if (accept && wr_ptr_q == 1'(b)) begin
          bank_desc_q[b].seq         <= seq_q;
          bank_desc_q[b].slot        <= nxt_slot_i;
          bank_desc_q[b].bank        <= 1'(b);
          bank_desc_q[b].rs          <= nxt_rs_i;
          bank_desc_q[b].wc          <= nxt_wc_i;
          bank_desc_q[b].n_rx        <= REC_W'(1);
          bank_desc_q[b].chan        <= '0;
          bank_desc_q[b].last_in_pri <= 1'b0;
          closed_q[b]                <= close_new;
        end else if (close_open && open_bank_q == 1'(b)) begin
          bank_desc_q[b].n_rx <= open_rx;
          closed_q[b]         <= 1'b1;
        end
        if (release_bank[b]) begin
          closed_q[b] <= 1'b0;
        end
      end
    end

    assign ram_we[b]   = store && (store_bank == 1'(b));
    assign ram_en[b]   = ram_we[b] || rd_ram_en[b];
    assign ram_addr[b] = ram_we[b] ? store_addr : rd_ram_addr;

    fbk_ram_1p #(
        .DEPTH     (BANK_DEPTH),
        .WIDTH     (BANK_W),
        .GROUP_ROWS(BANK_GROUP_ROWS)
    ) u_bank (
        .clk_i  (clk_i),
        .rst_ni (rst_n),
        .en_i   (ram_en[b]),
        .we_i   (ram_we[b]),
        .addr_i (ram_addr[b]),
        .wdata_i(beat_data),
        .rdata_o(ram_rdata[b])
    );

    `FBK_ASSERT(a_no_write_while_read, !(ram_we[b] && rd_ram_en[b]), clk_i, rst_n)
    `FBK_ASSERT(a_write_only_open, ram_we[b] |-> busy_q[b] && !closed_q[b] || accept, clk_i, rst_n)
    `FBK_ASSERT(a_read_only_closed, rd_ram_en[b] |-> closed_q[b], clk_i, rst_n)
    `FBK_ASSERT(a_release_only_closed, release_bank[b] |-> closed_q[b], clk_i, rst_n)
    `FBK_ASSERT(a_closed_is_busy, closed_q[b] |-> busy_q[b], clk_i, rst_n)
  end

  // Record input shift: the magnitude of the kept samples, per bank and
  // channel, in two stages beside the bank write. The reader sees a closed
  // bank two cycles late, once the last beat has reached the maximum.
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      mag_valid_q <= 1'b0;
      mag_bank_q  <= 1'b0;
    end else begin
      mag_valid_q <= store && (32'(store_addr) >= 32'(open_m_d));
      mag_bank_q  <= store_bank;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < NUM_CH; c++) begin
      mag_q[c] <= (beat_re_mag_q[c] > beat_im_mag_q[c]) ? beat_re_mag_q[c] : beat_im_mag_q[c];
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_max
    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        closed_d1_q[b] <= 1'b0;
        closed_d2_q[b] <= 1'b0;
        for (int c = 0; c < NUM_CH; c++) bank_max_q[b][c] <= '0;
      end else begin
        closed_d1_q[b] <= closed_q[b] && !release_bank[b];
        closed_d2_q[b] <= closed_d1_q[b] && closed_q[b] && !release_bank[b];
        for (int c = 0; c < NUM_CH; c++) begin
          if (accept && wr_ptr_q == 1'(b)) begin
            bank_max_q[b][c] <= '0;
          end else if (mag_valid_q && mag_bank_q == 1'(b) && mag_q[c] > bank_max_q[b][c]) begin
            bank_max_q[b][c] <= mag_q[c];
          end
        end
      end
    end

    assign bank_ready[b] = closed_q[b] && closed_d2_q[b];
  end

  fbk_rec_reader u_reader (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .bank_ready_i  (bank_ready),
      .bank_desc_i   (bank_desc_q),
      .bank_release_o(release_bank),
      .ram_en_o      (rd_ram_en),
      .ram_addr_o    (rd_ram_addr),
      .ram_rdata_i   (ram_rdata),
      .fwd_ready_i   (fwd_ready_i),
      .rd_valid_o    (rd_valid_o),
      .rd_sof_o      (rd_sof_o),
      .rd_eof_o      (rd_eof_o),
      .rd_data_o     (rd_data_o),
      .rd_desc_o     (reader_desc)
  );

  // The record's shift is registered beside the reader's descriptor, which
  // settles at least five cycles before the record's first word leaves.
  logic [3:0] in_shift_q;

  always_ff @(posedge clk_i) begin
    in_shift_q <= input_shift(bank_max_q[reader_desc.bank][reader_desc.chan]);
  end

  always_comb begin
    rd_desc_o = reader_desc;
    rd_desc_o.in_shift = in_shift_q;
  end

  // Assertions
  `FBK_ASSERT(a_tready_high, $past(rst_n) |-> s_axis_tready_o, clk_i, rst_n)
  `FBK_ASSERT(a_accept_on_start, pri_accept_o |-> pri_start_o, clk_i, rst_n)
  `FBK_ASSERT(a_free_is_next_bank, bank_free_q == !busy_q[wr_ptr_q], clk_i, rst_n)
  `FBK_ASSERT(a_shift_on_first, rd_sof_o |-> rd_desc_o.in_shift == input_shift(
                                bank_max_q[reader_desc.bank][reader_desc.chan]), clk_i, rst_n)
  `FBK_ASSERT(a_accept_mask, accept |-> nxt_rs_i.ch_mask != '0, clk_i, rst_n)
  `FBK_ASSERT(a_count_bound, count_q <= open_nrec_q, clk_i, rst_n)
  `FBK_ASSERT(a_open_bank_busy,
              pri_open && keep_q |-> busy_q[open_bank_q] && !closed_q[open_bank_q], clk_i, rst_n)
  `FBK_ASSERT(a_one_drop_cause, !(evt_d.drop_overrun && evt_d.drop_inactive), clk_i, rst_n)
  `FBK_ASSERT(a_event_registered, evt_o == $past(evt_d), clk_i, rst_n)
  `FBK_ASSERT(a_short_backlog, !(short_open && short_new && short_pend_q), clk_i, rst_n)
  `FBK_ASSERT_KNOWN(a_known_start, pri_start_o, clk_i, rst_n)
  `FBK_ASSERT_KNOWN(a_known_evt, evt_o, clk_i, rst_n)

endmodule
