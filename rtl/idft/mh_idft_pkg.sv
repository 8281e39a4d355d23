package mh_idft_pkg;

  localparam int IDFT_STAGES = 6;
  localparam int IDFT_N_MAX = 1200;
  localparam int IDFT_ADDR_W = 11;
  localparam int IDFT_DATA_W = 21;
  localparam int IDFT_GUARD = 3;
  localparam int IDFT_RADIX_MAX = 5;
  localparam int IDFT_PHASE_W = 32;
  localparam int IDFT_COEF_W = 16;
  localparam int IDFT_COEF_FRAC = 14;

  // Stage buffer: a ring of two single-port banks with half of every symbol in each. A bank
  // fills its 2,048-word macros, so that the ring holds a symbol being read, IDFT_DELAY cycles
  // of later symbols and a largest symbol being written.
  localparam int IDFT_BANK_WORDS = 2048;
  localparam logic [IDFT_ADDR_W-1:0] IDFT_BANK_MASK = 11'h061;
  localparam int IDFT_DELAY = IDFT_N_MAX;
  localparam int IDFT_TIME_W = 11;
  // A symbol of full length is written over at least 12 cycles, so at most IDFT_DELAY / 12
  // symbols arrive within IDFT_DELAY cycles. One more entry lets the oldest leave in the cycle
  // in which the next one arrives.
  localparam int IDFT_STAMP_DEPTH = IDFT_DELAY / 12 + 1;
  localparam int IDFT_QUEUE_DEPTH = 13;
  // largest write queue backlog for any traffic, from the bank balance of the address orders
  localparam int IDFT_QUEUE_BOUND = 12;
  localparam int IDFT_DESC_DEPTH = 128;

  typedef struct packed {
    logic [2:0] radix;
    logic [IDFT_ADDR_W-1:0] span;
    logic [IDFT_ADDR_W-1:0] stride;
    logic [IDFT_PHASE_W-1:0] step;
    logic signed [11:0] delta;
  } idft_stage_cfg_t;

  typedef struct packed {
    logic [IDFT_ADDR_W-1:0] size;
    logic [15:0] gain;
    idft_stage_cfg_t [IDFT_STAGES-1:0] stage;
  } idft_plan_t;

  typedef struct packed {
    logic signed [IDFT_COEF_W-1:0] c1;
    logic signed [IDFT_COEF_W-1:0] c2;
    logic signed [IDFT_COEF_W-1:0] s1;
    logic signed [IDFT_COEF_W-1:0] s2;
  } bfly_coef_t;

  typedef struct packed {
    logic signed [IDFT_DATA_W-1:0] re;
    logic signed [IDFT_DATA_W-1:0] im;
  } idft_cplx_t;

  // sample between stages, written into the next stage buffer at addr
  typedef struct packed {
    logic [IDFT_ADDR_W-1:0] addr;
    logic [6:0] num_rb;
    logic sym_last;
    idft_cplx_t data;
  } idft_wr_t;

endpackage
