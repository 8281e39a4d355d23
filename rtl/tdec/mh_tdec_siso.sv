module mh_tdec_siso
  import mh_pkg::*;
  import mh_tdec_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_flush,
    input  logic                  i_step_valid,
    input  step_t                 i_step,
    input  sm_vec_t [N_TYPES-1:0] i_beta_tail,
    input  logic    [SCALE_W-1:0] i_scale,
    output logic                  o_win_done,
    output logic                  o_wr_valid,
    output wr_t                   o_wr
);

  localparam int WBUF_DEPTH = N_SLOTS_WBUF * WIN;
  localparam int WBUF_ADDR_W = $clog2(WBUF_DEPTH);
  localparam int HANDOFF_DEPTH = N_TYPES * N_WIN_MAX;
  localparam int HANDOFF_ADDR_W = $clog2(HANDOFF_DEPTH);
  localparam int EVENT_DEPTH = N_SLOTS_WBUF;
  localparam int LLR_SUM_W = SM_W + 1;
  localparam int PROD_W = LLR_SUM_W + SCALE_W + 1;

  // window buffer entry
  typedef struct packed {
    sm_vec_t alpha;
    sum_t sys_apriori;
    llr_t parity;
    logic [K_W-1:0] addr;
  } wbuf_t;

  // finished forward window
  typedef struct packed {
    logic [WBUF_SLOT_W-1:0] slot;
    logic [WIN_IDX_W-1:0] win;
    logic [WIN_W-1:0] last_pos;
    logic half_last;
    half_info_t half;
  } event_t;

  // llr pipeline payload
  typedef struct packed {
    logic [K_W-1:0] addr;
    sum_t sys_apriori;
    logic half_last;
    half_info_t half;
  } tag_t;

  // forward recursion
  sm_vec_t                   alpha_r;
  sm_vec_t                   alpha_in;
  logic    [WBUF_SLOT_W-1:0] fwd_slot_r;
  wbuf_t                     wbuf_wdata;
  wbuf_t                     wbuf_rdata;
  logic    [WBUF_ADDR_W-1:0] wbuf_raddr;
  logic                      wbuf_re;

  assign alpha_in = i_step.first ? sm_start() : alpha_r;
  assign wbuf_wdata = '{
          alpha: alpha_in,
          sys_apriori: i_step.sys_apriori,
          parity: i_step.parity,
          addr: i_step.addr
      };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      fwd_slot_r <= '0;
    end else if (i_step_valid && i_step.win_last) begin
      fwd_slot_r <= fwd_slot_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_step_valid) alpha_r <= acs_forward(alpha_in, i_step.sys_apriori, i_step.parity);
  end

  mh_ram_1r1w #(
      .WIDTH($bits(wbuf_t)),
      .DEPTH(WBUF_DEPTH)
  ) u_wbuf (
      .i_clk  (i_clk),
      .i_we   (i_step_valid),
      .i_waddr({fwd_slot_r, i_step.pos}),
      .i_wdata(wbuf_wdata),
      .i_re   (wbuf_re),
      .i_raddr(wbuf_raddr),
      .o_rdata(wbuf_rdata)
  );

  // window events
  event_t                             event_in;
  event_t                             event_head;
  logic                               event_valid;
  logic                               event_pop;
  logic                               event_ready;
  logic   [$clog2(EVENT_DEPTH+1)-1:0] event_count;

  assign event_in = '{
          slot: fwd_slot_r,
          win: i_step.win,
          last_pos: i_step.pos,
          half_last: i_step.half_last,
          half: i_step.half
      };

  mh_fifo #(
      .WIDTH($bits(event_t)),
      .DEPTH(EVENT_DEPTH)
  ) u_events (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n && !i_flush),
      .i_valid(i_step_valid && i_step.win_last),
      .o_ready(event_ready),
      .i_data (event_in),
      .o_valid(event_valid),
      .i_ready(event_pop),
      .o_data (event_head),
      .o_count(event_count)
  );

  // backward read issue
  logic                            bwd_valid_r;
  logic       [   WBUF_SLOT_W-1:0] bwd_slot_r;
  logic       [     WIN_IDX_W-1:0] bwd_win_r;
  logic                            bwd_half_last_r;
  half_info_t                      bwd_half_r;
  logic       [         WIN_W-1:0] bwd_pos_r;
  logic                            bwd_first_r;
  logic                            bwd_end;
  logic       [HANDOFF_ADDR_W-1:0] handoff_raddr;
  logic       [HANDOFF_ADDR_W-1:0] handoff_waddr_r;
  logic                            handoff_we_r;
  sm_vec_t                         handoff_wdata_r;
  sm_vec_t                         handoff_rdata;

  assign bwd_end = bwd_valid_r && (bwd_pos_r == '0);
  assign event_pop = event_valid && (!bwd_valid_r || bwd_end);
  assign wbuf_re = bwd_valid_r;
  assign wbuf_raddr = {bwd_slot_r, bwd_pos_r};
  // the interleaved half's windows follow the natural half's
  function automatic logic [HANDOFF_ADDR_W-1:0] handoff_addr(input logic interleaved,
                                                             input logic [WIN_IDX_W-1:0] win);
    return (interleaved ? HANDOFF_ADDR_W'(N_WIN_MAX) : '0) + HANDOFF_ADDR_W'(win);
  endfunction

  assign handoff_raddr = handoff_addr(bwd_half_r.interleaved, bwd_win_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      bwd_valid_r <= 1'b0;
      bwd_first_r <= 1'b0;
    end else if (event_pop) begin
      bwd_valid_r <= 1'b1;
      bwd_first_r <= 1'b1;
    end else begin
      if (bwd_end) bwd_valid_r <= 1'b0;
      bwd_first_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (event_pop) begin
      bwd_slot_r <= event_head.slot;
      bwd_win_r <= event_head.win;
      bwd_half_last_r <= event_head.half_last;
      bwd_half_r <= event_head.half;
      bwd_pos_r <= event_head.last_pos;
    end else if (bwd_valid_r) begin
      bwd_pos_r <= bwd_pos_r - 1'b1;
    end
  end

  // hand-off of window start metrics between iterations
  mh_ram_1r1w #(
      .WIDTH($bits(sm_vec_t)),
      .DEPTH(HANDOFF_DEPTH)
  ) u_handoff (
      .i_clk  (i_clk),
      .i_we   (handoff_we_r),
      .i_waddr(handoff_waddr_r),
      .i_wdata(handoff_wdata_r),
      .i_re   (bwd_first_r),
      .i_raddr(handoff_raddr),
      .o_rdata(handoff_rdata)
  );

  // backward recursion
  logic                       b1_valid_r;
  logic                       b1_first_r;
  logic                       b1_end_r;
  logic       [WIN_IDX_W-1:0] b1_win_r;
  logic                       b1_half_last_r;
  half_info_t                 b1_half_r;
  sm_vec_t                    beta_r;
  sm_vec_t                    beta_in;
  sm_vec_t                    beta_nxt;
  sm_vec_t                    beta_init;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      b1_valid_r <= 1'b0;
    end else begin
      b1_valid_r <= bwd_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    b1_first_r <= bwd_first_r;
    b1_end_r <= bwd_end;
    b1_win_r <= bwd_win_r;
    b1_half_last_r <= bwd_half_last_r;
    b1_half_r <= bwd_half_r;
  end

  always_comb begin
    if (b1_half_last_r) beta_init = i_beta_tail[b1_half_r.interleaved];
    else if (b1_half_r.first_iter) beta_init = '0;
    else beta_init = handoff_rdata;
  end

  assign beta_in  = b1_first_r ? beta_init : beta_r;
  assign beta_nxt = acs_backward(beta_in, wbuf_rdata.sys_apriori, wbuf_rdata.parity);

  always_ff @(posedge i_clk) begin
    if (b1_valid_r) beta_r <= beta_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      handoff_we_r <= 1'b0;
    end else begin
      handoff_we_r <= b1_valid_r && b1_end_r && (b1_win_r != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    handoff_waddr_r <= handoff_addr(b1_half_r.interleaved, b1_win_r - 1'b1);
    handoff_wdata_r <= beta_nxt;
  end

  assign o_win_done = b1_valid_r && b1_end_r;

  // branch sums for both input values
  sm_t  [1:0][N_STATES-1:0] path_r;
  logic [6:1]               llr_valid_r;
  tag_t [5:1]               tag_r;

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < N_STATES; s++) begin
      for (int u = 0; u < 2; u++) begin
        path_r[u][s] <= wbuf_rdata.alpha[s] + beta_in[enc_next(3'(s), u[0])] +
            gamma(wbuf_rdata.sys_apriori, wbuf_rdata.parity, u[0], enc_parity(3'(s), u[0]));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      llr_valid_r <= '0;
    end else begin
      llr_valid_r <= {llr_valid_r[5:1], b1_valid_r};
    end
  end

  always_ff @(posedge i_clk) begin
    tag_r[1] <= '{
        addr: wbuf_rdata.addr,
        sys_apriori: wbuf_rdata.sys_apriori,
        half_last: b1_half_last_r && b1_end_r,
        half: b1_half_r
    };
    for (int k = 2; k <= 5; k++) tag_r[k] <= tag_r[k-1];
  end

  // max over states, two levels per stage
  sm_t         [          1:0][1:0] quarter_r;
  sm_t         [          1:0]      best_r;
  logic signed [LLR_SUM_W-1:0]      llr_r;
  logic signed [   PROD_W-1:0]      prod_r;

  always_ff @(posedge i_clk) begin
    for (int u = 0; u < 2; u++) begin
      for (int q = 0; q < 2; q++) begin
        quarter_r[u][q] <= sm_max(sm_max(path_r[u][4*q], path_r[u][4*q+1]),
                                  sm_max(path_r[u][4*q+2], path_r[u][4*q+3]));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int u = 0; u < 2; u++) best_r[u] <= sm_max(quarter_r[u][0], quarter_r[u][1]);
  end

  // the metrics wrap, so the difference is taken at SM_W bits and then widened
  sm_t llr_wrapped;
  assign llr_wrapped = best_r[0] - best_r[1];

  always_ff @(posedge i_clk) begin
    llr_r  <= LLR_SUM_W'(llr_wrapped) - LLR_SUM_W'(tag_r[3].sys_apriori);
    prod_r <= PROD_W'(llr_r) * $signed({1'b0, i_scale});
  end

  logic hard_3_r;
  logic hard_4_r;

  always_ff @(posedge i_clk) begin
    hard_3_r <= llr_wrapped[SM_W-1];
    hard_4_r <= hard_3_r;
  end

  // scale in eighths, saturate
  logic signed [PROD_W-SCALE_SHIFT-1:0] scaled;
  ext_t                                 ext_sat;

  localparam logic signed [PROD_W-SCALE_SHIFT-1:0] SCALED_MAX = (PROD_W - SCALE_SHIFT)'(EXT_MAX);

  assign scaled = (PROD_W - SCALE_SHIFT)'(prod_r >>> SCALE_SHIFT);

  always_comb begin
    if (scaled > SCALED_MAX) ext_sat = EXT_W'(EXT_MAX);
    else if (scaled < -SCALED_MAX) ext_sat = -EXT_W'(EXT_MAX);
    else ext_sat = EXT_W'(scaled);
  end

  always_ff @(posedge i_clk) begin
    o_wr <= '{
        addr: tag_r[5].addr,
        ext: ext_sat,
        hard: hard_4_r,
        half_last: tag_r[5].half_last,
        half: tag_r[5].half
    };
  end

  assign o_wr_valid = llr_valid_r[6];

`ifndef SYNTHESIS
  a_event_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_step_valid && i_step.win_last |-> event_ready);
  a_first_on_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_step_valid && i_step.first |-> i_step.pos == '0);
  a_handoff_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      bwd_first_r |-> 32'(handoff_raddr) < HANDOFF_DEPTH);
  a_event_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(event_count) <= EVENT_DEPTH);
  a_window_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) event_pop |-> !bwd_valid_r || bwd_end);
`endif

endmodule
