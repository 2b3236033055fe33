// Result output. The sequencer reserves the result registers when it issues
// the last step of a batch, and the lanes fill them while the next batch
// loads. Results then leave lane by lane from a 32-way mux into one output
// register.
`include "fbk_assert.svh"

module fbk_apc_solver_out
  import fbk_apc_pkg::*;
  import fbk_apc_solver_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                  reserve_i,
    input  apc_tag_t              tag_i,
    input  logic      [ LANE_W:0] lanes_i,
    input  logic                  avail_i,
    input  lane_res_t [LANES-1:0] lane_res_i,
    output logic                  pending_o,

    output logic       res_valid_o,
    input  logic       res_ready_i,
    output solve_res_t res_o
);

  logic                  pending_q;
  logic                  avail_q;
  apc_tag_t              tag_q;
  logic       [LANE_W:0] lanes_q;
  logic       [LANE_W:0] index_q;
  logic                  res_valid_q;
  solve_res_t            res_q;
  logic                  send;
  lane_res_t             picked;

  assign send   = pending_q && avail_q && (index_q != lanes_q) && (!res_valid_q || res_ready_i);
  assign picked = lane_res_i[index_q[LANE_W-1:0]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q   <= 1'b0;
      avail_q     <= 1'b0;
      tag_q       <= '0;
      lanes_q     <= '0;
      index_q     <= '0;
      res_valid_q <= 1'b0;
    end else begin
      if (reserve_i) begin
        pending_q <= 1'b1;
        tag_q     <= tag_i;
        lanes_q   <= lanes_i;
        index_q   <= '0;
      end
      if (avail_i) avail_q <= 1'b1;

      if (send) begin
        res_valid_q <= 1'b1;
        index_q     <= index_q + 1'b1;
      end else if (res_ready_i) begin
        res_valid_q <= 1'b0;
      end

      if (res_valid_q && res_ready_i && res_q.last) begin
        pending_q <= 1'b0;
        avail_q   <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (send) begin
      res_q.tag   <= tag_q;
      res_q.lane  <= index_q[LANE_W-1:0];
      res_q.q     <= picked.q;
      res_q.g     <= picked.g;
      res_q.rho   <= picked.rho;
      res_q.clamp <= picked.clamp;
      res_q.ovf   <= picked.ovf;
      res_q.last  <= index_q + 1'b1 == lanes_q;
    end
  end

  assign pending_o   = pending_q;
  assign res_valid_o = res_valid_q;
  assign res_o       = res_q;

  `FBK_ASSERT(a_reserve_free, reserve_i |-> !pending_q)
  `FBK_ASSERT(a_avail_reserved, avail_i |-> pending_q && !avail_q)
  `FBK_ASSERT_HOLD(a_res_hold, res_valid_o, res_ready_i, res_o)
  `FBK_ASSERT(a_res_lane_valid, res_valid_o |-> {1'b0, res_o.lane} < lanes_q)
  `FBK_ASSERT(a_res_last, res_valid_o |-> res_o.last == ({1'b0, res_o.lane} + 1'b1 == lanes_q))
  `FBK_ASSERT_KNOWN(a_res_valid_known, res_valid_o)
  `FBK_COVER(c_res_stall, res_valid_o && !res_ready_i)

endmodule
