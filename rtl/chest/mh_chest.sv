module mh_chest
  import mh_pkg::*;
  import mh_chest_pkg::*;
(
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic                                  i_bin_valid,
    input  bin_t                                  i_bin,
    output logic                                  o_sf_valid,
    output sf_event_t                             o_sf,
    output logic      [ N_CARRIERS-1:0][SF_W-1:0] o_newest_sf,
    output logic      [ N_CARRIERS-1:0]           o_newest_sf_valid,
    input  logic                                  i_fe_job_valid,
    output logic                                  o_fe_job_ready,
    input  fe_job_t                               i_fe_job,
    output logic                                  o_est_valid,
    output est_t                                  o_est,
    output logic                                  o_late_valid,
    output logic      [     SLOT_W-1:0]           o_late_slot,
    output logic                                  o_re_valid,
    input  logic                                  i_re_ready,
    output chest_re_t                             o_re,
    input  logic                                  i_kill_valid,
    input  logic      [     SLOT_W-1:0]           i_kill_slot,
    output logic      [N_JOB_SLOTS-1:0]           o_busy
);

  // store read ports
  logic [N_READERS-1:0] rd_valid;
  logic [N_READERS-1:0][CAR_W-1:0] rd_carrier;
  logic [N_READERS-1:0][STORE_ADDR_W-1:0] rd_addr;
  logic [N_READERS-1:0][SYMBOL_SLOT_W-1:0] rd_slot;
  logic [N_READERS-1:0][SF_W-1:0] rd_subframe;
  logic [N_READERS-1:0] rd_grant;
  logic [N_READERS-1:0] rd_data_valid;
  logic [N_READERS-1:0][WORD_W-1:0] rd_data;
  logic [N_READERS-1:0] rd_tag_ok;

  // job control
  fe_job_t est_job_r;
  logic est_busy_r;
  logic est_done_r;
  logic est_bank_r;
  logic est_start_r;
  logic est_abort;
  logic est_done;
  logic est_late;
  logic est_active;
  logic [NVAR_W-1:0] est_noise_var;
  logic [NVAR_W-1:0] est_noise_eq;
  logic signed [15:0] est_timing;
  logic [NVAR_W-1:0] handoff_noise_r;
  // the root and cyclic shift of the streamed job are not needed again
  /* verilator lint_off UNUSEDSIGNAL */
  fe_job_t stream_job_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic stream_busy_r;
  logic stream_bank_r;
  logic [NVAR_W-1:0] stream_noise_r;
  logic stream_start_r;
  logic stream_abort;
  logic stream_done;
  logic stream_late;
  logic stream_active;
  logic [N_JOB_SLOTS-1:0] stream_busy;
  logic [N_BANKS-1:0] bank_used;
  logic free_bank;
  logic accept;
  logic handoff;
  logic late_pending_r;
  logic [SLOT_W-1:0] late_pending_slot_r;

  // channel buffer
  logic est_cb_we;
  logic est_cb_ref;
  logic [CB_ADDR_W-1:0] est_cb_addr;
  logic [CB_W-1:0] est_cb_data;
  logic stream_cb_en;
  logic [CB_ADDR_W-1:0] stream_cb_addr;
  logic [N_BANKS-1:0][1:0] cb_en;
  logic [N_BANKS-1:0] cb_we;
  logic [N_BANKS-1:0][CB_ADDR_W-1:0] cb_addr;
  logic [N_BANKS-1:0][1:0][CB_W-1:0] cb_rdata;

  mh_chest_store u_store (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_bin_valid(i_bin_valid),
      .i_bin(i_bin),
      .o_sf_valid(o_sf_valid),
      .o_sf(o_sf),
      .o_newest_sf(o_newest_sf),
      .o_newest_sf_valid(o_newest_sf_valid),
      .i_rd_valid(rd_valid),
      .i_rd_carrier(rd_carrier),
      .i_rd_addr(rd_addr),
      .i_rd_slot(rd_slot),
      .i_rd_subframe(rd_subframe),
      .o_rd_grant(rd_grant),
      .o_rd_data_valid(rd_data_valid),
      .o_rd_data(rd_data),
      .o_rd_tag_ok(rd_tag_ok)
  );

  // bank of the next estimation, never the one being streamed
  always_comb begin
    for (int b = 0; b < N_BANKS; b++) begin
      bank_used[b] = (est_busy_r && est_bank_r == 1'(b)) || (stream_busy_r && stream_bank_r == 1'(b));
    end
  end
  assign free_bank = bank_used[0];
  assign o_fe_job_ready = i_rst_n && !est_busy_r && (bank_used != '1);
  assign accept = i_fe_job_valid && o_fe_job_ready;
  assign handoff = est_busy_r && est_done_r && !stream_busy_r && !stream_active && !est_abort;
  assign est_abort = est_busy_r && i_kill_valid && (i_kill_slot == est_job_r.slot);
  assign stream_abort = stream_busy_r && i_kill_valid && (i_kill_slot == stream_job_r.slot);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      est_busy_r <= 1'b0;
      est_done_r <= 1'b0;
      est_start_r <= 1'b0;
      stream_busy_r <= 1'b0;
      stream_start_r <= 1'b0;
    end else begin
      est_start_r <= accept;
      stream_start_r <= handoff;
      if (accept) begin
        est_busy_r <= 1'b1;
        est_done_r <= 1'b0;
      end else if (est_abort || est_late || handoff) begin
        est_busy_r <= 1'b0;
        est_done_r <= 1'b0;
      end else if (est_done) begin
        est_done_r <= 1'b1;
      end
      if (handoff) stream_busy_r <= 1'b1;
      else if (stream_abort || stream_late || stream_done) stream_busy_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      est_job_r  <= i_fe_job;
      est_bank_r <= free_bank;
    end
    if (est_done) handoff_noise_r <= est_noise_eq;
    if (handoff) begin
      stream_job_r   <= est_job_r;
      stream_bank_r  <= est_bank_r;
      stream_noise_r <= handoff_noise_r;
    end
  end

  // per-job estimates
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_est_valid <= 1'b0;
    else o_est_valid <= est_done && est_busy_r && !est_abort;
    o_est.slot <= est_job_r.slot;
    o_est.noise_var <= est_noise_var;
    o_est.timing_offset <= est_timing;
  end

  mh_chest_est u_est (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_start(est_start_r),
      .i_carrier(est_job_r.carrier),
      .i_subframe(est_job_r.subframe),
      .i_rb_start(est_job_r.rb_start),
      .i_num_rb(est_job_r.num_rb),
      .i_root(est_job_r.zc_root),
      .i_cyclic_shift(est_job_r.n_cs),
      .i_abort(est_abort),
      .o_rd_valid(rd_valid[READ_EST]),
      .o_rd_carrier(rd_carrier[READ_EST]),
      .o_rd_addr(rd_addr[READ_EST]),
      .o_rd_slot(rd_slot[READ_EST]),
      .o_rd_subframe(rd_subframe[READ_EST]),
      .i_rd_grant(rd_grant[READ_EST]),
      .i_rd_data_valid(rd_data_valid[READ_EST]),
      .i_rd_data(rd_data[READ_EST]),
      .i_rd_tag_ok(rd_tag_ok[READ_EST]),
      .o_cb_we(est_cb_we),
      .o_cb_ref(est_cb_ref),
      .o_cb_addr(est_cb_addr),
      .o_cb_data(est_cb_data),
      .o_done(est_done),
      .o_noise_var(est_noise_var),
      .o_noise_eq(est_noise_eq),
      .o_timing(est_timing),
      .o_late(est_late),
      .o_active(est_active)
  );

  mh_chest_stream u_stream (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_start(stream_start_r),
      .i_slot(stream_job_r.slot),
      .i_carrier(stream_job_r.carrier),
      .i_subframe(stream_job_r.subframe),
      .i_modulation(stream_job_r.modulation),
      .i_rb_start(stream_job_r.rb_start),
      .i_num_rb(stream_job_r.num_rb),
      .i_c_init(stream_job_r.c_init),
      .i_noise(stream_noise_r),
      .i_abort(stream_abort),
      .o_rd_valid(rd_valid[READ_DATA]),
      .o_rd_carrier(rd_carrier[READ_DATA]),
      .o_rd_addr(rd_addr[READ_DATA]),
      .o_rd_slot(rd_slot[READ_DATA]),
      .o_rd_subframe(rd_subframe[READ_DATA]),
      .i_rd_grant(rd_grant[READ_DATA]),
      .i_rd_data_valid(rd_data_valid[READ_DATA]),
      .i_rd_data(rd_data[READ_DATA]),
      .i_rd_tag_ok(rd_tag_ok[READ_DATA]),
      .o_cb_en(stream_cb_en),
      .o_cb_addr(stream_cb_addr),
      .i_cb_ref3(cb_rdata[stream_bank_r][0]),
      .i_cb_ref10(cb_rdata[stream_bank_r][1]),
      .o_re_valid(o_re_valid),
      .i_re_ready(i_re_ready),
      .o_re(o_re),
      .i_kill_valid(i_kill_valid),
      .i_kill_slot(i_kill_slot),
      .o_done(stream_done),
      .o_late(stream_late),
      .o_active(stream_active),
      .o_busy(stream_busy)
  );

  // channel buffer: the estimation writes one bank while the data pass reads the other
  always_comb begin
    for (int b = 0; b < N_BANKS; b++) begin
      cb_we[b]   = est_busy_r && (est_bank_r == 1'(b));
      cb_addr[b] = cb_we[b] ? est_cb_addr : stream_cb_addr;
      for (int r = 0; r < 2; r++) begin
        cb_en[b][r] = cb_we[b] ? (est_cb_we && est_cb_ref == 1'(r)) :
            (stream_cb_en && stream_bank_r == 1'(b));
      end
    end
  end

  for (genvar b = 0; b < N_BANKS; b++) begin : g_bank
    for (genvar r = 0; r < 2; r++) begin : g_ref
      mh_ram_sp #(
          .WIDTH(CB_W),
          .DEPTH(N_USED)
      ) u_ram (
          .i_clk(i_clk),
          .i_en(cb_en[b][r]),
          .i_we(cb_we[b]),
          .i_addr(cb_addr[b]),
          .i_wdata(est_cb_data),
          .o_rdata(cb_rdata[b][r])
      );
    end
  end

  // late reports; a second one in the same cycle waits a cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_late_valid   <= 1'b0;
      late_pending_r <= 1'b0;
    end else begin
      o_late_valid <= stream_late || est_late || late_pending_r;
      if (stream_late) begin
        o_late_slot <= stream_job_r.slot;
        if (est_late) begin
          late_pending_r <= 1'b1;
          late_pending_slot_r <= est_job_r.slot;
        end
      end else if (est_late) begin
        o_late_slot <= est_job_r.slot;
      end else if (late_pending_r) begin
        o_late_slot <= late_pending_slot_r;
        late_pending_r <= 1'b0;
      end
    end
  end

  // slots held
  always_comb begin
    o_busy = stream_busy;
    if (est_busy_r) o_busy[est_job_r.slot] = 1'b1;
    if (stream_busy_r) o_busy[stream_job_r.slot] = 1'b1;
  end

`ifndef SYNTHESIS
  // mh_ctl withdraws an offer in the cycle that the job's kill arrives
  a_job_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fe_job_valid && !o_fe_job_ready |=> (i_fe_job_valid && $stable(
      i_fe_job
  )) || (i_kill_valid && (i_kill_slot == $past(
      i_fe_job.slot
  ))));
  a_banks_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      est_busy_r && stream_busy_r |-> est_bank_r != stream_bank_r);
  a_est_idle_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) est_start_r |-> !est_active);
  a_late_from_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (stream_late |-> stream_busy_r) and (est_late |-> est_busy_r));
  a_handoff_after_estimate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stream_start_r |-> !stream_active);
`endif

endmodule
