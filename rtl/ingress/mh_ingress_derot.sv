module mh_ingress_derot
  import mh_pkg::*;
  import mh_ingress_pkg::*;
  import mh_ingress_nco_pkg::*;
  import mh_trig_pkg::*;
(
    input  logic     i_clk,
    input  logic     i_rst_n,
    input  logic     i_valid,
    input  raw_smp_t i_smp,
    output logic     o_valid,
    output smp_t     o_smp
);

  localparam int QUARTER_W = NCO_INDEX_W - 2;
  localparam int PROD_W = SAMPLE_W + COS_W;
  localparam int ACC_W = PROD_W + 1;
  localparam logic signed [ACC_W-1:0] ROUND = ACC_W'(2 ** (NCO_FRAC - 1));
  localparam logic signed [ACC_W-1:0] MAX_OUT = ACC_W'(2 ** (SAMPLE_W - 1) - 1);
  localparam logic signed [ACC_W-1:0] MIN_OUT = -ACC_W'(2 ** (SAMPLE_W - 1));

  typedef struct packed {
    logic [CAR_W-1:0] carrier;
    logic [SF_W-1:0] subframe;
    logic [SYM_W-1:0] symbol;
    logic bad;
    logic first;
    logic last;
  } meta_t;

  meta_t meta;
  logic [NCO_INDEX_W-1:0] index;

  logic valid_1_r;
  meta_t meta_1_r;
  sample_t data_1_r;
  logic [NCO_INDEX_W-1:0] index_1_r;

  logic [1:0] quadrant;
  logic [QUARTER_W-1:0] offset;
  logic signed [COS_W-1:0] cos_near;
  logic signed [COS_W-1:0] cos_far;
  cos_sin_t nco;

  logic valid_2_r;
  meta_t meta_2_r;
  logic signed [SAMPLE_W-1:0] re_2_r;
  logic signed [SAMPLE_W-1:0] im_2_r;
  logic signed [COS_W-1:0] cos_2_r;
  logic signed [COS_W-1:0] sin_2_r;

  logic valid_3_r;
  meta_t meta_3_r;
  logic signed [PROD_W-1:0] re_cos_r;
  logic signed [PROD_W-1:0] im_sin_r;
  logic signed [PROD_W-1:0] im_cos_r;
  logic signed [PROD_W-1:0] re_sin_r;

  logic signed [ACC_W-1:0] acc_re;
  logic signed [ACC_W-1:0] acc_im;
  logic valid_4_r;
  smp_t out_r;

  function automatic logic signed [SAMPLE_W-1:0] scale_sat(input logic signed [ACC_W-1:0] value);
    logic signed [ACC_W-1:0] rounded;
    rounded = (value + ROUND) >>> NCO_FRAC;
    if (rounded > MAX_OUT) return MAX_OUT[SAMPLE_W-1:0];
    if (rounded < MIN_OUT) return MIN_OUT[SAMPLE_W-1:0];
    return rounded[SAMPLE_W-1:0];
  endfunction

  assign meta.carrier = i_smp.carrier;
  assign meta.subframe = i_smp.subframe;
  assign meta.symbol = i_smp.symbol;
  assign meta.bad = i_smp.bad;
  assign meta.first = i_smp.first;
  assign meta.last = i_smp.last;

  // phase rounded to the 4,096-point circle
  assign index = i_smp.phase[PHASE_W-1-:NCO_INDEX_W] + NCO_INDEX_W'(i_smp.phase[PHASE_W-1-NCO_INDEX_W]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_1_r <= 1'b0;
      valid_2_r <= 1'b0;
      valid_3_r <= 1'b0;
      valid_4_r <= 1'b0;
    end else begin
      valid_1_r <= i_valid;
      valid_2_r <= valid_1_r;
      valid_3_r <= valid_2_r;
      valid_4_r <= valid_3_r;
    end
  end

  always_ff @(posedge i_clk) begin
    meta_1_r  <= meta;
    data_1_r  <= i_smp.data;
    index_1_r <= index;
  end

  // quarter-wave lookup, exp(-j*angle) = cos - j*sin
  assign quadrant = index_1_r[NCO_INDEX_W-1-:2];
  assign offset = index_1_r[QUARTER_W-1:0];
  assign cos_near = NCO_COS[(QUARTER_W+1)'(offset)];
  assign cos_far = NCO_COS[(QUARTER_W+1)'(2**QUARTER_W)-(QUARTER_W+1)'(offset)];

  assign nco = quadrant_map(quadrant, cos_near, cos_far);

  always_ff @(posedge i_clk) begin
    meta_2_r <= meta_1_r;
    re_2_r   <= data_1_r[SAMPLE_W-1:0];
    im_2_r   <= data_1_r[2*SAMPLE_W-1:SAMPLE_W];
    cos_2_r  <= nco.cos;
    sin_2_r  <= nco.sin;
  end

  // the shared multiplier, registered on both sides
  always_ff @(posedge i_clk) begin
    meta_3_r <= meta_2_r;
    re_cos_r <= re_2_r * cos_2_r;
    im_sin_r <= im_2_r * sin_2_r;
    im_cos_r <= im_2_r * cos_2_r;
    re_sin_r <= re_2_r * sin_2_r;
  end

  assign acc_re = ACC_W'(re_cos_r) + ACC_W'(im_sin_r);
  assign acc_im = ACC_W'(im_cos_r) - ACC_W'(re_sin_r);

  always_ff @(posedge i_clk) begin
    out_r.carrier <= meta_3_r.carrier;
    out_r.subframe <= meta_3_r.subframe;
    out_r.symbol <= meta_3_r.symbol;
    out_r.bad <= meta_3_r.bad;
    out_r.first <= meta_3_r.first;
    out_r.last <= meta_3_r.last;
    out_r.re <= scale_sat(acc_re);
    out_r.im <= scale_sat(acc_im);
  end

  assign o_valid = valid_4_r;
  assign o_smp   = out_r;

endmodule
