package mh_tdec_pkg;

  import mh_pkg::*;

  // trellis and metric widths
  localparam int N_STATES = 8;
  localparam int SM_W = 12;
  localparam int EXT_W = 8;
  localparam int EXT_MAX = 127;
  localparam int SUM_W = 9;
  localparam int SCALE_W = 4;
  localparam int SCALE_SHIFT = 3;
  localparam int WIN = 32;
  localparam int WIN_W = 5;
  // window index and count, up to the 192 windows of a single engine
  localparam int WIN_IDX_W = 8;
  localparam int HALF_W = 5;
  localparam int N_TYPES = 2;
  localparam int N_SLOTS = 3;
  localparam int SEQ_W = 8;

  // engines, banks and offsets
  localparam int LANE_W = 4;
  localparam int N_LANES_MAX = 16;
  localparam int OFF_W = 13;
  localparam int M_MIN = 32;

  // input memory words of four trellis steps
  localparam int SYS_W = STEPS_PER_BEAT * LLR_W;
  localparam int PAR_W = STEPS_PER_BEAT * 2 * LLR_W;
  localparam int IN_W = SYS_W + PAR_W;

  localparam logic signed [SM_W-1:0] SM_NEG = -SM_W'(512);
  localparam logic signed [LLR_W-1:0] LLR_STRONG_ZERO = LLR_W'(LLR_MAX);

  typedef logic signed [SM_W-1:0] sm_t;
  typedef sm_t [N_STATES-1:0] sm_vec_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [LLR_W-1:0] llr_t;
  typedef logic signed [EXT_W-1:0] ext_t;

  // input memory word, systematic and both parity values of four steps
  typedef struct packed {
    llr_t [STEPS_PER_BEAT-1:0] sys;
    llr_t [STEPS_PER_BEAT-1:0][1:0] par;
  } in_word_t;

  // one step of a lane, a-priori sum and parity
  typedef struct packed {
    sum_t s;
    llr_t p;
  } step_t;

  // qpp address in bank and offset form, pi = bank * M + offset
  typedef struct packed {
    logic [OFF_W-1:0] off;
    logic [N_LANES_MAX-1:0][LANE_W-1:0] bank;
  } qpp_addr_t;

  // window-top seed of the descending recursion, pi(top) and g(top - 1)
  typedef struct packed {
    qpp_addr_t pi;
    qpp_addr_t g;
  } qpp_seed_t;

  // block geometry and settings, fixed for the decode of one block
  typedef struct packed {
    logic [K_W-1:0] k;
    logic [OFF_W-1:0] m;
    logic [LANE_W:0] p;
    logic [LANE_W-1:0] p_mask;
    logic [WIN_IDX_W-1:0] n_win;
    logic [HALF_W-1:0] last_half;
    logic early_stop;
    logic [SCALE_W-1:0] scale;
    logic nonzero;
  } geom_t;

  // reader step, at the memory read
  typedef struct packed {
    logic valid;
    logic interleaved;
    logic use_ext;
    logic first_iter;
    logic [OFF_W-1:0] t;
    qpp_addr_t addr;
    logic top;
    logic bottom;
    logic [1:0] slot;
    logic [WIN_W-1:0] pos;
    logic pro;
    logic train;
    logic seg;
  } rd_ctl_t;

  // forward step, at the window buffer read
  typedef struct packed {
    logic valid;
    logic [1:0] slot;
    logic [WIN_W-1:0] pos;
    logic first;
    logic pro_first;
    logic handoff;
    logic interleaved;
    logic first_iter;
  } fw_ctl_t;

  // backward step, at the forward metric read
  typedef struct packed {
    logic valid;
    logic [1:0] slot;
    logic [WIN_W-1:0] pos;
    logic first;
    logic bottom;
    logic seg;
    logic [1:0] trained_slot;
    logic [WIN_IDX_W-1:0] win;
    logic interleaved;
    logic first_iter;
  } bw_ctl_t;

  // extrinsic and decision write of one step of all lanes
  typedef struct packed {
    logic valid;
    qpp_addr_t addr;
    logic [1:0] dbuf;
    logic parity;
    logic [HALF_W-1:0] half;
    logic half_last;
  } wr_ctl_t;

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

  function automatic sm_t gamma(input sum_t s, input llr_t parity, input logic u, input logic p);
    sm_t value;
    value = '0;
    if (!u) value = value + SM_W'(s);
    if (!p) value = value + SM_W'(parity);
    return value;
  endfunction

  // modulo compare of metrics
  function automatic sm_t sm_max(input sm_t a, input sm_t b);
    sm_t diff;
    diff = a - b;
    return diff[SM_W-1] ? b : a;
  endfunction

  function automatic sm_vec_t acs_forward(input sm_vec_t alpha, input sum_t s, input llr_t parity);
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
        cand[s3] = alpha[prev] + gamma(s, parity, u, p);
      end
      next[n] = sm_max(cand[0], cand[1]);
    end
    return next;
  endfunction

  function automatic sm_vec_t acs_backward(input sm_vec_t beta, input sum_t s, input llr_t parity);
    sm_vec_t next;
    for (int m = 0; m < N_STATES; m++) begin
      sm_t cand[2];
      for (int u = 0; u < 2; u++) begin
        cand[u] = beta[enc_next(3'(m), u[0])] + gamma(s, parity, u[0], enc_parity(3'(m), u[0]));
      end
      next[m] = sm_max(cand[0], cand[1]);
    end
    return next;
  endfunction

  // termination step, the input bit is the feedback that clears the register
  function automatic sm_vec_t tail_backward(input sm_vec_t beta, input llr_t sys,
                                            input llr_t parity);
    sm_vec_t next;
    for (int m = 0; m < N_STATES; m++) begin
      logic [2:0] state;
      logic u;
      logic z;
      sm_t g;
      state = 3'(m);
      u = state[1] ^ state[0];
      z = state[2] ^ state[0];
      g = '0;
      if (!u) g = g + SM_W'(sys);
      if (!z) g = g + SM_W'(parity);
      next[m] = beta[{1'b0, state[2], state[1]}] + g;
    end
    return next;
  endfunction

  // engines of a block, the largest power of two up to the build's count that divides K and
  // leaves at least 32 steps per engine
  function automatic logic [2:0] lanes_log2(input logic [K_W-1:0] k, input int n_engines);
    logic [2:0] best;
    best = '0;
    for (int l = 1; l <= 4; l++) begin
      if ((1 << l) <= n_engines && (k & K_W'((1 << l) - 1)) == '0 && (k >> l) >= K_W'(M_MIN))
        best = 3'(l);
    end
    return best;
  endfunction

  function automatic sm_vec_t sm_known();
    sm_vec_t value;
    for (int m = 0; m < N_STATES; m++) value[m] = (m == 0) ? '0 : SM_NEG;
    return value;
  endfunction

endpackage
