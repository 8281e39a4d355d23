package mh_ingress_pkg;

  import mh_pkg::*;

  localparam int SF_SAMPLES = 30720;
  localparam int COUNT_W = 15;
  localparam int RING_SAMPLES = 4096;
  localparam int PTR_W = 13;
  localparam int WORD_ADDR_W = 11;
  localparam int DATA_OFFSET_W = 11;
  localparam int WORDS_PER_SYMBOL = FFT_SIZE / 2;
  localparam int WORD_IDX_W = 10;
  localparam int CP_W = 9;
  localparam int PHASE_W = 32;
  localparam int NCO_INDEX_W = 12;
  localparam int NCO_FRAC = 14;
  localparam int COS_W = 16;
  localparam int LAST_SYMBOL = N_SYMBOLS - 1;

  typedef logic [2*SAMPLE_W-1:0] sample_t;

  // complete symbol waiting in a lane ring
  typedef struct packed {
    logic [SF_W-1:0] subframe;
    logic [SYM_W-1:0] symbol;
    logic bad;
    logic slot;
    logic [PHASE_W-1:0] phase;
    logic [PHASE_W-1:0] freq;
  } ring_sym_t;

  // one sample on its way to the derotator
  typedef struct packed {
    logic [CAR_W-1:0] carrier;
    logic [SF_W-1:0] subframe;
    logic [SYM_W-1:0] symbol;
    logic bad;
    logic first;
    logic last;
    logic [PHASE_W-1:0] phase;
    sample_t data;
  } raw_smp_t;

endpackage
