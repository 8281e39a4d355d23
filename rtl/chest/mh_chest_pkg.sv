package mh_chest_pkg;

  import mh_pkg::*;

  // re store geometry
  localparam int SYMBOL_SLOTS = 28;
  localparam int SYMBOL_SLOT_W = 5;
  localparam int RE_PER_WORD = 4;
  localparam int WORDS_PER_SLOT = N_USED / RE_PER_WORD;
  localparam int WORD_IDX_W = 9;
  localparam int STORE_DEPTH = SYMBOL_SLOTS * WORDS_PER_SLOT;
  localparam int STORE_ADDR_W = $clog2(STORE_DEPTH);
  localparam int LANE_W = 2 * RE_W;
  localparam int WORD_W = RE_PER_WORD * LANE_W;
  localparam int N_READERS = 2;
  localparam int READ_EST = 0;
  localparam int READ_DATA = 1;

  // channel buffer, one memory per bank and reference symbol
  localparam int CB_W = 2 * H_W;
  localparam int CB_ADDR_W = SC_W;
  localparam int N_BANKS = 2;

  // one received element on its way out of a reader
  typedef struct packed {
    logic [SYM_W-1:0] ordinal;
    logic [SC_W-1:0] index;
    logic first;
    logic last;
    logic last_job;
    logic signed [RE_W-1:0] y_re;
    logic signed [RE_W-1:0] y_im;
  } chest_y_t;

  // air symbol of a data-symbol ordinal, or of reference ordinal 0 and 1
  function automatic logic [SYM_W-1:0] air_symbol(input logic [SYM_W-1:0] ordinal,
                                                  input logic reference);
    logic [SYM_W-1:0] symbol;
    if (reference) symbol = ordinal[0] ? SYM_W'(10) : SYM_W'(3);
    else if (ordinal < SYM_W'(3)) symbol = ordinal;
    else if (ordinal < SYM_W'(9)) symbol = ordinal + SYM_W'(1);
    else symbol = ordinal + SYM_W'(2);
    return symbol;
  endfunction

  // first word of a symbol slot
  function automatic logic [STORE_ADDR_W-1:0] slot_base(input logic [SYMBOL_SLOT_W-1:0] slot);
    return STORE_ADDR_W'(slot) * STORE_ADDR_W'(WORDS_PER_SLOT);
  endfunction

endpackage
