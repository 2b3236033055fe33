// Inverse transform of 256 to 16,384 points on a 14-stage radix-2² SDF
// pipeline with conjugate twiddles, a +j rotation and a shift only on the
// stages that the frame's shift word selects. Every word carries its frame's
// size and remaining shift bits, so frames of any size follow each other with
// the same latency. Frame headers wait in a FIFO and are shown with their
// frames at the output. Nothing moves while adv_i is low.
module fbk_inv
  import fbk_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       adv_i,
    input  logic       in_valid_i,
    input  logic       in_sof_i,
    input  cpx_inv_t   in_data_i,
    input  inv_frame_t in_frame_i,
    output logic       out_valid_o,
    output logic       out_sof_o,
    output logic       out_eof_o,
    output cpx_inv_t   out_data_o,
    output inv_frame_t out_frame_o
);

  // Unit reset stage
  logic rst_n;

  fbk_rst_sync #(
      .STAGES(RST_UNIT_STAGES)
  ) u_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  `include "fbk_assert.svh"

  localparam int unsigned NUM_TWIDDLE = (INV_MAX_LOG2 - 1) / 2;

  // Stall leaves, all one register level behind the root in egress. Each
  // group of loads has its own copy: the input and output registers, the
  // registers of every SDF stage, every delay line, every twiddle unit and
  // each of its multipliers. Keep stops synthesis from joining the copies
  // into one register that drives the whole transform.
  logic                     adv_q;
  logic                     out_adv_q;
  logic [ INV_MAX_LOG2-1:0] stage_adv_q;
  logic [ INV_MAX_LOG2-1:0] line_adv_q;
  logic [  NUM_TWIDDLE-1:0] twiddle_adv_q;
  logic [4*NUM_TWIDDLE-1:0] mul_adv_q;

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      adv_q         <= 1'b0;
      out_adv_q     <= 1'b0;
      stage_adv_q   <= '0;
      line_adv_q    <= '0;
      twiddle_adv_q <= '0;
      mul_adv_q     <= '0;
    end else begin
      adv_q         <= adv_i;
      out_adv_q     <= adv_i;
      stage_adv_q   <= {INV_MAX_LOG2{adv_i}};
      line_adv_q    <= {INV_MAX_LOG2{adv_i}};
      twiddle_adv_q <= {NUM_TWIDDLE{adv_i}};
      mul_adv_q     <= {(4 * NUM_TWIDDLE) {adv_i}};
    end
  end

  localparam int unsigned MUL_STAGES = 3;
  localparam int unsigned TWIDDLE_LATENCY = 3 + MUL_STAGES + 1;
  localparam int unsigned PIPE_LATENCY = (INV_MAX_N - 1) + INV_MAX_LOG2
      + ((INV_MAX_LOG2 - 1) / 2) * TWIDDLE_LATENCY;
  // Input and output registers around the pipeline
  localparam int unsigned LATENCY = PIPE_LATENCY + 2;
  localparam int unsigned MIN_FRAME = 2 ** NFFT_MIN_LOG2;
  localparam int unsigned HEADER_DEPTH = (LATENCY + MIN_FRAME - 1) / MIN_FRAME + 2;
  localparam int unsigned HEADER_W = $bits(inv_frame_t);
  localparam int unsigned POS_W = INV_MAX_LOG2 + 1;

  logic                                    in_valid_q;
  logic                                    in_sof_q;
  cpx_inv_t                                in_data_q;
  logic       [                LOG2_W-1:0] n_log2_q;
  logic       [          INV_MAX_LOG2-1:0] shift_q;
  logic                                    pipe_valid;
  logic                                    pipe_sof;
  logic       [                LOG2_W-1:0] pipe_n_log2;
  logic       [          INV_MAX_LOG2-1:0] pipe_shift;
  cpx_inv_t                                pipe_data;
  logic       [                 POS_W-1:0] count_q;
  logic       [                 POS_W-1:0] pos;
  logic       [                 POS_W-1:0] last_pos;
  logic                                    out_valid_q;
  logic                                    out_sof_q;
  logic                                    out_eof_q;
  logic       [                LOG2_W-1:0] out_n_log2_q;
  cpx_inv_t                                out_data_q;
  logic                                    header_push;
  logic                                    header_pop;
  inv_frame_t                              header_head;
  inv_frame_t                              out_frame_q;
  logic                                    header_empty;
  logic                                    header_full;
  logic       [$clog2(HEADER_DEPTH+1)-1:0] header_level;

  // Input register, size and shifts held from the frame header
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
      in_sof_q   <= 1'b0;
      n_log2_q   <= '0;
      shift_q    <= '0;
    end else if (adv_q) begin
      in_valid_q <= in_valid_i;
      in_sof_q   <= in_valid_i && in_sof_i;
      if (in_valid_i && in_sof_i) begin
        n_log2_q <= in_frame_i.n_log2;
        shift_q  <= in_frame_i.shift;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (adv_q) in_data_q <= in_data_i;
  end

  fbk_sdf_pipe #(
      .NUM_STAGES(INV_MAX_LOG2),
      .WIDTH     (INV_W),
      .INVERSE   (1'b1),
      .MUL_STAGES(MUL_STAGES)
  ) u_pipe (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .stage_en_i  (stage_adv_q),
      .line_en_i   (line_adv_q),
      .twiddle_en_i(twiddle_adv_q),
      .mul_en_i    (mul_adv_q),
      .in_valid_i  (in_valid_q),
      .in_sof_i    (in_sof_q),
      .in_n_log2_i (n_log2_q),
      .in_shift_i  (shift_q),
      .in_data_i   (in_data_q),
      .out_valid_o (pipe_valid),
      .out_sof_o   (pipe_sof),
      .out_n_log2_o(pipe_n_log2),
      .out_shift_o (pipe_shift),
      .out_data_o  (pipe_data)
  );

  // Output framing
  assign pos = pipe_sof ? '0 : count_q;
  assign last_pos = (POS_W'(1) << pipe_n_log2) - 1'b1;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      count_q      <= '0;
      out_valid_q  <= 1'b0;
      out_sof_q    <= 1'b0;
      out_eof_q    <= 1'b0;
      out_n_log2_q <= '0;
    end else if (out_adv_q) begin
      if (pipe_valid) count_q <= pos + 1'b1;
      out_valid_q  <= pipe_valid;
      out_sof_q    <= pipe_sof;
      out_eof_q    <= pipe_valid && (pos == last_pos);
      out_n_log2_q <= pipe_n_log2;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_adv_q) out_data_q <= pipe_data;
  end

  assign out_valid_o = out_valid_q;
  assign out_sof_o   = out_sof_q;
  assign out_eof_o   = out_eof_q;
  assign out_data_o  = out_data_q;

  // Frame headers in flight. The head moves to the output register with the
  // first word of its frame, so the output only changes on adv cycles.
  assign header_push = adv_q && in_valid_i && in_sof_i;
  assign header_pop  = out_adv_q && pipe_sof;

  fbk_fifo #(
      .WIDTH(HEADER_W),
      .DEPTH(HEADER_DEPTH)
  ) u_headers (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .push_i (header_push),
      .wdata_i(in_frame_i),
      .pop_i  (header_pop),
      .rdata_o(header_head),
      .empty_o(header_empty),
      .full_o (header_full),
      .level_o(header_level)
  );

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      out_frame_q <= '0;
    end else if (header_pop) begin
      out_frame_q <= header_head;
    end
  end

  assign out_frame_o = out_frame_q;

  // Input framing: a size in range, then exactly 2^n words on adv cycles
  logic [POS_W-1:0] in_left_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      in_left_q <= '0;
    end else if (adv_q && in_valid_i) begin
      in_left_q <= in_sof_i ? (POS_W'(1) << in_frame_i.n_log2) - 1'b1 : in_left_q - 1'b1;
    end
  end

  // Output framing as seen by egress
  logic out_open_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      out_open_q <= 1'b0;
    end else if (out_adv_q && out_valid_q) begin
      out_open_q <= !out_eof_q;
    end
  end

  // Frame header FIFO
  `FBK_ASSERT(a_header_no_overflow, header_push |-> !header_full, clk_i, rst_n)
  `FBK_ASSERT(a_header_no_underflow, header_pop |-> !header_empty, clk_i, rst_n)
  `FBK_ASSERT(a_header_present, pipe_sof |-> !header_empty, clk_i, rst_n)
  `FBK_ASSERT(a_header_size, out_valid_o |-> out_frame_o.n_log2 == out_n_log2_q, clk_i, rst_n)
  `FBK_ASSERT(a_header_level, 32'(header_level) <= HEADER_DEPTH, clk_i, rst_n)

  // Input framing
  `FBK_ASSERT(
      a_in_size,
      adv_q && in_valid_i && in_sof_i |-> 32'(in_frame_i.n_log2) inside {[NFFT_MIN_LOG2 : INV_MAX_LOG2]}, clk_i, rst_n)
  `FBK_ASSERT(a_in_sof_at_start, adv_q && in_valid_i |-> in_sof_i == (in_left_q == '0), clk_i, rst_n)
  `FBK_ASSERT(a_in_contiguous, adv_q && in_left_q != '0 |-> in_valid_i, clk_i, rst_n)

  // Output framing
  `FBK_ASSERT(a_out_sof_at_start, out_valid_o |-> out_sof_o == !out_open_q, clk_i, rst_n)
  `FBK_ASSERT(a_out_contiguous, out_adv_q && out_open_q |-> out_valid_o, clk_i, rst_n)
  `FBK_ASSERT(a_out_eof_is_valid, out_eof_o |-> out_valid_o, clk_i, rst_n)
  `FBK_ASSERT(a_out_sof_is_valid, out_sof_o |-> out_valid_o, clk_i, rst_n)

  // Stall leaves
  `FBK_ASSERT(
      a_leaves_agree,
      {out_adv_q, stage_adv_q, line_adv_q, twiddle_adv_q, mul_adv_q} == {(1 + 2 * INV_MAX_LOG2 + 5 * NUM_TWIDDLE) {adv_q}},
      clk_i, rst_n)

  // Known values
  `FBK_ASSERT_KNOWN(a_adv_known, adv_q, clk_i, rst_n)
  `FBK_ASSERT_KNOWN(a_in_valid_known, in_valid_i, clk_i, rst_n)
  `FBK_ASSERT(a_in_known, in_valid_i |-> !$isunknown({in_sof_i, in_data_i}), clk_i, rst_n)
  `FBK_ASSERT(a_in_frame_known, in_valid_i && in_sof_i |-> !$isunknown(in_frame_i), clk_i, rst_n)
  `FBK_ASSERT_KNOWN(a_out_ctrl_known, {out_valid_o, out_sof_o, out_eof_o}, clk_i, rst_n)
  `FBK_ASSERT(a_out_known, out_valid_o |-> !$isunknown({out_data_o, out_frame_o}), clk_i, rst_n)

  // Frames of different sizes back to back, stalls inside a frame
  `FBK_COVER(c_size_change_back_to_back,
             adv_q && in_valid_i && in_sof_i && in_valid_q && in_frame_i.n_log2 != n_log2_q, clk_i, rst_n)
  `FBK_COVER(c_stall_in_frame, out_open_q && !out_adv_q, clk_i, rst_n)
  `FBK_COVER(c_many_frames_in_flight, 32'(header_level) >= HEADER_DEPTH / 2, clk_i, rst_n)

  // Shift bits left for stages past the last one are all used up
  `FBK_ASSERT(a_pipe_shift_spent, pipe_valid |-> pipe_shift == '0, clk_i, rst_n)

endmodule
