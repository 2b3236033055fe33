// Update unit: turns matched-filter outputs and solver cell results into
// estimates, writes the power estimates rho into the estimate RAM and sends
// the final estimates, scaled by sqrt(E_s), to egress. Every item takes the
// same free-running path (reciprocal, scale, then the norm and sqrt beside
// the output scale), so items leave in order one per cycle. Input readies
// come from a credit count that reserves an output queue entry for every item
// in flight, so a held out_ready_i never loses an item.
module fbk_apc_update
  import fbk_apc_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */  // the set also carries fields for other units
    input  apc_set_t   [      1:0] set_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   mf_valid_i,
    output logic                   mf_ready_o,
    input  mf_res_t                mf_i,
    input  logic                   res_valid_i,
    output logic                   res_ready_o,
    input  solve_res_t             res_i,
    input  logic                   rho_rd_i,
    input  logic                   rho_bank_i,
    input  logic       [CTX_W-1:0] rho_ctx_i,
    /* verilator lint_off UNUSEDSIGNAL */  // only the buffer bit is needed
    input  logic       [  K_W-1:0] rho_stage_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [EXT_W-1:0] rho_pos_i,
    output fp_t                    rho_data_o,
    output logic                   out_valid_o,
    input  logic                   out_ready_i,
    output est_out_t               out_o,
    output logic                   done_valid_o,
    output apc_tag_t               done_tag_o,
    output logic       [      1:0] sat_inc_o,
    output logic                   clamp_inc_o,
    output logic                   idle_o
);

  // Unit reset stage
  logic rst_n;

  fbk_rst_sync #(
      .STAGES(1)
  ) u_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  `include "fbk_assert.svh"

  // Estimate RAM: one array of EXT_MAX words per context and buffer
  localparam int unsigned NUM_REGIONS = NUM_CTX * 2;
  localparam int unsigned REGION_W = CTX_W + 1;

  // Pipeline points, counted from the item register
  localparam int unsigned AT_SCALE = FP_RECIP_LAT;
  localparam int unsigned AT_X = AT_SCALE + FP_MUL_LAT;
  localparam int unsigned AT_OUT = AT_X + FP_MUL_LAT;
  localparam int unsigned AT_NORM = AT_OUT + FP_ADD_LAT;
  localparam int unsigned AT_WRITE = AT_NORM + FP_SQRT_LAT;

  // Output queue: one entry per item between the take and the push, plus
  // slack so that a full pipeline still takes an item every cycle
  localparam int unsigned OUT_DEPTH = 32;
  localparam int unsigned CREDIT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned BUSY_W = $clog2(AT_WRITE + 2);

  if (RHO_RD_LAT != 2) begin : g_rho_lat_check
    $error("fbk_apc_update reads rho with a latency of two cycles");
  end

  if (OUT_DEPTH < AT_OUT + 2) begin : g_out_depth_check
    $error("fbk_apc_update: the output queue is shorter than the pipeline");
  end

  // Selected input
  typedef struct packed {
    logic             is_res;
    apc_tag_t         tag;
    logic [EXT_W-1:0] pos;     // matched-filter position or solver cell
    cfp_t             value;   // x_0 or g
    fp_t              factor;  // rho of the cell, one for x_0
    fp_t              q;
    logic             clamp;
    logic             ovf;
    logic             last;
  } item_t;

  // Item state up to the output push
  typedef struct packed {
    apc_tag_t            tag;
    logic                is_res;
    logic                gc;
    logic                alpha_half;
    logic                want_out;
    logic                want_rho;
    logic [L_W-1:0]      index;
    logic                record_last;
    logic                done_out;
    logic                done_write;
    logic [REGION_W-1:0] region;
    logic [EXT_W-1:0]    ram_pos;
    logic                in_ovf;
    logic                clamp;
    logic                x_ovf;
  } meta_t;

  // Item state from the push to the write
  typedef struct packed {
    apc_tag_t            tag;
    logic                want_rho;
    logic                alpha_half;
    logic                done_write;
    logic [REGION_W-1:0] region;
    logic [EXT_W-1:0]    ram_pos;
    logic                in_ovf;
    logic                clamp;
    logic                est_ovf;
  } late_t;

  typedef struct packed {
    meta_t meta;
    cfp_t  value;
    fp_t   factor;
  } front_t;

  typedef struct packed {
    late_t late;
    fp_t   norm;
  } back_t;

  typedef struct packed {
    logic     done;
    logic     show;  // a beat for out, not only a done pulse
    est_out_t beat;
  } out_entry_t;

  // Arbitration and credits
  logic prio_res_q;
  logic credit_ok;
  logic take_mf;
  logic take_res;
  logic take;
  logic [CREDIT_W-1:0] credit_q;
  logic release_slot;
  logic [BUSY_W-1:0] busy_q;

  // Item register
  logic item_valid_q;
  item_t item_q;
  item_t item_mf;
  item_t item_res;
  logic [N_W-1:0] item_n;
  logic [L_W-1:0] item_l;
  logic [K_W-1:0] item_k;
  logic item_gc;
  logic item_alpha_half;
  logic [EXT_W-1:0] first_cell;
  logic [EXT_W-1:0] mf_index;
  logic in_window;
  logic final_stage;
  logic [EXT_W-1:0] write_pos;
  meta_t meta_in;

  // Reciprocal and x
  logic recip_valid;
  logic recip_out_valid;
  fp_t recip_r;
  logic recip_ovf;
  logic scale_valid;
  front_t scale_front;
  fp_t scale_factor;
  logic x_valid;
  meta_t x_meta;
  meta_t scale_meta;
  cfp_t x;
  logic x_re_valid;
  logic x_im_valid;
  logic x_re_ovf;
  logic x_im_ovf;

  // Norm and output scale
  logic mid_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // is_res and gc end at x
  meta_t mid_meta;
  /* verilator lint_on UNUSEDSIGNAL */
  meta_t x_meta_ovf;
  fp_t sqrt_es;
  logic square_re_valid;
  logic square_im_valid;
  fp_t square_re;
  fp_t square_im;
  logic square_re_ovf;
  logic square_im_ovf;
  logic o_re_valid;
  logic o_im_valid;
  cfp_t o;
  logic o_re_ovf;
  logic o_im_ovf;
  logic o_ovf;
  logic rho_ovf;
  late_t late_in;

  logic norm_valid;
  fp_t norm;
  logic norm_ovf;
  logic norm_pipe_valid;
  late_t norm_late;
  back_t back_in;
  logic write_valid;
  back_t write_back;
  logic sqrt_valid;
  logic sqrt_out_valid;
  fp_t sqrt_r;

  // Output queue
  out_entry_t push_entry;
  out_entry_t head;
  logic push;
  logic head_ready;
  logic pop;
  logic fifo_empty;
  logic fifo_full;
  logic [$clog2(OUT_DEPTH + 1)-1:0] fifo_level;

  // Estimate RAM
  logic ram_we_q;
  logic [REGION_W-1:0] ram_region_q;
  logic [EXT_W-1:0] ram_waddr_q;
  fp_t ram_wdata_q;
  logic [1:0] rd_bank_window;
  logic rd_buffer;
  logic [1:0] rd_collide;
  logic [REGION_W-1:0] rd_region;
  logic [REGION_W-1:0] rd_region_q;
  logic [REGION_W-1:0] rd_data_region_q;
  logic [NUM_REGIONS-1:0] ram_we;
  logic [NUM_REGIONS-1:0] ram_re;
  fp_t ram_rdata[NUM_REGIONS];
  logic rd_valid_q;
  logic [EXT_W-1:0] rd_pos_q;
  logic collide;
  logic collide_q;
  logic forward_q;
  fp_t bypass_q;

  // Done and counts
  logic retire_done_q;
  apc_tag_t retire_tag_q;
  logic retire_valid_q;
  logic [1:0] sat_inc_q;
  logic clamp_inc_q;
  logic pop_done_q;
  apc_tag_t pop_tag_q;

  // Arbitration
  // Round robin: the input that was not taken last wins when both are valid.
  assign credit_ok = (credit_q != '0);
  assign res_ready_o = credit_ok && (!mf_valid_i || prio_res_q);
  assign mf_ready_o = credit_ok && (!res_valid_i || !prio_res_q);
  assign take_res = res_valid_i && res_ready_o;
  assign take_mf = mf_valid_i && mf_ready_o;
  assign take = take_res || take_mf;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      prio_res_q <= 1'b0;
    end else if (take) begin
      prio_res_q <= take_mf;
    end
  end

  // Input mapping
  always_comb begin
    item_mf = '{
        is_res: 1'b0,
        tag: mf_i.tag,
        pos: mf_i.pos,
        value: mf_i.x,
        factor: FP_ONE,
        q: FP_ZERO,
        clamp: 1'b0,
        ovf: mf_i.ovf,
        last: mf_i.last
    };
    item_res = '{
        is_res: 1'b1,
        tag: res_i.tag,
        pos: EXT_W'({res_i.tag.batch, res_i.lane}),
        value: res_i.g,
        factor: res_i.rho,
        q: res_i.q,
        clamp: res_i.clamp,
        ovf: res_i.ovf,
        last: res_i.last
    };
  end

  // Item register
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      item_valid_q <= 1'b0;
    end else begin
      item_valid_q <= take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) item_q <= take_res ? item_res : item_mf;
  end

  // Item decode
  // Matched-filter positions run over the extended window, solver cells over
  // the window, which starts N - 1 positions later.
  assign item_n = set_i[item_q.tag.bank].n;
  assign item_l = set_i[item_q.tag.bank].l;
  assign item_k = set_i[item_q.tag.bank].k;
  assign item_gc = set_i[item_q.tag.bank].gc;
  assign item_alpha_half = set_i[item_q.tag.bank].alpha_half;
  assign first_cell = EXT_W'(item_n) - 1'b1;
  assign mf_index = item_q.pos - first_cell;
  assign in_window = (item_q.pos >= first_cell) && (mf_index < EXT_W'(item_l));
  assign final_stage = (item_q.tag.stage == item_k);
  assign write_pos = item_q.is_res ? item_q.pos + first_cell : item_q.pos;

  always_comb begin
    meta_in.tag = item_q.tag;
    meta_in.is_res = item_q.is_res;
    meta_in.gc = item_q.is_res && item_gc;
    meta_in.alpha_half = item_alpha_half;
    if (item_q.is_res) begin
      meta_in.want_out = final_stage;
      meta_in.want_rho = !final_stage;
      meta_in.index = L_W'(item_q.pos);
    end else begin
      meta_in.want_out = (item_k == '0) && in_window;
      meta_in.want_rho = (item_k != '0);
      meta_in.index = L_W'(mf_index);
    end
    meta_in.record_last = (meta_in.index == item_l - 1'b1);
    meta_in.done_out = item_q.last && (meta_in.want_out || !meta_in.want_rho);
    meta_in.done_write = item_q.last && !meta_in.done_out;
    meta_in.region = {item_q.tag.ctx, item_q.is_res && item_q.tag.stage[0]};
    meta_in.ram_pos = write_pos;
    meta_in.in_ovf = item_q.ovf;
    meta_in.clamp = item_q.is_res && item_q.clamp;
    meta_in.x_ovf = 1'b0;
  end

  // Reciprocal of q
  assign recip_valid = item_valid_q && meta_in.gc;

  fbk_fp_recip u_recip (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .valid_i(recip_valid),
      .a_i    (item_q.q),
      .valid_o(recip_out_valid),
      .r_o    (recip_r),
      .ovf_o  (recip_ovf)
  );

  fbk_apc_update_delay #(
      .WIDTH($bits(front_t)),
      .DEPTH(AT_SCALE)
  ) u_front_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .valid_i(item_valid_q),
      .data_i ({meta_in, item_q.value, item_q.factor}),
      .valid_o(scale_valid),
      .data_o (scale_front)
  );

  // Scale to x
  // A matched-filter output goes through the same multipliers with a factor
  // of one, which is exact, to keep one path for every item.
  assign scale_factor = scale_front.meta.gc ? recip_r : scale_front.factor;

  always_comb begin
    scale_meta = scale_front.meta;
    scale_meta.x_ovf = scale_front.meta.gc && recip_ovf;
  end

  fbk_fp_mul u_x_re (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .valid_i(scale_valid),
      .a_i    (scale_front.value.re),
      .b_i    (scale_factor),
      .valid_o(x_re_valid),
      .prod_o (x.re),
      .ovf_o  (x_re_ovf)
  );

  fbk_fp_mul u_x_im (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .valid_i(scale_valid),
      .a_i    (scale_front.value.im),
      .b_i    (scale_factor),
      .valid_o(x_im_valid),
      .prod_o (x.im),
      .ovf_o  (x_im_ovf)
  );

  fbk_apc_update_delay #(
      .WIDTH($bits(meta_t)),
      .DEPTH(FP_MUL_LAT)
  ) u_x_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .valid_i(scale_valid),
      .data_i (scale_meta),
      .valid_o(x_valid),
      .data_o (x_meta)
  );

  // Norm and output scale
  assign sqrt_es = set_i[x_meta.tag.bank].sqrt_es;

  always_comb begin
    x_meta_ovf = x_meta;
    x_meta_ovf.x_ovf = x_meta.x_ovf || (x_meta.is_res && (x_re_ovf || x_im_ovf));
  end

  fbk_fp_mul u_square_re (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .valid_i(x_valid && x_meta.want_rho),
      .a_i    (x.re),
      .b_i    (x.re),
      .valid_o(square_re_valid),
      .prod_o (square_re),
      .ovf_o  (square_re_ovf)
  );

  fbk_fp_mul u_square_im (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .valid_i(x_valid && x_meta.want_rho),
      .a_i    (x.im),
      .b_i    (x.im),
      .valid_o(square_im_valid),
      .prod_o (square_im),
      .ovf_o  (square_im_ovf)
  );

  fbk_fp_mul u_o_re (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .valid_i(x_valid && x_meta.want_out),
      .a_i    (x.re),
      .b_i    (sqrt_es),
      .valid_o(o_re_valid),
      .prod_o (o.re),
      .ovf_o  (o_re_ovf)
  );

  fbk_fp_mul u_o_im (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .valid_i(x_valid && x_meta.want_out),
      .a_i    (x.im),
      .b_i    (sqrt_es),
      .valid_o(o_im_valid),
      .prod_o (o.im),
      .ovf_o  (o_im_ovf)
  );

  fbk_apc_update_delay #(
      .WIDTH($bits(meta_t)),
      .DEPTH(FP_MUL_LAT)
  ) u_mid_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .valid_i(x_valid),
      .data_i (x_meta_ovf),
      .valid_o(mid_valid),
      .data_o (mid_meta)
  );

  // Output push
  assign o_ovf = mid_meta.want_out && (o_re_ovf || o_im_ovf);
  assign rho_ovf = mid_meta.want_rho && (square_re_ovf || square_im_ovf);
  assign push = mid_valid && (mid_meta.want_out || mid_meta.done_out);
  assign release_slot = mid_valid && !push;

  assign push_entry = '{
          done: mid_meta.done_out,
          show: mid_meta.want_out,
          beat: '{
              tag: mid_meta.tag,
              index: mid_meta.index,
              x: o,
              ovf: mid_meta.in_ovf || mid_meta.x_ovf || o_ovf,
              last: mid_meta.record_last
          }
      };

  // Norm
  assign late_in = '{
          tag: mid_meta.tag,
          want_rho: mid_meta.want_rho,
          alpha_half: mid_meta.alpha_half,
          done_write: mid_meta.done_write,
          region: mid_meta.region,
          ram_pos: mid_meta.ram_pos,
          in_ovf: mid_meta.in_ovf,
          clamp: mid_meta.clamp,
          est_ovf: mid_meta.x_ovf || o_ovf || rho_ovf
      };

  fbk_fp_add u_norm (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .valid_i(mid_valid && mid_meta.want_rho),
      .sub_i  (1'b0),
      .a_i    (square_re),
      .b_i    (square_im),
      .valid_o(norm_valid),
      .sum_o  (norm),
      .ovf_o  (norm_ovf)
  );

  fbk_apc_update_delay #(
      .WIDTH($bits(late_t)),
      .DEPTH(FP_ADD_LAT)
  ) u_norm_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .valid_i(mid_valid),
      .data_i (late_in),
      .valid_o(norm_pipe_valid),
      .data_o (norm_late)
  );

  // Square root
  always_comb begin
    back_in.late = norm_late;
    back_in.late.est_ovf = norm_late.est_ovf || (norm_late.want_rho && norm_ovf);
    back_in.norm = norm;
  end

  assign sqrt_valid = norm_pipe_valid && norm_late.want_rho && norm_late.alpha_half;

  fbk_fp_sqrt u_sqrt (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .valid_i(sqrt_valid),
      .a_i    (norm),
      .valid_o(sqrt_out_valid),
      .r_o    (sqrt_r)
  );

  fbk_apc_update_delay #(
      .WIDTH($bits(back_t)),
      .DEPTH(FP_SQRT_LAT)
  ) u_sqrt_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .valid_i(norm_pipe_valid),
      .data_i (back_in),
      .valid_o(write_valid),
      .data_o (write_back)
  );

  // Estimate RAM write
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      ram_we_q <= 1'b0;
    end else begin
      ram_we_q <= write_valid && write_back.late.want_rho;
    end
  end

  always_ff @(posedge clk_i) begin
    ram_region_q <= write_back.late.region;
    ram_waddr_q  <= write_back.late.ram_pos;
    ram_wdata_q  <= write_back.late.alpha_half ? sqrt_r : write_back.norm;
  end

  // Estimate RAM read
  // The request is registered and the RAM is read in the next cycle. A write
  // of the same word in that cycle is found one cycle early, against the
  // write stage, and forwarded instead of read, because the RAM macro returns
  // unknown data for that case.
  // Both banks' windows and both buffers' collisions are formed before the
  // selects, to keep the request inputs off long paths.
  for (genvar bank = 0; bank < 2; bank++) begin : g_rd_window
    logic [EXT_W-1:0] first;
    logic [EXT_W-1:0] window_end;

    assign first = EXT_W'(set_i[bank].n) - 1'b1;
    assign window_end = first + EXT_W'(set_i[bank].l);
    assign rd_bank_window[bank] = (rho_pos_i >= first) && (rho_pos_i < window_end);
  end

  assign rd_buffer = rd_bank_window[rho_bank_i] && rho_stage_i[0];
  assign rd_region = {rho_ctx_i, rd_buffer};

  always_comb begin
    for (int unsigned buffer = 0; buffer < 2; buffer++) begin
      rd_collide[buffer] = rho_rd_i && write_valid && write_back.late.want_rho &&
          (write_back.late.region == {rho_ctx_i, 1'(buffer)}) &&
          (write_back.late.ram_pos == rho_pos_i);
    end
  end

  assign collide = rd_collide[rd_buffer];

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q <= 1'b0;
      collide_q  <= 1'b0;
      forward_q  <= 1'b0;
    end else begin
      rd_valid_q <= rho_rd_i;
      collide_q  <= collide;
      forward_q  <= collide_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rho_rd_i) begin
      rd_region_q <= rd_region;
      rd_pos_q    <= rho_pos_i;
    end
    if (rd_valid_q) rd_data_region_q <= rd_region_q;
    if (collide_q) bypass_q <= ram_wdata_q;
  end

  for (genvar r = 0; r < NUM_REGIONS; r++) begin : g_region
    assign ram_we[r] = ram_we_q && (ram_region_q == REGION_W'(r));
    assign ram_re[r] = rd_valid_q && !collide_q && (rd_region_q == REGION_W'(r));

    fbk_ram_2p #(
        .DEPTH(EXT_MAX),
        .WIDTH(FP_W)
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (ram_we[r]),
        .waddr_i(ram_waddr_q),
        .wdata_i(ram_wdata_q),
        .re_i   (ram_re[r]),
        .raddr_i(rd_pos_q),
        .rdata_o(ram_rdata[r])
    );
  end

  assign rho_data_o = forward_q ? bypass_q : ram_rdata[rd_data_region_q];

  // Output queue
  fbk_fifo #(
      .WIDTH($bits(out_entry_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .push_i (push),
      .wdata_i(push_entry),
      .pop_i  (pop),
      .rdata_o(head),
      .empty_o(fifo_empty),
      .full_o (fifo_full),
      .level_o(fifo_level)
  );

  // An entry that ends a job or batch leaves only when its done pulse has a
  // free register, so the two done sources never collide. Nothing but a pop
  // can fill that register, so a shown beat stays shown. A matched-filter job
  // at K = 0 ends on a position past the window, which passes the queue as an
  // entry without a beat, so that its done pulse follows the record's beats.
  assign head_ready = !fifo_empty && (!head.done || !pop_done_q || !retire_done_q);
  assign out_valid_o = head_ready && head.show;
  assign out_o = head.beat;
  assign pop = head_ready && (out_ready_i || !head.show);

  // Credits
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= CREDIT_W'(OUT_DEPTH);
      busy_q   <= '0;
    end else begin
      credit_q <= credit_q - CREDIT_W'(take) + CREDIT_W'(pop) + CREDIT_W'(release_slot);
      busy_q   <= busy_q + BUSY_W'(take) - BUSY_W'(write_valid);
    end
  end

  // Done pulses and counts
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      retire_valid_q <= 1'b0;
      retire_done_q <= 1'b0;
      sat_inc_q <= '0;
      clamp_inc_q <= 1'b0;
      pop_done_q <= 1'b0;
    end else begin
      retire_valid_q <= write_valid;
      retire_done_q <= write_valid && write_back.late.done_write;
      sat_inc_q <= write_valid ? 2'(write_back.late.in_ovf) + 2'(write_back.late.est_ovf) : '0;
      clamp_inc_q <= write_valid && write_back.late.clamp;
      if (pop && head.done) begin
        pop_done_q <= 1'b1;
      end else if (!retire_done_q) begin
        pop_done_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_valid) retire_tag_q <= write_back.late.tag;
    if (pop && head.done) pop_tag_q <= head.beat.tag;
  end

  assign done_valid_o = retire_done_q || pop_done_q;
  assign done_tag_o = retire_done_q ? retire_tag_q : pop_tag_q;
  assign sat_inc_o = sat_inc_q;
  assign clamp_inc_o = clamp_inc_q;
  assign idle_o = (busy_q == '0) && fifo_empty && !retire_valid_q && !pop_done_q;

  // Assertions
  `FBK_ASSERT_HOLD(a_out_hold, out_valid_o, out_ready_i, out_o)
  `FBK_ASSERT_HOLD(a_mf_hold, mf_valid_i, mf_ready_o, mf_i)
  `FBK_ASSERT_HOLD(a_res_hold, res_valid_i, res_ready_o, res_i)
  `FBK_ASSERT(a_one_take, !(take_mf && take_res))
  `FBK_ASSERT(a_no_fifo_overflow, push |-> !fifo_full)
  `FBK_ASSERT(a_credit_bound, 32'(credit_q) + 32'(fifo_level) <= OUT_DEPTH)
  `FBK_ASSERT(a_write_pos_in_ram, ram_we_q |-> 32'(ram_waddr_q) < EXT_MAX)
  `FBK_ASSERT(a_write_pos_bound, item_valid_q && meta_in.want_rho |-> 32'(write_pos) < EXT_MAX)
  `FBK_ASSERT(a_read_pos_bound, rho_rd_i |-> 32'(rho_pos_i) < EXT_MAX)
  `FBK_ASSERT(a_mf_stage_zero, item_valid_q && !item_q.is_res |-> item_q.tag.stage == '0)
  `FBK_ASSERT(
      a_res_stage_range,
      item_valid_q && item_q.is_res |-> item_q.tag.stage != '0 && item_q.tag.stage <= item_k)
  `FBK_ASSERT(a_res_cell_range, item_valid_q && item_q.is_res |-> 32'(item_q.pos) < 32'(item_l))
  `FBK_ASSERT(a_recip_aligned, recip_out_valid == (scale_valid && scale_front.meta.gc))
  `FBK_ASSERT(a_x_aligned, x_re_valid == x_valid && x_im_valid == x_valid)
  `FBK_ASSERT(
      a_square_aligned,
      square_re_valid == (mid_valid && mid_meta.want_rho) && square_im_valid == square_re_valid)
  `FBK_ASSERT(a_o_aligned,
              o_re_valid == (mid_valid && mid_meta.want_out) && o_im_valid == o_re_valid)
  `FBK_ASSERT(a_norm_aligned, norm_valid == (norm_pipe_valid && norm_late.want_rho))
  `FBK_ASSERT(
      a_sqrt_aligned,
      sqrt_out_valid == (write_valid && write_back.late.want_rho && write_back.late.alpha_half))
  `FBK_ASSERT(a_ram_no_collision, (ram_we & ram_re) != '0 |-> ram_waddr_q != rd_pos_q)

  `FBK_ASSERT_KNOWN(a_mf_ready_known, mf_ready_o)
  `FBK_ASSERT_KNOWN(a_res_ready_known, res_ready_o)
  `FBK_ASSERT_KNOWN(a_out_valid_known, out_valid_o)
  `FBK_ASSERT_KNOWN(a_done_valid_known, done_valid_o)
  `FBK_ASSERT_KNOWN(a_done_tag_known, done_valid_o ? done_tag_o : '0)
  `FBK_ASSERT_KNOWN(a_sat_inc_known, sat_inc_o)
  `FBK_ASSERT_KNOWN(a_clamp_inc_known, clamp_inc_o)
  `FBK_ASSERT_KNOWN(a_idle_known, idle_o)
  `FBK_ASSERT_KNOWN(a_ram_we_known, ram_we_q)
  `FBK_ASSERT_KNOWN(a_ram_re_known, ram_re)

`ifdef FBK_ASSERTIONS_ON
  // One done pulse for every last item taken
  int unsigned done_owed_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      done_owed_q <= 0;
    end else begin
      done_owed_q <= done_owed_q + 32'((take_mf && mf_i.last) || (take_res && res_i.last)) -
          32'(done_valid_o);
    end
  end

  `FBK_ASSERT(a_done_owed, done_valid_o |-> done_owed_q != 0)
  `FBK_ASSERT(a_idle_nothing_owed, idle_o |-> done_owed_q == 0)
`endif

  // Cover points
  `FBK_COVER(c_both_inputs, mf_valid_i && res_valid_i)
  `FBK_COVER(c_out_stall, out_valid_o && !out_ready_i)
  `FBK_COVER(c_gc_alpha_half, item_valid_q && meta_in.gc && meta_in.alpha_half && meta_in.want_rho)
  `FBK_COVER(c_read_forward, collide)
  `FBK_COVER(c_done_wait, !fifo_empty && head.done && pop_done_q && retire_done_q)
  `FBK_COVER(c_credit_out, !credit_ok && (mf_valid_i || res_valid_i))

endmodule
