module mh_chest_zc
  import mh_pkg::*;
  import mh_chest_table_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic        [  RB_W-1:0] i_num_rb,
    input  logic        [  ZC_W-1:0] i_root,
    input  logic        [ NCS_W-1:0] i_cyclic_shift,
    input  logic                     i_valid,
    input  logic                     i_first,
    output logic                     o_valid,
    output logic signed [SINE_W-1:0] o_re,
    output logic signed [SINE_W-1:0] o_im
);

  localparam int STAGES = 6;
  localparam int PHASE_W = 16;
  localparam int ANGLE_W = 12;
  localparam int QUARTER_W = ANGLE_W - 2;
  localparam int PROD_W = 26;
  localparam int CS_W = 4;
  localparam int N_CS = 12;

  logic [STAGES-1:0] valid_r;
  logic [ZC_W-1:0] prime_r;
  logic [ZC_INV_W-1:0] inverse_r;

  // sequence state: phase index p, first difference d, position m, cyclic shift index k
  logic [ZC_W-1:0] p_r;
  logic [ZC_W-1:0] d_r;
  logic [ZC_W-1:0] m_r;
  logic [CS_W-1:0] k_r;
  logic [ZC_W-1:0] p_cur;
  logic [ZC_W-1:0] d_cur;
  logic [ZC_W-1:0] m_cur;
  logic [CS_W-1:0] k_cur;
  logic [ZC_W-1:0] p_nxt;
  logic [ZC_W-1:0] d_nxt;
  logic [ZC_W-1:0] m_nxt;
  logic [CS_W-1:0] k_nxt;
  logic [CS_W:0] k_sum;

  logic [ZC_W-1:0] p_s1_r;
  logic [CS_W-1:0] k_s1_r;
  logic [PROD_W-1:0] product_s2_r;
  logic [CS_W-1:0] k_s2_r;
  logic [PHASE_W-1:0] zc_phase_s3_r;
  logic [PHASE_W-1:0] cs_phase_s3_r;
  logic [ANGLE_W-1:0] angle_s4_r;
  logic [SINE_W-1:0] sine_s5_r;
  logic [SINE_W-1:0] cosine_s5_r;
  logic [1:0] quadrant_s5_r;
  // the product beyond bit 25 is whole turns, and the angle drops its rounded-off bits
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PHASE_W-1:0] angle_full;
  logic [ZC_W+ZC_INV_W-1:0] product;
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [ZC_W-1:0] add_mod(input logic [ZC_W-1:0] a, input logic [ZC_W-1:0] b,
                                              input logic [ZC_W-1:0] modulus);
    logic [ZC_W:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return (sum >= {1'b0, modulus}) ? ZC_W'(sum - {1'b0, modulus}) : ZC_W'(sum);
  endfunction

  // per-allocation constants
  always_ff @(posedge i_clk) begin
    prime_r   <= zc_prime(i_num_rb);
    inverse_r <= zc_inverse(i_num_rb);
  end

  // p(m+1) = p(m) + d(m), d(m+1) = d(m) + q, both mod N_ZC; m wraps at N_ZC
  always_comb begin
    p_cur = i_first ? '0 : p_r;
    d_cur = i_first ? i_root : d_r;
    m_cur = i_first ? '0 : m_r;
    k_cur = i_first ? '0 : k_r;
    if (m_cur == prime_r - 1'b1) begin
      p_nxt = '0;
      d_nxt = i_root;
      m_nxt = '0;
    end else begin
      p_nxt = add_mod(p_cur, d_cur, prime_r);
      d_nxt = add_mod(d_cur, i_root, prime_r);
      m_nxt = m_cur + 1'b1;
    end
    k_sum = {1'b0, k_cur} + {1'b0, i_cyclic_shift};
    k_nxt = (k_sum >= (CS_W + 1)'(N_CS)) ? CS_W'(k_sum - (CS_W + 1)'(N_CS)) : CS_W'(k_sum);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p_r <= '0;
      d_r <= '0;
      m_r <= '0;
      k_r <= '0;
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
      if (i_valid) begin
        p_r <= p_nxt;
        d_r <= d_nxt;
        m_r <= m_nxt;
        k_r <= k_nxt;
      end
    end
  end

  // phase in turns: cyclic shift minus p/N_ZC
  assign product = p_s1_r * inverse_r;
  assign angle_full = cs_phase_s3_r - zc_phase_s3_r + PHASE_W'(2 ** (PHASE_W - ANGLE_W - 1));

  always_ff @(posedge i_clk) begin
    p_s1_r <= p_cur;
    k_s1_r <= k_cur;

    product_s2_r <= product[PROD_W-1:0];
    k_s2_r <= k_s1_r;

    zc_phase_s3_r <= product_s2_r[PROD_W-1-:PHASE_W] + PHASE_W'(product_s2_r[PROD_W-PHASE_W-1]);
    cs_phase_s3_r <= cs_phase(k_s2_r);

    angle_s4_r <= angle_full[PHASE_W-1-:ANGLE_W];
  end

  // quarter-wave table
  always_ff @(posedge i_clk) begin
    sine_s5_r <= sine({1'b0, angle_s4_r[QUARTER_W-1:0]});
    cosine_s5_r <= sine(11'd1024 - {1'b0, angle_s4_r[QUARTER_W-1:0]});
    quadrant_s5_r <= angle_s4_r[ANGLE_W-1-:2];

    case (quadrant_s5_r)
      2'd0: begin
        o_re <= cosine_s5_r;
        o_im <= sine_s5_r;
      end
      2'd1: begin
        o_re <= -sine_s5_r;
        o_im <= cosine_s5_r;
      end
      2'd2: begin
        o_re <= -cosine_s5_r;
        o_im <= -sine_s5_r;
      end
      default: begin
        o_re <= sine_s5_r;
        o_im <= -cosine_s5_r;
      end
    endcase
  end

  assign o_valid = valid_r[STAGES-1];

`ifndef SYNTHESIS
  a_phase_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[0] |-> p_s1_r < prime_r);
  a_shift_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_cyclic_shift < NCS_W'(N_CS));
  a_root_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> i_root != '0 && i_root < prime_r);
`endif

endmodule
