package mh_rrec_pkg;
  import mh_pkg::*;

  localparam int N_PLANES = 3;
  localparam int N_BANKS = 4;
  localparam int N_LANES = 2;
  localparam int N_COLS = 32;
  localparam int COL_W = 5;
  localparam int N_RV = 4;
  localparam int N_CB_COLS = 3 * N_COLS;
  localparam int RV_COL_W = 7;
  localparam int ROW_W = 8;
  localparam int ROWS_MAX = (K_MAX + 4 + N_COLS - 1) / N_COLS;
  localparam int GROUPS_PER_ROW = N_COLS / N_BANKS;
  localparam int BANK_DEPTH = ROWS_MAX * GROUPS_PER_ROW;
  localparam int BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int ENTRY_W = STAGE_W + 1;
  localparam int N_STAGE_SLOTS = 2;
  localparam int STAGE_SLOT_W = $clog2(N_STAGE_SLOTS + 1);
  localparam int GRP_W = $clog2(GROUPS_PER_ROW);

  // Each bank is split into two one-port macros by the row parity, so positions one or two apart
  // in buffer order share a macro only as the two parity planes of one word. A word holds the
  // three planes of one position.
  localparam int N_HALVES = 2;
  localparam int WORD_W = N_PLANES * ENTRY_W;
  localparam int HALF_DEPTH = (ROWS_MAX + 1) / 2 * GROUPS_PER_ROW;
  localparam int HALF_ADDR_W = $clog2(HALF_DEPTH);

  // circular buffer position
  typedef struct packed {
    logic parity_region;
    logic [COL_W-1:0] col;
    logic [ROW_W-1:0] row;
    logic half;
  } cb_pos_t;

  // one accumulation request
  typedef struct packed {
    logic [1:0] plane;
    logic [1:0] bank;
    logic [BANK_ADDR_W-1:0] addr;
    logic signed [LLR_W-1:0] llr;
  } acc_req_t;

  // macro and word of a bank address
  typedef struct packed {
    logic half;
    logic [HALF_ADDR_W-1:0] addr;
  } half_loc_t;

  function automatic half_loc_t locate(input logic [BANK_ADDR_W-1:0] addr);
    half_loc_t loc;
    loc.half = addr[GRP_W];
    loc.addr = HALF_ADDR_W'({addr[BANK_ADDR_W-1:GRP_W+1], addr[GRP_W-1:0]});
    return loc;
  endfunction

  function automatic logic [STAGE_W:0] with_parity(input logic [STAGE_W-1:0] value,
                                                   input logic flip);
    return {(^value) ^ flip, value};
  endfunction

endpackage
