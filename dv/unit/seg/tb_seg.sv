module tb_seg;
  import mh_pkg::*;

  localparam int MAX_CYCLES = 200;
  localparam int WATCHDOG = 2_000_000;

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;
  logic seg_valid;
  logic seg_ready;
  logic [TB_W-1:0] seg_tb_size;
  mod_e seg_modulation;
  logic [RB_W-1:0] seg_num_rb;
  logic seg_rsp_valid;
  logic seg_legal;
  seg_t seg;

  mh_seg u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_seg_valid     (seg_valid),
      .o_seg_ready     (seg_ready),
      .i_seg_tb_size   (seg_tb_size),
      .i_seg_modulation(seg_modulation),
      .i_seg_num_rb    (seg_num_rb),
      .o_seg_rsp_valid (seg_rsp_valid),
      .o_seg_legal     (seg_legal),
      .o_seg           (seg)
  );

  always #1 i_clk = ~i_clk;

  int cycle = 0;
  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  int fd;
  int n_cases = 0;
  int n_legal = 0;
  int n_errors = 0;
  int max_latency = 0;

  task automatic check_field(input string name, input int got, input int exp, input int tb,
                             input int m, input int rb);
    if (got != exp) begin
      n_errors++;
      if (n_errors < 20)
        $display(
            "mismatch tb_size=%0d mod=%0d num_rb=%0d %s: got %0d expected %0d",
            tb,
            m,
            rb,
            name,
            got,
            exp
        );
    end
  endtask

  task automatic check_response(input int tb, input int m, input int rb, input int legal,
                                input int c, input int cm, input int kp, input int km,
                                input int kpi, input int kmi, input int f, input int es,
                                input int el, input int ns);
    n_cases++;
    check_field("legal", int'(seg_legal), legal, tb, m, rb);
    if (legal != 0) begin
      n_legal++;
      check_field("c", int'(seg.c), c, tb, m, rb);
      check_field("c_minus", int'(seg.c_minus), cm, tb, m, rb);
      check_field("k_plus", int'(seg.k_plus), kp, tb, m, rb);
      check_field("k_minus", int'(seg.k_minus), km, tb, m, rb);
      check_field("k_plus_idx", int'(seg.k_plus_idx), kpi, tb, m, rb);
      check_field("k_minus_idx", int'(seg.k_minus_idx), kmi, tb, m, rb);
      check_field("filler", int'(seg.filler), f, tb, m, rb);
      check_field("e_small", int'(seg.e_small), es, tb, m, rb);
      check_field("e_large", int'(seg.e_large), el, tb, m, rb);
      check_field("n_small", int'(seg.n_small), ns, tb, m, rb);
      check_field("k_of_idx", int'(k_of_idx(seg.k_plus_idx)), kp, tb, m, rb);
    end
  endtask

  initial begin
    int tb, m, rb, legal, c, cm, kp, km, kpi, kmi, f, es, el, ns, latency;
    int n_back_to_back;
    seg_valid = 1'b0;
    seg_tb_size = '0;
    seg_modulation = MOD_QPSK;
    seg_num_rb = '0;
    repeat (4) @(posedge i_clk);
    i_rst_n <= 1'b1;
    fd = $fopen("seg_vectors.txt", "r");
    if (fd == 0) begin
      $display("TEST FAILED: seg_vectors.txt missing");
      $finish;
    end
    while ($fscanf(
        fd,
        "%d %d %d %d %d %d %d %d %d %d %d %d %d %d\n",
        tb,
        m,
        rb,
        legal,
        c,
        cm,
        kp,
        km,
        kpi,
        kmi,
        f,
        es,
        el,
        ns
    ) == 14) begin
      @(posedge i_clk);
      while (!seg_ready) @(posedge i_clk);
      seg_valid <= 1'b1;
      seg_tb_size <= TB_W'(tb);
      seg_modulation <= mod_e'(m);
      seg_num_rb <= RB_W'(rb);
      @(posedge i_clk);
      seg_valid <= 1'b0;
      latency = 0;
      while (!seg_rsp_valid) begin
        @(posedge i_clk);
        latency++;
        if (latency > MAX_CYCLES) begin
          $display("TEST FAILED: no response within %0d cycles", MAX_CYCLES);
          $finish;
        end
      end
      if (latency > max_latency) max_latency = latency;
      check_response(tb, m, rb, legal, c, cm, kp, km, kpi, kmi, f, es, el, ns);
    end
    $fclose(fd);

    // back to back: valid stays high and the next request is shown with each response
    fd = $fopen("seg_back_to_back.txt", "r");
    if (fd == 0) begin
      $display("TEST FAILED: seg_back_to_back.txt missing");
      $finish;
    end
    n_back_to_back = 0;
    @(posedge i_clk);
    while ($fscanf(
        fd,
        "%d %d %d %d %d %d %d %d %d %d %d %d %d %d\n",
        tb,
        m,
        rb,
        legal,
        c,
        cm,
        kp,
        km,
        kpi,
        kmi,
        f,
        es,
        el,
        ns
    ) == 14) begin
      seg_valid <= 1'b1;
      seg_tb_size <= TB_W'(tb);
      seg_modulation <= mod_e'(m);
      seg_num_rb <= RB_W'(rb);
      latency = 0;
      do begin
        @(posedge i_clk);
        latency++;
        if (latency > MAX_CYCLES) begin
          $display("TEST FAILED: no back-to-back response within %0d cycles", MAX_CYCLES);
          $finish;
        end
      end while (!seg_rsp_valid);
      if (latency > max_latency) max_latency = latency;
      check_response(tb, m, rb, legal, c, cm, kp, km, kpi, kmi, f, es, el, ns);
      n_back_to_back++;
    end
    seg_valid <= 1'b0;
    $fclose(fd);
    $display("cases %0d (%0d back to back), legal %0d, mismatches %0d, longest response %0d cycles",
             n_cases, n_back_to_back, n_legal, n_errors, max_latency);
    if (n_cases < 1000 || n_back_to_back < 400 || n_legal == 0 || n_legal == n_cases || n_errors != 0)
      $display("TEST FAILED");
    else $display("TEST PASSED");
    $finish;
  end

endmodule
