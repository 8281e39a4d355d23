module mh_rrec_acc
  import mh_pkg::*;
  import mh_rrec_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // code block start and abort
    input  logic                i_start,
    input  logic [   ROW_W-1:0] i_rows,
    input  logic [RV_COL_W-1:0] i_start_col,
    input  logic [     G_W-1:0] i_e,
    input  logic [  N_COLS-1:0] i_null_sys,
    input  logic [  N_COLS-1:0] i_null_d2,
    input  logic [  N_COLS-1:0] i_last_d2,
    input  logic                i_flush,
    output logic                o_active,
    output logic                o_done,

    // llr groups of the running job
    input  logic                         i_llr_valid,
    output logic                         o_llr_ready,
    input  logic [       3:0]            i_llr_count,
    input  logic [QM_MAX-1:0][LLR_W-1:0] i_llr,

    // accumulation requests
    output logic     [N_LANES-1:0] o_req_valid,
    output acc_req_t [N_LANES-1:0] o_req,
    output logic                   o_conflict
);

  localparam int QUEUE_DEPTH = 16;
  localparam int QPTR_W = $clog2(QUEUE_DEPTH);
  localparam int QCNT_W = QPTR_W + 1;
  localparam int N_CAND = 4;
  localparam int PF_DEPTH = 16;
  localparam int PF_PTR_W = $clog2(PF_DEPTH);
  localparam int PF_CNT_W = PF_PTR_W + 1;

  // pairs marks a v1 position whose v2 follows, both in one macro word
  typedef struct packed {
    logic [1:0] plane;
    logic [1:0] bank;
    logic [BANK_ADDR_W-1:0] addr;
    logic pairs;
  } slot_pos_t;

  // llr queue
  logic [QUEUE_DEPTH-1:0][LLR_W-1:0] queue_r;
  logic [QPTR_W-1:0] q_rd_r;
  logic [QPTR_W-1:0] q_wr_r;
  logic [QCNT_W-1:0] q_count_r;
  logic q_push;
  logic [1:0] q_pop;

  // generator, four buffer positions a cycle
  logic gen_active_r;
  logic gen_go;
  logic [ROW_W-1:0] row_max_r;
  logic [N_COLS-1:0] null_sys_r;
  logic [N_COLS-1:0] null_d2_r;
  logic [N_COLS-1:0] last_d2_r;
  cb_pos_t start;
  cb_pos_t pos_r;
  cb_pos_t [N_CAND:0] cand;
  logic [N_CAND:0] cand_null;
  logic [N_CAND-1:0] cand_pairs;
  logic cand_valid_r;
  slot_pos_t [N_CAND-1:0] cand_pos_r;
  logic [N_CAND-1:0] cand_keep_r;

  // non-null positions in buffer order
  slot_pos_t [PF_DEPTH-1:0] pf_r;
  logic [PF_PTR_W-1:0] pf_rd_r;
  logic [PF_PTR_W-1:0] pf_wr_r;
  logic [PF_CNT_W-1:0] pf_count_r;
  logic [N_CAND-1:0][PF_PTR_W-1:0] pf_offset;
  logic [PF_CNT_W-1:0] pf_push;

  // consumer
  logic active_r;
  logic [G_W-1:0] remaining_r;
  logic [1:0] want;
  logic [1:0] take;
  logic split;
  logic blocked;
  slot_pos_t head0;
  slot_pos_t head1;

  // the d2 null at the end of a column is stepped over here, so four raw positions always
  // hold at least two non-null ones except next to that column
  function automatic cb_pos_t step(input cb_pos_t p, input logic [ROW_W-1:0] row_max,
                                   input logic [N_COLS-1:0] last_d2);
    cb_pos_t n;
    logic col_end;
    logic skip_d2;
    n = p;
    col_end = p.row == row_max;
    skip_d2 = p.parity_region && !p.half && col_end && last_d2[p.col];
    if (!p.parity_region || p.half || skip_d2) begin
      n.row = col_end ? '0 : p.row + 1'b1;
      if (col_end) begin
        n.col = p.col + 1'b1;
        if (p.col == COL_W'(N_COLS - 1)) n.parity_region = !p.parity_region;
      end
    end
    n.half = p.parity_region && !p.half && !skip_d2;
    return n;
  endfunction

  // an odd parity column starts R/2 interlaced pairs into a column, so with R odd the start
  // falls on the v2 half of the middle row
  function automatic cb_pos_t start_pos(input logic [RV_COL_W-1:0] column,
                                        input logic [ROW_W-1:0] rows);
    cb_pos_t p;
    logic [COL_W:0] parity_col;
    parity_col = (COL_W + 1)'(column - RV_COL_W'(N_COLS));
    p.parity_region = column >= RV_COL_W'(N_COLS);
    if (p.parity_region) begin
      p.col  = parity_col[COL_W:1];
      p.row  = parity_col[0] ? rows >> 1 : '0;
      p.half = parity_col[0] && rows[0];
    end else begin
      p.col  = column[COL_W-1:0];
      p.row  = '0;
      p.half = 1'b0;
    end
    return p;
  endfunction

  function automatic logic [1:0] plane_of(input logic parity_region, input logic half);
    return parity_region ? (half ? 2'd2 : 2'd1) : 2'd0;
  endfunction

  function automatic slot_pos_t slot_pos(input cb_pos_t p, input logic pairs);
    slot_pos_t r;
    r.plane = plane_of(p.parity_region, p.half);
    r.bank  = p.col[1:0] + p.row[1:0];
    r.addr  = BANK_ADDR_W'({p.row, p.col[COL_W-1:2]});
    r.pairs = pairs;
    return r;
  endfunction

  function automatic logic same_macro(
      input logic [1:0] bank_a, input logic [BANK_ADDR_W-1:0] addr_a, input logic [1:0] bank_b,
      input logic [BANK_ADDR_W-1:0] addr_b);
    return bank_a == bank_b && addr_a[GRP_W] == addr_b[GRP_W];
  endfunction

  // a macro is written in the cycle after its read, so it takes no read in that cycle
  function automatic logic macro_busy(input logic [1:0] bank, input logic [BANK_ADDR_W-1:0] addr,
                                      input logic [N_LANES-1:0] req_valid,
                                      input acc_req_t [N_LANES-1:0] req);
    logic busy;
    busy = 1'b0;
    for (int l = 0; l < N_LANES; l++) begin
      if (req_valid[l] && same_macro(req[l].bank, req[l].addr, bank, addr)) busy = 1'b1;
    end
    return busy;
  endfunction

  assign start   = start_pos(i_start_col, i_rows);

  // candidate positions
  assign cand[0] = pos_r;
  for (genvar i = 1; i <= N_CAND; i++) begin : g_cand
    assign cand[i] = step(cand[i-1], row_max_r, last_d2_r);
  end

  always_comb begin
    for (int i = 0; i <= N_CAND; i++) begin
      if (plane_of(cand[i].parity_region, cand[i].half) == 2'd2)
        cand_null[i] = cand[i].row == '0 && null_d2_r[cand[i].col];
      else cand_null[i] = cand[i].row == '0 && null_sys_r[cand[i].col];
    end
  end

  always_comb begin
    for (int i = 0; i < N_CAND; i++) begin
      cand_pairs[i] = plane_of(cand[i].parity_region, cand[i].half) == 2'd1 && cand[i+1].half &&
          !cand_null[i+1];
    end
  end

  // room for the candidates in flight and the next four
  assign gen_go = gen_active_r && pf_count_r <= PF_CNT_W'(PF_DEPTH - 2 * N_CAND);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      gen_active_r <= 1'b0;
      cand_valid_r <= 1'b0;
    end else if (i_start) begin
      gen_active_r <= 1'b1;
      cand_valid_r <= 1'b0;
    end else begin
      if (o_done) gen_active_r <= 1'b0;
      cand_valid_r <= gen_go && !o_done;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      row_max_r <= i_rows - 1'b1;
      null_sys_r <= i_null_sys;
      null_d2_r <= i_null_d2;
      last_d2_r <= i_last_d2;
      pos_r <= start;
    end else if (gen_go) begin
      pos_r <= cand[N_CAND];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < N_CAND; i++) begin
      cand_pos_r[i]  <= slot_pos(cand[i], cand_pairs[i]);
      cand_keep_r[i] <= !cand_null[i];
    end
  end

  // compact the kept candidates into the position fifo
  always_comb begin
    pf_push = '0;
    for (int i = 0; i < N_CAND; i++) begin
      pf_offset[i] = PF_PTR_W'(pf_push);
      if (cand_keep_r[i]) pf_push = pf_push + 1'b1;
    end
    if (!cand_valid_r) pf_push = '0;
  end

  always_ff @(posedge i_clk) begin
    if (cand_valid_r) begin
      for (int i = 0; i < N_CAND; i++) begin
        if (cand_keep_r[i]) pf_r[pf_wr_r+pf_offset[i]] <= cand_pos_r[i];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_start) begin
      pf_rd_r <= '0;
      pf_wr_r <= '0;
      pf_count_r <= '0;
    end else begin
      pf_rd_r <= pf_rd_r + PF_PTR_W'(take);
      pf_wr_r <= pf_wr_r + PF_PTR_W'(pf_push);
      pf_count_r <= pf_count_r + pf_push - PF_CNT_W'(take);
    end
  end

  // Two soft values a cycle. Positions one apart in buffer order lie in different macros or in
  // one word, and two apart in different macros, so only the second lane can find its macro
  // being written (three apart at R = 3). A v1 position whose v2 follows is never taken alone,
  // so that the pair shares one read-modify-write.
  assign head0   = pf_r[pf_rd_r];
  assign head1   = pf_r[pf_rd_r+1'b1];
  assign split   = head1.pairs;
  assign blocked = macro_busy(head1.bank, head1.addr, o_req_valid, o_req);

  always_comb begin
    if (!active_r || q_count_r == '0 || remaining_r == '0 || pf_count_r == '0) want = 2'd0;
    else if (q_count_r == QCNT_W'(1) || remaining_r == G_W'(1) || pf_count_r == PF_CNT_W'(1))
      want = 2'd1;
    else want = 2'd2;
    if (want == 2'd0 || want == 2'd1 && head0.pairs && remaining_r != G_W'(1)) take = 2'd0;
    else if (want == 2'd1 || split || blocked) take = 2'd1;
    else take = 2'd2;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      remaining_r <= '0;
    end else if (i_flush) begin
      active_r <= 1'b0;
      remaining_r <= '0;
    end else if (i_start) begin
      active_r <= 1'b1;
      remaining_r <= i_e;
    end else if (active_r) begin
      remaining_r <= remaining_r - G_W'(take);
      if (remaining_r == G_W'(take)) active_r <= 1'b0;
    end
  end

  // request register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_req_valid <= '0;
      o_conflict  <= 1'b0;
    end else begin
      o_req_valid[0] <= take != 2'd0 && !i_flush;
      o_req_valid[1] <= take == 2'd2 && !i_flush;
      o_conflict <= take < want && !i_flush;
    end
  end

  always_ff @(posedge i_clk) begin
    o_req[0] <= '{plane: head0.plane, bank: head0.bank, addr: head0.addr, llr: queue_r[q_rd_r]};
    o_req[1] <= '{
        plane: head1.plane,
        bank: head1.bank,
        addr: head1.addr,
        llr: queue_r[q_rd_r+1'b1]
    };
  end

  assign o_active = active_r;
  assign o_done = active_r && take != 2'd0 && remaining_r == G_W'(take);

  // llr queue
  assign o_llr_ready = q_count_r <= QCNT_W'(QUEUE_DEPTH - QM_MAX) && !i_flush;
  assign q_push = i_llr_valid && o_llr_ready;
  assign q_pop = take;

  always_ff @(posedge i_clk) begin
    if (q_push) begin
      for (int i = 0; i < QM_MAX; i++) begin
        if (4'(i) < i_llr_count) queue_r[q_wr_r+QPTR_W'(i)] <= i_llr[i];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      q_rd_r <= '0;
      q_wr_r <= '0;
      q_count_r <= '0;
    end else begin
      q_rd_r <= q_rd_r + QPTR_W'(q_pop);
      if (q_push) q_wr_r <= q_wr_r + QPTR_W'(i_llr_count);
      q_count_r <= q_count_r + (q_push ? QCNT_W'(i_llr_count) : '0) - QCNT_W'(q_pop);
    end
  end

`ifndef SYNTHESIS
  a_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) q_count_r <= QCNT_W'(QUEUE_DEPTH));
  a_group_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      q_push |-> i_llr_count >= 4'd2 && i_llr_count <= 4'(QM_MAX));
  a_position_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pf_count_r <= PF_CNT_W'(PF_DEPTH));
  a_take_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take <= want && QCNT_W'(take) <= q_count_r && PF_CNT_W'(take) <= pf_count_r);
  a_lane_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req_valid[1] |-> o_req_valid[0]);
  a_start_col_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> i_start_col < RV_COL_W'(N_CB_COLS));
  a_start_not_d2_null :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start && start.half |-> start.row != i_rows - 1'b1);
  a_first_lane_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take != 2'd0 |-> !macro_busy(
      head0.bank, head0.addr, o_req_valid, o_req
  ));
  a_lanes_distinct_banks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req_valid[1] |-> !same_macro(
      o_req[0].bank, o_req[0].addr, o_req[1].bank, o_req[1].addr
  ) || o_req[0].addr == o_req[1].addr && o_req[0].plane != o_req[1].plane);
`endif

endmodule
