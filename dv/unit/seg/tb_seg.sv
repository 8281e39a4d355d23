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

  // one line of a vector file: request, then the expected response
  typedef struct {
    int tb;
    int m;
    int rb;
    int legal;
    int c;
    int cm;
    int kp;
    int km;
    int kpi;
    int kmi;
    int f;
    int es;
    int el;
    int ns;
  } vector_t;

  int fd;
  int n_cases = 0;
  int n_legal = 0;
  int n_errors = 0;
  int max_latency = 0;

  task automatic open_vectors(input string name);
    fd = $fopen(name, "r");
    if (fd == 0) begin
      $display("TEST FAILED: %s missing", name);
      $finish;
    end
  endtask

  function automatic bit read_vector(output vector_t v);
    return $fscanf(
        fd,
        "%d %d %d %d %d %d %d %d %d %d %d %d %d %d\n",
        v.tb,
        v.m,
        v.rb,
        v.legal,
        v.c,
        v.cm,
        v.kp,
        v.km,
        v.kpi,
        v.kmi,
        v.f,
        v.es,
        v.el,
        v.ns
    ) == 14;
  endfunction

  task automatic check_field(input string name, input int got, input int exp, input vector_t v);
    if (got != exp) begin
      n_errors++;
      if (n_errors < 20)
        $display(
            "mismatch tb_size=%0d mod=%0d num_rb=%0d %s: got %0d expected %0d",
            v.tb,
            v.m,
            v.rb,
            name,
            got,
            exp
        );
    end
  endtask

  task automatic check_response(input vector_t v);
    n_cases++;
    check_field("legal", int'(seg_legal), v.legal, v);
    if (v.legal != 0) begin
      n_legal++;
      check_field("c", int'(seg.c), v.c, v);
      check_field("c_minus", int'(seg.c_minus), v.cm, v);
      check_field("k_plus", int'(seg.k_plus), v.kp, v);
      check_field("k_minus", int'(seg.k_minus), v.km, v);
      check_field("k_plus_idx", int'(seg.k_plus_idx), v.kpi, v);
      check_field("k_minus_idx", int'(seg.k_minus_idx), v.kmi, v);
      check_field("filler", int'(seg.filler), v.f, v);
      check_field("e_small", int'(seg.e_small), v.es, v);
      check_field("e_large", int'(seg.e_large), v.el, v);
      check_field("n_small", int'(seg.n_small), v.ns, v);
      check_field("k_of_idx", int'(k_of_idx(seg.k_plus_idx)), v.kp, v);
    end
  endtask

  initial begin
    vector_t v;
    int latency;
    int n_back_to_back;
    seg_valid = 1'b0;
    seg_tb_size = '0;
    seg_modulation = MOD_QPSK;
    seg_num_rb = '0;
    repeat (4) @(posedge i_clk);
    i_rst_n <= 1'b1;

    // +over_range sends 101 resource blocks, which a_num_rb_range in mh_seg must stop
    if ($test$plusargs("over_range")) begin
      @(posedge i_clk);
      seg_valid <= 1'b1;
      seg_tb_size <= TB_W'(6120);
      seg_modulation <= MOD_256QAM;
      seg_num_rb <= RB_W'(101);
      @(posedge i_clk);
      seg_valid <= 1'b0;
      repeat (MAX_CYCLES) @(posedge i_clk);
      $display("TEST FAILED: 101 resource blocks accepted");
      $finish;
    end
    open_vectors("seg_vectors.txt");
    forever begin
      if (!read_vector(v)) break;
      @(posedge i_clk);
      while (!seg_ready) @(posedge i_clk);
      seg_valid <= 1'b1;
      seg_tb_size <= TB_W'(v.tb);
      seg_modulation <= mod_e'(v.m);
      seg_num_rb <= RB_W'(v.rb);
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
      check_response(v);
    end
    $fclose(fd);

    // back to back: valid stays high and the next request is shown with each response
    open_vectors("seg_back_to_back.txt");
    n_back_to_back = 0;
    @(posedge i_clk);
    forever begin
      if (!read_vector(v)) break;
      seg_valid <= 1'b1;
      seg_tb_size <= TB_W'(v.tb);
      seg_modulation <= mod_e'(v.m);
      seg_num_rb <= RB_W'(v.rb);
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
      check_response(v);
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
