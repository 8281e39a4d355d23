package mh_crc_pkg;

  localparam int CRC_W = 24;
  localparam int CRC_STEP = 16;
  localparam int CRC_HALF = 8;
  localparam int CRC_COLS = CRC_W + CRC_STEP;
  localparam int CRC_FILLER_BYTES = 8;
  localparam int CRC_FILLER_IDX_W = $clog2(CRC_FILLER_BYTES);

  // row r gives next state bit r as the parity of {data, state} masked by the row
  typedef logic [CRC_W-1:0][CRC_COLS-1:0] crc_mat_t;

  // update matrices of one polynomial, for 16 data bits and for the first 8, and start values
  // filler_init[j] reaches init after 8j zero bits, so a check that reads leading fillers as
  // zero still starts the message itself from init
  typedef struct packed {
    crc_mat_t full;
    crc_mat_t half;
    logic [CRC_W-1:0] init;
    logic [CRC_FILLER_BYTES-1:0][CRC_W-1:0] filler_init;
  } crc_mats_t;

endpackage
