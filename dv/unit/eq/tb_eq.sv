module tb_eq;
  import mh_pkg::*;

  localparam int MAX_RE = 32768;
  localparam int KILL_SLOT = 63;
  localparam int KILL_AFTER = 500;
  localparam int WATCHDOG = 400000;
  localparam real BOUND_ABS = 1.5;
  localparam real BOUND_REL = 1.0 / 16384.0;
  localparam int MU_BOUND = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic re_valid;
  logic re_ready;
  chest_re_t re;
  logic eq_valid;
  logic eq_ready;
  eq_re_t eq;
  logic kill_valid;
  logic [SLOT_W-1:0] kill_slot;
  logic [N_JOB_SLOTS-1:0] busy;

  chest_re_t stim[MAX_RE];
  int exp_slot[MAX_RE];
  real exp_re[MAX_RE];
  real exp_im[MAX_RE];
  int exp_mu[MAX_RE];
  int exp_exact[MAX_RE];
  int n_re;
  int sent;
  int got;
  int exp_idx;
  int errors;
  int killed_seen;
  int cycle;
  bit kill_done;
  real max_err;
  int max_mu_err;

  always #1 clk = ~clk;

  mh_eq u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_re_valid(re_valid),
      .o_re_ready(re_ready),
      .i_re(re),
      .o_eq_valid(eq_valid),
      .i_eq_ready(eq_ready),
      .o_eq(eq),
      .i_kill_valid(kill_valid),
      .i_kill_slot(kill_slot),
      .o_busy(busy)
  );

  initial begin
    int fd;
    int slot;
    int m;
    int sym;
    int first;
    int last;
    int last_job;
    int yr;
    int yi;
    int hr;
    int hi;
    int nv;
    int code;
    fd = $fopen("eq_in.txt", "r");
    if (fd == 0) $fatal(1, "TEST FAILED: eq_in.txt missing");
    code = $fscanf(fd, "%d\n", n_re);
    if (n_re > MAX_RE) $fatal(1, "TEST FAILED: more than %0d elements", MAX_RE);
    for (int i = 0; i < n_re; i++) begin
      code = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d %d %d\n",
          slot,
          m,
          sym,
          first,
          last,
          last_job,
          yr,
          yi,
          hr,
          hi,
          nv
      );
      if (code != 11) $fatal(1, "TEST FAILED: bad input line %0d", i);
      stim[i] = '0;
      stim[i].slot = SLOT_W'(slot);
      stim[i].num_rb = RB_W'(m);
      stim[i].symbol = SYM_W'(sym);
      stim[i].first = first[0];
      stim[i].last = last[0];
      stim[i].last_job = last_job[0];
      stim[i].y_re = RE_W'(yr);
      stim[i].y_im = RE_W'(yi);
      stim[i].h_re = H_W'(hr);
      stim[i].h_im = H_W'(hi);
      stim[i].noise_var = NVAR_W'(nv);
    end
    $fclose(fd);
    fd = $fopen("eq_exp.txt", "r");
    if (fd == 0) $fatal(1, "TEST FAILED: eq_exp.txt missing");
    for (int i = 0; i < n_re; i++) begin
      code = $fscanf(fd, "%d %f %f %d %d\n", exp_slot[i], exp_re[i], exp_im[i], exp_mu[i],
                     exp_exact[i]);
      if (code != 5) $fatal(1, "TEST FAILED: bad expected line %0d", i);
    end
    $fclose(fd);
  end

  // driver with random gaps; the killed job stops at the kill like the upstream unit would
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      re_valid <= 1'b0;
      sent <= 0;
      kill_valid <= 1'b0;
      kill_done <= 1'b0;
    end else begin
      kill_valid <= 1'b0;
      if (re_valid && re_ready) sent <= sent + 1;
      if (!re_valid || re_ready) begin
        int next;
        next = sent + int'(re_valid && re_ready);
        while (next < n_re && kill_done && stim[next].slot == SLOT_W'(KILL_SLOT)) next++;
        if (next != sent + int'(re_valid && re_ready)) sent <= next;
        re_valid <= (next < n_re) && ($urandom_range(0, 7) != 0);
        re <= stim[next];
      end
      if (!kill_done && re_valid && re_ready && re.slot == SLOT_W'(KILL_SLOT) && $urandom_range(
              0, KILL_AFTER
          ) == 0) begin
        kill_valid <= 1'b1;
        kill_slot  <= SLOT_W'(KILL_SLOT);
        kill_done  <= 1'b1;
      end
    end
  end

  // checker
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eq_ready <= 1'b0;
    end else begin
      eq_ready <= ($urandom_range(0, 3) != 0);
      if (kill_valid) killed_seen <= 1;
      if (eq_valid && eq_ready) begin
        real err_re;
        real err_im;
        real bound;
        int idx;
        logic signed [EQ_W-1:0] out_re;
        logic signed [EQ_W-1:0] out_im;
        idx = exp_idx;
        if (killed_seen != 0 && eq.slot == SLOT_W'(KILL_SLOT)) begin
          $display("TEST FAILED: element of killed slot after the kill");
          errors <= errors + 1;
        end
        while (idx < n_re && exp_slot[idx] == KILL_SLOT && eq.slot != SLOT_W'(KILL_SLOT)) idx++;
        if (idx >= n_re) begin
          $display("TEST FAILED: more outputs than expected");
          errors <= errors + 1;
        end else begin
          out_re = eq.re;
          out_im = eq.im;
          err_re = real'(out_re) - exp_re[idx];
          err_im = real'(out_im) - exp_im[idx];
          if (err_re < 0) err_re = -err_re;
          if (err_im < 0) err_im = -err_im;
          bound = BOUND_ABS + BOUND_REL * ((exp_re[idx] < 0 ? -exp_re[idx] : exp_re[idx]) +
                                           (exp_im[idx] < 0 ? -exp_im[idx] : exp_im[idx]));
          // an element with D = 0 must give exactly zero
          if (exp_exact[idx] != 0) bound = 0.0;
          if (err_re > max_err) max_err = err_re;
          if (err_im > max_err) max_err = err_im;
          if (int'(eq.slot) != exp_slot[idx] || err_re > bound || err_im > bound ||
              (int'(eq.mu) - exp_mu[idx]) > MU_BOUND || (exp_mu[idx] - int'(eq.mu)) > MU_BOUND) begin
            if (errors < 10)
              $display(
                  "mismatch at %0d: slot %0d re %0d im %0d mu %0d, expected slot %0d %f %f %0d",
                  idx,
                  eq.slot,
                  out_re,
                  out_im,
                  eq.mu,
                  exp_slot[idx],
                  exp_re[idx],
                  exp_im[idx],
                  exp_mu[idx]
              );
            errors <= errors + 1;
          end
          if (eq.last && ((int'(eq.mu) - exp_mu[idx]) > max_mu_err))
            max_mu_err <= int'(eq.mu) - exp_mu[idx];
          if (eq.last && ((exp_mu[idx] - int'(eq.mu)) > max_mu_err))
            max_mu_err <= exp_mu[idx] - int'(eq.mu);
          got <= got + 1;
        end
        exp_idx <= idx + 1;
      end
    end
  end

  initial begin
    errors = 0;
    got = 0;
    exp_idx = 0;
    killed_seen = 0;
    max_err = 0.0;
    max_mu_err = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    for (cycle = 0; cycle < WATCHDOG; cycle++) begin
      @(posedge clk);
      if (sent >= n_re && exp_idx >= n_re) break;
      if (sent >= n_re && busy == '0 && !eq_valid && cycle > 100) break;
    end
    repeat (30) @(posedge clk);
    $display("outputs %0d, largest error %f LSB, largest mu error %0d", got, max_err, max_mu_err);
    if (cycle >= WATCHDOG) $display("TEST FAILED: watchdog");
    else if (!kill_done) $display("TEST FAILED: the kill was never issued");
    else if (busy != '0) $display("TEST FAILED: busy after the end");
    else if (errors != 0) $display("TEST FAILED: %0d mismatches", errors);
    else begin
      for (int i = exp_idx; i < n_re; i++) begin
        if (exp_slot[i] != KILL_SLOT) begin
          $display("TEST FAILED: missing outputs from %0d", i);
          $finish;
        end
      end
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
