package mh_tdec_pkg;

  import mh_pkg::*;

  // trellis and metric widths
  localparam int N_STATES = 8;
  localparam int SM_W = 12;
  localparam int EXT_W = 8;
  localparam int EXT_MAX = 127;
  localparam int SUM_W = 10;
  localparam int SCALE_W = 4;
  localparam int SCALE_SHIFT = 3;
  localparam int WIN = 32;
  localparam int WIN_W = 5;
  localparam int N_WIN_MAX = K_MAX / WIN;
  localparam int WIN_IDX_W = $clog2(N_WIN_MAX);
  localparam int N_SLOTS_WBUF = 4;
  localparam int WBUF_SLOT_W = 2;
  localparam int HALF_W = 5;
  localparam int TAIL_STEPS = 3;
  localparam int N_TYPES = 2;

  // input memory words of four trellis steps
  localparam int IN_WORDS = (K_MAX + 4 + STEPS_PER_BEAT - 1) / STEPS_PER_BEAT;
  localparam int IN_ADDR_W = $clog2(IN_WORDS);
  localparam int SYS_W = STEPS_PER_BEAT * LLR_W;
  localparam int PAR_W = STEPS_PER_BEAT * 2 * LLR_W;

  // hard decision store, 16 bits per read word
  localparam int HARD_BANKS = 16;
  localparam int HARD_WORDS = K_MAX / HARD_BANKS;
  localparam int HARD_ADDR_W = $clog2(HARD_WORDS);

  localparam logic signed [SM_W-1:0] SM_NEG = -SM_W'(512);
  localparam logic signed [LLR_W-1:0] LLR_STRONG_ZERO = LLR_W'(LLR_MAX);

  typedef logic signed [SM_W-1:0] sm_t;
  typedef sm_t [N_STATES-1:0] sm_vec_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [LLR_W-1:0] llr_t;
  typedef logic signed [EXT_W-1:0] ext_t;

  // half-iteration attributes carried with each step
  typedef struct packed {
    logic interleaved;
    logic first_iter;
    logic parity;
  } half_info_t;

  // one trellis step into a siso engine
  typedef struct packed {
    sum_t sys_apriori;
    llr_t parity;
    logic [K_W-1:0] addr;
    logic [WIN_IDX_W-1:0] win;
    logic [WIN_W-1:0] pos;
    logic first;
    logic win_last;
    logic half_last;
    half_info_t half;
  } step_t;

  // one extrinsic and hard decision write from a siso engine
  typedef struct packed {
    logic [K_W-1:0] addr;
    ext_t ext;
    logic hard;
    logic half_last;
    half_info_t half;
  } wr_t;

  // encoder output for input u in state {s1, s2, s3}
  function automatic logic enc_parity(input logic [2:0] state, input logic u);
    logic fb;
    fb = u ^ state[1] ^ state[0];
    return fb ^ state[2] ^ state[0];
  endfunction

  function automatic logic [2:0] enc_next(input logic [2:0] state, input logic u);
    logic fb;
    fb = u ^ state[1] ^ state[0];
    return {fb, state[2], state[1]};
  endfunction

  // branch metric up to a per-step constant
  function automatic sm_t gamma(input sum_t sys_apriori, input llr_t parity, input logic u,
                                input logic p);
    sm_t value;
    value = '0;
    if (!u) value = value + SM_W'(sys_apriori);
    if (!p) value = value + SM_W'(parity);
    return value;
  endfunction

  // modulo compare of normalized metrics
  function automatic sm_t sm_max(input sm_t a, input sm_t b);
    sm_t diff;
    diff = a - b;
    return diff[SM_W-1] ? b : a;
  endfunction

  function automatic sm_vec_t acs_forward(input sm_vec_t alpha, input sum_t sys_apriori,
                                          input llr_t parity);
    sm_vec_t next;
    for (int n = 0; n < N_STATES; n++) begin
      sm_t cand[2];
      for (int s3 = 0; s3 < 2; s3++) begin
        logic [2:0] prev;
        logic u;
        logic p;
        prev = {n[1], n[0], s3[0]};
        u = n[2] ^ n[0] ^ s3[0];
        p = n[2] ^ n[1] ^ s3[0];
        cand[s3] = alpha[prev] + gamma(sys_apriori, parity, u, p);
      end
      next[n] = sm_max(cand[0], cand[1]);
    end
    return next;
  endfunction

  function automatic sm_vec_t acs_backward(input sm_vec_t beta, input sum_t sys_apriori,
                                           input llr_t parity);
    sm_vec_t next;
    for (int s = 0; s < N_STATES; s++) begin
      sm_t cand[2];
      for (int u = 0; u < 2; u++) begin
        cand[u] = beta[enc_next(3'(s), u[0])] +
            gamma(sys_apriori, parity, u[0], enc_parity(3'(s), u[0]));
      end
      next[s] = sm_max(cand[0], cand[1]);
    end
    return next;
  endfunction

  // termination step, the input bit is the feedback that clears the register
  function automatic sm_vec_t tail_backward(input sm_vec_t beta, input llr_t sys,
                                            input llr_t parity);
    sm_vec_t next;
    for (int s = 0; s < N_STATES; s++) begin
      logic [2:0] state;
      logic u;
      logic z;
      sm_t g;
      state = 3'(s);
      u = state[1] ^ state[0];
      z = state[2] ^ state[0];
      g = '0;
      if (!u) g = g + SM_W'(sys);
      if (!z) g = g + SM_W'(parity);
      next[s] = beta[{1'b0, state[2], state[1]}] + g;
    end
    return next;
  endfunction

  function automatic sm_vec_t sm_start();
    sm_vec_t value;
    for (int s = 0; s < N_STATES; s++) value[s] = (s == 0) ? '0 : SM_NEG;
    return value;
  endfunction

endpackage
