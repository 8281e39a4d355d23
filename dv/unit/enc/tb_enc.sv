module tb_enc;

  import mh_pkg::*;
  import mh_crc_pkg::*;

  localparam int MAX_JOBS = 512;
  localparam int MAX_IN = 1 << 20;
  localparam int MAX_OUT = 1 << 20;
  localparam longint WATCHDOG_CYCLES = 3000000;
  localparam int RECOVERY_CYCLES = 4000;
  localparam int BUSY_SETTLE = 200;
  // a killed job waits only for its issued bursts
  localparam int KILL_SETTLE = 400;
  // cycles from an error response to the drop of its job
  localparam int STOP_SLACK = 3;
  localparam int KILL_AFTER_ERROR = 5;
  localparam int KILL_TIMED = 100;
  // kill codes below this one count cycles of waiting in the encoder queue
  localparam int KILL_WAITED = -100;
  localparam int LATE_ERROR = 1500;
  localparam int LATE_AFTER = 500;
  localparam int K_PERF = 6144;
  // encoder period budget at K = 6144, cycles a block
  localparam int PERIOD_LIMIT = 3085;
  localparam int STEADY_R_LATENCY = 120;
  localparam int STEADY_B_LATENCY = 20;
  localparam int RESET_JOBS = 3;
  localparam longint RESET_AFTER = 3000;
  localparam int RESET_CYCLES = 5;
  localparam int RESET_WAIT = 20000;
  localparam int READY_PERCENT = 75;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int NORMAL = 0;
  localparam int READ_ERROR = 1;
  localparam int WRITE_ERROR = 2;
  localparam int KILL = 3;
  localparam int PERF = 4;
  localparam int MAIN = 0;
  localparam int RAISED_TABLE = 1;
  localparam int STEADY = 2;
  localparam int ANYWHERE = 0;
  localparam int ENCODER_QUEUE = 1;
  localparam int SELECTION_QUEUE = 2;

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;
  always #1 i_clk = !i_clk;

  // dut ports
  logic job_valid;
  logic job_ready;
  enc_job_t job;
  logic done_valid;
  enc_done_t done;
  logic kill_valid;
  logic [SLOT_W-1:0] kill_slot;
  logic [N_JOB_SLOTS-1:0] busy;
  logic [K_IDX_W-1:0] qpp_idx;
  qpp_t qpp;
  logic [31:0][4:0] colperm;
  logic [3:0][6:0] rv_col;
  crc_mats_t mats_a;
  crc_mats_t mats_b;
  logic mats_valid;
  logic ar_valid;
  logic ar_ready;
  logic [AXI_ADDR_W-1:0] ar_addr;
  logic [7:0] ar_len;
  logic [REQ_ID_W-1:0] ar_id;
  logic r_valid;
  logic [AXI_DATA_W-1:0] r_data;
  logic [1:0] r_resp;
  logic r_last;
  logic aw_valid;
  logic aw_ready;
  logic [AXI_ADDR_W-1:0] aw_addr;
  logic [7:0] aw_len;
  logic [REQ_ID_W-1:0] aw_id;
  logic w_valid;
  logic w_ready;
  logic [AXI_DATA_W-1:0] w_data;
  logic [AXI_STRB_W-1:0] w_strb;
  logic w_last;
  logic b_valid;
  logic [1:0] b_resp;

  // tables, the normal one and one with entries raised by multiples of K
  int qpp_f1[N_K_SIZES];
  int qpp_f2[N_K_SIZES];
  int normal_f1[N_K_SIZES];
  int normal_f2[N_K_SIZES];
  int raised_f1[N_K_SIZES];
  int raised_f2[N_K_SIZES];
  int poly_a;
  int poly_b;

  // jobs
  int n_jobs;
  int j_kind[MAX_JOBS];
  int j_tb[MAX_JOBS];
  longint j_in[MAX_JOBS];
  longint j_out[MAX_JOBS];
  int j_rv[MAX_JOBS];
  int j_c[MAX_JOBS];
  int j_c_minus[MAX_JOBS];
  int j_k_plus[MAX_JOBS];
  int j_k_minus[MAX_JOBS];
  int j_k_plus_idx[MAX_JOBS];
  int j_k_minus_idx[MAX_JOBS];
  int j_filler[MAX_JOBS];
  int j_e_small[MAX_JOBS];
  int j_e_large[MAX_JOBS];
  int j_n_small[MAX_JOBS];
  int j_in_off[MAX_JOBS];
  int j_in_len[MAX_JOBS];
  int j_exp_off[MAX_JOBS];
  int j_exp_len[MAX_JOBS];
  int j_error_at[MAX_JOBS];
  int j_kill_after[MAX_JOBS];
  int j_phase[MAX_JOBS];
  int j_group[MAX_JOBS];
  int j_queue[MAX_JOBS];
  longint j_accept[MAX_JOBS];
  longint j_done_cycle[MAX_JOBS];
  longint j_error_cycle[MAX_JOBS];
  longint j_kill_cycle[MAX_JOBS];
  int j_done[MAX_JOBS];
  int j_status[MAX_JOBS];
  int j_aw[MAX_JOBS];
  int j_b[MAX_JOBS];
  int j_blocks[MAX_JOBS];
  int j_ar[MAX_JOBS];
  int j_wb[MAX_JOBS];
  int j_r[MAX_JOBS];
  longint j_first_block[MAX_JOBS];
  longint j_last_block[MAX_JOBS];
  longint j_max_gap[MAX_JOBS];
  logic [7:0] in_bytes[MAX_IN];
  logic [7:0] exp_bytes[MAX_OUT];
  logic [7:0] mem[longint];

  int slot_job[N_JOB_SLOTS];
  logic [N_JOB_SLOTS-1:0] slot_used;
  int errors;
  longint cycle;
  int finished;
  int todo[$];
  // memory without backpressure at fixed latencies
  logic steady = 1'b0;

  task automatic fail(input string msg);
    errors++;
    $display("TEST FAILED: %s (cycle %0d)", msg, cycle);
  endtask

  // the aw of a job to be killed with a finished burst queued is held until the kill
  function automatic bit aw_stall();
    int n;
    n = job_of_addr(aw_addr, 1'b1);
    return aw_valid && n >= 0 && j_kind[n] == KILL && j_kill_after[n] == -3 && j_kill_cycle[n] < 0;
  endfunction

  // a request raised after the job's kill, or a few cycles after its error response, is new
  function automatic bit after_stop(input int n, input longint rise);
    return (j_kill_cycle[n] >= 0 && rise > j_kill_cycle[n]) ||
        (j_error_cycle[n] >= 0 && rise > j_error_cycle[n] + STOP_SLACK);
  endfunction

  function automatic int job_of_addr(input longint addr, input bit out);
    for (int n = 0; n < n_jobs; n++) begin
      if (out && addr >= j_out[n] && addr < j_out[n] + j_exp_len[n]) return n;
      if (!out && addr >= j_in[n] && addr < j_in[n] + longint'((j_in_len[n] + 31) / 32 * 32))
        return n;
    end
    return -1;
  endfunction

  // dut
  mh_enc u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_job_valid (job_valid),
      .o_job_ready (job_ready),
      .i_job       (job),
      .o_done_valid(done_valid),
      .o_done      (done),
      .i_kill_valid(kill_valid),
      .i_kill_slot (kill_slot),
      .o_busy      (busy),
      .o_qpp_idx   (qpp_idx),
      .i_qpp       (qpp),
      .i_colperm   (colperm),
      .i_rv_col    (rv_col),
      .i_mats_a    (mats_a),
      .i_mats_b    (mats_b),
      .o_ar_valid  (ar_valid),
      .i_ar_ready  (ar_ready),
      .o_ar_addr   (ar_addr),
      .o_ar_len    (ar_len),
      .o_ar_id     (ar_id),
      .i_r_valid   (r_valid),
      .i_r_data    (r_data),
      .i_r_resp    (r_resp),
      .i_r_last    (r_last),
      .i_r_id      ('0),
      .o_aw_valid  (aw_valid),
      .i_aw_ready  (aw_ready),
      .o_aw_addr   (aw_addr),
      .o_aw_len    (aw_len),
      .o_aw_id     (aw_id),
      .o_w_valid   (w_valid),
      .i_w_ready   (w_ready),
      .o_w_data    (w_data),
      .o_w_strb    (w_strb),
      .o_w_last    (w_last),
      .i_b_valid   (b_valid),
      .i_b_resp    (b_resp),
      .i_b_id      ('0)
  );

  mh_crc_matrix u_matrix (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_poly_a(poly_a[23:0]),
      .i_poly_b(poly_b[23:0]),
      .i_init_a(24'hFFFFFF),
      .i_init_b(24'hFFFFFF),
      .o_mats_a(mats_a),
      .o_mats_b(mats_b),
      .o_valid (mats_valid)
  );

  // qpp table with one register stage, the slower of the two lookups the unit allows
  always_ff @(posedge i_clk) begin
    qpp.f1 <= K_W'(qpp_f1[qpp_idx]);
    qpp.f2 <= K_W'(qpp_f2[qpp_idx]);
  end

  // read side: bursts answered in order after a random latency
  typedef struct {
    longint addr;
    int len;
    longint due;
    bit err;
  } burst_t;
  burst_t ar_q[$];
  int r_beat;
  logic r_gap;
  longint ar_rise;
  longint aw_rise;
  logic ar_valid_q;
  logic aw_valid_q;

  // cycle in which the request now offered was raised
  always_ff @(posedge i_clk) begin
    ar_valid_q <= i_rst_n && ar_valid && !ar_ready;
    aw_valid_q <= i_rst_n && aw_valid && !aw_ready;
    if (ar_valid && !ar_valid_q) ar_rise <= cycle;
    if (aw_valid && !aw_valid_q) aw_rise <= cycle;
  end

  function automatic longint raised(input logic valid_q, input longint rise);
    return valid_q ? rise : cycle;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_ready <= 1'b0;
      r_valid  <= 1'b0;
      r_beat   <= 0;
    end else begin
      ar_ready <= steady || ($urandom_range(99) < READY_PERCENT);
      if (ar_valid && ar_ready) begin
        burst_t b;
        int n;
        if (ar_addr[4:0] != 0 || ar_len > 15 || (ar_addr[11:5] + ar_len) > 127)
          fail($sformatf("bad read burst %h len %0d", ar_addr, ar_len));
        if (job_of_addr(
                ar_addr, 1'b0
            ) < 0 || job_of_addr(
                ar_addr + 32 * ar_len, 1'b0
            ) != job_of_addr(
                ar_addr, 1'b0
            ))
          fail($sformatf("read outside a transport block at %h", ar_addr));
        n = job_of_addr(ar_addr, 1'b0);
        if (n >= 0) begin
          j_ar[n]++;
          if (after_stop(n, raised(ar_valid_q, ar_rise)))
            fail($sformatf("read of job %0d raised after the job was dropped", n));
        end
        b.addr = ar_addr;
        b.len  = ar_len;
        b.due  = cycle + (steady ? STEADY_R_LATENCY : $urandom_range(60, 20));
        ar_q.push_back(b);
      end
      r_valid <= 1'b0;
      r_gap = !steady && ($urandom_range(99) < 10);
      if (ar_q.size() != 0 && ar_q[0].due <= cycle && !r_gap) begin
        longint a;
        int n;
        a = ar_q[0].addr + 32 * r_beat;
        n = job_of_addr(a, 1'b0);
        r_valid <= 1'b1;
        for (int i = 0; i < 32; i++) r_data[8*i+:8] <= mem.exists(a + i) ? mem[a+i] : 8'($urandom);
        r_resp <= RESP_OKAY;
        if (n >= 0 && j_kind[n] == READ_ERROR && a == j_in[n] + 32 * j_error_at[n]) begin
          r_resp <= RESP_SLVERR;
          if (j_error_cycle[n] < 0) j_error_cycle[n] = cycle + 1;
        end
        r_last <= (r_beat == ar_q[0].len);
        if (r_beat == ar_q[0].len) begin
          if (n >= 0) j_r[n]++;
          r_beat <= 0;
          void'(ar_q.pop_front());
        end else begin
          r_beat <= r_beat + 1;
        end
      end
    end
  end

  // write side: bursts are checked against the job ranges and answered after a latency
  burst_t aw_q[$];
  burst_t b_q[$];
  logic aw_ready_r;

  // the hold of a job's aw must not depend on a ready sampled before the aw was raised
  always_comb aw_ready = aw_ready_r && !aw_stall();
  int w_beat;
  logic in_burst;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_ready_r <= 1'b0;
      w_ready  <= 1'b0;
      b_valid  <= 1'b0;
      w_beat   <= 0;
      in_burst <= 1'b0;
    end else begin
      aw_ready_r <= steady || ($urandom_range(99) < READY_PERCENT);
      w_ready  <= steady || ($urandom_range(99) < READY_PERCENT);
      if (aw_valid && aw_ready) begin
        burst_t b;
        int n;
        if (aw_addr[4:0] != 0 || aw_len > 15 || (aw_addr[11:5] + aw_len) > 127)
          fail($sformatf("bad write burst %h len %0d", aw_addr, aw_len));
        n = job_of_addr(aw_addr, 1'b1);
        if (n < 0) fail($sformatf("write outside every output at %h", aw_addr));
        else j_aw[n]++;
        if (n >= 0 && after_stop(n, raised(aw_valid_q, aw_rise)))
          fail($sformatf("write of job %0d raised after the job was dropped", n));
        b.addr = aw_addr;
        b.len  = aw_len;
        b.due  = 0;
        aw_q.push_back(b);
      end
      if (in_burst && !w_valid) fail("w valid dropped inside a burst");
      if (w_valid && w_ready) begin
        longint a;
        int beat_job;
        if (aw_q.size() == 0) begin
          fail("w beat before its aw");
        end else begin
          // output areas start on beats, so a beat holds bytes of one job at most
          a = aw_q[0].addr + 32 * w_beat;
          beat_job = job_of_addr(a, 1'b1);
          for (int i = 0; i < 32; i++) begin
            if (w_strb[i]) begin
              if (beat_job < 0 || a + i >= j_out[beat_job] + j_exp_len[beat_job])
                fail($sformatf("byte written outside at %h", a + i));
              mem[a+i] = w_data[8*i+:8];
            end
          end
          if (w_last != (w_beat == aw_q[0].len)) fail("wlast misplaced");
          if (w_beat == aw_q[0].len) begin
            burst_t b;
            int n;
            b = aw_q.pop_front();
            b.due = cycle + (steady ? STEADY_B_LATENCY : $urandom_range(30, 5));
            // the failing response comes late, so that later bursts of the job are in flight
            n = job_of_addr(b.addr, 1'b1);
            b.err = 1'b0;
            if (n >= 0) begin
              j_wb[n]++;
              if (j_kind[n] == WRITE_ERROR && j_error_at[n] >= 0 && j_wb[n] == j_error_at[n] + 1) begin
                b.due = cycle + LATE_ERROR;
                b.err = 1'b1;
              end
              // and the bursts issued behind it answer later still
              if (j_kind[n] == WRITE_ERROR && j_error_at[n] >= 0 && j_wb[n] > j_error_at[n] + 1)
                b.due = cycle + LATE_ERROR + LATE_AFTER;
              if (j_kind[n] == WRITE_ERROR && j_error_at[n] < 0 &&
                  b.addr + 32 * (b.len + 1) >= j_out[n] + j_exp_len[n])
                b.err = 1'b1;
            end
            b_q.push_back(b);
            w_beat   <= 0;
            in_burst <= 1'b0;
          end else begin
            w_beat   <= w_beat + 1;
            in_burst <= 1'b1;
          end
        end
      end
      b_valid <= 1'b0;
      if (b_q.size() != 0 && b_q[0].due <= cycle) begin
        int n;
        burst_t b;
        b = b_q.pop_front();
        n = job_of_addr(b.addr, 1'b1);
        b_valid <= 1'b1;
        b_resp  <= RESP_OKAY;
        if (n >= 0) begin
          j_b[n]++;
          if (b.err) begin
            b_resp <= RESP_SLVERR;
            if (j_error_cycle[n] < 0) j_error_cycle[n] = cycle + 1;
          end
        end
      end
    end
  end

`ifdef MH_TB_INTERNAL
  // throughput, from block ends in the selection stage
  always_ff @(posedge i_clk) begin
    if (i_rst_n && u_dut.u_select.blk_done) begin
      int n;
      n = slot_job[u_dut.u_select.cur_r.slot];
      if (j_blocks[n] > 0 && cycle - j_last_block[n] > j_max_gap[n])
        j_max_gap[n] = cycle - j_last_block[n];
      if (j_blocks[n] == 0) j_first_block[n] = cycle;
      j_last_block[n] = cycle;
      j_blocks[n]++;
    end
  end
`else
  initial begin
    $display("netlist build: the throughput count and the kill points inside the unit are left out,");
    $display("those kills come %0d cycles after the job is taken, and the queue that a kill at",
             KILL_TIMED);
    $display("a fixed delay finds the block in is not checked");
  end
`endif

  // completions and busy bitmap
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      if (done_valid) begin
        int n;
        n = slot_used[done.slot] ? slot_job[done.slot] : -1;
        if (n < 0) begin
          fail($sformatf("done for free slot %0d", done.slot));
        end else if (j_done[n] != 0) begin
          fail($sformatf("second done for job %0d", n));
        end else begin
          j_done[n] = 1;
          j_status[n] = done.status;
          j_done_cycle[n] = cycle;
          finished++;
          if (j_aw[n] != j_b[n])
            fail($sformatf("job %0d done with %0d of %0d write responses", n, j_b[n], j_aw[n]));
          if (j_ar[n] != j_r[n])
            fail($sformatf("job %0d done with %0d of %0d read bursts returned", n, j_r[n], j_ar[n]
                 ));
        end
      end
      for (int s = 0; s < N_JOB_SLOTS; s++) begin
        if (slot_used[s] && !j_done[slot_job[s]] && j_kill_cycle[slot_job[s]] < 0 &&
            cycle > j_accept[slot_job[s]] + 2 && !busy[s])
          fail($sformatf("job %0d not busy before its done", slot_job[s]));
      end
    end
  end

  // job driver
  initial begin
    int fd;
    int code;
    int in_count;
    int exp_count;
    fd = $fopen("tables.txt", "r");
    if (fd == 0) begin
      $display("TEST FAILED: tables.txt missing");
      $finish;
    end
    for (int i = 0; i < N_K_SIZES; i++) code = $fscanf(fd, "%d %d", qpp_f1[i], qpp_f2[i]);
    for (int i = 0; i < 32; i++) begin
      int v;
      code = $fscanf(fd, "%d", v);
      colperm[i] = 5'(v);
    end
    for (int i = 0; i < 4; i++) begin
      int v;
      code = $fscanf(fd, "%d", v);
      rv_col[i] = 7'(v);
    end
    code = $fscanf(fd, "%d %d", poly_a, poly_b);
    $fclose(fd);
    normal_f1 = qpp_f1;
    normal_f2 = qpp_f2;
    fd = $fopen("raised.txt", "r");
    if (fd == 0) begin
      $display("TEST FAILED: raised.txt missing");
      $finish;
    end
    for (int i = 0; i < N_K_SIZES; i++) begin
      code = $fscanf(fd, "%d %d", raised_f1[i], raised_f2[i]);
      if (code != 2) begin
        $display("TEST FAILED: raised.txt line %0d unparsed", i + 1);
        $finish;
      end
    end
    $fclose(fd);
    fd   = $fopen("jobs.txt", "r");
    code = $fscanf(fd, "%d", n_jobs);
    if (code != 1 || n_jobs > MAX_JOBS) begin
      $display("TEST FAILED: jobs.txt holds %0d jobs, at most %0d fit", n_jobs, MAX_JOBS);
      $finish;
    end
    for (int n = 0; n < n_jobs; n++) begin
      code = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
          j_kind[n],
          j_tb[n],
          j_in[n],
          j_out[n],
          j_rv[n],
          j_c[n],
          j_c_minus[n],
          j_k_plus[n],
          j_k_minus[n],
          j_k_plus_idx[n],
          j_k_minus_idx[n],
          j_filler[n],
          j_e_small[n],
          j_e_large[n],
          j_n_small[n],
          j_in_off[n],
          j_in_len[n],
          j_exp_off[n],
          j_exp_len[n],
          j_error_at[n],
          j_kill_after[n],
          j_phase[n],
          j_group[n],
          j_queue[n]
      );
      if (code != 24) begin
        $display("TEST FAILED: jobs.txt line %0d unparsed", n);
        $finish;
      end
      if (j_out[n] % 32 != 0) begin
        $display("TEST FAILED: job %0d output not on a beat", n);
        $finish;
      end
      clear_job(n);
    end
    $fclose(fd);
    $readmemh("in.hex", in_bytes);
    $readmemh("exp.hex", exp_bytes);
    for (int n = 0; n < n_jobs; n++)
    for (int i = 0; i < j_in_len[n]; i++) mem[j_in[n]+i] = in_bytes[j_in_off[n]+i];

    errors = 0;
    slot_used = '0;
    job_valid = 1'b0;
    job = '0;
    kill_valid = 1'b0;
    kill_slot = '0;
    repeat (10) @(posedge i_clk);
    i_rst_n = 1'b1;
    wait (mats_valid);
    @(posedge i_clk);

    for (int n = 0; n < n_jobs; n++) if (j_phase[n] == MAIN) todo.push_back(n);
    run_jobs(WATCHDOG_CYCLES);
    if (finished < todo.size()) fail($sformatf("%0d of %0d jobs finished", finished, todo.size()));
    settle();
    raised_phase();
    steady_phase();
    check_results();
    reset_phase();
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  // offers the jobs in todo back to back until all are finished or the cycle limit
  task automatic run_jobs(input longint stop_cycle);
    int next;
    next = 0;
    finished = 0;
    while (finished < todo.size() && cycle < stop_cycle) begin
      @(negedge i_clk);
      kill_valid = 1'b0;
      // kills
      for (int s = 0; s < N_JOB_SLOTS; s++) begin
        int n;
        n = slot_job[s];
        if (slot_used[s] && j_kill_after[n] != 0 && j_kill_cycle[n] < 0 && !j_done[n] && kill_due(
                n, s
            )) begin
          kill_valid = 1'b1;
          kill_slot = SLOT_W'(s);
          j_kill_cycle[n] = cycle;
          check_kill_point(n, s);
          break;
        end
      end
      // retire slots
      for (int s = 0; s < N_JOB_SLOTS; s++) begin
        int n;
        n = slot_job[s];
        if (slot_used[s] && !busy[s] && (j_done[n] != 0 || j_kill_cycle[n] >= 0) &&
            cycle > j_accept[n] + 2) begin
          slot_used[s] = 1'b0;
          if (j_kill_cycle[n] >= 0) begin
            $display("killed job %0d: slot free %0d cycles after the kill", n,
                     cycle - j_kill_cycle[n]);
            if (cycle - j_kill_cycle[n] > KILL_SETTLE)
              fail($sformatf("killed job %0d held its slot %0d cycles", n, cycle - j_kill_cycle[n]
                   ));
            finished++;
          end
        end
      end
      // offer the next job on the lowest free slot
      if (!job_valid && next < todo.size()) begin
        for (int s = 0; s < N_JOB_SLOTS; s++) begin
          if (!slot_used[s] && !busy[s]) begin
            offer(todo[next], s);
            break;
          end
        end
      end
      @(posedge i_clk);
      if (job_valid && job_ready) begin
        slot_used[job.slot]  = 1'b1;
        slot_job[job.slot]   = todo[next];
        j_accept[todo[next]] = cycle;
        next++;
        #0 job_valid = 1'b0;
      end
    end
    @(negedge i_clk);
    job_valid  = 1'b0;
    kill_valid = 1'b0;
  endtask

  // a kill after a delay, while the job's block waits behind another job's block in the
  // encoder queue (-1) or the selection queue (-2), while a finished burst waits behind its
  // held aw (-3), in the cycle its reader is about to raise a request (-4), while the write
  // response of its last burst is due (-5), just after its error response (-6), while its
  // block heads the encoder queue with no matrix buffer free (-7), or once its block has waited
  // d cycles behind another job's block in the encoder queue (KILL_WAITED - d)
  function automatic bit kill_due(input int n, input int s);
    case (j_kill_after[n])
      -5: begin
        foreach (b_q[i])
        if (job_of_addr(
                b_q[i].addr, 1'b1
            ) == n && b_q[i].addr + 32 * (b_q[i].len + 1) >= j_out[n] + j_exp_len[n])
          return 1'b1;
        return 1'b0;
      end
      -6: return j_error_cycle[n] >= 0 && cycle >= j_error_cycle[n] + KILL_AFTER_ERROR;
`ifdef MH_TB_INTERNAL
      -7:
      return u_dut.u_turbo.state_r == 0 && u_dut.u_turbo.full_r[u_dut.u_turbo.rd_sel_r] &&
              u_dut.u_turbo.hdr_r[u_dut.u_turbo.rd_sel_r].slot == SLOT_W'(s) && !u_dut.mat_ready;
      -3:
      return aw_stall() && u_dut.u_writer.desc_count_r != 0 &&
              u_dut.u_writer.desc_head.slot == SLOT_W'(s);
      -4: return u_dut.u_reader.can_issue && u_dut.u_reader.job_slot_r == SLOT_W'(s) && j_ar[n] > 1;
      -1: return in_encoder_queue(s);
      -2: return in_selection_queue(s);
`else
      -7, -4, -3, -2, -1: return cycle >= j_accept[n] + KILL_TIMED;
`endif
      default: begin
        if (j_kill_after[n] < KILL_WAITED)
`ifdef MH_TB_INTERNAL
          return in_encoder_queue(s) && encoder_wait[s] == KILL_WAITED - j_kill_after[n];
`else
          return cycle >= j_accept[n] + KILL_TIMED;
`endif
        return cycle >= j_accept[n] + j_kill_after[n];
      end
    endcase
  endfunction

`ifdef MH_TB_INTERNAL
  // the slot's block waits in the queue of the encoder or of the selection stage while the stage
  // works on a block of another slot
  function automatic bit in_encoder_queue(input int s);
    return u_dut.u_turbo.full_r[!u_dut.u_turbo.rd_sel_r] &&
        u_dut.u_turbo.hdr_r[!u_dut.u_turbo.rd_sel_r].slot == SLOT_W'(s) &&
        u_dut.u_turbo.state_r != 0 && u_dut.u_turbo.cur_r.slot != SLOT_W'(s);
  endfunction

  function automatic bit in_selection_queue(input int s);
    return u_dut.u_select.full_r[!u_dut.u_select.rd_sel_r] &&
        u_dut.u_select.hdr_r[!u_dut.u_select.rd_sel_r].slot == SLOT_W'(s) &&
        u_dut.u_select.state_r != 0 && u_dut.u_select.cur_r.slot != SLOT_W'(s);
  endfunction

  // cycles each slot's block has waited in the encoder queue
  int encoder_wait[N_JOB_SLOTS];

  always_ff @(posedge i_clk)
    for (int s = 0; s < N_JOB_SLOTS; s++)
      encoder_wait[s] <= in_encoder_queue(s) ? encoder_wait[s] + 1 : 0;
`endif

  // a kill at a fixed delay must find the block where its group places it
  task automatic check_kill_point(input int n, input int s);
    string queue;
    if (j_queue[n] == ANYWHERE) return;
    queue = (j_queue[n] == ENCODER_QUEUE) ? "encoder" : "selection";
`ifdef MH_TB_INTERNAL
    if (j_queue[n] == ENCODER_QUEUE ? !in_encoder_queue(s) : !in_selection_queue(s))
      fail($sformatf("kill of job %0d found its block outside the %s queue", n, queue));
`endif
    $display("timed kill of job %0d (K %0d) %0d cycles after its take, meant for the %s queue", n,
             j_k_plus[n], cycle - j_accept[n], queue);
  endtask

  task automatic offer(input int n, input int s);
    job = '0;
    job.slot = SLOT_W'(s);
    job.rv = 2'(j_rv[n]);
    job.tb_size = TB_W'(j_tb[n]);
    job.seg.c = C_W'(j_c[n]);
    job.seg.c_minus = C_W'(j_c_minus[n]);
    job.seg.k_plus = K_W'(j_k_plus[n]);
    job.seg.k_minus = K_W'(j_k_minus[n]);
    job.seg.k_plus_idx = K_IDX_W'(j_k_plus_idx[n]);
    job.seg.k_minus_idx = K_IDX_W'(j_k_minus_idx[n]);
    job.seg.filler = K_W'(j_filler[n]);
    job.seg.e_small = G_W'(j_e_small[n]);
    job.seg.e_large = G_W'(j_e_large[n]);
    job.seg.n_small = C_W'(j_n_small[n]);
    job.in_addr = AXI_ADDR_W'(j_in[n]);
    job.out_addr = AXI_ADDR_W'(j_out[n]);
    job_valid = 1'b1;
  endtask

  task automatic settle();
    repeat (BUSY_SETTLE) @(posedge i_clk);
    if (busy != '0) fail($sformatf("busy %h left at the end", busy));
  endtask

  task automatic clear_job(input int n);
    j_done[n] = 0;
    j_error_cycle[n] = -1;
    j_kill_cycle[n] = -1;
    j_aw[n] = 0;
    j_b[n] = 0;
    j_ar[n] = 0;
    j_r[n] = 0;
    j_wb[n] = 0;
    j_blocks[n] = 0;
    j_max_gap[n] = 0;
  endtask

  task automatic forget(input int n);
    clear_job(n);
    for (int i = 0; i < j_exp_len[n]; i++) mem.delete(j_out[n] + i);
  endtask

  // the jobs of one phase group by group, each group from an idle unit
  task automatic run_groups(input int phase, output int count);
    int last;
    last = -1;
    count = 0;
    for (int n = 0; n < n_jobs; n++)
      if (j_phase[n] == phase && j_group[n] > last) last = j_group[n];
    for (int g = 0; g <= last; g++) begin
      todo.delete();
      for (int n = 0; n < n_jobs; n++)
        if (j_phase[n] == phase && j_group[n] == g) todo.push_back(n);
      if (todo.size() == 0) continue;
      run_jobs(cycle + WATCHDOG_CYCLES);
      if (finished < todo.size())
        fail($sformatf("%0d of %0d jobs finished in group %0d of phase %0d", finished,
                       todo.size(), g, phase));
      settle();
      count += todo.size();
    end
  endtask

  // the table with raised entries, changed while the unit is idle
  task automatic raised_phase();
    int count;
    qpp_f1 = raised_f1;
    qpp_f2 = raised_f2;
    run_groups(RAISED_TABLE, count);
    qpp_f1 = normal_f1;
    qpp_f2 = normal_f2;
    $display("raised phase: %0d jobs on the table with entries raised by multiples of K", count);
  endtask

  // every ready high and every response at a fixed latency, so two jobs alike end exactly their
  // own blocks apart
  task automatic steady_phase();
    int count;
    steady = 1'b1;
    run_groups(STEADY, count);
    steady = 1'b0;
    $display("steady phase: %0d jobs on a memory without backpressure", count);
  endtask

  // reset in mid-traffic, then the same jobs again from a job offered in the first cycle after
  task automatic reset_phase();
    int picked[$];
    for (int n = 0; n < n_jobs && picked.size() < RESET_JOBS; n++)
      if (j_phase[n] == MAIN && j_kind[n] == NORMAL && j_c[n] > 1) picked.push_back(n);
    todo = picked;
    foreach (picked[i]) forget(picked[i]);
    run_jobs(cycle + RESET_AFTER);
    // reset with write bursts in flight
    for (int t = 0; t < RESET_WAIT && aw_q.size() + b_q.size() == 0; t++) @(posedge i_clk);
    if (aw_q.size() + b_q.size() == 0) fail("no write in flight when the reset came");
    $display("reset phase: reset with %0d reads, %0d writes and %0d responses outstanding",
             ar_q.size(), aw_q.size(), b_q.size());
    @(negedge i_clk);
    i_rst_n = 1'b0;
    repeat (RESET_CYCLES) begin
      @(negedge i_clk);
      if (job_ready || ar_valid || aw_valid || w_valid || done_valid || busy != '0)
        fail("a ready, valid or busy output is high in reset");
    end
    ar_q.delete();
    aw_q.delete();
    b_q.delete();
    slot_used = '0;
    foreach (picked[i]) forget(picked[i]);
    @(negedge i_clk);
    i_rst_n = 1'b1;
    offer(picked[0], 0);
    todo = picked;
    run_jobs(cycle + WATCHDOG_CYCLES);
    if (finished < todo.size())
      fail($sformatf("%0d of %0d jobs finished after the reset", finished, todo.size()));
    settle();
    foreach (picked[i]) check_job(picked[i]);
    $display("reset phase: %0d jobs rerun after a reset in mid-traffic", picked.size());
  endtask

  always_ff @(posedge i_clk) cycle <= cycle + 1;
  initial cycle = 0;

  task automatic check_job(input int n);
    int expected;
    int bad;
    expected = (j_kind[n] == READ_ERROR) ? ST_INPUT_ERROR :
        (j_kind[n] == WRITE_ERROR) ? ST_OUTPUT_ERROR : ST_OK;
    if (j_kill_after[n] != 0) begin
      if (j_kill_cycle[n] < 0) fail($sformatf("job %0d was never killed", n));
      if (j_done[n] != 0) fail($sformatf("killed job %0d completed", n));
      return;
    end
    if (j_done[n] == 0) begin
      fail($sformatf("job %0d never completed", n));
      return;
    end
    if (j_status[n] != expected)
      fail($sformatf("job %0d status %0d, expected %0d", n, j_status[n], expected));
    if (j_kind[n] == READ_ERROR || j_kind[n] == WRITE_ERROR) begin
      if (j_error_cycle[n] < 0) fail($sformatf("job %0d: error never injected", n));
      else if (j_done_cycle[n] - j_error_cycle[n] > RECOVERY_CYCLES)
        fail($sformatf(
             "job %0d completed %0d cycles after its error", n, j_done_cycle[n] - j_error_cycle[n]
             ));
      $display("error job %0d: status %0d, %0d cycles from error response to done", n, j_status[n],
               j_done_cycle[n] - j_error_cycle[n]);
      return;
    end
    bad = 0;
    for (int i = 0; i < j_exp_len[n]; i++) begin
      if (!mem.exists(j_out[n] + i) || mem[j_out[n]+i] !== exp_bytes[j_exp_off[n]+i]) begin
        if (bad < 4)
          $display(
              "job %0d byte %0d: got %h expected %h",
              n,
              i,
              mem.exists(
                  j_out[n] + i
              ) ? mem[j_out[n]+i] : 8'hxx,
              exp_bytes[j_exp_off[n]+i]
          );
        bad++;
      end
    end
    if (bad != 0)
      fail($sformatf(
           "job %0d (tb %0d, C %0d, K+ %0d, rv %0d): %0d of %0d bytes differ",
           n,
           j_tb[n],
           j_c[n],
           j_k_plus[n],
           j_rv[n],
           bad,
           j_exp_len[n]
           ));
  endtask

  task automatic check_results();
    int perf_fail;
    for (int n = 0; n < n_jobs; n++) check_job(n);
    perf_fail = 0;
`ifdef MH_TB_INTERNAL
    for (int n = 0; n < n_jobs; n++) begin
      if (j_kind[n] == PERF) begin
        $display(
            "perf job %0d: K %0d, C %0d, E_r %0d: %0d cycles per block at most, %0d on average", n,
            j_k_plus[n], j_c[n], j_e_large[n], j_max_gap[n],
            (j_last_block[n] - j_first_block[n]) / (j_blocks[n] - 1));
        $display("PERF cycles_per_block %0d k %0d", j_max_gap[n], j_k_plus[n]);
        if (j_blocks[n] != j_c[n] || j_max_gap[n] > K_PERF) perf_fail = 1;
      end
    end
`else
    $display("PERF not measured");
`endif
    if (perf_fail)
      fail($sformatf("back-to-back K = %0d blocks over %0d cycles each", K_PERF, K_PERF));
    check_period();
  endtask

  // period, from the done of a perf job of the steady phase to the done of the next one alike,
  // over the later job's blocks. Both jobs end with the same flush, bursts and responses, so the
  // span holds exactly the later job's blocks, the step from the earlier job's last one included.
  task automatic check_period();
    int measured;
    measured = 0;
    for (int n = 1; n < n_jobs; n++) begin
      int p;
      longint span;
      longint period;
      p = n - 1;
      if (j_phase[n] != STEADY || j_kind[n] != PERF || j_phase[p] != STEADY || j_kind[p] != PERF ||
          j_group[n] != j_group[p] || j_k_plus[n] != j_k_plus[p] || j_c[n] != j_c[p] ||
          j_e_large[n] != j_e_large[p] || j_rv[n] != j_rv[p])
        continue;
      measured++;
      if (j_done[n] == 0 || j_done[p] == 0 || (j_out[n] - j_out[p]) % 4096 != 0 ||
          j_done_cycle[n] <= j_done_cycle[p]) begin
        fail($sformatf("period of jobs %0d and %0d not measured", p, n));
        continue;
      end
      span = j_done_cycle[n] - j_done_cycle[p];
      period = (span + j_c[n] - 1) / j_c[n];
      $display("period job %0d: K %0d, C %0d, E_r %0d: %0d cycles from the done of job %0d", n,
               j_k_plus[n], j_c[n], j_e_large[n], span, p);
      $display("PERF period %0d k %0d e %0d", period, j_k_plus[n], j_e_large[n]);
      if (span > longint'(PERIOD_LIMIT) * j_c[n])
        fail($sformatf("K = %0d period %0d cycles a block at E_r %0d, over %0d", j_k_plus[n],
                       period, j_e_large[n], PERIOD_LIMIT));
    end
    if (measured == 0) fail("no period measured");
  endtask

endmodule
