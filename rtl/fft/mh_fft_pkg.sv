package mh_fft_pkg;

  import mh_pkg::*;

  localparam int LOG2_N = 11;
  localparam int N_PAIRS = 5;
  localparam int DATA_W = 20;
  localparam int OUT_FRAC = 2;
  localparam int IN_FRAC = 2 + OUT_FRAC;
  localparam int TW_W = 16;
  localparam int TW_FRAC = 14;
  localparam int BIN_OFFSET = 600;

  typedef struct packed {
    logic signed [DATA_W-1:0] re;
    logic signed [DATA_W-1:0] im;
  } cplx_t;

  // symbol tags carried beside the pipeline
  typedef struct packed {
    logic [CAR_W-1:0] carrier;
    logic [SF_W-1:0] subframe;
    logic [SYM_W-1:0] symbol;
    logic bad;
  } fft_tag_t;

  // halve with round half to even, saturating to DATA_W bits
  function automatic logic signed [DATA_W-1:0] half_sat(input logic signed [DATA_W+1:0] value);
    logic signed [DATA_W+1:0] rounded;
    logic signed [DATA_W+1:0] carry;
    carry = '0;
    carry[0] = value[0] && value[1];
    rounded = (value >>> 1) + carry;
    if (rounded > (DATA_W + 2)'(2 ** (DATA_W - 1) - 1)) return {1'b0, {(DATA_W - 1) {1'b1}}};
    if (rounded < -(DATA_W + 2)'(2 ** (DATA_W - 1))) return {1'b1, {(DATA_W - 1) {1'b0}}};
    return rounded[DATA_W-1:0];
  endfunction

  function automatic logic signed [DATA_W-1:0] neg_sat(input logic signed [DATA_W-1:0] value);
    if (value == {1'b1, {(DATA_W - 1) {1'b0}}}) return {1'b0, {(DATA_W - 1) {1'b1}}};
    return -value;
  endfunction

  function automatic logic [LOG2_N-1:0] bit_reverse(input logic [LOG2_N-1:0] value);
    logic [LOG2_N-1:0] result;
    for (int i = 0; i < LOG2_N; i++) result[i] = value[LOG2_N-1-i];
    return result;
  endfunction

endpackage
