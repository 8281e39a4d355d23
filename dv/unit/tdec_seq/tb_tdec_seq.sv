module tb_tdec_seq;
  import mh_pkg::*;
  import mh_tdec_pkg::*;

  localparam int N_LANES = 16;
  localparam int SEG_MAX = 384;
  localparam int N_WIN_MAX = 12;
  localparam int N_SIZES = 188;
  localparam int MAX_ITER = 8;
  localparam int WATCHDOG = 100000;

  logic                      i_clk = 1'b0;
  logic                      i_rst_n = 1'b0;
  logic                      start = 1'b0;
  logic                      flush = 1'b0;
  logic      [    OFF_W-1:0] m;
  logic      [   LANE_W-1:0] mask;
  logic      [WIN_IDX_W-1:0] n_win;
  logic      [   HALF_W-1:0] last_half;
  qpp_addr_t                 pi0;
  qpp_addr_t                 g0;
  qpp_addr_t                 step;
  rd_ctl_t                   rd;
  logic                      rd_en;
  fw_ctl_t                   fw;
  bw_ctl_t                   bw;
  wr_ctl_t                   wr;
  wr_ctl_t                   wr_done;

  always #1 i_clk = ~i_clk;

  mh_tdec_seq #(
      .N_LANES  (N_LANES),
      .SEG_MAX  (SEG_MAX),
      .N_WIN_MAX(N_WIN_MAX)
  ) dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (flush),
      .i_start    (start),
      .i_m        (m),
      .i_mask     (mask),
      .i_n_win    (n_win),
      .i_last_half(last_half),
      .i_pi0      (pi0),
      .i_g0       (g0),
      .i_step     (step),
      .i_dbuf_free(3'b111),
      .o_rd       (rd),
      .o_rd_en    (rd_en),
      .o_fw       (fw),
      .o_bw       (bw),
      .o_wr       (wr),
      .i_wr_done  (wr_done)
  );

  // the extrinsic memory reports each write a cycle later
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) wr_done.valid <= 1'b0;
    else wr_done <= wr;
  end

  longint sizes[N_SIZES];
  longint f1s[N_SIZES];
  longint f2s[N_SIZES];
  longint k;
  longint f1;
  longint f2;
  longint seg;
  int lanes;
  int errors = 0;
  int writes[2][SEG_MAX];
  int inverse[SEG_MAX];
  bit finished;

  function automatic longint qpp(input longint t);
    return (f1 * t + f2 * ((t * t) % k)) % k;
  endfunction

  // every write of a half-iteration, checked against the interleaver of the table
  always @(posedge i_clk) begin
    longint t;
    longint expected;
    if (i_rst_n && wr.valid) begin
      if (longint'(wr.addr.off) >= seg) begin
        $display("ERROR: K %0d half %0d offset %0d outside the segment", k, wr.half, wr.addr.off);
        errors++;
      end else begin
        writes[wr.half[0]][wr.addr.off]++;
        t = inverse[wr.addr.off];
        for (int j = 0; j < lanes; j++) begin
          expected = wr.half[0] ? longint'(j) : qpp(longint'(j) * seg + t) / seg;
          if (longint'(wr.addr.bank[j]) != expected) begin
            $display("ERROR: K %0d half %0d offset %0d lane %0d bank %0d, expected %0d", k,
                     wr.half, wr.addr.off, j, wr.addr.bank[j], expected);
            errors++;
          end
        end
      end
      if (wr.half_last) begin
        for (int o = 0; o < seg; o++) begin
          if (writes[wr.half[0]][o] != 1) begin
            $display("ERROR: K %0d half %0d offset %0d written %0d times", k, wr.half, o,
                     writes[wr.half[0]][o]);
            errors++;
          end
          writes[wr.half[0]][o] = 0;
        end
        if (wr.half == last_half) finished = 1'b1;
      end
    end
  end

  // the backward unit reads each forward metric once, after its write and before any other
  logic [N_SLOTS-1:0][WIN-1:0] fresh;
  fw_ctl_t fw_write;

  always @(posedge i_clk) begin
    if (!i_rst_n || start || flush) begin
      fresh = '0;
      fw_write.valid = 1'b0;
    end else begin
      if (bw.valid) begin
        if (!fresh[bw.slot][bw.pos]) begin
          $display("ERROR: K %0d backward read of slot %0d position %0d without a forward write",
                   k, bw.slot, bw.pos);
          errors++;
        end
        fresh[bw.slot][bw.pos] = 1'b0;
      end
      if (fw_write.valid) fresh[fw_write.slot][fw_write.pos] = 1'b1;
      fw_write = fw;
    end
  end

  task automatic read_table();
    int fd;
    int v0;
    int v1;
    int v2;
    fd = $fopen("qpp.txt", "r");
    if (fd == 0) $fatal(1, "TEST FAILED: no qpp.txt");
    for (int i = 0; i < N_SIZES; i++) begin
      if ($fscanf(fd, "%d %d %d", v0, v1, v2) != 3) $fatal(1, "TEST FAILED: qpp.txt line %0d", i);
      sizes[i] = v0;
      f1s[i]   = v1;
      f2s[i]   = v2;
    end
    $fclose(fd);
  endtask

  // engines, segment and lane seeds of one block, as the decoder capacity rule sets them
  task automatic set_block(input int index, input int iterations);
    longint g;
    longint s;
    longint x;
    k = sizes[index];
    f1 = f1s[index];
    f2 = f2s[index];
    lanes = N_LANES;
    while (lanes > 1 && (k % lanes != 0 || k / lanes < M_MIN)) lanes = lanes / 2;
    seg = k / lanes;
    for (int t = 0; t < seg; t++) inverse[qpp(t)%seg] = t;
    m = OFF_W'(seg);
    mask = LANE_W'(lanes - 1);
    n_win = WIN_IDX_W'((seg + WIN - 1) / WIN);
    last_half = HALF_W'(2 * iterations);
    s = (2 * f2) % k;
    pi0 = '0;
    g0 = '0;
    step = '0;
    for (int j = 0; j < N_LANES_MAX; j++) begin
      x = (longint'(j) * seg) % k;
      g = (qpp(x + 1) - qpp(x) + k) % k;
      pi0.bank[j] = LANE_W'(qpp(x) / seg) & mask;
      g0.off = OFF_W'(g % seg);
      g0.bank[j] = LANE_W'(g / seg) & mask;
      step.off = OFF_W'(s % seg);
      step.bank[j] = LANE_W'(s / seg) & mask;
    end
  endtask

  initial begin
    int cycles;
    read_table();
    for (int o = 0; o < SEG_MAX; o++) begin
      writes[0][o] = 0;
      writes[1][o] = 0;
    end
    repeat (4) @(negedge i_clk);
    i_rst_n = 1'b1;

    // every block size, at one to eight iterations
    for (int i = 0; i < N_SIZES; i++) begin
      set_block(i, 1 + i % MAX_ITER);

      // every fifth size is flushed once part-way and then decoded again
      if (i % 5 == 2) begin
        @(negedge i_clk);
        start = 1'b1;
        @(negedge i_clk);
        start = 1'b0;
        repeat (20 + (i * 97) % (4 * int'(seg))) @(negedge i_clk);
        flush = 1'b1;
        @(negedge i_clk);
        flush = 1'b0;
        @(negedge i_clk);
        for (int o = 0; o < SEG_MAX; o++) begin
          writes[0][o] = 0;
          writes[1][o] = 0;
        end
        repeat (8) @(negedge i_clk);
      end

      finished = 1'b0;
      @(negedge i_clk);
      start = 1'b1;
      @(negedge i_clk);
      start  = 1'b0;
      cycles = 0;
      while (!finished && cycles < WATCHDOG) begin
        @(negedge i_clk);
        cycles++;
      end
      if (!finished) begin
        $display("ERROR: K %0d not finished after %0d cycles (watchdog)", k, WATCHDOG);
        errors++;
        break;
      end
      repeat (16) @(negedge i_clk);
    end

    $display("%0d block sizes, %0d testbench errors", N_SIZES, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
