module mh_seg
  import mh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // request
    input  logic            i_seg_valid,
    output logic            o_seg_ready,
    input  logic [TB_W-1:0] i_seg_tb_size,
    input  mod_e            i_seg_modulation,
    input  logic [RB_W-1:0] i_seg_num_rb,

    // response
    output logic o_seg_rsp_valid,
    output logic o_seg_legal,
    output seg_t o_seg
);

  // Admission passes at most 100 resource blocks. E of 256QAM in one code block at more than
  // 113 would not fit in G_W, so larger requests are not accepted.
  localparam int RB_MAX = 100;
  localparam int NUM_W = TB_W + 1;
  localparam int DEN_W = 13;
  localparam int STEP_W = $clog2(NUM_W + 1);
  localparam int GP_W = $clog2(144 * RB_MAX + 1);
  localparam int PROD_W = 19;
  localparam int LIMIT_W = 20;
  localparam logic [NUM_W-1:0] TB_CRC_BITS = NUM_W'(24);
  localparam logic [NUM_W-1:0] Z_BITS = NUM_W'(K_MAX);
  localparam logic [DEN_W-1:0] Z_DATA_BITS = DEN_W'(K_MAX - 24);

  typedef enum logic [3:0] {
    S_IDLE,
    S_DIV_C,
    S_DIV_K,
    S_DIV_E,
    S_ROUND,
    S_MINUS,
    S_FILLER,
    S_CHECK,
    S_RESP
  } state_e;

  state_e state_r;
  state_e state_nxt;

  // job
  logic [TB_W-1:0] tb_size_r;
  logic [3:0] qm_r;
  logic [GP_W-1:0] gp_r;
  logic [NUM_W-1:0] b_r;
  logic [NUM_W-1:0] b_prime_r;
  logic [C_W+1:0] c_r;

  // divider
  logic [NUM_W-1:0] div_num_r;
  logic [DEN_W-1:0] div_den_r;
  logic [DEN_W:0] div_rem_r;
  logic [NUM_W-1:0] div_quo_r;
  logic [STEP_W-1:0] div_step_r;
  logic [DEN_W+1:0] div_trial;
  logic div_fit;
  logic div_done;
  logic div_start;
  logic [NUM_W-1:0] div_start_num;
  logic [DEN_W-1:0] div_start_den;
  logic [NUM_W-1:0] div_ceil;

  // results
  logic [K_W-1:0] k_min_r;
  logic [K_W-1:0] k_plus_r;
  logic [K_IDX_W-1:0] k_plus_idx_r;
  logic [K_W-1:0] k_minus_r;
  logic [K_IDX_W-1:0] k_minus_idx_r;
  logic [2:0] dk_shift_r;
  logic [PROD_W-1:0] c_k_plus_r;
  logic [C_W-1:0] c_minus_r;
  logic [K_W-1:0] filler_r;
  logic [GP_W-1:0] e_quo_r;
  logic [C_W-1:0] gamma_r;
  logic [G_W-1:0] e_small_r;
  logic [G_W-1:0] e_large_r;
  logic legal_r;
  logic [PROD_W-1:0] excess;
  logic [LIMIT_W-1:0] limit_plus;
  logic [LIMIT_W-1:0] limit_minus;
  logic [G_W-1:0] e_max_plus;
  logic [G_W-1:0] e_max_minus;
  logic [C_W-1:0] n_small;

  function automatic logic [K_W-1:0] round_to_size(input logic [K_W-1:0] k);
    logic [K_W-1:0] r;
    if (k <= K_W'(40)) r = K_W'(40);
    else if (k <= K_W'(512)) r = (k + K_W'(7)) & ~K_W'(7);
    else if (k <= K_W'(1024)) r = (k + K_W'(15)) & ~K_W'(15);
    else if (k <= K_W'(2048)) r = (k + K_W'(31)) & ~K_W'(31);
    else r = (k + K_W'(63)) & ~K_W'(63);
    return r;
  endfunction

  function automatic logic [G_W-1:0] times_qm(input logic [GP_W:0] v, input logic [3:0] qm);
    logic [G_W-1:0] x;
    x = G_W'(v);
    case (qm)
      4'd2: return x << 1;
      4'd4: return x << 2;
      4'd6: return (x << 2) + (x << 1);
      default: return x << 3;
    endcase
  endfunction

  function automatic logic [LIMIT_W-1:0] rep_limit(input logic [K_W-1:0] k);
    logic [LIMIT_W-1:0] x;
    x = LIMIT_W'(k) + LIMIT_W'(4);
    return (x << 6) + (x << 5);
  endfunction

  // restoring divider, one quotient bit per cycle
  assign div_trial = {div_rem_r, div_num_r[NUM_W-1]};
  assign div_fit   = div_trial >= {1'b0, 1'b0, div_den_r};
  assign div_done  = div_step_r == STEP_W'(NUM_W);
  assign div_ceil  = div_quo_r + NUM_W'(div_rem_r != '0);

  always_ff @(posedge i_clk) begin
    if (div_start) begin
      div_num_r  <= div_start_num;
      div_den_r  <= div_start_den;
      div_rem_r  <= '0;
      div_quo_r  <= '0;
      div_step_r <= '0;
    end else if (!div_done) begin
      div_num_r  <= div_num_r << 1;
      div_rem_r  <= div_fit ? (DEN_W + 1)'(div_trial - {2'b00, div_den_r}) : div_trial[DEN_W:0];
      div_quo_r  <= {div_quo_r[NUM_W-2:0], div_fit};
      div_step_r <= div_step_r + 1'b1;
    end
  end

  // sequencing
  always_comb begin
    state_nxt = state_r;
    div_start = 1'b0;
    div_start_num = '0;
    div_start_den = '0;
    case (state_r)
      S_IDLE:
      if (i_seg_valid) begin
        state_nxt = S_DIV_C;
        div_start = 1'b1;
        div_start_num = NUM_W'(i_seg_tb_size) + TB_CRC_BITS;
        div_start_den = Z_DATA_BITS;
      end
      S_DIV_C:
      if (div_done) begin
        state_nxt = S_DIV_K;
        div_start = 1'b1;
        div_start_num = (b_r > Z_BITS) ? b_r + NUM_W'(div_ceil * 24) : b_r;
        div_start_den = (b_r > Z_BITS) ? DEN_W'(div_ceil) : DEN_W'(1);
      end
      S_DIV_K:
      if (div_done) begin
        state_nxt = S_DIV_E;
        div_start = 1'b1;
        div_start_num = NUM_W'(gp_r);
        div_start_den = DEN_W'(c_r);
      end
      S_DIV_E:  if (div_done) state_nxt = S_ROUND;
      S_ROUND:  state_nxt = S_MINUS;
      S_MINUS:  state_nxt = S_FILLER;
      S_FILLER: state_nxt = S_CHECK;
      S_CHECK:  state_nxt = S_RESP;
      S_RESP:   state_nxt = S_IDLE;
      default:  state_nxt = S_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) state_r <= S_IDLE;
    else state_r <= state_nxt;
  end

  // request capture
  always_ff @(posedge i_clk) begin
    if (state_r == S_IDLE && i_seg_valid) begin
      tb_size_r <= i_seg_tb_size;
      qm_r <= qm_of(i_seg_modulation);
      gp_r <= (GP_W'(i_seg_num_rb) << 7) + (GP_W'(i_seg_num_rb) << 4);
      b_r <= NUM_W'(i_seg_tb_size) + TB_CRC_BITS;
    end
  end

  // number of code blocks and b'
  always_ff @(posedge i_clk) begin
    if (state_r == S_DIV_C && div_done) begin
      c_r <= (b_r > Z_BITS) ? (C_W + 2)'(div_ceil) : (C_W + 2)'(1);
      b_prime_r <= div_start_num;
    end
  end

  // smallest size with c*k >= b'
  always_ff @(posedge i_clk) begin
    if (state_r == S_DIV_K && div_done) k_min_r <= K_W'(div_ceil);
  end

  // e per code block
  always_ff @(posedge i_clk) begin
    if (state_r == S_DIV_E && div_done) begin
      e_quo_r <= GP_W'(div_quo_r);
      gamma_r <= C_W'(div_rem_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == S_ROUND) begin
      k_plus_r <= round_to_size(k_min_r);
      k_plus_idx_r <= idx_of_k(round_to_size(k_min_r));
      e_small_r <= times_qm((GP_W + 1)'(e_quo_r), qm_r);
      e_large_r <= times_qm((GP_W + 1)'(e_quo_r) + (GP_W + 1)'(gamma_r != '0), qm_r);
    end
  end

  // k-, c- and the size step
  always_ff @(posedge i_clk) begin
    if (state_r == S_MINUS) begin
      c_k_plus_r <= PROD_W'(c_r) * PROD_W'(k_plus_r);
      if (c_r == (C_W + 2)'(1)) begin
        k_minus_r <= '0;
        k_minus_idx_r <= '0;
      end else begin
        k_minus_r <= k_of_idx(k_plus_idx_r - 1'b1);
        k_minus_idx_r <= k_plus_idx_r - 1'b1;
      end
      if (k_plus_idx_r < K_IDX_W'(60)) dk_shift_r <= 3'd3;
      else if (k_plus_idx_r < K_IDX_W'(92)) dk_shift_r <= 3'd4;
      else if (k_plus_idx_r < K_IDX_W'(124)) dk_shift_r <= 3'd5;
      else dk_shift_r <= 3'd6;
    end
  end

  assign excess = c_k_plus_r - PROD_W'(b_prime_r);

  always_ff @(posedge i_clk) begin
    if (state_r == S_FILLER) begin
      if (c_r == (C_W + 2)'(1)) begin
        c_minus_r <= '0;
        filler_r  <= K_W'(excess);
      end else begin
        c_minus_r <= C_W'(excess >> dk_shift_r);
        filler_r  <= K_W'(excess - ((excess >> dk_shift_r) << dk_shift_r));
      end
    end
  end

  // legality
  assign n_small = C_W'(c_r) - gamma_r;
  assign limit_plus = rep_limit(k_plus_r);
  assign limit_minus = rep_limit(k_minus_r);
  assign e_max_plus = (gamma_r != '0) ? e_large_r : e_small_r;
  assign e_max_minus = (c_minus_r > n_small) ? e_large_r : e_small_r;

  always_ff @(posedge i_clk) begin
    if (state_r == S_CHECK) begin
      legal_r <= (tb_size_r >= TB_W'(8)) && (tb_size_r[2:0] == 3'b000) &&
          (c_r <= (C_W + 2)'(C_MAX)) && (LIMIT_W'(e_max_plus) <= limit_plus) &&
          ((c_minus_r == '0) || (LIMIT_W'(e_max_minus) <= limit_minus));
    end
  end

  // outputs
  assign o_seg_ready = state_r == S_IDLE;
  assign o_seg_rsp_valid = state_r == S_RESP;
  assign o_seg_legal = legal_r;
  assign o_seg.c = C_W'(c_r);
  assign o_seg.c_minus = c_minus_r;
  assign o_seg.k_plus = k_plus_r;
  assign o_seg.k_minus = k_minus_r;
  assign o_seg.k_plus_idx = k_plus_idx_r;
  assign o_seg.k_minus_idx = k_minus_idx_r;
  assign o_seg.filler = filler_r;
  assign o_seg.e_small = e_small_r;
  assign o_seg.e_large = e_large_r;
  assign o_seg.n_small = n_small;

`ifndef SYNTHESIS
  a_resp_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_seg_rsp_valid |=> !o_seg_rsp_valid);
  a_no_request_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_seg_ready |-> state_r != S_IDLE);
  a_legal_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_seg_rsp_valid && o_seg_legal |-> o_seg.c_minus < o_seg.c && o_seg.k_plus <= K_W'(K_MAX));
  a_num_rb_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_seg_valid && o_seg_ready |-> i_seg_num_rb <= RB_W'(RB_MAX));
  a_divisor_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r inside {S_DIV_C, S_DIV_K, S_DIV_E} |-> div_den_r != '0);
`endif

endmodule
