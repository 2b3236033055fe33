// Unit testbench of the reciprocal square root against the model
module tb;
  import fbk_pkg::*;
  import fbk_model_pkg::*;

  localparam int RANDOM_CASES = 4000;
  localparam int OP_TIMEOUT = 5000;
  localparam int SWEEP_LOW = 1 << 22;
  localparam int SWEEP_HIGH = 1 << 24;

  logic                clk;
  logic                rst_n;
  logic                start;
  logic [ENERGY_W-1:0] energy;
  logic [1:0]          u_log2;
  logic                busy;
  logic                done;
  logic [GM_W-1:0]     g_mant;
  exp_t                g_exp;

  int passed;
  int failed;
  longint cycle;
  longint cycle_limit;

  fbk_rsqrt dut (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .start_i  (start),
    .energy_i (energy),
    .u_log2_i (u_log2),
    .busy_o   (busy),
    .done_o   (done),
    .g_mant_o (g_mant),
    .g_exp_o  (g_exp)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // done is a single pulse per start
  int done_count;
  always @(posedge clk) if (rst_n && done) done_count <= done_count + 1;

  // Rounding steps taken in the final test, read from the design for the sweep's count
  longint round_ups;
  longint round_downs;
  always @(posedge clk) begin
    if (rst_n && dut.state_q.name() == "ST_TEST" && dut.bound_pass && !dut.cand_lo_q) round_ups <= round_ups + 1;
    if (rst_n && dut.state_q.name() == "ST_TEST" && !dut.bound_pass && dut.cand_lo_q) round_downs <= round_downs + 1;
  end

  task automatic run_case(longint e, int u, bit at_once = 1'b0);
    int gm, eg, waited, pulses;
    rsqrt(e, u, gm, eg);

    while (busy) @(posedge clk);
    if (!at_once && $urandom_range(0, 3) == 0) repeat ($urandom_range(1, 4)) @(posedge clk);
    pulses = done_count;
    start <= 1'b1;
    energy <= e[ENERGY_W-1:0];
    u_log2 <= u[1:0];
    @(posedge clk);
    start <= 1'b0;
    energy <= {$urandom, $urandom};
    u_log2 <= $urandom;

    waited = 0;
    while (!done) begin
      @(posedge clk);
      waited++;
      if (waited > OP_TIMEOUT) begin
        $error("watchdog: no done within %0d cycles for E=%0d U=%0d", OP_TIMEOUT, e, 1 << u);
        $display("%0d passed, %0d failed", passed, failed + 1);
        $finish;
      end
    end
    if (g_mant !== gm[GM_W-1:0] || g_exp !== exp_t'(eg)) begin
      failed++;
      $error("E=%0d U=%0d: expected gm=%0d eg=%0d, seen gm=%0d eg=%0d", e, 1 << u, gm, eg, g_mant, g_exp);
      return;
    end

    // result held, no second done
    repeat ($urandom_range(1, 3)) begin
      @(posedge clk);
        if (done || g_mant !== gm[GM_W-1:0] || g_exp !== exp_t'(eg)) begin
        failed++;
        $error("E=%0d U=%0d: result not held or done repeated", e, 1 << u);
        return;
      end
    end
    if (done_count != pulses + 1) begin
      failed++;
      $error("E=%0d U=%0d: %0d done pulses", e, 1 << u, done_count - pulses);
      return;
    end
    passed++;
  endtask

  function automatic longint random_energy();
    int bits;
    longint e;
    bits = $urandom_range(1, ENERGY_W);
    e = {$urandom, $urandom};
    e &= (longint'(1) <<< bits) - 1;
    e |= longint'(1) <<< (bits - 1);
    return e;
  endfunction

  // One computation per value of the scaled energy X = x / 2^24 in [1/4, 1], with the
  // smallest energy of that X. The Newton steps see only X, and a larger energy of the same X
  // only makes the round-up test harder, so these cases bound every energy. X = 1/4 comes only
  // from an energy just above a power of four, truncated.
  task automatic sweep(int first, int last);
    int gm, eg, waited;
    longint e;
    for (int x = first; x <= last; x++) begin
      e = (x == SWEEP_LOW) ? (longint'(1) <<< 42) + 1 : longint'(x) <<< 20;
      rsqrt(e, 0, gm, eg);
      start <= 1'b1;
      energy <= e[ENERGY_W-1:0];
      u_log2 <= 2'd0;
      @(posedge clk);
      start <= 1'b0;
      waited = 0;
      while (!done) begin
        @(posedge clk);
        waited++;
        if (waited > OP_TIMEOUT) begin
          $error("watchdog: no done within %0d cycles for E=%0d", OP_TIMEOUT, e);
          $display("%0d passed, %0d failed", passed, failed + 1);
          $finish;
        end
      end
      if (g_mant !== gm[GM_W-1:0] || g_exp !== exp_t'(eg)) begin
        failed++;
        if (failed < 10) $error("E=%0d U=1: expected gm=%0d eg=%0d, seen gm=%0d eg=%0d", e, gm, eg, g_mant, g_exp);
      end else begin
        passed++;
      end
    end
    @(posedge clk);
    $display("sweep of X from %0d to %0d: %0d round-ups, %0d round-downs", first, last, round_ups, round_downs);
    if (round_ups != 0) begin
      failed++;
      $error("the final test rounded up %0d times", round_ups);
    end
  endtask

  initial begin
    longint top;
    string test;
    int first, last;
    cycle_limit = 64'd50_000_000;
    round_ups = 0;
    round_downs = 0;
    passed = 0;
    failed = 0;
    cycle = 0;
    done_count = 0;
    start = 1'b0;
    energy = '0;
    u_log2 = '0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    if (!$value$plusargs("TEST=%s", test)) test = "rsqrt";
    if (test == "sweep") begin
      if (!$value$plusargs("FIRST=%d", first)) first = SWEEP_LOW;
      if (!$value$plusargs("LAST=%d", last)) last = SWEEP_HIGH;
      cycle_limit = 64'd80 * (last - first + 1) + 64'd1000;
      sweep(first, last);
      $display("%0d passed, %0d failed", passed, failed);
      $finish;
    end

    // edge energies
    top = (longint'(1) <<< ENERGY_W) - 1;
    for (int u = 0; u < 4; u++) begin
      run_case(1, u);
      run_case(2, u);
      run_case(3, u);
      for (int b = 2; b < ENERGY_W; b++) begin
        run_case((longint'(1) <<< b) - 1, u);
        run_case(longint'(1) <<< b, u);
        run_case((longint'(1) <<< b) + 1, u);
      end
      run_case(top, u);
      run_case(top - 1, u);
    end

    // random energies
    for (int i = 0; i < RANDOM_CASES; i++) run_case(random_energy(), $urandom_range(0, 3));

    // reset in mid-computation, then a first start right after
    while (busy) @(posedge clk);
    start <= 1'b1;
    energy <= 46'd12345;
    u_log2 <= 2'd1;
    @(posedge clk);
    start <= 1'b0;
    rst_n <= 1'b0;
    @(posedge clk);
    if (busy || done) begin
      failed++;
      $error("busy or done high in reset");
    end
    rst_n <= 1'b1;
    run_case(77, 3, 1'b1);

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  always @(posedge clk) begin
    if (cycle > cycle_limit) begin
      $error("watchdog: simulation did not finish");
      $display("%0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end
endmodule
