// Record reader. For every closed PRI it streams one record per enabled
// channel, N_fft words in bit-reversed order, through a fixed pipeline: bit
// reversal, record position to bank address (blanking, padding and MF fill),
// a two-cycle bank read and channel select. The pipeline fills ahead and waits
// with the first word at its output until the forward transform is ready, and
// a record never stalls once its first word has left.
`include "fbk_assert.svh"

module fbk_rec_reader
  import fbk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Banks
    input  logic  [                      1:0] bank_ready_i,
    input  desc_t                             bank_desc_i   [2],
    output logic  [                      1:0] bank_release_o,
    output logic  [                      1:0] ram_en_o,
    output logic  [         FWD_MAX_LOG2-1:0] ram_addr_o,
    input  logic  [NUM_CH*$bits(cpx16_t)-1:0] ram_rdata_i   [2],

    // Record stream
    input  logic   fwd_ready_i,
    output logic   rd_valid_o,
    output logic   rd_sof_o,
    output logic   rd_eof_o,
    output cpx16_t rd_data_o,
    output desc_t  rd_desc_o
);

  localparam int unsigned ADDR_W = FWD_MAX_LOG2;
  localparam int unsigned POS_W = REC_W + 1;
  localparam int unsigned FILL_W = IDX_W + 1;
  localparam int unsigned WORD_W = $bits(cpx16_t);

  typedef enum logic [1:0] {
    RD_IDLE,
    RD_LOAD,
    RD_RUN
  } rd_state_e;

  rd_state_e              state_q;
  logic                   bank_q;
  desc_t                  desc_q;
  logic      [  CH_W-1:0] chan_q;
  logic      [ADDR_W-1:0] t_q;
  logic                   advance;
  logic                   stall;
  logic                   issue;
  logic                   issue_eof;
  logic                   issue_release;

  // Record parameters
  logic      [LOG2_W-1:0] nfft_log2_q;
  logic      [ADDR_W-1:0] last_t_q;
  logic      [ REC_W-1:0] m_q;
  logic      [ REC_W-1:0] n_rec_q;
  logic      [ REC_W-1:0] rx_q;
  logic                   fill_en_q;
  logic      [FILL_W-1:0] fill_len_q;
  logic      [FILL_W-1:0] fill_end_q;
  logic      [ REC_W-1:0] delta_q;
  logic      [ POS_W-1:0] keep_end_q;

  // Pipeline
  logic                   v1_q;
  logic                   sof1_q;
  logic                   eof1_q;
  logic                   rel1_q;
  logic                   bank1_q;
  logic      [  CH_W-1:0] chan1_q;
  logic      [ADDR_W-1:0] pos1_q;
  logic                   v2_q;
  logic                   sof2_q;
  logic                   eof2_q;
  logic                   rel2_q;
  logic                   bank2_q;
  logic      [  CH_W-1:0] chan2_q;
  logic                   keep2_q;
  logic      [ADDR_W-1:0] addr2_q;
  logic                   v3_q;
  logic                   sof3_q;
  logic                   eof3_q;
  logic                   bank3_q;
  logic      [  CH_W-1:0] chan3_q;
  logic                   keep3_q;
  cpx16_t                 word3_q;
  logic                   v4_q;
  logic                   sof4_q;
  logic                   eof4_q;
  cpx16_t                 word4_q;
  logic                   out_valid_q;
  logic                   out_sof_q;
  logic                   out_eof_q;
  cpx16_t                 out_data_q;

  // Read return
  logic                   ret1_q;
  logic                   ret_bank_q;
  logic      [  CH_W-1:0] ret_chan_q;
  logic                   ret_keep_q;
  logic                   now3_q;
  logic                   now4_q;
  cpx16_t                 ret_word;

  // Channel walk
  desc_t                  pick_desc_q;
  desc_t                  load_desc;
  logic      [NUM_CH-1:0] mask;
  logic      [NUM_CH-1:0] above;
  logic      [  CH_W-1:0] first_chan;
  logic      [  CH_W-1:0] next_chan;
  logic                   first_last;
  logic                   next_last;

  function automatic logic [CH_W-1:0] lowest(input logic [NUM_CH-1:0] bits);
    logic [CH_W-1:0] idx;
    idx = '0;
    for (int c = NUM_CH - 1; c >= 0; c--) begin
      if (bits[c]) idx = CH_W'(c);
    end
    return idx;
  endfunction

  function automatic logic [NUM_CH-1:0] above_mask(input logic [CH_W-1:0] chan);
    logic [NUM_CH-1:0] bits;
    for (int c = 0; c < NUM_CH; c++) bits[c] = (c > int'(chan));
    return bits;
  endfunction

  assign load_desc     = pick_desc_q;
  assign mask          = desc_q.rs.ch_mask;
  assign above         = mask & above_mask(chan_q);
  assign first_chan    = lowest(load_desc.rs.ch_mask);
  assign first_last    = (load_desc.rs.ch_mask & above_mask(first_chan)) == '0;
  assign next_chan     = lowest(above);
  assign next_last     = (above & above_mask(next_chan)) == '0;

  // Only a first word waiting at the output stops the pipeline
  assign stall         = out_valid_q && out_sof_q && !fwd_ready_i;
  assign advance       = !stall;
  assign issue         = (state_q == RD_RUN) && advance;
  assign issue_eof     = (t_q == last_t_q);
  assign issue_release = issue_eof && desc_q.last_in_pri;

  // The descriptor of the next bank is taken into a register, which keeps the
  // bank mux out of the parameter arithmetic below. Its bank is ready at least
  // two cycles before the reader leaves RD_IDLE, and bank_q changes only with
  // a last read, after which stage 1 is busy for a cycle.
  always_ff @(posedge clk_i) begin
    pick_desc_q <= bank_desc_i[bank_q];
  end

  // Record sequencing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= RD_IDLE;
      bank_q  <= 1'b0;
      chan_q  <= '0;
      t_q     <= '0;
      desc_q  <= '0;
    end else begin
      unique case (state_q)
        RD_IDLE: begin
          if (bank_ready_i[bank_q] && !v1_q) state_q <= RD_LOAD;
        end
        RD_LOAD: begin
          state_q            <= RD_RUN;
          t_q                <= '0;
          chan_q             <= first_chan;
          desc_q             <= load_desc;
          desc_q.chan        <= first_chan;
          desc_q.last_in_pri <= first_last;
        end
        RD_RUN: begin
          if (issue) begin
            t_q <= t_q + 1'b1;
            if (issue_eof) begin
              t_q <= '0;
              if (desc_q.last_in_pri) begin
                state_q <= RD_IDLE;
                bank_q  <= !bank_q;
              end else begin
                chan_q             <= next_chan;
                desc_q.chan        <= next_chan;
                desc_q.last_in_pri <= next_last;
              end
            end
          end
        end
        default: state_q <= RD_IDLE;
      endcase
    end
  end

  // Per-PRI address parameters, in two steps so that no adds chain. They load
  // only while stage 1, their one reader, is empty.
  always_ff @(posedge clk_i) begin
    if (state_q == RD_IDLE && !v1_q) begin
      nfft_log2_q <= load_desc.wc.nfft_log2;
      last_t_q <= ADDR_W'((1 << load_desc.wc.nfft_log2) - 1);
      m_q <= REC_W'(load_desc.rs.m);
      n_rec_q <= load_desc.rs.n_rec;
      rx_q <= load_desc.n_rx;
      delta_q <= load_desc.rs.n_rec - REC_W'(load_desc.rs.m);
      fill_en_q   <= !load_desc.rs.zmf
                     && !(load_desc.rs.m == '0
                          && load_desc.rs.n_rec == REC_W'(1 << load_desc.wc.nfft_log2));
      // F = ceil((L_u - 1) / U)
      if (load_desc.wc.l_u == '0) fill_len_q <= '0;
      else
        fill_len_q <= (FILL_W'(load_desc.wc.l_u) + FILL_W'(1 << load_desc.wc.u_log2) - FILL_W'(2))
                      >> load_desc.wc.u_log2;
    end
    if (state_q == RD_LOAD) begin
      fill_end_q <= FILL_W'(n_rec_q) + fill_len_q;
      keep_end_q <= POS_W'(rx_q) + POS_W'(delta_q);
    end
  end

  // Stage 1: record position
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v1_q <= 1'b0;
    end else if (advance) begin
      v1_q <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      sof1_q  <= (t_q == '0);
      eof1_q  <= issue_eof;
      rel1_q  <= issue_release;
      bank1_q <= bank_q;
      chan1_q <= chan_q;
      pos1_q  <= ADDR_W'(bitrev(IDX_W'(t_q), nfft_log2_q));
    end
  end

  // Stage 2: bank address. A position below M is the wrapped image of fill
  // position p + N_fft, which only needs the N_fft bit set.
  logic              below_m;
  logic [ REC_W-1:0] pos_ext;
  logic              in_fill;
  logic              keep;
  logic [ADDR_W-1:0] src;

  always_comb begin
    below_m = REC_W'(pos1_q) < m_q;
    pos_ext = REC_W'(pos1_q) | (below_m ? REC_W'(1 << nfft_log2_q) : '0);
    in_fill = fill_en_q && (pos_ext >= n_rec_q) && (FILL_W'(pos_ext) < fill_end_q);
    src     = ADDR_W'(pos_ext - delta_q);
    if (in_fill) keep = POS_W'(pos_ext) < keep_end_q;
    else keep = !below_m && (REC_W'(pos1_q) < rx_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v2_q <= 1'b0;
    end else if (advance) begin
      v2_q <= v1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && v1_q) begin
      sof2_q  <= sof1_q;
      eof2_q  <= eof1_q;
      rel2_q  <= rel1_q;
      bank2_q <= bank1_q;
      chan2_q <= chan1_q;
      keep2_q <= keep;
      addr2_q <= in_fill ? src : pos1_q;
    end
  end

  // Stage 3: bank read. The bank is freed with its last read.
  assign ram_addr_o = addr2_q;
  for (genvar b = 0; b < 2; b++) begin : g_rd
    assign ram_en_o[b]       = advance && v2_q && (bank2_q == 1'(b));
    assign bank_release_o[b] = ram_en_o[b] && rel2_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v3_q <= 1'b0;
    end else if (advance) begin
      v3_q <= v2_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && v2_q) begin
      sof3_q  <= sof2_q;
      eof3_q  <= eof2_q;
      bank3_q <= bank2_q;
      chan3_q <= chan2_q;
      keep3_q <= keep2_q;
    end
  end

  // Read return. The bank word arrives two cycles after its read whatever the
  // pipeline does in between, and a read can already be out for the next word
  // by then. The word is therefore caught in the cycle it arrives, by stage 3
  // if the pipeline stood still for a cycle after the read, by stage 4 if not.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ret1_q <= 1'b0;
      now3_q <= 1'b0;
      now4_q <= 1'b0;
    end else begin
      ret1_q <= advance && v2_q;
      now3_q <= ret1_q && !advance;
      now4_q <= ret1_q && advance;
    end
  end

  always_ff @(posedge clk_i) begin
    ret_bank_q <= bank3_q;
    ret_chan_q <= chan3_q;
    ret_keep_q <= keep3_q;
  end

  assign ret_word = ret_keep_q ? ram_rdata_i[ret_bank_q][WORD_W*ret_chan_q+:WORD_W] : '0;

  always_ff @(posedge clk_i) begin
    if (now3_q) word3_q <= ret_word;
  end

  // Stage 4: read data
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v4_q <= 1'b0;
    end else if (advance) begin
      v4_q <= v3_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      if (v3_q) begin
        sof4_q  <= sof3_q;
        eof4_q  <= eof3_q;
        word4_q <= now3_q ? ret_word : word3_q;
      end
    end else if (now4_q) begin
      word4_q <= ret_word;
    end
  end

  // Stage 5: output register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_sof_q   <= 1'b0;
      out_eof_q   <= 1'b0;
    end else if (advance) begin
      out_valid_q <= v4_q;
      out_sof_q   <= v4_q && sof4_q;
      out_eof_q   <= v4_q && eof4_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && v4_q) begin
      out_data_q <= now4_q ? ret_word : word4_q;
    end
  end

  // A last word never waits, since records are at least 256 words long
  assign rd_valid_o = out_valid_q && advance;
  assign rd_sof_o   = out_sof_q && fwd_ready_i;
  assign rd_eof_o   = out_eof_q;
  assign rd_data_o  = out_data_q;
  assign rd_desc_o  = desc_q;

  // Assertions
`ifdef FBK_ASSERTIONS_ON
  logic [ADDR_W:0] words_left_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) words_left_q <= '0;
    else if (rd_sof_o) words_left_q <= (ADDR_W + 1)'((1 << rd_desc_o.wc.nfft_log2) - 1);
    else if (rd_valid_o && words_left_q != '0) words_left_q <= words_left_q - 1'b1;
  end

  `FBK_ASSERT(a_record_contiguous, words_left_q != '0 |-> rd_valid_o && !rd_sof_o)
  `FBK_ASSERT(a_record_eof, rd_valid_o |-> rd_eof_o == (words_left_q == 1))
  `FBK_ASSERT(a_record_starts, rd_valid_o && words_left_q == '0 |-> rd_sof_o)
`endif
  `FBK_ASSERT(a_start_when_ready, rd_sof_o |-> fwd_ready_i)
  `FBK_ASSERT(a_read_in_stage3, ret1_q |-> v3_q)
  `FBK_ASSERT(a_return_in_stage3, now3_q |-> v3_q && !ret1_q)
  `FBK_ASSERT(a_return_in_stage4, now4_q |-> v4_q)
  `FBK_ASSERT(a_one_return, !(now3_q && now4_q))
  `FBK_COVER(c_return_in_stage3, now3_q)
  `FBK_COVER(c_return_in_stage4_waiting, now4_q && !advance)
  `FBK_ASSERT(a_stall_only_first, stall |-> out_sof_q)
  `FBK_ASSERT(a_first_not_last, out_valid_q |-> !(out_sof_q && out_eof_q))
  `FBK_ASSERT(a_flags_valid, out_sof_q || out_eof_q |-> out_valid_q)
  `FBK_ASSERT(a_run_bank_ready, state_q == RD_RUN |-> bank_ready_i[bank_q])
  `FBK_ASSERT(a_mask_not_empty, state_q == RD_LOAD |-> load_desc.rs.ch_mask != '0)
  `FBK_ASSERT(a_pick_current, state_q == RD_LOAD |-> load_desc == bank_desc_i[bank_q])
  `FBK_ASSERT(
      a_pick_params,
      state_q == RD_IDLE && !v1_q |-> load_desc == bank_desc_i[bank_q] || !bank_ready_i[bank_q])
  `FBK_ASSERT_KNOWN(a_known_valid, rd_valid_o)

endmodule
