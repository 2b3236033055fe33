// Twiddle ROM: W16(idx_i) from the quarter-wave cosine table, two enabled
// cycles after the index. The table is cut into parts of 2^PART_LOG2 entries.
// The first stage looks up C[r] and C[Q - r] in every part at once, and the
// second selects the right part, places the two values and sets their signs
// by quadrant. IDX_REG adds a stage ahead of these that registers the index,
// one copy for each part.
module fbk_twiddle_rom
  import fbk_pkg::*;
#(
    parameter bit IDX_REG = 1'b0
) (
    input  logic                       clk_i,
    input  logic                       en_i,
    input  logic    [INV_MAX_LOG2-1:0] idx_i,
    output cpx_tw_t                    tw_o
);

  `include "fbk_assert.svh"

  localparam int unsigned TABLE_QUARTER = 2 ** (TW_TABLE_LOG2 - 2);
  localparam int unsigned TABLE_IDX_W = $clog2(TABLE_QUARTER + 1);
  localparam int unsigned TABLE_STEP_LOG2 = TW_TABLE_LOG2 - INV_MAX_LOG2;
  localparam int unsigned COS_W = TW_FRAC + 1;
  localparam int unsigned PART_LOG2 = 9;
  localparam int unsigned PART_SEL_W = TABLE_IDX_W - PART_LOG2;
  // The last part holds the single entry C[Q]
  localparam int unsigned PARTS = (TABLE_QUARTER >> PART_LOG2) + 1;

  typedef logic [PART_LOG2-1:0] low_t;
  typedef logic [PART_SEL_W-1:0] sel_t;
  typedef logic [COS_W-1:0] cos_t;

  logic [TABLE_IDX_W-1:0] offset_d;
  logic [TABLE_IDX_W-1:0] mirror_d;
  low_t near_low[PARTS];
  low_t far_low[PARTS];
  sel_t near_sel;
  sel_t far_sel;
  logic [1:0] quadrant;
  cos_t near_part[PARTS];
  cos_t far_part[PARTS];
  cos_t near_part_q[PARTS];
  cos_t far_part_q[PARTS];
  sel_t near_sel_q;
  sel_t far_sel_q;
  logic [1:0] quadrant_q;
  cos_t cos_near;
  cos_t cos_far;
  tw_word_t near;
  tw_word_t far;
  cpx_tw_t tw_q;

  assign offset_d = TABLE_IDX_W'(idx_i[INV_MAX_LOG2-3:0]) << TABLE_STEP_LOG2;
  assign mirror_d = TABLE_IDX_W'(TABLE_QUARTER) - offset_d;

  // Table indexes
  if (IDX_REG) begin : g_idx_reg
    low_t near_low_q[PARTS];
    low_t far_low_q[PARTS];
    sel_t idx_near_sel_q;
    sel_t idx_far_sel_q;
    logic [1:0] idx_quadrant_q;

    // Every part has its own copy of the low index bits, which keep stops
    // synthesis from joining again, so no register drives the whole table.
    (* keep *)
    always_ff @(posedge clk_i) begin
      if (en_i) begin
        for (int unsigned p = 0; p < PARTS; p++) begin
          near_low_q[p] <= offset_d[PART_LOG2-1:0];
          far_low_q[p]  <= mirror_d[PART_LOG2-1:0];
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        idx_near_sel_q <= offset_d[TABLE_IDX_W-1:PART_LOG2];
        idx_far_sel_q  <= mirror_d[TABLE_IDX_W-1:PART_LOG2];
        idx_quadrant_q <= idx_i[INV_MAX_LOG2-1-:2];
      end
    end

    assign near_low = near_low_q;
    assign far_low  = far_low_q;
    assign near_sel = idx_near_sel_q;
    assign far_sel  = idx_far_sel_q;
    assign quadrant = idx_quadrant_q;
  end else begin : g_idx_wire
    for (genvar p = 0; p < PARTS; p++) begin : g_low
      assign near_low[p] = offset_d[PART_LOG2-1:0];
      assign far_low[p]  = mirror_d[PART_LOG2-1:0];
    end

    assign near_sel = offset_d[TABLE_IDX_W-1:PART_LOG2];
    assign far_sel  = mirror_d[TABLE_IDX_W-1:PART_LOG2];
    assign quadrant = idx_i[INV_MAX_LOG2-1-:2];
  end

  // Part lookups
  for (genvar p = 0; p < PARTS; p++) begin : g_part
    fbk_twiddle_table #(
        .PART_LOG2(PART_LOG2),
        .PART     (p)
    ) u_near_table (
        .idx_i(near_low[p]),
        .cos_o(near_part[p])
    );

    fbk_twiddle_table #(
        .PART_LOG2(PART_LOG2),
        .PART     (p)
    ) u_far_table (
        .idx_i(far_low[p]),
        .cos_o(far_part[p])
    );
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      near_part_q <= near_part;
      far_part_q  <= far_part;
      near_sel_q  <= near_sel;
      far_sel_q   <= far_sel;
      quadrant_q  <= quadrant;
    end
  end

  // Part select
  always_comb begin
    cos_near = '0;
    cos_far  = '0;
    for (int unsigned p = 0; p < PARTS; p++) begin
      if (near_sel_q == PART_SEL_W'(p)) cos_near = near_part_q[p];
      if (far_sel_q == PART_SEL_W'(p)) cos_far = far_part_q[p];
    end
  end

  // Quadrant placement and signs
  assign near = $signed(TW_W'(cos_near));
  assign far  = $signed(TW_W'(cos_far));

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      case (quadrant_q)
        2'd0: begin
          tw_q.re <= near;
          tw_q.im <= -far;
        end
        2'd1: begin
          tw_q.re <= -far;
          tw_q.im <= -near;
        end
        2'd2: begin
          tw_q.re <= -near;
          tw_q.im <= far;
        end
        default: begin
          tw_q.re <= far;
          tw_q.im <= near;
        end
      endcase
    end
  end

  assign tw_o = tw_q;

  `FBK_ASSERT_KNOWN(a_en_known, en_i, clk_i, 1'b1)
  `FBK_ASSERT(a_index_known, en_i |-> !$isunknown(idx_i), clk_i, 1'b1)

endmodule
