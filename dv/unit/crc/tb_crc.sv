module tb_crc;

  import mh_pkg::*;
  import mh_crc_pkg::*;

  localparam int MAX_JOBS = 64;
  localparam int MAX_CBS = 4;
  localparam int MAX_WORDS = K_MAX / 16;
  localparam int MAX_BYTES = 4096;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int B_LATENCY = 12;
  localparam int KILL_WORD = 10;
  localparam int KILL_INPUT = 1;
  localparam int KILL_LAST_AW = 2;
  localparam int KILL_LAST_W = 3;
  localparam int KILL_INPUT_DONE = 4;
  localparam int KILL_FIRST = 5;
  localparam int KILL_MIDDLE = 6;
  localparam int KILL_LAST_BEAT = 7;
  localparam int KILL_BEFORE_WRITE = 8;
  localparam int KILL_WITH_FIRST = 9;
  localparam int KILL_QUEUED = 10;
  // a queued job is killed this many cycles after its last beat, once its burst is queued
  localparam int QUEUED_DELAY = 6;
  // kill after the last beat while the address channel is held: one cycle after it, before the
  // last burst is offered (jobs of one block), or four, with that burst offered and not taken
  localparam int BEFORE_WRITE_DELAY = 1;
  localparam int BEFORE_WRITE_DELAY_LONG = 4;
  localparam int AW_HOLD_AFTER_KILL = 20;
  // release of a killed slot, counted from the last of its kill, last beat and last write
  // response, and from the kill alone against the recovery figure
  localparam int KILL_RELEASE_BOUND = 200;
  localparam int RECOVERY_BOUND = 4000;
  // an idle killed job holds the input until its slot has read free for this many cycles
  localparam int HOLD_QUIET = 16;
  // a burst first offered in the kill cycle was decided before the kill was seen
  localparam int KILL_AW_GRACE = 2;
  // a killed slot may still wait behind other jobs' bursts in the unit's queues
  localparam int BUSY_SETTLE = 200;
  localparam int READY_PERCENT = 70;
  localparam int VALID_PERCENT = 85;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  // cycles from a kill request of mh_crc to the kill, the shortest path through mh_ctl and a
  // longer wait behind other kills
  localparam int ERR_KILL_DELAY = 2;
  localparam int ERR_KILL_DELAY_LONG = 37;
  // a race job's held error response is released this many cycles after its last beat
  localparam int RACE_SETTLE = 40;

  logic i_clk;
  logic i_rst_n;

  logic bits_valid;
  logic bits_ready;
  cb_hdr_t bits_hdr;
  dec_bits_t bits;
  cb_result_t result;
  crc_mats_t mats_a;
  crc_mats_t mats_b;
  logic mats_valid;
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
  logic res_valid;
  job_result_t res;
  logic err_valid;
  logic [SLOT_W-1:0] err_slot;
  logic [N_JOB_SLOTS-1:0] busy;
  logic [N_JOB_SLOTS-1:0] killed;

  // jobs
  int n_jobs;
  int job_slot[MAX_JOBS];
  int job_tb[MAX_JOBS];
  longint job_addr[MAX_JOBS];
  int job_c[MAX_JOBS];
  int job_filler[MAX_JOBS];
  int job_tb_ok[MAX_JOBS];
  int job_max_iter[MAX_JOBS];
  int job_cb_ok[MAX_JOBS];
  int job_all_zero[MAX_JOBS];
  int job_error_burst[MAX_JOBS];
  int job_n_bytes[MAX_JOBS];
  int job_kill[MAX_JOBS];
  int job_idle[MAX_JOBS];
  int job_race[MAX_JOBS];
  int job_skip[MAX_JOBS];
  int race_release;
  int race_job;
  int n_results;
  logic kill_valid;
  logic [SLOT_W-1:0] kill_slot;
  logic admit_valid;
  logic [SLOT_W-1:0] admit_slot;
  int slot_job[N_JOB_SLOTS];
  int kill_q[$];
  int kill_cycle[MAX_JOBS];
  int kill_armed[MAX_JOBS];
  int kill_clear[MAX_JOBS];
  int kill_settle[MAX_JOBS];
  int kill_due[MAX_JOBS];
  int last_beat_cycle[MAX_JOBS];
  int last_b_cycle[MAX_JOBS];
  int release_cycle[MAX_JOBS];
  int coincide[MAX_JOBS];
  int beats_after_kill[MAX_JOBS];
  int queued_at_kill[MAX_JOBS];
  int hold_job;
  int hold_start;
  int hold_quiet;
  logic aw_offered;
  int last_busy_cycle[MAX_JOBS];
  int last_aw_offer[MAX_JOBS];
  int coincide_job;
  logic aw_block;
  int aw_block_end;
  int cb_k[MAX_JOBS][MAX_CBS];
  int cb_ok[MAX_JOBS][MAX_CBS];
  int cb_zero[MAX_JOBS][MAX_CBS];
  int cb_iter[MAX_JOBS][MAX_CBS];
  logic [15:0] cb_words[MAX_JOBS][MAX_CBS][MAX_WORDS];
  logic [7:0] job_bytes[MAX_JOBS][MAX_BYTES];

  // memory model
  logic [7:0] mem[longint];
  int job_outstanding[MAX_JOBS];
  int job_bursts[MAX_JOBS];
  int job_done[MAX_JOBS];
  int aw_job_q[$];
  int aw_beats_q[$];
  int b_job_q[$];
  int b_time_q[$];
  logic [1:0] b_resp_q[$];
  int w_beat;
  longint w_addr;
  longint aw_addr_q[$];
  int cycle;
  int errors;
  int results_seen;
  int expected_seen;

  mh_crc_matrix u_matrix (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_poly_a(24'h864CFB),
      .i_poly_b(24'h800063),
      .i_init_a(24'hFFFFFF),
      .i_init_b(24'hFFFFFF),
      .o_mats_a(mats_a),
      .o_mats_b(mats_b),
      .o_valid (mats_valid)
  );

  mh_crc u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_bits_valid(bits_valid),
      .o_bits_ready(bits_ready),
      .i_bits_hdr  (bits_hdr),
      .i_bits      (bits),
      .i_result    (result),
      .i_mats_a    (mats_a),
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
      .i_b_id      ('0),
      .o_res_valid (res_valid),
      .o_res       (res),
      .o_err_valid (err_valid),
      .o_err_slot  (err_slot),
      .i_kill_valid(kill_valid),
      .i_kill_slot (kill_slot),
      .i_killed    (killed),
      .o_busy      (busy)
  );

  initial i_clk = 1'b0;
  always #1 i_clk = ~i_clk;

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: cycle watchdog, %0d results", results_seen);
      $finish;
    end
  end

  task automatic read_jobs();
    int fd;
    int value;
    fd = $fopen("crc_jobs.txt", "r");
    if (fd == 0) $fatal(1, "TEST FAILED: no crc_jobs.txt");
    void'($fscanf(fd, "%d", n_jobs));
    if (n_jobs > MAX_JOBS)
      $fatal(1, "TEST FAILED: %0d jobs, the testbench holds %0d", n_jobs, MAX_JOBS);
    for (int j = 0; j < n_jobs; j++) begin
      void'($fscanf(
          fd,
          "%d %d %h %d %d %d %d %h %d %d %d %d %d %d %d",
          job_slot[j],
          job_tb[j],
          job_addr[j],
          job_c[j],
          job_filler[j],
          job_tb_ok[j],
          job_max_iter[j],
          job_cb_ok[j],
          job_all_zero[j],
          job_error_burst[j],
          job_n_bytes[j],
          job_kill[j],
          job_idle[j],
          job_race[j],
          job_skip[j]
      ));
      if (job_kill[j] == 0 && job_error_burst[j] < 0) n_results++;
      for (int r = 0; r < job_c[j]; r++) begin
        void'($fscanf(fd, "%d %d %d %d", cb_k[j][r], cb_ok[j][r], cb_zero[j][r], cb_iter[j][r]));
        for (int w = 0; w < (cb_k[j][r] + 15) / 16; w++) begin
          void'($fscanf(fd, "%h", value));
          cb_words[j][r][w] = 16'(value);
        end
      end
      for (int n = 0; n < job_n_bytes[j]; n++) begin
        void'($fscanf(fd, "%h", value));
        job_bytes[j][n] = 8'(value);
      end
    end
    $fclose(fd);
  endtask

  function automatic int job_of(input longint addr);
    for (int j = 0; j < n_jobs; j++) begin
      if (addr >= job_addr[j] && addr < job_addr[j] + longint'(job_n_bytes[j])) return j;
    end
    return -1;
  endfunction

  // code block feed
  int feed_job;
  int feed_cb;
  int feed_word;

  function automatic int middle_cb(input int j);
    return (job_c[j] > 1) ? 1 : 0;
  endfunction

  function automatic logic last_word(input int j, input int r, input int w);
    return r == job_c[j] - 1 && w == (cb_k[j][r] + 15) / 16 - 1;
  endfunction

  task automatic send_kill(input int j);
    kill_valid <= 1'b1;
    kill_slot  <= SLOT_W'(job_slot[j]);
    kill_cycle[j] = cycle;
  endtask

  always @(posedge i_clk) begin
    int   j;
    int   r;
    int   w;
    logic fresh;
    logic present;
    logic input_kill;
    if (!i_rst_n || !mats_valid) begin
      bits_valid <= 1'b0;
      feed_job <= 0;
      feed_cb <= 0;
      feed_word <= 0;
      kill_valid <= 1'b0;
      admit_valid <= 1'b0;
      hold_job = -1;
      coincide_job = -1;
    end else begin
      j = feed_job;
      r = feed_cb;
      w = feed_word;
      kill_valid  <= 1'b0;
      admit_valid <= 1'b0;
      input_kill = 1'b0;
      if (coincide_job >= 0) begin
        // the kill went out with the last beat on offer
        coincide[coincide_job] = (bits_valid && bits_ready) ? 1 : -1;
        coincide_job = -1;
      end
      if (bits_valid && bits_ready && kill_cycle[j] >= 0) beats_after_kill[j]++;
      if (bits_valid && bits_ready && job_kill[j] == KILL_INPUT && r == 1 && w == KILL_WORD) begin
        // the rest of a killed job never arrives
        send_kill(j);
        input_kill = 1'b1;
        j++;
        r = 0;
        w = 0;
        present = j < n_jobs && $urandom_range(99) < VALID_PERCENT;
      end else begin
        if (bits_valid && bits_ready) begin
          if (bits.last) begin
            w = 0;
            r++;
            if (r == job_c[j]) begin
              last_beat_cycle[j] = cycle;
              if (job_kill[j] == KILL_INPUT_DONE) kill_q.push_back(j);
              if (job_kill[j] == KILL_BEFORE_WRITE) begin
                kill_due[j] = cycle + ((job_c[j] == 1) ? BEFORE_WRITE_DELAY : BEFORE_WRITE_DELAY_LONG);
              end
              if (job_kill[j] == KILL_QUEUED) kill_due[j] = cycle + QUEUED_DELAY;
              if (job_idle[j] != 0) begin
                hold_job   = j;
                hold_start = cycle;
                hold_quiet = 0;
              end
              r = 0;
              j++;
            end
          end else begin
            w++;
          end
        end
        // a job that lost its first code block upstream starts with the second
        if (j < n_jobs && r == 0 && w == 0 && job_skip[j] != 0) r = 1;
        fresh   = !(bits_valid && !bits_ready);
        present = j < n_jobs && hold_job < 0 && (!fresh || $urandom_range(99) < VALID_PERCENT);
        // nothing follows an idle killed job until its slot is free
        if (hold_job >= 0 && fresh) begin
          if (busy[job_slot[hold_job]] || kill_cycle[hold_job] < 0) hold_quiet = 0;
          else hold_quiet++;
          if (hold_quiet == HOLD_QUIET) begin
            hold_job = -1;
          end else if (cycle - hold_start == RECOVERY_BOUND) begin
            $display("ERROR: job %0d slot %0d busy %0d cycles after its last beat, input idle",
                     hold_job, job_slot[hold_job], RECOVERY_BOUND);
            errors++;
            hold_job = -1;
          end
        end
        // A slot used before takes its next job once it reads free. The admission clears the
        // killed state a cycle ahead of the job's first beat, as mh_ctl clears it.
        if (j < n_jobs && r == job_skip[j] && w == 0 && fresh && hold_job < 0 &&
            slot_job[job_slot[j]] != j)
        begin
          if (slot_job[job_slot[j]] < 0) begin
            slot_job[job_slot[j]] = j;
          end else begin
            present = 1'b0;
            if (!busy[job_slot[j]]) begin
              admit_valid <= 1'b1;
              admit_slot  <= SLOT_W'(job_slot[j]);
              $display("job %0d admitted into slot %0d of job %0d at cycle %0d", j, job_slot[j],
                       slot_job[job_slot[j]], cycle);
              slot_job[job_slot[j]] = j;
            end
          end
        end
        // kills of jobs whose beats all arrive
        if (j < n_jobs && kill_cycle[j] < 0 && fresh) begin
          if (job_kill[j] == KILL_FIRST && r == 0 && w == 0 && present) begin
            send_kill(j);
            input_kill = 1'b1;
            present = 1'b0;
          end else if (job_kill[j] == KILL_WITH_FIRST && r == 0 && w == 0 && hold_job < 0) begin
            send_kill(j);
            input_kill = 1'b1;
            present = 1'b1;
            coincide_job = j;
          end else if (job_kill[j] == KILL_MIDDLE && r == middle_cb(
                  j
              ) && w == KILL_WORD && present) begin
            send_kill(j);
            input_kill = 1'b1;
          end else if (job_kill[j] == KILL_LAST_BEAT && last_word(j, r, w) && hold_job < 0) begin
            send_kill(j);
            input_kill = 1'b1;
            present = 1'b1;
            coincide_job = j;
          end
        end
        if (job_kill[j] == KILL_BEFORE_WRITE && last_word(j, r, w) && present) begin
          aw_block = 1'b1;
          aw_block_end = -1;
        end
        // the job before a queued kill holds its last burst at the address channel
        if (j + 1 < n_jobs && job_kill[j+1] == KILL_QUEUED && last_word(j, r, w) && present) begin
          aw_block = 1'b1;
          aw_block_end = -1;
        end
        for (int n = 0; n < n_jobs; n++) begin
          if (kill_due[n] >= 0 && cycle >= kill_due[n]) begin
            kill_q.push_back(n);
            kill_due[n] = -1;
          end
        end
        // kills from the bus side wait for a cycle free of input kills
        if (!input_kill && kill_q.size() > 0) begin
          send_kill(kill_q[0]);
          if (job_kill[kill_q[0]] == KILL_BEFORE_WRITE || job_kill[kill_q[0]] == KILL_QUEUED)
            aw_block_end = cycle + AW_HOLD_AFTER_KILL;
          void'(kill_q.pop_front());
        end
      end
      feed_job  <= j;
      feed_cb   <= r;
      feed_word <= w;
      if (present) begin
        // a job straight behind an input kill skips the admission step above
        if (slot_job[job_slot[j]] < 0) slot_job[job_slot[j]] = j;
        bits_valid <= 1'b1;
        bits_hdr <= '{
            slot: SLOT_W'(job_slot[j]),
            cb: C_W'(r),
            c: C_W'(job_c[j]),
            k: K_W'(cb_k[j][r]),
            k_idx: '0,
            filler: (r == 0) ? K_W'(job_filler[j]) : '0,
            harq_proc: '0,
            harq_mode: HM_NEW,
            tb_size: TB_W'(job_tb[j]),
            out_addr: AXI_ADDR_W'(job_addr[j]),
            last_cb: r == job_c[j] - 1
        };
        bits.bits <= cb_words[j][r][w];
        bits.last <= (w == (cb_k[j][r] + 15) / 16 - 1);
        result <= '{
            crc_ok: cb_ok[j][r][0],
            all_zero: cb_zero[j][r][0],
            iterations: 4'(cb_iter[j][r])
        };
      end else begin
        bits_valid <= 1'b0;
      end
    end
  end

  // memory: address and data
  // mh_crc may offer write data before its address is taken, so the memory takes a data beat
  // only behind an accepted address, as an interconnect that routes data in address order
  logic w_open;
  int   aw_pending;

  assign w_ready = w_open && aw_pending > 0;

  always @(posedge i_clk) begin
    if (aw_block && aw_block_end >= 0 && cycle >= aw_block_end) aw_block = 1'b0;
    if (cycle == race_release) aw_block = 1'b0;
    // a race job's address channel opens with its error response
    aw_ready <= (cycle == race_release) || (!aw_block && ($urandom_range(99) < READY_PERCENT));
    w_open   <= ($urandom_range(99) < READY_PERCENT);
  end

  // the job's last burst: its address once shown, its data once complete
  function automatic logic last_burst(input int j, input longint addr, input int beats);
    return j >= 0 && addr + longint'(32 * beats) >= job_addr[j] + longint'(job_n_bytes[j]);
  endfunction

  always @(posedge i_clk) begin
    int j;
    if (i_rst_n && aw_valid) begin
      j = job_of(longint'(aw_addr));
      if (j >= 0 && job_kill[j] == KILL_LAST_AW && kill_armed[j] == 0 && last_burst(
              j, longint'(aw_addr), int'(aw_len) + 1
          )) begin
        kill_armed[j] = 1;
        kill_q.push_back(j);
      end
    end
    if (i_rst_n && aw_valid && !aw_offered) begin
      j = job_of(longint'(aw_addr));
      if (j >= 0) last_aw_offer[j] = cycle;
      if (j >= 0 && kill_cycle[j] >= 0 && cycle >= kill_cycle[j] + KILL_AW_GRACE) begin
        $display("ERROR: job %0d offers a write burst at %h %0d cycles after its kill", j, aw_addr,
                 cycle - kill_cycle[j]);
        errors++;
      end
      if (j >= 0 && (job_kill[j] == KILL_FIRST || job_kill[j] == KILL_WITH_FIRST)) begin
        $display("ERROR: job %0d killed before its first beat offers a write burst", j);
        errors++;
      end
      if (j >= 0 && err_resp_cycle[j] >= 0 && cycle > err_resp_cycle[j]) begin
        $display("ERROR: job %0d offers a write burst at %h %0d cycles after its error response",
                 j, aw_addr, cycle - err_resp_cycle[j]);
        errors++;
      end
    end
    aw_offered = i_rst_n && aw_valid && !aw_ready;
    if (i_rst_n && aw_valid && aw_ready) begin
      j = job_of(longint'(aw_addr));
      if (j < 0) begin
        $display("ERROR: write burst at %h outside every job", aw_addr);
        errors++;
      end else begin
        job_outstanding[j]++;
      end
      if ((aw_addr & 40'hFFF) + 32 * (40'(aw_len) + 1) > 4096 || aw_len > 15 || aw_id != '0) begin
        $display("ERROR: burst at %h len %0d crosses 4 KB or is too long", aw_addr, aw_len);
        errors++;
      end
      aw_job_q.push_back(j);
      aw_beats_q.push_back(int'(aw_len) + 1);
      aw_addr_q.push_back(longint'(aw_addr));
    end
    aw_pending = aw_job_q.size();
    if (i_rst_n && w_valid && w_ready) begin
      if (aw_job_q.size() == 0 && !(aw_valid && aw_ready)) begin
        $display("ERROR: write data before its address");
        errors++;
      end else begin
        if (w_beat == 0) w_addr = aw_addr_q[0];
        for (int n = 0; n < AXI_STRB_W; n++) begin
          if (w_strb[n]) begin
            if (mem.exists(w_addr + n)) begin
              $display("ERROR: byte %h written twice", w_addr + n);
              errors++;
            end
            mem[w_addr+n] = w_data[8*n+:8];
          end
        end
        w_addr += AXI_STRB_W;
        w_beat++;
        if (w_last != (w_beat == aw_beats_q[0])) begin
          $display("ERROR: wlast %0d at beat %0d of %0d", w_last, w_beat, aw_beats_q[0]);
          errors++;
        end
        if (w_beat == aw_beats_q[0]) begin
          j = aw_job_q[0];
          if (j >= 0 && job_kill[j] == KILL_LAST_W && kill_armed[j] == 0 && last_burst(
                  j, aw_addr_q[0], aw_beats_q[0]
              )) begin
            kill_armed[j] = 1;
            kill_q.push_back(j);
          end
          b_job_q.push_back(j);
          b_time_q.push_back(cycle + B_LATENCY);
          if (j >= 0 && job_bursts[j] == job_error_burst[j]) b_resp_q.push_back(RESP_SLVERR);
          else b_resp_q.push_back(2'b00);
          if (j >= 0) job_bursts[j]++;
          // a race job's second burst waits on the address channel
          if (j >= 0 && job_race[j] != 0 && job_bursts[j] == 1) begin
            aw_block = 1'b1;
            aw_block_end = -1;
            race_job = j;
          end
          void'(aw_job_q.pop_front());
          void'(aw_beats_q.pop_front());
          void'(aw_addr_q.pop_front());
          aw_pending = aw_job_q.size();
          w_beat = 0;
        end
      end
    end
  end

  // a race job's error response waits until its last burst is queued, then goes out with the
  // address channel open and its second burst held there
  function automatic logic race_held();
    int j;
    j = b_job_q[0];
    return j >= 0 && job_race[j] != 0 && b_resp_q[0] != 2'b00 && cycle != race_release;
  endfunction

  always @(posedge i_clk) begin
    if (i_rst_n && race_job >= 0 && race_release < 0 && last_beat_cycle[race_job] >= 0 &&
        cycle >= last_beat_cycle[race_job] + RACE_SETTLE) begin
      race_release = cycle + 1;
    end
    if (i_rst_n && race_release >= 0 && cycle == race_release + 1) begin
      if (!(aw_valid && job_of(longint'(aw_addr)) == race_job && b_valid && b_resp != 2'b00)) begin
        $display("ERROR: race job %0d: no held burst with its error response", race_job);
        errors++;
      end else begin
        $display("job %0d: error response in cycle %0d with its burst at %h taken", race_job,
                 race_release, aw_addr);
      end
    end
  end

  // memory: responses in order after a latency
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid <= 1'b0;
    end else if (b_time_q.size() > 0 && b_time_q[0] <= cycle && !race_held() &&
                 (cycle == race_release || $urandom_range(99) < 80)) begin
      b_valid <= 1'b1;
      b_resp  <= b_resp_q[0];
      b_job_now <= b_job_q[0];
      if (b_job_q[0] >= 0) begin
        job_outstanding[b_job_q[0]]--;
        last_b_cycle[b_job_q[0]] = cycle;
      end
      void'(b_job_q.pop_front());
      void'(b_time_q.pop_front());
      void'(b_resp_q.pop_front());
    end else begin
      b_valid <= 1'b0;
    end
  end

  // a slot is busy while its writes are outstanding, and a killed slot clears once they answer
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      for (int j = 0; j < n_jobs; j++) begin
        if (job_outstanding[j] != 0 && !busy[job_slot[j]]) begin
          $display("ERROR: job %0d not busy with %0d writes outstanding", j, job_outstanding[j]);
          errors++;
        end
        if (kill_cycle[j] >= 0 && kill_clear[j] == 0 && job_kill[j] < KILL_FIRST) begin
          if (!busy[job_slot[j]]) begin
            kill_clear[j] = 1;
            $display("job %0d slot %0d: killed at cycle %0d, busy clear %0d cycles later", j,
                     job_slot[j], kill_cycle[j], cycle - kill_cycle[j]);
          end else if (job_outstanding[j] == 0 && cycle > kill_cycle[j] + 1 && !(aw_valid && job_of(
                  longint'(aw_addr)
              ) == j)) begin
            kill_settle[j]++;
            if (kill_settle[j] == BUSY_SETTLE) begin
              $display("ERROR: job %0d busy %0d cycles after its last write answered", j,
                       BUSY_SETTLE);
              errors++;
            end
          end else begin
            kill_settle[j] = 0;
          end
        end
      end
    end
  end

  // kill requests: one for each job with an error response, in the cycle after that response,
  // answered by a kill as mh_ctl would
  always @(posedge i_clk) begin
    int j;
    if (i_rst_n && b_valid && b_resp != 2'b00 && b_job_now >= 0) begin
      if (err_resp_cycle[b_job_now] < 0) begin
        err_resp_cycle[b_job_now] = cycle;
        bursts_at_error[b_job_now] = job_bursts[b_job_now];
      end
    end
    if (i_rst_n && err_valid) begin
      j = -1;
      j = slot_job[err_slot];
      if (j < 0 || job_error_burst[j] < 0 || err_resp_cycle[j] < 0) begin
        $display("ERROR: kill request for slot %0d, which had no error response", err_slot);
        errors++;
      end else begin
        err_requests[j]++;
        if (err_requests[j] > 1) begin
          $display("ERROR: job %0d kill request %0d", j, err_requests[j]);
          errors++;
        end else begin
          err_request_cycle[j] = cycle;
          if (cycle != err_resp_cycle[j] + 1) begin
            $display("ERROR: job %0d kill request %0d cycles after its error response", j,
                     cycle - err_resp_cycle[j]);
            errors++;
          end
          kill_due[j] = cycle + ((j % 2 == 0) ? ERR_KILL_DELAY : ERR_KILL_DELAY_LONG);
        end
      end
    end
  end

  // killed state of mh_ctl: set from the cycle after the kill, cleared by the next admission
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      killed <= '0;
    end else begin
      if (admit_valid) killed[admit_slot] <= 1'b0;
      if (kill_valid) killed[kill_slot] <= 1'b1;
    end
  end

  // the last cycle in which each killed slot read busy, and no busy bit set again once it has
  // read free after the kill
  int busy_freed[MAX_JOBS];
  int err_resp_cycle[MAX_JOBS];
  int err_request_cycle[MAX_JOBS];
  int err_requests[MAX_JOBS];
  int bursts_at_error[MAX_JOBS];
  int b_job_now;

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      for (int j = 0; j < n_jobs; j++) begin
        if (kill_cycle[j] >= 0 && cycle > kill_cycle[j] + 1 && slot_job[job_slot[j]] == j) begin
          if (!busy[job_slot[j]]) begin
            busy_freed[j] = 1;
          end else if (busy_freed[j] == 1) begin
            $display("ERROR: job %0d slot %0d busy again after its kill", j, job_slot[j]);
            busy_freed[j] = 2;
            errors++;
          end
        end
      end
    end
  end

  // a beat of a killed slot is taken at once and discarded
  int killed_beats_held = 0;

  always @(posedge i_clk) begin
    if (i_rst_n && bits_valid && !bits_ready && (killed[bits_hdr.slot] ||
        kill_valid && kill_slot == bits_hdr.slot)) begin
      if (killed_beats_held < 5) begin
        $display("ERROR: beat of killed slot %0d not taken", bits_hdr.slot);
      end
      killed_beats_held++;
      errors++;
    end
  end

  // the last cycle in which each killed slot read busy
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      for (int j = 0; j < n_jobs; j++) begin
        if ((job_kill[j] != 0 || job_error_burst[j] >= 0) && busy[job_slot[j]] &&
            slot_job[job_slot[j]] == j)
          last_busy_cycle[j] = cycle;
      end
    end
  end

  // a killed job whose beats all arrive: its slot reads free within KILL_RELEASE_BOUND of the
  // last of the kill, its last beat and its last write response, and within RECOVERY_BOUND of
  // the kill
  task automatic check_release(input int j);
    int from;
    int bytes;
    string order;
    string after;
    from = kill_cycle[j];
    if (last_beat_cycle[j] > from) from = last_beat_cycle[j];
    if (last_b_cycle[j] > from) from = last_b_cycle[j];
    release_cycle[j] = last_busy_cycle[j] + 1;
    if (release_cycle[j] < from) release_cycle[j] = from;
    bytes = 0;
    for (int n = 0; n < job_n_bytes[j]; n++) if (mem.exists(job_addr[j] + n)) bytes++;
    case (job_kill[j])
      KILL_FIRST: order = "kill before the first beat";
      KILL_WITH_FIRST:
      order = (coincide[j] > 0) ? "kill with the first beat" :
          "kill with the first beat on offer, beat taken later";
      KILL_MIDDLE: order = "kill in the middle of a block";
      KILL_LAST_BEAT:
      order = (coincide[j] > 0) ? "kill with the last beat" :
          "kill with the last beat on offer, beat taken later";
      KILL_QUEUED: order = "kill after the last beat, burst queued behind a held one";
      default: order = "kill after the last beat, writes held";
    endcase
    after = ", next job behind";
    if (job_idle[j] != 0) after = ", then idle";
    $display("job %0d slot %0d %s%s: kill %0d, last beat %0d, last response %0d", j, job_slot[j],
             order, after, kill_cycle[j], last_beat_cycle[j], last_b_cycle[j]);
    $display(
        "job %0d: %0d beats after the kill, %0d bytes written, free %0d cycles after the last event and %0d after the kill",
        j, beats_after_kill[j], bytes, release_cycle[j] - from, release_cycle[j] - kill_cycle[j]);
    if (kill_cycle[j] < 0 || last_beat_cycle[j] < 0) begin
      $display("ERROR: job %0d never reached its kill order", j);
      errors++;
    end
    if ((job_kill[j] == KILL_LAST_BEAT || job_kill[j] == KILL_WITH_FIRST) && coincide[j] <= 0) begin
      $display("ERROR: job %0d last beat not taken in the kill cycle", j);
      errors++;
    end
    if (job_kill[j] == KILL_BEFORE_WRITE) begin
      if (last_aw_offer[j] > last_beat_cycle[j]) begin
        $display("job %0d: last write burst offered in cycle %0d, kill seen in cycle %0d", j,
                 last_aw_offer[j], kill_cycle[j] + 1);
      end else begin
        $display("job %0d: no write burst offered between the last beat and the kill", j);
      end
    end
    if (job_kill[j] == KILL_QUEUED && (queued_at_kill[j] == 0 || bytes != 0 || job_bursts[j] != 0))
    begin
      $display(
          "ERROR: job %0d queued: %0d bursts queued at the kill, %0d bursts and %0d bytes written",
          j, queued_at_kill[j], job_bursts[j], bytes);
      errors++;
    end
    if ((job_kill[j] == KILL_FIRST || job_kill[j] == KILL_WITH_FIRST) &&
        (beats_after_kill[j] == 0 || bytes != 0)) begin
      $display("ERROR: job %0d killed first: %0d beats after the kill, %0d bytes written", j,
               beats_after_kill[j], bytes);
      errors++;
    end
    if (release_cycle[j] - from > KILL_RELEASE_BOUND ||
        release_cycle[j] - kill_cycle[j] > RECOVERY_BOUND) begin
      $display("ERROR: job %0d slot %0d free %0d cycles after its last event (bound %0d)", j,
               job_slot[j], release_cycle[j] - from, KILL_RELEASE_BOUND);
      errors++;
    end
  endtask

  // bursts of the slot waiting in the unit's burst queue as its kill is sampled
  always @(negedge i_clk) begin
    if (i_rst_n && kill_valid) begin
      for (int j = 0; j < n_jobs; j++) begin
        if (job_kill[j] == KILL_QUEUED && job_slot[j] == int'(kill_slot)) begin
          for (int n = 0; n < $size(u_dut.desc_valid_r); n++)
          if (u_dut.desc_valid_r[n] && u_dut.desc_r[n].slot == kill_slot) queued_at_kill[j]++;
        end
      end
    end
  end

  // a job with an error response: one kill request, no result and no burst offered after the
  // error (checked as offered), and its slot free once the writes issued before it have answered
  task automatic check_error(input int j);
    int bytes;
    bytes = 0;
    for (int n = 0; n < job_n_bytes[j]; n++) if (mem.exists(job_addr[j] + n)) bytes++;
    $display("job %0d slot %0d C %0d: error on burst %0d answered at %0d, request %0d, kill %0d",
             j, job_slot[j], job_c[j], job_error_burst[j], err_resp_cycle[j],
             err_request_cycle[j], kill_cycle[j]);
    $display(
        "job %0d: %0d bursts written by the error, %0d in all, %0d of %0d bytes, slot free %0d cycles after the error",
        j, bursts_at_error[j], job_bursts[j], bytes, job_n_bytes[j],
        last_busy_cycle[j] + 1 - err_resp_cycle[j]);
    if (err_requests[j] != 1 || kill_cycle[j] < 0 || kill_clear[j] == 0 || job_done[j] != 0) begin
      $display("ERROR: job %0d %0d kill requests, kill %0d, busy cleared %0d, result %0d", j,
               err_requests[j], kill_cycle[j], kill_clear[j], job_done[j]);
      errors++;
    end
    if (job_error_burst[j] + 1 < (job_n_bytes[j] + 511) / 512 && bytes == job_n_bytes[j]) begin
      $display("ERROR: job %0d wrote every byte after an error on burst %0d", j,
               job_error_burst[j]);
      errors++;
    end
  endtask

  // job results
  always @(posedge i_clk) begin
    int j;
    if (i_rst_n && res_valid) begin
      j = -1;
      j = slot_job[res.slot];
      results_seen++;
      if (j < 0 || job_done[j] != 0 || job_kill[j] != 0 || job_error_burst[j] >= 0) begin
        $display("ERROR: unexpected result for slot %0d", res.slot);
        errors++;
      end else begin
        job_done[j] = 1;
        expected_seen++;
        // a response still in the memory's queue counts as outstanding
        if (job_outstanding[j] != 0 || job_bursts[j] == 0) begin
          $display("ERROR: job %0d result with %0d writes outstanding", j, job_outstanding[j]);
          errors++;
        end
        if (res.tb_crc_ok != job_tb_ok[j][0] || res.cb_crc_ok != 32'(job_cb_ok[j]) ||
            res.max_iterations != 8'(job_max_iter[j]) || res.all_zero != job_all_zero[j][0]) begin
          $display("ERROR: job %0d result tb %0d cb %h iter %0d zero %0d", j, res.tb_crc_ok,
                   res.cb_crc_ok, res.max_iterations, res.all_zero);
          errors++;
        end
        $display("job %0d slot %0d: C %0d F %0d bytes %0d tb_crc_ok %0d cb_crc_ok %h bursts %0d",
                 j, res.slot, job_c[j], job_filler[j], job_n_bytes[j], res.tb_crc_ok,
                 res.cb_crc_ok, job_bursts[j]);
      end
    end
  end

  initial begin
    int written;
    errors = 0;
    cycle = 0;
    results_seen = 0;
    expected_seen = 0;
    w_beat = 0;
    n_jobs = 0;
    n_results = 0;
    for (int j = 0; j < MAX_JOBS; j++) begin
      job_outstanding[j] = 0;
      job_bursts[j] = 0;
      job_done[j] = 0;
      kill_cycle[j] = -1;
      kill_armed[j] = 0;
      kill_clear[j] = 0;
      kill_settle[j] = 0;
      kill_due[j] = -1;
      last_beat_cycle[j] = -1;
      last_b_cycle[j] = -1;
      last_busy_cycle[j] = -1;
      last_aw_offer[j] = -1;
      coincide[j] = 0;
      beats_after_kill[j] = 0;
      queued_at_kill[j] = 0;
      busy_freed[j] = 0;
      err_resp_cycle[j] = -1;
      err_request_cycle[j] = -1;
      err_requests[j] = 0;
      bursts_at_error[j] = 0;
    end
    b_job_now = -1;
    for (int s = 0; s < N_JOB_SLOTS; s++) slot_job[s] = -1;
    race_release = -1;
    race_job = -1;
    aw_block = 1'b0;
    aw_block_end = -1;
    aw_offered = 1'b0;
    aw_pending = 0;
    read_jobs();
    i_rst_n = 1'b0;
    repeat (5) @(posedge i_clk);
    i_rst_n <= 1'b1;
    // every expected result, and every job fed
    wait (expected_seen == n_results && feed_job == n_jobs);
    // and the kill of every job with an error response
    for (int j = 0; j < n_jobs; j++) begin
      while (job_error_burst[j] >= 0 && kill_clear[j] == 0) @(posedge i_clk);
    end
    repeat (50) @(posedge i_clk);
    // every output byte, and nothing else
    written = 0;
    for (int j = 0; j < n_jobs; j++) begin
      // a killed job may leave a prefix of its bytes
      for (int n = 0; n < job_n_bytes[j]; n++) begin
        if ((job_kill[j] != 0 || job_error_burst[j] >= 0) && !mem.exists(job_addr[j] + n)) continue;
        if (!mem.exists(job_addr[j] + n) || mem[job_addr[j]+n] != job_bytes[j][n]) begin
          if (errors < 20) $display("ERROR: job %0d byte %0d wrong", j, n);
          errors++;
        end
        written++;
      end
    end
    if (mem.size() != written) begin
      $display("ERROR: %0d bytes written, %0d expected", mem.size(), written);
      errors++;
    end
    if (busy != '0) begin
      $display("ERROR: busy %h after the last result", busy);
      errors++;
    end
    for (int j = 0; j < n_jobs; j++) if (job_kill[j] >= KILL_FIRST) check_release(j);
    for (int j = 0; j < n_jobs; j++) if (job_error_burst[j] >= 0) check_error(j);
    for (int j = 0; j < n_jobs; j++) begin
      if (job_kill[j] != 0 && job_kill[j] < KILL_FIRST && (kill_cycle[j] < 0 || kill_clear[j] == 0)) begin
        $display("ERROR: job %0d kill issued %0d, busy cleared %0d", j, kill_cycle[j] >= 0,
                 kill_clear[j]);
        errors++;
      end
    end
    $display("%0d jobs, %0d results, %0d bytes, %0d errors", n_jobs, results_seen, written, errors);
    if (errors == 0 && n_jobs > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
