module tb_fft;
  import mh_pkg::*;

  localparam int MAX_ERR = 1;
  localparam int WATCHDOG = 400000;
  // reset in the middle of this symbol; it and the symbols still in flight are lost
  localparam int RESET_SYMBOL = 11;
  localparam int RESET_SAMPLE = 900;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic smp_valid = 1'b0;
  logic smp_ready;
  smp_t smp = '0;
  logic bin_valid;
  bin_t bin;

  int n_symbols;
  int errors = 0;
  int bins_seen = 0;
  int max_err = 0;
  int cycle = 0;
  int fd_out;
  logic in_reset_gap = 1'b0;
  logic rst_n_d = 1'b0;

  int exp_carrier[];
  int exp_subframe[];
  int exp_symbol[];
  int exp_bad[];
  int exp_re[];
  int exp_im[];

  always #1 clk = !clk;

  mh_fft u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_smp_valid(smp_valid),
      .o_smp_ready(smp_ready),
      .i_smp      (smp),
      .o_bin_valid(bin_valid),
      .o_bin      (bin)
  );

  // expected bins
  initial begin
    int fd;
    int code;
    fd = $fopen("expected.txt", "r");
    if (fd == 0) begin
      $display("TEST FAILED: no expected.txt");
      $finish;
    end
    code = $fscanf(fd, "%d", n_symbols);
    exp_carrier = new[n_symbols];
    exp_subframe = new[n_symbols];
    exp_symbol = new[n_symbols];
    exp_bad = new[n_symbols];
    exp_re = new[n_symbols * N_USED];
    exp_im = new[n_symbols * N_USED];
    for (int s = 0; s < n_symbols; s++) begin
      code = $fscanf(fd, "%d %d %d %d", exp_carrier[s], exp_subframe[s], exp_symbol[s], exp_bad[s]);
      for (int k = 0; k < N_USED; k++) begin
        code = $fscanf(fd, "%d %d", exp_re[s*N_USED+k], exp_im[s*N_USED+k]);
        if (code != 2) begin
          $display("TEST FAILED: expected.txt short");
          $finish;
        end
      end
    end
    $fclose(fd);
  end

  // driver
  initial begin
    int fd;
    int code;
    int gap;
    int carrier;
    int subframe;
    int symbol;
    int bad;
    int re;
    int im;
    int pos;
    int index;
    fd = $fopen("input.txt", "r");
    if (fd == 0) begin
      $display("TEST FAILED: no input.txt");
      $finish;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    @(negedge clk);
    pos   = 0;
    index = 0;
    while ($fscanf(
        fd, "%d %d %d %d %d %d %d", gap, carrier, subframe, symbol, bad, re, im
    ) == 7) begin
      index++;
      if (index - 1 == RESET_SYMBOL * FFT_SIZE + RESET_SAMPLE) begin
        smp_valid = 1'b0;
        rst_n = 1'b0;
        repeat (4) @(negedge clk);
        rst_n = 1'b1;
        in_reset_gap = 1'b1;
      end
      if (index - 1 >= RESET_SYMBOL * FFT_SIZE + RESET_SAMPLE &&
          index - 1 < (RESET_SYMBOL + 1) * FFT_SIZE) begin
        pos = 0;
        continue;
      end
      if (in_reset_gap) gap = 0;
      in_reset_gap = 1'b0;
      smp_valid = 1'b0;
      repeat (gap) @(negedge clk);
      smp_valid = 1'b1;
      smp.carrier = CAR_W'(carrier);
      smp.subframe = SF_W'(subframe);
      smp.symbol = SYM_W'(symbol);
      smp.bad = bad[0];
      smp.first = pos == 0;
      smp.last = pos == FFT_SIZE - 1;
      smp.re = SAMPLE_W'(re);
      smp.im = SAMPLE_W'(im);
      do @(posedge clk); while (!smp_ready);
      @(negedge clk);
      pos = (pos + 1) % FFT_SIZE;
    end
    smp_valid = 1'b0;
    $fclose(fd);
  end

  // checker
  initial fd_out = $fopen("output.txt", "w");

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED: watchdog at cycle %0d, %0d bins seen", cycle, bins_seen);
      $finish;
    end
    if (!rst_n && cycle > 20) begin
      bins_seen = (RESET_SYMBOL + 1) * N_USED;
    end
    rst_n_d <= rst_n;
    if (rst_n && !rst_n_d && smp_valid && smp_ready) begin
      $display("TEST FAILED: sample accepted in the first cycle after reset");
      errors++;
    end
    if (rst_n && bin_valid) begin
      automatic int s = bins_seen / N_USED;
      automatic int k = bins_seen % N_USED;
      automatic int err_re;
      automatic int err_im;
      if (s >= n_symbols) begin
        $display("TEST FAILED: extra bin");
        $finish;
      end
      err_re = int'(bin.re) - exp_re[s*N_USED+k];
      err_im = int'(bin.im) - exp_im[s*N_USED+k];
      if (err_re < 0) err_re = -err_re;
      if (err_im < 0) err_im = -err_im;
      if (err_re > max_err) max_err = err_re;
      if (err_im > max_err) max_err = err_im;
      if (err_re > MAX_ERR || err_im > MAX_ERR) begin
        if (errors < 10)
          $display(
              "bin error: symbol %0d k %0d got %0d %0d expected %0d %0d",
              s,
              k,
              int'(bin.re),
              int'(bin.im),
              exp_re[s*N_USED+k],
              exp_im[s*N_USED+k]
          );
        errors++;
      end
      if (int'(bin.sc) != k || bin.first != (k == 0) || bin.last != (k == N_USED - 1)) begin
        if (errors < 10) $display("order error: symbol %0d k %0d sc %0d", s, k, bin.sc);
        errors++;
      end
      if (int'(bin.carrier) != exp_carrier[s] || int'(bin.subframe) != exp_subframe[s] ||
          int'(bin.symbol) != exp_symbol[s] || int'(bin.bad) != exp_bad[s]) begin
        if (errors < 10) $display("tag error: symbol %0d k %0d", s, k);
        errors++;
      end
      $fwrite(fd_out, "%0d %0d %0d %0d\n", s, k, int'(bin.re), int'(bin.im));
      bins_seen++;
      if (bins_seen == n_symbols * N_USED) begin
        $fclose(fd_out);
        $display("bins %0d, max abs error %0d LSB (bound %0d)", bins_seen, max_err, MAX_ERR);
        if (errors == 0) $display("TEST PASSED");
        else $display("TEST FAILED: %0d errors", errors);
        $finish;
      end
    end
  end

endmodule
