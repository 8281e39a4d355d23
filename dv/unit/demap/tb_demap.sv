`ifndef TB_DEMAP_NAME
`define TB_DEMAP_NAME tb_demap
`define TB_DEMAP_256QAM 1'b1
`endif

module `TB_DEMAP_NAME;
  import mh_pkg::*;

  localparam int MAX_ELEMENTS = 20000;
  localparam int WATCHDOG = 200000;
  localparam int N_ELEMENTS_MAX = MAX_ELEMENTS;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  logic td_valid;
  logic td_ready;
  idft_smp_t td;
  logic llr_valid;
  logic llr_ready;
  llr_grp_t llr;
  logic kill_valid;
  logic [SLOT_W-1:0] kill_slot;
  logic [N_JOB_SLOTS-1:0] busy;

  mh_demap #(
      .ENABLE_256QAM(`TB_DEMAP_256QAM)
  ) dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_td_valid  (td_valid),
      .o_td_ready  (td_ready),
      .i_td        (td),
      .o_llr_valid (llr_valid),
      .i_llr_ready (llr_ready),
      .o_llr       (llr),
      .i_kill_valid(kill_valid),
      .i_kill_slot (kill_slot),
      .o_busy      (busy)
  );

  int n_elements;
  idft_smp_t in_el[MAX_ELEMENTS];
  int exp_slot[MAX_ELEMENTS];
  int exp_qm[MAX_ELEMENTS];
  int exp_last_job[MAX_ELEMENTS];
  int exp_llr[MAX_ELEMENTS][8];
  int errors = 0;
  int off_by_one = 0;
  int saturated = 0;
  int lanes_checked = 0;

  initial begin
    int fd_in;
    int fd_exp;
    int code;
    int re;
    int im;
    int mu;
    int slot;
    int modulation;
    int c_init;
    int symbol;
    int first;
    int last;
    int last_job;
    fd_in  = $fopen("demap_in.txt", "r");
    fd_exp = $fopen("demap_exp.txt", "r");
    if (fd_in == 0 || fd_exp == 0) begin
      $display("TEST FAILED: vector files missing");
      $finish;
    end
    code = $fscanf(fd_in, "%d", n_elements);
    for (int i = 0; i < n_elements; i++) begin
      code = $fscanf(
          fd_in,
          "%h %h %d %d %d %d %d %d %d %d",
          re,
          im,
          mu,
          slot,
          modulation,
          c_init,
          symbol,
          first,
          last,
          last_job
      );
      if (code != 10) begin
        $display("TEST FAILED: bad input line %0d", i);
        $finish;
      end
      in_el[i].slot = SLOT_W'(slot);
      in_el[i].modulation = mod_e'(modulation);
      in_el[i].c_init = 31'(c_init);
      in_el[i].symbol = SYM_W'(symbol);
      in_el[i].first = first[0];
      in_el[i].last = last[0];
      in_el[i].last_job = last_job[0];
      in_el[i].re = EQ_W'(re);
      in_el[i].im = EQ_W'(im);
      in_el[i].mu = MU_W'(mu);
      code = $fscanf(
          fd_exp,
          "%d %d %d %d %d %d %d %d %d %d %d",
          exp_slot[i],
          exp_qm[i],
          exp_last_job[i],
          exp_llr[i][0],
          exp_llr[i][1],
          exp_llr[i][2],
          exp_llr[i][3],
          exp_llr[i][4],
          exp_llr[i][5],
          exp_llr[i][6],
          exp_llr[i][7]
      );
      if (code != 11) begin
        $display("TEST FAILED: bad expected line %0d", i);
        $finish;
      end
    end
    $fclose(fd_in);
    $fclose(fd_exp);
    $display("loaded %0d elements", n_elements);
  end

  // driver with random gaps
  int in_index = 0;
  int kills = 0;
  int killed_elements = 0;
  logic [SLOT_W-1:0] kill_slot_now;
  logic [N_ELEMENTS_MAX-1:0] killed;

  // every third job is killed at the first element of its symbol 4
  function automatic logic kill_here(int i);
    return i < n_elements && in_el[i].first && in_el[i].symbol == SYM_W'(4) &&
        (int'(in_el[i].slot) % 3 == 1);
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (td_valid && td_ready) in_index++;
      kill_valid <= 1'b0;
      if (!(td_valid && !td_ready) && kill_here(in_index)) begin
        kill_valid <= 1'b1;
        kill_slot_now = in_el[in_index].slot;
        kill_slot <= kill_slot_now;
        kills++;
        while (in_index < n_elements && in_el[in_index].slot == kill_slot_now) in_index++;
        td_valid <= 1'b0;
      end else if (!(td_valid && !td_ready)) begin
        if (in_index < n_elements && ($urandom % 10) < 8) begin
          td <= in_el[in_index];
          td_valid <= 1'b1;
        end else begin
          td_valid <= 1'b0;
        end
      end
    end
  end

  // checker with random back-pressure
  int out_index = 0;
  int cycle = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      llr_ready <= ($urandom % 10) < 8;
      if (llr_valid && llr_ready) check_group();
      if (kill_valid) apply_kill();
      if (cycle > WATCHDOG) begin
        $display("TEST FAILED: watchdog, %0d of %0d groups out", out_index, n_elements);
        $finish;
      end
    end
  end

  task automatic check_group();
    int i;
    int got;
    int diff;
    logic [QM_MAX*LLR_W-1:0] flat;
    i = out_index;
    flat = llr.llr;
    if (i >= n_elements) begin
      errors++;
      $display("ERROR: group beyond the last element");
      return;
    end
    if (llr.slot != SLOT_W'(exp_slot[i]) || llr.count != 4'(exp_qm[i]) ||
        llr.last_job != (exp_last_job[i] != 0)) begin
      errors++;
      if (errors < 10) $display("ERROR: element %0d side band mismatch", i);
    end
    for (int t = 0; t < 8; t++) begin
      got  = int'($signed(flat[t*LLR_W+:LLR_W]));
      diff = got - exp_llr[i][t];
      if (t < exp_qm[i]) lanes_checked++;
      if (exp_llr[i][t] == 31 || exp_llr[i][t] == -31) saturated++;
      if (diff == 1 || diff == -1) off_by_one++;
      if (diff > 1 || diff < -1 || (t >= exp_qm[i] && got != 0)) begin
        errors++;
        if (errors < 100000)
          $display(
              "ERROR: element %0d llr[%0d] got %0d expected %0d (mu %0d, qm %0d)",
              i,
              t,
              got,
              exp_llr[i][t],
              in_el[i].mu,
              exp_qm[i]
          );
      end
    end
    out_index++;
    skip_killed();
    if (out_index == n_elements) begin
      fork
        begin
          repeat (4) @(posedge clk);
          finish();
        end
      join_none
    end
  endtask

  task automatic skip_killed();
    while (out_index < n_elements && killed[out_index]) out_index++;
  endtask

  // groups of the killed slot not yet delivered are dropped
  task automatic apply_kill();
    int slot;
    slot = int'(kill_slot);
    for (int i = out_index; i < n_elements; i++) begin
      if (int'(in_el[i].slot) == slot && !killed[i]) begin
        killed[i] = 1'b1;
        killed_elements++;
      end
    end
    skip_killed();
    fork
      begin
        repeat (2) @(posedge clk);
        if (busy[slot]) begin
          errors++;
          $display("ERROR: slot %0d still busy two cycles after its kill", slot);
        end
      end
    join_none
    if (out_index == n_elements) begin
      fork
        begin
          repeat (4) @(posedge clk);
          finish();
        end
      join_none
    end
  endtask

  task automatic finish();
    $display("elements %0d, soft values %0d, saturated %0d, off by one %0d, beyond one %0d",
             n_elements, lanes_checked, saturated, off_by_one, errors);
    $display("kills %0d, groups dropped %0d", kills, killed_elements);
    if (kills == 0) begin
      errors++;
      $display("ERROR: no kill was exercised");
    end
    if (busy != '0) begin
      errors++;
      $display("ERROR: busy %h after the last element", busy);
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  endtask

  initial begin
    td_valid = 1'b0;
    td = '0;
    llr_ready = 1'b0;
    kill_valid = 1'b0;
    kill_slot = '0;
    killed = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
  end

endmodule
