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

  function automatic logic [STAGE_W:0] with_parity(input logic [STAGE_W-1:0] value,
                                                   input logic flip);
    return {(^value) ^ flip, value};
  endfunction

endpackage
