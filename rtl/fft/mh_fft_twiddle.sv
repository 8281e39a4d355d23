module mh_fft_twiddle
  import mh_fft_pkg::*;
  import mh_fft_twiddle_pkg::*;
  import mh_trig_pkg::*;
#(
    parameter int POINTS = 2048
) (
    input  logic  i_clk,
    input  logic  i_rst_n,
    input  logic  i_valid,
    input  cplx_t i_data,
    output logic  o_valid,
    output cplx_t o_data
);

  localparam int POS_W = $clog2(POINTS);
  localparam int M_W = POS_W - 2;
  localparam int ANGLE_SHIFT = LOG2_N - POS_W;
  localparam int PROD_W = DATA_W + TW_W;
  localparam int ACC_W = PROD_W + 1;
  localparam int QUARTER_W = LOG2_N - 2;
  localparam logic signed [ACC_W-1:0] ROUND = ACC_W'(2 ** (TW_FRAC - 1));
  localparam logic signed [ACC_W-1:0] MAX_OUT = ACC_W'(2 ** (DATA_W - 1) - 1);
  localparam logic signed [ACC_W-1:0] MIN_OUT = -ACC_W'(2 ** (DATA_W - 1));

  logic [POS_W-1:0] pos_r;
  logic [1:0] quarter;
  logic [POS_W-1:0] step;
  logic [POS_W-1:0] exponent;

  logic valid_1_r;
  cplx_t data_1_r;
  logic [LOG2_N-1:0] angle_1_r;

  logic [1:0] quadrant;
  logic [QUARTER_W-1:0] offset;
  logic signed [TW_W-1:0] cos_near;
  logic signed [TW_W-1:0] cos_far;
  cos_sin_t twiddle;

  logic valid_2_r;
  cplx_t data_2_r;
  logic signed [TW_W-1:0] cos_2_r;
  logic signed [TW_W-1:0] sin_2_r;

  logic valid_3_r;
  logic signed [PROD_W-1:0] re_cos_r;
  logic signed [PROD_W-1:0] im_sin_r;
  logic signed [PROD_W-1:0] im_cos_r;
  logic signed [PROD_W-1:0] re_sin_r;

  logic signed [ACC_W-1:0] acc_re;
  logic signed [ACC_W-1:0] acc_im;
  logic valid_4_r;
  cplx_t out_r;

  function automatic logic signed [DATA_W-1:0] scale_sat(input logic signed [ACC_W-1:0] value);
    logic signed [ACC_W-1:0] rounded;
    rounded = (value + ROUND) >>> TW_FRAC;
    if (rounded > MAX_OUT) return MAX_OUT[DATA_W-1:0];
    if (rounded < MIN_OUT) return MIN_OUT[DATA_W-1:0];
    return rounded[DATA_W-1:0];
  endfunction

  // exponent m*f(q) with f = 0, 2, 1, 3 over the four quarters
  assign quarter = pos_r[POS_W-1-:2];
  assign step = POS_W'(pos_r[M_W-1:0]);

  always_comb begin
    unique case (quarter)
      2'd0: exponent = '0;
      2'd1: exponent = step << 1;
      2'd2: exponent = step;
      default: exponent = step + (step << 1);
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pos_r <= '0;
      valid_1_r <= 1'b0;
      valid_2_r <= 1'b0;
      valid_3_r <= 1'b0;
      valid_4_r <= 1'b0;
    end else begin
      if (i_valid) pos_r <= pos_r + 1'b1;
      valid_1_r <= i_valid;
      valid_2_r <= valid_1_r;
      valid_3_r <= valid_2_r;
      valid_4_r <= valid_3_r;
    end
  end

  // angle on the 2,048-point circle
  always_ff @(posedge i_clk) begin
    data_1_r  <= i_data;
    angle_1_r <= LOG2_N'(exponent) << ANGLE_SHIFT;
  end

  // quarter-wave lookup, W = cos - j*sin
  assign quadrant = angle_1_r[LOG2_N-1-:2];
  assign offset   = angle_1_r[QUARTER_W-1:0];
  assign cos_near = TWIDDLE_COS[(QUARTER_W+1)'(offset)];
  assign cos_far  = TWIDDLE_COS[(QUARTER_W+1)'(2**QUARTER_W)-(QUARTER_W+1)'(offset)];

  assign twiddle  = quadrant_map(quadrant, cos_near, cos_far);

  always_ff @(posedge i_clk) begin
    data_2_r <= data_1_r;
    cos_2_r  <= twiddle.cos;
    sin_2_r  <= twiddle.sin;
  end

  // products
  always_ff @(posedge i_clk) begin
    re_cos_r <= data_2_r.re * cos_2_r;
    im_sin_r <= data_2_r.im * sin_2_r;
    im_cos_r <= data_2_r.im * cos_2_r;
    re_sin_r <= data_2_r.re * sin_2_r;
  end

  // (re + j*im)(cos - j*sin)
  assign acc_re = ACC_W'(re_cos_r) + ACC_W'(im_sin_r);
  assign acc_im = ACC_W'(im_cos_r) - ACC_W'(re_sin_r);

  always_ff @(posedge i_clk) begin
    out_r.re <= scale_sat(acc_re);
    out_r.im <= scale_sat(acc_im);
  end

  assign o_valid = valid_4_r;
  assign o_data  = out_r;

`ifndef SYNTHESIS
  a_exponent_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> 32'(exponent) < 32'(POINTS));
`endif

endmodule
