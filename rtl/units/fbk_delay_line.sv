// Fixed delay of DELAY enabled cycles with a registered output. Short lines
// are flop chains. Longer ones keep word pairs in a single-port RAM of twice
// the width, written on even and read on odd enabled cycles. The low CTRL_W
// bits are control and read as zero until the line has filled once after
// reset.
module fbk_delay_line #(
    parameter int unsigned WIDTH  = 8,
    parameter int unsigned CTRL_W = 1,
    parameter int unsigned DELAY  = 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             en_i,
    input  logic [WIDTH-1:0] data_i,
    output logic [WIDTH-1:0] data_o
);

  `include "fbk_assert.svh"

  localparam int unsigned FLOP_MAX_DELAY = 4;
  localparam int unsigned DATA_W = WIDTH - CTRL_W;

  if (DELAY == 0) begin : g_wire

    assign data_o = data_i;

  end else if (DELAY <= FLOP_MAX_DELAY) begin : g_flops

    logic [CTRL_W-1:0] ctrl_q[DELAY];
    logic [DATA_W-1:0] data_q[DELAY];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ctrl_q <= '{default: '0};
      end else if (en_i) begin
        ctrl_q[0] <= data_i[CTRL_W-1:0];
        for (int unsigned i = 1; i < DELAY; i++) ctrl_q[i] <= ctrl_q[i-1];
      end
    end

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        data_q[0] <= data_i[WIDTH-1:CTRL_W];
        for (int unsigned i = 1; i < DELAY; i++) data_q[i] <= data_q[i-1];
      end
    end

    assign data_o = {data_q[DELAY-1], ctrl_q[DELAY-1]};

  end else begin : g_ram

    // Word pairs, written on even and read on odd cycles
    localparam int unsigned LAG = (DELAY - 3) / 2;
    localparam int unsigned DEPTH = 2 ** $clog2(LAG + 2);
    localparam int unsigned ADDR_W = $clog2(DEPTH);

    if (DELAY % 2 == 0) begin : g_delay_check
      $error("fbk_delay_line needs an odd DELAY above FLOP_MAX_DELAY");
    end

    // Word slices of the pair registers and the output select
    localparam int unsigned SLICE_W = 32;
    localparam int unsigned SLICES = (WIDTH + SLICE_W - 1) / SLICE_W;

    logic               odd_q;
    logic [ SLICES-1:0] slice_odd_q;
    logic               ram_odd_q;
    logic [ ADDR_W-1:0] wr_addr_q;
    logic [ ADDR_W-1:0] rd_addr_q;
    logic [ ADDR_W-1:0] ram_addr_q;
    logic               primed_q;
    logic               read_ok;
    logic               fresh_q;
    logic [2*WIDTH-1:0] pair;
    logic [2*WIDTH-1:0] rdata;
    logic [  WIDTH-1:0] read_word;
    logic [ CTRL_W-1:0] ctrl_q;
    logic [ DATA_W-1:0] data_q;

    // Ring pointers. The first even cycle writes an empty pair, which only
    // shifts every pair up by one address. The RAM address of the next cycle
    // is set up a cycle ahead, so no mux sits between the flag and the macros.
    assign read_ok = primed_q || (32'(wr_addr_q) == LAG + 1);

    // The even and odd flag has a copy for the RAM request and one for every
    // word slice, all toggling together. Keep stops synthesis from joining
    // them into one register that drives the whole line.
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        slice_odd_q <= '0;
        ram_odd_q   <= 1'b0;
      end else if (en_i) begin
        slice_odd_q <= ~slice_odd_q;
        ram_odd_q   <= !ram_odd_q;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        odd_q      <= 1'b0;
        wr_addr_q  <= '0;
        rd_addr_q  <= '0 - ADDR_W'(LAG);
        ram_addr_q <= '0;
        primed_q   <= 1'b0;
        fresh_q    <= 1'b0;
      end else if (en_i) begin
        odd_q <= !odd_q;
        if (!odd_q) begin
          wr_addr_q  <= wr_addr_q + 1'b1;
          rd_addr_q  <= rd_addr_q + 1'b1;
          ram_addr_q <= rd_addr_q + 1'b1;
        end else begin
          ram_addr_q <= wr_addr_q;
          primed_q <= read_ok;
          fresh_q <= read_ok;
        end
      end
    end

    // Pair assembly and output select, slice by slice
    for (genvar b = 0; b < SLICES; b++) begin : g_slice
      localparam int unsigned LO = b * SLICE_W;
      localparam int unsigned LEN = (WIDTH - LO < SLICE_W) ? WIDTH - LO : SLICE_W;

      logic [LEN-1:0] even_q;
      logic [LEN-1:0] pair_lo_q;
      logic [LEN-1:0] pair_hi_q;

      always_ff @(posedge clk_i) begin
        if (en_i) begin
          if (!slice_odd_q[b]) begin
            even_q <= data_i[LO+:LEN];
          end else begin
            pair_lo_q <= even_q;
            pair_hi_q <= data_i[LO+:LEN];
          end
        end
      end

      assign pair[LO+:LEN] = pair_lo_q;
      assign pair[WIDTH+LO+:LEN] = pair_hi_q;
      assign read_word[LO+:LEN] = slice_odd_q[b] ? rdata[WIDTH+LO+:LEN] : rdata[LO+:LEN];
    end

    fbk_ram_1p #(
        .DEPTH(DEPTH),
        .WIDTH(2 * WIDTH)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .en_i   (en_i),
        .we_i   (!ram_odd_q),
        .addr_i (ram_addr_q),
        .wdata_i(pair),
        .rdata_o(rdata)
    );

    // Output register, low word of the pair on even cycles
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ctrl_q <= '0;
      end else if (en_i) begin
        ctrl_q <= fresh_q ? read_word[CTRL_W-1:0] : '0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (en_i) data_q <= read_word[WIDTH-1:CTRL_W];
    end

    assign data_o = {data_q, ctrl_q};

    `FBK_ASSERT(a_read_behind_write, rd_addr_q == wr_addr_q - ADDR_W'(LAG))
    `FBK_ASSERT(a_ram_addr, ram_addr_q == (odd_q ? rd_addr_q : wr_addr_q))
    `FBK_ASSERT(a_odd_copies_agree, slice_odd_q == {SLICES{odd_q}} && ram_odd_q == odd_q)

  end

  `FBK_ASSERT_KNOWN(a_en_known, en_i)

endmodule
