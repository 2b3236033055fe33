// Radix-2² SDF pipeline of NUM_STAGES stages with a twiddle multiply in
// front of every odd stage from stage 3 on. Words enter in bit-reversed order
// and leave in natural order after 2^NUM_STAGES - 1 + NUM_STAGES enabled
// cycles plus those of the twiddle units, whatever the frame size, because the
// stages above a frame's size act as plain delays.
module fbk_sdf_pipe
  import fbk_pkg::*;
#(
    parameter  int unsigned NUM_STAGES  = FWD_MAX_LOG2,
    parameter  int unsigned WIDTH       = FWD_W,
    parameter  bit          INVERSE     = 1'b0,
    parameter  int unsigned MUL_STAGES  = 3,
    localparam int unsigned NUM_TWIDDLE = (NUM_STAGES - 1) / 2
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    // Enables by group of loads: stage registers, delay line, twiddle unit
    // and each of its four multipliers
    input  logic [   NUM_STAGES-1:0] stage_en_i,
    input  logic [   NUM_STAGES-1:0] line_en_i,
    input  logic [  NUM_TWIDDLE-1:0] twiddle_en_i,
    input  logic [4*NUM_TWIDDLE-1:0] mul_en_i,
    input  logic                     in_valid_i,
    input  logic                     in_sof_i,
    input  logic [       LOG2_W-1:0] in_n_log2_i,
    input  logic [   NUM_STAGES-1:0] in_shift_i,
    input  logic [      2*WIDTH-1:0] in_data_i,
    output logic                     out_valid_o,
    output logic                     out_sof_o,
    output logic [       LOG2_W-1:0] out_n_log2_o,
    output logic [   NUM_STAGES-1:0] out_shift_o,
    output logic [      2*WIDTH-1:0] out_data_o
);

  `include "fbk_assert.svh"

  // Stage outputs, index 0 is the pipeline input
  logic                  valid      [NUM_STAGES+1];
  logic                  sof        [NUM_STAGES+1];
  logic [    LOG2_W-1:0] n_log2     [NUM_STAGES+1];
  logic [NUM_STAGES-1:0] shift      [NUM_STAGES+1];
  logic [   2*WIDTH-1:0] data       [NUM_STAGES+1];
  // Tag of each stage output at its next enable
  logic                  next_valid [NUM_STAGES+1];
  logic                  next_sof   [NUM_STAGES+1];
  logic [    LOG2_W-1:0] next_n_log2[NUM_STAGES+1];

  assign valid[0]  = in_valid_i;
  assign sof[0]    = in_sof_i;
  assign n_log2[0] = in_n_log2_i;
  assign shift[0]  = in_shift_i;
  assign data[0]   = in_data_i;

  // Stage 1 keeps its select behind the input register, so it needs no next tag
  assign next_valid[0]  = in_valid_i;
  assign next_sof[0]    = in_sof_i;
  assign next_n_log2[0] = in_n_log2_i;

  for (genvar s = 1; s <= NUM_STAGES; s++) begin : g_stage
    logic                  st_valid;
    logic                  st_sof;
    logic [    LOG2_W-1:0] st_n_log2;
    logic [NUM_STAGES-1:0] st_shift;
    logic [   2*WIDTH-1:0] st_data;
    logic                  st_next_valid;
    logic                  st_next_sof;
    logic [    LOG2_W-1:0] st_next_n_log2;

    if (s % 2 == 1 && s >= 3) begin : g_twiddle
      fbk_sdf_twiddle #(
          .STAGE     (s),
          .NUM_STAGES(NUM_STAGES),
          .WIDTH     (WIDTH),
          .INVERSE   (INVERSE),
          .MUL_STAGES(MUL_STAGES)
      ) u_twiddle (
          .clk_i            (clk_i),
          .rst_ni           (rst_ni),
          .en_i             (twiddle_en_i[(s-3)/2]),
          .mul_en_i         (mul_en_i[4*((s-3)/2)+:4]),
          .in_valid_i       (valid[s-1]),
          .in_sof_i         (sof[s-1]),
          .in_n_log2_i      (n_log2[s-1]),
          .in_shift_i       (shift[s-1]),
          .in_data_i        (data[s-1]),
          .out_next_valid_o (st_next_valid),
          .out_next_sof_o   (st_next_sof),
          .out_next_n_log2_o(st_next_n_log2),
          .out_valid_o      (st_valid),
          .out_sof_o        (st_sof),
          .out_n_log2_o     (st_n_log2),
          .out_shift_o      (st_shift),
          .out_data_o       (st_data)
      );
    end else begin : g_direct
      assign st_valid  = valid[s-1];
      assign st_sof    = sof[s-1];
      assign st_n_log2 = n_log2[s-1];
      assign st_shift  = shift[s-1];
      assign st_data   = data[s-1];
      assign st_next_valid  = next_valid[s-1];
      assign st_next_sof    = next_sof[s-1];
      assign st_next_n_log2 = next_n_log2[s-1];
    end

    fbk_sdf_stage #(
        .STAGE     (s),
        .NUM_STAGES(NUM_STAGES),
        .WIDTH     (WIDTH),
        .INVERSE   (INVERSE),
        .EARLY_SEL (s > 1)
    ) u_stage (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .en_i             (stage_en_i[s-1]),
        .line_en_i        (line_en_i[s-1]),
        .in_valid_i       (st_valid),
        .in_sof_i         (st_sof),
        .in_n_log2_i      (st_n_log2),
        .in_shift_i       (st_shift),
        .in_data_i        (st_data),
        .in_next_valid_i  (st_next_valid),
        .in_next_sof_i    (st_next_sof),
        .in_next_n_log2_i (st_next_n_log2),
        .out_next_valid_o (next_valid[s]),
        .out_next_sof_o   (next_sof[s]),
        .out_next_n_log2_o(next_n_log2[s]),
        .out_valid_o      (valid[s]),
        .out_sof_o        (sof[s]),
        .out_n_log2_o     (n_log2[s]),
        .out_shift_o      (shift[s]),
        .out_data_o       (data[s])
    );
  end

  assign out_valid_o  = valid[NUM_STAGES];
  assign out_sof_o    = sof[NUM_STAGES];
  assign out_n_log2_o = n_log2[NUM_STAGES];
  assign out_shift_o  = shift[NUM_STAGES];
  assign out_data_o   = data[NUM_STAGES];

  `FBK_ASSERT(a_sof_is_valid, in_sof_i |-> in_valid_i)
  `FBK_ASSERT(a_out_sof_is_valid, out_sof_o |-> out_valid_o)

endmodule
