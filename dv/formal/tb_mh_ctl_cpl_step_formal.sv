module tb_mh_ctl_cpl_step_formal;
  import mh_pkg::*;
  import mh_ctl_pkg::*;

  localparam int CPL_SIZE = 1;
  localparam int IDX_W = CPL_SIZE + 1;
  localparam int CYCLES = 60000;
  localparam int PHASE = 10000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  logic cpl_valid;
  cpl_t cpl;
  logic [AXI_ADDR_W-1:0] cpl_base;
  logic [IDX_W-1:0] consume;
  logic resume;
  logic aw_ready;
  logic w_ready;
  logic b_valid;
  logic [1:0] b_resp;

  mh_ctl_cpl_step_formal #(
      .CPL_SIZE(CPL_SIZE)
  ) u_formal (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_cpl_valid(cpl_valid),
      .i_cpl(cpl),
      .i_cpl_base(cpl_base),
      .i_consume(consume),
      .i_resume(resume),
      .i_aw_ready(aw_ready),
      .i_w_ready(w_ready),
      .i_b_valid(b_valid),
      .i_b_resp(b_resp)
  );

  // traffic phases: error rate of the write responses and readiness of the bus and host
  int error_in;
  int ready_in;
  int consume_in;
  int cycle;

  function automatic cpl_t random_cpl();
    logic [$bits(cpl_t)+31:0] bits;
    for (int i = 0; i < $bits(cpl_t); i += 32) bits[i+:32] = $urandom;
    return cpl_t'(bits[$bits(cpl_t)-1:0]);
  endfunction

  function automatic logic [IDX_W-1:0] random_consume();
    if ($urandom_range(0, consume_in) != 0) return '0;
    return IDX_W'($urandom_range(0, int'(u_formal.published)));
  endfunction

  // inputs change after the falling edge, from the state the rising edge left
  always @(negedge clk) begin
    cpl_valid <= $urandom_range(0, 2) != 0;
    cpl <= random_cpl();
    cpl_base <= {(AXI_ADDR_W - 5)'($urandom), 5'b0};
    consume <= random_consume();
    resume <= $urandom_range(0, 40) == 0;
    aw_ready <= $urandom_range(0, ready_in) == 0;
    w_ready <= $urandom_range(0, ready_in) == 0;
    b_valid <= (u_formal.unanswered_r != '0) && ($urandom_range(0, ready_in) == 0);
    b_resp <= ($urandom_range(0, error_in) == 0) ? 2'($urandom_range(1, 3)) : RESP_OKAY;
  end

  int written = 0;
  int retried = 0;
  int halts = 0;
  int ring_full = 0;
  int longest = 0;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (u_formal.o_written) written <= written + 1;
      if (u_formal.o_written && u_formal.dut.retried_r[u_formal.dut.head_r]) retried <= retried + 1;
      if (u_formal.o_halt_event) halts <= halts + 1;
      if (u_formal.step_held && (32'(u_formal.published) == (32'd1 << CPL_SIZE)))
        ring_full <= ring_full + 1;
      if (32'(u_formal.step_age_r) > longest) longest <= 32'(u_formal.step_age_r);
    end
  end

  initial begin
    error_in   = 8;
    ready_in   = 1;
    consume_in = 1;
    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      // reset at the start and twice under traffic
      rst_n = !(cycle < 4 || (cycle >= 25000 && cycle < 25003) || cycle == 45000);
      // fast bus and host, then slow ones, then frequent errors
      case (cycle / PHASE)
        0: begin
          error_in   = 8;
          ready_in   = 0;
          consume_in = 0;
        end
        1: begin
          error_in   = 8;
          ready_in   = 3;
          consume_in = 6;
        end
        2: begin
          error_in   = 1;
          ready_in   = 1;
          consume_in = 1;
        end
        default: begin
          error_in   = 3;
          ready_in   = 1;
          consume_in = 2;
        end
      endcase
    end
    if (written < 2000 || retried < 100 || halts < 5 || ring_full < 1000 || longest < 5) begin
      $display("TEST FAILED: too little traffic (%0d written, %0d retried, %0d halts, %0d full)",
               written, retried, halts, ring_full);
    end else begin
      $display("written %0d, retried %0d, halts %0d, cycles with a full ring %0d, longest step %0d",
               written, retried, halts, ring_full, longest);
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
