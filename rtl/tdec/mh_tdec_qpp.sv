module mh_tdec_qpp
  import mh_pkg::*;
  import mh_tdec_pkg::*;
#(
    parameter int N_WIN_MAX = 12,
    localparam int SEED_W = $clog2(N_WIN_MAX)
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_start,
    input  logic      [    OFF_W-1:0] i_m,
    input  logic      [   LANE_W-1:0] i_mask,
    input  logic      [WIN_IDX_W-1:0] i_n_win,
    input  qpp_addr_t                 i_pi0,
    input  qpp_addr_t                 i_g0,
    input  qpp_addr_t                 i_step,
    input  logic                      i_rd_load,
    input  logic      [WIN_IDX_W-1:0] i_rd_win,
    input  logic                      i_rd_step,
    output qpp_addr_t                 o_rd_addr,
    input  logic                      i_bw_load,
    input  logic      [WIN_IDX_W-1:0] i_bw_win,
    input  logic                      i_bw_step,
    output qpp_addr_t                 o_bw_addr
);

  // block constants
  logic      [    OFF_W-1:0] m_r;
  logic      [   LANE_W-1:0] mask_r;
  logic      [WIN_IDX_W-1:0] last_win_r;
  qpp_addr_t                 step_r;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      m_r <= i_m;
      mask_r <= i_mask;
      last_win_r <= i_n_win - 1'b1;
      step_r <= i_step;
    end
  end

  function automatic qpp_addr_t addr_add(input qpp_addr_t a, input qpp_addr_t b,
                                         input logic [OFF_W-1:0] m, input logic [LANE_W-1:0] mask);
    qpp_addr_t sum;
    logic [OFF_W:0] off;
    logic carry;
    off = {1'b0, a.off} + {1'b0, b.off};
    carry = off >= {1'b0, m};
    sum.off = carry ? OFF_W'(off - {1'b0, m}) : OFF_W'(off);
    for (int j = 0; j < N_LANES_MAX; j++)
    sum.bank[j] = (a.bank[j] + b.bank[j] + LANE_W'(carry)) & mask;
    return sum;
  endfunction

  function automatic qpp_addr_t addr_sub(input qpp_addr_t a, input qpp_addr_t b,
                                         input logic [OFF_W-1:0] m, input logic [LANE_W-1:0] mask);
    qpp_addr_t diff;
    logic borrow;
    borrow   = a.off < b.off;
    diff.off = borrow ? a.off + m - b.off : a.off - b.off;
    for (int j = 0; j < N_LANES_MAX; j++)
    diff.bank[j] = (a.bank[j] - b.bank[j] - LANE_W'(borrow)) & mask;
    return diff;
  endfunction

  // ascending recursion over one segment, keeps the window tops
  logic                   up_active_r;
  logic      [ OFF_W-1:0] up_t_r;
  qpp_addr_t              up_pi_r;
  qpp_addr_t              up_g_r;
  qpp_addr_t              up_g_prev_r;
  logic                   up_top;
  qpp_seed_t              seed_r      [N_WIN_MAX];
  logic      [SEED_W-1:0] up_win;

  assign up_win = SEED_W'(up_t_r >> WIN_W);
  assign up_top = up_active_r && ((up_t_r[WIN_W-1:0] == '1) || (up_t_r == m_r - 1'b1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      up_active_r <= 1'b0;
    end else if (i_start) begin
      up_active_r <= 1'b1;
    end else if (up_active_r && up_t_r == m_r - 1'b1) begin
      up_active_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      up_t_r  <= '0;
      up_pi_r <= i_pi0;
      up_g_r  <= i_g0;
    end else if (up_active_r) begin
      up_t_r <= up_t_r + 1'b1;
      up_pi_r <= addr_add(up_pi_r, up_g_r, m_r, mask_r);
      up_g_r <= addr_add(up_g_r, step_r, m_r, mask_r);
      up_g_prev_r <= up_g_r;
    end
    if (up_top) seed_r[up_win] <= '{pi: up_pi_r, g: up_g_prev_r};
  end

  // descending recursions inside a window, for the reader and for the backward unit
  qpp_addr_t rd_pi_r;
  qpp_addr_t rd_g_r;
  qpp_addr_t bw_pi_r;
  qpp_addr_t bw_g_r;

  always_ff @(posedge i_clk) begin
    if (i_rd_load) begin
      rd_pi_r <= seed_r[SEED_W'(i_rd_win)].pi;
      rd_g_r  <= seed_r[SEED_W'(i_rd_win)].g;
    end else if (i_rd_step) begin
      rd_pi_r <= addr_sub(rd_pi_r, rd_g_r, m_r, mask_r);
      rd_g_r  <= addr_sub(rd_g_r, step_r, m_r, mask_r);
    end
    if (i_bw_load) begin
      bw_pi_r <= seed_r[SEED_W'(i_bw_win)].pi;
      bw_g_r  <= seed_r[SEED_W'(i_bw_win)].g;
    end else if (i_bw_step) begin
      bw_pi_r <= addr_sub(bw_pi_r, bw_g_r, m_r, mask_r);
      bw_g_r  <= addr_sub(bw_g_r, step_r, m_r, mask_r);
    end
  end

  assign o_rd_addr = rd_pi_r;
  assign o_bw_addr = bw_pi_r;

`ifndef SYNTHESIS
  // a window's seed is written before a recursion loads it
  logic [N_WIN_MAX-1:0] seeded_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) seeded_r <= '0;
    else if (up_top) seeded_r[SEED_W'(up_win)] <= 1'b1;
  end

  a_rd_seeded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_load |-> seeded_r[SEED_W'(i_rd_win)]);
  a_bw_seeded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bw_load |-> seeded_r[SEED_W'(i_bw_win)]);
  a_win_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_rd_load |-> i_rd_win <= last_win_r) and (i_bw_load |-> i_bw_win <= last_win_r));
  a_up_in_segment :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) up_active_r |-> up_t_r < m_r);
  a_offsets_in_segment :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      up_active_r |-> up_pi_r.off < m_r && up_g_r.off < m_r);
`endif

endmodule
