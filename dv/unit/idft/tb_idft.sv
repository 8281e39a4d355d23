module tb_idft;
  import mh_pkg::*;

  localparam int MAX_SYMBOLS = 512;
  localparam int MAX_SAMPLES = 200000;
  localparam int WATCHDOG = 400000;
  localparam real MAX_ERR_LSB = 4.0;
  localparam real MIN_SNR_DB = 60.0;
  localparam int MAX_JOB_GAP = 4;
  localparam int MAX_STEP_IDLE = 300;
  localparam int MAX_STEPS = 64;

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
  int sym_killed[MAX_SYMBOLS];
  int sym_start[MAX_SYMBOLS];
  logic [15:0] in_re[MAX_SAMPLES];
  logic [15:0] in_im[MAX_SAMPLES];
  real exp_re[MAX_SAMPLES];
  real exp_im[MAX_SAMPLES];

  int errors = 0;

  // phases 0 and 3 run with input and output at full rate
  function automatic bit full_rate(int s);
    return sym_phase[s] == 0 || sym_phase[s] == 3;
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
    code  = $fscanf(fd_in, "%d", n_symbols);
    total = 0;
    for (int s = 0; s < n_symbols; s++) begin
      code = $fscanf(
          fd_in,
          "%d %d %d %d %d %d %d %d %d %d",
          sym_size[s],
          sym_num_rb[s],
          sym_slot[s],
          sym_mod[s],
          sym_c_init[s],
          sym_index[s],
          sym_last_job[s],
          sym_mu[s],
          sym_phase[s],
          sym_kill[s]
      );
      sym_killed[s] = 0;
      if (code != 10) begin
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

  // driver
  int in_sym = 0;
  int in_k = 0;
  int in_done = 0;
  int kills = 0;
  int kill_at = -1;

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

  // a killed job stops at element 5 of its symbol 1 with nothing offered in the kill cycle, or
  // (slots 1 mod 4) with the last element of symbol 1 offered in the kill cycle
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
    if (rst_n && !in_done) begin
      kill_valid <= 1'b0;
      if (skip_pending != 0) begin
        skip_pending = 0;
        skip_job();
        eq_valid <= 1'b0;
      end else begin
        if (eq_valid && eq_ready) begin
          if (in_k == sym_size[in_sym] - 1) begin
            in_k = 0;
            in_sym++;
          end else begin
            in_k++;
          end
        end
        if (in_sym < n_symbols && sym_kill[in_sym] != 0 && sym_index[in_sym] == 1 &&
            in_k == kill_point(
                in_sym
            ) && !(eq_valid && !eq_ready)) begin
          kill_valid <= 1'b1;
          kill_slot  <= SLOT_W'(sym_slot[in_sym]);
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
          if (full_rate(in_sym) || ($urandom % 10) < 7) begin
            load_element();
            eq_valid <= 1'b1;
          end else begin
            eq_valid <= 1'b0;
          end
        end
      end
    end
  end

  // checker
  int out_sym = 0;
  int out_k = 0;
  real max_err = 0.0;
  real min_snr = 1000.0;
  real sig_energy;
  real err_energy;
  int cycle = 0;
  int first_in_cycle = -1;
  int phase0_last_cycle = 0;
  int phase0_samples = 0;
  int last_out_cycle = 0;
  int max_job_gap = 0;
  int in_stall[MAX_SYMBOLS];
  int n_steps = 0;
  int step_from[MAX_STEPS];
  int step_to[MAX_STEPS];
  int step_idle[MAX_STEPS];
  int step_stall[MAX_STEPS];
  int in_first_cycle[MAX_SYMBOLS];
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
      td_ready <= (out_sym < n_symbols && full_rate(out_sym)) || (($urandom % 10) < 7);
      if (eq_valid && !eq_ready && in_sym < n_symbols && sym_phase[in_sym] == 3) begin
        in_stall[in_sym]++;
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
    if (full_rate(s) && (out_k != 0 || sym_index[s] != 0)) begin
      if (cycle - last_out_cycle > max_job_gap) max_job_gap = cycle - last_out_cycle;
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
            repeat (4) @(posedge clk);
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

  // symbols of the killed slot that are not fully out are never delivered
  task automatic apply_kill();
    int slot;
    slot = int'(kill_slot);
    for (int s = out_sym; s < n_symbols; s++) begin
      if (sym_slot[s] == slot) sym_killed[s] = 1;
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
          repeat (4) @(posedge clk);
          finish();
        end
      join_none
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
  endtask

  task automatic finish();
    $display("symbols %0d, max abs error %f LSB (bound %f), min SNR %f dB (bound %f)", n_symbols,
             max_err, MAX_ERR_LSB, min_snr, MIN_SNR_DB);
    $display("full-rate phase: %0d samples in %0d cycles from first input", phase0_samples,
             phase0_last_cycle - first_in_cycle + 1);
    $display("kills %0d, killed symbols skipped %0d", kills, count_killed());
    $display("largest gap between outputs inside a job at full rate: %0d cycles (bound %0d)",
             max_job_gap, MAX_JOB_GAP);
    if (max_job_gap > MAX_JOB_GAP) errors++;
    report_steps();
    if (busy != '0) begin
      errors++;
      $display("ERROR: busy %h after the last symbol", busy);
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  endtask

  initial begin
    eq_valid = 1'b0;
    eq = '0;
    td_ready = 1'b0;
    kill_valid = 1'b0;
    kill_slot = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
  end

endmodule
