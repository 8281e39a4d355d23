module mh_tdec_setup
  import mh_pkg::*;
  import mh_tdec_pkg::*;
#(
    parameter int N_LANES = 16
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_blk_valid,
    // setup reads only the block size and its table index from the header
    /* verilator lint_off UNUSEDSIGNAL */
    input  cb_hdr_t                             i_blk_hdr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  llr_t      [STEPS_PER_BEAT-1:0][2:0] i_tail,
    output logic      [       K_IDX_W-1:0]      o_qpp_idx,
    input  qpp_t                                i_qpp,
    output logic                                o_valid,
    input  logic                                i_take,
    output logic      [         OFF_W-1:0]      o_m,
    output logic      [               2:0]      o_lanes_lg,
    output logic      [     WIN_IDX_W-1:0]      o_n_win,
    output qpp_addr_t                           o_pi0,
    output qpp_addr_t                           o_g0,
    output qpp_addr_t                           o_step,
    output sm_vec_t   [       N_TYPES-1:0]      o_tail_beta
);

  localparam int DIV_STEPS = LANE_W;
  localparam int STEP_W = $clog2(QPP_REDUCE_STEPS + 2);

  typedef enum logic [2:0] {
    S_IDLE,
    S_TABLE,
    S_REDUCE,
    S_DIVIDE,
    S_DONE
  } state_e;

  state_e              state_r;
  logic   [STEP_W-1:0] step_r;
  logic   [   K_W-1:0] k_r;
  logic   [ OFF_W-1:0] m_r;
  logic   [       2:0] lg_r;
  logic   [LANE_W-1:0] mask_r;
  logic   [   K_W-1:0] f1_r;
  logic   [   K_W-1:0] f2_r;
  logic   [   K_W-1:0] g_rest_r;
  logic   [   K_W-1:0] s_rest_r;
  logic   [LANE_W-1:0] g_quot_r;
  logic   [LANE_W-1:0] s_quot_r;

  function automatic logic [K_W-1:0] mod_k(input logic [K_W:0] x, input logic [K_W-1:0] k);
    return (x >= {1'b0, k}) ? K_W'(x - {1'b0, k}) : K_W'(x);
  endfunction

  // restoring division by M, one quotient bit per cycle; the quotient is below P <= 16
  logic [K_W+LANE_W-1:0] divisor;
  logic [    LANE_W-1:0] bit_pos;

  assign bit_pos = LANE_W'(DIV_STEPS - 1) - LANE_W'(step_r);
  assign divisor = (K_W + LANE_W)'(m_r) << bit_pos;

  // multiple of K for the entry reduction, K << 7 down to K
  logic [QPP_MULT_W-1:0] multiple_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= S_IDLE;
      step_r  <= '0;
    end else begin
      case (state_r)
        S_IDLE:  if (i_blk_valid) state_r <= S_TABLE;
        S_TABLE: begin
          step_r <= step_r + 1'b1;
          if (step_r == STEP_W'(1)) begin
            state_r <= S_REDUCE;
            step_r  <= '0;
          end
        end
        S_REDUCE: begin
          step_r <= step_r + 1'b1;
          if (step_r == STEP_W'(QPP_REDUCE_STEPS)) begin
            state_r <= S_DIVIDE;
            step_r  <= '0;
          end
        end
        S_DIVIDE: begin
          step_r <= step_r + 1'b1;
          if (step_r == STEP_W'(DIV_STEPS - 1)) state_r <= S_DONE;
        end
        S_DONE: begin
          if (i_take) begin
            state_r <= S_IDLE;
            step_r  <= '0;
          end
        end
        default: state_r <= S_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    case (state_r)
      S_IDLE: begin
        k_r <= i_blk_hdr.k;
        lg_r <= lanes_log2(i_blk_hdr.k, N_LANES);
        o_qpp_idx <= i_blk_hdr.k_idx;
      end
      S_TABLE: begin
        m_r <= OFF_W'(k_r >> lg_r);
        mask_r <= LANE_W'((1 << lg_r) - 1);
        f1_r <= i_qpp.f1;
        f2_r <= i_qpp.f2;
        multiple_r <= QPP_MULT_W'(k_r) << (QPP_REDUCE_STEPS - 1);
      end
      S_REDUCE: begin
        // f1 and f2 modulo K, then g(0) = f1 + f2 and the step 2*f2, both modulo K
        if (step_r < STEP_W'(QPP_REDUCE_STEPS)) begin
          f1_r <= qpp_reduce_step(f1_r, multiple_r);
          f2_r <= qpp_reduce_step(f2_r, multiple_r);
          multiple_r <= multiple_r >> 1;
        end else begin
          g_rest_r <= mod_k({1'b0, f1_r} + {1'b0, f2_r}, k_r);
          s_rest_r <= mod_k({f2_r, 1'b0}, k_r);
          g_quot_r <= '0;
          s_quot_r <= '0;
        end
      end
      S_DIVIDE: begin
        if ((K_W + LANE_W)'(g_rest_r) >= divisor) begin
          g_rest_r <= K_W'((K_W + LANE_W)'(g_rest_r) - divisor);
          g_quot_r[2'(bit_pos)] <= 1'b1;
        end
        if ((K_W + LANE_W)'(s_rest_r) >= divisor) begin
          s_rest_r <= K_W'((K_W + LANE_W)'(s_rest_r) - divisor);
          s_quot_r[2'(bit_pos)] <= 1'b1;
        end
      end
      default: ;
    endcase
  end

  // lane seeds, pi(jM) = M*((f1*j + f2*j^2*M) mod P) and g(jM) = g(0) + M*((2*f2*j) mod P)
  always_comb begin
    o_pi0 = '0;
    o_g0 = '0;
    o_step = '0;
    o_g0.off = OFF_W'(g_rest_r);
    o_step.off = OFF_W'(s_rest_r);
    for (int j = 0; j < N_LANES_MAX; j++) begin
      logic [LANE_W-1:0] jj;
      jj = LANE_W'(j * j);
      o_pi0.bank[j] = (f1_r[LANE_W-1:0] * LANE_W'(j) + f2_r[LANE_W-1:0] * jj * m_r[LANE_W-1:0]) &
          mask_r;
      o_g0.bank[j] = (g_quot_r + 2 * f2_r[LANE_W-1:0] * LANE_W'(j)) & mask_r;
      o_step.bank[j] = s_quot_r & mask_r;
    end
  end

  // tail metrics, steps K+2, K+1 and K, one per cycle; the second encoder's tail sits two
  // steps later
  sm_vec_t [N_TYPES-1:0] tail_beta_r;

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < N_TYPES; e++) begin
      if (state_r == S_TABLE) begin
        tail_beta_r[e] <= sm_known();
      end else if (state_r == S_DIVIDE) begin
        case (step_r)
          STEP_W'(0):
          tail_beta_r[e] <= tail_backward(tail_beta_r[e], i_tail[2*e+1][1], i_tail[2*e+1][2]);
          STEP_W'(1):
          tail_beta_r[e] <= tail_backward(tail_beta_r[e], i_tail[2*e][2], i_tail[2*e+1][0]);
          STEP_W'(2):
          tail_beta_r[e] <= tail_backward(tail_beta_r[e], i_tail[2*e][0], i_tail[2*e][1]);
          default: ;
        endcase
      end
    end
  end

  assign o_tail_beta = tail_beta_r;

  assign o_valid = (state_r == S_DONE);
  assign o_m = m_r;
  assign o_lanes_lg = lg_r;
  assign o_n_win = WIN_IDX_W'((m_r + OFF_W'(WIN - 1)) >> WIN_W);

`ifndef SYNTHESIS
  a_quotient_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == S_DONE |-> g_rest_r < K_W'(m_r) && s_rest_r < K_W'(m_r));
  a_take_when_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> state_r == S_DONE);
`endif

endmodule
