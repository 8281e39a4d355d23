module tb_rrec;
  import mh_pkg::*;

  localparam int WATCHDOG = 3_000_000;
  localparam int MAX_JOBS = 320;
  localparam int MAX_LLR = 800_000;
  localparam int MAX_TABLES = 8;
  localparam int RERUN_SLOT = 10;
  localparam int RERUN_BEAT = 50;
  localparam int LATE_KILL = 40;
  localparam int KILL_QUEUE = 16;
  localparam int WITHDRAW_BEFORE = 1;
  localparam int WITHDRAW_REARM = 2;
  localparam int WITHDRAW_PART = 3;
  localparam int WITHDRAW_GROUP = 5;

  `include "mh_tb_random.svh"

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;

  logic be_job_valid;
  logic be_job_ready;
  be_job_t be_job;
  logic llr_valid;
  logic llr_ready;
  llr_grp_t llr;
  logic [31:0][4:0] colperm;
  logic [3:0][6:0] rv_col;
  logic stg_valid;
  logic stg_ready;
  logic ready_r;
  cb_hdr_t stg_hdr;
  stage_beat_t stg;
  logic init_done;
  logic seg_ready;
  logic seg_rsp_valid;
  logic seg_legal;
  seg_t seg_rsp;
  logic parity_inject;
  logic parity_clear;
  logic dut_parity_inject;
  logic dut_parity_clear;
  logic parity_injected;
  logic parity_err_valid;
  logic [SLOT_W-1:0] parity_err_slot;
  logic kill_valid;
  logic [SLOT_W-1:0] kill_slot;
  logic [N_JOB_SLOTS-1:0] busy;
  logic conflict;
  logic stg_rerun = 1'b0;
  bit rerun_done = 0;
  bit rerun_pending = 0;

  mh_rrec u_dut (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_be_job_valid    (be_job_valid),
      .o_be_job_ready    (be_job_ready),
      .i_be_job          (be_job),
      .i_llr_valid       (llr_valid),
      .o_llr_ready       (llr_ready),
      .i_llr             (llr),
      .i_colperm         (colperm),
      .i_rv_col          (rv_col),
      .o_stg_valid       (stg_valid),
      .i_stg_ready       (stg_ready),
      .o_stg_hdr         (stg_hdr),
      .o_stg             (stg),
      .i_stg_rerun       (stg_rerun),
      .o_init_done       (init_done),
      .i_seg_valid       (1'b0),
      .o_seg_ready       (seg_ready),
      .i_seg_tb_size     ('0),
      .i_seg_modulation  (MOD_QPSK),
      .i_seg_num_rb      ('0),
      .o_seg_rsp_valid   (seg_rsp_valid),
      .o_seg_legal       (seg_legal),
      .o_seg             (seg_rsp),
      .i_parity_inject   (dut_parity_inject),
      .i_parity_clear    (dut_parity_clear),
      .o_parity_injected (parity_injected),
      .o_parity_err_valid(parity_err_valid),
      .o_parity_err_slot (parity_err_slot),
      .i_kill_valid      (kill_valid),
      .i_kill_slot       (kill_slot),
      .o_busy            (busy),
      .o_conflict        (conflict)
  );

  always #1 i_clk = ~i_clk;

  // one generator for the output ready, one for the drivers
  random_source ready_random;
  random_source driver_random;
  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    ready_random  = new(seed, 1);
    driver_random = new(seed, 2);
  end

  // job list
  int n_jobs = 0;
  int job_slot[MAX_JOBS];
  int job_qm[MAX_JOBS];
  int job_rv[MAX_JOBS];
  int job_c[MAX_JOBS];
  int job_c_minus[MAX_JOBS];
  int job_k_plus[MAX_JOBS];
  int job_k_minus[MAX_JOBS];
  int job_kpi[MAX_JOBS];
  int job_kmi[MAX_JOBS];
  int job_e_small[MAX_JOBS];
  int job_e_large[MAX_JOBS];
  int job_n_small[MAX_JOBS];
  int job_total[MAX_JOBS];
  int job_kill_at[MAX_JOBS];
  int job_inject[MAX_JOBS];
  int job_stall[MAX_JOBS];
  int job_table[MAX_JOBS];
  int job_withdraw[MAX_JOBS];
  int job_burst[MAX_JOBS];
  int rv_table[MAX_TABLES][4];
  int n_tables = 0;
  int cur_table = 0;
  bit table_used[MAX_TABLES];
  logic [5:0] llr_mem[MAX_LLR];
  int n_llr = 0;
  int job_stalls[MAX_JOBS];
  int cur_job = 0;

  // expected blocks
  int exp_fd;
  int n_blocks_seen = 0;
  int n_beats = 0;
  int n_errors = 0;
  int n_conflicts = 0;
  int n_parity = 0;
  int cycle = 0;
  bit killed_slot[N_JOB_SLOTS];
  bit stall_mode = 0;
  bit done = 0;

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED: watchdog at cycle %0d, blocks %0d, beats %0d, errors %0d", cycle,
               n_blocks_seen, n_beats, n_errors);
      $finish;
    end
    if (i_rst_n && conflict) begin
      n_conflicts++;
      job_stalls[cur_job]++;
    end
  end

  task automatic error(input string msg);
    n_errors++;
    if (n_errors < 20) $display("error at cycle %0d: %s", cycle, msg);
  endtask

  // Register writes that the withdrawal cases place at a given cycle. Each withdraws the
  // injection held, and arms a new one where asked, as mh_regs presents a PARITY_INJECT write.
  int timed_write_at [2] = '{-1, -1};
  bit timed_write_arm[2] = '{0, 0};
  assign dut_parity_clear = parity_clear || cycle == timed_write_at[0] || cycle == timed_write_at[1];
  assign dut_parity_inject = parity_inject || (cycle == timed_write_at[0] && timed_write_arm[0]) ||
      (cycle == timed_write_at[1] && timed_write_arm[1]);

  task automatic parity_write(input bit arm);
    parity_clear  <= 1'b1;
    parity_inject <= arm;
    @(posedge i_clk);
    parity_clear  <= 1'b0;
    parity_inject <= 1'b0;
  endtask

  // every arm that is not withdrawn is used by exactly one later staging write, which the unit
  // reports; a write in the cycle of the store keeps that store and then applies
  int n_injected = 0;
  bit inject_pending = 0;
  always @(posedge i_clk) begin
    if (i_rst_n && parity_injected) begin
      n_injected++;
      if (!inject_pending) error("injected write reported without a pending arm");
    end
    if (!i_rst_n) inject_pending <= 0;
    else if (dut_parity_inject) inject_pending <= 1;
    else if (parity_injected || dut_parity_clear) inject_pending <= 0;
  end

  // parity errors are answered with a kill, as the controller would; an error found by the
  // drain of a job armed part way through (inject above 1) gets its kill LATE_KILL cycles later
  logic kill_req;
  logic [SLOT_W-1:0] kill_req_slot;
  logic late_kill;
  logic [SLOT_W-1:0] late_slot;
  int late_count = 0;
  int n_held_late = 0;
  bit late_seen = 0;
  always @(posedge i_clk) begin
    if (i_rst_n && parity_err_valid) begin
      n_parity++;
      if (job_inject_slot(int'(parity_err_slot)) == 0)
        error($sformatf("parity error on slot %0d", parity_err_slot));
      if (job_inject_slot(int'(parity_err_slot)) > 1) begin
        late_count <= LATE_KILL;
        late_slot  <= parity_err_slot;
        late_seen  <= 1;
      end
    end else if (late_count != 0) begin
      late_count <= late_count - 1;
    end
    if (i_rst_n && late_count != 0 && stg_valid && !stg_ready) n_held_late++;
  end

  // inject and stall marks of the job that last took each slot
  int slot_inject[N_JOB_SLOTS];
  int slot_stall [N_JOB_SLOTS];

  function automatic int job_inject_slot(input int slot);
    return slot_inject[slot];
  endfunction

  function automatic int job_stall_slot(input int slot);
    return slot_inject[slot] != 0 ? slot_stall[slot] : 0;
  endfunction

  assign late_kill = late_count == 1;

  // A kill of a job marked kill_at -3 goes out in the cycle the drain finds its parity error.
  // Every other kill joins a queue that sends one per cycle, so kills that meet are delayed,
  // never dropped.
  logic other_kill;
  logic [SLOT_W-1:0] other_kill_slot;
  bit other_kill_done = 0;
  int other_kill_job = -1;
  logic [SLOT_W-1:0] kill_q[KILL_QUEUE];
  int kill_q_head = 0;
  int kill_q_count = 0;
  int n_kills_delayed = 0;

  assign other_kill = i_rst_n && u_dut.drain_parity_err && other_kill_job >= 0 && !other_kill_done;
  assign other_kill_slot = SLOT_W'(other_kill_job >= 0 ? job_slot[other_kill_job] : 0);

  always_comb begin
    kill_valid = other_kill || kill_q_count != 0;
    kill_slot  = other_kill ? other_kill_slot : kill_q[kill_q_head];
  end

  always @(posedge i_clk) begin
    int head, count, pushed;
    head   = kill_q_head;
    count  = kill_q_count;
    pushed = 0;
    if (!other_kill && count != 0) begin
      head = (head + 1) % KILL_QUEUE;
      count--;
    end
    if (kill_req) begin
      kill_q[(head+count)%KILL_QUEUE] <= kill_req_slot;
      count++;
      pushed++;
    end
    if (parity_err_valid && job_inject_slot(int'(parity_err_slot)) == 1) begin
      kill_q[(head+count)%KILL_QUEUE] <= parity_err_slot;
      count++;
      pushed++;
    end
    if (late_kill) begin
      kill_q[(head+count)%KILL_QUEUE] <= late_slot;
      count++;
      pushed++;
    end
    if (pushed > 1 || (pushed == 1 && count > 1)) n_kills_delayed++;
    if (count > KILL_QUEUE) error("kill queue overflow");
    kill_q_head  <= head;
    kill_q_count <= count;
    if (other_kill) begin
      other_kill_done <= 1;
      if (!busy[other_kill_slot]) error("job killed at the parity error was no longer in the unit");
    end
  end

  // coincidence sweep: one job poisoned in its accumulation, one in its drain
  localparam int SWEEP_SPAN = 4;
  localparam int SWEEP_DRAIN_SLOT = 54;
  localparam int SWEEP_ACC_SLOT = 55;
  localparam int SWEEP_CALIBRATE = 600;
  localparam int SWEEP_BOUND = 4000;
  logic sweep_hold = 1'b0;
  bit sweep_on = 0;
  int sweep_reports[N_JOB_SLOTS];
  int sweep_report_cycle[N_JOB_SLOTS];
  int sweep_kill_cycle[N_JOB_SLOTS];
  int sweep_drain_cycle = -1;
  int sweep_other = 0;

  always @(posedge i_clk) begin
    if (i_rst_n && sweep_on) begin
      if (parity_err_valid) begin
        if (int'(parity_err_slot) == SWEEP_DRAIN_SLOT || int'(parity_err_slot) == SWEEP_ACC_SLOT) begin
          sweep_reports[parity_err_slot] <= sweep_reports[parity_err_slot] + 1;
          if (sweep_reports[parity_err_slot] == 0) sweep_report_cycle[parity_err_slot] <= cycle;
        end else sweep_other <= sweep_other + 1;
      end
      if (kill_valid && sweep_kill_cycle[kill_slot] < 0) sweep_kill_cycle[kill_slot] <= cycle;
      if (u_dut.drain_parity_err && sweep_drain_cycle < 0) sweep_drain_cycle <= cycle;
    end
  end

  // output ready with optional back-pressure; a block of a job armed part way through is taken
  // one cycle in four, so that a beat waits when the drain finds the error, and ready stays low
  // from that error until the late kill. The draw is made in every cycle, so that the sequence
  // does not depend on the cycle in which the driver sets stall_mode.
  always @(posedge i_clk) begin
    int draw;
    draw = ready_random.range(0, 2);
    ready_r <= !stall_mode || draw != 0;
  end
  assign stg_ready = !sweep_hold && (job_stall_slot(
      int'(stg_hdr.slot)
  ) == 2 || ((job_inject_slot(
      int'(stg_hdr.slot)
  ) > 1 ? cycle % 4 == 0 : ready_r) && !u_dut.drain_parity_err && late_count == 0 &&
      !(parity_err_valid && job_inject_slot(
      int'(parity_err_slot)
  ) > 1)));

  // After the drain finds a parity error, at most the beat already formed is taken, and the last
  // beat of that block never is.
  int poison_slot = -1;
  int poison_taken = 0;
  int n_poison_ready_high = 0;
  always @(posedge i_clk) begin
    if (i_rst_n && stg_valid && stg_ready && job_inject_slot(int'(stg_hdr.slot)) > 1 && stg.last)
      error($sformatf("slot %0d: last beat of a block with a parity error taken", stg_hdr.slot));
    if (i_rst_n && u_dut.drain_parity_err) begin
      poison_slot  <= int'(stg_hdr.slot);
      poison_taken <= 0;
      if (job_stall_slot(int'(stg_hdr.slot)) == 2) n_poison_ready_high++;
    end else if (poison_slot >= 0) begin
      if (kill_valid && int'(kill_slot) == poison_slot) begin
        poison_slot <= -1;
      end else if (stg_valid && stg_ready) begin
        if (poison_taken >= 1 || int'(stg_hdr.slot) != poison_slot)
          error($sformatf("slot %0d: beat taken after the parity error", stg_hdr.slot));
        poison_taken <= poison_taken + 1;
      end
    end
  end

  // a beat shown is held, with its data, until it is taken, the kill of its job or a rerun
  logic held_r = 1'b0;
  cb_hdr_t held_hdr_r;
  stage_beat_t held_beat_r;
  always @(posedge i_clk) begin
    if (i_rst_n && held_r && !(stg_valid && stg_hdr == held_hdr_r && stg == held_beat_r))
      error($sformatf(
            "slot %0d: staged beat withdrawn or changed before it was taken", held_hdr_r.slot));
    held_r <= i_rst_n && stg_valid && !stg_ready && !(kill_valid && kill_slot == stg_hdr.slot) &&
        !stg_rerun;
    held_hdr_r <= stg_hdr;
    held_beat_r <= stg;
  end

  // monitor
  int beat_in_block = 0;
  int cur_k = 0;
  int exp_d[3][6148];
  cb_hdr_t first_hdr;
  logic [3:0][2:0][STAGE_W-1:0] stg_sums;
  assign stg_sums = stg[$bits(stage_beat_t)-1:1];
  always @(posedge i_clk) begin
    if (i_rst_n && stg_valid && stg_ready && !killed_slot[stg_hdr.slot]) begin
      if (beat_in_block == 0 && !rerun_pending) begin
        string tag;
        int slot, cb, k, last_cb, d0, d1, d2;
        if ($fscanf(exp_fd, "%s %d %d %d %d\n", tag, slot, cb, k, last_cb) != 5) begin
          error("beat beyond the expected blocks");
        end else begin
          if (stg_hdr.slot != SLOT_W'(slot) || stg_hdr.cb != C_W'(cb) || stg_hdr.k != K_W'(k) ||
              stg_hdr.last_cb != last_cb[0])
            error($sformatf(
                  "header slot %0d cb %0d k %0d, expected %0d %0d %0d",
                  stg_hdr.slot,
                  stg_hdr.cb,
                  stg_hdr.k,
                  slot,
                  cb,
                  k
                  ));
          for (int t = 0; t < k + 4; t++) begin
            void'($fscanf(exp_fd, "%d %d %d\n", d0, d1, d2));
            exp_d[0][t] = d0;
            exp_d[1][t] = d1;
            exp_d[2][t] = d2;
          end
          cur_k = k;
          first_hdr = stg_hdr;
        end
      end
      if (stg_hdr != first_hdr) error("header changed inside a block");
      for (int s = 0; s < 4; s++) begin
        for (int p = 0; p < 3; p++) begin
          if (int'($signed(stg_sums[s][p])) != exp_d[p][4*beat_in_block+s])
            error($sformatf(
                  "block %0d step %0d stream %0d: got %0d expected %0d",
                  n_blocks_seen,
                  4 * beat_in_block + s,
                  p,
                  int'($signed(
                      stg_sums[s][p]
                  )),
                  exp_d[p][4*beat_in_block+s]
                  ));
        end
      end
      n_beats++;
      if (stg.last != (4 * (beat_in_block + 1) == cur_k + 4)) error("last flag misplaced");
      if (stg.last) begin
        beat_in_block = 0;
        n_blocks_seen++;
      end else begin
        beat_in_block++;
      end
    end
    // the consumer asks for the block again part way through
    if (i_rst_n && stg_rerun) begin
      beat_in_block = 0;
      rerun_pending = 1;
      rerun_done = 1;
    end else if (i_rst_n && stg_valid && stg_ready) begin
      rerun_pending = 0;
    end
    stg_rerun <= !rerun_done && !stg_rerun && stg_valid && stg_ready &&
        stg_hdr.slot == SLOT_W'(RERUN_SLOT) && beat_in_block == RERUN_BEAT;
  end

  initial begin
    int fd, n, v;
    int cols[32];
    fd = $fopen("rrec_tables.txt", "r");
    if (fd == 0) begin
      $display("TEST FAILED: rrec_tables.txt missing");
      $finish;
    end
    n = 0;
    for (int i = 0; i < 32; i++) n += $fscanf(fd, "%d", cols[i]);
    while (n_tables < MAX_TABLES && $fscanf(
        fd,
        "%d %d %d %d\n",
        rv_table[n_tables][0],
        rv_table[n_tables][1],
        rv_table[n_tables][2],
        rv_table[n_tables][3]
    ) == 4)
    n_tables++;
    $fclose(fd);
    if (n != 32 || n_tables == 0) begin
      $display("TEST FAILED: rrec_tables.txt unreadable");
      $finish;
    end
    for (int i = 0; i < 32; i++) colperm[i] = 5'(cols[i]);
    for (int i = 0; i < 4; i++) rv_col[i] = 7'(rv_table[0][i]);
    fd = $fopen("rrec_jobs.txt", "r");
    while ($fscanf(
        fd,
        "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d\n",
        job_slot[n_jobs],
        job_qm[n_jobs],
        job_rv[n_jobs],
        job_c[n_jobs],
        job_c_minus[n_jobs],
        job_k_plus[n_jobs],
        job_k_minus[n_jobs],
        job_kpi[n_jobs],
        job_kmi[n_jobs],
        job_e_small[n_jobs],
        job_e_large[n_jobs],
        job_n_small[n_jobs],
        job_total[n_jobs],
        job_kill_at[n_jobs],
        job_inject[n_jobs],
        job_stall[n_jobs],
        job_table[n_jobs],
        job_withdraw[n_jobs],
        job_burst[n_jobs]
    ) == 19)
    n_jobs++;
    $fclose(fd);
    fd = $fopen("rrec_llr.txt", "r");
    while ($fscanf(
        fd, "%d\n", v
    ) == 1) begin
      llr_mem[n_llr] = 6'(v);
      n_llr++;
    end
    $fclose(fd);
    exp_fd = $fopen("rrec_expect.txt", "r");
    if (n_jobs == 0 || n_llr == 0 || exp_fd == 0) begin
      $display("TEST FAILED: vector files missing");
      $finish;
    end
  end

  // one job of one code block with random soft values, the flip armed after arm_after groups;
  // feeding stops once the job's parity error is reported
  task automatic sweep_job(input int slot, input int k, input int k_idx, input int e,
                           input int arm_after, output int arm_cycle);
    be_job_t job;
    llr_grp_t g;
    int n;
    job = '0;
    job.slot = SLOT_W'(slot);
    job.modulation = MOD_QPSK;
    job.harq_proc = PROC_W'(slot);
    job.seg.c = C_W'(1);
    job.seg.k_plus = K_W'(k);
    job.seg.k_plus_idx = K_IDX_W'(k_idx);
    job.seg.e_small = G_W'(e);
    job.seg.e_large = G_W'(e);
    job.seg.n_small = C_W'(1);
    arm_cycle = -1;
    be_job_valid <= 1'b1;
    be_job <= job;
    @(posedge i_clk);
    while (!be_job_ready) @(posedge i_clk);
    be_job_valid <= 1'b0;
    n = 0;
    while (n < e && sweep_reports[slot] == 0) begin
      g = '0;
      g.slot = SLOT_W'(slot);
      g.count = 4'd2;
      g.last_job = n + 2 == e;
      for (int i = 0; i < 2; i++) g.llr[i] = 6'(driver_random.range(0, 63));
      llr_valid <= 1'b1;
      llr <= g;
      @(posedge i_clk);
      while (!llr_ready) @(posedge i_clk);
      n += 2;
      if (n == 2 * arm_after) begin
        llr_valid <= 1'b0;
        repeat (16) @(posedge i_clk);
        parity_inject <= 1'b1;
        arm_cycle = cycle;
        @(posedge i_clk);
        parity_inject <= 1'b0;
      end
    end
    llr_valid <= 1'b0;
  endtask

  // The drain job (K = 1,056, flip in row 8, no repetition) fills its slot and holds its first
  // beat. The accumulation job (K = 40, flip late in the first lap, E over four laps) then
  // starts, and the drain is let go release_at cycles after that start.
  task automatic sweep_run(input int release_at, output int report_acc, output int report_drain,
                           output int drain_found);
    int arm_cycle;
    int last_report;
    int start;
    while (busy != '0) @(posedge i_clk);
    foreach (sweep_reports[s]) begin
      sweep_reports[s] = 0;
      sweep_report_cycle[s] = -1;
      sweep_kill_cycle[s] = -1;
    end
    sweep_drain_cycle = -1;
    for (int i = 0; i < 4; i++) rv_col[i] <= 7'(rv_table[0][i]);
    foreach (slot_inject[s]) begin
      slot_inject[s] = 0;
      slot_stall[s]  = 0;
    end
    stall_mode = 0;
    @(posedge i_clk);
    killed_slot[SWEEP_DRAIN_SLOT] = 1'b1;
    killed_slot[SWEEP_ACC_SLOT]   = 1'b1;
    slot_inject[SWEEP_DRAIN_SLOT] = 1;
    slot_inject[SWEEP_ACC_SLOT]   = 1;
    sweep_hold <= 1'b1;
    sweep_job(SWEEP_DRAIN_SLOT, 1056, 92, 3000, 4, arm_cycle);
    while (!(stg_valid && int'(stg_hdr.slot) == SWEEP_DRAIN_SLOT)) @(posedge i_clk);
    repeat (20) @(posedge i_clk);
    start = cycle;
    fork
      sweep_job(SWEEP_ACC_SLOT, 40, 0, 600, 60, arm_cycle);
      begin
        while (cycle < start + release_at) @(posedge i_clk);
        sweep_hold <= 1'b0;
      end
    join

    // both slots must be reported, killed and let go
    while ((sweep_reports[SWEEP_ACC_SLOT] == 0 || sweep_reports[SWEEP_DRAIN_SLOT] == 0) &&
           cycle - start < SWEEP_BOUND)
      @(posedge i_clk);
    foreach (sweep_reports[s])
      if ((s == SWEEP_ACC_SLOT || s == SWEEP_DRAIN_SLOT) && sweep_reports[s] == 0) begin
        error($sformatf("sweep %0d: slot %0d poisoned and never reported", release_at, s));
        kill_req <= 1'b1;
        kill_req_slot <= SLOT_W'(s);
        @(posedge i_clk);
        kill_req <= 1'b0;
      end
    last_report = sweep_report_cycle[SWEEP_ACC_SLOT] > sweep_report_cycle[SWEEP_DRAIN_SLOT] ?
        sweep_report_cycle[SWEEP_ACC_SLOT] : sweep_report_cycle[SWEEP_DRAIN_SLOT];
    while ((busy[SWEEP_ACC_SLOT] || busy[SWEEP_DRAIN_SLOT]) && cycle - last_report < SWEEP_BOUND)
      @(posedge i_clk);
    if (busy[SWEEP_ACC_SLOT] || busy[SWEEP_DRAIN_SLOT])
      error($sformatf(
            "sweep %0d: slot still busy %0d cycles after its parity error", release_at, SWEEP_BOUND
            ));
    repeat (8) @(posedge i_clk);
    foreach (sweep_reports[s])
      if (sweep_reports[s] > 1)
        error($sformatf("sweep %0d: slot %0d reported %0d times", release_at, s, sweep_reports[s]));
    report_acc   = sweep_report_cycle[SWEEP_ACC_SLOT] - start;
    report_drain = sweep_report_cycle[SWEEP_DRAIN_SLOT] - start;
    drain_found  = sweep_drain_cycle - start;
    $display(
        "sweep release %0d: accumulation error at %0d, drain error found at %0d and reported at %0d, drain killed at %0d, held %0d cycles",
        release_at, report_acc, drain_found, report_drain,
        sweep_kill_cycle[SWEEP_DRAIN_SLOT] - start,
        sweep_kill_cycle[SWEEP_DRAIN_SLOT] - sweep_drain_cycle);
    if (sweep_kill_cycle[SWEEP_DRAIN_SLOT] - sweep_drain_cycle > N_JOB_SLOTS + 8)
      error($sformatf(
            "sweep %0d: held drain waited %0d cycles for its kill",
            release_at,
            sweep_kill_cycle[SWEEP_DRAIN_SLOT] - sweep_drain_cycle
            ));
  endtask

  // A first run with the drain let go late gives each error's report cycle on its own; the
  // sweep then places the drain report from SWEEP_SPAN cycles before to SWEEP_SPAN cycles
  // after the accumulation report.
  task automatic sweep_coincidence();
    int acc_alone, drain_alone, found_alone, delay, center;
    int acc, drain, found, hits;
    sweep_on = 1;
    sweep_run(SWEEP_CALIBRATE, acc_alone, drain_alone, found_alone);
    delay  = drain_alone - SWEEP_CALIBRATE;
    center = acc_alone - delay;
    if (drain_alone <= acc_alone || center < SWEEP_SPAN)
      error($sformatf(
            "sweep: drain released at %0d reported at %0d, accumulation at %0d",
            SWEEP_CALIBRATE,
            drain_alone,
            acc_alone
            ));
    hits = 0;
    for (int offset = -SWEEP_SPAN; offset <= SWEEP_SPAN; offset++) begin
      sweep_run(center + offset, acc, drain, found);
      if (acc != acc_alone)
        $display(
            "sweep release %0d: accumulation report moved from %0d to %0d",
            center + offset,
            acc_alone,
            acc
        );
      // a hit is a run in which the drain error, at its own report delay, meets the
      // accumulation error at the report port
      if (found + drain_alone - found_alone == acc_alone) begin
        hits++;
        $display("sweep release %0d: both errors due in cycle %0d, reported in %0d and %0d",
                 center + offset, acc_alone, acc, drain);
      end
    end
    $display("sweep: %0d of %0d runs put both parity errors in the same cycle", hits,
             2 * SWEEP_SPAN + 1);
    if (hits == 0) error("sweep: no run put both parity errors in the same cycle");
    if (sweep_other != 0) error($sformatf("sweep: %0d parity errors on other slots", sweep_other));
    sweep_on = 0;
  endtask

  // Withdrawal timed against the injected store. A job of one K = 40 block takes TIMED_GROUP
  // groups, pauses, and then takes the armed group alone, TIMED_GAP cycles ahead of the next
  // one. A first run without a withdrawal finds the store from the report of the injected
  // write, counted from the cycle the armed group was taken.
  localparam int TIMED_SLOT = 57;
  localparam int TIMED_K = 40;
  localparam int TIMED_E = 120;
  localparam int TIMED_GROUP = 20;
  localparam int TIMED_PAUSE = 24;
  localparam int TIMED_ARM_LEAD = 6;
  localparam int TIMED_GAP = 24;
  localparam int TIMED_BOUND = 4000;
  int jobs_taken = 0;
  int llr_taken = 0;
  int llr_taken_cycle = -1;
  bit timed_on = 0;
  int timed_reports[$];
  int timed_error_slots[$];
  int timed_lasts = 0;

  always @(posedge i_clk) begin
    if (i_rst_n && be_job_valid && be_job_ready) jobs_taken <= jobs_taken + 1;
    if (i_rst_n && llr_valid && llr_ready) begin
      llr_taken <= llr_taken + 1;
      llr_taken_cycle <= cycle;
    end
    if (i_rst_n && timed_on) begin
      if (parity_injected) timed_reports.push_back(cycle);
      if (parity_err_valid) timed_error_slots.push_back(int'(parity_err_slot));
      if (stg_valid && stg_ready && stg.last && int'(stg_hdr.slot) == TIMED_SLOT)
        timed_lasts <= timed_lasts + 1;
    end
  end

  // The timed runs drive at the falling edge, where the cycle read is that of the next rising
  // edge, and with blocking assignments, because nonblocking ones made there were lost in the
  // simulator's timing mode.
  task automatic timed_offer(input llr_grp_t g);
    int target;
    target = llr_taken + 1;
    llr_valid = 1'b1;
    llr = g;
    do @(negedge i_clk); while (llr_taken != target);
    llr_valid = 1'b0;
  endtask

  function automatic llr_grp_t timed_group(input int n);
    llr_grp_t g;
    g = '0;
    g.slot = SLOT_W'(TIMED_SLOT);
    g.count = 4'd2;
    g.last_job = n + 2 == TIMED_E;
    for (int i = 0; i < 2; i++) g.llr[i] = 6'(driver_random.range(0, 63));
    return g;
  endfunction

  // One run. The arming write comes TIMED_ARM_LEAD cycles before the armed group is taken at
  // cycle taken_at, and a second write, at taken_at + write_offset, withdraws or re-arms. The
  // next group is taken gap cycles after the armed one.
  task automatic timed_run(input bit second_write, input int write_offset, input bit rearm,
                           input int gap, output int taken_at, output int reports[$],
                           output int errors, output int lasts);
    be_job_t job;
    int target;
    int n;
    int next_at;
    int start_lasts;
    int start;
    while (busy != '0) @(posedge i_clk);
    @(negedge i_clk);
    timed_reports.delete();
    timed_error_slots.delete();
    start_lasts = timed_lasts;
    slot_inject[TIMED_SLOT] = 1;
    slot_stall[TIMED_SLOT] = 0;
    killed_slot[TIMED_SLOT] = 1'b1;
    stall_mode = 0;
    timed_on = 1;

    job = '0;
    job.slot = SLOT_W'(TIMED_SLOT);
    job.modulation = MOD_QPSK;
    job.harq_proc = PROC_W'(TIMED_SLOT);
    job.seg.c = C_W'(1);
    job.seg.k_plus = K_W'(TIMED_K);
    job.seg.k_plus_idx = K_IDX_W'(0);
    job.seg.e_small = G_W'(TIMED_E);
    job.seg.e_large = G_W'(TIMED_E);
    job.seg.n_small = C_W'(1);
    target = jobs_taken + 1;
    be_job_valid = 1'b1;
    be_job = job;
    do @(negedge i_clk); while (jobs_taken != target);
    be_job_valid = 1'b0;

    n = 0;
    while (n < 2 * TIMED_GROUP) begin
      timed_offer(timed_group(n));
      n += 2;
    end

    // the armed group alone
    taken_at = cycle + TIMED_PAUSE;
    timed_write_at[0] = taken_at - TIMED_ARM_LEAD;
    timed_write_arm[0] = 1'b1;
    timed_write_at[1] = second_write ? taken_at + write_offset : -1;
    timed_write_arm[1] = rearm;
    while (cycle != taken_at) @(negedge i_clk);
    timed_offer(timed_group(n));
    n += 2;
    if (llr_taken_cycle != taken_at)
      error($sformatf(
            "timed run: armed group offered for cycle %0d, taken at %0d", taken_at, llr_taken_cycle
            ));

    // the next group, then the rest back to back
    next_at = taken_at + gap;
    while (cycle != next_at) @(negedge i_clk);
    while (n < TIMED_E && timed_error_slots.size() == 0) begin
      timed_offer(timed_group(n));
      if (n == 2 * TIMED_GROUP + 2 && llr_taken_cycle != next_at)
        error($sformatf(
              "timed run: group after the armed one offered for cycle %0d, taken at %0d",
              next_at,
              llr_taken_cycle
              ));
      n += 2;
    end

    // the block leaves, or its error is answered with a kill
    start = cycle;
    @(negedge i_clk);
    while (busy[TIMED_SLOT] && cycle - start < TIMED_BOUND) @(negedge i_clk);
    if (busy[TIMED_SLOT])
      error($sformatf("timed run: slot busy %0d cycles after its last group", TIMED_BOUND));
    repeat (8) @(negedge i_clk);
    timed_on = 0;
    timed_write_at[0] = -1;
    timed_write_at[1] = -1;
    if (inject_pending) error("timed run: an arm is still pending at the end");
    reports = timed_reports;
    errors  = 0;
    foreach (timed_error_slots[i]) begin
      if (timed_error_slots[i] == TIMED_SLOT) errors++;
      else error($sformatf("timed run: parity error on slot %0d", timed_error_slots[i]));
    end
    lasts = timed_lasts - start_lasts;
  endtask

  // reports and outcome of one run against those that the specification gives
  task automatic timed_expect(input string name, input int taken_at, input int reports[$],
                              input int errors, input int lasts, input int want[$]);
    string seen;
    string expected;
    bit same;
    seen = "";
    foreach (reports[i]) seen = {seen, $sformatf(" %0d", reports[i] - taken_at)};
    expected = "";
    foreach (want[i]) expected = {expected, $sformatf(" %0d", want[i])};
    same = reports.size() == want.size();
    if (same) foreach (want[i]) if (reports[i] - taken_at != want[i]) same = 0;
    $display("timed %s: injected writes reported at%s, parity errors %0d, blocks out %0d", name,
             reports.size() != 0 ? seen : " none", errors, lasts);
    if (!same)
      error($sformatf(
            "timed %s: injected writes reported at%s, expected at%s",
            name,
            reports.size() != 0 ? seen : " none",
            want.size() != 0 ? expected : " none"
            ));
    if (want.size() == 0 && (errors != 0 || lasts != 1))
      error($sformatf(
            "timed %s: clean block expected, parity errors %0d, blocks out %0d", name, errors, lasts
            ));
    if (want.size() != 0 && (errors != 1 || lasts != 0))
      error($sformatf(
            "timed %s: one parity error expected, seen %0d, blocks out %0d", name, errors, lasts));
  endtask

  task automatic withdrawal_timing();
    int taken_at;
    int reports[$];
    int errors;
    int lasts;
    int store;
    int want[$];

    // store cycle, counted from the armed group
    timed_run(0, 0, 0, TIMED_GAP, taken_at, reports, errors, lasts);
    if (reports.size() != 1 || errors != 1) begin
      error($sformatf(
            "timed: calibration run gave %0d reports and %0d parity errors", reports.size(), errors
            ));
      return;
    end
    store = reports[0] - taken_at;
    $display("timed: injected store %0d cycles after the armed group was taken", store);
    if (store < 0 || store + 2 >= TIMED_GAP || store - 2 <= -TIMED_ARM_LEAD) begin
      error($sformatf("timed: store at %0d cannot be swept", store));
      return;
    end

    // a withdrawal before the store leaves it clean, one in the store cycle or after it does not
    for (int offset = -2; offset <= 1; offset++) begin
      timed_run(1, store + offset, 0, TIMED_GAP, taken_at, reports, errors, lasts);
      want.delete();
      if (offset >= 0) want.push_back(store);
      timed_expect(
          $sformatf(
          "withdrawal at store %s%0d", offset < 0 ? "-" : "+", offset < 0 ? -offset : offset),
          taken_at, reports, errors, lasts, want);
    end

    // A write that re-arms in the store cycle arms the next write, also when the next group
    // follows at once, and one before the store arms the store itself.
    timed_run(1, store, 1, TIMED_GAP, taken_at, reports, errors, lasts);
    want = '{store, TIMED_GAP + store};
    timed_expect("re-arm at store +0", taken_at, reports, errors, lasts, want);
    timed_run(1, store, 1, 1, taken_at, reports, errors, lasts);
    want = '{store, 1 + store};
    timed_expect("re-arm at store +0, next group at once", taken_at, reports, errors, lasts, want);
    timed_run(1, store - 1, 1, TIMED_GAP, taken_at, reports, errors, lasts);
    want = '{store};
    timed_expect("re-arm at store -1", taken_at, reports, errors, lasts, want);
  endtask

  function automatic be_job_t make_job(input int j);
    be_job_t job;
    job = '0;
    job.slot = SLOT_W'(job_slot[j]);
    job.modulation = mod_e'((job_qm[j] - 2) / 2);
    job.rv = 2'(job_rv[j]);
    job.harq_proc = PROC_W'(j);
    job.tb_size = TB_W'(j * 8);
    job.seg.c = C_W'(job_c[j]);
    job.seg.c_minus = C_W'(job_c_minus[j]);
    job.seg.k_plus = K_W'(job_k_plus[j]);
    job.seg.k_minus = K_W'(job_k_minus[j]);
    job.seg.k_plus_idx = K_IDX_W'(job_kpi[j]);
    job.seg.k_minus_idx = K_IDX_W'(job_kmi[j]);
    job.seg.e_small = G_W'(job_e_small[j]);
    job.seg.e_large = G_W'(job_e_large[j]);
    job.seg.n_small = C_W'(job_n_small[j]);
    return job;
  endfunction

  // Burst of small jobs, offered back to back while the soft values of the first are held for
  // the 8,400 cycles that a symbol spends in mh_idft. At the smallest front-end pass of the
  // budget, 168 cycles for a QPSK job of one resource block, 50 jobs can be on their way in that
  // time, and the burst offers 60. mh_ctl offers a job to mh_chest and mh_rrec together, and the
  // budget's setup allowance covers the dispatch and mh_chest, so mh_rrec must take each offer
  // within a few cycles (BURST_TAKE_BOUND). A queued job's slot must stay busy, and a kill of a
  // queued job must clear it in the next cycle (K of the completion bound).
  localparam int BURST_SURVIVOR = 1;
  localparam int BURST_QUEUE_KILL = 2;
  localparam int BURST_CURRENT_KILL = 3;
  localparam int BURST_READMIT = 4;
  localparam int BURST_POP_KILL = 5;
  localparam int BURST_HOLD = 8400;
  localparam int BURST_TAKE_BOUND = 4;
  localparam int BURST_GIVE_UP = 20_000;
  bit burst_on = 0;
  bit burst_live[N_JOB_SLOTS];
  bit burst_kill_check[N_JOB_SLOTS];
  int burst_kill_cycle[N_JOB_SLOTS];
  int burst_first_taken = -1;
  bit burst_offers_done = 0;
  int burst_take_worst = 0;

  always @(posedge i_clk) begin
    if (i_rst_n && burst_on) begin
      for (int s = 0; s < N_JOB_SLOTS; s++) begin
        if (burst_live[s] && !busy[s])
          error($sformatf("burst: slot %0d of a waiting job not busy", s));
        if (burst_kill_check[s] && cycle == burst_kill_cycle[s] + 1 && busy[s])
          error($sformatf("burst: slot %0d still busy in the cycle after its kill", s));
      end
      if (kill_valid) burst_kill_cycle[kill_slot] <= cycle;
      if (stg_valid && stg_ready && stg.last && stg_hdr.last_cb) burst_live[stg_hdr.slot] <= 0;
    end
  end

  task automatic burst_kill(input int slot);
    burst_live[slot] <= 0;
    kill_req <= 1'b1;
    kill_req_slot <= SLOT_W'(slot);
    @(posedge i_clk);
    kill_req <= 1'b0;
  endtask

  task automatic burst_offer(input int first, input int last);
    int waited;
    int queue_kills[$];
    for (int j = first; j <= last; j++) begin
      if (job_burst[j] == BURST_READMIT) begin
        // the killed jobs leave the queue first, and the middle slot is taken again once free
        be_job_valid <= 1'b0;
        repeat (4) @(posedge i_clk);
        for (int i = queue_kills.size() - 1; i >= 0; i--) begin
          burst_kill(queue_kills[i]);
          repeat (3) @(posedge i_clk);
        end
        while (busy[job_slot[j]]) @(posedge i_clk);
      end
      killed_slot[job_slot[j]] = job_burst[j] inside {BURST_QUEUE_KILL, BURST_CURRENT_KILL,
                                                      BURST_POP_KILL};
      burst_kill_check[job_slot[j]] = job_burst[j] inside {BURST_QUEUE_KILL, BURST_POP_KILL};
      slot_inject[job_slot[j]] = 0;
      slot_stall[job_slot[j]] = 0;
      be_job_valid <= 1'b1;
      be_job <= make_job(j);
      @(posedge i_clk);
      waited = 0;
      while (!be_job_ready) begin
        @(posedge i_clk);
        waited++;
        if (waited == BURST_TAKE_BOUND + 1)
          error($sformatf(
                "burst: job %0d (slot %0d) not taken within %0d cycles of its offer",
                j - first,
                job_slot[j],
                BURST_TAKE_BOUND
                ));
        if (waited == BURST_GIVE_UP) begin
          $display("TEST FAILED: burst job %0d (slot %0d) not taken after %0d cycles, errors %0d",
                   j - first, job_slot[j], BURST_GIVE_UP, n_errors);
          $finish;
        end
      end
      if (waited > burst_take_worst) burst_take_worst = waited;
      if (j == first) burst_first_taken = cycle;
      burst_live[job_slot[j]] <= 1;
      if (job_burst[j] == BURST_QUEUE_KILL) queue_kills.push_back(job_slot[j]);
    end
    be_job_valid <= 1'b0;
    burst_offers_done = 1;
  endtask

  task automatic burst_feed(input int first, input int last, inout int pos);
    llr_grp_t g;
    int n;
    int pop_kill_slot;
    pop_kill_slot = -1;
    for (int j = first; j <= last; j++)
      if (job_burst[j] == BURST_POP_KILL) pop_kill_slot = job_slot[j];
    while (burst_first_taken < 0 || cycle < burst_first_taken + BURST_HOLD) @(posedge i_clk);
    for (int j = first; j <= last; j++) begin
      if (job_burst[j] inside {BURST_QUEUE_KILL, BURST_POP_KILL}) begin
        pos += job_total[j];
        continue;
      end
      n = 0;
      while (n < job_total[j]) begin
        if (job_burst[j] == BURST_CURRENT_KILL && n >= job_kill_at[j]) begin
          // The current job is killed with the others still queued. The next kill reaches the
          // unit in the cycle in which the oldest queued job leaves the queue.
          llr_valid <= 1'b0;
          while (!burst_offers_done) @(posedge i_clk);
          burst_kill(job_slot[j]);
          if (pop_kill_slot >= 0) burst_kill(pop_kill_slot);
          pos += job_total[j] - n;
          break;
        end
        g = '0;
        g.slot = SLOT_W'(job_slot[j]);
        g.count = 4'(job_qm[j]);
        g.last_job = n + job_qm[j] == job_total[j];
        for (int i = 0; i < job_qm[j]; i++) g.llr[i] = llr_mem[pos+i];
        pos += job_qm[j];
        llr_valid <= 1'b1;
        llr <= g;
        @(posedge i_clk);
        while (!llr_ready) @(posedge i_clk);
        n += job_qm[j];
      end
    end
    llr_valid <= 1'b0;
  endtask

  task automatic burst_run(input int first, inout int pos, inout int expected_blocks);
    int last;
    int start;
    last = n_jobs - 1;
    while (busy != '0) @(posedge i_clk);
    for (int i = 0; i < 4; i++) rv_col[i] <= 7'(rv_table[job_table[first]][i]);
    @(posedge i_clk);
    cur_table = job_table[first];
    table_used[cur_table] = 1'b1;
    stall_mode = 0;
    foreach (burst_kill_cycle[s]) begin
      burst_live[s] = 0;
      burst_kill_check[s] = 0;
      burst_kill_cycle[s] = -1;
    end
    for (int j = first; j <= last; j++) if (job_kill_at[j] == -1) expected_blocks += job_c[j];
    start = cycle;
    burst_on = 1;
    fork
      burst_offer(first, last);
      burst_feed(first, last, pos);
    join
    while (busy != '0) @(posedge i_clk);
    burst_on = 0;
    $display(
        "burst: %0d jobs offered back to back, longest wait for a take %0d cycles, done in %0d cycles",
        last - first + 1, burst_take_worst, cycle - start);
  endtask

  // drivers
  initial begin
    int pos;
    int expected_blocks;
    int burst_first;
    int n;
    llr_grp_t g;
    be_job_t job;
    be_job_valid = 1'b0;
    be_job = '0;
    llr_valid = 1'b0;
    llr = '0;
    parity_inject = 1'b0;
    parity_clear = 1'b0;
    kill_req = 1'b0;
    kill_req_slot = '0;
    repeat (5) @(posedge i_clk);
    i_rst_n <= 1'b1;
    @(posedge i_clk);
    if (init_done) error("init_done before the clearing sweep");
    while (!init_done) @(posedge i_clk);
    $display("init done at cycle %0d", cycle);
    pos = 0;
    expected_blocks = 0;
    burst_first = n_jobs;
    for (int j = 0; j < n_jobs; j++) begin
      if (job_burst[j] != 0) begin
        burst_first = j;
        break;
      end
      cur_job = j;
      job = make_job(j);
      killed_slot[job_slot[j]] = 1'b0;
      if (job_kill_at[j] == -1 && job_inject[j] == 0) expected_blocks += job_c[j];
      if (job_kill_at[j] == -2 || job_kill_at[j] == -4) killed_slot[job_slot[j]] = 1'b1;
      if (job_kill_at[j] == -3) begin
        killed_slot[job_slot[j]] = 1'b1;
        other_kill_job = j;
      end
      if (job_inject[j] != 0 || job_withdraw[j] == WITHDRAW_BEFORE) begin
        // wait for the previous jobs to leave, so the flipped write belongs to this job
        while (busy != '0) @(posedge i_clk);
        if (job_withdraw[j] == WITHDRAW_BEFORE || job_withdraw[j] == WITHDRAW_REARM) begin
          parity_write(1'b1);
          repeat (4) @(posedge i_clk);
          parity_write(1'b0);
          repeat (4) @(posedge i_clk);
        end
        if (job_withdraw[j] == WITHDRAW_REARM) begin
          parity_write(1'b1);
        end else if (job_inject[j] == 1) begin
          parity_inject <= 1'b1;
          @(posedge i_clk);
          parity_inject <= 1'b0;
        end
        if (job_inject[j] != 0) killed_slot[job_slot[j]] = 1'b1;
      end
      if (job_table[j] != cur_table) begin
        // the table is static configuration, so change it only with the unit empty
        if (job_table[j] >= n_tables) error($sformatf("job %0d: no table %0d", j, job_table[j]));
        while (busy != '0) @(posedge i_clk);
        for (int i = 0; i < 4; i++) rv_col[i] <= 7'(rv_table[job_table[j]][i]);
        @(posedge i_clk);
        cur_table = job_table[j];
      end
      table_used[cur_table] = 1'b1;
      // a slot is given to a new job only once the unit has let go of it
      while (busy[job_slot[j]]) @(posedge i_clk);
      slot_inject[job_slot[j]] = job_inject[j];
      slot_stall[job_slot[j]] = job_stall[j];
      stall_mode = job_stall[j] != 0;
      be_job_valid <= 1'b1;
      be_job <= job;
      @(posedge i_clk);
      while (!be_job_ready) @(posedge i_clk);
      be_job_valid <= 1'b0;
      n = 0;
      while (n < job_total[j]) begin
        if (job_kill_at[j] >= 0 && n >= job_kill_at[j]) begin
          killed_slot[job_slot[j]] = 1'b1;
          llr_valid <= 1'b0;
          kill_req <= 1'b1;
          kill_req_slot <= SLOT_W'(job_slot[j]);
          @(posedge i_clk);
          kill_req <= 1'b0;
          pos += job_total[j] - n;
          n = job_total[j];
          continue;
        end
        g = '0;
        g.slot = SLOT_W'(job_slot[j]);
        g.count = 4'(job_qm[j]);
        g.last_job = n + job_qm[j] == job_total[j];
        for (int i = 0; i < job_qm[j]; i++) g.llr[i] = llr_mem[pos+i];
        pos += job_qm[j];
        if (job_stall[j] != 0 && driver_random.range(0, 3) == 0) begin
          llr_valid <= 1'b0;
          @(posedge i_clk);
        end
        llr_valid <= 1'b1;
        llr <= g;
        @(posedge i_clk);
        while (!llr_ready) @(posedge i_clk);
        n += job_qm[j];
        // arm the flip for a write part way through the block, once the values already taken
        // are written, so that it lands on the next value
        if (job_inject[j] > 1 && n == job_inject[j] * job_qm[j]) begin
          llr_valid <= 1'b0;
          repeat (16) @(posedge i_clk);
          parity_inject <= 1'b1;
          @(posedge i_clk);
          parity_inject <= 1'b0;
        end
        // arm part way through and withdraw before the next write
        if (job_withdraw[j] == WITHDRAW_PART && n == WITHDRAW_GROUP * job_qm[j]) begin
          llr_valid <= 1'b0;
          repeat (16) @(posedge i_clk);
          parity_write(1'b1);
          repeat (4) @(posedge i_clk);
          parity_write(1'b0);
        end
      end
      llr_valid <= 1'b0;
      if (job_kill_at[j] == -4) begin
        // kill once the block is full and waits for the drain of the job before it
        repeat (30) @(posedge i_clk);
        kill_req <= 1'b1;
        kill_req_slot <= SLOT_W'(job_slot[j]);
        @(posedge i_clk);
        kill_req <= 1'b0;
      end
      if (job_kill_at[j] == -2) begin
        // kill once the first block of the job is on the output
        while (!(stg_valid && stg_hdr.slot == SLOT_W'(job_slot[j]))) @(posedge i_clk);
        kill_req <= 1'b1;
        kill_req_slot <= SLOT_W'(job_slot[j]);
        @(posedge i_clk);
        kill_req <= 1'b0;
      end
    end
    if (burst_first < n_jobs) burst_run(burst_first, pos, expected_blocks);
    else error("no burst jobs in the vectors");
    while (n_blocks_seen < expected_blocks) @(posedge i_clk);
    repeat (100) @(posedge i_clk);
    while (busy != '0) @(posedge i_clk);
    if (pos != n_llr) error($sformatf("used %0d of %0d soft values", pos, n_llr));
    n = 0;
    for (int j = 0; j < n_jobs; j++) if (job_inject[j] != 0) n++;
    if (n_parity != n) error($sformatf("%0d parity errors reported, expected %0d", n_parity, n));
    if (n_injected != n)
      error($sformatf("%0d injected writes reported, expected %0d", n_injected, n));
    if (inject_pending) error("an arm is still pending at the end");
    sweep_coincidence();
    withdrawal_timing();
    if (n_poison_ready_high == 0) error("no parity error found by the drain with the output ready");
    if (other_kill_job >= 0 && !other_kill_done)
      error("no kill went out in the cycle of a drain parity error");
    if (!late_seen || n_held_late == 0)
      error("no staged beat was waiting when the drain found its parity error");
    if (!rerun_done) error("no rerun was requested");
    for (int t = 0; t < n_tables; t++)
    if (!table_used[t]) error($sformatf("start column table %0d not used", t));
    for (int j = 0; j < n_jobs; j++)
    $display(
        "job %0d: slot %0d K %0d rv %0d start column %0d E %0d, staging stalls %0d",
        j,
        job_slot[j],
        job_k_plus[j],
        job_rv[j],
        rv_table[job_table[j]][job_rv[j]],
        job_total[j],
        job_stalls[j]
    );
    $display("blocks %0d, beats %0d, staging stalls %0d, kills delayed %0d, errors %0d, cycles %0d",
             n_blocks_seen, n_beats, n_conflicts, n_kills_delayed, n_errors, cycle);
    if (n_errors == 0 && n_blocks_seen == expected_blocks && expected_blocks > 0)
      $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

`ifdef MH_TB_INTERNAL
  // the burst must remove a killed job from the queue in the cycle in which the oldest one leaves
  int n_pop_kills = 0;
  always @(posedge i_clk) if (i_rst_n && u_dut.job_pop && |u_dut.queue_kill) n_pop_kills++;
  final begin
    $display("burst: %0d kills met a job leaving the queue", n_pop_kills);
    if (n_pop_kills == 0) $display("TEST FAILED: no kill met a job leaving the queue");
  end

  // concurrent forms of the drain order proof (rrec_order)
  a_order_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) u_dut.order_count_r <= 2'd1);
  a_order_holds_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      u_dut.order_count_r == '0 || u_dut.ss_r[u_dut.order_r[0]] == u_dut.SS_FULL);
`else
  initial $display("netlist build: the drain order assertions are left out");
`endif

endmodule
