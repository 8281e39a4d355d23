package mh_crc_pkg;

  localparam int CRC_W = 24;
  localparam int CRC_STEP = 16;
  localparam int CRC_HALF = 8;
  localparam int CRC_COLS = CRC_W + CRC_STEP;

  // row r gives next state bit r as the parity of {data, state} masked by the row
  typedef logic [CRC_W-1:0][CRC_COLS-1:0] crc_mat_t;

  // update matrices of one polynomial, for 16 data bits and for the first 8
  typedef struct packed {
    crc_mat_t full;
    crc_mat_t half;
  } crc_mats_t;

endpackage
