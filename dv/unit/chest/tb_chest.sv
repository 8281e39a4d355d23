module tb_chest;
  import mh_pkg::*;

  localparam int MAX_BINS = 60000;
  localparam int MAX_JOBS = 16;
  localparam int WATCHDOG = 600000;

  `include "mh_tb_random.svh"

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic bin_valid;
  bin_t bin;
  logic sf_valid;
  sf_event_t sf;
  logic [N_CARRIERS-1:0][SF_W-1:0] newest_sf;
  logic [N_CARRIERS-1:0] newest_sf_valid;
  logic job_valid;
  logic job_ready;
  fe_job_t job;
  logic est_valid;
  est_t est;
  logic late_valid;
  logic [SLOT_W-1:0] late_slot;
  logic re_valid;
  logic re_ready;
  chest_re_t re;
  logic kill_valid;
  logic [SLOT_W-1:0] kill_slot;
  logic [N_JOB_SLOTS-1:0] busy;

  bin_t bin_list[MAX_BINS];
  fe_job_t jobs[MAX_JOBS];
  int kill_after[MAX_JOBS];
  int phase[MAX_JOBS];
  int early_kill;
  int n_jobs;
  int cycle;
  int fd_re;
  int fd_est;
  int fd_sf;
  int fd_late;
  int fd_kill;
  int re_count[N_JOB_SLOTS];
  int lates;
  int trials;

  always #1 clk = ~clk;

  // one generator for the output ready, one for the bin feed
  random_source ready_random;
  random_source feed_random;
  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    ready_random = new(seed, 1);
    feed_random  = new(seed, 2);
  end

  mh_chest u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_bin_valid(bin_valid),
      .i_bin(bin),
      .o_sf_valid(sf_valid),
      .o_sf(sf),
      .o_newest_sf(newest_sf),
      .o_newest_sf_valid(newest_sf_valid),
      .i_fe_job_valid(job_valid),
      .o_fe_job_ready(job_ready),
      .i_fe_job(job),
      .o_est_valid(est_valid),
      .o_est(est),
      .o_late_valid(late_valid),
      .o_late_slot(late_slot),
      .o_re_valid(re_valid),
      .i_re_ready(re_ready),
      .o_re(re),
      .i_kill_valid(kill_valid),
      .i_kill_slot(kill_slot),
      .o_busy(busy)
  );

  always @(posedge clk) cycle <= cycle + 1;

  // signed fields for printing
  logic signed [RE_W-1:0] out_y_re;
  logic signed [RE_W-1:0] out_y_im;
  logic signed [H_W-1:0] out_h_re;
  logic signed [H_W-1:0] out_h_im;
  logic signed [15:0] out_timing;
  assign out_y_re   = re.y_re;
  assign out_y_im   = re.y_im;
  assign out_h_re   = re.h_re;
  assign out_h_im   = re.h_im;
  assign out_timing = est.timing_offset;

  // outputs to files for check.py, with the cycle of each
  always @(posedge clk) begin
    if (rst_n) begin
      re_ready <= (ready_random.range(0, 3) != 0);
      if (re_valid && re_ready) begin
        $fdisplay(fd_re, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", cycle,
                  re.slot, re.symbol, re.first, re.last, re.last_job, int'(out_y_re),
                  int'(out_y_im), int'(out_h_re), int'(out_h_im), re.noise_var, re.modulation,
                  re.c_init, re.num_rb, 0);
        re_count[re.slot] <= re_count[re.slot] + 1;
      end
      if (est_valid)
        $fdisplay(fd_est, "%0d %0d %0d %0d", cycle, est.slot, est.noise_var, int'(out_timing));
      if (sf_valid) $fdisplay(fd_sf, "%0d %0d %0d %0d", cycle, sf.carrier, sf.subframe, sf.bad);
      if (late_valid) begin
        $fdisplay(fd_late, "%0d %0d", cycle, late_slot);
        lates <= lates + 1;
      end
    end
  end

  task automatic load_bins(input string name, output int count);
    int fd;
    int code;
    int car;
    int sub;
    int sym;
    int bad;
    int first;
    int last;
    int sc;
    int yr;
    int yi;
    fd = $fopen(name, "r");
    if (fd == 0) $fatal(1, "TEST FAILED: %s missing", name);
    count = 0;
    while (!$feof(
        fd
    )) begin
      code =
          $fscanf(fd, "%d %d %d %d %d %d %d %d %d\n", car, sub, sym, bad, first, last, sc, yr, yi);
      if (code != 9) break;
      bin_list[count].carrier = CAR_W'(car);
      bin_list[count].subframe = SF_W'(sub);
      bin_list[count].symbol = SYM_W'(sym);
      bin_list[count].bad = bad[0];
      bin_list[count].first = first[0];
      bin_list[count].last = last[0];
      bin_list[count].sc = SC_W'(sc);
      bin_list[count].re = RE_W'(yr);
      bin_list[count].im = RE_W'(yi);
      count++;
      if (count >= MAX_BINS) $fatal(1, "TEST FAILED: more than %0d bins in %s", MAX_BINS, name);
    end
    $fclose(fd);
  endtask

  // payload while the valid is low: a first bin of another subframe with random data, which
  // the store must ignore
  function automatic bin_t idle_payload(input bin_t held);
    bin_t junk;
    junk = held;
    junk.subframe = held.subframe + SF_W'(feed_random.range(1, 7));
    junk.symbol = SYM_W'(feed_random.range(0, 13));
    junk.bad = 1'(feed_random.range(0, 1));
    junk.first = 1'b1;
    junk.last = 1'(feed_random.range(0, 1));
    junk.re = RE_W'(feed_random.word());
    junk.im = RE_W'(feed_random.word());
    return junk;
  endfunction

  // one bin per cycle with a gap between symbols
  task automatic feed_bins(input string name);
    int count;
    int gap;
    load_bins(name, count);
    for (int i = 0; i < count; i++) begin
      bin_valid <= 1'b1;
      bin <= bin_list[i];
      @(posedge clk);
      gap = feed_random.range(0, 20);
      if (bin_list[i].last && gap > 10) begin
        bin_valid <= 1'b0;
        bin <= idle_payload(bin_list[i]);
        repeat (gap - 10) @(posedge clk);
      end
    end
    bin_valid <= 1'b0;
  endtask

  task automatic wait_idle(input string name);
    int wait_cycles;
    wait_cycles = 0;
    while (busy != '0 && wait_cycles < WATCHDOG) begin
      @(posedge clk);
      wait_cycles++;
    end
    if (wait_cycles >= WATCHDOG) begin
      $display("TEST FAILED: watchdog in %s", name);
      $finish;
    end
  endtask

  task automatic submit(input int j);
    @(negedge clk);
    job_valid = 1'b1;
    job = jobs[j];
    while (!job_ready) @(negedge clk);
    @(negedge clk);
    job_valid = 1'b0;
  endtask

  // like mh_ctl: kill a job after a number of its elements
  always @(posedge clk) begin
    kill_valid <= 1'b0;
    for (int j = 0; j < n_jobs; j++) begin
      if (rst_n && kill_after[j] > 0 && re_count[jobs[j].slot] >= kill_after[j]) begin
        kill_valid <= 1'b1;
        kill_slot <= jobs[j].slot;
        kill_after[j] <= 0;
        $fdisplay(fd_kill, "%0d %0d", cycle + 1, jobs[j].slot);
      end
    end
    if (rst_n && early_kill >= 0) begin
      kill_valid <= 1'b1;
      kill_slot  <= SLOT_W'(early_kill);
      $fdisplay(fd_kill, "%0d %0d", cycle + 1, early_kill);
      early_kill <= -1;
    end
    if (rst_n && late_valid) begin
      kill_valid <= 1'b1;
      kill_slot  <= late_slot;
      $fdisplay(fd_kill, "%0d %0d", cycle + 1, late_slot);
    end
  end

  initial begin
    int fd;
    int code;
    int slot;
    int car;
    int sub;
    int mod;
    int rb;
    int m;
    int q;
    int ncs;
    int c_init;
    int kill;
    int ph;
    cycle = 0;
    early_kill = -1;
    lates = 0;
    for (int s = 0; s < N_JOB_SLOTS; s++) begin
      re_count[s] = 0;
    end
    fd = $fopen("jobs.txt", "r");
    if (fd == 0) $fatal(1, "TEST FAILED: jobs.txt missing");
    n_jobs = 0;
    while (!$feof(
        fd
    )) begin
      code = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d %d %d\n",
          slot,
          car,
          sub,
          mod,
          rb,
          m,
          q,
          ncs,
          c_init,
          kill,
          ph
      );
      if (code != 11) break;
      if (n_jobs >= MAX_JOBS) $fatal(1, "TEST FAILED: more than %0d jobs", MAX_JOBS);
      jobs[n_jobs] = '0;
      jobs[n_jobs].slot = SLOT_W'(slot);
      jobs[n_jobs].carrier = CAR_W'(car);
      jobs[n_jobs].subframe = SF_W'(sub);
      jobs[n_jobs].modulation = mod_e'(mod);
      jobs[n_jobs].rb_start = RB_W'(rb);
      jobs[n_jobs].num_rb = RB_W'(m);
      jobs[n_jobs].zc_root = ZC_W'(q);
      jobs[n_jobs].n_cs = NCS_W'(ncs);
      jobs[n_jobs].c_init = 31'(c_init);
      kill_after[n_jobs] = kill;
      phase[n_jobs] = ph;
      n_jobs++;
    end
    $fclose(fd);
    fd = $fopen("trials.txt", "r");
    if (fd == 0 || $fscanf(fd, "%d\n", trials) != 1) $fatal(1, "TEST FAILED: trials.txt missing");
    $fclose(fd);
    fd_re = $fopen("re_out.txt", "w");
    fd_est = $fopen("est_out.txt", "w");
    fd_sf = $fopen("sf_out.txt", "w");
    fd_late = $fopen("late_out.txt", "w");
    fd_kill = $fopen("kill_out.txt", "w");
    bin_valid = 1'b0;
    job_valid = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // three subframes, then jobs while carrier 1 writes its other half
    feed_bins("bins_main.txt");
    repeat (10) @(posedge clk);
    fork
      feed_bins("bins_during.txt");
      for (int j = 0; j < n_jobs; j++) if (phase[j] == 0) submit(j);
    join
    wait_idle("the job phase");

    // the fft overwrites the subframe that the job reads
    fork
      for (int j = 0; j < n_jobs; j++) if (phase[j] == 1) submit(j);
      feed_bins("bins_hazard.txt");
    join
    repeat (200) @(posedge clk);
    wait_idle("the data overwrite phase");

    // a kill during the estimation, then a job that runs to the end
    for (int j = 0; j < n_jobs; j++) begin
      if (phase[j] == 2) begin
        submit(j);
        repeat (100) @(posedge clk);
        early_kill = int'(jobs[j].slot);
      end
    end
    repeat (5) @(posedge clk);
    for (int j = 0; j < n_jobs; j++) if (phase[j] == 3) submit(j);
    wait_idle("the kill phase");

    // the job starts while its first reference symbol is being overwritten
    fork
      feed_bins("bins_reference.txt");
      begin
        @(negedge clk);
        while (!(bin_valid && bin.first && bin.symbol == SYM_W'(3))) @(negedge clk);
        for (int j = 0; j < n_jobs; j++) if (phase[j] == 4) submit(j);
      end
    join
    repeat (200) @(posedge clk);
    wait_idle("the reference overwrite phase");

    // jobs on a subframe stored after the others
    feed_bins("bins_late.txt");
    repeat (10) @(posedge clk);
    for (int j = 0; j < n_jobs; j++) if (phase[j] == 7) submit(j);
    wait_idle("the late subframe phase");

    // stale-symbol trials: the data pass of one job and the estimation of the next each find
    // their first symbol overwritten, with the estimation started one cycle later per trial,
    // so that in one of them both report late in the same cycle
    feed_bins("bins_stale.txt");
    repeat (20) @(posedge clk);
    for (int t = 0; t < trials; t++) begin
      for (int j = 0; j < n_jobs; j++) if (phase[j] == 5) submit(j);
      @(negedge clk);
      while (!job_ready) @(negedge clk);
      repeat (t) @(negedge clk);
      for (int j = 0; j < n_jobs; j++) if (phase[j] == 6) submit(j);
      repeat (50) @(posedge clk);
      wait_idle("the stale-symbol trials");
    end
    repeat (20) @(posedge clk);
    $fclose(fd_re);
    $fclose(fd_est);
    $fclose(fd_sf);
    $fclose(fd_late);
    $fclose(fd_kill);
    if (lates != 2 + 2 * trials)
      $display("TEST FAILED: %0d late reports, expected %0d", lates, 2 + 2 * trials);
    else if (busy != '0) $display("TEST FAILED: busy at the end");
    else if (!newest_sf_valid[0] || newest_sf[0] != SF_W'(105) || newest_sf[1] != SF_W'(9))
      $display("TEST FAILED: newest subframes %0d %0d", newest_sf[0], newest_sf[1]);
    else $display("TEST PASSED: flow complete, values in check.py");
    $finish;
  end

endmodule
