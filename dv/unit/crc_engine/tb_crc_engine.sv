module tb_crc_engine;

  import mh_crc_pkg::*;

  localparam int WATCHDOG_CYCLES = 200000;
  localparam int POLY_LATENCY_MAX = 32;

  logic                     i_clk;
  logic                     i_rst_n;
  logic      [   CRC_W-1:0] poly_a;
  logic      [   CRC_W-1:0] poly_b;
  crc_mats_t                mats_a;
  crc_mats_t                mats_b;
  logic                     mats_valid;
  logic                     select;
  logic                     clear;
  logic                     valid;
  logic                     half;
  logic      [CRC_STEP-1:0] data;
  logic      [   CRC_W-1:0] crc;
  logic                     zero;
  int                       errors;
  int                       cycle;

  mh_crc_matrix u_matrix (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_poly_a(poly_a),
      .i_poly_b(poly_b),
      .o_mats_a(mats_a),
      .o_mats_b(mats_b),
      .o_valid (mats_valid)
  );

  mh_crc_engine u_engine (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_mats (select ? mats_b : mats_a),
      .i_clear(clear),
      .i_valid(valid),
      .i_half (half),
      .i_data (data),
      .o_crc  (crc),
      .o_zero (zero)
  );

  initial i_clk = 1'b0;
  always #1 i_clk = ~i_clk;

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog");
      $finish;
    end
  end

  task automatic wait_matrices();
    int waited;
    waited = 0;
    // the old matrices stay valid for two cycles after a change
    repeat (3) @(posedge i_clk);
    while (!mats_valid) begin
      @(posedge i_clk);
      waited++;
    end
    if (waited + 3 > POLY_LATENCY_MAX) begin
      $display("ERROR: matrices took %0d cycles", waited + 3);
      errors++;
    end
  endtask

  initial begin
    int fd;
    int n_cases;
    int n_words;
    int expected;
    int value;
    int half_in;
    int n_checked;
    logic [CRC_W-1:0] next_a;
    logic [CRC_W-1:0] next_b;
    errors = 0;
    cycle = 0;
    n_checked = 0;
    i_rst_n = 1'b0;
    poly_a = 24'h864CFB;
    poly_b = 24'h800063;
    select = 1'b0;
    clear = 1'b0;
    valid = 1'b0;
    half = 1'b0;
    data = '0;
    repeat (4) @(posedge i_clk);
    i_rst_n <= 1'b1;
    fd = $fopen("crc_cases.txt", "r");
    if (fd == 0) begin
      $display("TEST FAILED: no crc_cases.txt");
      $finish;
    end
    void'($fscanf(fd, "%d", n_cases));
    wait_matrices();
    for (int c = 0; c < n_cases; c++) begin
      void'($fscanf(fd, "%h %h %d %d %h", next_a, next_b, select, n_words, expected));
      if (next_a != poly_a || next_b != poly_b) begin
        poly_a <= next_a;
        poly_b <= next_b;
        wait_matrices();
      end
      // odd cases clear in the cycle of the first word
      clear <= 1'b1;
      if (c % 2 == 0) begin
        @(posedge i_clk);
        clear <= 1'b0;
      end
      for (int w = 0; w < n_words; w++) begin
        void'($fscanf(fd, "%h %d", value, half_in));
        valid <= 1'b1;
        data  <= CRC_STEP'(value);
        half  <= half_in[0];
        @(posedge i_clk);
        clear <= 1'b0;
        // a gap now and then
        if (w % 7 == 3) begin
          valid <= 1'b0;
          @(posedge i_clk);
        end
      end
      valid <= 1'b0;
      @(posedge i_clk);
      if (crc !== CRC_W'(expected) || zero !== (expected == 0)) begin
        $display("ERROR: case %0d crc %06x expected %06x", c, crc, expected);
        errors++;
      end
      n_checked++;
    end
    $fclose(fd);
    $display("checked %0d cases, %0d errors", n_checked, errors);
    if (errors == 0 && n_checked == n_cases && n_cases > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
