// Formal wrapper of fbk_fifo: one tracked word and the occupancy
module fv_fifo #(
    parameter int unsigned WIDTH = 4,
    parameter int unsigned DEPTH = 4
) (
    input logic             clk_i,
    input logic             push_i,
    input logic [WIDTH-1:0] wdata_i,
    input logic             pop_i,
    input logic             pick_i
);

  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);

  logic started_q = 1'b0;
  logic rst_ni;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_ni = started_q;

  logic [WIDTH-1:0] rdata;
  logic empty;
  logic full;
  logic [LEVEL_W-1:0] level;

  fbk_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (push_i),
      .wdata_i(wdata_i),
      .pop_i  (pop_i),
      .rdata_o(rdata),
      .empty_o(empty),
      .full_o (full),
      .level_o(level)
  );

  // Legal use
  always_comb begin
    if (full) assume (!push_i);
    if (empty) assume (!pop_i);
  end

  // Words inside, counted here
  logic [LEVEL_W-1:0] count_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) count_q <= '0;
    else count_q <= count_q + LEVEL_W'(push_i) - LEVEL_W'(pop_i);
  end

  // One word picked at its push and followed to its pop. ahead_q counts the
  // words in front of it.
  logic [WIDTH-1:0] track_q;

  logic tracking_q;
  logic popped_q;
  logic [LEVEL_W-1:0] ahead_q;
  logic take_now;
  logic head_pop;

  assign take_now = rst_ni && !tracking_q && !popped_q && push_i && pick_i;
  assign head_pop = tracking_q && pop_i && (ahead_q == '0);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tracking_q <= 1'b0;
      popped_q   <= 1'b0;
      ahead_q    <= '0;
    end else if (take_now) begin
      tracking_q <= 1'b1;
      track_q    <= wdata_i;
      ahead_q    <= count_q - LEVEL_W'(pop_i);
    end else if (head_pop) begin
      tracking_q <= 1'b0;
      popped_q   <= 1'b1;
    end else if (tracking_q && pop_i) begin
      ahead_q <= ahead_q - 1'b1;
    end
  end

  // Nothing lost, duplicated or reordered. The RAM-backed FIFO may still
  // show empty for a few cycles after a push, so only the flop FIFO checks
  // empty exactly.
  always_comb begin
    if (rst_ni) begin
      a_level : assert (level == count_q);
      a_empty : assert (!empty || (DEPTH * WIDTH > 4096) || (count_q == '0));
      a_not_empty : assert (empty || (count_q != '0));
      a_full : assert (full == (32'(count_q) == DEPTH));
      a_inside : assert (!tracking_q || (ahead_q < count_q));
      a_order : assert (!(tracking_q && ahead_q == '0 && !empty) || (rdata == track_q));
    end
  end

  // Helper invariants for induction, flop FIFO only. The tracked word sits
  // ahead_q entries behind the read pointer.
  if (DEPTH * WIDTH <= 4096) begin : g_flop_helpers
    localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

    function automatic logic [PTR_W-1:0] wrap(input int unsigned index);
      return PTR_W'((index >= DEPTH) ? index - DEPTH : index);
    endfunction

    always_comb begin
      if (rst_ni) begin
        a_write_ptr : assert (u_dut.wr_ptr_q == wrap(32'(u_dut.rd_ptr_q) + 32'(count_q)));
        a_count_bound : assert (32'(count_q) <= DEPTH);
        a_read_ptr : assert (32'(u_dut.rd_ptr_q) < DEPTH);
        a_stored : assert (!tracking_q ||
            u_dut.g_flops.mem_q[wrap(32'(u_dut.rd_ptr_q) + 32'(ahead_q))] == track_q);
      end
    end
  end

  // Helper invariants for induction, RAM-backed FIFO with the behavioural RAM.
  // The words in order are the output buffer, the read in flight and then
  // the RAM from the read pointer on.
`ifdef FV_RAM_STUB
  if (DEPTH * WIDTH > 4096) begin : g_ram_helpers
    localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

    function automatic logic [PTR_W-1:0] wrap(input int unsigned index);
      return PTR_W'((index >= DEPTH) ? index - DEPTH : index);
    endfunction

    int unsigned buffered;
    int unsigned ram_ahead;

    assign buffered  = 32'(u_dut.g_ram.out_count_q) + 32'(u_dut.g_ram.read_pending_q);
    assign ram_ahead = 32'(ahead_q) - buffered;

    always_comb begin
      if (rst_ni) begin
        a_write_ptr : assert (u_dut.wr_ptr_q ==
            wrap(32'(u_dut.rd_ptr_q) + 32'(u_dut.g_ram.stored_q)));
        a_count_bound : assert (32'(count_q) <= DEPTH);
        a_read_ptr : assert (32'(u_dut.rd_ptr_q) < DEPTH);
        a_buffer_bound : assert (buffered <= 2);
        a_level_sum : assert (32'(level) == 32'(u_dut.g_ram.stored_q) + buffered);
        a_no_collision : assert (!(u_dut.g_ram.ram_we && u_dut.g_ram.ram_re) ||
            u_dut.wr_ptr_q != u_dut.rd_ptr_q);
        a_in_buffer : assert (!tracking_q || 32'(ahead_q) >= 32'(u_dut.g_ram.out_count_q) ||
            u_dut.g_ram.out_q[ahead_q[0]] == track_q);
        a_in_flight : assert (!(tracking_q && u_dut.g_ram.read_pending_q &&
            32'(ahead_q) == 32'(u_dut.g_ram.out_count_q)) || u_dut.g_ram.u_ram.rdata_q == track_q);
        a_in_ram : assert (!tracking_q || 32'(ahead_q) < buffered ||
            u_dut.g_ram.u_ram.mem_q[wrap(32'(u_dut.rd_ptr_q) + ram_ahead)] == track_q);
      end
    end
  end
`endif

  // Reached: a word that waited behind others comes out
  always_comb begin
    if (rst_ni) c_out_behind : cover (popped_q && DEPTH > 1 && count_q == '0);
  end

endmodule
