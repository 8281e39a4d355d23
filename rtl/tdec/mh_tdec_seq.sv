module mh_tdec_seq
  import mh_pkg::*;
  import mh_tdec_pkg::*;
#(
    parameter int N_LANES = 16,
    parameter int SEG_MAX = 384,
    parameter int N_WIN_MAX = 12,
    parameter int WR_LAT = 6,
    localparam int SEG_ADDR_W = $clog2(SEG_MAX)
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_flush,
    input  logic                      i_start,
    input  logic      [    OFF_W-1:0] i_m,
    input  logic      [   LANE_W-1:0] i_mask,
    input  logic      [WIN_IDX_W-1:0] i_n_win,
    input  logic      [   HALF_W-1:0] i_last_half,
    input  qpp_addr_t                 i_pi0,
    input  qpp_addr_t                 i_g0,
    input  qpp_addr_t                 i_step,
    input  logic      [          2:0] i_dbuf_free,
    output rd_ctl_t                   o_rd,
    output logic                      o_rd_en,
    output fw_ctl_t                   o_fw,
    output bw_ctl_t                   o_bw,
    output wr_ctl_t                   o_wr,
    // only the valid, parity, offset and last-write fields of a finished write are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wr_ctl_t                   i_wr_done
    /* verilator lint_on UNUSEDSIGNAL */
);

  // window descriptor, recorded by the reader and taken by the other units
  typedef struct packed {
    logic [WIN_IDX_W-1:0] win;
    logic [WIN_W:0] len;
    logic pro;
    logic last_win;
    logic interleaved;
    logic first_iter;
    logic [1:0] dbuf;
    logic [HALF_W-1:0] half;
    logic half_last;
  } desc_t;

  logic  [    OFF_W-1:0] m_r;
  logic  [   LANE_W-1:0] mask_r;
  logic  [WIN_IDX_W-1:0] last_win_r;
  logic  [      WIN_W:0] last_len_r;
  logic  [   HALF_W-1:0] last_half_r;
  desc_t                 desc_r      [N_SLOTS];

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      m_r <= i_m;
      mask_r <= i_mask;
      last_win_r <= i_n_win - 1'b1;
      last_len_r <= (WIN_W + 1)'(i_m - {i_n_win - 1'b1, WIN_W'(0)});
      last_half_r <= i_last_half;
    end
  end

  function automatic logic [1:0] slot_inc(input logic [1:0] slot);
    return (slot == 2'd2) ? 2'd0 : slot + 1'b1;
  endfunction

  // reader
  logic                      rd_active_r;
  logic                      rd_pending_r;
  logic      [          2:0] rd_go_r;
  logic      [   HALF_W-1:0] rd_half_r;
  logic      [    OFF_W-1:0] rd_t_r;
  logic      [    WIN_W-1:0] rd_pos_r;
  logic                      rd_top_r;
  logic                      rd_pro_r;
  logic      [    SEQ_W-1:0] rd_seq_r;
  logic      [          1:0] rd_slot_r;
  logic      [          1:0] rd_dbuf_r;
  logic      [          1:0] dbuf_next_r;
  logic      [    SEQ_W-1:0] land_seq_r;
  logic      [    SEQ_W-1:0] bw_start_seq_r;
  logic      [    SEQ_W-1:0] bw_done_seq_r;
  logic      [    SEQ_W-1:0] fw_done_seq_r;
  logic      [  SEG_MAX-1:0] written_r      [2];
  logic      [WIN_IDX_W-1:0] rd_win;
  logic                      rd_interleaved;
  logic                      rd_bottom;
  logic                      rd_last_win;
  logic                      rd_use_ext;
  logic      [    OFF_W-1:0] rd_off;
  logic                      slot_ok;
  logic                      flag_ok;
  logic                      issue;
  logic                      half_begin;
  logic                      prologue;
  logic      [    OFF_W-1:0] first_top;
  logic      [    OFF_W-1:0] next_top;
  logic                      qpp_rd_load;
  logic      [WIN_IDX_W-1:0] qpp_rd_win;
  qpp_addr_t                 qpp_rd_addr;
  qpp_addr_t                 rd_addr;

  // Every engine but the first runs its forward unit over the last W steps of its left
  // neighbour before its own segment, so each half-iteration reads those steps first.
  assign prologue = mask_r != '0;
  assign rd_win = WIN_IDX_W'(rd_t_r >> WIN_W);
  assign rd_interleaved = !rd_half_r[0];
  assign rd_bottom = rd_pos_r == '0;
  assign rd_last_win = !rd_pro_r && (rd_win == last_win_r);
  assign rd_use_ext = rd_half_r != HALF_W'(1);
  assign first_top = (last_win_r == '0) ? m_r - 1'b1 : OFF_W'(WIN - 1);
  assign next_top = rd_pro_r ? first_top :
      (rd_win + 1'b1 == last_win_r) ? m_r - 1'b1 : OFF_W'({rd_win + 1'b1, WIN_W'(WIN - 1)});

  always_comb begin
    rd_addr = '0;
    if (rd_interleaved) begin
      rd_addr = qpp_rd_addr;
    end else begin
      rd_addr.off = rd_t_r;
      for (int j = 0; j < N_LANES_MAX; j++) rd_addr.bank[j] = LANE_W'(j);
    end
  end

  assign rd_off = rd_addr.off;

  // a window starts only when the backward unit has taken the slot's window three back
  assign slot_ok = !rd_top_r || (SEQ_W'(rd_seq_r - bw_start_seq_r) < SEQ_W'(N_SLOTS));
  assign flag_ok = !rd_use_ext || written_r[~rd_half_r[0]][SEG_ADDR_W'(rd_off)];
  assign issue = rd_active_r && slot_ok && flag_ok;

  // a half-iteration starts once its decision buffer is free
  assign half_begin = rd_pending_r && (rd_go_r == '0) && i_dbuf_free[dbuf_next_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      rd_active_r  <= 1'b0;
      rd_pending_r <= 1'b0;
      rd_go_r      <= '0;
    end else begin
      if (i_start) begin
        rd_pending_r <= 1'b1;
        rd_go_r <= 3'b111;
      end else begin
        rd_go_r <= rd_go_r >> 1;
      end
      if (half_begin) begin
        rd_pending_r <= 1'b0;
        rd_active_r  <= 1'b1;
      end else if (issue && rd_bottom && rd_last_win) begin
        rd_active_r  <= 1'b0;
        rd_pending_r <= rd_half_r != last_half_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dbuf_next_r <= '0;
    end else if (half_begin) begin
      dbuf_next_r <= slot_inc(dbuf_next_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      rd_half_r <= '0;
    end
    if (half_begin) begin
      rd_half_r <= rd_half_r + 1'b1;
      rd_dbuf_r <= dbuf_next_r;
      rd_top_r <= 1'b1;
      rd_pro_r <= prologue;
      rd_t_r <= prologue ? m_r - 1'b1 : first_top;
      rd_pos_r <= prologue ? WIN_W'(WIN - 1) : WIN_W'(first_top);
    end else if (issue) begin
      rd_top_r <= rd_bottom;
      if (rd_bottom) begin
        rd_pro_r <= 1'b0;
        rd_t_r   <= next_top;
        rd_pos_r <= WIN_W'(next_top);
      end else begin
        rd_t_r   <= rd_t_r - 1'b1;
        rd_pos_r <= rd_pos_r - 1'b1;
      end
    end
  end

  // the half-iteration number counts from 1, odd ones are natural; the prologue starts at the
  // top of the last window
  assign qpp_rd_load = (half_begin && rd_half_r[0]) ||
      (issue && rd_bottom && !rd_last_win && rd_interleaved);
  assign qpp_rd_win = half_begin ? (prologue ? last_win_r : '0) : rd_pro_r ? '0 : rd_win + 1'b1;

  // window bookkeeping
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_start) begin
      rd_seq_r  <= '0;
      rd_slot_r <= '0;
    end else if (issue && rd_bottom) begin
      rd_seq_r  <= rd_seq_r + 1'b1;
      rd_slot_r <= slot_inc(rd_slot_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue && rd_top_r) begin
      desc_r[rd_slot_r] <= '{
          win: rd_win,
          len: rd_pro_r ? (WIN_W + 1)'(WIN) : rd_last_win ? last_len_r : (WIN_W + 1)'(WIN),
          pro: rd_pro_r,
          last_win: rd_last_win,
          interleaved: rd_interleaved,
          first_iter: rd_half_r <= HALF_W'(2),
          dbuf: rd_dbuf_r,
          half: rd_half_r,
          half_last: rd_half_r == last_half_r
      };
    end
  end

  assign o_rd_en = rd_active_r;
  assign o_rd = '{
          valid: issue,
          interleaved: rd_interleaved,
          use_ext: rd_use_ext,
          first_iter: rd_half_r <= HALF_W'(2),
          t: rd_t_r,
          addr: rd_addr,
          top: rd_top_r,
          bottom: rd_bottom,
          slot: rd_slot_r,
          pos: rd_pos_r,
          pro: rd_pro_r,
          train: !rd_pro_r,
          seg: rd_last_win
      };

  // a window has landed in the buffer two cycles after its last read
  logic [1:0] land_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_start) begin
      land_r <= '0;
      land_seq_r <= '0;
    end else begin
      land_r <= {land_r[0], issue && rd_bottom};
      if (land_r[1]) land_seq_r <= land_seq_r + 1'b1;
    end
  end

  // forward unit
  logic              fw_active_r;
  logic  [SEQ_W-1:0] fw_seq_r;
  logic  [      1:0] fw_slot_r;
  logic  [WIN_W-1:0] fw_pos_r;
  // the buffer, half-iteration and last-window fields are not used by the forward unit
  /* verilator lint_off UNUSEDSIGNAL */
  desc_t             fw_desc_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic              fw_end;
  logic              fw_start;
  logic              fw_end_r;

  // the last forward metric is written a cycle after its read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_start) fw_end_r <= 1'b0;
    else fw_end_r <= fw_end;
  end

  assign fw_end = fw_active_r && ((WIN_W + 1)'(fw_pos_r) == fw_desc_r.len - 1'b1);
  assign fw_start = (!fw_active_r || fw_end) && (land_seq_r != fw_seq_r) &&
      (SEQ_W'(fw_seq_r - bw_done_seq_r) < SEQ_W'(N_SLOTS));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_start) begin
      fw_active_r <= 1'b0;
      fw_seq_r <= '0;
      fw_slot_r <= '0;
      fw_done_seq_r <= '0;
    end else begin
      if (fw_start) begin
        fw_active_r <= 1'b1;
        fw_seq_r <= fw_seq_r + 1'b1;
        fw_slot_r <= slot_inc(fw_slot_r);
      end else if (fw_end) begin
        fw_active_r <= 1'b0;
      end
      if (fw_end_r) fw_done_seq_r <= fw_done_seq_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fw_start) begin
      fw_desc_r <= desc_r[fw_slot_r];
      fw_pos_r  <= '0;
    end else if (fw_active_r) begin
      fw_pos_r <= fw_pos_r + 1'b1;
    end
  end

  logic [1:0] fw_cur_slot_r;

  always_ff @(posedge i_clk) begin
    if (fw_start) fw_cur_slot_r <= fw_slot_r;
  end

  assign o_fw = '{
          valid: fw_active_r,
          slot: fw_cur_slot_r,
          pos: fw_pos_r,
          first: fw_pos_r == '0 && fw_desc_r.win == '0 && !fw_desc_r.pro,
          pro_first: fw_pos_r == '0 && fw_desc_r.pro,
          handoff: !fw_desc_r.pro && (OFF_W'({fw_desc_r.win, fw_pos_r}) == m_r - OFF_W'(WIN)),
          interleaved: fw_desc_r.interleaved,
          first_iter: fw_desc_r.first_iter
      };

  // backward unit
  logic              bw_active_r;
  logic  [SEQ_W-1:0] bw_seq_r;
  logic  [      1:0] bw_slot_r;
  logic  [      1:0] bw_cur_slot_r;
  logic  [WIN_W-1:0] bw_pos_r;
  desc_t             bw_desc_r;
  desc_t             bw_next_desc;
  logic              bw_end;
  logic              bw_start;
  logic              bw_first_r;

  assign bw_next_desc = desc_r[bw_slot_r];
  assign bw_end = bw_active_r && (bw_pos_r == '0);
  logic bw_skip;

  // the prologue window has no backward pass
  assign bw_skip = bw_next_desc.pro && (fw_done_seq_r != bw_seq_r);
  assign bw_start = (!bw_active_r || bw_end) && (fw_done_seq_r != bw_seq_r) && !bw_next_desc.pro &&
      (bw_next_desc.last_win || (SEQ_W'(land_seq_r - bw_seq_r) >= SEQ_W'(2)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_start) begin
      bw_active_r <= 1'b0;
      bw_seq_r <= '0;
      bw_slot_r <= '0;
      bw_start_seq_r <= '0;
      bw_done_seq_r <= '0;
    end else begin
      if (bw_start || bw_skip) begin
        bw_seq_r <= bw_seq_r + 1'b1;
        bw_slot_r <= slot_inc(bw_slot_r);
        bw_start_seq_r <= bw_start_seq_r + 1'b1;
      end
      if (bw_start) bw_active_r <= 1'b1;
      else if (bw_end) bw_active_r <= 1'b0;
      bw_done_seq_r <= bw_done_seq_r + SEQ_W'(bw_end) + SEQ_W'(bw_skip);
    end
  end

  always_ff @(posedge i_clk) begin
    bw_first_r <= bw_start;
    if (bw_start) begin
      bw_desc_r <= bw_next_desc;
      bw_pos_r <= WIN_W'(bw_next_desc.len - 1'b1);
      bw_cur_slot_r <= bw_slot_r;
    end else if (bw_active_r) begin
      bw_pos_r <= bw_pos_r - 1'b1;
    end
  end

  assign o_bw = '{
          valid: bw_active_r,
          slot: bw_cur_slot_r,
          pos: bw_pos_r,
          first: bw_first_r,
          bottom: bw_end,
          seg: bw_desc_r.last_win,
          trained_slot: slot_inc(bw_cur_slot_r),
          win: bw_desc_r.win,
          interleaved: bw_desc_r.interleaved,
          first_iter: bw_desc_r.first_iter
      };

  // write addresses, the descending recursion runs one cycle behind the metric read
  logic                  qpp_bw_load;
  logic                  qpp_bw_step;
  qpp_addr_t             qpp_bw_addr;
  logic                  b1_valid_r;
  logic                  b1_bottom_r;
  // only the buffer, half-iteration, interleaving and last-window fields are needed at the write
  /* verilator lint_off UNUSEDSIGNAL */
  desc_t                 b1_desc_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [OFF_W-1:0] b1_t_r;
  wr_ctl_t               b1_wr;

  assign qpp_bw_load = bw_first_r && bw_desc_r.interleaved;
  assign qpp_bw_step = b1_valid_r && !b1_bottom_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) b1_valid_r <= 1'b0;
    else b1_valid_r <= bw_active_r;
    b1_bottom_r <= bw_end;
    b1_desc_r <= bw_desc_r;
    b1_t_r <= OFF_W'({bw_desc_r.win, bw_pos_r});
  end

  always_comb begin
    b1_wr = '0;
    b1_wr.valid = b1_valid_r;
    if (b1_desc_r.interleaved) begin
      b1_wr.addr = qpp_bw_addr;
    end else begin
      b1_wr.addr.off = b1_t_r;
      for (int j = 0; j < N_LANES_MAX; j++) b1_wr.addr.bank[j] = LANE_W'(j);
    end
    b1_wr.dbuf = b1_desc_r.dbuf;
    b1_wr.parity = b1_desc_r.half[0];
    b1_wr.half = b1_desc_r.half;
    b1_wr.half_last = b1_bottom_r && b1_desc_r.last_win;
  end

  // delay to the lanes' extrinsic output
  wr_ctl_t wr_pipe_r[WR_LAT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      for (int k = 0; k < WR_LAT; k++) wr_pipe_r[k].valid <= 1'b0;
    end else begin
      wr_pipe_r[0] <= b1_wr;
      for (int k = 1; k < WR_LAT; k++) wr_pipe_r[k] <= wr_pipe_r[k-1];
    end
  end

  assign o_wr = wr_pipe_r[WR_LAT-1];

  mh_tdec_qpp #(
      .N_WIN_MAX(N_WIN_MAX)
  ) u_qpp (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_start  (i_start),
      .i_m      (i_m),
      .i_mask   (i_mask),
      .i_n_win  (i_n_win),
      .i_pi0    (i_pi0),
      .i_g0     (i_g0),
      .i_step   (i_step),
      .i_rd_load(qpp_rd_load),
      .i_rd_win (qpp_rd_win),
      .i_rd_step(issue && !rd_bottom),
      .o_rd_addr(qpp_rd_addr),
      .i_bw_load(qpp_bw_load),
      .i_bw_win (bw_desc_r.win),
      .i_bw_step(qpp_bw_step),
      .o_bw_addr(qpp_bw_addr)
  );

  // per-offset written flags, a half-iteration clears its own set when its reader starts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      written_r[0] <= '0;
      written_r[1] <= '0;
    end else begin
      if (half_begin) written_r[~rd_half_r[0]] <= '0;
      if (i_wr_done.valid) written_r[i_wr_done.parity][SEG_ADDR_W'(i_wr_done.addr.off)] <= 1'b1;
    end
  end


`ifndef SYNTHESIS
  logic                            writer_busy;
  logic [    OFF_W:0]              half_writes_r[2];
  logic [N_LANES-1:0][N_LANES-1:0] bank_hit;
  logic [   LANE_W:0]              lanes_active;

  assign lanes_active = (LANE_W + 1)'(mask_r) + 1'b1;
  logic w_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) w_valid_r <= 1'b0;
    else w_valid_r <= o_wr.valid;
  end

  always_comb begin
    writer_busy = fw_active_r || bw_active_r || b1_valid_r || (land_r != '0) ||
        (land_seq_r != bw_seq_r) || w_valid_r;
    for (int k = 0; k < WR_LAT; k++) if (wr_pipe_r[k].valid) writer_busy = 1'b1;
  end

  always_comb begin
    for (int a = 0; a < N_LANES; a++) begin
      for (int b = 0; b < N_LANES; b++) begin
        bank_hit[a][b] = (a != b) && (a < 32'(lanes_active)) && (b < 32'(lanes_active)) &&
            (o_rd.addr.bank[a] == o_rd.addr.bank[b]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start || i_flush) begin
      half_writes_r[0] <= '0;
      half_writes_r[1] <= '0;
    end else begin
      if (half_begin) half_writes_r[~rd_half_r[0]] <= '0;
      if (i_wr_done.valid) begin
        half_writes_r[i_wr_done.parity] <= half_writes_r[i_wr_done.parity] + 1'b1;
      end
    end
  end

  a_banks_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_en |-> bank_hit == '0);
  a_read_after_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue && rd_use_ext |-> written_r[~rd_half_r[0]][SEG_ADDR_W'(rd_off)]);
  a_one_write_per_offset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_wr_done.valid |-> !written_r[i_wr_done.parity][SEG_ADDR_W'(i_wr_done.addr.off)]);
  a_all_offsets_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_wr_done.valid && i_wr_done.half_last |->
      half_writes_r[i_wr_done.parity] == (OFF_W + 1)'(m_r) - 1'b1);
  a_writer_never_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      rd_active_r && !flag_ok |-> writer_busy);
  a_offset_in_segment :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_en |-> rd_t_r < m_r && rd_off < m_r);
  a_slots_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      SEQ_W'(rd_seq_r - bw_start_seq_r) <= SEQ_W'(N_SLOTS) &&
      SEQ_W'(fw_seq_r - bw_done_seq_r) <= SEQ_W'(N_SLOTS));
`endif

endmodule
