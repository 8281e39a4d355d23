package mh_ctl_pkg;

  import mh_pkg::*;

  localparam int RING_IDX_W = 13;
  localparam int RING_SIZE_W = 4;
  localparam int DESC_INDEX_W = 16;
  localparam int HARQ_STRIDE_W = 24;
  localparam int HARQ_SIZE_W = 32;
  localparam int SEED_W = 31;
  localparam int N_RB = 100;
  localparam int N_CS_MAX = 11;
  localparam int TB_MIN = 8;

  // interrupt cause bits of IRQ_STATUS
  localparam int N_IRQ = 7;
  localparam int IRQ_CPL = 0;
  localparam int IRQ_CPL_HALT = 1;
  localparam int IRQ_PARITY = 4;
  localparam int IRQ_DESC_ERROR = 6;

  localparam logic [1:0] RESP_OKAY = 2'b00;

  // subframe-ready entries, two per carrier
  localparam int N_READY = 2 * N_CARRIERS;
  localparam int READY_W = $clog2(N_READY);

  // descriptor as fetched
  typedef struct packed {
    desc_t desc;
    logic [RING_IDX_W-1:0] index;
    logic error;
  } desc_entry_t;

  // job record kept per slot; in_addr is used by encode jobs only
  typedef struct packed {
    job_t job;
    logic [DESC_INDEX_W-1:0] desc_index;
    logic no_stored_data;
    logic encode;
    logic [AXI_ADDR_W-1:0] in_addr;
  } job_rec_t;

  // per-slot outcome, written by mh_crc
  typedef struct packed {
    logic tb_crc_ok;
    logic [31:0] cb_crc_ok;
    logic [7:0] max_iterations;
    logic all_zero;
  } res_rec_t;

  typedef struct packed {
    logic [NVAR_W-1:0] noise_var;
    logic [15:0] timing_offset;
  } est_rec_t;

  // legal allocation sizes M = 2^a 3^b 5^c up to 100
  function automatic logic legal_num_rb(input logic [RB_W-1:0] m);
    case (m)
      7'd1, 7'd2, 7'd3, 7'd4, 7'd5, 7'd6, 7'd8, 7'd9, 7'd10, 7'd12, 7'd15, 7'd16, 7'd18, 7'd20,
      7'd24, 7'd25, 7'd27, 7'd30, 7'd32, 7'd36, 7'd40, 7'd45, 7'd48, 7'd50, 7'd54, 7'd60,
      7'd64, 7'd72, 7'd75, 7'd80, 7'd81, 7'd90, 7'd96, 7'd100:
      legal_num_rb = 1'b1;
      default: legal_num_rb = 1'b0;
    endcase
  endfunction

  // largest prime below 12M, for the legal M
  function automatic logic [ZC_W-1:0] n_zc_of(input logic [RB_W-1:0] m);
    case (m)
      7'd1: n_zc_of = 11'd11;
      7'd2: n_zc_of = 11'd23;
      7'd3: n_zc_of = 11'd31;
      7'd4: n_zc_of = 11'd47;
      7'd5: n_zc_of = 11'd59;
      7'd6: n_zc_of = 11'd71;
      7'd8: n_zc_of = 11'd89;
      7'd9: n_zc_of = 11'd107;
      7'd10: n_zc_of = 11'd113;
      7'd12: n_zc_of = 11'd139;
      7'd15: n_zc_of = 11'd179;
      7'd16: n_zc_of = 11'd191;
      7'd18: n_zc_of = 11'd211;
      7'd20: n_zc_of = 11'd239;
      7'd24: n_zc_of = 11'd283;
      7'd25: n_zc_of = 11'd293;
      7'd27: n_zc_of = 11'd317;
      7'd30: n_zc_of = 11'd359;
      7'd32: n_zc_of = 11'd383;
      7'd36: n_zc_of = 11'd431;
      7'd40: n_zc_of = 11'd479;
      7'd45: n_zc_of = 11'd523;
      7'd48: n_zc_of = 11'd571;
      7'd50: n_zc_of = 11'd599;
      7'd54: n_zc_of = 11'd647;
      7'd60: n_zc_of = 11'd719;
      7'd64: n_zc_of = 11'd761;
      7'd72: n_zc_of = 11'd863;
      7'd75: n_zc_of = 11'd887;
      7'd80: n_zc_of = 11'd953;
      7'd81: n_zc_of = 11'd971;
      7'd90: n_zc_of = 11'd1069;
      7'd96: n_zc_of = 11'd1151;
      7'd100: n_zc_of = 11'd1193;
      default: n_zc_of = 11'd0;
    endcase
  endfunction

  // ring index arithmetic, indices run modulo 2^(n+1)
  function automatic logic [RING_IDX_W-1:0] ring_wrap_mask(input logic [RING_SIZE_W-1:0] n);
    return RING_IDX_W'((32'd2 << n) - 32'd1);
  endfunction

  function automatic logic [RING_IDX_W-1:0] ring_next(input logic [RING_IDX_W-1:0] idx,
                                                      input logic [RING_SIZE_W-1:0] n);
    return (idx + 1'b1) & ring_wrap_mask(n);
  endfunction

  function automatic logic [AXI_ADDR_W-1:0] ring_addr(input logic [AXI_ADDR_W-1:0] base,
                                                      input logic [RING_IDX_W-1:0] idx,
                                                      input logic [RING_SIZE_W-1:0] n);
    logic [RING_IDX_W-1:0] entry;
    entry = idx & RING_IDX_W'((32'd1 << n) - 32'd1);
    return base + (AXI_ADDR_W'(entry) << 5);
  endfunction

  // index of a one-hot slot vector as an or of indices, so no priority chain is built
  function automatic logic [SLOT_W-1:0] index_of(input logic [N_JOB_SLOTS-1:0] onehot);
    index_of = '0;
    for (int s = 0; s < N_JOB_SLOTS; s++) if (onehot[s]) index_of = index_of | SLOT_W'(s);
  endfunction

  // lowest set bit through the carry of an increment
  function automatic logic [SLOT_W-1:0] first_one(input logic [N_JOB_SLOTS-1:0] vec);
    return index_of(vec & (~vec + 1'b1));
  endfunction

  function automatic status_e status_of_kill(input kill_reason_e reason);
    case (reason)
      KILL_FRONT_END: status_of_kill = ST_FRONT_END_ERROR;
      KILL_LATE: status_of_kill = ST_LATE;
      KILL_TIMEOUT: status_of_kill = ST_DECODER_TIMEOUT;
      KILL_PARITY: status_of_kill = ST_PARITY_ERROR;
      KILL_OUTPUT: status_of_kill = ST_OUTPUT_ERROR;
      default: status_of_kill = ST_ABORTED;
    endcase
  endfunction

endpackage
