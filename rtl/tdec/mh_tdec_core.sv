module mh_tdec_core
  import mh_pkg::*;
  import mh_tdec_pkg::*;
#(
    parameter  int N_LANES   = 16,
    parameter  int SEG_MAX   = 384,
    parameter  int N_WIN_MAX = 12,
    parameter  int IN_DEPTH  = 96,
    localparam int IN_ADDR_W = $clog2(IN_DEPTH)
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_flush,
    input  logic    [   LANE_W-1:0]         i_mask,
    input  logic    [  SCALE_W-1:0]         i_scale,
    input  sm_vec_t [  N_TYPES-1:0]         i_tail_beta,
    input  rd_ctl_t                         i_rd,
    output logic    [IN_ADDR_W-1:0]         o_in_addr,
    input  logic    [  N_LANES-1:0][IN_W:0] i_in,
    input  fw_ctl_t                         i_fw,
    input  bw_ctl_t                         i_bw,
    input  wr_ctl_t                         i_wr,
    output wr_ctl_t                         o_wr_done,
    output logic    [  N_LANES-1:0]         o_wr_bits,
    output logic                            o_parity_error,
    input  logic                            i_inject_ext,
    input  logic                            i_inject_clear,
    output logic                            o_injected_ext
);

  localparam int EXT_WORD_W = N_LANES * (EXT_W + 1);
  localparam int SYS_WORD_W = N_LANES * (LLR_W + 1);
  localparam int STEP_W = $bits(step_t);
  localparam int WBUF_DEPTH = N_SLOTS * WIN;
  localparam int WBUF_ADDR_W = $clog2(WBUF_DEPTH);
  localparam int BND_DEPTH = N_TYPES * (1 << $clog2(N_WIN_MAX));
  localparam int BND_ADDR_W = $clog2(BND_DEPTH);
  localparam int EXT_ADDR_W = $clog2(SEG_MAX);

  typedef struct packed {
    sm_vec_t alpha;
    step_t   step;
  } fwd_word_t;

  function automatic logic [WBUF_ADDR_W-1:0] wbuf_addr(input logic [1:0] slot,
                                                       input logic [WIN_W-1:0] pos);
    return WBUF_ADDR_W'({slot, pos});
  endfunction

  // the window index is cut to the depth of the boundary table
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [BND_ADDR_W-1:0] bnd_addr(input logic interleaved,
                                                     input logic [WIN_IDX_W-1:0] win);
    /* verilator lint_on UNUSEDSIGNAL */
    return {interleaved, (BND_ADDR_W - 1)'(win)};
  endfunction

  // active lanes
  logic [N_LANES-1:0] active;

  always_comb begin
    for (int j = 0; j < N_LANES; j++) active[j] = (LANE_W + 1)'(j) <= (LANE_W + 1)'(i_mask);
  end

  // Every engine reads the input memory of its own bank at the natural offset. The systematic
  // values reach the interleaved half-iterations through a copy in offset order, written by the
  // first half-iteration, so that a one-port input memory serves one address per cycle.
  logic [EXT_WORD_W-1:0] ext_rdata;
  logic [SYS_WORD_W-1:0] sys_rdata;
  logic                  ext_re;

  assign o_in_addr = IN_ADDR_W'(i_rd.t >> 2);
  assign ext_re = i_rd.valid && i_rd.use_ext;

  rd_ctl_t r1_r;
  // the qpp address is not needed after the memory read
  /* verilator lint_off UNUSEDSIGNAL */
  rd_ctl_t r2_r;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      r1_r.valid <= 1'b0;
      r2_r.valid <= 1'b0;
    end else begin
      r1_r <= i_rd;
      r2_r <= r1_r;
    end
  end

  // crossbar and a-priori sums
  step_t    [N_LANES-1:0] r2_step_r;
  llr_t     [N_LANES-1:0] r2_sys_r;
  logic                   r2_bad_r;
  in_word_t [N_LANES-1:0] in_word;

  always_comb begin
    for (int j = 0; j < N_LANES; j++) in_word[j] = in_word_t'(i_in[j][IN_W-1:0]);
  end

  always_ff @(posedge i_clk) begin
    logic bad;
    bad = 1'b0;
    for (int j = 0; j < N_LANES; j++) begin
      logic [LANE_W-1:0] bank;
      llr_t              ys_own;
      llr_t              ys;
      ext_t              ext;
      llr_t              yp;
      bank   = r1_r.addr.bank[j];
      ys_own = in_word[j].sys[r1_r.t[1:0]];
      ys     = r1_r.use_ext ? sys_rdata[32'(bank)*(LLR_W+1)+:LLR_W] : ys_own;
      ext    = r1_r.use_ext ? ext_rdata[32'(bank)*(EXT_W+1)+:EXT_W] : '0;
      yp     = in_word[j].par[r1_r.t[1:0]][r1_r.interleaved];
      r2_step_r[j] <= '{s: SUM_W'(ys) + SUM_W'(ext), p: yp};
      r2_sys_r[j]  <= active[j] ? ys_own : '0;
      if (active[j]) begin
        if (^i_in[j]) bad = 1'b1;
        if (r1_r.use_ext && ^ext_rdata[32'(j)*(EXT_W+1)+:EXT_W+1]) bad = 1'b1;
        if (r1_r.use_ext && ^sys_rdata[32'(j)*(LLR_W+1)+:LLR_W+1]) bad = 1'b1;
      end
    end
    r2_bad_r <= r1_r.valid && bad;
  end

  assign o_parity_error = r2_bad_r;

  // systematic copy in offset order, one lane per bank
  logic [N_LANES-1:0][LLR_W:0] sys_wdata;

  always_comb begin
    for (int j = 0; j < N_LANES; j++) sys_wdata[j] = {^r2_sys_r[j], r2_sys_r[j]};
  end

  mh_ram_1r1w #(
      .WIDTH(SYS_WORD_W),
      .DEPTH(SEG_MAX)
  ) u_sys (
      .i_clk  (i_clk),
      .i_we   (r2_r.valid && !r2_r.use_ext),
      .i_waddr(EXT_ADDR_W'(r2_r.t)),
      .i_wdata(sys_wdata),
      .i_re   (ext_re),
      .i_raddr(EXT_ADDR_W'(i_rd.addr.off)),
      .o_rdata(sys_rdata)
  );

  // stored metrics, per lane and half-iteration kind
  sm_vec_t [N_TYPES-1:0][N_LANES-1:0] fwd_hand_r;
  sm_vec_t [N_TYPES-1:0][N_LANES-1:0] seg_end_r;
  sm_vec_t [N_LANES-1:0]              seg_end_new;
  sm_vec_t [N_TYPES-1:0][N_LANES-1:0] seg_end_now;
  sm_vec_t [N_SLOTS-1:0][N_LANES-1:0] trained_r;
  sm_vec_t [N_LANES-1:0]              tr_beta;
  sm_vec_t [N_LANES-1:0]              fw_alpha;
  sm_vec_t [N_LANES-1:0]              bw_beta;

  // Segment ends of the current half-iteration: engine j's comes from engine j + 1's training
  // run over its window 0, which is read before any last window.
  function automatic sm_vec_t seg_end(
      input int j, input logic interleaved, input logic [LANE_W-1:0] mask,
      input sm_vec_t [N_TYPES-1:0] tail, input sm_vec_t [N_TYPES-1:0][N_LANES-1:0] stored);
    if (LANE_W'(j) == mask) return tail[interleaved];
    return stored[interleaved][j];
  endfunction

  // boundary metrics of every window, read by the training unit
  sm_vec_t [   N_LANES-1:0] bnd_rdata;
  logic                     bnd_re;
  logic                     bnd_we_r;
  logic    [BND_ADDR_W-1:0] bnd_waddr_r;
  logic    [ WIN_IDX_W-1:0] r1_win;

  // the read is issued from the registered step, a cycle before the training starts
  assign r1_win = WIN_IDX_W'(r1_r.t >> WIN_W);
  assign bnd_re = r1_r.valid && r1_r.top && r1_r.train && !r1_r.seg && !r1_r.first_iter;

  mh_ram_1r1w #(
      .WIDTH(N_LANES * $bits(sm_vec_t)),
      .DEPTH(BND_DEPTH)
  ) u_bnd (
      .i_clk  (i_clk),
      .i_we   (bnd_we_r),
      .i_waddr(bnd_waddr_r),
      .i_wdata(bw_beta),
      .i_re   (bnd_re),
      .i_raddr(bnd_addr(r1_r.interleaved, r1_win + 1'b1)),
      .o_rdata(bnd_rdata)
  );

  // window buffer of steps, written by the reader and read by the forward unit
  step_t [N_LANES-1:0] fw_step;
  logic [WBUF_ADDR_W-1:0] fw_raddr;

  assign fw_raddr = wbuf_addr(i_fw.slot, i_fw.pos);

  // prologue steps belong to the right neighbour
  step_t [N_LANES-1:0] wbuf_wdata;

  always_comb begin
    wbuf_wdata = r2_step_r;
    if (r2_r.pro) begin
      for (int j = 1; j < N_LANES; j++) wbuf_wdata[j] = r2_step_r[j-1];
    end
  end

  mh_ram_1r1w #(
      .WIDTH(N_LANES * STEP_W),
      .DEPTH(WBUF_DEPTH)
  ) u_steps (
      .i_clk  (i_clk),
      .i_we   (r2_r.valid),
      .i_waddr(wbuf_addr(r2_r.slot, r2_r.pos)),
      .i_wdata(wbuf_wdata),
      .i_re   (i_fw.valid),
      .i_raddr(fw_raddr),
      .o_rdata(fw_step)
  );

  // forward metrics with their steps, read by the backward unit
  fw_ctl_t                 f1_r;
  fwd_word_t [N_LANES-1:0] fw_wdata;
  fwd_word_t [N_LANES-1:0] bw_rdata;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) f1_r.valid <= 1'b0;
    else f1_r <= i_fw;
  end

  always_comb begin
    for (int j = 0; j < N_LANES; j++) fw_wdata[j] = '{alpha: fw_alpha[j], step: fw_step[j]};
  end

  mh_ram_1r1w #(
      .WIDTH(N_LANES * $bits(fwd_word_t)),
      .DEPTH(WBUF_DEPTH)
  ) u_alpha (
      .i_clk  (i_clk),
      .i_we   (f1_r.valid),
      .i_waddr(wbuf_addr(f1_r.slot, f1_r.pos)),
      .i_wdata(fw_wdata),
      .i_re   (i_bw.valid),
      .i_raddr(wbuf_addr(i_bw.slot, i_bw.pos)),
      .o_rdata(bw_rdata)
  );

  // the slot, position and first-iteration flag of the delayed step are not read
  /* verilator lint_off UNUSEDSIGNAL */
  bw_ctl_t b1_r;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) b1_r.valid <= 1'b0;
    else b1_r <= i_bw;
  end

  // hand-off captures, a cycle after the step that produced them
  logic r3_capture_r;
  logic r3_first_win_r;
  logic r3_interleaved_r;
  logic [1:0] r3_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      r3_capture_r <= 1'b0;
      bnd_we_r <= 1'b0;
    end else begin
      r3_capture_r <= r2_r.valid && r2_r.bottom && r2_r.train;
      bnd_we_r <= b1_r.valid && b1_r.bottom;
    end
    r3_slot_r <= r2_r.slot;
    r3_first_win_r <= (r2_r.t >> WIN_W) == '0;
    r3_interleaved_r <= r2_r.interleaved;
    bnd_waddr_r <= bnd_addr(b1_r.interleaved, b1_r.win);
  end

  always_ff @(posedge i_clk) begin
    if (r3_capture_r) trained_r[r3_slot_r] <= tr_beta;
    if (f1_r.valid && f1_r.handoff) fwd_hand_r[f1_r.interleaved] <= fw_alpha;
    if (r3_capture_r && r3_first_win_r) seg_end_r[r3_interleaved_r] <= seg_end_new;
  end

  // the window after a window 0 may start training in the cycle the segment ends are taken

  always_comb begin
    for (int j = 0; j < N_LANES; j++) begin
      if (LANE_W'(j) == i_mask || j + 1 == N_LANES) seg_end_new[j] = i_tail_beta[r3_interleaved_r];
      else seg_end_new[j] = tr_beta[(j+1<N_LANES)?j+1 : j];
    end
    seg_end_now = seg_end_r;
    if (r3_capture_r && r3_first_win_r) seg_end_now[r3_interleaved_r] = seg_end_new;
  end

  // lanes
  ext_t [N_LANES-1:0] lane_ext;
  logic [N_LANES-1:0] lane_hard;

  for (genvar j = 0; j < N_LANES; j++) begin : g_lane
    sm_vec_t tr_init;
    sm_vec_t fw_init;
    sm_vec_t bw_init;
    logic    fw_first;

    always_comb begin
      // a single window starts from the segment end left by the previous half-iteration
      if (r2_r.seg && (r2_r.t >> WIN_W) == '0) begin
        tr_init = r2_r.first_iter ? '0 : seg_end_r[r2_r.interleaved][j];
      end else if (r2_r.seg) begin
        tr_init = seg_end(j, r2_r.interleaved, i_mask, i_tail_beta, seg_end_now);
      end else if (r2_r.first_iter) begin
        tr_init = '0;
      end else begin
        tr_init = bnd_rdata[j];
      end
      if (j == 0) fw_init = sm_known();
      else if (f1_r.first_iter) fw_init = '0;
      else fw_init = fwd_hand_r[f1_r.interleaved][(j>0)?j-1 : 0];
      // engine 0 starts its own segment from the known state, the others after the prologue
      fw_first = (j == 0) ? f1_r.first : f1_r.pro_first;
      if (b1_r.seg) begin
        bw_init = seg_end(j, b1_r.interleaved, i_mask, i_tail_beta, seg_end_r);
      end else begin
        bw_init = trained_r[b1_r.trained_slot][j];
      end
    end

    mh_tdec_lane u_lane (
        .i_clk     (i_clk),
        .i_tr_valid(r2_r.valid && r2_r.train),
        .i_tr_first(r2_r.top),
        .i_tr_init (tr_init),
        .i_tr_step (r2_step_r[j]),
        .o_tr_beta (tr_beta[j]),
        .i_fw_valid(f1_r.valid),
        .i_fw_first(fw_first),
        .i_fw_init (fw_init),
        .i_fw_step (fw_step[j]),
        .o_fw_alpha(fw_alpha[j]),
        .i_bw_valid(b1_r.valid),
        .i_bw_first(b1_r.first),
        .i_bw_init (bw_init),
        .i_bw_alpha(bw_rdata[j].alpha),
        .i_bw_step (bw_rdata[j].step),
        .i_scale   (i_scale),
        .o_bw_beta (bw_beta[j]),
        .o_ext     (lane_ext[j]),
        .o_hard    (lane_hard[j])
    );
  end

  // inverse crossbar to the banks and the extrinsic write
  wr_ctl_t                        w_r;
  logic    [N_LANES-1:0][EXT_W:0] w_word_r;
  logic    [N_LANES-1:0]          w_bits_r;
  logic                           inject_r;
  logic                           inject_take;
  logic                           w_inject_r;

  // The word takes the injection one cycle before it is stored, so an arm in the take cycle
  // applies to it as it would to a store in that cycle. A withdrawal in the take cycle leaves the
  // word clean, and one in the store cycle meets the injected write, which keeps its flipped
  // parity.
  assign inject_take = i_wr.valid && !i_flush && (i_inject_ext || (inject_r && !i_inject_clear));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) w_r.valid <= 1'b0;
    else w_r <= i_wr;
    for (int b = 0; b < N_LANES; b++) begin
      ext_t ext;
      logic hard;
      ext  = '0;
      hard = 1'b0;
      for (int j = 0; j < N_LANES; j++) begin
        if (active[j] && i_wr.addr.bank[j] == LANE_W'(b)) begin
          ext  = ext | lane_ext[j];
          hard = hard | lane_hard[j];
        end
      end
      w_word_r[b] <= {(^ext) ^ (inject_take && b == 0), ext};
      w_bits_r[b] <= hard && active[b];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inject_r   <= 1'b0;
      w_inject_r <= 1'b0;
    end else begin
      w_inject_r <= inject_take;
      if (inject_take) inject_r <= 1'b0;
      else if (i_inject_ext) inject_r <= 1'b1;
      else if (i_inject_clear) inject_r <= 1'b0;
    end
  end

  assign o_injected_ext = w_inject_r;

  mh_ram_1r1w #(
      .WIDTH(EXT_WORD_W),
      .DEPTH(SEG_MAX)
  ) u_ext (
      .i_clk  (i_clk),
      .i_we   (w_r.valid),
      .i_waddr(EXT_ADDR_W'(w_r.addr.off)),
      .i_wdata(w_word_r),
      .i_re   (ext_re),
      .i_raddr(EXT_ADDR_W'(i_rd.addr.off)),
      .o_rdata(ext_rdata)
  );

  assign o_wr_done = w_r;
  assign o_wr_bits = w_bits_r;

`ifndef SYNTHESIS
  // every active bank takes exactly one lane's write
  logic [N_LANES_MAX-1:0] wr_bank_hit;

  always_comb begin
    wr_bank_hit = '0;
    for (int j = 0; j < N_LANES; j++) begin
      if (active[j]) wr_bank_hit[i_wr.addr.bank[j]] = 1'b1;
    end
  end

  a_write_banks_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr.valid |-> wr_bank_hit == N_LANES_MAX'(active));
  a_inject_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_inject_r |-> w_r.valid);
  a_trained_before_use :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      b1_r.valid && b1_r.first && !b1_r.seg |-> !(r3_capture_r && r3_slot_r == b1_r.trained_slot));
`endif

endmodule
