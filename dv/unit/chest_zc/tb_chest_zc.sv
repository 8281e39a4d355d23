module tb_chest_zc;
  import mh_pkg::*;

  localparam int MAX_CASES = 1024;
  localparam int WATCHDOG = 2000000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [RB_W-1:0] num_rb;
  logic [ZC_W-1:0] root;
  logic [NCS_W-1:0] cyclic_shift;
  logic in_valid;
  logic in_first;
  logic out_valid;
  logic signed [15:0] out_re;
  logic signed [15:0] out_im;

  int case_m[MAX_CASES];
  int case_q[MAX_CASES];
  int case_ncs[MAX_CASES];
  int n_cases;
  int fd_out;
  int out_count;
  int out_index;
  int expected;
  int cycle;

  always #1 clk = ~clk;

  mh_chest_zc u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_num_rb(num_rb),
      .i_root(root),
      .i_cyclic_shift(cyclic_shift),
      .i_valid(in_valid),
      .i_first(in_first),
      .o_valid(out_valid),
      .o_re(out_re),
      .o_im(out_im)
  );

  // outputs, indexed within the case by a counter cleared between cases
  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      $fdisplay(fd_out, "%0d %0d %0d", out_index, out_re, out_im);
      out_count <= out_count + 1;
      out_index <= out_index + 1;
    end
  end

  initial begin
    int fd;
    int code;
    fd = $fopen("zc_cases.txt", "r");
    if (fd == 0) $fatal(1, "TEST FAILED: zc_cases.txt missing");
    code = $fscanf(fd, "%d\n", n_cases);
    if (n_cases > MAX_CASES) $fatal(1, "TEST FAILED: more than %0d cases", MAX_CASES);
    for (int i = 0; i < n_cases; i++) begin
      code = $fscanf(fd, "%d %d %d\n", case_m[i], case_q[i], case_ncs[i]);
      if (code != 3) $fatal(1, "TEST FAILED: bad case line %0d", i);
    end
    $fclose(fd);
    fd_out = $fopen("zc_out.txt", "w");
    out_count = 0;
    out_index = 0;
    expected = 0;
    in_valid = 1'b0;
    in_first = 1'b0;
    num_rb = '0;
    root = '0;
    cyclic_shift = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    for (int c = 0; c < n_cases; c++) begin
      // settings are held two cycles before the first element for the table registers
      @(posedge clk);
      in_valid <= 1'b0;
      num_rb <= RB_W'(case_m[c]);
      root <= ZC_W'(case_q[c]);
      cyclic_shift <= NCS_W'(case_ncs[c]);
      repeat (8) @(posedge clk);
      out_index <= 0;
      @(posedge clk);
      for (int n = 0; n < 12 * case_m[c]; n++) begin
        while ($urandom_range(
            0, 4
        ) == 0) begin
          in_valid <= 1'b0;
          @(posedge clk);
        end
        in_valid <= 1'b1;
        in_first <= (n == 0);
        @(posedge clk);
      end
      in_valid <= 1'b0;
      expected += 12 * case_m[c];
    end
    for (cycle = 0; cycle < WATCHDOG && out_count < expected; cycle++) @(posedge clk);
    repeat (10) @(posedge clk);
    $fclose(fd_out);
    if (out_count != expected)
      $display("TEST FAILED: %0d outputs, expected %0d", out_count, expected);
    else $display("TEST PASSED: %0d outputs written for check.py", out_count);
    $finish;
  end

endmodule
