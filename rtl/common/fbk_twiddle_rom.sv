// Twiddle ROM: W16(idx_i) from the quarter-wave cosine table, two enabled
// cycles after the index. The first stage looks up C[r] and C[Q - r], the
// second places them and sets their signs by quadrant. IDX_REG adds a stage
// ahead of these that registers r and Q - r, one copy for each table.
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

  logic [TABLE_IDX_W-1:0] offset_d;
  logic [TABLE_IDX_W-1:0] mirror_d;
  logic [TABLE_IDX_W-1:0] offset;
  logic [TABLE_IDX_W-1:0] mirror;
  logic [1:0] quadrant;
  logic [COS_W-1:0] cos_near;
  logic [COS_W-1:0] cos_far;
  logic [COS_W-1:0] cos_near_q;
  logic [COS_W-1:0] cos_far_q;
  logic [1:0] quadrant_q;
  tw_word_t near;
  tw_word_t far;
  cpx_tw_t tw_q;

  assign offset_d = TABLE_IDX_W'(idx_i[INV_MAX_LOG2-3:0]) << TABLE_STEP_LOG2;
  assign mirror_d = TABLE_IDX_W'(TABLE_QUARTER) - offset_d;

  // Table indexes
  if (IDX_REG) begin : g_idx_reg
    logic [TABLE_IDX_W-1:0] offset_q;
    logic [TABLE_IDX_W-1:0] mirror_q;
    logic [1:0] idx_quadrant_q;

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        offset_q       <= offset_d;
        mirror_q       <= mirror_d;
        idx_quadrant_q <= idx_i[INV_MAX_LOG2-1-:2];
      end
    end

    assign offset   = offset_q;
    assign mirror   = mirror_q;
    assign quadrant = idx_quadrant_q;
  end else begin : g_idx_wire
    assign offset   = offset_d;
    assign mirror   = mirror_d;
    assign quadrant = idx_i[INV_MAX_LOG2-1-:2];
  end

  // Table lookup
  fbk_twiddle_table u_near_table (
      .idx_i(offset),
      .cos_o(cos_near)
  );

  fbk_twiddle_table u_far_table (
      .idx_i(mirror),
      .cos_o(cos_far)
  );

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      cos_near_q <= cos_near;
      cos_far_q  <= cos_far;
      quadrant_q <= quadrant;
    end
  end

  // Quadrant placement and signs
  assign near = $signed(TW_W'(cos_near_q));
  assign far  = $signed(TW_W'(cos_far_q));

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
