module tb_views;
  import mh_pkg::*;

  localparam int CYCLES = 100_000;
  localparam int N_SP = 8;
  localparam int N_RW = 11;
  localparam int SP_WIDTH[N_SP] = '{36, 32, 96, 40, 40, 49, 300, 16};
  localparam int SP_DEPTH[N_SP] = '{776, 1200, 8400, 512, 256, 1537, 60, 200};
  localparam int RW_WIDTH[N_RW] = '{257, 256, 288, 40, 144, 20, 256, 20, 72, 18, 32};
  localparam int RW_DEPTH[N_RW] = '{256, 64, 32, 512, 384, 100, 72, 100, 768, 3072, 576};
  localparam bit RW_MASK[N_RW] = '{0, 0, 0, 0, 0, 0, 1, 1, 0, 0, 1};

  logic i_clk = 1'b0;
  int sp_checks[N_SP];
  int sp_errors[N_SP];
  int rw_checks[N_RW];
  int rw_errors[N_RW];

  always #1 i_clk = ~i_clk;

  for (genvar i = 0; i < N_SP; i++) begin : g_sp
    check_sp #(
        .WIDTH(SP_WIDTH[i]),
        .DEPTH(SP_DEPTH[i])
    ) u_check (
        .i_clk   (i_clk),
        .o_checks(sp_checks[i]),
        .o_errors(sp_errors[i])
    );
  end

  for (genvar i = 0; i < N_RW; i++) begin : g_rw
    check_1r1w #(
        .WIDTH(RW_WIDTH[i]),
        .DEPTH(RW_DEPTH[i]),
        .MASK (RW_MASK[i])
    ) u_check (
        .i_clk   (i_clk),
        .o_checks(rw_checks[i]),
        .o_errors(rw_errors[i])
    );
  end

  initial begin
    int checks;
    int errors;
    bit idle;
    string kind;
    repeat (CYCLES) @(posedge i_clk);
    checks = 0;
    errors = 0;
    idle   = 1'b0;
    for (int i = 0; i < N_SP; i++) begin
      $display("mh_ram_sp %0d x %0d: %0d reads checked, %0d wrong", SP_DEPTH[i], SP_WIDTH[i],
               sp_checks[i], sp_errors[i]);
      checks += sp_checks[i];
      errors += sp_errors[i];
      if (sp_checks[i] < CYCLES / 4) idle = 1'b1;
    end
    for (int i = 0; i < N_RW; i++) begin
      kind = RW_MASK[i] ? " with mask" : "";
      $display("mh_ram_1r1w %0d x %0d%s: %0d reads checked, %0d wrong", RW_DEPTH[i], RW_WIDTH[i],
               kind, rw_checks[i], rw_errors[i]);
      checks += rw_checks[i];
      errors += rw_errors[i];
      if (rw_checks[i] < CYCLES / 4) idle = 1'b1;
    end
    if (errors == 0 && !idle) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
