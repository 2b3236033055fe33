// Unit testbench of the inverse transform against the model
module tb;
  import fbk_pkg::*;
  import fbk_model_pkg::*;

  localparam longint CYCLE_LIMIT = 40_000_000;
  localparam int STALL_LIMIT = 400_000;
  // The scaling rule keeps every word below 2^26, and the inverse may rely on that
  localparam longint WORD_LIMIT = 1 <<< INV_LIMIT_LOG2;

  typedef enum int {
    PAT_RANDOM,
    PAT_PEAK,
    PAT_IMPULSE,
    PAT_CONST,
    PAT_SMALL
  } pattern_e;

  // One frame with its expected output
  class inv_item;
    int         n;
    pattern_e   pattern;
    cpx_arr_t   x;
    inv_frame_t frame;
    cpx_arr_t   out;
    longint     in_stamp;
    bit         rule_peak_over;

    function new(int n_i, pattern_e pattern_i, int mask_kind);
      int len, k;
      longint peak;
      wide_t pb, sb;
      bit [INV_MAX_LOG2-1:0] rule, mask;
      n = n_i;
      pattern = pattern_i;
      len = 1 << n;
      x = new[len];
      foreach (x[j]) begin
        case (pattern)
          PAT_RANDOM: begin
            x[j].re = $signed($urandom_range(0, (1 << 24) - 2)) - ((1 << 23) - 1);
            x[j].im = $signed($urandom_range(0, (1 << 24) - 2)) - ((1 << 23) - 1);
          end
          PAT_PEAK: begin
            x[j].re = ($urandom_range(0, 1) ? 1 : -1) * ((1 << 22) - $urandom_range(0, 3));
            x[j].im = ($urandom_range(0, 1) ? 1 : -1) * ((1 << 22) - $urandom_range(0, 3));
          end
          PAT_IMPULSE: begin
            x[j].re = (j == 3) ? (1 << 22) : 0;
            x[j].im = (j == 3) ? -(1 << 21) : 0;
          end
          PAT_CONST: begin
            x[j].re = -(1 << 22);
            x[j].im = (1 << 22) - 1;
          end
          default: begin
            x[j].re = $signed($urandom_range(0, 30)) - 15;
            x[j].im = $signed($urandom_range(0, 30)) - 15;
          end
        endcase
      end

      // schedule: the rule, random extra shifts, or fully random when that stays in range
      pb = 0;
      sb = 0;
      foreach (x[j]) begin
        if (l1(x[j]) > pb) pb = l1(x[j]);
        sb += l1(x[j]);
      end
      rule = schedule(pb, sb, n, 0, k);
      case (mask_kind)
        0: mask = rule;
        1: mask = rule | (14'($urandom) & 14'($urandom));
        default: mask = 14'($urandom);
      endcase
      mask &= (14'(1) << n) - 1;
      out = inv_transform(x, n, mask, peak);
      if (peak >= WORD_LIMIT && mask != rule) begin
        mask = rule;
        out = inv_transform(x, n, mask, peak);
      end
      rule_peak_over = peak >= WORD_LIMIT;

      for (int w = 0; w < $bits(inv_frame_t); w += 32) frame[w+:32] = $urandom;
      frame.n_log2 = n[LOG2_W-1:0];
      frame.shift = mask;
    endfunction
  endclass

  logic       clk;
  logic       rst_n;
  logic       adv;
  logic       adv_root;
  logic       in_valid;
  logic       in_sof;
  cpx_inv_t   in_data;
  inv_frame_t in_frame;
  logic       out_valid;
  logic       out_sof;
  logic       out_eof;
  cpx_inv_t   out_data;
  inv_frame_t out_frame;

  fbk_inv dut (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .adv_i       (adv_root),
    .in_valid_i  (in_valid),
    .in_sof_i    (in_sof),
    .in_data_i   (in_data),
    .in_frame_i  (in_frame),
    .out_valid_o (out_valid),
    .out_sof_o   (out_sof),
    .out_eof_o   (out_eof),
    .out_data_o  (out_data),
    .out_frame_o (out_frame)
  );

  int passed;
  int failed;
  longint cycle;
  longint last_progress;
  longint adv_count;
  inv_item pending[$];
  int frames_sent;
  int frames_checked;
  int adv_pct;
  int bubble_max;
  longint latency;
  bit latency_set;
  longint abort_cycle;

  // Traffic stops at abort_cycle for a reset in mid-frame
  function automatic bit aborted();
    return cycle >= abort_cycle;
  endfunction

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (adv) adv_count <= adv_count + 1;
    if (cycle > CYCLE_LIMIT || (pending.size() != 0 && cycle - last_progress > STALL_LIMIT)) begin
      $error("watchdog: stuck at cycle %0d with %0d frames outstanding", cycle, pending.size());
      $display("%0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

  // Stall pattern, as egress would drive it
  // The unit registers adv_i once into its stall leaves behind its own reset stage, so the root is drawn
  // one cycle ahead and adv, which mirrors the leaves, is the value the unit acts on
  logic rst_stage;

  always @(posedge clk) adv_root <= ($urandom_range(0, 99) < adv_pct);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rst_stage <= 1'b0;
      adv <= 1'b0;
    end else begin
      rst_stage <= 1'b1;
      adv <= rst_stage && adv_root;
    end
  end

  // Input side: every change follows a cycle with adv high, as the multiplier stalls too
  task automatic put_word(bit valid, bit sof, cpx_inv_t data, inv_frame_t frame);
    in_valid <= valid;
    in_sof <= sof;
    in_data <= data;
    in_frame <= frame;
    forever begin
      @(negedge clk);
      if (aborted()) return;
      if (adv) break;
    end
    @(posedge clk);
  endtask

  function automatic inv_frame_t random_frame();
    inv_frame_t f;
    for (int w = 0; w < $bits(inv_frame_t); w += 32) f[w+:32] = $urandom;
    return f;
  endfunction

  task automatic send(inv_item item);
    int len;
    cpx_inv_t word;
    len = 1 << item.n;
    if (item.rule_peak_over) begin
      failed++;
      $error("model: frame of n=%0d under the scaling rule has a word of 2^26 or more", item.n);
    end
    for (int t = 0; t < len; t++) begin
      word.re = item.x[brev(t, item.n)].re[INV_W-1:0];
      word.im = item.x[brev(t, item.n)].im[INV_W-1:0];
      if (t == 0) begin
        item.in_stamp = -1;
        pending.push_back(item);
      end
      put_word(1'b1, t == 0, word, (t == 0) ? item.frame : random_frame());
      if (aborted()) return;
    end
    frames_sent++;
    repeat ($urandom_range(0, bubble_max)) put_word(1'b0, $urandom_range(0, 1), cpx_inv_t'({$urandom, $urandom}),
                                                    random_frame());
  endtask

  // Input sof stamps, in adv cycles
  always @(negedge clk) begin
    if (rst_n && adv && in_valid && in_sof) begin
      foreach (pending[i]) begin
        if (pending[i].in_stamp < 0) begin
          pending[i].in_stamp = adv_count;
          break;
        end
      end
    end
  end

  // Output monitor
  int out_index;
  int frame_errors;
  logic last_adv;
  logic [$bits(cpx_inv_t)+$bits(inv_frame_t)+2:0] last_out;

  always @(negedge clk) begin
    if (!rst_n) begin
      out_index = 0;
      if (out_valid !== 1'b0) begin
        failed++;
        $error("out_valid %b in reset", out_valid);
      end
    end
    if (rst_n) begin
      if (!last_adv && last_out !== {out_valid, out_sof, out_eof, out_data, out_frame}) begin
        failed++;
        $error("outputs changed after a stalled cycle: valid/sof/eof %b -> %b, data %h -> %h, frame %0s",
               last_out[$bits(last_out)-1 -: 3], {out_valid, out_sof, out_eof},
               last_out[$bits(inv_frame_t) +: $bits(cpx_inv_t)], out_data,
               (last_out[$bits(inv_frame_t)-1:0] === out_frame) ? "held" : "changed");
        $display("  frames checked %0d, word %0d, outstanding %0d, adv %0d%%", frames_checked, out_index, pending.size(), adv_pct);
      end
      if ($isunknown(out_valid)) begin
        failed++;
        $error("out_valid unknown");
      end else if (adv && out_valid) begin
        inv_item item;
        int len;
        if (pending.size() == 0) begin
          failed++;
          $error("output word without a frame outstanding");
        end else begin
          item = pending[0];
          len = 1 << item.n;
          if (out_index == 0) begin
            frame_errors = 0;
            if (!latency_set) begin
              latency = adv_count - item.in_stamp;
              latency_set = 1'b1;
              $display("inverse latency %0d adv cycles", latency);
            end else if (adv_count - item.in_stamp != latency) begin
              frame_errors++;
              $error("frame %0d (n=%0d): latency %0d, earlier frames %0d", frames_checked, item.n,
                     adv_count - item.in_stamp, latency);
            end
          end
          if (out_sof !== (out_index == 0) || out_eof !== (out_index == len - 1)) begin
            frame_errors++;
            if (frame_errors < 6)
              $error("frame %0d (n=%0d) word %0d: sof %b eof %b", frames_checked, item.n, out_index, out_sof, out_eof);
          end
          if (out_frame !== item.frame) begin
            frame_errors++;
            if (frame_errors < 6) $error("frame %0d (n=%0d) word %0d: out_frame differs", frames_checked, item.n, out_index);
          end
          if (out_data.re !== item.out[out_index].re[INV_W-1:0] || out_data.im !== item.out[out_index].im[INV_W-1:0]) begin
            frame_errors++;
            if (frame_errors < 6)
              $error("frame %0d (n=%0d %s shift %b) word %0d: seen (%0d, %0d), expected (%0d, %0d)", frames_checked,
                     item.n, item.pattern.name(), item.frame.shift, out_index, out_data.re, out_data.im,
                     item.out[out_index].re, item.out[out_index].im);
          end
          out_index++;
          if (out_index == len) begin
            if (frame_errors == 0) passed++;
            else failed++;
            frames_checked++;
            out_index = 0;
            last_progress = cycle;
            void'(pending.pop_front());
          end
        end
      end
    end
    last_adv <= adv;
    last_out <= {out_valid, out_sof, out_eof, out_data, out_frame};
  end

  // Only called after a send has returned, so no other assignment to the inputs is due in this step.
  // Reset in mid-frame, then a frame from the first cycle after it
  task automatic reset_in_traffic(int window);
    inv_item item;
    abort_cycle = cycle + $urandom_range(1, window);
    while (!aborted()) begin
      item = new($urandom_range(NFFT_MIN_LOG2, INV_MAX_LOG2), PAT_RANDOM, 0);
      send(item);
    end
    @(posedge clk);
    rst_n <= 1'b0;
    in_valid <= 1'b0;
    in_sof <= 1'b0;
    repeat ($urandom_range(1, 4)) @(posedge clk);
    pending.delete();
    frames_sent = frames_checked;
    rst_n <= 1'b1;
    repeat (RST_UNIT_STAGES) @(posedge clk);
    abort_cycle = CYCLE_LIMIT;
    item = new($urandom_range(NFFT_MIN_LOG2, INV_MAX_LOG2), PAT_RANDOM, 0);
    send(item);
    wait_drained();
  endtask

  task automatic wait_drained();
    in_valid <= 1'b0;
    in_sof <= 1'b0;
    while (pending.size() != 0) @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  initial begin
    inv_item item;
    passed = 0;
    failed = 0;
    cycle = 0;
    adv_count = 0;
    last_progress = 0;
    frames_sent = 0;
    frames_checked = 0;
    out_index = 0;
    latency = 0;
    latency_set = 1'b0;
    adv_pct = 100;
    adv = 1'b0;
    adv_root = 1'b0;
    abort_cycle = CYCLE_LIMIT;
    bubble_max = 0;
    last_adv = 1'b0;
    in_valid = 1'b0;
    in_sof = 1'b0;
    in_data = '0;
    in_frame = '0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // every size and pattern, no stall, back to back
    for (int n = NFFT_MIN_LOG2; n <= INV_MAX_LOG2; n++) begin
      for (int p = PAT_RANDOM; p <= PAT_SMALL; p++) begin
        item = new(n, pattern_e'(p), (p == PAT_SMALL) ? 2 : 0);
        send(item);
      end
    end

    // the smallest frames back to back, enough to fill the pipeline with frame headers
    repeat (72) begin
      item = new(NFFT_MIN_LOG2, pattern_e'($urandom_range(PAT_RANDOM, PAT_SMALL)), $urandom_range(0, 2));
      send(item);
    end

    // random schedules with stalls and bubbles
    adv_pct = 80;
    bubble_max = 40;
    for (int n = NFFT_MIN_LOG2; n <= INV_MAX_LOG2; n++) begin
      repeat (2) begin
        item = new(n, pattern_e'($urandom_range(PAT_RANDOM, PAT_SMALL)), $urandom_range(1, 2));
        send(item);
      end
    end

    // mixed sizes back to back, heavy stalls
    adv_pct = 35;
    bubble_max = 0;
    repeat (16) begin
      item = new($urandom_range(NFFT_MIN_LOG2, INV_MAX_LOG2), pattern_e'($urandom_range(PAT_RANDOM, PAT_SMALL)),
                 $urandom_range(0, 2));
      send(item);
    end

    // mixed sizes, small first, bubbles, light stalls
    adv_pct = 95;
    bubble_max = 3;
    for (int n = INV_MAX_LOG2; n >= NFFT_MIN_LOG2; n--) begin
      item = new(n, PAT_RANDOM, 1);
      send(item);
      item = new(NFFT_MIN_LOG2, PAT_RANDOM, 0);
      send(item);
    end
    wait_drained();

    // lone frames after an idle gap, stalled around the start of their output
    for (int n = NFFT_MIN_LOG2; n <= INV_MAX_LOG2; n++) begin
      adv_pct = (n % 2 == 0) ? 95 : 50;
      repeat ($urandom_range(1, 100)) @(posedge clk);
      item = new(n, PAT_RANDOM, 0);
      send(item);
      wait_drained();
    end

    // resets in mid-frame
    adv_pct = 70;
    bubble_max = 5;
    reset_in_traffic(200);
    reset_in_traffic(20000);
    reset_in_traffic(60000);

    if (frames_checked != frames_sent) begin
      failed++;
      $error("%0d frames sent, %0d checked", frames_sent, frames_checked);
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end
endmodule
