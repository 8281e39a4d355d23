package mh_pkg;

  // sizes
  localparam int N_CARRIERS = 4;
  localparam int CAR_W = 2;
  localparam int N_JOB_SLOTS = 64;
  localparam int SLOT_W = 6;
  localparam int N_PROCESSES = 2048;
  localparam int PROC_W = 11;
  localparam int K_MAX = 6144;
  localparam int K_W = 13;
  localparam int K_IDX_W = 8;
  localparam int N_K_SIZES = 188;
  localparam int N_ENGINES = 16;
  localparam int C_MAX = 32;
  localparam int C_W = 6;
  localparam int TB_W = 18;
  localparam int G_W = 17;
  localparam int SF_W = 10;
  localparam int SYM_W = 4;
  localparam int N_SYMBOLS = 14;
  localparam int FFT_SIZE = 2048;
  localparam int N_USED = 1200;
  localparam int SC_W = 11;
  localparam int RB_W = 7;
  localparam int M_MAX = 100;
  localparam int ZC_W = 11;
  localparam int NCS_W = 4;
  localparam int SEED_IDX_W = 4;
  localparam int N_SEEDS = 16;
  localparam int TIME_W = 32;

  // sample and soft value widths
  localparam int SAMPLE_W = 16;
  localparam int RE_W = 12;
  localparam int H_W = 16;
  localparam int NVAR_W = 16;
  localparam int EQ_W = 16;
  localparam int MU_W = 16;
  localparam int LLR_W = 6;
  localparam int LLR_MAX = 31;
  localparam int STAGE_W = 11;
  localparam int QM_MAX = 8;
  localparam int STEPS_PER_BEAT = 4;

  // bus
  localparam int AXI_ADDR_W = 40;
  localparam int AXI_DATA_W = 256;
  localparam int AXI_STRB_W = AXI_DATA_W / 8;
  localparam int AXI_ID_W = 6;
  localparam int REQ_ID_W = 4;
  localparam int N_REQUESTERS = 4;
  localparam int AXIL_ADDR_W = 16;
  localparam int AXIL_DATA_W = 32;
  localparam int TUSER_W = 1 + SF_W;

  // requesters on the master port, upper id bits
  localparam logic [1:0] REQ_CTL = 2'd0;
  localparam logic [1:0] REQ_HARQ = 2'd1;
  localparam logic [1:0] REQ_CRC = 2'd2;
  localparam logic [1:0] REQ_ENC = 2'd3;

  // harq layout
  localparam int CB_BYTES = 14336;
  localparam int CB_BEATS = 448;
  localparam int HARQ_STEPS_PER_BEAT = 14;
  localparam int HARQ_ALIGN = 512;

  typedef enum logic [3:0] {
    OP_NONE = 4'd0,
    OP_DECODE = 4'd1,
    OP_ENCODE = 4'd2
  } opcode_e;

  typedef enum logic [1:0] {
    MOD_QPSK = 2'd0,
    MOD_16QAM = 2'd1,
    MOD_64QAM = 2'd2,
    MOD_256QAM = 2'd3
  } mod_e;

  typedef enum logic [3:0] {
    ST_OK = 4'd0,
    ST_CRC_FAIL = 4'd1,
    ST_ILLEGAL = 4'd2,
    ST_PROCESS_BUSY = 4'd3,
    ST_DESC_ERROR = 4'd4,
    ST_FRONT_END_ERROR = 4'd5,
    ST_LATE = 4'd6,
    ST_DECODER_TIMEOUT = 4'd7,
    ST_PARITY_ERROR = 4'd8,
    ST_OUTPUT_ERROR = 4'd9,
    ST_ABORTED = 4'd10,
    ST_INPUT_ERROR = 4'd11
  } status_e;

  // reason carried on the kill path
  typedef enum logic [2:0] {
    KILL_FRONT_END = 3'd0,
    KILL_LATE = 3'd1,
    KILL_TIMEOUT = 3'd2,
    KILL_PARITY = 3'd3,
    KILL_OUTPUT = 3'd4,
    KILL_ABORT = 3'd5
  } kill_reason_e;

  typedef enum logic [1:0] {
    HM_NEW = 2'd0,
    HM_RETX = 2'd1,
    HM_DISABLED = 2'd2
  } harq_mode_e;

  // descriptor, one 256-bit beat, word 0 in bits 31:0
  typedef struct packed {
    logic [31:0] in_addr_lo;
    logic [15:0] reserved6;
    logic [7:0] in_addr_hi;
    logic [7:0] out_addr_hi;
    logic [31:0] out_addr_lo;
    logic [31:0] deadline;
    logic [13:0] reserved3;
    logic [TB_W-1:0] tb_size;
    logic [NCS_W-1:0] n_cs;
    logic [0:0] reserved2b;
    logic [ZC_W-1:0] zc_root;
    logic [0:0] reserved2a;
    logic [RB_W-1:0] num_rb;
    logic [0:0] reserved2;
    logic [RB_W-1:0] rb_start;
    logic [1:0] reserved1b;
    logic [SEED_IDX_W-1:0] seed_idx;
    logic [SF_W-1:0] subframe;
    logic [4:0] reserved1a;
    logic [PROC_W-1:0] harq_proc;
    logic [15:0] tag;
    logic [4:0] reserved0;
    logic ndi;
    logic [1:0] rv;
    logic [1:0] modulation;
    logic [1:0] carrier;
    logic [3:0] opcode;
  } desc_t;

  // completion flags
  typedef struct packed {
    logic [11:0] reserved;
    logic all_zero;
    logic ring_retry;
    logic mode_disabled;
    logic mode_retx;
    logic no_stored_data;
    logic write_error;
    logic fetch_error;
  } cpl_flags_t;

  // completion, one 256-bit beat, word 0 in bits 31:0
  typedef struct packed {
    logic [31:0] reserved7;
    logic [TIME_W-1:0] finish_time;
    logic [15:0] timing_offset;
    logic [15:0] noise_var;
    logic [7:0] reserved4;
    logic [7:0] max_iterations;
    logic [7:0] reserved4a;
    logic [7:0] num_cb;
    logic [31:0] cb_crc_ok;
    logic [5:0] reserved2b;
    logic [SF_W-1:0] subframe;
    logic [4:0] reserved2a;
    logic [PROC_W-1:0] harq_proc;
    logic [31-$bits(cpl_flags_t):0] reserved1;
    cpl_flags_t flags;
    logic [15:0] desc_index;
    logic [1:0] reserved0;
    logic [SLOT_W-1:0] slot;
    logic [3:0] reserved0a;
    logic [3:0] status;
  } cpl_t;

  // segmentation of one transport block
  typedef struct packed {
    logic [C_W-1:0] c;
    logic [C_W-1:0] c_minus;
    logic [K_W-1:0] k_plus;
    logic [K_W-1:0] k_minus;
    logic [K_IDX_W-1:0] k_plus_idx;
    logic [K_IDX_W-1:0] k_minus_idx;
    logic [K_W-1:0] filler;
    logic [G_W-1:0] e_small;
    logic [G_W-1:0] e_large;
    logic [C_W-1:0] n_small;
  } seg_t;

  // job as admitted by mh_ctl
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [CAR_W-1:0] carrier;
    logic [SF_W-1:0] subframe;
    mod_e modulation;
    logic [RB_W-1:0] rb_start;
    logic [RB_W-1:0] num_rb;
    logic [ZC_W-1:0] zc_root;
    logic [NCS_W-1:0] n_cs;
    logic [30:0] c_init;
    logic [1:0] rv;
    logic [PROC_W-1:0] harq_proc;
    harq_mode_e harq_mode;
    logic [TB_W-1:0] tb_size;
    seg_t seg;
    logic [AXI_ADDR_W-1:0] out_addr;
  } job_t;

  // encode job as admitted by mh_ctl
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [CAR_W-1:0] carrier;
    mod_e modulation;
    logic [RB_W-1:0] num_rb;
    logic [1:0] rv;
    logic [TB_W-1:0] tb_size;
    seg_t seg;
    logic [AXI_ADDR_W-1:0] in_addr;
    logic [AXI_ADDR_W-1:0] out_addr;
  } enc_job_t;

  // end of an encode job, mh_enc to mh_ctl
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    status_e status;
  } enc_done_t;

  // ingress to fft, one time sample
  typedef struct packed {
    logic [CAR_W-1:0] carrier;
    logic [SF_W-1:0] subframe;
    logic [SYM_W-1:0] symbol;
    logic bad;
    logic first;
    logic last;
    logic signed [SAMPLE_W-1:0] re;
    logic signed [SAMPLE_W-1:0] im;
  } smp_t;

  // fft to re store, one used subcarrier in subcarrier order
  typedef struct packed {
    logic [CAR_W-1:0] carrier;
    logic [SF_W-1:0] subframe;
    logic [SYM_W-1:0] symbol;
    logic bad;
    logic first;
    logic last;
    logic [SC_W-1:0] sc;
    logic signed [RE_W-1:0] re;
    logic signed [RE_W-1:0] im;
  } bin_t;

  // subframe-ready event from the re store
  typedef struct packed {
    logic [CAR_W-1:0] carrier;
    logic [SF_W-1:0] subframe;
    logic bad;
  } sf_event_t;

  // front-end job start, mh_ctl to mh_chest
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [CAR_W-1:0] carrier;
    logic [SF_W-1:0] subframe;
    mod_e modulation;
    logic [RB_W-1:0] rb_start;
    logic [RB_W-1:0] num_rb;
    logic [ZC_W-1:0] zc_root;
    logic [NCS_W-1:0] n_cs;
    logic [30:0] c_init;
  } fe_job_t;

  // per-job estimates, mh_chest to mh_ctl
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [NVAR_W-1:0] noise_var;
    logic signed [15:0] timing_offset;
  } est_t;

  // mh_chest to mh_eq, one data resource element
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    mod_e modulation;
    logic [30:0] c_init;
    logic [RB_W-1:0] num_rb;
    logic [SYM_W-1:0] symbol;
    logic first;
    logic last;
    logic last_job;
    logic signed [RE_W-1:0] y_re;
    logic signed [RE_W-1:0] y_im;
    logic signed [H_W-1:0] h_re;
    logic signed [H_W-1:0] h_im;
    logic [NVAR_W-1:0] noise_var;
  } chest_re_t;

  // mh_eq to mh_idft, one equalized element; mu is valid with last
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    mod_e modulation;
    logic [30:0] c_init;
    logic [RB_W-1:0] num_rb;
    logic [SYM_W-1:0] symbol;
    logic first;
    logic last;
    logic last_job;
    logic signed [EQ_W-1:0] re;
    logic signed [EQ_W-1:0] im;
    logic [MU_W-1:0] mu;
  } eq_re_t;

  // mh_idft to mh_demap, one time-domain symbol estimate; mu held for the whole symbol
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    mod_e modulation;
    logic [30:0] c_init;
    logic [SYM_W-1:0] symbol;
    logic first;
    logic last;
    logic last_job;
    logic signed [EQ_W-1:0] re;
    logic signed [EQ_W-1:0] im;
    logic [MU_W-1:0] mu;
  } idft_smp_t;

  // mh_demap to mh_rrec, the descrambled llrs of one qam symbol, llr[0] first
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [3:0] count;
    logic last_job;
    logic [QM_MAX-1:0][LLR_W-1:0] llr;
  } llr_grp_t;

  // back-end job, mh_ctl to mh_rrec when the job enters the front end
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    mod_e modulation;
    logic [RB_W-1:0] num_rb;
    logic [1:0] rv;
    logic [PROC_W-1:0] harq_proc;
    harq_mode_e harq_mode;
    logic [TB_W-1:0] tb_size;
    seg_t seg;
    logic [AXI_ADDR_W-1:0] out_addr;
  } be_job_t;

  // code block header, travels mh_rrec to mh_harq to mh_tdec to mh_crc
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [C_W-1:0] cb;
    logic [C_W-1:0] c;
    logic [K_W-1:0] k;
    logic [K_IDX_W-1:0] k_idx;
    logic [K_W-1:0] filler;
    logic [PROC_W-1:0] harq_proc;
    harq_mode_e harq_mode;
    logic [TB_W-1:0] tb_size;
    logic [AXI_ADDR_W-1:0] out_addr;
    logic last_cb;
  } cb_hdr_t;

  // four trellis steps of staged sums (d0, d1, d2), mh_rrec to mh_harq
  typedef struct packed {
    logic [STEPS_PER_BEAT-1:0][2:0][STAGE_W-1:0] sum;
    logic last;
  } stage_beat_t;

  // four trellis steps of saturated llrs (d0, d1, d2), mh_harq to mh_tdec
  typedef struct packed {
    logic [STEPS_PER_BEAT-1:0][2:0][LLR_W-1:0] llr;
    logic last;
  } dec_beat_t;

  // decoded bits in natural order, mh_tdec to mh_crc, bit 0 first
  typedef struct packed {
    logic [15:0] bits;
    logic last;
  } dec_bits_t;

  // code block result, mh_tdec to mh_crc with the last bits beat
  typedef struct packed {
    logic crc_ok;
    logic all_zero;
    logic [3:0] iterations;
  } cb_result_t;

  // job result, mh_crc to mh_ctl
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic tb_crc_ok;
    logic [31:0] cb_crc_ok;
    logic [7:0] max_iterations;
    logic all_zero;
  } job_result_t;

  // harq acquire request and answer
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [PROC_W-1:0] harq_proc;
    logic ndi;
    logic [TB_W-1:0] tb_size;
  } harq_acq_t;

  typedef enum logic [1:0] {
    ACQ_GRANTED = 2'd0,
    ACQ_BUSY = 2'd1,
    ACQ_ILLEGAL = 2'd2
  } acq_result_e;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    acq_result_e result;
    harq_mode_e mode;
    logic no_stored_data;
  } harq_acq_rsp_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [PROC_W-1:0] harq_proc;
    logic invalidate;
  } harq_rel_t;

  // harq per-job outcome flags, reported at release
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic fetch_error;
    logic write_error;
  } harq_flags_t;

  // host process command
  typedef enum logic [1:0] {
    PC_READ = 2'd0,
    PC_FLUSH = 2'd1,
    PC_DISABLE = 2'd2,
    PC_ENABLE = 2'd3
  } proc_cmd_e;

  // process table entry
  typedef struct packed {
    logic valid;
    logic owned;
    logic [SLOT_W-1:0] owner;
    logic ndi;
    logic disabled;
    logic error_mark;
    logic invalidate_at_release;
    logic [TB_W-1:0] tb_size;
  } proc_entry_t;

  // decoder settings from mh_regs
  typedef struct packed {
    logic [3:0] iter_cap;
    logic [3:0] ext_scale;
    logic early_stop;
    logic [19:0] watchdog;
  } dec_cfg_t;

  // per-carrier settings from mh_regs
  typedef struct packed {
    logic enable;
    logic [8:0] cp_long;
    logic [8:0] cp_short;
    logic signed [15:0] timing_offset;
    logic [31:0] nco_freq;
    logic [15:0] underrun_gap;
  } car_cfg_t;

  // qpp table entry
  typedef struct packed {
    logic [K_W-1:0] f1;
    logic [K_W-1:0] f2;
  } qpp_t;

  // qpp entry reduction modulo K, restoring, from the multiple K << 7 down to K. Entries hold
  // up to 13 bits and K is at least 40, so the quotient is below 2^8.
  localparam int QPP_REDUCE_STEPS = 8;
  localparam int QPP_MULT_W = K_W + QPP_REDUCE_STEPS - 1;

  function automatic logic [K_W-1:0] qpp_reduce_step(input logic [K_W-1:0] f,
                                                     input logic [QPP_MULT_W-1:0] multiple);
    return (QPP_MULT_W'(f) >= multiple) ? K_W'(QPP_MULT_W'(f) - multiple) : f;
  endfunction

  // block size of table index i
  function automatic logic [K_W-1:0] k_of_idx(input logic [K_IDX_W-1:0] idx);
    logic [K_W-1:0] k;
    if (idx < 8'd60) k = K_W'(40) + K_W'({idx, 3'b000});
    else if (idx < 8'd92) k = K_W'(528) + K_W'({idx - 8'd60, 4'b0000});
    else if (idx < 8'd124) k = K_W'(1056) + K_W'({idx - 8'd92, 5'b00000});
    else k = K_W'(2112) + K_W'({idx - 8'd124, 6'b000000});
    return k;
  endfunction

  // table index of block size k, k a legal size
  function automatic logic [K_IDX_W-1:0] idx_of_k(input logic [K_W-1:0] k);
    logic [K_W-1:0] d;
    logic [K_IDX_W-1:0] idx;
    if (k <= K_W'(512)) begin
      d = k - K_W'(40);
      idx = K_IDX_W'(d >> 3);
    end else if (k <= K_W'(1024)) begin
      d = k - K_W'(528);
      idx = K_IDX_W'(60) + K_IDX_W'(d >> 4);
    end else if (k <= K_W'(2048)) begin
      d = k - K_W'(1056);
      idx = K_IDX_W'(92) + K_IDX_W'(d >> 5);
    end else begin
      d = k - K_W'(2112);
      idx = K_IDX_W'(124) + K_IDX_W'(d >> 6);
    end
    return idx;
  endfunction

  // bits per qam symbol
  function automatic logic [3:0] qm_of(input mod_e m);
    return 4'({m, 1'b0}) + 4'd2;
  endfunction

endpackage
