module mh_rrec_drain
  import mh_pkg::*;
  import mh_rrec_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // block to drain
    input  logic                      i_start,
    input  logic    [ ROW_W-1:0]      i_rows,
    input  logic    [ COL_W-1:0]      i_nd,
    input  cb_hdr_t                   i_hdr,
    input  logic    [N_COLS-1:0][4:0] i_colperm,
    input  logic                      i_abort,
    input  logic                      i_restart,
    output logic                      o_active,
    output logic                      o_done,
    output logic                      o_parity_err,
    output logic                      o_held,

    // slot read port, data one cycle after the enable
    output logic                                             o_rd_en,
    output logic [BANK_ADDR_W-1:0]                           o_rd_addr,
    input  logic [   N_PLANES-1:0][N_BANKS-1:0][ENTRY_W-1:0] i_rd_data,

    // staged sums in trellis order
    output logic        o_stg_valid,
    input  logic        i_stg_ready,
    output cb_hdr_t     o_stg_hdr,
    output stage_beat_t o_stg
);

  typedef logic signed [STAGE_W-1:0] sum_t;

  logic active_r;
  logic poisoned_r;
  logic [ROW_W-1:0] rows_r;
  cb_hdr_t hdr_r;

  // read side
  logic reading_r;
  logic [ROW_W-1:0] rd_row_r;
  logic [GRP_W-1:0] rd_grp_r;
  logic rd_issue;
  logic rd_valid_r;
  logic rd_buf_r;
  logic [1:0] rd_row_low_r;
  logic [GRP_W-1:0] rd_grp_q_r;
  logic [N_PLANES-1:0][N_BANKS-1:0] parity_bad;

  // row buffers in trellis order
  sum_t rb_r[2][N_COLS][N_PLANES];
  logic [1:0] rb_full_r;

  // emit side
  logic [ROW_W-1:0] em_row_r;
  logic [GRP_W-1:0] em_grp_r;
  logic em_buf;
  logic em_fire;
  logic em_last;
  sum_t prev_d2_r;
  stage_beat_t beat;
  logic [STEPS_PER_BEAT-1:0][N_PLANES-1:0][STAGE_W-1:0] beat_sums;
  logic out_valid_r;
  logic out_last_r;
  logic [GRP_W-1:0] first_group_r;
  logic restart;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      rows_r <= i_rows;
      hdr_r <= i_hdr;
      first_group_r <= GRP_W'(i_nd >> 2);
    end
  end

  // a restart reads the block again from its first row
  assign restart = i_restart && active_r && !i_abort;

  // row reads
  assign rd_issue  = active_r && reading_r && !rb_full_r[rd_row_r[0]] && !poisoned_r && !i_abort &&
      !restart;
  assign o_rd_en = rd_issue;
  assign o_rd_addr = BANK_ADDR_W'({rd_row_r, rd_grp_r});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      reading_r  <= 1'b0;
      rd_row_r   <= '0;
      rd_grp_r   <= '0;
      rd_valid_r <= 1'b0;
    end else begin
      rd_valid_r <= rd_issue;
      if (i_start || restart) begin
        reading_r <= 1'b1;
        rd_row_r  <= '0;
        rd_grp_r  <= '0;
      end else if (rd_issue) begin
        rd_grp_r <= rd_grp_r + 1'b1;
        if (rd_grp_r == GRP_W'(GROUPS_PER_ROW - 1)) begin
          rd_row_r <= rd_row_r + 1'b1;
          if (rd_row_r == rows_r - 1'b1) reading_r <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    rd_buf_r <= rd_row_r[0];
    rd_row_low_r <= rd_row_r[1:0];
    rd_grp_q_r <= rd_grp_r;
  end

  always_comb begin
    for (int p = 0; p < N_PLANES; p++) begin
      for (int b = 0; b < N_BANKS; b++) parity_bad[p][b] = ^i_rd_data[p][b];
    end
  end

  // column j = 4g + m sits in bank (m + row) mod 4
  always_ff @(posedge i_clk) begin
    if (rd_valid_r) begin
      for (int m = 0; m < N_BANKS; m++) begin
        for (int p = 0; p < N_PLANES; p++) begin
          rb_r[rd_buf_r][i_colperm[{
            rd_grp_q_r, 2'(m)
          }]][p] <= i_rd_data[p][2'(m)+rd_row_low_r][STAGE_W-1:0];
        end
      end
    end
  end

  // beats
  assign em_buf = em_row_r[0];
  assign em_last = em_row_r == rows_r - 1'b1 && em_grp_r == GRP_W'(GROUPS_PER_ROW - 1);
  assign em_fire = active_r && rb_full_r[em_buf] && (!out_valid_r || i_stg_ready) &&
      !(out_valid_r && out_last_r) && !poisoned_r && !i_abort && !restart;

  always_comb begin
    for (int s = 0; s < STEPS_PER_BEAT; s++) begin
      beat_sums[s][0] = rb_r[em_buf][{em_grp_r, 2'(s)}][0];
      beat_sums[s][1] = rb_r[em_buf][{em_grp_r, 2'(s)}][1];
      if (em_grp_r == '0 && s == 0) beat_sums[s][2] = prev_d2_r;
      else beat_sums[s][2] = rb_r[em_buf][{em_grp_r, 2'(s)}-1'b1][2];
    end
    beat = {beat_sums, em_last};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      rb_full_r <= '0;
      em_row_r  <= '0;
      em_grp_r  <= '0;
    end else begin
      if (i_start) begin
        em_row_r <= '0;
        em_grp_r <= GRP_W'(i_nd >> 2);
      end else if (restart) begin
        em_row_r <= '0;
        em_grp_r <= first_group_r;
      end else if (em_fire) begin
        em_grp_r <= em_grp_r + 1'b1;
        if (em_grp_r == GRP_W'(GROUPS_PER_ROW - 1)) em_row_r <= em_row_r + 1'b1;
      end
      if (rd_valid_r && rd_grp_q_r == GRP_W'(GROUPS_PER_ROW - 1)) rb_full_r[rd_buf_r] <= 1'b1;
      if (em_fire && em_grp_r == GRP_W'(GROUPS_PER_ROW - 1)) rb_full_r[em_buf] <= 1'b0;
      if (restart) rb_full_r <= '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (em_fire && em_grp_r == GRP_W'(GROUPS_PER_ROW - 1)) prev_d2_r <= rb_r[em_buf][N_COLS-1][2];
  end

  // output register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort || restart) begin
      out_valid_r <= 1'b0;
      out_last_r  <= 1'b0;
    end else if (em_fire) begin
      out_valid_r <= 1'b1;
      out_last_r  <= em_last;
    end else if (i_stg_ready) begin
      out_valid_r <= 1'b0;
      out_last_r  <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (em_fire) o_stg <= beat;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) active_r <= 1'b0;
    else if (i_start) active_r <= 1'b1;
    else if (o_done) active_r <= 1'b0;
  end

  // after a parity error no further beat leaves, and the beat already shown stays until it is
  // taken or the job's kill aborts the block
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort || i_start) poisoned_r <= 1'b0;
    else if (o_parity_err) poisoned_r <= 1'b1;
  end

  assign o_active = active_r;
  assign o_held = active_r && poisoned_r;
  assign o_done = active_r && out_valid_r && out_last_r && i_stg_ready && !restart;
  assign o_parity_err = rd_valid_r && active_r && (|parity_bad);
  assign o_stg_valid = out_valid_r;
  assign o_stg_hdr = hdr_r;

`ifndef SYNTHESIS
  a_stg_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_stg_valid && !i_stg_ready && !i_abort && !i_restart |=> o_stg_valid && $stable(
      o_stg
  ) && $stable(
      o_stg_hdr
  ));
  a_restart_before_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_restart |-> active_r && !(out_valid_r && out_last_r && i_stg_ready));
  a_no_start_while_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !active_r);
  a_row_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      active_r && reading_r |-> rd_row_r >= em_row_r && rd_row_r <= em_row_r + ROW_W'(2));
  a_poisoned_no_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) poisoned_r |-> !em_fire && !rd_issue);
  a_first_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> i_nd != '0 && i_nd[1:0] == 2'b00);
`endif

endmodule
