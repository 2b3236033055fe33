// D window of the FIR engine. Every slot holds one batch, and each of the 32
// banks holds the columns of one residue mod 32, so a read of 32 consecutive
// columns touches every bank once and is rotated into lane order. Row 0 is
// real, so its low half carries the rho row in the imaginary field. A read
// and a write can reach one bank in the same cycle, always for different
// slots and so for different words, which the two-port RAM serves together.
`include "fbk_assert.svh"

module fbk_apc_fir_dwin
  import fbk_apc_pkg::*;
  import fbk_apc_fir_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Writes of the lag engine
    input dwin_col_wr_t col_wr_i,
    input dwin_blk_wr_t blk_wr_i,
    input logic         done_i,
    input logic         done_slot_i,

    // Slot state
    output logic [DWIN_SLOTS-1:0] full_o,
    input  logic [DWIN_SLOTS-1:0] release_i,

    // Solver reads
    input  logic                  rd_i,
    input  logic                  rd_slot_i,
    input  logic [DWIN_ROW_W-1:0] rd_row_i,
    input  logic [     TAP_W-1:0] rd_off_i,
    output cfp_t [     LANES-1:0] rd_data_o
);

  localparam int unsigned ROT_W = TAP_W;
  localparam int unsigned ROT_STEPS = TAP_W;

  typedef logic [DWIN_ADDR_W-1:0] addr_t;

  function automatic addr_t place(input logic slot, input addr_t local_addr);
    return slot ? ~local_addr : local_addr;
  endfunction

  // Slot state
  logic [DWIN_SLOTS-1:0] full_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_q <= '0;
    end else begin
      for (int unsigned s = 0; s < DWIN_SLOTS; s++) begin
        if (done_i && done_slot_i == 1'(s)) full_q[s] <= 1'b1;
        else if (release_i[s]) full_q[s] <= 1'b0;
      end
    end
  end

  assign full_o = full_q;

  // Read request decode
  logic read_lag;
  logic read_y;
  logic read_rho;

  assign read_lag = rd_row_i < DWIN_ROW_W'(N_MAX);
  assign read_y   = rd_row_i == DWIN_ROW_W'(DWIN_ROW_Y);
  assign read_rho = rd_row_i == DWIN_ROW_W'(DWIN_ROW_RHO);

  // Banks
  logic  [DWIN_BANKS-1:0] bank_we;
  addr_t                  bank_waddr[DWIN_BANKS];
  cfp_t                   bank_wdata[DWIN_BANKS];
  logic  [DWIN_BANKS-1:0] bank_re;
  addr_t                  bank_raddr[DWIN_BANKS];
  cfp_t                   bank_rdata[DWIN_BANKS];

  for (genvar k = 0; k < DWIN_BANKS; k++) begin : g_banks
    localparam logic [TAP_W-1:0] BANK = TAP_W'(k);
    localparam int unsigned LANE = k % LAG_LANES;

    logic  [TAP_W-1:0] col_bank;
    logic  [      1:0] blk_quarter;
    logic              col_hit;
    logic              blk_hit;
    logic  [TAP_W-1:0] rd_local;
    logic              rd_high;
    logic              rd_valid;
    addr_t             rd_addr;

    // Write port: a y column or one lane of a lag block
    assign col_bank = {col_wr_i.col[TAP_W-1] ^ col_wr_i.slot, col_wr_i.col[TAP_W-2:0]};
    assign blk_quarter = {blk_wr_i.block[1] ^ blk_wr_i.slot, blk_wr_i.block[0]};
    assign col_hit = col_wr_i.valid && col_bank == BANK;
    assign blk_hit = blk_wr_i.valid && blk_wr_i.mask[LANE] && blk_quarter == BANK[TAP_W-1:TAP_W-2];

    always_comb begin
      bank_we[k] = col_hit || blk_hit;
      if (col_hit) begin
        bank_waddr[k] = place(col_wr_i.slot, addr_t'(DWIN_LOC_Y) + addr_t'(col_wr_i.col[COL_W-1]));
        bank_wdata[k] = col_wr_i.data;
      end else begin
        bank_waddr[k] = place(
          blk_wr_i.slot,
          blk_wr_i.block[BLOCK_W-1] ?
                              addr_t'(DWIN_LOC_HIGH) + addr_t'(blk_wr_i.row) : addr_t'(blk_wr_i.row)
        );
        bank_wdata[k] = blk_wr_i.data[LANE];
      end
    end

    // Read port. The decode is repeated in every bank, which keeps the
    // request ports off one shared net to all 32 macros. Columns that the
    // row never holds are not read, because their addresses may belong to
    // the other slot.
    assign rd_local = {BANK[TAP_W-1] ^ rd_slot_i, BANK[TAP_W-2:0]};
    assign rd_high  = rd_local < rd_off_i;

    always_comb begin
      rd_valid = 1'b0;
      rd_addr  = '0;
      if (read_lag) begin
        rd_valid = !rd_high || COL_W'(rd_local) + COL_W'(rd_row_i) <= COL_W'(DWIN_COLS - 1 - LANES);
        rd_addr = rd_high ? addr_t'(DWIN_LOC_HIGH) + addr_t'(rd_row_i) : addr_t'(rd_row_i);
      end else if (read_y) begin
        rd_valid = !rd_high || COL_W'(rd_local) <= COL_W'(DWIN_COLS - 1 - LANES);
        rd_addr  = addr_t'(DWIN_LOC_Y) + addr_t'(rd_high);
      end else if (read_rho) begin
        rd_valid = !rd_high;
      end
    end

    assign bank_re[k]    = rd_i && rd_valid;
    assign bank_raddr[k] = place(rd_slot_i, rd_addr);

    fbk_ram_2p #(
        .DEPTH(DWIN_DEPTH),
        .WIDTH($bits(cfp_t))
    ) u_bank (
        .clk_i  (clk_i),
        .we_i   (bank_we[k]),
        .waddr_i(bank_waddr[k]),
        .wdata_i(bank_wdata[k]),
        .re_i   (bank_re[k]),
        .raddr_i(bank_raddr[k]),
        .rdata_o(bank_rdata[k])
    );
  end

  // Read stage 1: rotation, field and lane validity
  logic [ROT_W-1:0] rot_q;
  logic             row0_q;
  logic             rho_q;
  logic [LANES-1:0] lane_ok_q;
  logic [LANES-1:0] lane_ok;

  always_comb begin
    for (int unsigned p = 0; p < LANES; p++) begin
      logic [COL_W:0] col;
      col = (COL_W + 1)'(rd_off_i) + (COL_W + 1)'(p);
      lane_ok[p] = 1'b0;
      if (read_lag) lane_ok[p] = col + (COL_W + 1)'(rd_row_i) <= (COL_W + 1)'(DWIN_COLS - 1);
      else if (read_y) lane_ok[p] = col <= (COL_W + 1)'(DWIN_COLS - 1);
      else if (read_rho) lane_ok[p] = col < (COL_W + 1)'(LANES);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_i) begin
      rot_q     <= {rd_off_i[TAP_W-1] ^ rd_slot_i, rd_off_i[TAP_W-2:0]};
      row0_q    <= rd_row_i == '0;
      rho_q     <= read_rho;
      lane_ok_q <= lane_ok;
    end
  end

  // Lane p takes bank (p + rot) mod 32, in five rotation steps
  cfp_t rot_data[ROT_STEPS+1][LANES];

  always_comb begin
    for (int unsigned p = 0; p < LANES; p++) rot_data[0][p] = bank_rdata[p];
    for (int unsigned s = 0; s < ROT_STEPS; s++) begin
      for (int unsigned p = 0; p < LANES; p++) begin
        rot_data[s+1][p] = rot_q[s] ? rot_data[s][(p+(1<<s))%LANES] : rot_data[s][p];
      end
    end
  end

  // Read stage 2: output register
  always_ff @(posedge clk_i) begin
    for (int unsigned p = 0; p < LANES; p++) begin
      if (!lane_ok_q[p]) rd_data_o[p] <= '0;
      else if (rho_q) rd_data_o[p] <= '{re: rot_data[ROT_STEPS][p].im, im: FP_ZERO};
      else if (row0_q) rd_data_o[p] <= '{re: rot_data[ROT_STEPS][p].re, im: FP_ZERO};
      else rd_data_o[p] <= rot_data[ROT_STEPS][p];
    end
  end

  // Assertions
  `FBK_ASSERT(a_read_full, rd_i |-> full_q[rd_slot_i])
  `FBK_ASSERT(a_release_full, release_i == '0 || (release_i & ~full_q) == '0)
  `FBK_ASSERT(a_col_write_free, col_wr_i.valid |-> !full_q[col_wr_i.slot])
  `FBK_ASSERT(a_blk_write_free, blk_wr_i.valid |-> !full_q[blk_wr_i.slot])
  `FBK_ASSERT(a_done_free, done_i |-> !full_q[done_slot_i])
  `FBK_ASSERT(a_one_writer, !(col_wr_i.valid && blk_wr_i.valid))
  `FBK_ASSERT(a_read_row, rd_i |-> read_lag || read_y || read_rho)
  `FBK_ASSERT_KNOWN(a_known_full, full_q)

endmodule
