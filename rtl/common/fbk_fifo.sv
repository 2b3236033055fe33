// First-word fall-through FIFO. Small FIFOs keep their entries in flops. Large
// ones use a two-port RAM and prefetch into a two-entry output buffer, which
// hides the read latency so that a pop every cycle is sustained. In that case
// a pushed word shows at rdata_o three cycles later. A push while full and a
// pop while empty are not allowed.
module fbk_fifo #(
    parameter  int unsigned WIDTH   = 32,
    parameter  int unsigned DEPTH   = 16,
    localparam int unsigned LEVEL_W = $clog2(DEPTH + 1)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               push_i,
    input  logic [  WIDTH-1:0] wdata_i,
    input  logic               pop_i,
    output logic [  WIDTH-1:0] rdata_o,
    output logic               empty_o,
    output logic               full_o,
    output logic [LEVEL_W-1:0] level_o
);

  `include "fbk_assert.svh"

  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic [LEVEL_W-1:0] level_d;
  logic [LEVEL_W-1:0] level_q;
  logic [PTR_W-1:0] wr_ptr_d;
  logic [PTR_W-1:0] wr_ptr_q;
  logic [PTR_W-1:0] rd_ptr_d;
  logic [PTR_W-1:0] rd_ptr_q;
  logic read_step;
  logic empty_d;
  logic empty_q;

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    return (32'(ptr) == DEPTH - 1) ? '0 : ptr + 1'b1;
  endfunction

  // Occupancy and pointers
  always_comb begin
    level_d = level_q;
    if (push_i && !pop_i) level_d = level_q + 1'b1;
    if (!push_i && pop_i) level_d = level_q - 1'b1;

    wr_ptr_d = push_i ? next_ptr(wr_ptr_q) : wr_ptr_q;
    rd_ptr_d = read_step ? next_ptr(rd_ptr_q) : rd_ptr_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q  <= '0;
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      empty_q  <= 1'b1;
    end else begin
      level_q  <= level_d;
      wr_ptr_q <= wr_ptr_d;
      rd_ptr_q <= rd_ptr_d;
      empty_q  <= empty_d;
    end
  end

  // The empty flag is a register of its own, so that a valid output built
  // from it leaves the unit straight from a flop
  assign level_o = level_q;
  assign full_o  = (32'(level_q) == DEPTH);
  assign empty_o = empty_q;

  if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flops

    logic [WIDTH-1:0] mem_q[DEPTH];

    always_ff @(posedge clk_i) begin
      if (push_i) mem_q[wr_ptr_q] <= wdata_i;
    end

    assign read_step = pop_i;
    assign rdata_o   = mem_q[rd_ptr_q];
    assign empty_d   = (level_d == '0);

    `FBK_ASSERT(a_empty_flag, empty_q == (level_q == '0))

  end else begin : g_ram

    localparam int unsigned OUT_DEPTH = 2;

    logic [LEVEL_W-1:0] stored_d;
    logic [LEVEL_W-1:0] stored_q;
    logic read_pending_q;
    logic [1:0] out_count_d;
    logic [1:0] out_count_q;
    logic [1:0] out_kept;
    logic [WIDTH-1:0] ram_rdata;
    logic ram_we;
    logic ram_re;
    logic [WIDTH-1:0] out_q[OUT_DEPTH];

    fbk_ram_2p #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (ram_we),
        .waddr_i(wr_ptr_q),
        .wdata_i(wdata_i),
        .re_i   (ram_re),
        .raddr_i(rd_ptr_q),
        .rdata_o(ram_rdata)
    );

    // No RAM access in reset, whatever state the control flops power up in
    assign ram_we = push_i && rst_ni;
    assign ram_re = read_step && rst_ni;

    // Prefetch while the output buffer has room for the word in flight
    assign out_kept  = out_count_q - 2'(pop_i);
    assign read_step = (stored_q != '0) && (32'(out_kept) + 32'(read_pending_q) < OUT_DEPTH);

    always_comb begin
      stored_d = stored_q;
      if (push_i && !read_step) stored_d = stored_q + 1'b1;
      if (!push_i && read_step) stored_d = stored_q - 1'b1;

      out_count_d = out_kept + 2'(read_pending_q);
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stored_q       <= '0;
        read_pending_q <= 1'b0;
        out_count_q    <= '0;
      end else begin
        stored_q       <= stored_d;
        read_pending_q <= read_step;
        out_count_q    <= out_count_d;
      end
    end

    // Output buffer, head in entry 0
    always_ff @(posedge clk_i) begin
      if (pop_i) out_q[0] <= out_q[1];
      if (read_pending_q) out_q[out_kept[0]] <= ram_rdata;
    end

    assign rdata_o = out_q[0];
    assign empty_d = (out_count_d == '0);

    `FBK_ASSERT(a_empty_flag, empty_q == (out_count_q == '0))

    `FBK_ASSERT(a_out_count_bound, 32'(out_count_q) + 32'(read_pending_q) <= OUT_DEPTH)
    `FBK_ASSERT(a_level_sum, 32'(level_q) == 32'(stored_q) + 32'(read_pending_q) + 32'(out_count_q))

  end

  `FBK_ASSERT(a_no_overflow, push_i |-> !full_o)
  `FBK_ASSERT(a_no_underflow, pop_i |-> !empty_o)
  `FBK_ASSERT(a_level_bound, 32'(level_q) <= DEPTH)
  `FBK_ASSERT_KNOWN(a_push_known, push_i)
  `FBK_ASSERT_KNOWN(a_pop_known, pop_i)

`ifdef FBK_ASSERTIONS_ON
  // Order check: a shadow copy of every word, read back in push order
  logic [WIDTH-1:0] shadow_q[DEPTH];
  int unsigned shadow_wr_q;
  int unsigned shadow_rd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_wr_q <= 0;
      shadow_rd_q <= 0;
    end else begin
      if (push_i) begin
        shadow_q[shadow_wr_q] <= wdata_i;
        shadow_wr_q <= (shadow_wr_q + 1 == DEPTH) ? 0 : shadow_wr_q + 1;
      end
      if (pop_i) shadow_rd_q <= (shadow_rd_q + 1 == DEPTH) ? 0 : shadow_rd_q + 1;
    end
  end

  `FBK_ASSERT(a_in_order, pop_i |-> rdata_o == shadow_q[shadow_rd_q])
`endif

endmodule
