module tb_idft;
  import mh_pkg::*;
  import mh_idft_pkg::*;

  localparam int MAX_SYMBOLS = 4096;
  localparam int MAX_SAMPLES = 400000;
  localparam int MAX_TWIDDLES = 20000;
  localparam int WATCHDOG = 1000000;
  localparam real MAX_ERR_LSB = 4.0;
  localparam real MIN_SNR_DB = 60.0;
  localparam int MAX_JOB_GAP = 4;
  localparam int MAX_STEP_IDLE = 300;
  localparam int MAX_STEPS = 64;
  localparam int BUFFERS = 7;
  localparam int TWIDDLE_LAT = 4;
  // the epoch phase holds the output until its first symbol has waited at the output
  localparam int EPOCH_STALL = 12000;
  // after the last symbol, longer than a symbol takes through the unit
  localparam int DRAIN = 12000;
  // the next job of a killed slot starts after the busy check of the kill
  localparam int KILL_HOLD = 4;
  // an arrival falls due once its symbol has waited this long, which frees a place for the
  // next arrival, so a held input element waits no longer (architecture, inverse DFT)
  localparam int STAMP_WAIT = 1200;
  // the epoch wrap phase releases the output once the input has been held this long, which only
  // a unit full of symbols behind the held output does
  localparam int WRAP_HOLD = 3000;
  // a job of kill type 4 is killed this many cycles after its last element is taken
  localparam int LATE_KILL_WAIT = 3;
  // the reset phase resets the unit at the first symbol start this many cycles after its first
  // input, when every buffer has arrivals in its delay line and the output has started
  localparam int RESET_AFTER = 10500;
  localparam int ARRIVALS_HELD = 512;
  // An epoch that wraps within this many advances would let the epoch wrap phase's first killed
  // symbol match again, so the phase must reach it.
  localparam int WRAP_STEPS_MIN = 512;
  // Twiddle error budget in 2^-14: quarter-wave table at 2^-15 (1/4), first-order correction
  // (1/4 for its rounding, 0.08 for the second-order term), phase truncation (0.02) and the
  // output rounding (1/2). Any rounding to nearest keeps its mean error within half an LSB.
  localparam real TW_MAX_ERR = 1.1;
  localparam real TW_MEAN_ERR = 0.5;
  // the mean signed error of an M lies between 0 and the tie bias of gen.py, as ties round up,
  // give or take this margin for the spread of the mean
  localparam real MEAN_ERR_MARGIN = 0.03125;
  localparam int BFLY_VECTORS = 20000;
  localparam int BFLY_LAT = 5;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  logic eq_valid;
  logic eq_ready;
  eq_re_t eq;
  logic td_valid;
  logic td_ready;
  idft_smp_t td;
  logic kill_valid;
  logic [SLOT_W-1:0] kill_slot;
  logic [N_JOB_SLOTS-1:0] busy;

  mh_idft dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_eq_valid  (eq_valid),
      .o_eq_ready  (eq_ready),
      .i_eq        (eq),
      .o_td_valid  (td_valid),
      .i_td_ready  (td_ready),
      .o_td        (td),
      .i_kill_valid(kill_valid),
      .i_kill_slot (kill_slot),
      .o_busy      (busy)
  );

  // vectors
  int n_symbols;
  int sym_size[MAX_SYMBOLS];
  int sym_num_rb[MAX_SYMBOLS];
  int sym_slot[MAX_SYMBOLS];
  int sym_mod[MAX_SYMBOLS];
  int sym_c_init[MAX_SYMBOLS];
  int sym_index[MAX_SYMBOLS];
  int sym_last_job[MAX_SYMBOLS];
  int sym_mu[MAX_SYMBOLS];
  int sym_phase[MAX_SYMBOLS];
  int sym_kill[MAX_SYMBOLS];
  int sym_job[MAX_SYMBOLS];
  int sym_killed[MAX_SYMBOLS];
  int sym_start[MAX_SYMBOLS];
  logic [15:0] in_re[MAX_SAMPLES];
  logic [15:0] in_im[MAX_SAMPLES];
  real exp_re[MAX_SAMPLES];
  real exp_im[MAX_SAMPLES];

  int errors = 0;
  int wrap_slot = -1;

  // a live symbol entering the arrival queue in the cycle that a live symbol of the same slot
  // and epoch leaves it, counted in the long-job phase
  int queue_cross = 0;

`ifdef MH_TB_INTERNAL
  always @(posedge clk) begin
    if (rst_n && dut.held_push && dut.held_pop && dut.meta_in.slot == dut.meta_head.slot &&
        dut.push_entry.epoch == dut.head_entry.epoch)
      queue_cross++;
  end

  // The long job's symbols take more than a read delay to come in, so the last element of its
  // first symbol is held at the output until a later symbol of the job enters the queue, and
  // then taken in that cycle.
  always @(negedge clk) begin
    if (rst_n && queue_cross == 0 && td_valid && td.last && out_sym < n_symbols &&
        sym_phase[out_sym] == 7)
      td_ready = dut.held_push && dut.meta_in.slot == dut.meta_head.slot &&
          dut.push_entry.epoch == dut.head_entry.epoch;
  end
`else
  initial begin
    $display("netlist build: the arrival queue crossing and the buffer queue peaks are left out,");
    $display("and the write queue check of check.py does not run");
  end
`endif

  // phases 0, 3, 4, 6 and 9 to 11 run with input and output at full rate, phases 5 and 8 with the
  // input at full rate and the output held for a while
  function automatic bit full_rate(int s);
    return sym_phase[s] == 0 || sym_phase[s] == 3 || sym_phase[s] == 4 || sym_phase[s] == 6 ||
        sym_phase[s] >= 8;
  endfunction

  function automatic bit in_phase(int s, int phase);
    return s < n_symbols && sym_phase[s] == phase;
  endfunction

  function automatic bit full_rate_in(int s);
    return full_rate(s) || sym_phase[s] == 5;
  endfunction

  initial begin
    int fd_in;
    int fd_exp;
    int total;
    int code;
    fd_in  = $fopen("idft_in.txt", "r");
    fd_exp = $fopen("idft_exp.txt", "r");
    if (fd_in == 0 || fd_exp == 0) begin
      $display("TEST FAILED: vector files missing");
      $finish;
    end
    code = $fscanf(fd_in, "%d", n_symbols);
    if (code != 1 || n_symbols > MAX_SYMBOLS) begin
      $display("TEST FAILED: more symbols than the testbench holds");
      $finish;
    end
    total = 0;
    for (int s = 0; s < n_symbols; s++) begin
      code = $fscanf(
          fd_in,
          "%d %d %d %d %d %d %d %d %d %d %d",
          sym_size[s],
          sym_num_rb[s],
          sym_slot[s],
          sym_mod[s],
          sym_c_init[s],
          sym_index[s],
          sym_last_job[s],
          sym_mu[s],
          sym_phase[s],
          sym_kill[s],
          sym_job[s]
      );
      sym_killed[s] = 0;
      if (sym_phase[s] == 8 && sym_kill[s] == 4 && wrap_slot < 0) wrap_slot = sym_slot[s];
      if (code != 11) begin
        $display("TEST FAILED: bad symbol header %0d", s);
        $finish;
      end
      sym_start[s] = total;
      if (total + sym_size[s] > MAX_SAMPLES) begin
        $display("TEST FAILED: more samples than the testbench holds");
        $finish;
      end
      for (int k = 0; k < sym_size[s]; k++) begin
        code = $fscanf(fd_in, "%h %h", in_re[total+k], in_im[total+k]);
        code = $fscanf(fd_exp, "%f %f", exp_re[total+k], exp_im[total+k]);
        if (code != 2) begin
          $display("TEST FAILED: expected values short at symbol %0d", s);
          $finish;
        end
      end
      total += sym_size[s];
    end
    $fclose(fd_in);
    $fclose(fd_exp);
    $display("loaded %0d symbols, %0d samples", n_symbols, total);
  end

  int cycle = 0;
  int out_sym = 0;
  int out_k = 0;

  // driver
  int in_sym = 0;
  int in_k = 0;
  int in_done = 0;
  int kills = 0;
  int kill_at = -1;
  int kill_jobs[$];
  int kill_after = 0;
  int kill_hold = 0;
  int epoch_started = 0;
  int cut_started = 0;
  int long_started = 0;
  int cut_short = 0;
  int last_cut_cycle = -1;
  int stall_active = 0;
  int stall_phase = 0;
  int stall_start = 0;
  int wrap_started = 0;
  int due_started = 0;
  int reset_started = 0;
  int reset_wait = 0;
  int reset_done = 0;
  int reset_busy_check = 0;
  int kill_late = 0;
  int kill_late_wait = 0;
  int due_kills = 0;

  task automatic load_element();
    int s;
    int idx;
    eq_re_t e;
    s = in_sym;
    idx = sym_start[s] + in_k;
    e.slot = SLOT_W'(sym_slot[s]);
    e.modulation = mod_e'(sym_mod[s]);
    e.c_init = 31'(sym_c_init[s]);
    e.num_rb = RB_W'(sym_num_rb[s]);
    e.symbol = SYM_W'(sym_index[s]);
    e.first = (in_k == 0);
    e.last = (in_k == sym_size[s] - 1);
    e.last_job = e.last && (sym_last_job[s] != 0);
    e.re = $signed(in_re[idx]);
    e.im = $signed(in_im[idx]);
    e.mu = e.last ? MU_W'(sym_mu[s]) : MU_W'($urandom);
    eq <= e;
  endtask

  // a job of kill type 1 stops at element 5 of its symbol 1 with nothing offered in the kill
  // cycle, or (slots 1 mod 4) with the last element of symbol 1 offered in the kill cycle; a job
  // of kill type 2 is killed in the cycle after its last element
  int skip_pending = 0;

  function automatic int kill_point(int s);
    return (sym_slot[s] % 4 == 1) ? sym_size[s] - 1 : 5;
  endfunction

  task automatic skip_job();
    kill_at = sym_slot[in_sym];
    in_k = 0;
    while (in_sym < n_symbols && sym_slot[in_sym] == kill_at) in_sym++;
  endtask

  always @(posedge clk) begin
    bit cut_now;
    if (rst_n && !in_done) begin
      kill_valid <= 1'b0;
      cut_now = 1'b0;
      if (reset_started != 0 && reset_done == 0) reset_wait++;
      if (reset_started != 0 && reset_done == 0 && reset_wait >= RESET_AFTER && eq_valid &&
          eq_ready && in_k == 0 && in_phase(
              in_sym, 9
          )) begin
        // a reset of one cycle, in the cycle in which the first element just taken is written
        // into the first stage, so that its arrival enters the delay line with the reset
        rst_n <= 1'b0;
        eq_valid <= 1'b0;
        while (in_phase(in_sym, 9)) in_sym++;
      end else if (skip_pending != 0) begin
        skip_pending = 0;
        skip_job();
        eq_valid <= 1'b0;
      end else begin
        if (eq_valid && eq_ready && sym_kill[in_sym] == 3 && in_k == 0) begin
          // cut short after its first element, with nothing offered in the kill cycle
          kill_valid <= 1'b1;
          kill_slot  <= SLOT_W'(sym_slot[in_sym]);
          kill_jobs.push_back(sym_job[in_sym]);
          kills++;
          if (sym_phase[in_sym] == 6) begin
            cut_short++;
            last_cut_cycle = cycle;
          end
          skip_job();
          cut_now = 1'b1;
        end else if (eq_valid && eq_ready) begin
          if (in_k == sym_size[in_sym] - 1) begin
            if (sym_kill[in_sym] == 2 && sym_last_job[in_sym] != 0) kill_after = in_sym + 1;
            if (sym_kill[in_sym] == 4 && sym_last_job[in_sym] != 0) begin
              kill_late = in_sym + 1;
              kill_late_wait = LATE_KILL_WAIT;
            end
            in_k = 0;
            in_sym++;
          end else begin
            in_k++;
          end
        end
        if (cut_now) begin
          eq_valid <= 1'b0;
        end else if (kill_late != 0) begin
          eq_valid <= 1'b0;
          if (kill_late_wait > 0) begin
            kill_late_wait--;
          end else begin
            kill_valid <= 1'b1;
            kill_slot  <= SLOT_W'(sym_slot[kill_late-1]);
            kill_jobs.push_back(sym_job[kill_late-1]);
            kills++;
            kill_late = 0;
            kill_hold = KILL_HOLD;
          end
        end else if (kill_after != 0) begin
          kill_valid <= 1'b1;
          kill_slot  <= SLOT_W'(sym_slot[kill_after-1]);
          kill_jobs.push_back(sym_job[kill_after-1]);
          kills++;
          kill_after = 0;
          kill_hold  = KILL_HOLD;
          eq_valid <= 1'b0;
        end else if (in_sym < n_symbols && sym_kill[in_sym] == 1 && sym_index[in_sym] == 1 &&
            in_k == kill_point(
                in_sym
            ) && !(eq_valid && !eq_ready)) begin
          kill_valid <= 1'b1;
          kill_slot  <= SLOT_W'(sym_slot[in_sym]);
          kill_jobs.push_back(sym_job[in_sym]);
          kills++;
          if (in_k == sym_size[in_sym] - 1) begin
            load_element();
            eq_valid <= 1'b1;
            skip_pending = 1;
          end else begin
            skip_job();
            eq_valid <= 1'b0;
          end
        end else if (in_sym == n_symbols) begin
          in_done = 1;
          eq_valid <= 1'b0;
        end else if (!(eq_valid && !eq_ready)) begin
          if (kill_hold > 0) begin
            kill_hold--;
            eq_valid <= 1'b0;
          end else if (sym_phase[in_sym] == 5 && epoch_started == 0 && out_sym < in_sym) begin
            eq_valid <= 1'b0;
          end else if ((sym_phase[in_sym] == 8 && wrap_started == 0 ||
                        sym_phase[in_sym] == 11 && due_started == 0 ||
                        sym_phase[in_sym] == 9 && reset_started == 0) && out_sym < in_sym) begin
            // these phases start on an empty unit
            eq_valid <= 1'b0;
          end else if (sym_phase[in_sym] == 7 && long_started == 0 && out_sym < in_sym) begin
            // the long-job phase also starts on an empty unit, so its jobs are not queued
            // behind earlier symbols
            eq_valid <= 1'b0;
          end else if (sym_phase[in_sym] == 6 && cut_started == 0 && out_sym < in_sym) begin
            // the cut-short phase starts on an empty unit, so only the arrival times hold it
            eq_valid <= 1'b0;
          end else if (full_rate_in(in_sym) || ($urandom % 10) < 7) begin
            if (sym_phase[in_sym] == 6) cut_started = 1;
            if (sym_phase[in_sym] == 7) long_started = 1;
            if (sym_phase[in_sym] == 5 && epoch_started == 0) begin
              epoch_started = 1;
              stall_active  = 1;
              stall_phase   = 5;
              stall_start   = cycle;
            end
            if (sym_phase[in_sym] == 8 && wrap_started == 0) begin
              wrap_started = 1;
              stall_active = 1;
              stall_phase  = 8;
            end
            if (sym_phase[in_sym] == 11) due_started = 1;
            if (sym_phase[in_sym] == 9) reset_started = 1;
            load_element();
            eq_valid <= 1'b1;
          end else begin
            eq_valid <= 1'b0;
          end
        end
      end
    end
  end

  // The reset of the reset phase drops every symbol not yet out, and the unit must be idle in the
  // first cycle after it.
  int reset_stamps[BUFFERS];
  int reset_arrival = -1;
  int reset_dropped = 0;

  always @(posedge clk) begin
    if (!rst_n && reset_started != 0 && reset_done == 0) begin
      reset_done = 1;
      rst_n <= 1'b1;
      for (int s = out_sym; s < n_symbols; s++) begin
        if (sym_phase[s] == 9 && sym_killed[s] == 0) begin
          sym_killed[s] = 1;
          reset_dropped++;
        end
      end
      out_k = 0;
      skip_killed();
      reset_busy_check = 1;
`ifdef MH_TB_INTERNAL
      reset_arrival = int'(dut.g_stage[0].u_stage.u_buf.stamp_push);
      reset_stamps[0] = int'(dut.g_stage[0].u_stage.u_buf.stamp_count_r);
      reset_stamps[1] = int'(dut.g_stage[1].u_stage.u_buf.stamp_count_r);
      reset_stamps[2] = int'(dut.g_stage[2].u_stage.u_buf.stamp_count_r);
      reset_stamps[3] = int'(dut.g_stage[3].u_stage.u_buf.stamp_count_r);
      reset_stamps[4] = int'(dut.g_stage[4].u_stage.u_buf.stamp_count_r);
      reset_stamps[5] = int'(dut.g_stage[5].u_stage.u_buf.stamp_count_r);
      reset_stamps[BUFFERS-1] = int'(dut.u_out.u_buf.stamp_count_r);
`endif
    end
  end

  task automatic report_reset();
    string line;
    $display("reset phase: %0d symbols not delivered because of the reset, %0d sent after it",
             reset_dropped, count_phase(10));
    if (reset_done == 0 || reset_dropped == 0) begin
      errors++;
      $display("ERROR: the reset phase did not reset the unit with symbols in it");
    end
`ifdef MH_TB_INTERNAL
    line = "arrivals in the delay line of each buffer at the reset:";
    for (int k = 0; k < BUFFERS; k++) line = {line, $sformatf(" %0d", reset_stamps[k])};
    $display("%s, first stage arrival in the reset cycle: %0d", line, reset_arrival);
    for (int k = 0; k < BUFFERS; k++) begin
      if (reset_stamps[k] == 0) begin
        errors++;
        $display("ERROR: buffer %0d had no arrival in its delay line at the reset", k);
      end
    end
    if (reset_arrival != 1) begin
      errors++;
      $display("ERROR: no arrival entered the first stage's delay line in the reset cycle");
    end
`endif
  endtask

  task automatic report_wrap();
`ifdef MH_TB_INTERNAL
    $display(
        "epoch wrap phase: %0d epoch advances of slot %0d while its first killed symbol waited (at least %0d)",
        wrap_steps, wrap_slot, WRAP_STEPS_MIN);
    if (wrap_steps < WRAP_STEPS_MIN) begin
      errors++;
      $display("ERROR: the epoch wrap phase advanced the epoch too few times");
    end
    $display(
        "due-kill phase: %0d kills of a held first element as the first stage's oldest arrival fell due",
        due_kills);
    if (due_kills != 1) begin
      errors++;
      $display("ERROR: the due-kill phase did not kill its held element in a due cycle");
    end
    $display(
        "input register: %0d elements taken while the first stage held the one before, %0d while a symbol cut short waited for its closing write",
        capture_held, capture_abort);
    if (capture_held == 0 || capture_abort == 0) begin
      errors++;
      $display("ERROR: the input register never took an element while its head was held");
    end
    report_read_delay();
`else
    $display(
        "netlist build: epoch advances, due-cycle kill, input register captures and read delays not measured");
`endif
  endtask

  function automatic int count_phase(int phase);
    int c;
    c = 0;
    for (int s = 0; s < n_symbols; s++) c += int'(sym_phase[s] == phase);
    return c;
  endfunction

  // checker
  real max_err = 0.0;
  real bias_re = 0.0;
  real bias_im = 0.0;
  int bias_count = 0;
  real bias_m_re[101];
  real bias_m_im[101];
  int bias_m_count[101];
  real bias_expect[101];
  int bias_loaded = 0;

  initial begin
    int  fd;
    int  m;
    real b;
    fd = $fopen("idft_bias.txt", "r");
    if (fd == 0) begin
      $display("TEST FAILED: tie bias file missing");
      $finish;
    end
    while ($fscanf(
        fd, "%d %f", m, b
    ) == 2) begin
      if (m >= 1 && m <= 100) begin
        bias_expect[m] = b;
        bias_loaded++;
      end
    end
    $fclose(fd);
  end
  real min_snr = 1000.0;
  real sig_energy;
  real err_energy;
  int first_in_cycle = -1;
  int phase0_last_cycle = 0;
  int phase0_samples = 0;
  int last_out_cycle = 0;
  int max_job_gap = 0;
  int reset_job_gap = 0;
  bit empty_gap_strict = 1'b0;
  int in_stall[MAX_SYMBOLS];
  int n_steps = 0;
  int step_from[MAX_STEPS];
  int step_to[MAX_STEPS];
  int step_idle[MAX_STEPS];
  int step_stall[MAX_STEPS];
  int n_empty_steps = 0;
  int empty_from[MAX_STEPS];
  int empty_to[MAX_STEPS];
  int empty_idle[MAX_STEPS];
  int empty_phase[MAX_STEPS];
  int in_first_cycle[MAX_SYMBOLS];
  int cut_hold = 0;
  int cut_hold_start = 0;
  int cut_hold_end = 0;
  int cut_holds = 0;
  int cut_hold_max = 0;
  int cut_hold_max_start = 0;
  int cut_hold_max_cuts = 0;
  int cut_hold_total = 0;
  int input_held = 0;
  int latency_min = 0;
  int latency_max = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      if (eq_valid && eq_ready && first_in_cycle < 0) first_in_cycle = cycle;
      if (eq_valid && eq_ready && eq.first) begin
        for (int s = 0; s < n_symbols; s++) begin
          if (sym_phase[s] == 3 && SLOT_W'(sym_slot[s]) == eq.slot &&
              SYM_W'(sym_index[s]) == eq.symbol) begin
            in_first_cycle[s] = cycle;
          end
        end
      end
      if (td_valid && td_ready) check_element();
      if (kill_valid) apply_kill();
      if (eq_valid && !eq_ready) input_held++;
      else input_held = 0;
      if (stall_active != 0 && stall_phase == 5 && !in_phase(
              in_sym, 5
          ) && cycle - stall_start >= EPOCH_STALL)
        stall_active = 0;
      if (stall_active != 0 && stall_phase == 8 && (!in_phase(
              in_sym, 8
          ) || input_held >= WRAP_HOLD))
        stall_active = 0;
      if (reset_busy_check != 0) begin
        reset_busy_check = 0;
        if (busy != '0) begin
          errors++;
          $display("ERROR: busy %h in the first cycle after the reset", busy);
        end
      end
      if (stall_active != 0) td_ready <= 1'b0;
      else td_ready <= (out_sym < n_symbols && full_rate_in(out_sym)) || (($urandom % 10) < 7);
      if (eq_valid && !eq_ready && in_sym < n_symbols && sym_phase[in_sym] == 3) begin
        in_stall[in_sym]++;
      end
      // input held in the cut-short phase
      if (eq_valid && !eq_ready && in_sym < n_symbols && sym_phase[in_sym] == 6) begin
        if (cut_hold == 0) cut_hold_start = cycle;
        cut_hold++;
      end else if (cut_hold > 0) begin
        cut_holds++;
        if (cut_hold > cut_hold_max) begin
          cut_hold_max = cut_hold;
          cut_hold_max_start = cut_hold_start;
          cut_hold_max_cuts = cut_short;
        end
        cut_hold_end = cycle;
        cut_hold_total += cut_hold;
        cut_hold = 0;
      end
      if (cycle > WATCHDOG) begin
        $display("TEST FAILED: watchdog at cycle %0d, %0d of %0d symbols out", cycle, out_sym,
                 n_symbols);
        $finish;
      end
    end
  end

  task automatic check_element();
    int  s;
    int  idx;
    real dr;
    real di;
    real snr;
    s   = out_sym;
    idx = sym_start[s] + out_k;
    if (s >= n_symbols) begin
      $display("TEST FAILED: output beyond the last symbol");
      $finish;
    end
    if (td.slot != SLOT_W'(sym_slot[s]) || td.modulation != mod_e'(sym_mod[s]) ||
        td.c_init != 31'(sym_c_init[s]) || td.symbol != SYM_W'(sym_index[s]) ||
        td.mu != MU_W'(sym_mu[s]) || td.first != (out_k == 0) ||
        td.last != (out_k == sym_size[s] - 1) ||
        td.last_job != (out_k == sym_size[s] - 1 && sym_last_job[s] != 0)) begin
      errors++;
      if (errors < 10) $display("ERROR: side band mismatch, symbol %0d element %0d", s, out_k);
    end
    dr = real'($signed(td.re)) - exp_re[idx];
    di = real'($signed(td.im)) - exp_im[idx];
    bias_re += dr;
    bias_im += di;
    bias_count++;
    bias_m_re[sym_num_rb[s]] += dr;
    bias_m_im[sym_num_rb[s]] += di;
    bias_m_count[sym_num_rb[s]]++;
    if (dr < 0) dr = -dr;
    if (di < 0) di = -di;
    if (dr > max_err) max_err = dr;
    if (di > max_err) max_err = di;
    if (out_k == 0) begin
      sig_energy = 0.0;
      err_energy = 0.0;
    end
    sig_energy += (exp_re[idx] * exp_re[idx] + exp_im[idx] * exp_im[idx]);
    err_energy += dr * dr + di * di;
    if (dr > MAX_ERR_LSB || di > MAX_ERR_LSB) begin
      errors++;
      if (errors < 10)
        $display(
            "ERROR: M=%0d symbol %0d element %0d got (%0d, %0d) expected (%f, %f)",
            sym_num_rb[s],
            s,
            out_k,
            $signed(
                td.re
            ),
            $signed(
                td.im
            ),
            exp_re[idx],
            exp_im[idx]
        );
    end
    // the cut-short, epoch wrap and due-kill phases hold their input between symbols, so their
    // output gaps are not counted
    if (full_rate(
            s
        ) && sym_phase[s] != 6 && sym_phase[s] != 8 && sym_phase[s] != 11 &&
            (out_k != 0 || sym_index[s] != 0)) begin
      if (sym_phase[s] == 9 || sym_phase[s] == 10) begin
        if (cycle - last_out_cycle > reset_job_gap) reset_job_gap = cycle - last_out_cycle;
      end else if (cycle - last_out_cycle > max_job_gap) begin
        max_job_gap = cycle - last_out_cycle;
      end
      if (cycle - last_out_cycle > MAX_JOB_GAP)
        $display(
            "output gap of %0d cycles inside a job: phase %0d, M=%0d, symbol %0d element %0d",
            cycle - last_out_cycle,
            sym_phase[s],
            sym_num_rb[s],
            s,
            out_k
        );
    end
    if (sym_phase[s] == 3 && out_k == 0) begin
      if (latency_max == 0 || cycle - in_first_cycle[s] < latency_min)
        latency_min = cycle - in_first_cycle[s];
      if (cycle - in_first_cycle[s] > latency_max) latency_max = cycle - in_first_cycle[s];
    end
    if (sym_phase[s] == 3 && out_k == 0 && sym_index[s] == 0 && s > 0 && sym_phase[s-1] == 3 &&
        n_steps < MAX_STEPS) begin
      step_from[n_steps] = sym_num_rb[s-1];
      step_to[n_steps] = sym_num_rb[s];
      step_idle[n_steps] = cycle - last_out_cycle - 1;
      step_stall[n_steps] = in_stall[s];
      n_steps++;
    end
    // job boundaries of the reset phase, which starts on an empty unit and again after the reset
    if ((sym_phase[s] == 9 || sym_phase[s] == 10) && out_k == 0 && sym_index[s] == 0 && s > 0 &&
        sym_phase[s-1] == sym_phase[s] && n_empty_steps < MAX_STEPS) begin
      empty_from[n_empty_steps] = sym_num_rb[s-1];
      empty_to[n_empty_steps] = sym_num_rb[s];
      empty_idle[n_empty_steps] = cycle - last_out_cycle - 1;
      empty_phase[n_empty_steps] = sym_phase[s];
      n_empty_steps++;
    end
    last_out_cycle = cycle;
    if (sym_phase[s] == 0) begin
      phase0_last_cycle = cycle;
      phase0_samples++;
    end
    if (out_k == sym_size[s] - 1) begin
      snr = 10.0 * $log10(sig_energy / (err_energy + 1.0e-9));
      if (snr < min_snr) min_snr = snr;
      if (snr < MIN_SNR_DB) begin
        errors++;
        $display("ERROR: M=%0d symbol %0d SNR %f dB", sym_num_rb[s], s, snr);
      end
      out_k = 0;
      out_sym++;
      skip_killed();
      if (out_sym == n_symbols)
        fork
          begin
            repeat (DRAIN) @(posedge clk);
            finish();
          end
        join_none
    end else begin
      out_k++;
    end
  endtask

  function automatic int count_killed();
    int c;
    c = 0;
    for (int s = 0; s < n_symbols; s++) c += sym_killed[s];
    return c;
  endfunction

  task automatic skip_killed();
    while (out_sym < n_symbols && sym_killed[out_sym] != 0) out_sym++;
  endtask

  // symbols of the killed job that are not fully out are never delivered
  task automatic apply_kill();
    int slot;
    int job;
    slot = int'(kill_slot);
    job  = kill_jobs.pop_front();
    for (int s = out_sym; s < n_symbols; s++) begin
      if (sym_job[s] == job) sym_killed[s] = 1;
    end
    if (out_sym < n_symbols && sym_killed[out_sym] != 0) begin
      out_k = 0;
      skip_killed();
    end
    fork
      begin
        repeat (2) @(posedge clk);
        if (busy[slot]) begin
          errors++;
          $display("ERROR: slot %0d still busy two cycles after its kill", slot);
        end
      end
    join_none
    if (out_sym == n_symbols) begin
      fork
        begin
          repeat (DRAIN) @(posedge clk);
          finish();
        end
      join_none
    end
  endtask

  // the input hold caused by symbols cut short by kills, against the wait of an arrival
  task automatic report_cut_short();
    $display("cut-short phase: %0d symbols cut short, %0d input holds of %0d cycles in all",
             cut_short, cut_holds, cut_hold_total);
    $display(
        "longest input hold %0d cycles (bound %0d), from cycle %0d after %0d symbols cut short",
        cut_hold_max, STAMP_WAIT, cut_hold_max_start, cut_hold_max_cuts);
    $display("last input hold ended %0d cycles after the last symbol was cut short",
             cut_hold_end - last_cut_cycle);
    if (cut_hold_max > STAMP_WAIT) begin
      errors++;
      $display("ERROR: input held longer than an arrival time waits");
    end
    if (cut_short < IDFT_STAMP_DEPTH + 10 || cut_hold_max == 0) begin
      errors++;
      $display("ERROR: the cut-short phase did not fill the arrival-time queue");
    end
  endtask

  // idle output cycles at a job boundary of the size-step phase, less the largest idle count
  // seen at a same-size boundary of that phase
  task automatic report_steps();
    int same;
    int worst;
    same  = -1;
    worst = 0;
    for (int i = 0; i < n_steps; i++) begin
      if (step_from[i] == step_to[i] && step_idle[i] > same) same = step_idle[i];
    end
    if (n_steps == 0 || same < 0) begin
      errors++;
      $display("ERROR: size-step phase has no same-size boundary");
      return;
    end
    $display("size steps: M from, M to, idle output cycles, excess over same size, input stall");
    for (int i = 0; i < n_steps; i++) begin
      $display("  %3d -> %3d  %6d  %6d  %6d", step_from[i], step_to[i], step_idle[i],
               step_idle[i] - same, step_stall[i]);
      if (step_idle[i] - same > worst) worst = step_idle[i] - same;
    end
    $display("size-step phase, first input to first output of a symbol: %0d to %0d cycles",
             latency_min, latency_max);
    $display("largest excess idle output at a size step: %0d cycles (bound %0d)", worst,
             MAX_STEP_IDLE);
    if (worst > MAX_STEP_IDLE) errors++;
    $display(
        "reset phase job boundaries (before, after the reset): M from, M to, idle output cycles");
    worst = 0;
    for (int i = 0; i < n_empty_steps; i++) begin
      $display("  %s %3d -> %3d  %6d", (empty_phase[i] == 9) ? "before" : "after ", empty_from[i],
               empty_to[i], empty_idle[i]);
      if (empty_idle[i] > worst) worst = empty_idle[i];
    end
    $display("largest idle output at a job boundary of the reset phase: %0d cycles (bound %0d)",
             worst, MAX_STEP_IDLE);
    if (worst > MAX_STEP_IDLE || n_empty_steps == 0) errors++;
  endtask

  // A symbol of 1,200 elements is read once its last element is in, a few cycles after its read
  // delay, so from an empty unit the M = 100 jobs of phases 9 and 10 leave with gaps above
  // MAX_JOB_GAP. They are held to the job boundary allowance here, and to MAX_JOB_GAP with
  // +empty_gap_strict, which the idft_empty test gives.
  task automatic report_reset_gap();
    int bound;
    bound = empty_gap_strict ? MAX_JOB_GAP : MAX_STEP_IDLE;
    $display("largest gap between outputs inside a job of the reset phase: %0d cycles (bound %0d)",
             reset_job_gap, bound);
    if (!empty_gap_strict)
      $display(
          "gaps inside a job of phases 9 and 10 not checked against MAX_JOB_GAP (%0d), that check is left to the idft_empty test",
          MAX_JOB_GAP
      );
    if (reset_job_gap > bound) begin
      errors++;
      $display("ERROR: output gap of %0d cycles inside a job of the reset phase, above %0d",
               reset_job_gap, bound);
    end
  endtask

  task automatic report_twiddles();
    real mean_re;
    real mean_im;
    mean_re = tw_sum_re / tw_count;
    mean_im = tw_sum_im / tw_count;
    $display("twiddles: %0d of %0d checked, %0d off the nearest value", tw_checked, tw_count,
             tw_off_nearest);
    $display("twiddle error: largest %f LSB (bound %f), mean re %f im %f LSB (bound %f)",
             tw_max_err, TW_MAX_ERR, mean_re, mean_im, TW_MEAN_ERR);
    if (tw_checked != tw_count || tw_max_err > TW_MAX_ERR || abs_real(
            mean_re
        ) > TW_MEAN_ERR || abs_real(
            mean_im
        ) > TW_MEAN_ERR) begin
      errors++;
      $display("ERROR: twiddle unit outside its error bounds");
    end
  endtask

  task automatic report_bias();
    real mean_re;
    real mean_im;
    real low;
    real high;
    int  outside;
    int  sizes;
    outside = 0;
    sizes = 0;
    low = -MEAN_ERR_MARGIN;
    $display("mean signed error per M (re, im, tie bias) in LSB, margin %f:", MEAN_ERR_MARGIN);
    for (int m = 1; m <= 100; m++) begin
      if (bias_m_count[m] == 0) continue;
      sizes++;
      mean_re = bias_m_re[m] / bias_m_count[m];
      mean_im = bias_m_im[m] / bias_m_count[m];
      high = bias_expect[m] + MEAN_ERR_MARGIN;
      $display("  M=%3d %9.5f %9.5f %9.5f  (%0d samples)", m, mean_re, mean_im, bias_expect[m],
               bias_m_count[m]);
      if (mean_re < low || mean_re > high || mean_im < low || mean_im > high) begin
        outside++;
        $display("ERROR: M=%0d mean signed error outside %f to %f", m, low, high);
      end
    end
    $display("mean signed error over %0d samples: re %f im %f LSB, %0d of %0d sizes outside",
             bias_count, bias_re / bias_count, bias_im / bias_count, outside, sizes);
    if (outside != 0 || bias_loaded != 34 || sizes != 34) errors++;
  endtask

  task automatic finish();
    $display("symbols %0d, max abs error %f LSB (bound %f), min SNR %f dB (bound %f)", n_symbols,
             max_err, MAX_ERR_LSB, min_snr, MIN_SNR_DB);
    $display("full-rate phase: %0d samples in %0d cycles from first input", phase0_samples,
             phase0_last_cycle - first_in_cycle + 1);
    $display("kills %0d, killed symbols skipped %0d", kills, count_killed());
    $display(
        "largest gap between outputs inside a job at full rate, reset phase apart: %0d cycles (bound %0d)",
        max_job_gap, MAX_JOB_GAP);
    if (max_job_gap > MAX_JOB_GAP) errors++;
    report_reset_gap();
`ifdef MH_TB_INTERNAL
    $display(
        "long-job phase: %0d cycles in which a symbol enters the arrival queue as one of its job leaves",
        queue_cross);
    if (queue_cross == 0) begin
      errors++;
      $display("ERROR: no symbol entered the arrival queue as one of its job left");
    end
`endif
    report_steps();
    report_cut_short();
    report_reset();
    report_wrap();
`ifdef MH_TB_INTERNAL
    report_queues();
`else
    $display("write queue peaks not measured");
`endif
    report_twiddles();
    report_bias();
    report_bfly();
    if (busy != '0) begin
      errors++;
      $display("ERROR: busy %h after the last symbol", busy);
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  endtask

`ifdef MH_TB_INTERNAL
  // write queue depth of every stage buffer, overall and per M while a buffer writes and reads
  // symbols of one size
  int q_peak[BUFFERS];
  int q_peak_m[101][BUFFERS];
  int q_wr_rb[BUFFERS];

  task automatic queue_probe(int k, int count0, int count1, bit wr_valid, int wr_rb, bit head_valid,
                             int head_rb);
    int depth;
    depth = (count0 > count1) ? count0 : count1;
    if (wr_valid) q_wr_rb[k] = wr_rb;
    if (depth > q_peak[k]) q_peak[k] = depth;
    if (head_valid && head_rb == q_wr_rb[k] && head_rb <= 100 && depth > q_peak_m[head_rb][k])
      q_peak_m[head_rb][k] = depth;
  endtask

  for (genvar k = 0; k < BUFFERS - 1; k++) begin : g_queue_probe
    always @(posedge clk) begin
      if (rst_n)
        queue_probe(k, int'(dut.g_stage[k].u_stage.u_buf.q_count[0]),
                    int'(dut.g_stage[k].u_stage.u_buf.q_count[1]),
                    dut.g_stage[k].u_stage.u_buf.i_wr_valid,
                    int'(dut.g_stage[k].u_stage.u_buf.i_wr.num_rb),
                    dut.g_stage[k].u_stage.u_buf.head_valid_r,
                    int'(dut.g_stage[k].u_stage.u_buf.head_num_rb_r));
    end
  end

  always @(posedge clk) begin
    if (rst_n)
      queue_probe(BUFFERS - 1, int'(dut.u_out.u_buf.q_count[0]), int'(dut.u_out.u_buf.q_count[1]),
                  dut.u_out.u_buf.i_wr_valid, int'(dut.u_out.u_buf.i_wr.num_rb),
                  dut.u_out.u_buf.head_valid_r, int'(dut.u_out.u_buf.head_num_rb_r));
  end

  // arrival time queue occupancy of every buffer
  int stamp_peak[BUFFERS];

  for (genvar k = 0; k < BUFFERS - 1; k++) begin : g_stamp_probe
    always @(posedge clk) begin
      if (rst_n && int'(dut.g_stage[k].u_stage.u_buf.stamp_count_r) > stamp_peak[k])
        stamp_peak[k] = int'(dut.g_stage[k].u_stage.u_buf.stamp_count_r);
    end
  end

  always @(posedge clk) begin
    if (rst_n && int'(dut.u_out.u_buf.stamp_count_r) > stamp_peak[BUFFERS-1])
      stamp_peak[BUFFERS-1] = int'(dut.u_out.u_buf.stamp_count_r);
  end

  // Every buffer reads a symbol no earlier than STAMP_WAIT cycles after its first element was
  // written (architecture, inverse DFT), counted from the buffer's ports. A reset empties the
  // buffers, so the arrivals seen before it are forgotten.
  longint arr_time[BUFFERS][ARRIVALS_HELD];
  int arr_head[BUFFERS];
  int arr_tail[BUFFERS];
  bit arr_open[BUFFERS];
  bit rd_open[BUFFERS];
  int read_starts[BUFFERS];
  longint read_wait_min[BUFFERS];
  int read_early = 0;

  task automatic read_delay_probe(int k, bit wr_valid, bit wr_ready, bit wr_sym_last, bit rd_en,
                                  bit rd_last);
    longint wait_cycles;
    if (wr_valid && wr_ready) begin
      if (!arr_open[k]) begin
        if (arr_tail[k] - arr_head[k] == ARRIVALS_HELD) begin
          errors++;
          $display("ERROR: more arrivals in buffer %0d than the testbench holds", k);
        end
        arr_time[k][arr_tail[k]%ARRIVALS_HELD] = longint'($time);
        arr_tail[k]++;
      end
      arr_open[k] = !wr_sym_last;
    end
    if (rd_en) begin
      if (!rd_open[k]) begin
        if (arr_tail[k] == arr_head[k]) begin
          errors++;
          $display("ERROR: buffer %0d reads a symbol that has not arrived", k);
        end else begin
          // two time units a cycle
          wait_cycles = (longint'($time) - arr_time[k][arr_head[k]%ARRIVALS_HELD]) / 2;
          arr_head[k]++;
          read_starts[k]++;
          if (read_starts[k] == 1 || wait_cycles < read_wait_min[k]) read_wait_min[k] = wait_cycles;
          if (wait_cycles < STAMP_WAIT) begin
            read_early++;
            errors++;
            if (read_early < 10)
              $display(
                  "ERROR: buffer %0d reads a symbol %0d cycles after its arrival", k, wait_cycles
              );
          end
        end
      end
      rd_open[k] = !rd_last;
    end
  endtask

  task automatic read_delay_clear(int k);
    arr_head[k] = 0;
    arr_tail[k] = 0;
    arr_open[k] = 1'b0;
    rd_open[k]  = 1'b0;
  endtask

  for (genvar k = 0; k < BUFFERS - 1; k++) begin : g_read_delay_probe
    always @(posedge clk) begin
      if (!rst_n) read_delay_clear(k);
      else
        read_delay_probe(
            k, dut.g_stage[k].u_stage.u_buf.i_wr_valid, dut.g_stage[k].u_stage.u_buf.o_wr_ready,
            dut.g_stage[k].u_stage.u_buf.i_wr.sym_last, dut.g_stage[k].u_stage.u_buf.i_rd_en,
            dut.g_stage[k].u_stage.u_buf.i_rd_last);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) read_delay_clear(BUFFERS - 1);
    else
      read_delay_probe(BUFFERS - 1, dut.u_out.u_buf.i_wr_valid, dut.u_out.u_buf.o_wr_ready,
                       dut.u_out.u_buf.i_wr.sym_last, dut.u_out.u_buf.i_rd_en,
                       dut.u_out.u_buf.i_rd_last);
  end

  task automatic report_read_delay();
    string line;
    line = "shortest read delay per buffer (stage buffers 0 to 5, output buffer):";
    for (int k = 0; k < BUFFERS; k++) line = {line, $sformatf(" %0d", read_wait_min[k])};
    $display("%s (bound %0d), %0d reads earlier", line, STAMP_WAIT, read_early);
    for (int k = 0; k < BUFFERS; k++) begin
      if (read_starts[k] == 0) begin
        errors++;
        $display("ERROR: buffer %0d read no symbol", k);
      end
    end
  endtask

  // The input register takes an element while the first stage holds the one before it, and while
  // a symbol cut short waits for its closing write.
  int capture_held = 0;
  int capture_abort = 0;

  always @(posedge clk) begin
    if (rst_n && eq_valid && eq_ready) begin
      if (dut.skid_valid_r[0] && !dut.in_fire) capture_held++;
      if (dut.in_abort_r) capture_abort++;
    end
  end

  // The held first element of the due-kill phase's killed job is killed in a cycle in which the
  // first stage's arrival count is full and its oldest arrival falls due.
  always @(negedge clk) begin
    if (rst_n && in_sym < n_symbols && sym_kill[in_sym] == 5 && in_k > 0 && skip_pending == 0 &&
        dut.skid_valid_r[0] && dut.skid_data_r[0].first &&
        int'(dut.skid_data_r[0].slot) == sym_slot[in_sym] &&
        dut.g_stage[0].u_stage.u_buf.stamp_pop && !dut.g_stage[0].u_stage.u_buf.stamp_ready) begin
      kill_valid = 1'b1;
      kill_slot  = SLOT_W'(sym_slot[in_sym]);
      kill_jobs.push_back(sym_job[in_sym]);
      kills++;
      due_kills++;
      skip_pending = 1;
    end
  end

  // epoch advances of the epoch wrap phase's slot while its first killed symbol waits behind the
  // held output
  int wrap_steps = 0;

  always @(posedge clk) begin
    if (rst_n && stall_active != 0 && stall_phase == 8 && wrap_slot >= 0 && dut.epoch_step[wrap_slot])
      wrap_steps++;
  end

  task automatic report_queues();
    string line;
    $display(
        "write queue peak depth per M (stage buffers 0 to 5, output buffer), same-size traffic");
    for (int m = 1; m <= 100; m++) begin
      if (q_peak_m[m][0] == 0 && q_peak_m[m][BUFFERS-1] == 0) continue;
      line = $sformatf("  M=%3d", m);
      for (int k = 0; k < BUFFERS; k++) line = {line, $sformatf(" %3d", q_peak_m[m][k])};
      $display("%s", line);
    end
    line = "write queue peak depth over the whole run:";
    for (int k = 0; k < BUFFERS; k++) line = {line, $sformatf(" %0d", q_peak[k])};
    $display("%s", line);
    line = "arrival time queue peak over the whole run:";
    for (int k = 0; k < BUFFERS; k++) line = {line, $sformatf(" %0d", stamp_peak[k])};
    $display("%s (depth %0d)", line, IDFT_STAMP_DEPTH);
    for (int k = 0; k < BUFFERS; k++) begin
      if (q_peak[k] >= IDFT_QUEUE_DEPTH) begin
        errors++;
        $display("ERROR: write queue of buffer %0d full, its writer was held", k);
      end
    end
  endtask
`endif

  // twiddle unit against the rounded ideal cos and sin of every phase of every stage size
  int tw_count = 0;
  logic [31:0] tw_phase_list[MAX_TWIDDLES];
  real tw_re_list[MAX_TWIDDLES];
  real tw_im_list[MAX_TWIDDLES];
  logic [31:0] tw_phase;
  logic signed [15:0] tw_re;
  logic signed [15:0] tw_im;
  int tw_next = 0;
  int tw_pipe[TWIDDLE_LAT+1];
  int tw_checked = 0;
  int tw_off_nearest = 0;
  real tw_max_err = 0.0;
  real tw_sum_re = 0.0;
  real tw_sum_im = 0.0;

  mh_idft_twiddle u_twiddle_check (
      .i_clk  (clk),
      .i_en   (1'b1),
      .i_phase(tw_phase),
      .o_re   (tw_re),
      .o_im   (tw_im)
  );

  initial begin
    int fd;
    int code;
    fd = $fopen("idft_twiddle.txt", "r");
    if (fd == 0) begin
      $display("TEST FAILED: twiddle file missing");
      $finish;
    end
    code = $fscanf(fd, "%d", tw_count);
    if (code != 1 || tw_count > MAX_TWIDDLES || tw_count <= 0) begin
      $display("TEST FAILED: bad twiddle count");
      $finish;
    end
    for (int i = 0; i < tw_count; i++) begin
      code = $fscanf(fd, "%h %f %f", tw_phase_list[i], tw_re_list[i], tw_im_list[i]);
      if (code != 3) begin
        $display("TEST FAILED: twiddle file short at line %0d", i);
        $finish;
      end
    end
    $fclose(fd);
    for (int i = 0; i <= TWIDDLE_LAT; i++) tw_pipe[i] = -1;
  end

  function automatic real abs_real(real x);
    return (x < 0.0) ? -x : x;
  endfunction

  always @(posedge clk) begin
    int  i;
    real err_re;
    real err_im;
    i = tw_pipe[TWIDDLE_LAT];
    if (i >= 0) begin
      err_re = real'(tw_re) - tw_re_list[i];
      err_im = real'(tw_im) - tw_im_list[i];
      tw_checked++;
      tw_sum_re += err_re;
      tw_sum_im += err_im;
      if (abs_real(err_re) > 0.5 || abs_real(err_im) > 0.5) tw_off_nearest++;
      if (abs_real(err_re) > tw_max_err) tw_max_err = abs_real(err_re);
      if (abs_real(err_im) > tw_max_err) tw_max_err = abs_real(err_im);
    end
    for (int k = TWIDDLE_LAT; k > 0; k--) tw_pipe[k] = tw_pipe[k-1];
    if (tw_count > 0 && tw_next < tw_count) begin
      tw_phase <= tw_phase_list[tw_next];
      tw_pipe[0] = tw_next;
      tw_next++;
    end else begin
      tw_pipe[0] = -1;
    end
  end

  // butterfly against the radix-r DFT with the rounded ideal coefficients, halved and rounded
  // half up, bit for bit; radix 1 passes its input unchanged
  int bf_coef_c[6][5];
  int bf_coef_s[6][5];
  logic [2:0] bf_radix;
  logic [2:0] bf_index;
  idft_cplx_t bf_x[5];
  idft_cplx_t bf_y;
  longint bf_exp_re[BFLY_VECTORS];
  longint bf_exp_im[BFLY_VECTORS];
  int bf_pipe[BFLY_LAT+1];
  int bf_next = 0;
  int bf_checked = 0;
  int bf_mismatch = 0;
  int bf_loaded = 0;

  mh_idft_bfly u_bfly_check (
      .i_clk  (clk),
      .i_en   (1'b1),
      .i_radix(bf_radix),
      .i_index(bf_index),
      .i_x0   (bf_x[0]),
      .i_x1   (bf_x[1]),
      .i_x2   (bf_x[2]),
      .i_x3   (bf_x[3]),
      .i_x4   (bf_x[4]),
      .o_y    (bf_y)
  );

  initial begin
    int fd;
    int code;
    int r;
    int i;
    int c;
    int sn;
    fd = $fopen("idft_bfly_coef.txt", "r");
    if (fd == 0) begin
      $display("TEST FAILED: butterfly coefficient file missing");
      $finish;
    end
    for (int line = 0; line < 15; line++) begin
      code = $fscanf(fd, "%d %d %d %d", r, i, c, sn);
      if (code != 4 || r < 1 || r > 5 || i >= r) begin
        $display("TEST FAILED: bad butterfly coefficient line %0d", line);
        $finish;
      end
      bf_coef_c[r][i] = c;
      bf_coef_s[r][i] = sn;
    end
    $fclose(fd);
    bf_loaded = 1;
    for (int k = 0; k <= BFLY_LAT; k++) bf_pipe[k] = -1;
  end

  function automatic idft_cplx_t bf_random();
    idft_cplx_t x;
    x.re = IDFT_DATA_W'(int'($urandom % (1 << 19)) - (1 << 18));
    x.im = IDFT_DATA_W'(int'($urandom % (1 << 19)) - (1 << 18));
    return x;
  endfunction

  always @(posedge clk) begin
    int v;
    int r;
    int k;
    longint sum_re;
    longint sum_im;
    idft_cplx_t x[5];
    v = bf_pipe[BFLY_LAT];
    if (v >= 0) begin
      bf_checked++;
      if (longint'(bf_y.re) != bf_exp_re[v] || longint'(bf_y.im) != bf_exp_im[v]) begin
        bf_mismatch++;
        if (bf_mismatch < 5)
          $display(
              "ERROR: butterfly vector %0d got (%0d, %0d) expected (%0d, %0d)",
              v,
              bf_y.re,
              bf_y.im,
              bf_exp_re[v],
              bf_exp_im[v]
          );
      end
    end
    for (int p = BFLY_LAT; p > 0; p--) bf_pipe[p] = bf_pipe[p-1];
    bf_pipe[0] = -1;
    if (bf_loaded != 0 && bf_next < BFLY_VECTORS) begin
      r = 1 + int'($urandom % 5);
      k = int'($urandom % r);
      for (int m = 0; m < 5; m++) x[m] = bf_random();
      if (r == 1) begin
        sum_re = longint'(x[0].re);
        sum_im = longint'(x[0].im);
      end else begin
        sum_re = longint'(x[0].re) <<< IDFT_COEF_FRAC;
        sum_im = longint'(x[0].im) <<< IDFT_COEF_FRAC;
        for (int m = 1; m < r; m++) begin
          sum_re += longint'(x[m].re) * bf_coef_c[r][(m*k)%r] -
              longint'(x[m].im) * bf_coef_s[r][(m*k)%r];
          sum_im += longint'(x[m].re) * bf_coef_s[r][(m*k)%r] +
              longint'(x[m].im) * bf_coef_c[r][(m*k)%r];
        end
        sum_re = (sum_re + (longint'(1) <<< IDFT_COEF_FRAC)) >>> (IDFT_COEF_FRAC + 1);
        sum_im = (sum_im + (longint'(1) <<< IDFT_COEF_FRAC)) >>> (IDFT_COEF_FRAC + 1);
      end
      bf_exp_re[bf_next] = sum_re;
      bf_exp_im[bf_next] = sum_im;
      bf_radix <= 3'(r);
      bf_index <= 3'(k);
      for (int m = 0; m < 5; m++) bf_x[m] <= x[m];
      bf_pipe[0] = bf_next;
      bf_next++;
    end
  end

  task automatic report_bfly();
    $display("butterfly: %0d of %0d vectors checked bit for bit, %0d differ", bf_checked,
             BFLY_VECTORS, bf_mismatch);
    if (bf_checked != BFLY_VECTORS || bf_mismatch != 0) errors++;
  endtask

  initial begin
    empty_gap_strict = $test$plusargs("empty_gap_strict");
    eq_valid = 1'b0;
    eq = '0;
    td_ready = 1'b0;
    kill_valid = 1'b0;
    kill_slot = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
  end

endmodule
