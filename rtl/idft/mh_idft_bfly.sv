module mh_idft_bfly
  import mh_idft_pkg::*;
  import mh_idft_table_pkg::*;
#(
    // bit r set for every radix r that the instance is given
    parameter logic [IDFT_RADIX_MAX:1] RADICES = '1
) (
    input  logic             i_clk,
    input  logic             i_en,
    input  logic       [2:0] i_radix,
    input  logic       [2:0] i_index,
    input  idft_cplx_t       i_x0,
    input  idft_cplx_t       i_x1,
    input  idft_cplx_t       i_x2,
    input  idft_cplx_t       i_x3,
    input  idft_cplx_t       i_x4,
    output idft_cplx_t       o_y
);

  localparam int D_W = IDFT_DATA_W;
  localparam int PRE_W = D_W + 1;
  localparam int PROD_W = PRE_W + IDFT_COEF_W;
  localparam int SUM_W = PROD_W + 3;

  typedef struct packed {
    logic signed [PRE_W-1:0] re;
    logic signed [PRE_W-1:0] im;
  } pre_t;

  // pairs (1, r-1) and (2, r-2) as sums and differences
  pre_t x0;
  pre_t a1;
  pre_t b1;
  pre_t a2;
  pre_t b2;

  function automatic pre_t widen(input idft_cplx_t x);
    pre_t w;
    w.re = PRE_W'(x.re);
    w.im = PRE_W'(x.im);
    return w;
  endfunction

  function automatic pre_t add(input idft_cplx_t x, input idft_cplx_t y);
    pre_t w;
    w.re = PRE_W'(x.re) + PRE_W'(y.re);
    w.im = PRE_W'(x.im) + PRE_W'(y.im);
    return w;
  endfunction

  function automatic pre_t sub(input idft_cplx_t x, input idft_cplx_t y);
    pre_t w;
    w.re = PRE_W'(x.re) - PRE_W'(y.re);
    w.im = PRE_W'(x.im) - PRE_W'(y.im);
    return w;
  endfunction

  always_comb begin
    x0 = widen(i_x0);
    a1 = '0;
    b1 = '0;
    a2 = '0;
    b2 = '0;
    case (i_radix)
      3'd2: a1 = widen(i_x1);
      3'd3: begin
        a1 = add(i_x1, i_x2);
        b1 = sub(i_x1, i_x2);
      end
      3'd4: begin
        a1 = add(i_x1, i_x3);
        b1 = sub(i_x1, i_x3);
        a2 = widen(i_x2);
      end
      3'd5: begin
        a1 = add(i_x1, i_x4);
        b1 = sub(i_x1, i_x4);
        a2 = add(i_x2, i_x3);
        b2 = sub(i_x2, i_x3);
      end
      default: ;
    endcase
  end

  // stage 0: pairs and coefficients
  pre_t x0_r;
  pre_t a1_r;
  pre_t b1_r;
  pre_t a2_r;
  pre_t b2_r;
  bfly_coef_t coef_r;
  logic halve0_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      x0_r <= x0;
      a1_r <= a1;
      b1_r <= b1;
      a2_r <= a2;
      b2_r <= b2;
      coef_r <= bfly_coef(i_radix, i_index);
      halve0_r <= (i_radix != 3'd1);
    end
  end

  // A product whose coefficient is 0, +-1 or +-1/2 for every radix of the instance is formed
  // by shifts, which gives the same value as the multiplier.
  localparam int UNIT = 1 << IDFT_COEF_FRAC;

  function automatic logic coef_simple(input int which);
    bfly_coef_t c;
    int v;
    logic simple;
    simple = 1'b1;
    for (int r = 1; r <= IDFT_RADIX_MAX; r++) begin
      for (int k = 0; k < r; k++) begin
        if (RADICES[r]) begin
          c = bfly_coef(3'(r), 3'(k));
          case (which)
            0: v = int'(c.c1);
            1: v = int'(c.c2);
            2: v = int'(c.s1);
            default: v = int'(c.s2);
          endcase
          if (!(v inside {0, UNIT, -UNIT, UNIT / 2, -UNIT / 2})) simple = 1'b0;
        end
      end
    end
    return simple;
  endfunction

  localparam logic C1_SIMPLE = coef_simple(0);
  localparam logic C2_SIMPLE = coef_simple(1);
  localparam logic S1_SIMPLE = coef_simple(2);
  localparam logic S2_SIMPLE = coef_simple(3);

  function automatic logic signed [PROD_W-1:0] scale(
      input logic signed [PRE_W-1:0] x, input logic signed [IDFT_COEF_W-1:0] c, input logic simple);
    logic signed [PROD_W-1:0] w;
    w = PROD_W'(x);
    if (!simple) return w * PROD_W'(c);
    case (int'(c))
      UNIT: return w <<< IDFT_COEF_FRAC;
      -UNIT: return -(w <<< IDFT_COEF_FRAC);
      UNIT / 2: return w <<< (IDFT_COEF_FRAC - 1);
      -UNIT / 2: return -(w <<< (IDFT_COEF_FRAC - 1));
      default: return '0;
    endcase
  endfunction

  // stage 1: products
  logic signed [PROD_W-1:0] x0_re1_r;
  logic signed [PROD_W-1:0] x0_im1_r;
  logic signed [PROD_W-1:0] c1_re1_r;
  logic signed [PROD_W-1:0] c1_im1_r;
  logic signed [PROD_W-1:0] c2_re1_r;
  logic signed [PROD_W-1:0] c2_im1_r;
  logic signed [PROD_W-1:0] s1_re1_r;
  logic signed [PROD_W-1:0] s1_im1_r;
  logic signed [PROD_W-1:0] s2_re1_r;
  logic signed [PROD_W-1:0] s2_im1_r;
  logic halve1_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      x0_re1_r <= PROD_W'(x0_r.re) <<< IDFT_COEF_FRAC;
      x0_im1_r <= PROD_W'(x0_r.im) <<< IDFT_COEF_FRAC;
      c1_re1_r <= scale(a1_r.re, coef_r.c1, C1_SIMPLE);
      c1_im1_r <= scale(a1_r.im, coef_r.c1, C1_SIMPLE);
      c2_re1_r <= scale(a2_r.re, coef_r.c2, C2_SIMPLE);
      c2_im1_r <= scale(a2_r.im, coef_r.c2, C2_SIMPLE);
      s1_re1_r <= scale(b1_r.re, coef_r.s1, S1_SIMPLE);
      s1_im1_r <= scale(b1_r.im, coef_r.s1, S1_SIMPLE);
      s2_re1_r <= scale(b2_r.re, coef_r.s2, S2_SIMPLE);
      s2_im1_r <= scale(b2_r.im, coef_r.s2, S2_SIMPLE);
      halve1_r <= halve0_r;
    end
  end

  // stage 2: partial sums, y = x0 + c1*a1 + c2*a2 + j*(s1*b1 + s2*b2)
  logic signed [SUM_W-1:0] re_p2_r;
  logic signed [SUM_W-1:0] re_q2_r;
  logic signed [SUM_W-1:0] re_t2_r;
  logic signed [SUM_W-1:0] im_p2_r;
  logic signed [SUM_W-1:0] im_q2_r;
  logic signed [SUM_W-1:0] im_t2_r;
  logic halve2_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      re_p2_r  <= SUM_W'(x0_re1_r) + SUM_W'(c1_re1_r);
      re_q2_r  <= SUM_W'(c2_re1_r) - SUM_W'(s1_im1_r);
      re_t2_r  <= SUM_W'(s2_im1_r);
      im_p2_r  <= SUM_W'(x0_im1_r) + SUM_W'(c1_im1_r);
      im_q2_r  <= SUM_W'(c2_im1_r) + SUM_W'(s1_re1_r);
      im_t2_r  <= SUM_W'(s2_re1_r);
      halve2_r <= halve1_r;
    end
  end

  // stage 3: total with rounding, halved for every radix above one
  logic signed [SUM_W-1:0] round2;
  logic signed [SUM_W-1:0] re_sum3_r;
  logic signed [SUM_W-1:0] im_sum3_r;
  logic halve3_r;

  assign round2 = halve2_r ? (SUM_W'(1) <<< IDFT_COEF_FRAC) : (SUM_W'(1) <<< (IDFT_COEF_FRAC - 1));

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      re_sum3_r <= re_p2_r + re_q2_r - re_t2_r + round2;
      im_sum3_r <= im_p2_r + im_q2_r + im_t2_r + round2;
      halve3_r  <= halve2_r;
    end
  end

  // stage 4: scale and saturate
  function automatic logic signed [D_W-1:0] saturate(input logic signed [SUM_W-1:0] v);
    localparam logic signed [SUM_W-1:0] HI = SUM_W'((1 <<< (D_W - 1)) - 1);
    localparam logic signed [SUM_W-1:0] LO = -SUM_W'(1 <<< (D_W - 1));
    if (v > HI) return D_W'(HI);
    if (v < LO) return D_W'(LO);
    return D_W'(v);
  endfunction

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      if (halve3_r) begin
        o_y.re <= saturate(re_sum3_r >>> (IDFT_COEF_FRAC + 1));
        o_y.im <= saturate(im_sum3_r >>> (IDFT_COEF_FRAC + 1));
      end else begin
        o_y.re <= saturate(re_sum3_r >>> IDFT_COEF_FRAC);
        o_y.im <= saturate(im_sum3_r >>> IDFT_COEF_FRAC);
      end
    end
  end

endmodule
