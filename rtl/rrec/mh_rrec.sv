module mh_rrec
  import mh_pkg::*;
  import mh_rrec_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // jobs in front-end order
    input  logic    i_be_job_valid,
    output logic    o_be_job_ready,
    input  be_job_t i_be_job,

    // soft values from the demapper
    input  logic     i_llr_valid,
    output logic     o_llr_ready,
    input  llr_grp_t i_llr,

    // tables
    input logic [N_COLS-1:0][   COL_W-1:0] i_colperm,
    input logic [  N_RV-1:0][RV_COL_W-1:0] i_rv_col,

    // staged sums to mh_harq
    output logic        o_stg_valid,
    input  logic        i_stg_ready,
    output cb_hdr_t     o_stg_hdr,
    output stage_beat_t o_stg,
    input  logic        i_stg_rerun,

    output logic o_init_done,

    // segmentation service
    input  logic            i_seg_valid,
    output logic            o_seg_ready,
    input  logic [TB_W-1:0] i_seg_tb_size,
    input  mod_e            i_seg_modulation,
    input  logic [RB_W-1:0] i_seg_num_rb,
    output logic            o_seg_rsp_valid,
    output logic            o_seg_legal,
    output seg_t            o_seg,

    // parity
    input  logic              i_parity_inject,
    input  logic              i_parity_clear,
    output logic              o_parity_injected,
    output logic              o_parity_err_valid,
    output logic [SLOT_W-1:0] o_parity_err_slot,

    // kill
    input  logic                   i_kill_valid,
    input  logic [     SLOT_W-1:0] i_kill_slot,
    output logic [N_JOB_SLOTS-1:0] o_busy,

    // staging slots holding a code block
    output logic [STAGE_SLOT_W-1:0] o_stage_used,

    // stalls from the staging macros, for measurement
    output logic o_conflict
);

  localparam int SETTLE_CYCLES = 3;
  localparam int SETTLE_W = 2;

  // From the event to the kill there are four register stages, one more when the event waits
  // behind another, and mh_ctl sends one kill per cycle, so up to N_JOB_SLOTS - 1 go first.
  localparam int HELD_KILL_CYCLES = N_JOB_SLOTS + 8;
  localparam int HELD_W = $clog2(HELD_KILL_CYCLES + 2);

  typedef enum logic [2:0] {
    SS_FREE,
    SS_ACC,
    SS_SETTLE,
    SS_FULL,
    SS_DRAIN,
    SS_CLEAR
  } slot_state_e;

  typedef enum logic [2:0] {
    CB_IDLE,
    CB_PARAM,
    CB_MASK,
    CB_WAIT_SLOT,
    CB_RUN
  } cb_state_e;

  // Every queued job holds its own slot, so with one entry per slot the queue is never full.
  // The budget needs about 50 entries, the 8,400 cycles that a symbol spends in mh_idft over the
  // 168-cycle pass of a QPSK job of one resource block.
  localparam int JOB_QUEUE_DEPTH = N_JOB_SLOTS;

  // job queue, oldest at entry 0
  logic [JOB_QUEUE_DEPTH-1:0] queue_valid_r;
  logic [JOB_QUEUE_DEPTH-1:0][SLOT_W-1:0] queue_slot_r;
  logic [JOB_QUEUE_DEPTH-1:0] queue_kill;
  logic [JOB_QUEUE_DEPTH-1:0] queue_kill_upto;
  logic [JOB_QUEUE_DEPTH-1:0] queue_valid_shift;
  logic [JOB_QUEUE_DEPTH-1:0][SLOT_W-1:0] queue_slot_shift;
  logic [JOB_QUEUE_DEPTH-1:0] queue_push_at;
  logic [N_JOB_SLOTS-1:0] queued_r;
  logic job_take;
  logic job_pop;
  logic load_valid_r;
  logic [SLOT_W-1:0] load_slot_r;
  be_job_t load_job;

  // job registers
  logic cur_valid_r;
  // modulation and allocation are not needed here because the block sizes come with the job
  /* verilator lint_off UNUSEDSIGNAL */
  be_job_t cur_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [N_JOB_SLOTS-1:0] killed_r;
  logic [N_JOB_SLOTS-1:0] kill_now;
  logic [N_JOB_SLOTS-1:0] kill_in;
  logic rmw_parity_err;
  logic rmw_parity_event;
  logic drain_parity_hit;
  logic drain_parity_event;
  logic [SLOT_W-1:0] rmw_parity_job;
  logic [SLOT_W-1:0] drain_parity_job;
  logic parity_wait_r;
  logic [SLOT_W-1:0] parity_wait_slot_r;

  // code block setup
  cb_state_e cb_state_r;
  logic [C_W-1:0] cb_r;
  logic [K_W-1:0] cb_k_r;
  logic [K_IDX_W-1:0] cb_k_idx_r;
  logic [G_W-1:0] cb_e_r;
  logic [ROW_W-1:0] cb_rows_r;
  logic [COL_W-1:0] cb_nd_r;
  logic [N_COLS-1:0] null_sys_r;
  logic [N_COLS-1:0] null_d2_r;
  logic [N_COLS-1:0] last_d2_r;
  cb_hdr_t cb_hdr;
  logic free_found;
  logic free_slot;
  logic cb_start;
  logic acc_slot_r;

  // staging slots
  slot_state_e [N_STAGE_SLOTS-1:0] ss_r;
  logic [N_STAGE_SLOTS-1:0][SLOT_W-1:0] ss_job_r;
  logic [N_STAGE_SLOTS-1:0][ROW_W-1:0] ss_rows_r;
  logic [N_STAGE_SLOTS-1:0][COL_W-1:0] ss_nd_r;
  cb_hdr_t [N_STAGE_SLOTS-1:0] ss_hdr_r;
  logic [N_STAGE_SLOTS-1:0][SETTLE_W-1:0] ss_settle_r;
  logic [N_STAGE_SLOTS-1:0] ss_abort_r;
  logic [N_STAGE_SLOTS-1:0][HALF_ADDR_W-1:0] ss_clear_addr_r;
  logic [N_STAGE_SLOTS-1:0] ss_clear_done;
  logic [N_STAGE_SLOTS-1:0] ss_owned_r;
  logic [N_STAGE_SLOTS-1:0] ss_abort;
  logic [N_STAGE_SLOTS-1:0] ss_holds;
  logic [STAGE_SLOT_W-1:0] stage_used;
  logic init_done_r;

  // drain order
  logic [1:0] order_count_r;
  logic [N_STAGE_SLOTS-1:0] order_r;
  logic drain_slot_r;
  logic drain_start;
  logic drain_abort;
  logic drain_active;
  logic drain_done;
  logic drain_parity_err;
  logic drain_held;
  logic drain_rd_en;
  logic [BANK_ADDR_W-1:0] drain_rd_addr;
  half_loc_t drain_loc;
  logic drain_half_r;
  logic [N_PLANES-1:0][N_BANKS-1:0][ENTRY_W-1:0] drain_rd_data;

  // accumulation
  logic acc_active;
  logic acc_done;
  logic acc_flush;
  logic acc_llr_valid;
  logic acc_llr_ready;
  logic [N_LANES-1:0] req_valid;
  acc_req_t [N_LANES-1:0] req;
  logic [N_LANES-1:0] rmw_valid_r;
  acc_req_t [N_LANES-1:0] rmw_req_r;
  logic rmw_slot_r;
  half_loc_t [N_LANES-1:0] req_loc;
  half_loc_t [N_LANES-1:0] rmw_loc;
  logic rmw_merged;
  logic [N_LANES-1:0] rmw_write;
  logic [N_LANES-1:0][WORD_W-1:0] rmw_word;
  logic [N_LANES-1:0][WORD_W-1:0] rmw_new_word;
  logic [N_LANES-1:0][ENTRY_W-1:0] rmw_old;
  logic [N_LANES-1:0][ENTRY_W-1:0] rmw_new;
  logic signed [STAGE_W:0] rmw_sum_wide;
  logic [N_LANES-1:0] rmw_parity_bad;
  logic inject_arm_r;
  logic [WORD_W-1:0] inject_mask;

  // memories, two macros per bank
  logic [N_STAGE_SLOTS-1:0][N_BANKS-1:0][N_HALVES-1:0] ram_read;
  logic [N_STAGE_SLOTS-1:0][N_BANKS-1:0][N_HALVES-1:0] ram_write;
  logic [N_STAGE_SLOTS-1:0][N_BANKS-1:0][N_HALVES-1:0][HALF_ADDR_W-1:0] ram_addr;
  logic [N_STAGE_SLOTS-1:0][N_BANKS-1:0][N_HALVES-1:0][WORD_W-1:0] ram_wdata;
  logic [N_STAGE_SLOTS-1:0][N_BANKS-1:0][N_HALVES-1:0][WORD_W-1:0] ram_rdata;

  // segmentation
  mh_seg u_seg (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_seg_valid     (i_seg_valid),
      .o_seg_ready     (o_seg_ready),
      .i_seg_tb_size   (i_seg_tb_size),
      .i_seg_modulation(i_seg_modulation),
      .i_seg_num_rb    (i_seg_num_rb),
      .o_seg_rsp_valid (o_seg_rsp_valid),
      .o_seg_legal     (o_seg_legal),
      .o_seg           (o_seg)
  );

  // kill and parity decode
  always_comb begin
    kill_in = '0;
    if (i_kill_valid) kill_in[i_kill_slot] = 1'b1;
    kill_now = kill_in;
    if (rmw_parity_err) kill_now[rmw_parity_job] = 1'b1;
    if (drain_parity_hit) kill_now[drain_parity_job] = 1'b1;
  end

  // a block on the drain output is held until the job's kill, even after its own parity error
  always_comb begin
    for (int i = 0; i < N_STAGE_SLOTS; i++) begin
      if (ss_r[i] == SS_DRAIN) ss_abort[i] = kill_in[ss_job_r[i]];
      else ss_abort[i] = kill_now[ss_job_r[i]] && ss_r[i] inside {SS_ACC, SS_SETTLE, SS_FULL};
    end
  end

  // job queue
  assign o_be_job_ready = !queue_valid_r[JOB_QUEUE_DEPTH-1] && init_done_r;
  assign job_take = i_be_job_valid && o_be_job_ready;
  assign job_pop = queue_valid_r[0] && !queue_kill[0] && !cur_valid_r && !load_valid_r;

  // Parity kills only ever name jobs that hold a staging slot, so the queue follows i_kill alone.
  // At most one entry matches, because queued slots are distinct.
  always_comb begin
    for (int j = 0; j < JOB_QUEUE_DEPTH; j++) begin
      queue_kill[j] = i_kill_valid && queue_valid_r[j] && queue_slot_r[j] == i_kill_slot;
    end
    for (int j = 0; j < JOB_QUEUE_DEPTH; j++) begin
      queue_kill_upto[j] = |(queue_kill << (JOB_QUEUE_DEPTH - 1 - j));
    end
  end

  // Close the gaps left by the pop and the kill. An entry moves down by the number of entries
  // removed at or below its new place, at most two.
  always_comb begin
    logic [JOB_QUEUE_DEPTH+1:0] valid_pad;
    logic [JOB_QUEUE_DEPTH+1:0][SLOT_W-1:0] slot_pad;
    logic [JOB_QUEUE_DEPTH:0] upto_pad;
    logic upto;
    valid_pad = {2'b00, queue_valid_r};
    slot_pad  = {{2 * SLOT_W{1'b0}}, queue_slot_r};
    upto_pad  = {queue_kill_upto[JOB_QUEUE_DEPTH-1], queue_kill_upto};
    for (int j = 0; j < JOB_QUEUE_DEPTH; j++) begin
      upto = job_pop ? upto_pad[j+1] : upto_pad[j];
      case ({
        job_pop, upto
      })
        2'b00: begin
          queue_valid_shift[j] = valid_pad[j];
          queue_slot_shift[j]  = slot_pad[j];
        end
        2'b01, 2'b10: begin
          queue_valid_shift[j] = valid_pad[j+1];
          queue_slot_shift[j]  = slot_pad[j+1];
        end
        default: begin
          queue_valid_shift[j] = valid_pad[j+2];
          queue_slot_shift[j]  = slot_pad[j+2];
        end
      endcase
    end
    for (int j = 0; j < JOB_QUEUE_DEPTH; j++) begin
      queue_push_at[j] = job_take && !queue_valid_shift[j] && (j == 0 || queue_valid_shift[j-1]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) queue_valid_r <= '0;
    else queue_valid_r <= queue_valid_shift | queue_push_at;
  end

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < JOB_QUEUE_DEPTH; j++) begin
      queue_slot_r[j] <= queue_push_at[j] ? i_be_job.slot : queue_slot_shift[j];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queued_r <= '0;
    end else begin
      logic [N_JOB_SLOTS-1:0] queued;
      queued = queued_r & ~kill_in;
      if (job_pop) queued[queue_slot_r[0]] = 1'b0;
      if (job_take) queued[i_be_job.slot] = 1'b1;
      queued_r <= queued;
    end
  end

  // queued jobs, by slot
  mh_ram_1r1w #(
      .WIDTH($bits(be_job_t)),
      .DEPTH(N_JOB_SLOTS)
  ) u_job_ram (
      .i_clk  (i_clk),
      .i_we   (job_take),
      .i_waddr(i_be_job.slot),
      .i_wdata(i_be_job),
      .i_re   (job_pop),
      .i_raddr(queue_slot_r[0]),
      .o_rdata(load_job)
  );

  // current job, loaded from the queue in the cycle after the pop
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_valid_r <= 1'b0;
      cur_valid_r <= 1'b0;
      killed_r <= '0;
    end else begin
      killed_r <= killed_r | kill_now;
      if (job_take) killed_r[i_be_job.slot] <= 1'b0;
      load_valid_r <= job_pop;
      if (cur_valid_r && kill_now[cur_r.slot]) cur_valid_r <= 1'b0;
      else if (cb_state_r == CB_RUN && acc_done && cb_r == cur_r.seg.c - 1'b1) cur_valid_r <= 1'b0;
      else if (load_valid_r && !kill_now[load_slot_r]) cur_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (job_pop) load_slot_r <= queue_slot_r[0];
    if (load_valid_r) cur_r <= load_job;
  end

  // llr routing; groups of a killed job are dropped
  assign acc_llr_valid = i_llr_valid && cur_valid_r && i_llr.slot == cur_r.slot &&
      cb_state_r == CB_RUN && !killed_r[i_llr.slot];
  assign o_llr_ready = killed_r[i_llr.slot] ||
      (cur_valid_r && i_llr.slot == cur_r.slot && cb_state_r == CB_RUN && acc_llr_ready);

  // code block sequencing
  assign acc_flush = cur_valid_r && kill_now[cur_r.slot];
  assign free_found = ss_r[0] == SS_FREE || ss_r[1] == SS_FREE;
  assign free_slot = ss_r[0] != SS_FREE;
  assign cb_start = cb_state_r == CB_WAIT_SLOT && free_found && !acc_flush;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cb_state_r <= CB_IDLE;
      cb_r <= '0;
    end else if (acc_flush) begin
      cb_state_r <= CB_IDLE;
    end else begin
      case (cb_state_r)
        CB_IDLE:
        if (cur_valid_r) begin
          cb_state_r <= CB_PARAM;
          cb_r <= '0;
        end
        CB_PARAM: cb_state_r <= CB_MASK;
        CB_MASK: cb_state_r <= CB_WAIT_SLOT;
        CB_WAIT_SLOT: if (cb_start) cb_state_r <= CB_RUN;
        CB_RUN:
        if (acc_done) begin
          if (cb_r == cur_r.seg.c - 1'b1) cb_state_r <= CB_IDLE;
          else begin
            cb_state_r <= CB_PARAM;
            cb_r <= cb_r + 1'b1;
          end
        end
        default: cb_state_r <= CB_IDLE;
      endcase
    end
  end

  // block geometry
  always_ff @(posedge i_clk) begin
    if (cb_state_r == CB_PARAM) begin
      if (cb_r < cur_r.seg.c_minus) begin
        cb_k_r <= cur_r.seg.k_minus;
        cb_k_idx_r <= cur_r.seg.k_minus_idx;
        cb_rows_r <= ROW_W'((cur_r.seg.k_minus + K_W'(35)) >> 5);
      end else begin
        cb_k_r <= cur_r.seg.k_plus;
        cb_k_idx_r <= cur_r.seg.k_plus_idx;
        cb_rows_r <= ROW_W'((cur_r.seg.k_plus + K_W'(35)) >> 5);
      end
      cb_e_r <= (cb_r < cur_r.seg.n_small) ? cur_r.seg.e_small : cur_r.seg.e_large;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cb_state_r == CB_MASK) begin
      cb_nd_r <= COL_W'(K_W'({cb_rows_r, 5'b00000}) - cb_k_r - K_W'(4));
      for (int j = 0; j < N_COLS; j++) begin
        null_sys_r[j] <= K_W'(i_colperm[j]) < K_W'({cb_rows_r, 5'b00000}) - cb_k_r - K_W'(4);
        null_d2_r[j] <= K_W'(i_colperm[j]) + K_W'(1) <
            K_W'({cb_rows_r, 5'b00000}) - cb_k_r - K_W'(4);
        last_d2_r[j] <= i_colperm[j] == 5'(N_COLS - 1);
      end
    end
  end

  always_comb begin
    cb_hdr = '0;
    cb_hdr.slot = cur_r.slot;
    cb_hdr.cb = cb_r;
    cb_hdr.c = cur_r.seg.c;
    cb_hdr.k = cb_k_r;
    cb_hdr.k_idx = cb_k_idx_r;
    cb_hdr.filler = (cb_r == '0) ? cur_r.seg.filler : '0;
    cb_hdr.harq_proc = cur_r.harq_proc;
    cb_hdr.harq_mode = cur_r.harq_mode;
    cb_hdr.tb_size = cur_r.tb_size;
    cb_hdr.out_addr = cur_r.out_addr;
    cb_hdr.last_cb = cb_r == cur_r.seg.c - 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (cb_start) acc_slot_r <= free_slot;
  end

  mh_rrec_acc u_acc (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (cb_start),
      .i_rows     (cb_rows_r),
      .i_start_col(i_rv_col[cur_r.rv]),
      .i_e        (cb_e_r),
      .i_null_sys (null_sys_r),
      .i_null_d2  (null_d2_r),
      .i_last_d2  (last_d2_r),
      .i_flush    (acc_flush),
      .o_active   (acc_active),
      .o_done     (acc_done),
      .i_llr_valid(acc_llr_valid),
      .o_llr_ready(acc_llr_ready),
      .i_llr_count(i_llr.count),
      .i_llr      (i_llr.llr),
      .o_req_valid(req_valid),
      .o_req      (req),
      .o_conflict (o_conflict)
  );

  // Read-modify-write of the accumulators. The sum is written back in the cycle after the read,
  // so the macro is free again for the next read. A v1 and v2 pair in one word is one access.
  always_comb begin
    for (int l = 0; l < N_LANES; l++) begin
      rmw_loc[l] = locate(rmw_req_r[l].addr);
      rmw_word[l] = ram_rdata[rmw_slot_r][rmw_req_r[l].bank][rmw_loc[l].half];
      rmw_old[l] = rmw_word[l][rmw_req_r[l].plane*ENTRY_W+:ENTRY_W];
      rmw_parity_bad[l] = rmw_valid_r[l] && (^rmw_old[l]);
      rmw_new[l] = with_parity(rmw_old[l][STAGE_W-1:0] + STAGE_W'(rmw_req_r[l].llr), 1'b0);
    end
  end

  assign rmw_merged = rmw_valid_r[1] && rmw_req_r[1].bank == rmw_req_r[0].bank &&
      rmw_req_r[1].addr == rmw_req_r[0].addr;

  assign rmw_write = {rmw_valid_r[1] && !rmw_merged, rmw_valid_r[0]};

  always_comb begin
    for (int l = 0; l < N_LANES; l++) begin
      rmw_new_word[l] = rmw_word[l];
      rmw_new_word[l][rmw_req_r[l].plane*ENTRY_W+:ENTRY_W] = rmw_new[l];
    end
    if (rmw_merged) rmw_new_word[0][rmw_req_r[1].plane*ENTRY_W+:ENTRY_W] = rmw_new[1];
    rmw_new_word[0] = rmw_new_word[0] ^ inject_mask;
  end

  assign rmw_sum_wide = (STAGE_W + 1)'($signed(
      rmw_old[0][STAGE_W-1:0]
  )) + (STAGE_W + 1)'($signed(
      rmw_req_r[0].llr
  ));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rmw_valid_r  <= '0;
      inject_arm_r <= 1'b0;
    end else begin
      rmw_valid_r <= req_valid;
      if (i_parity_inject) inject_arm_r <= 1'b1;
      else if (i_parity_clear || rmw_valid_r[0]) inject_arm_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    rmw_req_r  <= req;
    rmw_slot_r <= acc_slot_r;
  end

  assign inject_mask = WORD_W'(inject_arm_r) << (rmw_req_r[0].plane * ENTRY_W + STAGE_W);
  assign o_parity_injected = inject_arm_r && rmw_valid_r[0];

  // parity events, at most one per job
  assign rmw_parity_job = ss_job_r[rmw_slot_r];
  assign drain_parity_job = ss_job_r[drain_slot_r];
  assign rmw_parity_err = init_done_r && |rmw_parity_bad;
  assign drain_parity_hit = init_done_r && drain_parity_err;
  assign rmw_parity_event = rmw_parity_err && !killed_r[rmw_parity_job];
  assign drain_parity_event = drain_parity_hit && !killed_r[drain_parity_job] &&
      !(rmw_parity_event && rmw_parity_job == drain_parity_job);

  // The port carries one event per cycle, so a drain error that meets an accumulator error of
  // another job goes out in the next cycle. The held drain depends on the kill that follows it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_parity_err_valid <= 1'b0;
      parity_wait_r <= 1'b0;
    end else begin
      o_parity_err_valid <= parity_wait_r || rmw_parity_event || drain_parity_event;
      parity_wait_r <= rmw_parity_event && drain_parity_event;
    end
  end

  always_ff @(posedge i_clk) begin
    if (parity_wait_r) o_parity_err_slot <= parity_wait_slot_r;
    else if (rmw_parity_event) o_parity_err_slot <= rmw_parity_job;
    else o_parity_err_slot <= drain_parity_job;
    parity_wait_slot_r <= drain_parity_job;
  end

  // memory ports
  always_comb begin
    for (int l = 0; l < N_LANES; l++) req_loc[l] = locate(req[l].addr);
    drain_loc = locate(drain_rd_addr);
  end

  always_comb begin
    ram_read  = '0;
    ram_write = '0;
    ram_addr  = '0;
    ram_wdata = '0;
    for (int s = 0; s < N_STAGE_SLOTS; s++) begin
      for (int b = 0; b < N_BANKS; b++) begin
        for (int h = 0; h < N_HALVES; h++) begin
          if (drain_rd_en && drain_slot_r == 1'(s) && drain_loc.half == 1'(h)) begin
            ram_read[s][b][h] = 1'b1;
            ram_addr[s][b][h] = drain_loc.addr;
          end
          for (int l = 0; l < N_LANES; l++) begin
            if (req_valid[l] && acc_slot_r == 1'(s) && req[l].bank == 2'(b) &&
                req_loc[l].half == 1'(h)) begin
              ram_read[s][b][h] = 1'b1;
              ram_addr[s][b][h] = req_loc[l].addr;
            end
            if (rmw_write[l] && rmw_slot_r == 1'(s) && rmw_req_r[l].bank == 2'(b) &&
                rmw_loc[l].half == 1'(h)) begin
              ram_write[s][b][h] = 1'b1;
              ram_addr[s][b][h]  = rmw_loc[l].addr;
              ram_wdata[s][b][h] = rmw_new_word[l];
            end
          end
          if (ss_r[s] == SS_CLEAR) begin
            ram_write[s][b][h] = 1'b1;
            ram_addr[s][b][h]  = ss_clear_addr_r[s];
            ram_wdata[s][b][h] = '0;
          end
        end
      end
    end
  end

  for (genvar s = 0; s < N_STAGE_SLOTS; s++) begin : g_slot
    mh_rrec_slot_ram u_ram (
        .i_clk  (i_clk),
        .i_en   (ram_read[s] | ram_write[s]),
        .i_we   (ram_write[s]),
        .i_addr (ram_addr[s]),
        .i_wdata(ram_wdata[s]),
        .o_rdata(ram_rdata[s])
    );
  end

  always_ff @(posedge i_clk) begin
    if (drain_rd_en) drain_half_r <= drain_loc.half;
  end

  always_comb begin
    for (int p = 0; p < N_PLANES; p++) begin
      for (int b = 0; b < N_BANKS; b++) begin
        drain_rd_data[p][b] = ram_rdata[drain_slot_r][b][drain_half_r][p*ENTRY_W+:ENTRY_W];
      end
    end
  end

  // staging slot life cycle; the clear sweep writes both halves of a bank at once
  always_comb begin
    for (int s = 0; s < N_STAGE_SLOTS; s++) begin
      ss_clear_done[s] = ROW_W'(ss_clear_addr_r[s] >> GRP_W) == (ss_rows_r[s] - 1'b1) >> 1 &&
          &ss_clear_addr_r[s][GRP_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < N_STAGE_SLOTS; s++) begin
        ss_r[s] <= SS_CLEAR;
        ss_rows_r[s] <= ROW_W'(ROWS_MAX);
        ss_clear_addr_r[s] <= '0;
        ss_settle_r[s] <= '0;
        ss_abort_r[s] <= 1'b0;
      end
    end else begin
      for (int s = 0; s < N_STAGE_SLOTS; s++) begin
        case (ss_r[s])
          SS_FREE:
          if (cb_start && free_slot == 1'(s)) begin
            ss_r[s] <= SS_ACC;
            ss_rows_r[s] <= cb_rows_r;
            ss_abort_r[s] <= 1'b0;
          end
          SS_ACC:
          if (ss_abort[s] || (acc_done && acc_slot_r == 1'(s))) begin
            ss_r[s] <= SS_SETTLE;
            ss_settle_r[s] <= SETTLE_W'(SETTLE_CYCLES - 1);
            ss_abort_r[s] <= ss_abort[s];
          end
          SS_SETTLE: begin
            if (ss_abort[s]) ss_abort_r[s] <= 1'b1;
            if (ss_settle_r[s] != '0) ss_settle_r[s] <= ss_settle_r[s] - 1'b1;
            else if (ss_abort_r[s] || ss_abort[s]) ss_r[s] <= SS_CLEAR;
            else ss_r[s] <= SS_FULL;
          end
          SS_FULL:
          if (ss_abort[s]) ss_r[s] <= SS_CLEAR;
          else if (drain_start && order_r[0] == 1'(s)) ss_r[s] <= SS_DRAIN;
          SS_DRAIN: if (ss_abort[s] || drain_done) ss_r[s] <= SS_CLEAR;
          SS_CLEAR: begin
            ss_clear_addr_r[s] <= ss_clear_addr_r[s] + 1'b1;
            if (ss_clear_done[s]) begin
              ss_r[s] <= SS_FREE;
              ss_clear_addr_r[s] <= '0;
            end
          end
          default: ss_r[s] <= SS_FREE;
        endcase
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < N_STAGE_SLOTS; s++) begin
      if (cb_start && free_slot == 1'(s)) begin
        ss_job_r[s] <= cur_r.slot;
        ss_nd_r[s]  <= cb_nd_r;
        ss_hdr_r[s] <= cb_hdr;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) init_done_r <= 1'b0;
    else if (ss_r[0] == SS_FREE && ss_r[1] == SS_FREE) init_done_r <= 1'b1;
  end

  // blocks drain in the order they filled
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      order_count_r <= '0;
      order_r <= '0;
    end else begin
      logic [1:0] count;
      logic [N_STAGE_SLOTS-1:0] order;
      count = order_count_r;
      order = order_r;
      if (drain_start) begin
        order[0] = order[1];
        count = count - 1'b1;
      end
      for (int s = 0; s < N_STAGE_SLOTS; s++) begin
        if (ss_r[s] == SS_FULL && ss_abort[s] && !(drain_start && order_r[0] == 1'(s))) begin
          if (count == 2'd2 && order[0] == 1'(s)) order[0] = order[1];
          count = count - 1'b1;
        end
      end
      for (int s = 0; s < N_STAGE_SLOTS; s++) begin
        if (ss_r[s] == SS_SETTLE && ss_settle_r[s] == '0 && !ss_abort_r[s] && !ss_abort[s]) begin
          order[count[0]] = 1'(s);
          count = count + 1'b1;
        end
      end
      order_count_r <= count;
      order_r <= order;
    end
  end

  assign drain_start = !drain_active && order_count_r != '0 && ss_r[order_r[0]] == SS_FULL &&
      !ss_abort[order_r[0]];

  always_ff @(posedge i_clk) begin
    if (drain_start) drain_slot_r <= order_r[0];
  end

  assign drain_abort = drain_active && ss_abort[drain_slot_r];

  mh_rrec_drain u_drain (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (drain_start),
      .i_rows      (ss_rows_r[order_r[0]]),
      .i_nd        (ss_nd_r[order_r[0]]),
      .i_hdr       (ss_hdr_r[order_r[0]]),
      .i_colperm   (i_colperm),
      .i_abort     (drain_abort),
      .i_restart   (i_stg_rerun),
      .o_active    (drain_active),
      .o_done      (drain_done),
      .o_parity_err(drain_parity_err),
      .o_held      (drain_held),
      .o_rd_en     (drain_rd_en),
      .o_rd_addr   (drain_rd_addr),
      .i_rd_data   (drain_rd_data),
      .o_stg_valid (o_stg_valid),
      .i_stg_ready (i_stg_ready),
      .o_stg_hdr   (o_stg_hdr),
      .o_stg       (o_stg)
  );

  // slots held, up to the end of the clear sweep after a block
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ss_owned_r <= '0;
    end else begin
      for (int s = 0; s < N_STAGE_SLOTS; s++) begin
        if (cb_start && free_slot == 1'(s)) ss_owned_r[s] <= 1'b1;
        else if (ss_r[s] == SS_CLEAR && ss_clear_done[s]) ss_owned_r[s] <= 1'b0;
      end
    end
  end

  always_comb begin
    o_busy = queued_r;
    if (load_valid_r) o_busy[load_slot_r] = 1'b1;
    if (cur_valid_r) o_busy[cur_r.slot] = 1'b1;
    for (int s = 0; s < N_STAGE_SLOTS; s++) begin
      if (ss_owned_r[s]) o_busy[ss_job_r[s]] = 1'b1;
    end
  end

  // staging level
  always_comb begin
    stage_used = '0;
    for (int s = 0; s < N_STAGE_SLOTS; s++) begin
      ss_holds[s] = ss_r[s] inside {SS_ACC, SS_SETTLE, SS_FULL, SS_DRAIN};
      stage_used  = stage_used + STAGE_SLOT_W'(ss_holds[s]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_stage_used <= '0;
    else o_stage_used <= stage_used;
  end

  assign o_init_done = init_done_r;

`ifndef SYNTHESIS
  // cycles a drain has held its block after its own parity error
  logic [HELD_W-1:0] held_cycles_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !drain_held || kill_in[ss_job_r[drain_slot_r]]) held_cycles_r <= '0;
    else if (held_cycles_r <= HELD_W'(HELD_KILL_CYCLES)) held_cycles_r <= held_cycles_r + 1'b1;
  end

  a_held_drain_killed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      held_cycles_r <= HELD_W'(HELD_KILL_CYCLES));
  a_parity_event_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      parity_wait_r |-> !rmw_parity_event && !drain_parity_event);
  // mh_ctl withdraws an offer in the cycle that the job's kill arrives
  a_be_job_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_be_job_valid && !o_be_job_ready |=> (i_be_job_valid && $stable(
      i_be_job
  )) || (i_kill_valid && (i_kill_slot == $past(
      i_be_job.slot
  ))));
  a_llr_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_llr_valid && !o_llr_ready && !kill_now[i_llr.slot] |=> i_llr_valid && $stable(
      i_llr
  ));
  a_stg_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_stg_valid && !i_stg_ready && !drain_abort && !i_stg_rerun |=> o_stg_valid && $stable(
      o_stg
  ) && $stable(
      o_stg_hdr
  ));
  a_one_accumulating_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(ss_r[0] == SS_ACC && ss_r[1] == SS_ACC));
  a_acc_slot_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      |req_valid |-> ss_r[acc_slot_r] inside {SS_ACC, SS_SETTLE});
  a_write_slot_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      |rmw_write |-> ss_r[rmw_slot_r] inside {SS_ACC, SS_SETTLE});
  a_exact_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rmw_valid_r[0] && !rmw_parity_bad[0] |->
      rmw_sum_wide[STAGE_W] == rmw_sum_wide[STAGE_W-1]);
  a_acc_runs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cb_state_r == CB_RUN && !$past(
      cb_start
  ) |-> acc_active);
  a_one_access_per_macro :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (ram_read & ram_write) == '0);
  a_owned_covers_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (ss_holds & ~ss_owned_r) == '0);
  a_stage_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_stage_used <= STAGE_SLOT_W'(N_STAGE_SLOTS));
  a_drain_reads_full_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      drain_rd_en |-> ss_r[drain_slot_r] == SS_DRAIN);
  a_order_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) order_count_r <= 2'd2);
  // admission order and kills, for the queue checks
  logic [31:0] take_count_r;
  logic [N_JOB_SLOTS-1:0][31:0] take_stamp_r;
  logic [31:0] pop_stamp_r;
  logic pop_seen_r;
  logic kill_seen_r;
  logic [SLOT_W-1:0] kill_seen_slot_r;
  logic queue_in_order;
  logic queue_distinct;
  logic [N_JOB_SLOTS-1:0] queue_decoded;
  logic [N_JOB_SLOTS-1:0] parity_only_kill;
  logic [N_JOB_SLOTS-1:0] waiting;
  logic [N_JOB_SLOTS-1:0] held;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      take_count_r <= '0;
      pop_seen_r   <= 1'b0;
      kill_seen_r  <= 1'b0;
    end else begin
      if (job_take) begin
        take_stamp_r[i_be_job.slot] <= take_count_r;
        take_count_r <= take_count_r + 1'b1;
      end
      if (job_pop) begin
        pop_stamp_r <= take_stamp_r[queue_slot_r[0]];
        pop_seen_r  <= 1'b1;
      end
      kill_seen_r <= i_kill_valid;
    end
    kill_seen_slot_r <= i_kill_slot;
  end

  always_comb begin
    queue_in_order = 1'b1;
    queue_decoded  = '0;
    for (int j = 0; j < JOB_QUEUE_DEPTH; j++) begin
      if (queue_valid_r[j]) queue_decoded[queue_slot_r[j]] = 1'b1;
      if (j > 0 && queue_valid_r[j] &&
          take_stamp_r[queue_slot_r[j]] <= take_stamp_r[queue_slot_r[j-1]])
        queue_in_order = 1'b0;
    end
    queue_distinct = queue_decoded == queued_r && $countones(queued_r) == $countones(queue_valid_r);
    parity_only_kill = kill_now & ~kill_in;
    waiting = queued_r;
    if (load_valid_r) waiting[load_slot_r] = 1'b1;
    held = waiting;
    if (cur_valid_r) held[cur_r.slot] = 1'b1;
  end

  a_queue_gap_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (queue_valid_r & (queue_valid_r + 1'b1)) == '0);
  a_queue_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_distinct);
  // every queued job holds its own slot, so an offer never finds the queue full
  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_be_job_valid && init_done_r |-> !queue_valid_r[JOB_QUEUE_DEPTH-1]);
  a_queue_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_in_order);
  a_pop_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      job_pop && pop_seen_r |-> take_stamp_r[queue_slot_r[0]] > pop_stamp_r);
  a_take_free_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      job_take |-> !kill_in[i_be_job.slot] && !o_busy[i_be_job.slot]);
  // parity kills name only jobs with a staging slot, which the queue leaves out
  a_parity_kill_not_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (parity_only_kill & waiting) == '0);
  a_killed_job_leaves :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) kill_seen_r |-> !held[kill_seen_slot_r]);
  a_job_ends_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cb_state_r == CB_RUN && acc_done && cb_r == cur_r.seg.c - 1'b1 |-> i_llr_valid == 1'b0 ||
      i_llr.slot != cur_r.slot);
`endif

endmodule
