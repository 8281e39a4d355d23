package mh_enc_pkg;
  import mh_pkg::*;

  // interleaver matrix
  localparam int N_COLS = 32;
  localparam int COL_W = 5;
  localparam int N_CB_COLS = 3 * N_COLS;
  localparam int START_COL_W = 7;
  localparam int N_RV = 4;
  localparam int ROW_W = 8;
  localparam int ROWS_MAX = (K_MAX + 4 + N_COLS - 1) / N_COLS;

  // matrix buffer, eight rows read per cycle, two code blocks
  localparam int ROW_BANKS = 8;
  localparam int BANK_SEL_W = $clog2(ROW_BANKS);
  localparam int GROUPS_MAX = (ROWS_MAX + ROW_BANKS - 1) / ROW_BANKS;
  localparam int GROUP_W = $clog2(GROUPS_MAX);
  localparam int MAT_DEPTH = 2 * GROUPS_MAX;
  localparam int MAT_ADDR_W = $clog2(MAT_DEPTH);
  localparam int ROW_BITS = 3 * N_COLS;

  // code block bit buffer, 16 bits per word
  localparam int CB_WORD_W = 16;
  localparam int CB_WORDS = K_MAX / CB_WORD_W;
  localparam int CB_ADDR_W = $clog2(CB_WORDS);
  localparam int BYTE_IDX_W = K_W - 3;

  // selected bits handed to the packer per cycle
  localparam int GROUP_BITS = 2 * ROW_BANKS;
  localparam int GROUP_CNT_W = $clog2(GROUP_BITS + 1);

  // job as seen by the fill stage
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [TB_W-1:0] tb_size;
    seg_t seg;
    logic [START_COL_W-1:0] start_col;
    logic [AXI_ADDR_W-1:0] out_addr;
  } enc_fill_job_t;

  // one code block between the stages
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic first_cb;
    logic last_cb;
    logic [K_W-1:0] k;
    logic [K_IDX_W-1:0] k_idx;
    logic [ROW_W-1:0] rows;
    logic [COL_W-1:0] nulls;
    logic [G_W-1:0] e;
    logic [START_COL_W-1:0] start_col;
    logic [AXI_ADDR_W-1:0] out_addr;
  } enc_blk_t;

  function automatic logic [K_W-1:0] mod_add(input logic [K_W-1:0] a, input logic [K_W-1:0] b,
                                             input logic [K_W-1:0] k);
    logic [K_W:0] sum;
    logic [K_W:0] wrapped;
    sum = {1'b0, a} + {1'b0, b};
    wrapped = sum - {1'b0, k};
    return wrapped[K_W] ? sum[K_W-1:0] : wrapped[K_W-1:0];
  endfunction

endpackage
