`timescale 1ns / 1ps

module tb_ctl;

  import mh_pkg::*;

  localparam int WATCHDOG_CYCLES = 400_000;
  localparam logic [39:0] DESC_BASE = 40'h00_1000_0000;
  localparam logic [39:0] CPL_BASE = 40'h00_2000_0000;
  localparam logic [1:0] SLVERR = 2'b10;

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;
  always #1.252 i_clk = ~i_clk;

  int cycle = 0;
  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  // register stand-ins
  logic enable;
  logic resume;
  logic [31:0] time_value;
  logic [3:0] desc_size;
  logic [12:0] desc_prod;
  logic [12:0] desc_cons;
  logic [3:0] cpl_size;
  logic [12:0] cpl_cons;
  logic [12:0] cpl_prod;
  logic init_done;
  logic cpl_halted;
  logic idle;
  logic [3:0] car_enable;
  logic [3:0] car_abort;
  logic [23:0] harq_stride;
  logic [31:0] harq_size;
  logic [15:0][30:0] seed;
  logic [6:0] irq_cause;
  logic stat_job;
  logic stat_crc_fail;
  logic stat_killed;
  logic [6:0] slots_used;
  logic [2:0] cpl_queued;

  // bus
  logic ar_valid;
  logic ar_ready;
  logic [39:0] ar_addr;
  logic [7:0] ar_len;
  logic [3:0] ar_id;
  logic r_valid;
  logic [255:0] r_data;
  logic [1:0] r_resp;
  logic r_last;
  logic [3:0] r_id;
  logic aw_valid;
  logic aw_ready;
  logic [39:0] aw_addr;
  logic [7:0] aw_len;
  logic [3:0] aw_id;
  logic w_valid;
  logic w_ready;
  logic [255:0] w_data;
  logic [31:0] w_strb;
  logic w_last;
  logic b_valid;
  logic [1:0] b_resp;
  logic [3:0] b_id;

  // unit stand-ins
  logic seg_valid;
  logic seg_ready;
  logic [17:0] seg_tb_size;
  mod_e seg_modulation;
  logic [6:0] seg_num_rb;
  logic seg_rsp_valid;
  logic seg_legal;
  seg_t seg;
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
  logic [63:0] combined;
  logic sf_bad_valid;
  logic [1:0] sf_bad_carrier;
  logic [9:0] sf_bad_subframe;
  logic sf_valid;
  sf_event_t sf;
  logic [3:0][9:0] newest_sf;
  logic [3:0] newest_sf_valid;
  logic fe_job_valid;
  logic fe_job_ready;
  fe_job_t fe_job;
  logic est_valid;
  est_t est;
  logic late_valid;
  logic [5:0] late_slot;
  logic be_job_valid;
  logic be_job_ready;
  be_job_t be_job;
  logic parity_err_valid;
  logic [5:0] parity_err_slot;
  logic err_valid;
  logic [5:0] err_slot;
  kill_reason_e err_reason;
  logic out_err_valid;
  logic [5:0] out_err_slot;
  logic crc_err_valid;
  logic [5:0] crc_err_slot;
  logic test_err_valid;
  logic [5:0] test_err_slot;
  logic res_valid;
  job_result_t res;
  logic admit_valid;
  logic [5:0] admit_slot;
  logic kill_valid;
  logic [5:0] kill_slot;
  logic [63:0] killed;
  logic [63:0] busy;
  logic enc_job_valid;
  logic enc_job_ready;
  enc_job_t enc_job;
  logic enc_done_valid;
  enc_done_t enc_done;
  logic [63:0] enc_busy;

  mh_ctl dut (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_enable(enable),
      .i_resume(resume),
      .i_time(time_value),
      .i_desc_base(DESC_BASE),
      .i_desc_size(desc_size),
      .i_desc_prod(desc_prod),
      .o_desc_cons(desc_cons),
      .i_cpl_base(CPL_BASE),
      .i_cpl_size(cpl_size),
      .i_cpl_cons(cpl_cons),
      .o_cpl_prod(cpl_prod),
      .o_init_done(init_done),
      .o_cpl_halted(cpl_halted),
      .o_idle(idle),
      .i_car_enable(car_enable),
      .i_car_abort(car_abort),
      .i_harq_stride(harq_stride),
      .i_harq_size(harq_size),
      .i_seed(seed),
      .o_irq_cause(irq_cause),
      .o_stat_job(stat_job),
      .o_stat_crc_fail(stat_crc_fail),
      .o_stat_killed(stat_killed),
      .o_slots_used(slots_used),
      .o_cpl_queued(cpl_queued),
      .i_harq_init_done(1'b1),
      .i_rrec_init_done(1'b1),
      .o_ar_valid(ar_valid),
      .i_ar_ready(ar_ready),
      .o_ar_addr(ar_addr),
      .o_ar_len(ar_len),
      .o_ar_id(ar_id),
      .i_r_valid(r_valid),
      .i_r_data(r_data),
      .i_r_resp(r_resp),
      .i_r_last(r_last),
      .i_r_id(r_id),
      .o_aw_valid(aw_valid),
      .i_aw_ready(aw_ready),
      .o_aw_addr(aw_addr),
      .o_aw_len(aw_len),
      .o_aw_id(aw_id),
      .o_w_valid(w_valid),
      .i_w_ready(w_ready),
      .o_w_data(w_data),
      .o_w_strb(w_strb),
      .o_w_last(w_last),
      .i_b_valid(b_valid),
      .i_b_resp(b_resp),
      .i_b_id(b_id),
      .o_seg_valid(seg_valid),
      .i_seg_ready(seg_ready),
      .o_seg_tb_size(seg_tb_size),
      .o_seg_modulation(seg_modulation),
      .o_seg_num_rb(seg_num_rb),
      .i_seg_rsp_valid(seg_rsp_valid),
      .i_seg_legal(seg_legal),
      .i_seg(seg),
      .o_acq_valid(acq_valid),
      .i_acq_ready(acq_ready),
      .o_acq(acq),
      .i_acq_rsp_valid(acq_rsp_valid),
      .i_acq_rsp(acq_rsp),
      .o_rel_valid(rel_valid),
      .i_rel_ready(rel_ready),
      .o_rel(rel),
      .i_flags_valid(flags_valid),
      .i_flags(flags),
      .i_combined(combined),
      .i_sf_bad_valid(sf_bad_valid),
      .i_sf_bad_carrier(sf_bad_carrier),
      .i_sf_bad_subframe(sf_bad_subframe),
      .i_sf_valid(sf_valid),
      .i_sf(sf),
      .i_newest_sf(newest_sf),
      .i_newest_sf_valid(newest_sf_valid),
      .o_fe_job_valid(fe_job_valid),
      .i_fe_job_ready(fe_job_ready),
      .o_fe_job(fe_job),
      .i_est_valid(est_valid),
      .i_est(est),
      .i_late_valid(late_valid),
      .i_late_slot(late_slot),
      .o_be_job_valid(be_job_valid),
      .i_be_job_ready(be_job_ready),
      .o_be_job(be_job),
      .i_parity_err_valid(parity_err_valid),
      .i_parity_err_slot(parity_err_slot),
      .i_err_valid(err_valid),
      .i_err_slot(err_slot),
      .i_err_reason(err_reason),
      .i_out_err_valid(out_err_valid),
      .i_out_err_slot(out_err_slot),
      .i_res_valid(res_valid),
      .i_res(res),
      .o_enc_job_valid(enc_job_valid),
      .i_enc_job_ready(enc_job_ready),
      .o_enc_job(enc_job),
      .i_enc_done_valid(enc_done_valid),
      .i_enc_done(enc_done),
      .o_admit_valid(admit_valid),
      .o_admit_slot(admit_slot),
      .o_kill_valid(kill_valid),
      .o_kill_slot(kill_slot),
      .o_killed(killed),
      .i_busy(busy | enc_busy)
  );

  int errors = 0;

  task automatic fail(input string msg);
    errors++;
    $display("ERROR [%0d] %s", cycle, msg);
  endtask

  always @(posedge i_clk) time_value <= i_rst_n ? time_value + 1 : 32'd0;

  // ---------------------------------------------------------------------------------------------
  // memory: descriptor and completion rings, fixed latency, injected error responses

  int mem_latency = 20;
  logic [255:0] mem[logic [34:0]];
  int read_error[logic [34:0]];
  int write_error[logic [34:0]];
  int writes_to[logic [34:0]];
  int outstanding_writes = 0;
  int max_outstanding_writes = 0;

  typedef struct {
    logic [39:0] addr;
    int due;
    logic [1:0] resp;
  } mem_op_t;

  mem_op_t read_q[$];
  int error_read_cycles[$];
  int error_reads_total = 0;
  mem_op_t write_b_q[$];
  logic [39:0] aw_q[$];

  assign ar_ready = 1'b1;
  assign aw_ready = 1'b1;
  assign w_ready  = 1'b1;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_q.delete();
      write_b_q.delete();
      aw_q.delete();
      r_valid <= 1'b0;
      b_valid <= 1'b0;
      outstanding_writes = 0;
    end else begin
      if (ar_valid && ar_ready) begin
        mem_op_t op;
        if (ar_len != 0) fail("descriptor read longer than one beat");
        op.addr = ar_addr;
        op.due  = cycle + mem_latency;
        op.resp = 2'b00;
        if (read_error.exists(ar_addr[39:5]) && read_error[ar_addr[39:5]] > 0) begin
          read_error[ar_addr[39:5]]--;
          op.resp = SLVERR;
        end
        read_q.push_back(op);
      end
      r_valid <= 1'b0;
      if (read_q.size() > 0 && read_q[0].due <= cycle) begin
        mem_op_t op;
        op = read_q.pop_front();
        r_valid <= 1'b1;
        r_data  <= mem.exists(op.addr[39:5]) ? mem[op.addr[39:5]] : '0;
        r_resp  <= op.resp;
        r_last  <= 1'b1;
        if (op.resp != 2'b00) begin
          error_read_cycles.push_back(cycle);
          error_reads_total++;
        end
        r_id <= 4'd0;
      end

      if (aw_valid && aw_ready) begin
        aw_q.push_back(aw_addr);
        outstanding_writes++;
        if (outstanding_writes > max_outstanding_writes) begin
          max_outstanding_writes = outstanding_writes;
        end
        if (aw_len != 0) fail("completion write longer than one beat");
      end
      if (w_valid && w_ready) begin
        mem_op_t op;
        if (aw_q.size() == 0) fail("w beat before its aw");
        else begin
          op.addr = aw_q.pop_front();
          op.due  = cycle + mem_latency;
          op.resp = 2'b00;
          if (!w_last || w_strb != '1) fail("completion beat strobes or last");
          if (write_error.exists(op.addr[39:5]) && write_error[op.addr[39:5]] > 0) begin
            write_error[op.addr[39:5]]--;
            op.resp = SLVERR;
          end else begin
            mem[op.addr[39:5]] = w_data;
          end
          writes_to[op.addr[39:5]] = writes_to.exists(op.addr[39:5]) ?
              writes_to[op.addr[39:5]] + 1 : 1;
          write_b_q.push_back(op);
        end
      end
      b_valid <= 1'b0;
      if (write_b_q.size() > 0 && write_b_q[0].due <= cycle) begin
        mem_op_t op;
        op = write_b_q.pop_front();
        b_valid <= 1'b1;
        b_resp  <= op.resp;
        b_id    <= 4'd1;
        outstanding_writes--;
      end
    end
  end

  // DESC_ERROR cause pulses
  int desc_error_irq_cycles[$];
  int desc_error_irq_total = 0;

  always @(posedge i_clk) begin
    if (i_rst_n && irq_cause[6]) begin
      desc_error_irq_cycles.push_back(cycle);
      desc_error_irq_total++;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // segmentation responder: LTE segmentation with Z = 6144, written from the air format

  // when cleared the responder leaves the rate rule to mh_ctl, so the unit's own check decides
  logic seg_rate_rule = 1'b1;

  function automatic int k_of(input int i);
    if (i < 60) return 40 + 8 * i;
    if (i < 92) return 528 + 16 * (i - 60);
    if (i < 124) return 1056 + 32 * (i - 92);
    return 2112 + 64 * (i - 124);
  endfunction

  function automatic seg_t segment(input int tb, input int qm, input int m, output logic legal);
    int   b;
    int   c;
    int   bp;
    int   kp;
    int   km;
    int   kpi;
    int   kmi;
    int   cm;
    int   gp;
    int   gamma;
    seg_t s;
    b = tb + 24;
    if (b <= 6144) begin
      c  = 1;
      bp = b;
    end else begin
      c  = (b + 6144 - 24 - 1) / (6144 - 24);
      bp = b + 24 * c;
    end
    kpi = 0;
    while (kpi < 187 && c * k_of(kpi) < bp) kpi++;
    kp = k_of(kpi);
    if (c == 1) begin
      km  = 0;
      kmi = 0;
      cm  = 0;
    end else begin
      kmi = (kpi > 0) ? kpi - 1 : 0;
      km  = k_of(kmi);
      cm  = (c * kp - bp) / (kp - km);
    end
    gp = 144 * m;
    gamma = gp % c;
    s.c = 6'(c);
    s.c_minus = 6'(cm);
    s.k_plus = 13'(kp);
    s.k_minus = 13'(km);
    s.k_plus_idx = 8'(kpi);
    s.k_minus_idx = 8'(kmi);
    s.filler = 13'((c - cm) * kp + cm * km - bp);
    s.e_small = 17'(qm * (gp / c));
    s.e_large = 17'(qm * ((gp + c - 1) / c));
    s.n_small = 6'(c - gamma);
    legal = (c <= 32) && (!seg_rate_rule || rate_margin(tb, qm, m) <= 0);
    return s;
  endfunction

  // largest E_r - 96 (K_r + 4) over the code blocks, positive when the rate rule fails
  function automatic int rate_margin(input int tb, input int qm, input int m);
    int b;
    int c;
    int bp;
    int kp;
    int km;
    int kpi;
    int cm;
    int gp;
    int gamma;
    int worst;
    b   = tb + 24;
    c   = (b <= 6144) ? 1 : (b + 6144 - 24 - 1) / (6144 - 24);
    bp  = (c == 1) ? b : b + 24 * c;
    kpi = 0;
    while (kpi < 187 && c * k_of(kpi) < bp) kpi++;
    kp = k_of(kpi);
    km = (c == 1 || kpi == 0) ? 0 : k_of(kpi - 1);
    cm = (c == 1) ? 0 : (c * kp - bp) / (kp - km);
    gp = 144 * m;
    gamma = gp % c;
    worst = -(1 << 30);
    for (int r = 0; r < c; r++) begin
      int k;
      int e;
      k = (r < cm) ? km : kp;
      e = (r < c - gamma) ? qm * (gp / c) : qm * ((gp + c - 1) / c);
      if (e - 96 * (k + 4) > worst) worst = e - 96 * (k + 4);
    end
    return worst;
  endfunction

  function automatic seg_t expect_seg(input desc_t d);
    logic legal;
    return segment(int'(d.tb_size), 2 + 2 * int'(d.modulation), int'(d.num_rb), legal);
  endfunction

  int seg_delay = 0;
  int seg_latency = 30;
  logic [17:0] seg_req_tb;
  int seg_req_qm;
  int seg_req_m;
  int seg_calls = 0;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      seg_ready <= 1'b0;
      seg_rsp_valid <= 1'b0;
      seg_delay = 0;
    end else begin
      seg_rsp_valid <= 1'b0;
      if (seg_valid && seg_ready) begin
        seg_req_tb = seg_tb_size;
        seg_req_qm = 2 + 2 * int'(seg_modulation);
        seg_req_m  = int'(seg_num_rb);
        seg_delay  = seg_latency;
        seg_calls++;
        seg_ready <= 1'b0;

        // a latency of 0 answers in the cycle after the request
        if (seg_latency == 0) begin
          logic legal;
          seg <= segment(int'(seg_req_tb), seg_req_qm, seg_req_m, legal);
          seg_legal <= legal;
          seg_rsp_valid <= 1'b1;
        end
      end else if (seg_delay > 1) begin
        seg_delay--;
      end else if (seg_delay == 1) begin
        logic legal;
        seg_delay = 0;
        seg <= segment(int'(seg_req_tb), seg_req_qm, seg_req_m, legal);
        seg_legal <= legal;
        seg_rsp_valid <= 1'b1;
      end else begin
        seg_ready <= !stall_handshakes || ($urandom_range(0, 2) == 0);
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // harq process table stand-in: ownership, NDI and TB size per process

  logic proc_owned[2048];
  logic proc_valid[2048];
  logic proc_ndi[2048];
  int proc_tb[2048];
  int acquires = 0;
  int releases = 0;
  int rel_invalidate[int];
  harq_acq_t acq_q[$];

  // test_handshake_stalls holds the acquire, release and segmentation ports back at random
  bit stall_handshakes = 1'b0;
  logic acq_open;
  logic rel_open;

  always @(posedge i_clk) begin
    acq_open <= !stall_handshakes || ($urandom_range(0, 2) == 0);
    rel_open <= !stall_handshakes || ($urandom_range(0, 2) == 0);
  end

  assign acq_ready = acq_open;
  assign rel_ready = rel_open;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      acq_rsp_valid <= 1'b0;
      acq_q.delete();
      for (int p = 0; p < 2048; p++) begin
        proc_owned[p] = 1'b0;
        proc_valid[p] = 1'b0;
        proc_ndi[p] = 1'b0;
        proc_tb[p] = 0;
      end
    end else begin
      acq_rsp_valid <= 1'b0;
      if (acq_valid && acq_ready) begin
        acq_q.push_back(acq);
        acquires++;
      end
      if (acq_q.size() > 0) begin
        harq_acq_t a;
        harq_acq_rsp_t r;
        a = acq_q.pop_front();
        r.slot = a.slot;
        r.no_stored_data = 1'b0;
        r.mode = HM_NEW;
        if (proc_owned[a.harq_proc]) r.result = ACQ_BUSY;
        else if (proc_valid[a.harq_proc] && proc_ndi[a.harq_proc] == a.ndi
                 && proc_tb[a.harq_proc] != int'(a.tb_size))
          r.result = ACQ_ILLEGAL;
        else begin
          r.result = ACQ_GRANTED;
          if (proc_valid[a.harq_proc] && proc_ndi[a.harq_proc] == a.ndi) r.mode = HM_RETX;
          proc_owned[a.harq_proc] = 1'b1;
          proc_ndi[a.harq_proc] = a.ndi;
          proc_tb[a.harq_proc] = int'(a.tb_size);
        end
        acq_rsp <= r;
        acq_rsp_valid <= 1'b1;
      end
      if (rel_valid && rel_ready && busy[rel.slot]) begin
        fail($sformatf("slot %0d released while a unit holds it", rel.slot));
      end
      if (rel_valid && rel_ready) begin
        if (!proc_owned[rel.harq_proc])
          fail($sformatf("release of unowned process %0d", rel.harq_proc));
        proc_owned[rel.harq_proc] = 1'b0;
        proc_valid[rel.harq_proc] = !rel.invalidate;
        rel_invalidate[int'(rel.harq_proc)] = int'(rel.invalidate);
        releases++;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // back-end stand-in: a dispatched job holds its slot for run_cycles, then reports its result

  desc_t desc_by_proc[int];
  int run_cycles = 100;
  int busy_delay = 0;
  int busy_start[64];
  logic fe_ready_en = 1'b1;
  logic be_ready_en = 1'b1;
  int slot_left[64];
  logic slot_running[64];
  int kill_drain[64];
  int fe_order[$];
  int be_order[$];
  int fe_proc_order[$];
  int slot_proc[64];
  logic crc_fail_proc[2048];
  logic all_zero_proc[2048];
  // output error of a process's job: none, a kill request from mh_crc alone, the request with
  // the result one cycle later, or the request with the result in the same cycle
  localparam int OUT_ERR_NONE = 0;
  localparam int OUT_ERR_KILL = 1;
  localparam int OUT_ERR_RESULT_NEXT = 2;
  localparam int OUT_ERR_RESULT_SAME = 3;
  int output_error_proc[2048];
  logic slot_out_err[64];
  int res_next_slot;

  // kill requests of mh_crc come from the back-end stand-in or straight from a test
  assign out_err_valid = crc_err_valid || test_err_valid;
  assign out_err_slot  = test_err_valid ? test_err_slot : crc_err_slot;
  logic fetch_error_proc[2048];
  logic write_error_proc[2048];
  logic uncombined_proc[2048];
  logic slot_retx[64];
  int kills_seen = 0;
  int field_checks = 0;

  assign fe_job_ready = fe_ready_en;
  assign be_job_ready = be_ready_en;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_valid <= 1'b0;
      est_valid <= 1'b0;
      flags_valid <= 1'b0;
      crc_err_valid <= 1'b0;
      busy <= '0;
      combined <= '0;
      res_next_slot = -1;
      for (int s = 0; s < 64; s++) begin
        slot_left[s] = 0;
        slot_running[s] = 1'b0;
        slot_out_err[s] = 1'b0;
        kill_drain[s] = 0;
        busy_start[s] = 0;
      end
    end else begin
      res_valid   <= 1'b0;
      est_valid   <= 1'b0;
      flags_valid <= 1'b0;
      crc_err_valid <= 1'b0;
      if (fe_job_valid && fe_job_ready) begin
        fe_order.push_back(int'(fe_job.slot));
        slot_running[fe_job.slot] = 1'b1;
        slot_left[fe_job.slot] = run_cycles;
        // busy_delay postpones the busy bit past the accepting cycle
        if (busy_delay == 0) busy[fe_job.slot] <= 1'b1;
        else busy_start[fe_job.slot] = busy_delay;
      end
      for (int s = 0; s < 64; s++) begin
        if (busy_start[s] > 0) begin
          busy_start[s]--;
          if (busy_start[s] == 0) begin
            busy[s] <= 1'b1;
            if (!slot_running[s]) kill_drain[s] = 3;
          end
        end
      end
      // job fields against the posted descriptor, c_init from the seed table
      if (fe_job_valid && fe_job_ready && be_job_valid && be_job_ready) begin
        desc_t d;
        seg_t  want_seg;
        field_checks++;
        d = desc_by_proc[int'(be_job.harq_proc)];
        want_seg = expect_seg(d);
        if (fe_job.slot != be_job.slot || fe_job.carrier != d.carrier
            || fe_job.subframe != d.subframe || fe_job.modulation != mod_e'(d.modulation)
            || fe_job.rb_start != d.rb_start || fe_job.num_rb != d.num_rb
            || fe_job.zc_root != d.zc_root || fe_job.n_cs != d.n_cs
            || fe_job.c_init != (seed[d.seed_idx] ^ {11'd0, d.subframe, 10'd0} >> 1)) begin
          fail($sformatf("front-end job fields of process %0d", be_job.harq_proc));
        end
        if (be_job.rv != d.rv || be_job.tb_size != d.tb_size || be_job.num_rb != d.num_rb
            || be_job.out_addr != {d.out_addr_hi, d.out_addr_lo} || be_job.seg != want_seg
            || be_job.harq_mode != HM_NEW && !(d.harq_proc == 11'd1100)) begin
          fail($sformatf("back-end job fields of process %0d", be_job.harq_proc));
        end
      end
      if (be_job_valid && be_job_ready) begin
        be_order.push_back(int'(be_job.slot));
        fe_proc_order.push_back(int'(be_job.harq_proc));
        slot_proc[be_job.slot] = int'(be_job.harq_proc);
        slot_retx[be_job.slot] = be_job.harq_mode == HM_RETX;
      end
      // mh_harq clears the flags of a slot when a job takes it
      if (admit_valid) combined[admit_slot] <= 1'b0;
      if (kill_valid) begin
        kills_seen++;
        if (slot_running[kill_slot] || slot_out_err[kill_slot]) begin
          slot_running[kill_slot] = 1'b0;
          slot_out_err[kill_slot] = 1'b0;
          kill_drain[kill_slot]   = 3;
        end
      end
      for (int s = 0; s < 64; s++) begin
        if (kill_drain[s] > 0) begin
          kill_drain[s]--;
          if (kill_drain[s] == 0) busy[s] <= 1'b0;
        end
      end
      // one result per cycle, lowest slot first
      for (int s = 0; s < 64; s++) begin
        if (slot_running[s] && slot_left[s] > 0) slot_left[s]--;
      end
      for (int s = 0; s < 64; s++) begin
        logic due;
        // a result owed one cycle after its kill request goes first
        due = (s == res_next_slot) || (res_next_slot < 0 && slot_running[s] && slot_left[s] == 0);
        if (!due) continue;
        if (s != res_next_slot && output_error_proc[slot_proc[s]] != OUT_ERR_NONE) begin
          // a write error: mh_crc raises a kill request and holds the slot until the kill
          slot_running[s] = 1'b0;
          crc_err_valid <= 1'b1;
          crc_err_slot <= 6'(s);
          if (output_error_proc[slot_proc[s]] == OUT_ERR_KILL) begin
            slot_out_err[s] = 1'b1;
            break;
          end
          if (output_error_proc[slot_proc[s]] == OUT_ERR_RESULT_NEXT) begin
            res_next_slot = s;
            break;
          end
        end
        if (s == res_next_slot) res_next_slot = -1;
        slot_running[s] = 1'b0;
        res.slot <= 6'(s);
        res.tb_crc_ok <= !crc_fail_proc[slot_proc[s]];
        res.cb_crc_ok <= crc_fail_proc[slot_proc[s]] ? 32'h0 : 32'h1;
        res.max_iterations <= 8'd3;
        res.all_zero <= all_zero_proc[slot_proc[s]];
        flags.slot <= 6'(s);
        flags.fetch_error <= fetch_error_proc[slot_proc[s]];
        flags.write_error <= write_error_proc[slot_proc[s]];
        flags_valid <= fetch_error_proc[slot_proc[s]] || write_error_proc[slot_proc[s]];
        // a retransmission combines unless its process is marked otherwise
        combined[s] <= slot_retx[s] && !uncombined_proc[slot_proc[s]];
        res_valid <= 1'b1;
        est.slot <= 6'(s);
        est.noise_var <= 16'(100 + s);
        est.timing_offset <= 16'(s);
        est_valid <= 1'b1;
        busy[s] <= 1'b0;
        break;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // encoder stand-in: holds up to two jobs for enc_cycles each, then reports the status chosen
  // for the job; a killed job drops its busy bit three cycles after the kill and reports nothing

  localparam logic [39:0] ENC_OUT_BASE = 40'h50_0000_0000;
  localparam logic [39:0] ENC_IN_BASE = 40'h60_0000_0000;

  logic enc_ready_en = 1'b1;
  int enc_cycles = 200;
  int enc_order[$];
  status_e enc_status_by_proc[int];
  int enc_left[64];
  logic enc_inside[64];
  int enc_drain[64];
  int enc_proc[64];
  int enc_kill_cycle[64];
  int enc_takes = 0;
  int enc_withdrawn = 0;
  logic enc_offer_r = 1'b0;
  logic [5:0] enc_offer_slot_r;
  enc_job_t enc_offer_r_job;

  function automatic int enc_count();
    int n;
    n = 0;
    for (int s = 0; s < 64; s++) if (enc_inside[s]) n++;
    return n;
  endfunction

  assign enc_job_ready = enc_ready_en && (enc_count() < 2);

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      enc_done_valid <= 1'b0;
      enc_busy <= '0;
      enc_offer_r = 1'b0;
      for (int s = 0; s < 64; s++) begin
        enc_left[s] = 0;
        enc_inside[s] = 1'b0;
        enc_drain[s] = 0;
        enc_kill_cycle[s] = -1;
      end
    end else begin
      enc_done_valid <= 1'b0;
      // an offer is held until taken, or withdrawn with the job's kill in the next cycle
      if (enc_offer_r && !enc_job_valid && !(kill_valid && kill_slot == enc_offer_slot_r)) begin
        fail($sformatf("encode offer of slot %0d withdrawn without its kill", enc_offer_slot_r));
      end
      if (enc_offer_r && !enc_job_valid) enc_withdrawn++;
      if (enc_offer_r && enc_job_valid && enc_job != enc_offer_r_job) begin
        fail("encode job changed while offered");
      end
      enc_offer_r = enc_job_valid && !enc_job_ready;
      enc_offer_slot_r = enc_job.slot;
      enc_offer_r_job = enc_job;
      if (enc_job_valid && enc_job_ready) begin
        desc_t d;
        seg_t want_seg;
        int proc;
        proc = int'((enc_job.out_addr - ENC_OUT_BASE) >> 12);
        enc_takes++;
        if (!desc_by_proc.exists(proc)) begin
          fail($sformatf("encode job for unknown output address %h", enc_job.out_addr));
        end else begin
          d = desc_by_proc[proc];
          want_seg = expect_seg(d);
          if (d.opcode != 4'(OP_ENCODE) || enc_job.carrier != d.carrier
              || enc_job.modulation != mod_e'(d.modulation) || enc_job.num_rb != d.num_rb
              || enc_job.rv != d.rv || enc_job.tb_size != d.tb_size || enc_job.seg != want_seg
              || enc_job.in_addr != {d.in_addr_hi, d.in_addr_lo}) begin
            fail($sformatf("encode job fields of process %0d", proc));
          end
          field_checks++;
        end
        if (enc_inside[enc_job.slot]) fail($sformatf("encode slot %0d taken twice", enc_job.slot));
        if (busy[enc_job.slot])
          fail($sformatf("encode slot %0d also in the back end", enc_job.slot));
        enc_order.push_back(proc);
        enc_inside[enc_job.slot] = 1'b1;
        enc_left[enc_job.slot]   = enc_cycles;
        enc_proc[enc_job.slot]   = proc;
        enc_busy[enc_job.slot] <= 1'b1;
      end
      if (kill_valid) begin
        enc_kill_cycle[kill_slot] = cycle;
        if (enc_inside[kill_slot]) begin
          enc_inside[kill_slot] = 1'b0;
          enc_drain[kill_slot]  = 3;
        end
      end
      for (int s = 0; s < 64; s++) begin
        if (enc_drain[s] > 0) begin
          enc_drain[s]--;
          if (enc_drain[s] == 0) enc_busy[s] <= 1'b0;
        end
        if (enc_inside[s] && enc_left[s] > 0) enc_left[s]--;
      end
      for (int s = 0; s < 64; s++) begin
        if (enc_inside[s] && enc_left[s] == 0) begin
          enc_inside[s] = 1'b0;
          enc_done.slot <= 6'(s);
          enc_done.status <= enc_status_by_proc.exists(
              enc_proc[s]
          ) ? enc_status_by_proc[enc_proc[s]] : ST_OK;
          enc_done_valid <= 1'b1;
          enc_busy[s] <= 1'b0;
          break;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // offers to mh_chest and mh_rrec: each is held until taken or withdrawn in the cycle its kill
  // goes out, and a kill never goes out in the cycle its job is taken or the cycle after

  logic fe_offer_r = 1'b0;
  logic be_offer_r = 1'b0;
  fe_job_t fe_offer_job_r;
  be_job_t be_offer_job_r;
  int fe_withdrawn = 0;
  int be_withdrawn = 0;
  int fe_take_cycle[64];
  int be_take_cycle[64];
  int slot_kill_cycle[64];

  initial begin
    for (int s = 0; s < 64; s++) begin
      fe_take_cycle[s]   = -10;
      be_take_cycle[s]   = -10;
      slot_kill_cycle[s] = -10;
    end
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      fe_offer_r = 1'b0;
      be_offer_r = 1'b0;
    end else begin
      if (fe_offer_r && !(fe_job_valid && fe_job.slot == fe_offer_job_r.slot)) begin
        if (kill_valid && kill_slot == fe_offer_job_r.slot) fe_withdrawn++;
        else
          fail($sformatf(
               "front-end offer of slot %0d withdrawn without its kill", fe_offer_job_r.slot));
      end else if (fe_offer_r && fe_job_valid && fe_job != fe_offer_job_r) begin
        fail("front-end job changed while offered");
      end
      if (be_offer_r && !(be_job_valid && be_job.slot == be_offer_job_r.slot)) begin
        if (kill_valid && kill_slot == be_offer_job_r.slot) be_withdrawn++;
        else
          fail($sformatf(
               "back-end offer of slot %0d withdrawn without its kill", be_offer_job_r.slot));
      end else if (be_offer_r && be_job_valid && be_job != be_offer_job_r) begin
        fail("back-end job changed while offered");
      end
      if (kill_valid && fe_job_valid && fe_job.slot == kill_slot) begin
        fail($sformatf("front-end offer of slot %0d up in the cycle of its kill", kill_slot));
      end
      if (kill_valid && be_job_valid && be_job.slot == kill_slot) begin
        fail($sformatf("back-end offer of slot %0d up in the cycle of its kill", kill_slot));
      end
      if (fe_job_valid && fe_job_ready) fe_take_cycle[fe_job.slot] = cycle;
      if (be_job_valid && be_job_ready) be_take_cycle[be_job.slot] = cycle;
      if (kill_valid) begin
        slot_kill_cycle[kill_slot] = cycle;
        if (cycle - fe_take_cycle[kill_slot] < 2 || cycle - be_take_cycle[kill_slot] < 2) begin
          fail($sformatf(
               "kill of slot %0d %0d cycles after its front-end take, %0d after back-end",
               kill_slot,
               cycle - fe_take_cycle[kill_slot],
               cycle - be_take_cycle[kill_slot]
               ));
        end
      end
      fe_offer_r = fe_job_valid && !fe_job_ready;
      fe_offer_job_r = fe_job;
      be_offer_r = be_job_valid && !be_job_ready;
      be_offer_job_r = be_job;
    end
  end

  // killed state per slot: set in the cycle of the slot's kill and held until a new job is
  // admitted into the slot, so no job of a killed slot is offered to a unit
  logic [63:0] killed_r;
  int killed_sets = 0;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      killed_r <= '0;
    end else begin
      if (kill_valid && !killed[kill_slot])
        fail($sformatf("slot %0d killed without its killed bit", kill_slot));
      for (int s = 0; s < 64; s++) begin
        if (killed[s] && !killed_r[s]) begin
          killed_sets++;
          if (!(kill_valid && kill_slot == 6'(s)))
            fail($sformatf("killed bit of slot %0d set without a kill", s));
        end
      end
      if (fe_job_valid && killed[fe_job.slot])
        fail($sformatf("front-end offer of killed slot %0d", fe_job.slot));
      if (be_job_valid && killed[be_job.slot])
        fail($sformatf("back-end offer of killed slot %0d", be_job.slot));
      if (enc_job_valid && killed[enc_job.slot])
        fail($sformatf("encode offer of killed slot %0d", enc_job.slot));
      killed_r <= killed;
    end
  end

  // one admission event per job that takes a slot, ahead of its hand-over to mh_rrec or mh_enc,
  // and one completed job that took a slot for each
  int   admits = 0;
  int   slot_jobs = 0;
  logic admit_pending [64];

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < 64; s++) admit_pending[s] = 1'b0;
    end else begin
      if (admit_valid) begin
        admits++;
        admit_pending[admit_slot] = 1'b1;
      end
      if (be_job_valid && be_job_ready) begin
        if (!admit_pending[be_job.slot])
          fail($sformatf("back-end job of slot %0d without its admission event", be_job.slot));
        admit_pending[be_job.slot] = 1'b0;
      end
      if (enc_job_valid && enc_job_ready) begin
        if (!admit_pending[enc_job.slot])
          fail($sformatf("encode job of slot %0d without its admission event", enc_job.slot));
        admit_pending[enc_job.slot] = 1'b0;
      end
    end
  end

  // every kill from kill_watch_from on, and the first of each slot
  int first_kill[64];
  int kill_log[$];
  int acquire_log[$];
  int kill_watch_from = -1;

  always @(posedge i_clk) begin
    if (i_rst_n && kill_watch_from >= 0 && acq_valid && acq_ready) acquire_log.push_back(cycle);
    if (i_rst_n && kill_watch_from >= 0 && kill_valid) begin
      kill_log.push_back(cycle);
      if (first_kill[kill_slot] < kill_watch_from) first_kill[kill_slot] = cycle;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // host: descriptor posting and completion consumption

  typedef struct {
    int proc;
    status_e status;
    int cpl_cycle;
    logic done;
    logic retried;
    int slot;
    int num_cb;
    logic encode;
  } job_expect_t;

  job_expect_t expect_by_index[int];
  int posted = 0;
  int completed = 0;
  int cpl_order[$];
  logic consume_en = 1'b1;
  logic expect_retried[int];
  cpl_flags_t expect_flags[int];

  function automatic logic [255:0] make_desc(
      input int opcode, input int carrier, input int modulation, input int ndi, input int proc,
      input int subframe, input int rb_start, input int num_rb, input int zc_root, input int n_cs,
      input int tb, input logic [31:0] deadline, input logic [39:0] out_addr,
      input int seed_idx = 3);
    desc_t d;
    d = '0;
    d.opcode = 4'(opcode);
    d.carrier = 2'(carrier);
    d.modulation = 2'(modulation);
    d.rv = 2'(proc % 4);
    d.ndi = 1'(ndi);
    d.tag = 16'(proc);
    d.harq_proc = 11'(proc);
    d.subframe = 10'(subframe);
    d.seed_idx = 4'(seed_idx);
    d.rb_start = 7'(rb_start);
    d.num_rb = 7'(num_rb);
    d.zc_root = 11'(zc_root);
    d.n_cs = 4'(n_cs);
    d.tb_size = 18'(tb);
    d.deadline = deadline;
    d.out_addr_lo = out_addr[31:0];
    d.out_addr_hi = out_addr[39:32];
    return 256'(d);
  endfunction

  // memory word of the ring entry that the next descriptor is written to
  function automatic logic [34:0] next_desc_word();
    logic [12:0] mask;
    mask = 13'((1 << desc_size) - 1);
    return 35'((DESC_BASE + 40'({27'd0, desc_prod & mask} << 5)) >> 5);
  endfunction

  task automatic post(input logic [255:0] d, input status_e status);
    job_expect_t e;
    desc_t dd;
    dd = desc_t'(d);
    // the host never posts more than the ring holds
    while (((desc_prod - desc_cons) & ((2 << desc_size) - 1)) >= (1 << desc_size)) begin
      @(posedge i_clk);
    end
    mem[next_desc_word()] = d;
    e.proc = int'(dd.harq_proc);
    e.status = status;
    e.done = 1'b0;
    e.cpl_cycle = 0;
    e.retried = 1'b0;
    e.slot = -1;
    e.num_cb = int'(expect_seg(dd).c);
    e.encode = (dd.opcode == 4'(OP_ENCODE));
    if (expect_by_index.exists(int'(desc_prod)) && !expect_by_index[int'(desc_prod)].done) begin
      fail("descriptor index reused before completion");
    end
    expect_by_index[int'(desc_prod)] = e;
    desc_by_proc[int'(dd.harq_proc)] = dd;
    desc_prod <= 13'((desc_prod + 1) & ((2 << desc_size) - 1));
    posted++;
    @(posedge i_clk);
  endtask

  // the host reads completions in ring order and frees the entries
  always @(posedge i_clk) begin
    if (i_rst_n && consume_en && cpl_cons != cpl_prod) begin
      logic [12:0] mask;
      cpl_t c;
      int idx;
      mask = 13'((1 << cpl_size) - 1);
      c = cpl_t'(mem[(CPL_BASE+40'({27'd0, cpl_cons&mask}<<5))>>5]);
      idx = int'(c.desc_index);
      if (!expect_by_index.exists(idx)) begin
        fail($sformatf("completion for unknown descriptor index %0d", idx));
      end else if (expect_by_index[idx].done) begin
        fail($sformatf("duplicate completion for descriptor index %0d", idx));
      end else begin
        if (status_e'(c.status) != expect_by_index[idx].status) begin
          fail($sformatf(
               "index %0d proc %0d: status %0d want %0d",
               idx,
               expect_by_index[idx].proc,
               c.status,
               expect_by_index[idx].status
               ));
        end
        if (c.status inside {ST_ILLEGAL, ST_PROCESS_BUSY, ST_DESC_ERROR} && c.slot != 0) begin
          fail($sformatf("index %0d: rejected descriptor reports slot %0d", idx, c.slot));
        end
        if (c.status != ST_DESC_ERROR && int'(c.harq_proc) != expect_by_index[idx].proc) begin
          fail($sformatf("index %0d: harq_proc %0d", idx, c.harq_proc));
        end
        if (c.status == ST_OK && !expect_by_index[idx].encode && (c.cb_crc_ok != 32'h1
            || int'(c.num_cb) != expect_by_index[idx].num_cb || c.max_iterations != 8'd3
            || c.noise_var != 16'(100 + c.slot))) begin
          fail($sformatf("index %0d: result fields", idx));
        end
        if (expect_retried.exists(idx) && c.flags.ring_retry != expect_retried[idx]) begin
          fail($sformatf("index %0d: RETRIED flag %0d", idx, c.flags.ring_retry));
        end
        if (expect_flags.exists(idx) && c.flags[4:0] != expect_flags[idx][4:0]) begin
          fail($sformatf(
               "index %0d: flags %02x want %02x", idx, c.flags[4:0], expect_flags[idx][4:0]));
        end
        if (expect_flags.exists(idx) && c.flags.all_zero != expect_flags[idx].all_zero) begin
          fail($sformatf("index %0d: ALL_ZERO flag", idx));
        end
        if (c.finish_time > time_value) fail("finish time in the future");
        if (expect_by_index[idx].encode && !(c.status inside {ST_ILLEGAL, ST_DESC_ERROR})
            && (c.flags != '0 || c.cb_crc_ok != '0 || c.max_iterations != '0
            || c.noise_var != '0 || c.timing_offset != '0
            || int'(c.num_cb) != expect_by_index[idx].num_cb
            || c.subframe != desc_by_proc[expect_by_index[idx].proc].subframe)) begin
          fail($sformatf("index %0d: encode completion fields", idx));
        end
        if (!(c.status inside {ST_ILLEGAL, ST_PROCESS_BUSY, ST_DESC_ERROR})) slot_jobs++;
        stat_expect[0]++;
        if (c.status == ST_CRC_FAIL) stat_expect[1]++;
        if (c.status inside {ST_FRONT_END_ERROR, ST_LATE, ST_DECODER_TIMEOUT, ST_PARITY_ERROR,
                             ST_OUTPUT_ERROR, ST_ABORTED, ST_INPUT_ERROR})
          stat_expect[2]++;
        expect_by_index[idx].done = 1'b1;
        expect_by_index[idx].cpl_cycle = cycle;
        expect_by_index[idx].retried = c.flags.ring_retry;
        expect_by_index[idx].slot = int'(c.slot);
        cpl_order.push_back(idx);
        completed++;
      end
      cpl_cons <= 13'((cpl_cons + 1) & ((2 << cpl_size) - 1));
    end
  end

  task automatic wait_completed(input int count, input int limit);
    int start;
    start = cycle;
    while (completed < count && cycle - start < limit) @(posedge i_clk);
    if (completed < count)
      fail($sformatf("%0d of %0d completions after %0d cycles", completed, count, limit));
  endtask

  task automatic subframe_ready(input int carrier, input int subframe, input logic bad = 1'b0);
    sf.carrier <= 2'(carrier);
    sf.subframe <= 10'(subframe);
    sf.bad <= bad;
    sf_valid <= 1'b1;
    @(posedge i_clk);
    sf_valid <= 1'b0;
  endtask

  // statistics pulses against the completions the host read since the last reset
  int stat_pulses[3] = '{0, 0, 0};
  int stat_expect[3] = '{0, 0, 0};
  int stat_tests = 0;

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      if (stat_job) stat_pulses[0]++;
      if (stat_crc_fail) stat_pulses[1]++;
      if (stat_killed) stat_pulses[2]++;
    end
  end

  task automatic check_statistics();
    if (posted != 0 && completed == posted && cpl_cons == cpl_prod) begin
      repeat (5) @(posedge i_clk);
      stat_tests++;
      if (admits != slot_jobs) begin
        fail($sformatf("%0d admission events for %0d jobs that took a slot", admits, slot_jobs));
      end
      if (stat_pulses != stat_expect) begin
        fail($sformatf(
             "statistics pulses %0d %0d %0d want %0d %0d %0d",
             stat_pulses[0],
             stat_pulses[1],
             stat_pulses[2],
             stat_expect[0],
             stat_expect[1],
             stat_expect[2]
             ));
      end
    end
    stat_pulses = '{0, 0, 0};
    stat_expect = '{0, 0, 0};
  endtask

  task automatic reset_dut(input int cpl_n, input int desc_n);
    check_statistics();
    i_rst_n <= 1'b0;
    enable  <= 1'b0;
    repeat (4) @(posedge i_clk);
    desc_size <= 4'(desc_n);
    cpl_size  <= 4'(cpl_n);
    desc_prod <= '0;
    cpl_cons  <= '0;
    expect_by_index.delete();
    expect_retried.delete();
    expect_flags.delete();
    enc_order.delete();
    enc_status_by_proc.delete();
    enc_takes = 0;
    enc_withdrawn = 0;
    rel_invalidate.delete();
    fe_order.delete();
    be_order.delete();
    fe_proc_order.delete();
    cpl_order.delete();
    read_error.delete();
    error_read_cycles.delete();
    desc_error_irq_cycles.delete();
    write_error.delete();
    writes_to.delete();
    posted = 0;
    completed = 0;
    admits = 0;
    slot_jobs = 0;
    acquires = 0;
    releases = 0;
    kills_seen = 0;
    seg_calls = 0;
    max_outstanding_writes = 0;
    for (int p = 0; p < 2048; p++) begin
      crc_fail_proc[p] = 1'b0;
      all_zero_proc[p] = 1'b0;
      output_error_proc[p] = OUT_ERR_NONE;
      fetch_error_proc[p] = 1'b0;
      write_error_proc[p] = 1'b0;
      uncombined_proc[p] = 1'b0;
    end
    i_rst_n <= 1'b1;
    @(posedge i_clk);
    enable <= 1'b1;
    repeat (2) @(posedge i_clk);
  endtask

  function automatic logic [31:0] far_deadline();
    return time_value + 32'd1_000_000;
  endfunction

  // a legal decode: QPSK, M = 10, TB 1000 bits, C = 1
  function automatic logic [255:0] good(input int proc, input int carrier, input int subframe,
                                        input logic [31:0] deadline);
    return make_desc(
        1,
        carrier,
        0,
        0,
        proc,
        subframe,
        0,
        10,
        5,
        3,
        1000,
        deadline,
        40'h30_0000_0000 + 40'(proc * 4096)
    );
  endfunction

  // an encode job: QPSK, M = 10, TB 1000 bits; allocation, reference signal, NDI and seed fields
  // hold values a decode job could not use, because an encode job ignores them
  function automatic logic [255:0] enc_desc(input int proc, input int carrier,
                                            input logic [31:0] deadline, input int num_rb = 10,
                                            input int tb = 1000, input int modulation = 0);
    desc_t d;
    logic [39:0] in_addr;
    d = desc_t'(make_desc(
        2,
        carrier,
        modulation,
        1,
        proc,
        700 + proc % 100,
        95,
        num_rb,
        0,
        15,
        tb,
        deadline,
        ENC_OUT_BASE + 40'(proc * 4096),
        15
    ));
    in_addr = ENC_IN_BASE + 40'(proc * 4096);
    d.in_addr_lo = in_addr[31:0];
    d.in_addr_hi = in_addr[39:32];
    return 256'(d);
  endfunction

  // ---------------------------------------------------------------------------------------------

  initial begin
    enable = 1'b0;
    resume = 1'b0;
    desc_size = 4'd3;
    desc_prod = '0;
    cpl_size = 4'd2;
    cpl_cons = '0;
    car_enable = 4'b1111;
    car_abort = '0;
    harq_stride = 24'h00_E000;
    harq_size = 32'h1000_0000;
    for (int i = 0; i < 16; i++) seed[i] = 31'(32'h1234_5677 * (i + 1));
    flags = '0;
    sf_bad_valid = 1'b0;
    sf_bad_carrier = '0;
    sf_bad_subframe = '0;
    sf_valid = 1'b0;
    sf = '0;
    newest_sf = '0;
    newest_sf_valid = '0;
    late_valid = 1'b0;
    late_slot = '0;
    parity_err_valid = 1'b0;
    parity_err_slot = '0;
    err_valid = 1'b0;
    err_slot = '0;
    err_reason = KILL_TIMEOUT;
    test_err_valid = 1'b0;
    test_err_slot = '0;

    test_ring_order();
    test_illegal();
    test_process_busy();
    test_dispatch_order();
    test_outstanding_and_retry();
    test_halt_resume();
    test_deadline();
    test_old_subframe();
    test_abort();
    test_kill_sources();
    test_output_error_kills();
    test_desc_error();
    test_rate_limit();
    test_bad_before_admission();
    test_kill_64();
    test_reject_credits();
    test_results_and_flags();
    test_kill_at_dispatch();
    test_evicted_subframe();
    test_ring_full();
    test_reset_mid_traffic();
    test_encode_order();
    test_encode_illegal();
    test_encode_kill();
    test_encode_after_retx();
    test_handshake_stalls();
    test_event_collisions();
    test_offer_withdraw();
    test_kill_wait();

    check_statistics();
    $display("job field checks %0d, statistics checked after %0d tests, killed bits set %0d",
             field_checks, stat_tests, killed_sets);
    if (killed_sets == 0) fail("no killed bit was ever set");
    if (stat_tests < 15) fail("too few tests ended with every completion read");
    if (field_checks < 50) fail("too few dispatched jobs checked field by field");
    if (desc_error_irq_total != error_reads_total) begin
      fail($sformatf(
           "%0d DESC_ERROR causes for %0d failed descriptor reads",
           desc_error_irq_total,
           error_reads_total
           ));
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  // admission, ring order, completion indices with wrap on both rings
  task automatic test_ring_order();
    $display("[%0d] ring order", cycle);
    reset_dut(2, 3);
    for (int j = 0; j < 12; j++) begin
      if (j % 4 == 3) crc_fail_proc[10+j] = 1'b1;
      post(good(10 + j, j % 2, 40, far_deadline()), (j % 4 == 3) ? ST_CRC_FAIL : ST_OK);
      if (j == 6) begin
        subframe_ready(0, 40);
        subframe_ready(1, 40);
      end
    end
    wait_completed(12, 20000);
    if (desc_cons != 13'd12) fail($sformatf("DESC_CONS %0d want 12", desc_cons));
    if (cpl_prod != 13'd4) fail($sformatf("CPL_PROD %0d want 12 mod 8 = 4", cpl_prod));
    if (fe_order != be_order) fail("front-end and back-end job orders differ");
    if (acquires != 12 || releases != 12) fail("acquire or release count");
    if (!idle) fail("slots left occupied");
  endtask

  // jobs through an acquire, release and segmentation port that hold their ready low at random
  task automatic test_handshake_stalls();
    $display("[%0d] handshake stalls", cycle);
    reset_dut(2, 3);
    stall_handshakes = 1'b1;
    for (int j = 0; j < 8; j++) post(good(40 + j, j % 2, 60, far_deadline()), ST_OK);
    subframe_ready(0, 60);
    subframe_ready(1, 60);
    wait_completed(8, 40000);
    stall_handshakes = 1'b0;
    if (acquires != 8 || releases != 8) fail("acquire or release count");
    if (!idle) fail("slots left occupied");
  endtask

  // every kind of illegal descriptor completes at once, with no acquire and no slot
  task automatic test_illegal();
    logic [31:0] d;
    $display("[%0d] illegal descriptors", cycle);
    reset_dut(4, 5);
    car_enable <= 4'b0111;
    d = far_deadline();
    post(make_desc(0, 0, 0, 0, 1, 7, 0, 10, 5, 3, 1000, d, 40'h1000), ST_ILLEGAL);
    post(make_desc(5, 0, 0, 0, 2, 7, 0, 10, 5, 3, 1000, d, 40'h1000), ST_ILLEGAL);
    post(make_desc(1, 3, 0, 0, 3, 7, 0, 10, 5, 3, 1000, d, 40'h1000), ST_ILLEGAL);
    post(make_desc(1, 0, 0, 0, 4, 7, 0, 7, 5, 3, 1000, d, 40'h1000), ST_ILLEGAL);
    post(make_desc(1, 0, 0, 0, 5, 7, 0, 0, 5, 3, 1000, d, 40'h1000), ST_ILLEGAL);
    post(make_desc(1, 0, 0, 0, 6, 7, 91, 10, 5, 3, 1000, d, 40'h1000), ST_ILLEGAL);
    post(make_desc(1, 0, 0, 0, 7, 7, 0, 10, 0, 3, 1000, d, 40'h1000), ST_ILLEGAL);
    post(make_desc(1, 0, 0, 0, 8, 7, 0, 10, 113, 3, 1000, d, 40'h1000), ST_ILLEGAL);
    post(make_desc(1, 0, 0, 0, 9, 7, 0, 10, 5, 12, 1000, d, 40'h1000), ST_ILLEGAL);
    post(make_desc(1, 0, 0, 0, 10, 7, 0, 10, 5, 3, 0, d, 40'h1000), ST_ILLEGAL);
    post(make_desc(1, 0, 0, 0, 11, 7, 0, 10, 5, 3, 1004, d, 40'h1000), ST_ILLEGAL);
    post(make_desc(1, 0, 0, 0, 12, 7, 0, 10, 5, 3, 1000, d, 40'h1010), ST_ILLEGAL);
    // C = 36 code blocks
    post(make_desc(1, 0, 2, 0, 13, 7, 0, 100, 5, 3, 216000, d, 40'h1000), ST_ILLEGAL);
    // K = 40 at 64QAM over 100 RBs needs E above 96 (K + 4)
    post(make_desc(1, 0, 2, 0, 14, 7, 0, 100, 5, 3, 16, d, 40'h1000), ST_ILLEGAL);
    // C = 5 code blocks do not fit a stride of 4 areas
    harq_stride <= 24'(4 * 14336);
    post(make_desc(1, 0, 0, 0, 15, 7, 0, 100, 5, 3, 30000, d, 40'h1000), ST_ILLEGAL);
    // process 9 ends past the window of 9 strides
    harq_size <= 32'(9 * 4 * 14336);
    post(make_desc(1, 0, 0, 0, 9, 7, 0, 10, 5, 3, 1000, d, 40'h1000), ST_ILLEGAL);
    wait_completed(16, 20000);
    if (acquires != 0) fail($sformatf("%0d acquires for illegal descriptors", acquires));
    if (!idle) fail("illegal descriptor took a slot");
    if (fe_order.size() != 0) fail("illegal descriptor dispatched");
    // the limits themselves are legal: process 8 fits, N_CS 11, ZC_ROOT N_ZC - 1, RB 90 + 10
    post(make_desc(1, 0, 0, 0, 8, 7, 90, 10, 112, 11, 1000, d, 40'h1000), ST_OK);
    subframe_ready(0, 7);
    wait_completed(17, 20000);
    // same NDI and another TB size on a valid process
    post(make_desc(1, 0, 0, 0, 8, 7, 0, 10, 5, 3, 2000, d, 40'h1000), ST_ILLEGAL);
    wait_completed(18, 20000);
    if (acquires != 2) fail($sformatf("acquires %0d want 2", acquires));
    if (!idle) fail("geometry-illegal descriptor kept a slot");
    harq_stride <= 24'h00_E000;
    harq_size   <= 32'h1000_0000;
    car_enable  <= 4'b1111;
  endtask

  // a process owned by a waiting job gives PROCESS_BUSY and no slot
  task automatic test_process_busy();
    $display("[%0d] process busy", cycle);
    reset_dut(4, 4);
    post(good(77, 2, 9, far_deadline()), ST_OK);
    post(good(77, 2, 9, far_deadline()), ST_PROCESS_BUSY);
    wait_completed(1, 5000);
    repeat (20) @(posedge i_clk);
    if (dut.u_admit.state_r != 0) fail("admission not idle");
    if ($countones(dut.occ_r) != 1) fail("PROCESS_BUSY took a slot");
    subframe_ready(2, 9);
    wait_completed(2, 5000);
  endtask

  // oldest subframe end first, then ring order
  task automatic test_dispatch_order();
    int want[$];
    $display("[%0d] dispatch order", cycle);
    reset_dut(4, 4);
    fe_ready_en <= 1'b0;
    post(good(100, 0, 5, far_deadline()), ST_OK);
    post(good(101, 1, 7, far_deadline()), ST_OK);
    post(good(102, 0, 5, far_deadline()), ST_OK);
    post(good(103, 1, 7, far_deadline()), ST_OK);
    post(good(104, 0, 6, far_deadline()), ST_OK);
    repeat (400) @(posedge i_clk);
    subframe_ready(1, 7);
    repeat (5) @(posedge i_clk);
    subframe_ready(0, 5);
    repeat (5) @(posedge i_clk);
    subframe_ready(0, 6);
    // a job admitted after its subframe is ready goes behind the older ones of that subframe
    post(good(105, 0, 5, far_deadline()), ST_OK);
    repeat (300) @(posedge i_clk);
    fe_ready_en <= 1'b1;
    wait_completed(6, 20000);
    want = '{101, 103, 100, 102, 105, 104};
    if (fe_proc_order != want) begin
      fail("dispatch order");
      foreach (fe_proc_order[i]) $display("  dispatched %0d", fe_proc_order[i]);
    end
    if (fe_order != be_order) fail("front-end and back-end job orders differ");
  endtask

  // up to four completion writes in flight; a single error is retried with RETRIED set
  task automatic test_outstanding_and_retry();
    logic [12:0] mask;
    $display("[%0d] outstanding writes and retry", cycle);
    reset_dut(4, 4);
    mem_latency = 120;
    run_cycles  = 10;
    fe_ready_en <= 1'b0;
    for (int j = 0; j < 10; j++) post(good(200 + j, 3, 11, far_deadline()), ST_OK);
    // second completion entry fails once, the fifth fails four times and then succeeds
    write_error[(CPL_BASE+40'(1*32))>>5] = 1;
    write_error[(CPL_BASE+40'(4*32))>>5] = 4;
    expect_retried[1] = 1'b1;
    repeat (2000) @(posedge i_clk);
    subframe_ready(3, 11);
    fe_ready_en <= 1'b1;
    wait_completed(10, 30000);
    if (max_outstanding_writes != 4) begin
      fail($sformatf("max outstanding completion writes %0d want 4", max_outstanding_writes));
    end
    if (writes_to[(CPL_BASE+40'(1*32))>>5] != 2) fail("entry 1 write count");
    if (writes_to[(CPL_BASE+40'(4*32))>>5] != 5) fail("entry 4 write count");
    if (cpl_halted) fail("halted after four errors");
    mask = 13'((1 << cpl_size) - 1);
    if (cpl_order.size() != 10) fail("completion count");
    mem_latency = 20;
    run_cycles  = 100;
  endtask

  // five failed writes halt the ring with the completion held; resume writes it
  task automatic test_halt_resume();
    int halt_irq;
    $display("[%0d] halt and resume", cycle);
    reset_dut(4, 4);
    post(good(300, 0, 3, far_deadline()), ST_OK);
    post(good(301, 0, 3, far_deadline()), ST_OK);
    write_error[(CPL_BASE+40'(0*32))>>5] = 5;
    subframe_ready(0, 3);
    halt_irq = 0;
    for (int t = 0; t < 3000 && !cpl_halted; t++) begin
      @(posedge i_clk);
      if (irq_cause[1]) halt_irq++;
    end
    repeat (300) @(posedge i_clk);
    if (!cpl_halted) fail("ring not halted after five errors");
    if (halt_irq != 1) fail("CPL_HALT cause");
    if (cpl_prod != 0 || completed != 0) fail("completion written past a failed entry");
    expect_retried[0] = 1'b1;
    resume <= 1'b1;
    @(posedge i_clk);
    resume <= 1'b0;
    wait_completed(2, 3000);
    if (cpl_halted) fail("still halted after resume");
    if (writes_to[(CPL_BASE+40'(0*32))>>5] != 6) fail("held entry write count");
  endtask

  // deadline passes while the job waits for its subframe
  task automatic test_deadline();
    int start;
    int idx;
    $display("[%0d] deadline", cycle);
    reset_dut(4, 4);
    start = cycle;
    post(good(400, 1, 20, time_value + 32'd600), ST_LATE);
    post(good(401, 1, 21, far_deadline()), ST_OK);
    wait_completed(1, 3000);
    idx = cpl_order[0];
    if (expect_by_index[idx].cpl_cycle - start < 600) fail("LATE before the deadline");
    if (expect_by_index[idx].cpl_cycle - start > 600 + 64 + 200) fail("LATE too long after");
    if (rel_invalidate[400] != 1) fail("late job's process not invalidated");
    // deadline across the counter wrap: time near 2^32 is handled by the modular compare
    post(good(402, 1, 22, 32'h8000_0000 + time_value), ST_OK);
    subframe_ready(1, 21);
    subframe_ready(1, 22);
    wait_completed(3, 5000);
    if (rel_invalidate[401] != 0) fail("finished job's process invalidated");
  endtask

  // a subframe 2 to 511 behind the carrier's newest is LATE at once; newer ones wait
  task automatic test_old_subframe();
    $display("[%0d] old subframe", cycle);
    reset_dut(4, 4);
    newest_sf[2] <= 10'd100;
    newest_sf_valid[2] <= 1'b1;
    // subframe 98 is still in the ready table, but two behind the newest: never dispatched
    subframe_ready(2, 98);
    post(good(500, 2, 98, far_deadline()), ST_LATE);
    post(good(501, 2, 99, far_deadline()), ST_OK);
    post(good(502, 2, 101, far_deadline()), ST_OK);
    post(good(503, 2, 100 - 511 + 1024, far_deadline()), ST_LATE);
    post(good(504, 2, 100 - 512 + 1024, far_deadline()), ST_OK);
    wait_completed(2, 3000);
    repeat (500) @(posedge i_clk);
    if (completed != 2) fail("a waiting job ended early");
    subframe_ready(2, 99);
    subframe_ready(2, 101);
    subframe_ready(2, 100 - 512 + 1024);
    wait_completed(5, 5000);
    foreach (fe_proc_order[i]) if (fe_proc_order[i] == 500) fail("stale job dispatched");
    // a waiting job falls two behind when the carrier moves on
    post(good(505, 2, 103, far_deadline()), ST_LATE);
    repeat (300) @(posedge i_clk);
    if (completed != 5) fail("job ahead of the newest subframe ended early");
    newest_sf[2] <= 10'd105;
    wait_completed(6, 200);
    newest_sf_valid[2] <= 1'b0;
  endtask

  // abort kills every job of the carrier, waiting or running; others finish normally
  task automatic test_abort();
    int abort_cycle;
    $display("[%0d] carrier abort", cycle);
    reset_dut(5, 5);
    run_cycles = 3000;
    for (int j = 0; j < 4; j++) post(good(600 + j, 2, 30, far_deadline()), ST_ABORTED);
    for (int j = 0; j < 3; j++) post(good(610 + j, 2, 31, far_deadline()), ST_ABORTED);
    for (int j = 0; j < 3; j++) post(good(620 + j, 1, 30, far_deadline()), ST_OK);
    subframe_ready(2, 30);
    subframe_ready(1, 30);
    repeat (800) @(posedge i_clk);
    abort_cycle = cycle;
    car_abort[2] <= 1'b1;
    @(posedge i_clk);
    car_abort[2] <= 1'b0;
    wait_completed(7, 4000);
    foreach (expect_by_index[i]) begin
      if (expect_by_index[i].status == ST_ABORTED
          && expect_by_index[i].cpl_cycle - abort_cycle > 4000)
        fail("abort completion too late");
    end
    for (int j = 0; j < 4; j++) if (rel_invalidate[600+j] != 1) fail("aborted not invalidated");
    run_cycles = 100;
    wait_completed(10, 20000);
  endtask

  // late report from the re store, decoder timeout and parity, ingress bad subframe
  task automatic test_kill_sources();
    $display("[%0d] kill sources", cycle);
    reset_dut(4, 4);
    run_cycles = 2000;
    post(good(700, 0, 50, far_deadline()), ST_LATE);
    post(good(701, 0, 50, far_deadline()), ST_DECODER_TIMEOUT);
    post(good(702, 0, 50, far_deadline()), ST_PARITY_ERROR);
    post(good(703, 0, 50, far_deadline()), ST_PARITY_ERROR);
    post(good(704, 3, 51, far_deadline()), ST_FRONT_END_ERROR);
    post(good(705, 3, 52, far_deadline()), ST_FRONT_END_ERROR);
    subframe_ready(0, 50);
    repeat (300) @(posedge i_clk);
    late_valid <= 1'b1;
    late_slot  <= 6'(fe_order[0]);
    @(posedge i_clk);
    late_valid <= 1'b0;
    err_valid  <= 1'b1;
    err_slot   <= 6'(fe_order[1]);
    err_reason <= KILL_TIMEOUT;
    @(posedge i_clk);
    err_slot   <= 6'(fe_order[2]);
    err_reason <= KILL_PARITY;
    @(posedge i_clk);
    err_valid <= 1'b0;
    parity_err_valid <= 1'b1;
    parity_err_slot <= 6'(fe_order[3]);
    @(posedge i_clk);
    parity_err_valid <= 1'b0;
    sf_bad_valid <= 1'b1;
    sf_bad_carrier <= 2'd3;
    sf_bad_subframe <= 10'd51;
    @(posedge i_clk);
    sf_bad_valid <= 1'b0;
    subframe_ready(3, 52, 1'b1);
    wait_completed(6, 4000);
    if (kills_seen != 6) fail($sformatf("kill pulses %0d want 6", kills_seen));
    run_cycles = 100;
  endtask

  function automatic int slot_of_proc(input int proc);
    for (int s = 0; s < 64; s++) if (dut.occ_r[s] && slot_proc[s] == proc) return s;
    return -1;
  endfunction

  // kill requests of mh_crc alone, in the cycle of another source's request for the same job or
  // for another job, and one cycle before or in the cycle of the job's result
  task automatic test_output_error_kills();
    int slot[6];
    $display("[%0d] output error kills", cycle);
    reset_dut(4, 4);
    run_cycles = 2000;
    post(good(1900, 0, 60, far_deadline()), ST_OUTPUT_ERROR);
    post(good(1901, 0, 60, far_deadline()), ST_DECODER_TIMEOUT);
    post(good(1902, 0, 60, far_deadline()), ST_OUTPUT_ERROR);
    post(good(1903, 0, 60, far_deadline()), ST_OUTPUT_ERROR);
    post(good(1904, 0, 60, far_deadline()), ST_PARITY_ERROR);
    post(good(1905, 1, 61, far_deadline()), ST_ABORTED);
    subframe_ready(0, 60);
    subframe_ready(1, 61);
    repeat (300) @(posedge i_clk);
    for (int j = 0; j < 6; j++) begin
      slot[j] = slot_of_proc(1900 + j);
      if (slot[j] < 0) fail($sformatf("process %0d holds no dispatched slot", 1900 + j));
    end
    // alone
    test_err_valid <= 1'b1;
    test_err_slot  <= 6'(slot[0]);
    @(posedge i_clk);
    // with the decoder's watchdog for the same job
    test_err_slot <= 6'(slot[1]);
    err_valid <= 1'b1;
    err_slot <= 6'(slot[1]);
    err_reason <= KILL_TIMEOUT;
    @(posedge i_clk);
    // with a late report for the same job
    err_valid <= 1'b0;
    test_err_slot <= 6'(slot[2]);
    late_valid <= 1'b1;
    late_slot <= 6'(slot[2]);
    @(posedge i_clk);
    // with a staging parity error of another job
    late_valid <= 1'b0;
    test_err_slot <= 6'(slot[3]);
    parity_err_valid <= 1'b1;
    parity_err_slot <= 6'(slot[4]);
    @(posedge i_clk);
    // with the abort of the job's carrier
    parity_err_valid <= 1'b0;
    test_err_slot <= 6'(slot[5]);
    car_abort[1] <= 1'b1;
    @(posedge i_clk);
    test_err_valid <= 1'b0;
    car_abort[1] <= 1'b0;
    wait_completed(6, 4000);
    if (kills_seen != 6) fail($sformatf("kill pulses %0d want 6", kills_seen));
    for (int j = 0; j < 6; j++) begin
      if (rel_invalidate[1900+j] != 1) fail($sformatf("process %0d not invalidated", 1900 + j));
    end

    // the request one cycle before the result is registered with it and decides the status;
    // a request in the cycle of the result comes after it and changes nothing
    output_error_proc[1910] = OUT_ERR_RESULT_NEXT;
    output_error_proc[1911] = OUT_ERR_RESULT_SAME;
    post(good(1910, 2, 62, far_deadline()), ST_OUTPUT_ERROR);
    post(good(1911, 2, 62, far_deadline()), ST_OK);
    subframe_ready(2, 62);
    wait_completed(8, 8000);
    if (kills_seen != 7) fail($sformatf("kill pulses %0d want 7", kills_seen));
    if (rel_invalidate[1910] != 1 || rel_invalidate[1911] != 0) fail("output error release");
    run_cycles = 100;
  endtask

  // a failed read raises the DESC_ERROR cause once, whether admission is busy or idle
  task automatic test_desc_error();
    int entry[2];
    $display("[%0d] descriptor read error", cycle);
    reset_dut(4, 4);
    read_error[(DESC_BASE+40'(1*32))>>5] = 1;
    read_error[(DESC_BASE+40'(3*32))>>5] = 1;
    post(good(800, 0, 60, far_deadline()), ST_OK);
    post(good(801, 0, 60, far_deadline()), ST_DESC_ERROR);
    post(good(802, 0, 60, far_deadline()), ST_OK);
    subframe_ready(0, 60);
    wait_completed(3, 5000);
    repeat (200) @(posedge i_clk);
    if (dut.u_admit.state_r != 0) fail("admission not idle");
    post(good(803, 0, 61, far_deadline()), ST_DESC_ERROR);
    wait_completed(4, 5000);
    repeat (50) @(posedge i_clk);
    if (acquires != 2) fail("acquire for a failed descriptor read");
    entry = '{1, 3};
    if (error_read_cycles.size() != 2 || desc_error_irq_cycles.size() != 2) begin
      fail($sformatf(
           "%0d DESC_ERROR causes for %0d failed reads, want 2 and 2",
           desc_error_irq_cycles.size(),
           error_read_cycles.size()
           ));
    end else begin
      foreach (entry[k]) begin
        if (desc_error_irq_cycles[k] <= error_read_cycles[k]
            || desc_error_irq_cycles[k] > expect_by_index[entry[k]].cpl_cycle) begin
          fail($sformatf(
               "DESC_ERROR cause of entry %0d at %0d, read at %0d, completion at %0d",
               entry[k],
               desc_error_irq_cycles[k],
               error_read_cycles[k],
               expect_by_index[entry[k]].cpl_cycle
               ));
        end
      end
    end
  endtask

  // E_r at and just past 96 (K_r + 4), with the status taken from the rule; the second pass
  // leaves the rule to mh_ctl alone
  task automatic test_rate_limit();
    int tb[9];
    int modulation[9];
    int num_rb[9];
    int admitted;
    $display("[%0d] rate limit", cycle);
    tb = '{32, 24, 24, 872, 136, 16, 376, 120, 24};
    modulation = '{0, 0, 3, 2, 1, 2, 2, 1, 2};
    num_rb = '{20, 15, 4, 100, 27, 5, 45, 25, 6};
    for (int pass = 0; pass < 2; pass++) begin
      reset_dut(4, 4);
      seg_rate_rule = (pass == 0);
      admitted = 0;
      foreach (tb[i]) begin
        int margin;
        int proc;
        margin = rate_margin(tb[i], 2 + 2 * modulation[i], num_rb[i]);
        // each case lies above 96 (K - 4) and at most 192 past 96 (K + 4)
        if (margin <= -768 || margin > 192) begin
          fail($sformatf("rate case %0d is %0d from the limit", i, margin));
        end
        if (margin <= 0) admitted++;
        proc = 1700 + 20 * pass + i;
        post(make_desc(
             1,
             1,
             modulation[i],
             0,
             proc,
             120,
             0,
             num_rb[i],
             5,
             3,
             tb[i],
             far_deadline(),
             40'h30_0000_0000 + 40'(proc * 4096)
             ), (margin <= 0) ? ST_OK : ST_ILLEGAL);
      end
      if (admitted != 5) fail($sformatf("%0d of 9 rate cases legal, want 5", admitted));
      subframe_ready(1, 120);
      wait_completed(9, 20000);
      if (acquires != admitted) fail($sformatf("acquires %0d want %0d", acquires, admitted));
      if (fe_order.size() != admitted) fail("rate case dispatch count");
      seg_rate_rule = 1'b1;
    end
  endtask

  task automatic bad_event(input int carrier, input int subframe);
    sf_bad_carrier <= 2'(carrier);
    sf_bad_subframe <= 10'(subframe);
    sf_bad_valid <= 1'b1;
    @(posedge i_clk);
    sf_bad_valid <= 1'b0;
  endtask

  // a job admitted after its subframe was reported bad ends FRONT_END_ERROR without running
  task automatic test_bad_before_admission();
    $display("[%0d] bad subframe before admission", cycle);
    reset_dut(4, 4);
    // carrier 2: two newer ingress reports push subframe 40 out of the bad table, so only the
    // re store's bad event still names it
    bad_event(2, 40);
    subframe_ready(2, 40, 1'b1);
    bad_event(2, 41);
    bad_event(2, 42);
    // carrier 0: the ingress report alone
    bad_event(0, 7);
    repeat (10) @(posedge i_clk);
    post(good(1800, 2, 40, far_deadline()), ST_FRONT_END_ERROR);
    post(good(1801, 0, 7, far_deadline()), ST_FRONT_END_ERROR);
    post(good(1802, 2, 43, far_deadline()), ST_OK);
    wait_completed(2, 4000);
    subframe_ready(2, 43);
    wait_completed(3, 5000);
    if (acquires != 3) fail($sformatf("acquires %0d want 3", acquires));
    foreach (fe_proc_order[i]) begin
      if (fe_proc_order[i] != 1802)
        fail($sformatf("job %0d of a bad subframe dispatched", fe_proc_order[i]));
    end
    if (fe_proc_order.size() != 1) fail("good job not dispatched");
    if (rel_invalidate[1800] != 1 || rel_invalidate[1801] != 1) fail("bad job not invalidated");
  endtask

  // 64 waiting jobs aborted at once, each completion within 4,000 cycles on a 120-cycle memory
  task automatic test_kill_64();
    int abort_cycle;
    int worst;
    $display("[%0d] kill of 64 waiting jobs", cycle);
    reset_dut(7, 7);
    mem_latency = 120;
    for (int j = 0; j < 64; j++) post(good(900 + j, 1, 70, far_deadline()), ST_ABORTED);
    // one more descriptor waits for a slot
    post(good(1000, 0, 71, far_deadline()), ST_OK);
    for (int t = 0; t < 40000 && $countones(dut.occ_r) < 64; t++) @(posedge i_clk);
    if ($countones(dut.occ_r) != 64) fail("64 slots not filled");
    repeat (100) @(posedge i_clk);
    if (acquires != 64) fail("a descriptor admitted without a free slot");
    abort_cycle = cycle;
    car_abort[1] <= 1'b1;
    @(posedge i_clk);
    car_abort[1] <= 1'b0;
    wait_completed(64, 4000);
    worst = 0;
    foreach (expect_by_index[i]) begin
      if (expect_by_index[i].status == ST_ABORTED && expect_by_index[i].done
          && expect_by_index[i].cpl_cycle - abort_cycle > worst) begin
        worst = expect_by_index[i].cpl_cycle - abort_cycle;
      end
    end
    $display("  last aborted completion read by the host %0d cycles after the abort", worst);
    if (worst > 4000) fail("abort completion later than 4,000 cycles");
    subframe_ready(0, 71);
    wait_completed(65, 5000);
    mem_latency = 20;
  endtask

  // one rejected descriptor of each kind: field checks, segmentation and rate rule, a refused
  // acquire on the holder's process, a failed read
  task automatic post_rejected(input int kind, input int proc, input int holder,
                               input logic holder_owned);
    logic [31:0] d;
    d = far_deadline();
    case (kind)
      0: post(make_desc(0, 0, 0, 0, proc, 7, 0, 10, 5, 3, 1000, d, 40'h1000), ST_ILLEGAL);
      1: post(make_desc(1, 0, 0, 0, proc, 7, 0, 7, 5, 3, 1000, d, 40'h1000), ST_ILLEGAL);
      2: post(make_desc(1, 0, 0, 0, proc, 7, 91, 10, 5, 3, 1000, d, 40'h1000), ST_ILLEGAL);
      3: post(make_desc(1, 0, 0, 0, proc, 7, 0, 10, 5, 12, 1000, d, 40'h1000), ST_ILLEGAL);
      4: post(make_desc(1, 0, 0, 0, proc, 7, 0, 10, 5, 3, 1004, d, 40'h1000), ST_ILLEGAL);
      5: post(make_desc(1, 0, 2, 0, proc, 7, 0, 100, 5, 3, 216000, d, 40'h1000), ST_ILLEGAL);
      6: post(make_desc(1, 0, 2, 0, proc, 7, 0, 100, 5, 3, 16, d, 40'h1000), ST_ILLEGAL);
      7: begin
        // While the holder waits, its own descriptor is posted again, because the holder's
        // dispatch is checked against the last descriptor posted for its process.
        // Once the holder has completed, its process is VALID, so the same NDI with another TB
        // size is refused at the acquire.
        if (holder_owned) post(good(holder, 0, 130, d), ST_PROCESS_BUSY);
        else post(make_desc(1, 0, 0, 0, holder, 7, 0, 10, 5, 3, 2000, d, 40'h1000), ST_ILLEGAL);
      end
      default: begin
        read_error[next_desc_word()] = 1;
        post(good(proc, 0, 7, d), ST_DESC_ERROR);
      end
    endcase
  endtask

  // 100 rejected descriptors in one run, one at a time and back to back, then 64 waiting jobs
  // that take every slot while a 65th waits in the ring
  task automatic test_reject_credits();
    localparam int HOLDER = 1950;
    int refused;
    int done;
    int admits_before;
    int acquires_before;
    logic [12:0] cons_mask;
    logic [12:0] want_cons;
    int want_order[$];
    $display("[%0d] slot credits after rejections", cycle);
    reset_dut(7, 7);
    cons_mask = 13'((2 << desc_size) - 1);
    refused = 0;

    // one at a time, with a waiting job holding a slot and its process
    post(good(HOLDER, 0, 130, far_deadline()), ST_OK);
    for (int j = 0; j < 50; j++) begin
      post_rejected(j % 9, 1000 + j, HOLDER, 1'b1);
      if (j % 9 == 7) refused++;
      wait_completed(j + 1, 3000);
      if (completed != j + 1) return;
    end
    if (slots_used != 7'd1) fail($sformatf("slots in use %0d want 1", slots_used));
    subframe_ready(0, 130);
    wait_completed(51, 5000);
    if (completed != 51) return;

    // back to back
    for (int j = 0; j < 50; j++) begin
      post_rejected(j % 9, 1050 + j, HOLDER, 1'b0);
      if (j % 9 == 7) refused++;
    end
    wait_completed(101, 20000);
    if (completed != 101) return;
    repeat (20) @(posedge i_clk);
    if (!idle || slots_used != 0) fail("rejected descriptor kept a slot");
    if (desc_cons != 13'(101)) fail($sformatf("DESC_CONS %0d want 101", desc_cons));
    if (acquires != 1 + refused || releases != 1) begin
      fail($sformatf(
           "acquires %0d releases %0d want %0d and 1", acquires, releases, 1 + refused));
    end

    // 64 waiting jobs fill the slots, the 65th is not fetched
    done = completed;
    admits_before = admits;
    acquires_before = acquires;
    want_cons = 13'((posted + 64) & int'(cons_mask));
    for (int j = 0; j < 65; j++) post(good(1100 + j, 1, 131, far_deadline()), ST_OK);
    for (int t = 0; t < 20000 && admits - admits_before < 64; t++) @(posedge i_clk);
    repeat (500) @(posedge i_clk);
    if (admits - admits_before != 64) begin
      fail($sformatf("%0d of 64 waiting jobs admitted", admits - admits_before));
    end
    if (acquires - acquires_before != 64) begin
      fail($sformatf("%0d acquires for 64 waiting jobs", acquires - acquires_before));
    end
    if (slots_used != 7'd64) fail($sformatf("slots in use %0d want 64", slots_used));
    if (desc_cons != want_cons) begin
      fail($sformatf("DESC_CONS %0d want %0d with every slot held", desc_cons, want_cons));
    end
    if (completed != done) fail("waiting job completed before its subframe was ready");

    subframe_ready(1, 131);
    wait_completed(posted, 20000);
    repeat (20) @(posedge i_clk);
    if (!idle || slots_used != 0) fail("slots left occupied");
    if (desc_cons != 13'(posted & int'(cons_mask))) fail("descriptors left in the ring");
    if (acquires != 66 + refused || releases != 66) begin
      fail($sformatf(
           "acquires %0d releases %0d want %0d and 66", acquires, releases, 66 + refused));
    end
    if (fe_order.size() != 66) fail($sformatf("%0d jobs dispatched want 66", fe_order.size()));
    if (fe_order != be_order) fail("front-end and back-end job orders differ");
    want_order = '{HOLDER};
    for (int j = 0; j < 65; j++) want_order.push_back(1100 + j);
    if (fe_proc_order != want_order) fail("dispatch order after the rejections");
  endtask

  // completion status and flags from the result, the acquire answer and the harq flags
  task automatic test_results_and_flags();
    cpl_flags_t f;
    $display("[%0d] results and flags", cycle);
    reset_dut(4, 4);
    output_error_proc[1101] = OUT_ERR_KILL;
    all_zero_proc[1102] = 1'b1;
    fetch_error_proc[1103] = 1'b1;
    write_error_proc[1103] = 1'b1;
    post(good(1100, 0, 80, far_deadline()), ST_OK);
    post(good(1101, 0, 80, far_deadline()), ST_OUTPUT_ERROR);
    post(good(1102, 0, 80, far_deadline()), ST_CRC_FAIL);
    post(good(1103, 0, 80, far_deadline()), ST_OK);
    f = '0;
    expect_flags[0] = f;
    expect_flags[1] = f;
    f.all_zero = 1'b1;
    expect_flags[2] = f;
    f = '0;
    f.fetch_error = 1'b1;
    f.write_error = 1'b1;
    expect_flags[3] = f;
    subframe_ready(0, 80);
    wait_completed(4, 5000);
    if (rel_invalidate[1100] != 0 || rel_invalidate[1101] != 1) fail("output error release");
    // same process, same NDI and TB size: a retransmission
    post(good(1100, 0, 81, far_deadline()), ST_OK);
    f = '0;
    f.mode_retx = 1'b1;
    expect_flags[4] = f;
    subframe_ready(0, 81);
    wait_completed(5, 5000);
    // a retransmission that combined nothing reports no RETX
    uncombined_proc[1100] = 1'b1;
    post(good(1100, 0, 82, far_deadline()), ST_OK);
    expect_flags[5] = '0;
    subframe_ready(0, 82);
    wait_completed(6, 5000);
  endtask

  // reset with jobs in every state, then a clean start
  task automatic test_reset_mid_traffic();
    $display("[%0d] reset in mid-traffic", cycle);
    reset_dut(3, 3);
    mem_latency = 60;
    run_cycles  = 400;
    for (int j = 0; j < 8; j++) post(good(1200 + j, j % 2, 90, far_deadline()), ST_OK);
    subframe_ready(0, 90);
    repeat (300) @(posedge i_clk);
    if (fe_order.size() == 0 || idle) fail("no traffic before the reset");
    reset_dut(3, 3);
    if (!idle || desc_cons != 0 || cpl_prod != 0 || cpl_halted) fail("state after reset");
    // nothing is fetched while the ring is disabled
    enable <= 1'b0;
    post(good(1300, 2, 95, far_deadline()), ST_OK);
    repeat (200) @(posedge i_clk);
    if (desc_cons != 0) fail("descriptor fetched while disabled");
    enable <= 1'b1;
    post(good(1301, 2, 95, far_deadline()), ST_OK);
    subframe_ready(2, 95);
    wait_completed(2, 5000);
    repeat (500) @(posedge i_clk);
    if (completed != 2) fail("stale completion after reset");
    mem_latency = 20;
    run_cycles  = 100;
  endtask

  // a job killed as it enters the front end, with the unit's busy bit one cycle later
  // than the other stand-ins
  task automatic test_kill_at_dispatch();
    int n;
    $display("[%0d] kill at dispatch", cycle);
    reset_dut(4, 4);
    busy_delay = 1;
    post(good(1400, 1, 100, far_deadline()), ST_LATE);
    post(good(1401, 1, 100, far_deadline()), ST_OK);
    n = fe_order.size();
    subframe_ready(1, 100);
    while (fe_order.size() == n) @(posedge i_clk);
    late_valid <= 1'b1;
    late_slot  <= 6'(fe_order[n]);
    @(posedge i_clk);
    late_valid <= 1'b0;
    wait_completed(2, 5000);
    busy_delay = 0;
  endtask

  // a ready subframe evicted by two newer ones is not dispatched any more
  task automatic test_evicted_subframe();
    $display("[%0d] evicted subframe", cycle);
    reset_dut(4, 4);
    fe_ready_en <= 1'b0;
    post(good(1500, 0, 10, far_deadline()), ST_OK);
    post(good(1501, 0, 10, time_value + 32'd3000), ST_LATE);
    while ($countones(dut.occ_r) != 2) @(posedge i_clk);
    subframe_ready(0, 10);
    repeat (50) @(posedge i_clk);
    subframe_ready(0, 11);
    subframe_ready(0, 12);
    repeat (50) @(posedge i_clk);
    fe_ready_en <= 1'b1;
    wait_completed(2, 6000);
    if (fe_proc_order.size() != 1) begin
      fail("job of an evicted subframe dispatched");
      foreach (fe_proc_order[i]) $display("  dispatched %0d", fe_proc_order[i]);
    end
  endtask

  // no completion is written while the ring is full
  task automatic test_ring_full();
    $display("[%0d] completion ring full", cycle);
    reset_dut(2, 3);
    consume_en <= 1'b0;
    for (int j = 0; j < 6; j++) post(good(1600 + j, 3, 110, far_deadline()), ST_OK);
    subframe_ready(3, 110);
    repeat (3000) @(posedge i_clk);
    if (cpl_prod != 13'd4) fail($sformatf("CPL_PROD %0d with a full ring of 4", cpl_prod));
    for (int e = 0; e < 4; e++) begin
      if (writes_to[(CPL_BASE+40'(e*32))>>5] != 1) fail("entry written twice while full");
    end
    consume_en <= 1'b1;
    wait_completed(6, 3000);
  endtask

  // encode jobs go to the encoder in ring order and never hold up decode jobs; subframe
  // events leave them alone, and they touch no process
  task automatic test_encode_order();
    int want[$];
    $display("[%0d] encode order", cycle);
    reset_dut(4, 4);
    enc_ready_en <= 1'b0;
    enc_status_by_proc[1903] = ST_INPUT_ERROR;
    enc_status_by_proc[1904] = ST_OUTPUT_ERROR;
    // a harq window far too small for any process: encode jobs do not check it
    harq_size <= 32'h0000_0200;
    post(enc_desc(1901, 0, far_deadline()), ST_OK);
    harq_size <= 32'h1000_0000;
    post(good(1951, 0, 60, far_deadline()), ST_OK);
    post(enc_desc(1902, 1, far_deadline(), 100, 30000, 2), ST_OK);
    post(good(1952, 0, 60, far_deadline()), ST_OK);
    post(enc_desc(1903, 3, far_deadline()), ST_INPUT_ERROR);
    post(enc_desc(1904, 0, far_deadline()), ST_OUTPUT_ERROR);
    post(enc_desc(1905, 2, far_deadline()), ST_OK);
    // a bad, a stale and a ready subframe of an encode job's carrier and subframe number
    subframe_ready(0, 60);
    bad_event(0, 701);
    subframe_ready(2, 705, 1'b1);
    newest_sf[1] <= 10'd750;
    newest_sf_valid[1] <= 1'b1;
    wait_completed(2, 5000);
    repeat (200) @(posedge i_clk);
    if (enc_takes != 0) fail("encode job taken while the encoder was not ready");
    if (slots_used != 7'd5) fail($sformatf("slots in use %0d want 5", slots_used));
    enc_ready_en <= 1'b1;
    wait_completed(7, 20000);
    want = '{1901, 1902, 1903, 1904, 1905};
    if (enc_order != want) begin
      fail("encode order");
      foreach (enc_order[i]) $display("  encoded %0d", enc_order[i]);
    end
    if (acquires != 2 || releases != 2) begin
      fail($sformatf("acquires %0d releases %0d want 2 and 2", acquires, releases));
    end
    if (fe_order.size() != 2) fail("encode job dispatched to the front end");
    if (kills_seen != 0) fail("subframe event killed an encode job");
    if (!idle || slots_used != 0) fail("slots left occupied");
    newest_sf_valid[1] <= 1'b0;
  endtask

  // An encode job takes the slot of a combined retransmission. The harq stand-in clears the
  // slot's combined bit only at the admission event, so without the event the completion
  // builder would see the bit for the encode job.
  task automatic test_encode_after_retx();
    cpl_flags_t f;
    $display("[%0d] encode job in the slot of a combined retransmission", cycle);
    reset_dut(4, 4);
    post(good(1100, 0, 90, far_deadline()), ST_OK);
    expect_flags[0] = '0;
    subframe_ready(0, 90);
    wait_completed(1, 5000);
    post(good(1100, 0, 91, far_deadline()), ST_OK);
    f = '0;
    f.mode_retx = 1'b1;
    expect_flags[1] = f;
    subframe_ready(0, 91);
    wait_completed(2, 5000);
    if (combined[0] !== 1'b1) fail("combined bit of slot 0 not set by the retransmission");
    post(enc_desc(1921, 0, far_deadline()), ST_OK);
    wait_completed(3, 20000);
    for (int i = 0; i < 3; i++) begin
      if (expect_by_index[i].slot != 0) begin
        fail($sformatf("index %0d completed in slot %0d, want 0", i, expect_by_index[i].slot));
      end
    end
    if (combined[0] !== 1'b0) fail("combined bit of slot 0 left set by the encode job");
  endtask

  // illegal encode descriptors; the checks an encode job skips are covered by the jobs above
  task automatic test_encode_illegal();
    desc_t d;
    $display("[%0d] illegal encode descriptors", cycle);
    reset_dut(4, 4);
    car_enable <= 4'b1011;
    post(enc_desc(1910, 2, far_deadline()), ST_ILLEGAL);
    post(enc_desc(1911, 0, far_deadline(), 7), ST_ILLEGAL);
    post(enc_desc(1912, 0, far_deadline(), 10, 1004), ST_ILLEGAL);
    d = desc_t'(enc_desc(1913, 0, far_deadline()));
    d.in_addr_lo[4] = 1'b1;
    post(256'(d), ST_ILLEGAL);
    d = desc_t'(enc_desc(1914, 0, far_deadline()));
    d.out_addr_lo[3] = 1'b1;
    post(256'(d), ST_ILLEGAL);
    // K = 40 at 64QAM over 100 RBs: E above 96 (K + 4)
    post(enc_desc(1915, 0, far_deadline(), 100, 16, 2), ST_ILLEGAL);
    post(enc_desc(1916, 0, far_deadline(), 100, 216000, 2), ST_ILLEGAL);
    post(enc_desc(1917, 3, far_deadline()), ST_OK);
    wait_completed(8, 20000);
    if (enc_order.size() != 1 || acquires != 0) fail("illegal encode job admitted");
    car_enable <= 4'b1111;
  endtask

  // deadline and carrier abort end encode jobs waiting, offered and inside the encoder, each
  // within 4,000 cycles; the encoder never gets a job after its kill
  task automatic test_encode_kill();
    int start;
    int abort_cycle;
    $display("[%0d] encode kill", cycle);
    reset_dut(4, 4);
    enc_ready_en <= 1'b0;
    start = cycle;
    post(enc_desc(1920, 0, time_value + 32'd600), ST_LATE);
    post(enc_desc(1921, 2, far_deadline()), ST_ABORTED);
    post(enc_desc(1922, 2, far_deadline()), ST_ABORTED);
    post(enc_desc(1923, 1, far_deadline()), ST_OK);
    wait_completed(1, 3000);
    if (expect_by_index[cpl_order[0]].cpl_cycle - start < 600) fail("LATE before the deadline");
    if (expect_by_index[cpl_order[0]].cpl_cycle - start > 600 + 64 + 200) fail("LATE too late");
    repeat (100) @(posedge i_clk);
    abort_cycle = cycle;
    car_abort[2] <= 1'b1;
    @(posedge i_clk);
    car_abort[2] <= 1'b0;
    wait_completed(3, 4000);
    if (cycle - abort_cycle > 4000) fail("encode abort completion too late");
    enc_ready_en <= 1'b1;
    wait_completed(4, 4000);
    if (enc_order.size() != 1 || enc_order[0] != 1923) fail("killed encode job handed over");
    if (enc_withdrawn != 2) fail($sformatf("%0d offers withdrawn, want 2", enc_withdrawn));
    // a job inside the encoder is aborted through the busy bitmap
    enc_cycles = 20000;
    post(enc_desc(1924, 3, far_deadline()), ST_ABORTED);
    post(enc_desc(1925, 3, far_deadline()), ST_ABORTED);
    post(enc_desc(1926, 3, far_deadline()), ST_ABORTED);
    post(good(1960, 3, 200, far_deadline()), ST_ABORTED);
    repeat (600) @(posedge i_clk);
    if (enc_count() != 2) fail("encoder not holding two jobs");
    abort_cycle = cycle;
    car_abort[3] <= 1'b1;
    @(posedge i_clk);
    car_abort[3] <= 1'b0;
    wait_completed(8, 4000);
    if (cycle - abort_cycle > 4000) fail("abort of running encode jobs too late");
    if (releases != 1) fail($sformatf("releases %0d want 1, the decode job only", releases));
    enc_cycles = 200;
    repeat (50) @(posedge i_clk);
    if (!idle) fail("slots left occupied");
  endtask

  // subframe events and aborts swept across the admission and dispatch pipelines, one cycle
  // apart: an event in the cycle an admission ends holds it, a dispatch meets an encode job at
  // the record port, and an abort lands between the choice of a subframe and of its job; then
  // an abort of a job held at the hand-over, and rejections behind a full completion ring
  task automatic test_event_collisions();
    int slot;
    int done;
    $display("[%0d] event collisions", cycle);
    reset_dut(4, 4);
    done = 0;
    for (int d = 0; d < 8; d++) begin
      post(good(1700 + d, d % 4, 300 + d, far_deadline()), ST_OK);
      while (acquires != d + 1) @(posedge i_clk);
      repeat (10) @(posedge i_clk);
      post(enc_desc(1750 + d, (d + 1) % 4, far_deadline()), ST_OK);
      @(negedge i_clk);
      while (!seg_rsp_valid) @(negedge i_clk);
      repeat (d) @(negedge i_clk);
      sf.carrier = 2'(d % 4);
      sf.subframe = 10'(300 + d);
      sf.bad = 1'b0;
      sf_valid = 1'b1;
      @(negedge i_clk);
      sf_valid = 1'b0;
      done += 2;
      wait_completed(done, 5000);
    end
    if (enc_order.size() != 8) fail($sformatf("%0d of 8 encode jobs encoded", enc_order.size()));
    if (fe_order.size() != 8) fail($sformatf("%0d of 8 decode jobs dispatched", fe_order.size()));

    for (int d = 0; d < 8; d++) begin
      post(good(1800 + d, 1, 400 + d, far_deadline()), ST_ABORTED);
      while (acquires != 9 + d) @(posedge i_clk);
      repeat (10) @(posedge i_clk);
      slot = -1;
      for (int s = 0; s < 64; s++) if (dut.occ_r[s]) slot = s;
      if (slot < 0) fail("admitted job holds no slot");
      @(negedge i_clk);
      sf.carrier = 2'd1;
      sf.subframe = 10'(400 + d);
      sf.bad = 1'b0;
      sf_valid = 1'b1;
      @(negedge i_clk);
      sf_valid = 1'b0;
      repeat (d) @(negedge i_clk);
      car_abort[1] = 1'b1;
      @(negedge i_clk);
      car_abort[1] = 1'b0;
      done++;
      wait_completed(done, 5000);
    end
    repeat (50) @(posedge i_clk);
    if (!idle || slots_used != 0) fail("slots left occupied");

    // an abort of a job offered to a front end that is not ready withdraws the offer
    reset_dut(4, 4);
    run_cycles = 3000;
    fe_ready_en <= 1'b0;
    post(good(1870, 2, 500, far_deadline()), ST_ABORTED);
    while (acquires != 1) @(posedge i_clk);
    repeat (10) @(posedge i_clk);
    subframe_ready(2, 500);
    repeat (50) @(posedge i_clk);
    car_abort[2] <= 1'b1;
    @(posedge i_clk);
    car_abort[2] <= 1'b0;
    repeat (50) @(posedge i_clk);
    fe_ready_en <= 1'b1;
    wait_completed(1, 5000);
    run_cycles = 100;

    // rejections wait while the completion queue is full
    reset_dut(2, 5);
    consume_en <= 1'b0;
    for (int j = 0; j < 16; j++) begin
      post(make_desc(0, 0, 0, 0, 1880 + j, 7, 0, 10, 5, 3, 1000, far_deadline(), 40'h1000),
           ST_ILLEGAL);
    end
    repeat (2000) @(posedge i_clk);
    if (cpl_prod != 13'd4) fail($sformatf("CPL_PROD %0d with a full ring of 4", cpl_prod));
    consume_en <= 1'b1;
    wait_completed(16, 5000);
  endtask

  function automatic string take_text(input logic taken, input int at);
    if (!taken) return "none";
    return $sformatf("at %0d", at);
  endfunction

  // one job offered to mh_chest and mh_rrec, each side held or open, killed by a carrier abort
  // (kind 0) or a late report (kind 1) while a held side offers it; a held side opens ready_at
  // cycles after the kill event, or never when negative; returns the cycles from the kill event
  // to the kill and whether a held side took the job before its kill
  task automatic offer_kill_case(input int proc, input int carrier, input int subframe,
                                 input logic fe_hold, input logic be_hold, input int kind,
                                 input int ready_at, output int kill_delay, output logic taken);
    int slot;
    int start;
    int event_cycle;
    int first;
    int case_start;
    int fe_withdrawn_before;
    int be_withdrawn_before;
    logic fe_taken;
    logic be_taken;
    status_e status;
    status = (kind == 0) ? ST_ABORTED : ST_LATE;
    first = completed;
    case_start = cycle;
    fe_withdrawn_before = fe_withdrawn;
    be_withdrawn_before = be_withdrawn;
    fe_ready_en <= !fe_hold;
    be_ready_en <= !be_hold;
    post(good(proc, carrier, subframe, far_deadline()), status);
    post(good(proc + 1, (carrier + 1) % 4, subframe, far_deadline()), ST_OK);
    while (acquires != posted) @(posedge i_clk);
    subframe_ready(carrier, subframe);
    slot  = -1;
    start = cycle;
    while (slot < 0 && cycle - start < 2000) begin
      @(posedge i_clk);
      if (fe_job_valid && !fe_job_ready && fe_job.carrier == 2'(carrier)) slot = int'(fe_job.slot);
      if (be_job_valid && !be_job_ready && be_job.harq_proc == 11'(proc)) slot = int'(be_job.slot);
    end
    if (slot < 0) begin
      fail($sformatf("process %0d never held at its offer", proc));
      slot = 0;
    end
    repeat (20) @(posedge i_clk);
    event_cycle = cycle;
    for (int t = 0; t < 600 && slot_kill_cycle[slot] < event_cycle; t++) begin
      if (t == 0 && kind == 0) car_abort[carrier] <= 1'b1;
      if (t == 0 && kind == 1) begin
        late_valid <= 1'b1;
        late_slot  <= 6'(slot);
      end
      if (t == 1) begin
        car_abort  <= '0;
        late_valid <= 1'b0;
      end
      if (t == ready_at) begin
        fe_ready_en <= 1'b1;
        be_ready_en <= 1'b1;
      end
      @(posedge i_clk);
    end
    car_abort  <= '0;
    late_valid <= 1'b0;
    kill_delay = slot_kill_cycle[slot] - event_cycle;
    if (slot_kill_cycle[slot] < event_cycle) fail($sformatf("slot %0d never killed", slot));
    repeat (10) @(posedge i_clk);
    fe_ready_en <= 1'b1;
    be_ready_en <= 1'b1;
    fe_taken = fe_take_cycle[slot] >= case_start;
    be_taken = be_take_cycle[slot] >= case_start;
    taken = fe_hold && fe_taken || be_hold && be_taken;
    if (fe_taken && fe_take_cycle[slot] > slot_kill_cycle[slot] ||
        be_taken && be_take_cycle[slot] > slot_kill_cycle[slot])
      fail($sformatf("slot %0d taken after its kill", slot));
    if (!fe_hold && !fe_taken || !be_hold && !be_taken)
      fail($sformatf("slot %0d not taken by the open side", slot));
    // a held side either took the job before its kill or had its offer withdrawn, never both
    if (fe_withdrawn - fe_withdrawn_before != int'(fe_hold && !fe_taken) ||
        be_withdrawn - be_withdrawn_before != int'(be_hold && !be_taken)) begin
      fail($sformatf(
           "slot %0d: %0d front-end and %0d back-end withdrawals",
           slot,
           fe_withdrawn - fe_withdrawn_before,
           be_withdrawn - be_withdrawn_before
           ));
    end
    subframe_ready((carrier + 1) % 4, subframe);
    wait_completed(first + 2, 5000);
    foreach (expect_by_index[i]) begin
      if (expect_by_index[i].proc == proc && expect_by_index[i].done &&
          expect_by_index[i].cpl_cycle - event_cycle > 4000) begin
        fail($sformatf(
             "process %0d completed %0d cycles after the kill event",
             proc,
             expect_by_index[i].cpl_cycle - event_cycle
             ));
      end
    end
    if (rel_invalidate[proc] != 1) fail($sformatf("killed process %0d not invalidated", proc));
    $display(
        "  process %0d, front end %s, rate recovery %s, %s, ready from %0d: kill at %0d, front-end take %s, back-end take %s",
        proc, fe_hold ? "held" : "open", be_hold ? "held" : "open",
        (kind == 0) ? "abort" : "late report", ready_at, kill_delay, take_text(
        fe_taken, fe_take_cycle[slot] - event_cycle), take_text(
        be_taken, be_take_cycle[slot] - event_cycle));
  endtask

  // offers withdrawn with their kill on either side, then the kill swept across the cycle in
  // which the held offer is taken
  task automatic test_offer_withdraw();
    int   delay;
    int   base;
    logic taken;
    int   n_taken;
    int   n_withdrawn;
    $display("[%0d] offer withdrawn with its kill", cycle);
    reset_dut(4, 4);
    run_cycles = 300;
    offer_kill_case(2000, 0, 700, 1'b1, 1'b0, 0, -1, delay, taken);
    if (taken) fail("front-end offer taken although never ready");
    offer_kill_case(2002, 1, 701, 1'b0, 1'b1, 1, -1, delay, taken);
    if (taken) fail("back-end offer taken although never ready");
    offer_kill_case(2004, 2, 702, 1'b1, 1'b1, 1, -1, delay, taken);
    base = delay;
    offer_kill_case(2006, 3, 703, 1'b1, 1'b0, 1, -1, delay, taken);
    if (fe_withdrawn + be_withdrawn < 4) begin
      fail($sformatf("%0d front-end and %0d back-end offers withdrawn", fe_withdrawn, be_withdrawn
           ));
    end
    n_taken = 0;
    n_withdrawn = 0;
    for (int d = base - 3; d <= base + 2; d++) begin
      for (int side = 0; side < 3; side++) begin
        offer_kill_case(2010 + 2 * (3 * (d - base + 3) + side), side, 710 + d - base, side != 1,
                        side != 0, 1, (d < 0) ? 0 : d, delay, taken);
        if (taken) n_taken++;
        else n_withdrawn++;
      end
    end
    $display("  kill against the take: %0d taken first, %0d withdrawn", n_taken, n_withdrawn);
    if (n_taken == 0 || n_withdrawn == 0) fail("the sweep did not reach both outcomes");
    run_cycles = 100;
  endtask

  // 64 waiting jobs aborted at once while freed low slots are refilled with jobs whose subframe
  // is already stale, so that each refill's kill goes out ahead of the high slots still waiting;
  // the kill wait counts from the request, two cycles after the cycle in which i_car_abort is high
  task automatic test_kill_wait();
    int abort_cycle;
    int request_cycle;
    int worst;
    int worst_slot;
    int ahead;
    int refills;
    int spacing;
    int bound;
    $display("[%0d] kill wait with refills into lower slots", cycle);
    reset_dut(7, 7);
    mem_latency = 1;
    seg_latency = 0;
    newest_sf[0] <= 10'd100;
    newest_sf_valid[0] <= 1'b1;
    for (int j = 0; j < 64; j++) post(good(2100 + j, 1, 70, far_deadline()), ST_ABORTED);
    for (int t = 0; t < 40000 && slots_used != 7'd64; t++) @(posedge i_clk);
    if (slots_used != 7'd64) fail("64 slots not filled");

    // two subframes behind carrier 0's newest, so each is LATE as soon as it is admitted
    refills = 24;
    for (int j = 0; j < refills; j++) post(good(2200 + j, 0, 98, far_deadline()), ST_LATE);
    repeat (100) @(posedge i_clk);
    if (acquires != 64) fail("a descriptor admitted without a free slot");

    for (int s = 0; s < 64; s++) first_kill[s] = -1;
    kill_log.delete();
    acquire_log.delete();
    @(negedge i_clk);
    abort_cycle = cycle;
    kill_watch_from = cycle;
    car_abort[1] = 1'b1;
    @(negedge i_clk);
    car_abort[1]  = 1'b0;
    request_cycle = abort_cycle + 2;
    wait_completed(64 + refills, 8000);
    kill_watch_from = -1;

    worst = -1;
    worst_slot = -1;
    for (int s = 0; s < 64; s++) begin
      if (first_kill[s] < 0) fail($sformatf("slot %0d never killed after the abort", s));
      else if (first_kill[s] - request_cycle > worst) begin
        worst = first_kill[s] - request_cycle;
        worst_slot = s;
      end
    end

    // kills of refilled slots sent while the slowest request waited
    ahead = 0;
    if (worst_slot >= 0) begin
      foreach (kill_log[k]) if (kill_log[k] < first_kill[worst_slot]) ahead++;
      for (int s = 0; s < 64; s++) begin
        if (first_kill[s] >= 0 && first_kill[s] < first_kill[worst_slot]) ahead--;
      end
    end
    spacing = 0;
    for (int k = 1; k < acquire_log.size(); k++) begin
      if (spacing == 0 || acquire_log[k] - acquire_log[k-1] < spacing)
        spacing = acquire_log[k] - acquire_log[k-1];
    end

    // the specification's bound at 64 slots: T <= N + 4 + ceil(T / 7) with no hand-over
    bound = 80;
    $display("  kill wait: slot 0 %0d cycles, slot %0d %0d cycles (N + 4 = 68, bound %0d)",
             first_kill[0] - request_cycle, worst_slot, worst, bound);
    $display("  %0d kills of refilled slots sent ahead of slot %0d, %0d refills admitted", ahead,
             worst_slot, acquires - 64);
    if (acquire_log.size() > 0) begin
      $display("  first refill acquired %0d cycles after the request, refills at least %0d apart",
               acquire_log[0] - request_cycle, spacing);
    end
    if (worst > bound) fail($sformatf("kill wait %0d above the bound of %0d", worst, bound));
    if (worst <= 68) fail($sformatf("kill wait %0d does not pass N + 4 = 68", worst));
    if (kills_seen != 64 + refills) begin
      fail($sformatf("%0d kills for %0d jobs", kills_seen, 64 + refills));
    end
    newest_sf_valid[0] <= 1'b0;
    mem_latency = 20;
    seg_latency = 30;
  endtask

endmodule
