module tb_harq;
  import mh_pkg::*;

  localparam int WATCHDOG = 2_000_000;
  localparam int R_LATENCY = 90;
  localparam int B_LATENCY = 30;
  localparam logic [AXI_ADDR_W-1:0] HARQ_BASE = 40'h01_0000_0000;
  localparam logic [23:0] HARQ_STRIDE = 24'(4 * CB_BYTES);
  localparam logic [31:0] HARQ_SIZE = 32'(N_PROCESSES) * 32'(HARQ_STRIDE);

  `include "mh_tb_random.svh"

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;
  always #1 i_clk = ~i_clk;

  // one generator each for the read channel, the write channels, the decoder ready and the blocks
  random_source read_random;
  random_source write_random;
  random_source decoder_random;
  random_source block_random;
  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    read_random = new(seed, 1);
    write_random = new(seed, 2);
    decoder_random = new(seed, 3);
    block_random = new(seed, 4);
  end

  // dut ports
  logic stg_valid;
  logic stg_ready;
  cb_hdr_t stg_hdr;
  stage_beat_t stg;
  logic dec_valid;
  logic dec_ready;
  cb_hdr_t dec_hdr;
  dec_beat_t dec;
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
  logic acq_valid;
  logic acq_ready;
  harq_acq_t acq;
  logic acq_rsp_valid;
  harq_acq_rsp_t acq_rsp;
  logic rel_valid;
  logic rel_ready;
  harq_rel_t rel;
  logic flags_valid;
  harq_flags_t flags;
  logic [N_JOB_SLOTS-1:0] combined;
  bit exp_combined[N_JOB_SLOTS];
  logic cmd_valid;
  logic [PROC_W-1:0] cmd_proc;
  proc_cmd_e cmd_op;
  logic cmd_done;
  proc_entry_t cmd_entry;
  logic init_done;
  logic admit_valid;
  logic [SLOT_W-1:0] admit_slot;
  logic dec_restart;
  logic stg_rerun;
  logic kill_valid;
  logic [SLOT_W-1:0] kill_slot;
  logic [N_JOB_SLOTS-1:0] busy;

  mh_harq u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_stg_valid    (stg_valid),
      .o_stg_ready    (stg_ready),
      .i_stg_hdr      (stg_hdr),
      .i_stg          (stg),
      .o_dec_valid    (dec_valid),
      .i_dec_ready    (dec_ready),
      .o_dec_hdr      (dec_hdr),
      .o_dec          (dec),
      .o_dec_restart  (dec_restart),
      .o_stg_rerun    (stg_rerun),
      .o_ar_valid     (ar_valid),
      .i_ar_ready     (ar_ready),
      .o_ar_addr      (ar_addr),
      .o_ar_len       (ar_len),
      .o_ar_id        (ar_id),
      .i_r_valid      (r_valid),
      .i_r_data       (r_data),
      .i_r_resp       (r_resp),
      .i_r_last       (r_last),
      .i_r_id         ('0),
      .o_aw_valid     (aw_valid),
      .i_aw_ready     (aw_ready),
      .o_aw_addr      (aw_addr),
      .o_aw_len       (aw_len),
      .o_aw_id        (aw_id),
      .o_w_valid      (w_valid),
      .i_w_ready      (w_ready),
      .o_w_data       (w_data),
      .o_w_strb       (w_strb),
      .o_w_last       (w_last),
      .i_b_valid      (b_valid),
      .i_b_resp       (b_resp),
      .i_b_id         ('0),
      .i_harq_base    (HARQ_BASE),
      .i_harq_stride  (HARQ_STRIDE),
      .i_harq_size    (HARQ_SIZE),
      .i_acq_valid    (acq_valid),
      .o_acq_ready    (acq_ready),
      .i_acq          (acq),
      .o_acq_rsp_valid(acq_rsp_valid),
      .o_acq_rsp      (acq_rsp),
      .i_rel_valid    (rel_valid),
      .o_rel_ready    (rel_ready),
      .i_rel          (rel),
      .o_flags_valid  (flags_valid),
      .o_flags        (flags),
      .o_combined     (combined),
      .i_cmd_valid    (cmd_valid),
      .i_cmd_proc     (cmd_proc),
      .i_cmd_op       (cmd_op),
      .o_cmd_done     (cmd_done),
      .o_cmd_entry    (cmd_entry),
      .o_init_done    (init_done),
      .i_admit_valid  (admit_valid),
      .i_admit_slot   (admit_slot),
      .i_kill_valid   (kill_valid),
      .i_kill_slot    (kill_slot),
      .o_busy         (busy)
  );

  int cycle = 0;
  int n_errors = 0;
  int n_checks = 0;

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  task automatic check(input bit ok, input string msg);
    n_checks++;
    if (!ok) begin
      n_errors++;
      if (n_errors < 30) $display("error at cycle %0d: %s", cycle, msg);
    end
  endtask

  // behavioral memory, one entry per 32-byte beat
  logic [AXI_DATA_W-1:0] mem[longint];
  logic [AXI_DATA_W-1:0] ref_mem[longint];
  bit r_error_beat[longint];
  bit b_error_burst[longint];
  int n_ar = 0;
  int n_aw = 0;
  int max_outstanding = 0;
  bit ar_stall = 1'b0;
  longint counted_first = 0;
  longint counted_end = 0;
  int n_ar_counted = 0;

  function automatic logic [AXI_DATA_W-1:0] mem_read(input longint beat);
    if (mem.exists(beat)) return mem[beat];
    return '0;
  endfunction

  // read channel: fixed latency, responses in order, r never stalled by the requester
  typedef struct {
    longint beat;
    int len;
    int due;
  } rd_req_t;
  rd_req_t rd_q[$];
  int outstanding = 0;
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_ready <= 1'b0;
      r_valid  <= 1'b0;
      rd_q.delete();
      outstanding = 0;
    end else begin
      ar_ready <= read_random.range(0, 3) != 0 && !ar_stall;
      if (ar_valid && ar_ready) begin
        rd_q.push_back('{beat: longint'(ar_addr >> 5), len: int'(ar_len) + 1,
                       due: cycle + R_LATENCY});
        n_ar++;
        if (ar_addr >> 5 >= counted_first && ar_addr >> 5 < counted_end) n_ar_counted++;
        outstanding++;
        if (outstanding > max_outstanding) max_outstanding = outstanding;
        check(
            int'(ar_len) < 16 && ar_addr[11:0] + 12'(32 * (int'(ar_len) + 1) - 1) >= ar_addr[11:0],
            "read burst too long or crosses 4 KB");
      end
      r_valid <= 1'b0;
      if (rd_q.size() != 0 && rd_q[0].due <= cycle) begin
        r_valid <= 1'b1;
        r_data  <= mem_read(rd_q[0].beat);
        r_resp  <= r_error_beat.exists(rd_q[0].beat) ? 2'b10 : 2'b00;
        r_last  <= rd_q[0].len == 1;
        rd_q[0].beat++;
        rd_q[0].len--;
        if (rd_q[0].len == 0) begin
          void'(rd_q.pop_front());
          outstanding--;
        end
      end
    end
  end

  // write channels
  typedef struct {
    longint beat;
    int len;
  } wr_req_t;
  wr_req_t aw_q[$];
  int b_due[$];
  bit b_err[$];
  longint w_beat;
  int w_count = 0;
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_ready <= 1'b0;
      w_ready  <= 1'b0;
      b_valid  <= 1'b0;
      aw_q.delete();
      b_due.delete();
      b_err.delete();
      w_count = 0;
    end else begin
      aw_ready <= write_random.range(0, 2) != 0;
      w_ready  <= write_random.range(0, 3) != 0;
      if (aw_valid && aw_ready) begin
        aw_q.push_back('{beat: longint'(aw_addr >> 5), len: int'(aw_len) + 1});
        n_aw++;
        check(
            int'(aw_len) < 16 && aw_addr[11:0] + 12'(32 * (int'(aw_len) + 1) - 1) >= aw_addr[11:0],
            "write burst too long or crosses 4 KB");
      end
      if (w_valid && w_ready) begin
        check(aw_q.size() != 0, "w beat before its aw");
        if (aw_q.size() != 0) begin
          mem[aw_q[0].beat+w_count] = w_data;
          check(w_strb == '1, "partial strobe");
          check(w_last == (w_count + 1 == aw_q[0].len), "wlast misplaced");
          w_count++;
          if (w_count == aw_q[0].len) begin
            b_due.push_back(cycle + B_LATENCY);
            b_err.push_back(b_error_burst.exists(aw_q[0].beat));
            void'(aw_q.pop_front());
            w_count = 0;
          end
        end
      end
      b_valid <= 1'b0;
      if (b_due.size() != 0 && b_due[0] <= cycle) begin
        b_valid <= 1'b1;
        b_resp  <= b_err[0] ? 2'b10 : 2'b00;
        void'(b_due.pop_front());
        void'(b_err.pop_front());
      end
    end
  end

  always @(posedge i_clk) dec_ready <= decoder_random.range(0, 4) != 0;

  // expected decoder stream; a restart goes back to the start of the block
  int exp_vals[$];
  int exp_hdr_q[$];
  int exp_start_q[$];
  int mon_pos = 0;
  int dec_beats = 0;
  int n_restarts = 0;
  int n_reruns = 0;
  int pass_mismatches = 0;
  string pass_first_msg;
  bit slot_killed[N_JOB_SLOTS];
  always @(posedge i_clk) begin
    if (i_rst_n && dec_restart && !slot_killed[dec_hdr.slot]) begin
      n_restarts++;
      check(exp_hdr_q.size() != 0 && int'({dec_hdr.slot, dec_hdr.cb}) == exp_hdr_q[0],
            "restart header");
      if (exp_start_q.size() != 0) mon_pos = exp_start_q[0];
      // what the abandoned pass delivered is void
      pass_mismatches = 0;
    end else if (i_rst_n && dec_valid && dec_ready && !slot_killed[dec_hdr.slot]) begin
      dec_beats++;
      if (exp_hdr_q.size() == 0) begin
        check(0, "unexpected decoder beat");
      end else begin
        check(int'({dec_hdr.slot, dec_hdr.cb}) == exp_hdr_q[0], "decoder header");
        for (int s = 0; s < 4; s++) begin
          for (int p = 0; p < 3; p++) begin
            if (int'($signed(dec.llr[s][p])) != exp_vals[mon_pos]) begin
              if (pass_mismatches == 0)
                pass_first_msg = $sformatf(
                    "decoder value %0d expected %0d at step %0d",
                    int'($signed(
                        dec.llr[s][p]
                    )),
                    exp_vals[mon_pos],
                    (mon_pos - exp_start_q[0]) / 3
                );
              pass_mismatches++;
            end
            mon_pos++;
          end
        end
        if (dec.last) begin
          check(pass_mismatches == 0, $sformatf(
                "block slot %0d cb %0d: %0d mismatches, first %s",
                dec_hdr.slot,
                dec_hdr.cb,
                pass_mismatches,
                pass_first_msg
                ));
          pass_mismatches = 0;
          void'(exp_hdr_q.pop_front());
          void'(exp_start_q.pop_front());
        end
      end
    end
  end

  function automatic int saturate(input int x);
    if (x > 31) return 31;
    if (x < -31) return -31;
    return x;
  endfunction

  function automatic longint block_beat(input int proc, input int cb);
    return longint'((HARQ_BASE + 40'(proc) * 40'(HARQ_STRIDE) + 40'(cb) * 40'(CB_BYTES)) >> 5);
  endfunction

  function automatic int stored_value(input longint base, input int t, input int p);
    logic [AXI_DATA_W-1:0] b;
    b = ref_mem.exists(base + t / 14) ? ref_mem[base+t/14] : '0;
    return int'($signed(b[18*(t%14)+6*p+:6]));
  endfunction

  // sends one code block and records what the decoder and the memory must see;
  // combine=1 uses the stored values
  task automatic send_block(input int slot, input int proc, input int cb, input int c, input int k,
                            input harq_mode_e mode, input bit combine, input bit write_back,
                            input int kill_after);
    int sums[][3];
    int comb[][3];
    longint base;
    int nb;
    cb_hdr_t h;
    stage_beat_t beat;
    int b;
    logic [3:0][2:0][STAGE_W-1:0] beat_sums;
    logic [AXI_DATA_W-1:0] packed_beat;
    sums = new[k + 4];
    comb = new[k + 4];
    base = block_beat(proc, cb);
    nb   = (k + 4 + 13) / 14;
    for (int t = 0; t < k + 4; t++) begin
      for (int p = 0; p < 3; p++) begin
        sums[t][p] = block_random.range(0, 3) == 0 ? block_random.range(-900, 900) :
            block_random.range(-30, 30);
        comb[t][p] = saturate(sums[t][p] + (combine ? stored_value(base, t, p) : 0));
      end
    end
    // a block that will be killed is not checked at the decoder
    if (kill_after >= 0) slot_killed[slot] = 1'b1;
    if (combine && kill_after < 0) exp_combined[slot] = 1'b1;
    if (kill_after < 0) begin
      exp_hdr_q.push_back(int'({6'(slot), 6'(cb)}));
      exp_start_q.push_back(exp_vals.size());
      for (int t = 0; t < k + 4; t++) for (int p = 0; p < 3; p++) exp_vals.push_back(comb[t][p]);
      if (write_back) begin
        for (int n = 0; n < nb; n++) begin
          packed_beat = '0;
          for (int j = 0; j < 14; j++) begin
            if (14 * n + j < k + 4)
              for (int p = 0; p < 3; p++) packed_beat[18*j+6*p+:6] = 6'(comb[14*n+j][p]);
          end
          ref_mem[base+n] = packed_beat;
        end
      end
    end
    h = '0;
    h.slot = SLOT_W'(slot);
    h.cb = C_W'(cb);
    h.c = C_W'(c);
    h.k = K_W'(k);
    h.harq_proc = PROC_W'(proc);
    h.harq_mode = mode;
    h.last_cb = cb == c - 1;
    b = 0;
    while (b < (k + 4) / 4) begin
      if (kill_after >= 0 && b == kill_after) begin
        stg_valid  <= 1'b0;
        kill_valid <= 1'b1;
        kill_slot  <= SLOT_W'(slot);
        @(posedge i_clk);
        kill_valid <= 1'b0;
        return;
      end
      for (int s = 0; s < 4; s++)
      for (int p = 0; p < 3; p++) beat_sums[s][p] = STAGE_W'(sums[4*b+s][p]);
      beat = {beat_sums, b == (k + 4) / 4 - 1};
      stg_valid <= 1'b1;
      stg_hdr <= h;
      stg <= beat;
      @(posedge i_clk);
      if (stg_rerun) begin
        // the pass runs again from the first beat, as mh_rrec does
        b = 0;
        n_reruns++;
      end else if (stg_ready) begin
        b++;
      end
    end
    stg_valid <= 1'b0;
  endtask

  // A block of a killed slot, as a late hand-over from mh_rrec would give it: every beat is
  // taken, and nothing reaches the decoder or the memory.
  int late_dec_beats = 0;
  int fetch_waits = 0;
  int late_slot = -1;

`ifdef MH_TB_INTERNAL
  logic fetch_busy;

  assign fetch_busy = u_dut.u_comb.i_fetch_busy;
`else
  // A netlist has no fetch engine to read, so a retransmission counts as waiting while the
  // first beat of its block is offered and not taken.
  int wait_slot = -1;

  initial $display("netlist build: the fetch engine and block state checks are left out");

  always @(negedge i_clk) begin
    if (i_rst_n && stg_valid && !stg_ready && stg_hdr.harq_mode == HM_RETX &&
        stg_hdr.slot == SLOT_W'(wait_slot))
      fetch_waits++;
  end
`endif

  // registers of the unit, read at the falling edge where they are stable
  always @(negedge i_clk) begin
    if (i_rst_n && dec_valid && late_slot >= 0 && dec_hdr.slot == SLOT_W'(late_slot))
      late_dec_beats++;
`ifdef MH_TB_INTERNAL
    if (i_rst_n && u_dut.u_comb.bk_r == u_dut.u_comb.BK_WAIT_FETCH && fetch_busy) fetch_waits++;
`endif
  end

  // a read request offered and not taken stays offered with its address and length
  logic ar_offered_q = 1'b0;
  logic [AXI_ADDR_W-1:0] ar_addr_q;
  logic [7:0] ar_len_q;
  int aborts_while_offered = 0;

  always @(negedge i_clk) begin
    if (!i_rst_n) begin
      ar_offered_q <= 1'b0;
    end else begin
      if (ar_offered_q) begin
        check(ar_valid && ar_addr == ar_addr_q && ar_len == ar_len_q, $sformatf(
              "read request at %0h withdrawn or changed before it was taken", ar_addr_q));
`ifdef MH_TB_INTERNAL
        if (u_dut.u_comb.o_fetch_abort) aborts_while_offered++;
`endif
      end
      ar_offered_q <= ar_valid && !ar_ready;
      ar_addr_q <= ar_addr;
      ar_len_q <= ar_len;
    end
  end

  task automatic send_late_block(input int slot, input int proc, input int k);
    cb_hdr_t h;
    int n_ar_before;
    int n_aw_before;
    int beats;
    int taken;
    logic [3:0][2:0][STAGE_W-1:0] sums;
    // the beat that the killed block offered in the kill cycle is not part of the late block
    @(posedge i_clk);
    late_slot = slot;
    n_ar_before = n_ar;
    n_aw_before = n_aw;
    h = '0;
    h.slot = SLOT_W'(slot);
    h.c = C_W'(1);
    h.k = K_W'(k);
    h.harq_proc = PROC_W'(proc);
    h.harq_mode = HM_RETX;
    h.last_cb = 1'b1;
    beats = (k + 4) / 4;
    taken = 0;
    while (taken < beats) begin
      for (int j = 0; j < 4; j++) for (int p = 0; p < 3; p++) sums[j][p] = STAGE_W'($urandom());
      stg_valid <= 1'b1;
      stg_hdr <= h;
      stg <= {sums, taken == beats - 1};
      @(posedge i_clk);
      while (!stg_ready) @(posedge i_clk);
      taken++;
    end
    stg_valid <= 1'b0;
    @(posedge i_clk);
    check(n_aw == n_aw_before, "write burst for a late block of a killed slot");
    check(n_ar == n_ar_before, "read burst for a late block of a killed slot");
  endtask

  // a job taking its slot, as mh_ctl admits it
  task automatic admit(input int slot);
    admit_valid <= 1'b1;
    admit_slot  <= SLOT_W'(slot);
    @(posedge i_clk);
    admit_valid <= 1'b0;
  endtask

  // a granted acquire is followed by the admission of its job into the slot
  task automatic acquire(input int slot, input int proc, input bit ndi, input int tb,
                         input acq_result_e exp_result, input harq_mode_e exp_mode,
                         input bit exp_nsd);
    slot_killed[slot] = 1'b0;
    acq_valid <= 1'b1;
    acq <= '{slot: SLOT_W'(slot), harq_proc: PROC_W'(proc), ndi: ndi, tb_size: TB_W'(tb)};
    @(posedge i_clk);
    while (!acq_ready) @(posedge i_clk);
    acq_valid <= 1'b0;
    while (!acq_rsp_valid) @(posedge i_clk);
    check(acq_rsp.result == exp_result && acq_rsp.slot == SLOT_W'(slot), $sformatf(
          "acquire proc %0d: result %0d expected %0d", proc, acq_rsp.result, exp_result));
    if (exp_result == ACQ_GRANTED)
      check(acq_rsp.mode == exp_mode && acq_rsp.no_stored_data == exp_nsd, $sformatf(
            "acquire proc %0d: mode %0d nsd %0d, expected %0d %0d",
            proc,
            acq_rsp.mode,
            acq_rsp.no_stored_data,
            exp_mode,
            exp_nsd
            ));
    if (acq_rsp.result == ACQ_GRANTED) admit(slot);
  endtask

  // error flags are reported as they happen, no later than the cycle the
  // slot's busy bit drops, so they are collected per slot and checked at release
  bit flag_fetch_seen[N_JOB_SLOTS];
  bit flag_write_seen[N_JOB_SLOTS];
  logic [N_JOB_SLOTS-1:0] busy_q;

  always @(posedge i_clk) begin
    busy_q <= busy;
    if (flags_valid) begin
      check(busy_q[flags.slot] === 1'b1, $sformatf("flags of slot %0d after its busy bit dropped",
                                                   flags.slot));
      if (flags.fetch_error) flag_fetch_seen[flags.slot] = 1'b1;
      if (flags.write_error) flag_write_seen[flags.slot] = 1'b1;
    end
  end

  task automatic release_proc(input int slot, input int proc, input bit invalidate,
                              input bit exp_fetch_error, input bit exp_write_error);
    while (busy[slot]) @(posedge i_clk);
    @(posedge i_clk);
    check(flag_fetch_seen[slot] == exp_fetch_error && flag_write_seen[slot] == exp_write_error,
          $sformatf("flags of slot %0d", slot));
    check(combined[slot] === exp_combined[slot], $sformatf(
          "combined bit of slot %0d is %0b, expected %0b", slot, combined[slot], exp_combined[slot]));
    exp_combined[slot] = 1'b0;
    flag_fetch_seen[slot] = 1'b0;
    flag_write_seen[slot] = 1'b0;
    rel_valid <= 1'b1;
    rel <= '{slot: SLOT_W'(slot), harq_proc: PROC_W'(proc), invalidate: invalidate};
    @(posedge i_clk);
    while (!rel_ready) @(posedge i_clk);
    rel_valid <= 1'b0;
    repeat (4) begin
      @(posedge i_clk);
      check(!(flags_valid && flags.slot == SLOT_W'(slot)), $sformatf(
            "flags of slot %0d reported again at release", slot));
    end
  endtask

  task automatic command(input int proc, input proc_cmd_e op, output proc_entry_t entry);
    cmd_valid <= 1'b1;
    cmd_proc <= PROC_W'(proc);
    cmd_op <= op;
    @(posedge i_clk);
    cmd_valid <= 1'b0;
    while (!cmd_done) @(posedge i_clk);
    entry = cmd_entry;
    @(posedge i_clk);
  endtask

  task automatic expect_entry(input int proc, input bit valid, input bit owned, input bit ndi,
                              input bit disabled, input string what);
    proc_entry_t e;
    command(proc, PC_READ, e);
    check(e.valid == valid && e.owned == owned && e.ndi == ndi && e.disabled == disabled, $sformatf(
          "%s: entry of proc %0d valid %0d owned %0d ndi %0d disabled %0d",
          what,
          proc,
          e.valid,
          e.owned,
          e.ndi,
          e.disabled
          ));
  endtask

  task automatic compare_memory(input string what);
    foreach (ref_mem[a]) begin
      check(mem.exists(a) && mem[a] == ref_mem[a], $sformatf("%s: stored beat %0h", what, a));
    end
  endtask

  task automatic drain_outputs();
    while (exp_hdr_q.size() != 0 || busy != '0) @(posedge i_clk);
    repeat (5) @(posedge i_clk);
  endtask

  task automatic do_reset();
    i_rst_n <= 1'b0;
    repeat (3) @(posedge i_clk);
    i_rst_n <= 1'b1;
    @(posedge i_clk);
    check(!init_done && !acq_ready, "init_done or acquire ready right after reset");
    while (!init_done) @(posedge i_clk);
  endtask

  initial begin
    proc_entry_t e;
    int n_ar_before;
    int n_aw_before;
    int n_stalled;
    stg_valid = 1'b0;
    acq_valid = 1'b0;
    rel_valid = 1'b0;
    cmd_valid = 1'b0;
    kill_valid = 1'b0;
    admit_valid = 1'b0;
    admit_slot = '0;
    stg_hdr = '0;
    stg = '0;
    acq = '0;
    rel = '0;
    kill_slot = '0;
    cmd_proc = '0;
    cmd_op = PC_READ;
    do_reset();
    $display("init done at cycle %0d", cycle);

    // new data, busy, retransmission, illegal geometry
    $display("cycle %0d: new data, busy, retransmission, illegal geometry", cycle);
    acquire(1, 5, 0, 1000, ACQ_GRANTED, HM_NEW, 1);
    acquire(2, 5, 0, 1000, ACQ_BUSY, HM_NEW, 0);
    expect_entry(5, 0, 1, 0, 0, "new job owns an empty entry");
    send_block(1, 5, 0, 3, 1056, HM_NEW, 0, 1, -1);
    send_block(1, 5, 1, 3, 6144, HM_NEW, 0, 1, -1);
    send_block(1, 5, 2, 3, 40, HM_NEW, 0, 1, -1);
    drain_outputs();
    release_proc(1, 5, 0, 0, 0);
    compare_memory("new data");
    expect_entry(5, 1, 0, 0, 0, "after new data");
    acquire(3, 5, 0, 2000, ACQ_ILLEGAL, HM_NEW, 0);
    acquire(3, 5, 0, 1000, ACQ_GRANTED, HM_RETX, 0);
    send_block(3, 5, 0, 3, 1056, HM_RETX, 1, 1, -1);
    send_block(3, 5, 1, 3, 6144, HM_RETX, 1, 1, -1);
    send_block(3, 5, 2, 3, 40, HM_RETX, 1, 1, -1);
    drain_outputs();
    release_proc(3, 5, 0, 0, 0);
    compare_memory("retransmission");
    $display("retransmission: %0d reads, largest outstanding %0d", n_ar, max_outstanding);
    acquire(4, 5, 0, 1000, ACQ_GRANTED, HM_RETX, 0);
    send_block(4, 5, 0, 3, 1056, HM_RETX, 1, 1, -1);
    send_block(4, 5, 1, 3, 6144, HM_RETX, 1, 1, -1);
    send_block(4, 5, 2, 3, 40, HM_RETX, 1, 1, -1);
    drain_outputs();
    release_proc(4, 5, 0, 0, 0);
    compare_memory("second retransmission");
    acquire(4, 5, 1, 3000, ACQ_GRANTED, HM_NEW, 0);
    expect_entry(5, 0, 1, 1, 0, "new job owns a formerly valid entry");
    release_proc(4, 5, 0, 0, 0);

    // flush of an owned entry
    $display("cycle %0d: flush of an owned entry", cycle);
    acquire(6, 7, 1, 800, ACQ_GRANTED, HM_NEW, 0);
    command(7, PC_FLUSH, e);
    check(e.owned && e.invalidate_at_release, "flush of an owned entry marks it");
    send_block(6, 7, 0, 1, 1056, HM_NEW, 0, 1, -1);
    drain_outputs();
    release_proc(6, 7, 0, 0, 0);
    compare_memory("flushed job keeps its mode");
    expect_entry(7, 0, 0, 1, 0, "flush of an owned entry");
    acquire(6, 7, 1, 800, ACQ_GRANTED, HM_NEW, 1);
    release_proc(6, 7, 0, 0, 0);

    // disable of an owned entry, then a disabled job, then enable
    $display("cycle %0d: disable of an owned entry, then a disabled job, then enable", cycle);
    acquire(8, 9, 0, 500, ACQ_GRANTED, HM_NEW, 1);
    send_block(8, 9, 0, 1, 512, HM_NEW, 0, 1, -1);
    command(9, PC_DISABLE, e);
    check(e.disabled && e.invalidate_at_release, "disable of an owned entry");
    drain_outputs();
    release_proc(8, 9, 0, 0, 0);
    expect_entry(9, 0, 0, 0, 1, "disable of an owned entry");
    acquire(8, 9, 0, 500, ACQ_GRANTED, HM_DISABLED, 0);
    n_ar_before = n_ar;
    n_aw_before = n_aw;
    send_block(8, 9, 0, 1, 512, HM_DISABLED, 0, 0, -1);
    drain_outputs();
    check(n_ar == n_ar_before && n_aw == n_aw_before, "disabled job touched memory");
    release_proc(8, 9, 0, 0, 0);
    expect_entry(9, 0, 0, 0, 1, "after a disabled job");
    command(9, PC_ENABLE, e);
    check(!e.disabled, "enable");
    acquire(8, 9, 0, 500, ACQ_GRANTED, HM_NEW, 1);
    release_proc(8, 9, 0, 0, 0);

    // disable and enable of an idle entry
    $display("cycle %0d: disable and enable of an idle entry", cycle);
    acquire(10, 11, 1, 96, ACQ_GRANTED, HM_NEW, 0);
    send_block(10, 11, 0, 1, 120, HM_NEW, 0, 1, -1);
    drain_outputs();
    release_proc(10, 11, 0, 0, 0);
    expect_entry(11, 1, 0, 1, 0, "valid before disable");
    command(11, PC_DISABLE, e);
    check(e.disabled && !e.valid, "disable of an idle entry");
    command(11, PC_ENABLE, e);
    acquire(10, 11, 1, 96, ACQ_GRANTED, HM_NEW, 1);
    release_proc(10, 11, 1, 0, 0);

    // fetch error on the first block, the rest of the job runs as new
    $display("cycle %0d: fetch error on the first block, the rest of the job runs as new", cycle);
    acquire(12, 13, 0, 700, ACQ_GRANTED, HM_NEW, 1);
    send_block(12, 13, 0, 2, 1056, HM_NEW, 0, 1, -1);
    send_block(12, 13, 1, 2, 1056, HM_NEW, 0, 1, -1);
    drain_outputs();
    release_proc(12, 13, 0, 0, 0);
    acquire(12, 13, 0, 700, ACQ_GRANTED, HM_RETX, 0);
    r_error_beat[block_beat(13, 0)+40] = 1;
    n_ar_before = n_ar;
    send_block(12, 13, 0, 2, 1056, HM_RETX, 0, 1, -1);
    send_block(12, 13, 1, 2, 1056, HM_RETX, 0, 1, -1);
    drain_outputs();
    command(13, PC_READ, e);
    check(e.error_mark && e.owned, "error mark while the job still owns the process");
    // the error sits in the third burst of block 0; block 1 runs as new and reads nothing
    check(n_ar - n_ar_before >= 3 && n_ar - n_ar_before <= 5, $sformatf(
          "%0d reads after a fetch error, expected 3 to 5", n_ar - n_ar_before));
    release_proc(12, 13, 0, 1, 0);
    r_error_beat.delete();
    compare_memory("fetch error");
    command(13, PC_READ, e);
    check(e.error_mark && !e.owned && e.valid, "error mark after a fetch error");

    // write-back error invalidates the entry at release
    $display("cycle %0d: write-back error invalidates the entry at release", cycle);
    acquire(14, 15, 0, 700, ACQ_GRANTED, HM_NEW, 1);
    b_error_burst[block_beat(15, 0)+16] = 1;
    send_block(14, 15, 0, 1, 1056, HM_NEW, 0, 1, -1);
    drain_outputs();
    release_proc(14, 15, 0, 0, 1);
    b_error_burst.delete();
    expect_entry(15, 0, 0, 0, 0, "write error");

    // kill inside a retransmitted block; a late block of the killed slot and a retransmission
    // of another process follow at once, while the aborted fetch still has reads outstanding
    $display("cycle %0d: kill inside a retransmitted block", cycle);
    acquire(16, 5, 0, 3000, ACQ_GRANTED, HM_NEW, 0);
    send_block(16, 5, 0, 1, 6144, HM_NEW, 0, 1, -1);
    drain_outputs();
    release_proc(16, 5, 0, 0, 0);
    acquire(18, 25, 0, 1000, ACQ_GRANTED, HM_NEW, 1);
    send_block(18, 25, 0, 1, 1056, HM_NEW, 0, 1, -1);
    drain_outputs();
    release_proc(18, 25, 0, 0, 0);
    compare_memory("before the kill");
    acquire(17, 5, 0, 3000, ACQ_GRANTED, HM_RETX, 0);
    acquire(19, 25, 0, 1000, ACQ_GRANTED, HM_RETX, 0);
    send_block(17, 5, 0, 1, 6144, HM_RETX, 1, 1, 700);
`ifdef MH_TB_INTERNAL
    check(fetch_busy, "no fetch outstanding after the kill");
`endif
    send_late_block(17, 5, 120);
    send_block(19, 25, 0, 1, 1056, HM_RETX, 1, 1, -1);
    drain_outputs();
    check(late_dec_beats == 0, $sformatf("%0d decoder beats of the late block", late_dec_beats));
`ifdef MH_TB_INTERNAL
    check(fetch_waits != 0, "the retransmission did not wait for the aborted fetch");
`endif
    release_proc(17, 5, 1, 0, 0);
    release_proc(19, 25, 0, 0, 0);
    // the killed block's issued bursts may have rewritten its process, which is invalidated
    for (int n = 0; n < (6144 + 4 + 13) / 14; n++) ref_mem.delete(block_beat(5, 0) + n);
    compare_memory("after the kill");
    expect_entry(5, 0, 0, 0, 0, "killed job");

    // fetch error on the first burst while a later read of the block waits for ar_ready, then a
    // retransmission of another process that must wait until the waiting read has returned
    $display("cycle %0d: fetch error while a read request waits", cycle);
    acquire(26, 27, 0, 3000, ACQ_GRANTED, HM_NEW, 1);
    send_block(26, 27, 0, 1, 6144, HM_NEW, 0, 1, -1);
    drain_outputs();
    release_proc(26, 27, 0, 0, 0);
    acquire(28, 29, 0, 1000, ACQ_GRANTED, HM_NEW, 1);
    send_block(28, 29, 0, 1, 1056, HM_NEW, 0, 1, -1);
    drain_outputs();
    release_proc(28, 29, 0, 0, 0);
    compare_memory("before the waiting read");
    acquire(26, 27, 0, 3000, ACQ_GRANTED, HM_RETX, 0);
    acquire(30, 29, 0, 1000, ACQ_GRANTED, HM_RETX, 0);
    r_error_beat[block_beat(27, 0)] = 1;
    n_ar_before = n_ar;
    fetch_waits = 0;
    aborts_while_offered = 0;
    counted_first = block_beat(27, 0);
    counted_end = block_beat(27, 0) + (6144 + 4 + 13) / 14;
    n_ar_counted = 0;
`ifndef MH_TB_INTERNAL
    wait_slot = 30;
`endif
    fork
      begin
        send_block(26, 27, 0, 1, 6144, HM_RETX, 0, 1, -1);
        send_block(30, 29, 0, 1, 1056, HM_RETX, 1, 1, -1);
      end
      begin
        while (n_ar == n_ar_before) @(posedge i_clk);
        ar_stall = 1'b1;
        repeat (R_LATENCY + 100) @(posedge i_clk);
        @(negedge i_clk);
`ifdef MH_TB_INTERNAL
        check(aborts_while_offered != 0, "no abort while a read request waited");
        check(ar_valid && fetch_busy, "read request withdrawn at the abort");
`else
        check(ar_valid, "read request withdrawn at the abort");
`endif
        // the stall lasts until the next retransmission has waited for the fetch engine
        for (int n = 0; n < 20000 && fetch_waits == 0; n++) @(posedge i_clk);
        repeat (10) @(posedge i_clk);
        n_stalled = n_ar;
        ar_stall  = 1'b0;
      end
    join
    drain_outputs();
    release_proc(26, 27, 0, 1, 0);
    release_proc(30, 29, 0, 0, 0);
    r_error_beat.delete();
    // process 27 issues no read after the error; the waiting one is taken once the stall ends
    check(n_ar_counted == n_stalled - n_ar_before + 1, $sformatf(
          "%0d reads of the failed block, %0d before the stall ended",
          n_ar_counted,
          n_stalled - n_ar_before
          ));
`ifdef MH_TB_INTERNAL
    $display("waiting read: %0d reads of the failed block, %0d aborts while a request waited",
             n_ar_counted, aborts_while_offered);
    check(fetch_waits != 0, "the retransmission did not wait for the waiting read");
`else
    $display("waiting read: %0d reads of the failed block", n_ar_counted);
    wait_slot = -1;
`endif
    compare_memory("after the waiting read");
    command(27, PC_READ, e);
    check(e.error_mark && !e.owned && e.valid,
          "error mark after a fetch error with a waiting read");

    // acquire and flush of one entry in consecutive cycles go through the bypass
    fork
      acquire(24, 30, 1, 64, ACQ_GRANTED, HM_NEW, 0);
      command(30, PC_FLUSH, e);
    join
    check(e.owned && e.invalidate_at_release && e.owner == 6'd24, "flush right behind acquire");
    release_proc(24, 30, 0, 0, 0);
    expect_entry(30, 0, 0, 1, 0, "flush right behind acquire");

    // Slots left with every job flag set are taken without an acquire, as an encode job takes
    // its slot. Slot 40 ends a combined retransmission, slot 41 a retransmission with a fetch
    // error and a write-back error, slot 42 a killed job.
    $display("cycle %0d: slots with job flags set, taken without an acquire", cycle);
    acquire(40, 41, 0, 800, ACQ_GRANTED, HM_NEW, 1);
    send_block(40, 41, 0, 1, 1056, HM_NEW, 0, 1, -1);
    drain_outputs();
    release_proc(40, 41, 0, 0, 0);
    acquire(40, 41, 0, 800, ACQ_GRANTED, HM_RETX, 0);
    send_block(40, 41, 0, 1, 1056, HM_RETX, 1, 1, -1);
    drain_outputs();
    release_proc(40, 41, 0, 0, 0);
    acquire(41, 43, 0, 800, ACQ_GRANTED, HM_NEW, 1);
    send_block(41, 43, 0, 1, 1056, HM_NEW, 0, 1, -1);
    drain_outputs();
    release_proc(41, 43, 0, 0, 0);
    acquire(41, 43, 0, 800, ACQ_GRANTED, HM_RETX, 0);
    r_error_beat[block_beat(43, 0)]  = 1;
    b_error_burst[block_beat(43, 0)] = 1;
    send_block(41, 43, 0, 1, 1056, HM_RETX, 0, 1, -1);
    drain_outputs();
    release_proc(41, 43, 0, 1, 1);
    r_error_beat.delete();
    b_error_burst.delete();
    acquire(42, 45, 0, 800, ACQ_GRANTED, HM_NEW, 1);
    send_block(42, 45, 0, 1, 1056, HM_NEW, 0, 1, 5);
    drain_outputs();
    release_proc(42, 45, 1, 0, 0);
    @(negedge i_clk);
    check(combined[40] === 1'b1, "combined bit of slot 40 not set before the slot is taken");
`ifdef MH_TB_INTERNAL
    check(u_dut.fetch_failed_r[41] && u_dut.write_error_r[41] && u_dut.killed_r[42],
          "job flags of slots 41 and 42 not set before the slots are taken");
`endif
    @(posedge i_clk);
    admit(40);
    admit(41);
    admit(42);
    @(negedge i_clk);
    check(combined[42:40] === 3'b000, $sformatf(
          "combined bits of slots 42 to 40 are %03b after the slots were taken", combined[42:40]));
`ifdef MH_TB_INTERNAL
    check(!u_dut.killed_r[40] && !u_dut.fetch_failed_r[40] && !u_dut.write_error_r[40],
          "job flags of slot 40 after the slot was taken");
    check(!u_dut.killed_r[41] && !u_dut.fetch_failed_r[41] && !u_dut.write_error_r[41],
          "job flags of slot 41 after the slot was taken");
    check(!u_dut.killed_r[42] && !u_dut.fetch_failed_r[42] && !u_dut.write_error_r[42],
          "job flags of slot 42 after the slot was taken");
`endif
    // the next job of each slot runs with no flag of the jobs before
    acquire(40, 47, 0, 800, ACQ_GRANTED, HM_NEW, 1);
    send_block(40, 47, 0, 1, 1056, HM_NEW, 0, 1, -1);
    acquire(41, 43, 1, 800, ACQ_GRANTED, HM_NEW, 0);
    send_block(41, 43, 0, 1, 1056, HM_NEW, 0, 1, -1);
    acquire(42, 45, 1, 800, ACQ_GRANTED, HM_NEW, 0);
    send_block(42, 45, 0, 1, 1056, HM_NEW, 0, 1, -1);
    drain_outputs();
    release_proc(40, 47, 0, 0, 0);
    release_proc(41, 43, 0, 0, 0);
    release_proc(42, 45, 0, 0, 0);
    compare_memory("after slots taken without an acquire");

    // reset while a process is owned
    $display("cycle %0d: reset while a process is owned", cycle);
    acquire(20, 21, 1, 64, ACQ_GRANTED, HM_NEW, 0);
    send_block(20, 21, 0, 1, 64, HM_NEW, 0, 1, -1);
    slot_killed[20] = 1'b1;
    exp_vals.delete();
    exp_hdr_q.delete();
    exp_start_q.delete();
    mon_pos = 0;
    do_reset();
    expect_entry(21, 0, 0, 0, 0, "after reset with the process owned");
    acquire(22, 21, 1, 64, ACQ_GRANTED, HM_NEW, 0);
    acquire(23, 5, 1, 3000, ACQ_GRANTED, HM_NEW, 0);
    release_proc(22, 21, 0, 0, 0);
    release_proc(23, 5, 0, 0, 0);

    $display("checks %0d, errors %0d, decoder beats %0d, reads %0d, writes %0d", n_checks,
             n_errors, dec_beats, n_ar, n_aw);
    check(n_reruns == 3 && n_restarts == 1, $sformatf(
          "%0d reruns, %0d decoder restarts", n_reruns, n_restarts));
    if (n_errors == 0 && n_checks > 100) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
