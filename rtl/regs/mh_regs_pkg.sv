package mh_regs_pkg;

  import mh_pkg::*;

  localparam int RING_IDX_W = 13;
  localparam int RING_SIZE_W = 4;
  localparam int HARQ_STRIDE_W = 24;
  localparam int HARQ_SIZE_W = 32;
  localparam int N_RV = 4;
  localparam int N_COLS = 32;
  localparam int COL_W = 5;
  localparam int RV_COL_W = 7;
  localparam int SEED_W = 31;
  localparam int POLY_W = 24;

  // interrupt causes raised here, the others come in on i_irq_cause
  localparam int N_IRQ = 7;
  localparam int IRQ_OVERRUN = 2;
  localparam int IRQ_UNDERRUN = 3;
  localparam int IRQ_PROC_DONE = 5;

  // PARITY_INJECT memories, 3 names none
  localparam int N_PARITY_MEMS = 3;
  localparam logic [1:0] PARITY_STAGING = 2'd0;
  localparam logic [1:0] PARITY_INPUT = 2'd1;
  localparam logic [1:0] PARITY_EXTRINSIC = 2'd2;
  localparam logic [1:0] PARITY_NONE = 2'd3;

  // register addresses
  localparam logic [AXIL_ADDR_W-1:0] A_ID = 16'h0000;
  localparam logic [AXIL_ADDR_W-1:0] A_BUILD = 16'h0004;
  localparam logic [AXIL_ADDR_W-1:0] A_CTRL = 16'h0008;
  localparam logic [AXIL_ADDR_W-1:0] A_STATUS = 16'h000C;
  localparam logic [AXIL_ADDR_W-1:0] A_IRQ_STATUS = 16'h0010;
  localparam logic [AXIL_ADDR_W-1:0] A_IRQ_ENABLE = 16'h0014;
  localparam logic [AXIL_ADDR_W-1:0] A_TIME = 16'h0018;
  localparam logic [AXIL_ADDR_W-1:0] A_QUEUE_LEVEL = 16'h001C;
  localparam logic [AXIL_ADDR_W-1:0] A_DESC_BASE_LO = 16'h0020;
  localparam logic [AXIL_ADDR_W-1:0] A_DESC_BASE_HI = 16'h0024;
  localparam logic [AXIL_ADDR_W-1:0] A_DESC_SIZE = 16'h0028;
  localparam logic [AXIL_ADDR_W-1:0] A_DESC_PROD = 16'h002C;
  localparam logic [AXIL_ADDR_W-1:0] A_DESC_CONS = 16'h0030;
  localparam logic [AXIL_ADDR_W-1:0] A_CPL_BASE_LO = 16'h0034;
  localparam logic [AXIL_ADDR_W-1:0] A_CPL_BASE_HI = 16'h0038;
  localparam logic [AXIL_ADDR_W-1:0] A_CPL_SIZE = 16'h003C;
  localparam logic [AXIL_ADDR_W-1:0] A_CPL_PROD = 16'h0040;
  localparam logic [AXIL_ADDR_W-1:0] A_CPL_CONS = 16'h0044;
  localparam logic [AXIL_ADDR_W-1:0] A_HARQ_BASE_LO = 16'h0050;
  localparam logic [AXIL_ADDR_W-1:0] A_HARQ_BASE_HI = 16'h0054;
  localparam logic [AXIL_ADDR_W-1:0] A_HARQ_STRIDE = 16'h0058;
  localparam logic [AXIL_ADDR_W-1:0] A_HARQ_SIZE = 16'h005C;
  localparam logic [AXIL_ADDR_W-1:0] A_PROC_CMD = 16'h0060;
  localparam logic [AXIL_ADDR_W-1:0] A_PROC_STATUS = 16'h0064;
  localparam logic [AXIL_ADDR_W-1:0] A_PROC_TB_SIZE = 16'h0068;
  localparam logic [AXIL_ADDR_W-1:0] A_DEC_CTRL = 16'h0070;
  localparam logic [AXIL_ADDR_W-1:0] A_DEC_WATCHDOG = 16'h0074;
  localparam logic [AXIL_ADDR_W-1:0] A_PARITY_INJECT = 16'h0078;
  localparam logic [AXIL_ADDR_W-1:0] A_STAT_JOBS = 16'h0100;
  localparam logic [AXIL_ADDR_W-1:0] A_STAT_CRC_FAIL = 16'h0104;
  localparam logic [AXIL_ADDR_W-1:0] A_STAT_KILLED = 16'h0108;
  localparam logic [AXIL_ADDR_W-1:0] A_STAT_CB = 16'h010C;
  localparam logic [AXIL_ADDR_W-1:0] A_CRC_POLY_A = 16'h0200;
  localparam logic [AXIL_ADDR_W-1:0] A_CRC_POLY_B = 16'h0204;
  localparam logic [AXIL_ADDR_W-1:0] A_CRC_INIT_A = 16'h0208;
  localparam logic [AXIL_ADDR_W-1:0] A_CRC_INIT_B = 16'h020C;

  // carrier block at 0x0080, 0x20 bytes per carrier
  localparam logic [2:0] CR_CTRL = 3'd0;
  localparam logic [2:0] CR_CP = 3'd1;
  localparam logic [2:0] CR_TOFF = 3'd2;
  localparam logic [2:0] CR_NCO = 3'd3;
  localparam logic [2:0] CR_GAP = 3'd4;
  localparam logic [2:0] CR_STATUS = 3'd5;
  localparam logic [2:0] CR_SUBFRAME = 3'd6;

  // reset values
  localparam logic [31:0] ID_VALUE = 32'h4D48_4244;
  // cap 6, scale 6, early stop on
  localparam logic [31:0] DEC_CTRL_RESET = 32'h0001_0606;
  localparam logic [31:0] DEC_WATCHDOG_RESET = 32'h000F_FFFF;
  localparam logic [31:0] CAR_CP_RESET = 32'h0090_00A0;
  localparam logic [31:0] CAR_GAP_RESET = 32'h0000_0100;
  localparam logic [POLY_W-1:0] POLY_A_RESET = 24'h864CFB;
  localparam logic [POLY_W-1:0] POLY_B_RESET = 24'h800063;
  localparam logic [POLY_W-1:0] CRC_INIT_RESET = 24'hFFFFFF;

endpackage
