module tb_ingress;
  import mh_pkg::*;

  localparam int DRAIN = 20000;
  localparam int WATCHDOG = 2000000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [N_CARRIERS-1:0] car_tvalid = '0;
  logic [N_CARRIERS-1:0] car_tready;
  logic [N_CARRIERS-1:0][31:0] car_tdata = '0;
  logic [N_CARRIERS-1:0][TUSER_W-1:0] car_tuser = '0;
  car_cfg_t [N_CARRIERS-1:0] car_cfg = '0;
  logic smp_valid;
  logic smp_ready = 1'b0;
  smp_t smp;
  logic [N_CARRIERS-1:0] overrun;
  logic [N_CARRIERS-1:0] underrun;
  logic sf_bad_valid;
  logic [CAR_W-1:0] sf_bad_carrier;
  logic [SF_W-1:0] sf_bad_subframe;
  logic [N_CARRIERS-1:0][SF_W-1:0] car_subframe;
  logic [N_CARRIERS-1:0] car_subframe_valid;

  int cycle = 0;
  int errors = 0;
  int fd_smp;
  int fd_evt;
  int position = 0;
  logic rst_n_d = 1'b0;
  logic done = 1'b0;
  logic [N_CARRIERS-1:0][SF_W-1:0] last_subframe;
  logic [N_CARRIERS-1:0] last_subframe_valid = '0;

  always #1 clk = !clk;

  mh_ingress u_dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_car_tvalid        (car_tvalid),
      .o_car_tready        (car_tready),
      .i_car_tdata         (car_tdata),
      .i_car_tuser         (car_tuser),
      .i_car_cfg           (car_cfg),
      .o_smp_valid         (smp_valid),
      .i_smp_ready         (smp_ready),
      .o_smp               (smp),
      .o_overrun           (overrun),
      .o_underrun          (underrun),
      .o_sf_bad_valid      (sf_bad_valid),
      .o_sf_bad_carrier    (sf_bad_carrier),
      .o_sf_bad_subframe   (sf_bad_subframe),
      .o_car_subframe      (car_subframe),
      .o_car_subframe_valid(car_subframe_valid)
  );

  // configuration and per-cycle stimulus
  initial begin
    int fd;
    int code;
    int length;
    int cp_long;
    int cp_short;
    int toff;
    int nco;
    int gap;
    int ready;
    int reset_n;
    int en[N_CARRIERS];
    int valid[N_CARRIERS];
    int data[N_CARRIERS];
    int user[N_CARRIERS];
    fd = $fopen("config.txt", "r");
    if (fd == 0) begin
      $display("TEST FAILED: no config.txt");
      $finish;
    end
    for (int c = 0; c < N_CARRIERS; c++) begin
      code = $fscanf(fd, "%d %d %h %h %d", cp_long, cp_short, toff, nco, gap);
      car_cfg[c].cp_long = 9'(cp_long);
      car_cfg[c].cp_short = 9'(cp_short);
      car_cfg[c].timing_offset = 16'(toff);
      car_cfg[c].nco_freq = 32'(nco);
      car_cfg[c].underrun_gap = 16'(gap);
    end
    $fclose(fd);
    fd = $fopen("stimulus.txt", "r");
    if (fd == 0) begin
      $display("TEST FAILED: no stimulus.txt");
      $finish;
    end
    code = $fscanf(fd, "%d", length);
    repeat (5) @(posedge clk);
    if (car_tready != '0) begin
      $display("TEST FAILED: ready in reset");
      errors++;
    end
    rst_n <= 1'b1;
    @(negedge clk);
    for (int t = 0; t < length; t++) begin
      code = $fscanf(
          fd,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
          reset_n,
          ready,
          en[0],
          valid[0],
          data[0],
          user[0],
          en[1],
          valid[1],
          data[1],
          user[1],
          en[2],
          valid[2],
          data[2],
          user[2],
          en[3],
          valid[3],
          data[3],
          user[3]
      );
      if (code != 18) begin
        $display("TEST FAILED: stimulus line %0d", t);
        $finish;
      end
      rst_n = reset_n[0];
      smp_ready = ready[0];
      for (int c = 0; c < N_CARRIERS; c++) begin
        car_cfg[c].enable = en[c][0];
        car_tvalid[c] = valid[c][0];
        car_tdata[c] = 32'(data[c]);
        car_tuser[c] = TUSER_W'(user[c]);
      end
      @(posedge clk);
      if (rst_n && car_tvalid != '0 && car_tready != '1) begin
        $display("TEST FAILED: carrier not ready at cycle %0d", cycle);
        errors++;
      end
      @(negedge clk);
    end
    car_tvalid = '0;
    smp_ready  = 1'b1;
    repeat (DRAIN) @(posedge clk);
    done = 1'b1;
  end

  // monitors
  initial begin
    fd_smp = $fopen("samples.txt", "w");
    fd_evt = $fopen("events.txt", "w");
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $finish;
    end
    // a reset mid-traffic drops the symbol in flight
    if (!rst_n && rst_n_d && cycle > 10) begin
      $fwrite(fd_smp, "reset\n");
      position = 0;
    end
    rst_n_d <= rst_n;
    if (!rst_n && !rst_n_d && cycle > 2 && (smp_valid || sf_bad_valid || overrun != '0 || underrun != '0 || car_tready != '0))
    begin
      $display("TEST FAILED: output active in reset at cycle %0d", cycle);
      errors++;
    end
    if (rst_n && smp_valid && smp_ready) begin
      if (smp.first != (position == 0) || smp.last != (position == FFT_SIZE - 1)) begin
        if (errors < 10) $display("framing error at cycle %0d position %0d", cycle, position);
        errors++;
      end
      position = (position + 1) % FFT_SIZE;
      $fwrite(fd_smp, "%0d %0d %0d %0d %0d %0d %0d %0d\n", smp.carrier, smp.subframe, smp.symbol,
              smp.bad, smp.first, smp.last, int'(smp.re), int'(smp.im));
    end
    if (rst_n) begin
      for (int c = 0; c < N_CARRIERS; c++) begin
        if (overrun[c]) $fwrite(fd_evt, "overrun %0d %0d\n", c, cycle);
        if (underrun[c]) $fwrite(fd_evt, "underrun %0d %0d\n", c, cycle);
        if (car_subframe_valid[c] &&
            (!last_subframe_valid[c] || car_subframe[c] != last_subframe[c]))
          $fwrite(fd_evt, "subframe %0d %0d %0d\n", c, car_subframe[c], cycle);
      end
      last_subframe <= car_subframe;
      last_subframe_valid <= car_subframe_valid;
      if (sf_bad_valid)
        $fwrite(fd_evt, "sf_bad %0d %0d %0d\n", sf_bad_carrier, sf_bad_subframe, cycle);
    end
    if (done) begin
      $fclose(fd_smp);
      $fclose(fd_evt);
      if (smp_valid) begin
        $display("TEST FAILED: output still busy after drain");
        errors++;
      end
      $display("cycles %0d", cycle);
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED: %0d errors", errors);
      $finish;
    end
  end

endmodule
