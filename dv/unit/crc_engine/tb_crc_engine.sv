module tb_crc_engine;

  import mh_crc_pkg::*;

  localparam int WATCHDOG_CYCLES = 200000;
  localparam int POLY_LATENCY_MAX = 32;

  logic                     i_clk;
  logic                     i_rst_n;
  logic      [   CRC_W-1:0] poly_a;
  logic      [   CRC_W-1:0] poly_b;
  logic      [   CRC_W-1:0] init_a;
  logic      [   CRC_W-1:0] init_b;
  crc_mats_t                mats_a;
  crc_mats_t                mats_b;
  crc_mats_t                mats_used;
  int                       lead;
  logic                     mats_valid;
  logic                     select;
  logic                     clear;
  logic                     valid;
  logic                     half;
  logic      [CRC_STEP-1:0] data;
  logic      [   CRC_W-1:0] crc;
  logic                     zero;
  int                       errors;
  int                       n_bursts;
  int                       settle_max;
  int                       cycle;

  mh_crc_matrix u_matrix (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_poly_a(poly_a),
      .i_poly_b(poly_b),
      .i_init_a(init_a),
      .i_init_b(init_b),
      .o_mats_a(mats_a),
      .o_mats_b(mats_b),
      .o_valid (mats_valid)
  );

  mh_crc_engine u_engine (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_mats (mats_used),
      .i_clear(clear),
      .i_valid(valid),
      .i_half (half),
      .i_data (data),
      .o_crc  (crc),
      .o_zero (zero)
  );

  // a case with leading zero bytes starts from the matching filler start value
  always_comb begin
    mats_used = select ? mats_b : mats_a;
    if (lead != 0) mats_used.init = mats_used.filler_init[lead];
  end

  initial i_clk = 1'b0;
  always #1 i_clk = ~i_clk;

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog");
      $finish;
    end
  end

  // serial reference, first bit of the word first
  function automatic logic [CRC_W-1:0] crc_serial(input logic [CRC_W-1:0] state,
                                                  input logic [CRC_W-1:0] poly,
                                                  input logic [CRC_STEP-1:0] word);
    logic feedback;
    for (int i = 0; i < CRC_STEP; i++) begin
      feedback = state[CRC_W-1] ^ word[i];
      state = state << 1;
      if (feedback) state = state ^ poly;
    end
    return state;
  endfunction

  // A burst of writes with the given gaps between them. Every value must be in use
  // POLY_LATENCY_MAX cycles after the last write, without a wait on the valid flag.
  task automatic burst_case(input int gaps[$]);
    logic [CRC_W-1:0] final_poly;
    logic [CRC_W-1:0] final_init;
    logic [CRC_W-1:0] expected;
    logic [CRC_STEP-1:0] word;
    bit use_b;
    int settle;
    @(posedge i_clk);
    for (int w = 0; w <= gaps.size(); w++) begin
      if (w > 0) repeat (gaps[w-1]) @(posedge i_clk);
      poly_a <= CRC_W'($urandom) | CRC_W'(1);
      poly_b <= CRC_W'($urandom) | CRC_W'(1);
      init_a <= CRC_W'($urandom);
      init_b <= CRC_W'($urandom);
    end
    // the state after each edge is sampled at the falling edge that follows it
    settle = 0;
    for (int n = 1; n <= POLY_LATENCY_MAX; n++) begin
      @(negedge i_clk);
      if (!mats_valid) settle = n;
      @(posedge i_clk);
    end
    if (settle > settle_max) settle_max = settle;
    use_b = 1'($urandom);
    select <= use_b;
    final_poly = use_b ? poly_b : poly_a;
    final_init = use_b ? init_b : init_a;
    expected = final_init;
    clear <= 1'b1;
    for (int n = 0; n < 12; n++) begin
      word = CRC_STEP'($urandom);
      expected = crc_serial(expected, final_poly, word);
      valid <= 1'b1;
      half  <= 1'b0;
      data  <= word;
      @(posedge i_clk);
      clear <= 1'b0;
    end
    valid <= 1'b0;
    @(posedge i_clk);
    if (crc !== expected) begin
      $display("ERROR: burst %p crc %06x expected %06x", gaps, crc, expected);
      errors++;
    end
    n_bursts++;
  endtask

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
    int n_zero_blocks;
    int n_lead;
    int zero_block;
    logic [CRC_W-1:0] next_a;
    logic [CRC_W-1:0] next_b;
    logic [CRC_W-1:0] next_init_a;
    logic [CRC_W-1:0] next_init_b;
    errors = 0;
    cycle = 0;
    n_checked = 0;
    n_zero_blocks = 0;
    n_lead = 0;
    lead = 0;
    init_a = 24'hFFFFFF;
    init_b = 24'hFFFFFF;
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
    // the matrices for the reset start values take cycles to compute, so none is shown at once
    repeat (2) begin
      @(posedge i_clk);
      if (mats_valid) begin
        errors++;
        $display("ERROR matrices valid in the first cycles after reset");
      end
    end
    fd = $fopen("crc_cases.txt", "r");
    if (fd == 0) begin
      $display("TEST FAILED: no crc_cases.txt");
      $finish;
    end
    void'($fscanf(fd, "%d", n_cases));
    wait_matrices();
    for (int c = 0; c < n_cases; c++) begin
      void'($fscanf(
          fd,
          "%h %h %h %h %d %d %d %d %h",
          next_a,
          next_b,
          next_init_a,
          next_init_b,
          select,
          lead,
          zero_block,
          n_words,
          expected
      ));
      if (next_a != poly_a || next_b != poly_b || next_init_a != init_a || next_init_b != init_b)
      begin
        poly_a <= next_a;
        poly_b <= next_b;
        init_a <= next_init_a;
        init_b <= next_init_b;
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
      // an all-zero block must fail from a non-zero start
      if (zero_block != 0 && (select ? init_b : init_a) != '0) begin
        if (zero !== 1'b0) begin
          $display("ERROR: case %0d all-zero block passes the check", c);
          errors++;
        end
        n_zero_blocks++;
      end
      if (lead != 0) n_lead++;
      n_checked++;
    end
    $fclose(fd);

    // write bursts
    n_bursts   = 0;
    settle_max = 0;
    burst_case('{});
    for (int gap = 1; gap <= 24; gap++) burst_case('{gap});
    for (int gap = 1; gap <= 8; gap++) burst_case('{gap, gap, gap});
    for (int n = 0; n < 20; n++)
    burst_case('{$urandom_range(1, 20), $urandom_range(1, 20), $urandom_range(1, 20)});
    $display(
        "checked %0d write bursts, matrices valid at most %0d cycles after the last write (bound %0d)",
        n_bursts, settle_max, POLY_LATENCY_MAX);
    $display("checked %0d cases (%0d all-zero blocks, %0d with leading fillers), %0d errors",
             n_checked, n_zero_blocks, n_lead, errors);
    if (n_zero_blocks == 0 || n_lead == 0) begin
      $display("ERROR: no all-zero or leading-filler case");
      errors++;
    end
    if (errors == 0 && n_checked == n_cases && n_cases > 0 && n_bursts == 53)
      $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
