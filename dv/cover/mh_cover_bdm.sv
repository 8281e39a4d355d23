module mh_cover_bdm
  import mh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // requester ports of mh_bus
    input logic [N_REQUESTERS-1:0] aw_valid,
    input logic [N_REQUESTERS-1:0] aw_ready,
    input logic [N_REQUESTERS-1:0] b_valid,

    // carriers
    input logic [N_CARRIERS-1:0] car_abort,

    // host process commands
    input logic              cmd_valid,
    input proc_cmd_e         cmd_op,
    input logic [PROC_W-1:0] cmd_proc,

    // jobs
    input logic            fe_job_valid,
    input logic            fe_job_ready,
    input fe_job_t         fe_job,
    input logic            llr_valid,
    input logic            llr_ready,
    input llr_grp_t        llr,

    // harq
    input logic                   acq_valid,
    input logic                   acq_ready,
    input harq_acq_t              acq,
    input logic                   acq_rsp_valid,
    input harq_acq_rsp_t          acq_rsp,
    input logic                   flags_valid,
    input harq_flags_t            flags,
    input logic [N_JOB_SLOTS-1:0] busy_harq
);

  // harq write bursts between the address handshake and the response
  logic [5:0] harq_writes_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) harq_writes_r <= '0;
    else harq_writes_r <= harq_writes_r + 6'(aw_valid[REQ_HARQ] && aw_ready[REQ_HARQ])
        - 6'(b_valid[REQ_HARQ]);
  end

  // per-slot job facts from the front-end start
  logic [N_JOB_SLOTS-1:0][CAR_W-1:0] slot_carrier_r;
  logic [N_JOB_SLOTS-1:0][RB_W-1:0] slot_num_rb_r;
  mod_e [N_JOB_SLOTS-1:0] slot_mod_r;
  logic [N_JOB_SLOTS-1:0][PROC_W-1:0] slot_proc_r;
  logic fe_start;

  assign fe_start = fe_job_valid && fe_job_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_carrier_r <= '0;
      slot_num_rb_r <= '0;
      slot_mod_r <= '{default: MOD_QPSK};
      slot_proc_r <= '0;
    end else begin
      if (fe_start) begin
        slot_carrier_r[fe_job.slot] <= fe_job.carrier;
        slot_num_rb_r[fe_job.slot] <= fe_job.num_rb;
        slot_mod_r[fe_job.slot] <= fe_job.modulation;
      end
      if (acq_valid && acq_ready) begin
        slot_proc_r[acq.slot] <= acq.harq_proc;
      end
    end
  end

  // process history: marked by a fetch error, then flushed by the host
  logic [N_PROCESSES-1:0] proc_marked_r;
  logic [N_PROCESSES-1:0] proc_flushed_r;
  logic [N_PROCESSES-1:0] proc_ndi_r;
  logic [N_PROCESSES-1:0] proc_seen_r;
  logic [SLOT_W-1:0] acq_slot_r;
  logic acq_retx_r;
  logic acq_after_flush_r;
  logic retx_after_flush;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      proc_marked_r <= '0;
      proc_flushed_r <= '0;
      proc_ndi_r <= '0;
      proc_seen_r <= '0;
      acq_slot_r <= '0;
      acq_retx_r <= 1'b0;
      acq_after_flush_r <= 1'b0;
    end else begin
      if (flags_valid && flags.fetch_error) proc_marked_r[slot_proc_r[flags.slot]] <= 1'b1;
      if (cmd_valid && (cmd_op == PC_FLUSH)) begin
        proc_flushed_r[cmd_proc] <= proc_marked_r[cmd_proc];
        proc_marked_r[cmd_proc] <= 1'b0;
      end
      if (acq_valid && acq_ready) begin
        acq_slot_r <= acq.slot;
        acq_retx_r <= proc_seen_r[acq.harq_proc] && (proc_ndi_r[acq.harq_proc] == acq.ndi);
        acq_after_flush_r <= proc_flushed_r[acq.harq_proc];
        proc_ndi_r[acq.harq_proc] <= acq.ndi;
        proc_seen_r[acq.harq_proc] <= 1'b1;
        proc_flushed_r[acq.harq_proc] <= 1'b0;
      end
    end
  end

  assign retx_after_flush = acq_rsp_valid && (acq_rsp.result == ACQ_GRANTED)
      && (acq_rsp.slot == acq_slot_r) && acq_retx_r && acq_after_flush_r;

  // saturated soft values of a 256QAM job at M = 75
  logic llr_saturated;

  always_comb begin
    llr_saturated = 1'b0;
    for (int i = 0; i < QM_MAX; i++) begin
      if ((4'(i) < llr.count) && ((signed'(llr.llr[i]) == LLR_W'(LLR_MAX))
          || (signed'(llr.llr[i]) == -LLR_W'(LLR_MAX))))
        llr_saturated = 1'b1;
    end
  end

  // slots of each carrier
  logic [N_CARRIERS-1:0][N_JOB_SLOTS-1:0] carrier_slots;

  always_comb begin
    for (int c = 0; c < N_CARRIERS; c++) begin
      for (int s = 0; s < N_JOB_SLOTS; s++) carrier_slots[c][s] = slot_carrier_r[s] == CAR_W'(c);
    end
  end

  c_req_retx_after_error_flush :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) retx_after_flush);
  c_req_m75_256qam_saturated :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      llr_valid && llr_ready && llr_saturated && (slot_num_rb_r[llr.slot] == RB_W'(75))
      && (slot_mod_r[llr.slot] == MOD_256QAM));

  // the write-back in flight belongs to the aborted carrier only
  logic [N_CARRIERS-1:0] abort_in_writeback;

  always_comb begin
    for (int c = 0; c < N_CARRIERS; c++) begin
      abort_in_writeback[c] = car_abort[c] && (harq_writes_r != '0)
          && ((busy_harq & carrier_slots[c]) != '0) && ((busy_harq & ~carrier_slots[c]) == '0);
    end
  end

  c_req_abort_during_writeback :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) abort_in_writeback != '0);

endmodule

bind mh_bdm mh_cover_bdm u_cover_bdm (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .aw_valid(aw_valid),
    .aw_ready(aw_ready),
    .b_valid(b_valid),
    .car_abort(car_abort),
    .cmd_valid(cmd_valid),
    .cmd_op(cmd_op),
    .cmd_proc(cmd_proc),
    .fe_job_valid(fe_job_valid),
    .fe_job_ready(fe_job_ready),
    .fe_job(fe_job),
    .llr_valid(llr_valid),
    .llr_ready(llr_ready),
    .llr(llr),
    .acq_valid(acq_valid),
    .acq_ready(acq_ready),
    .acq(acq),
    .acq_rsp_valid(acq_rsp_valid),
    .acq_rsp(acq_rsp),
    .flags_valid(flags_valid),
    .flags(flags),
    .busy_harq(busy_harq)
);
