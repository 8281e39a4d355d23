module mh_bdm
  import mh_pkg::*;
#(
    parameter bit ENABLE_256QAM = 1'b1,
    parameter bit ENABLE_ENC = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // carriers
    input  logic [N_CARRIERS-1:0]              i_car_tvalid,
    output logic [N_CARRIERS-1:0]              o_car_tready,
    input  logic [N_CARRIERS-1:0][       31:0] i_car_tdata,
    input  logic [N_CARRIERS-1:0][TUSER_W-1:0] i_car_tuser,

    // axi4-lite slave
    input  logic [AXIL_ADDR_W-1:0] i_axil_awaddr,
    input  logic                   i_axil_awvalid,
    output logic                   o_axil_awready,
    input  logic [AXIL_DATA_W-1:0] i_axil_wdata,
    input  logic [            3:0] i_axil_wstrb,
    input  logic                   i_axil_wvalid,
    output logic                   o_axil_wready,
    output logic [            1:0] o_axil_bresp,
    output logic                   o_axil_bvalid,
    input  logic                   i_axil_bready,
    input  logic [AXIL_ADDR_W-1:0] i_axil_araddr,
    input  logic                   i_axil_arvalid,
    output logic                   o_axil_arready,
    output logic [AXIL_DATA_W-1:0] o_axil_rdata,
    output logic [            1:0] o_axil_rresp,
    output logic                   o_axil_rvalid,
    input  logic                   i_axil_rready,

    // axi4 master
    output logic [  AXI_ID_W-1:0] o_axi_awid,
    output logic [AXI_ADDR_W-1:0] o_axi_awaddr,
    output logic [           7:0] o_axi_awlen,
    output logic [           2:0] o_axi_awsize,
    output logic [           1:0] o_axi_awburst,
    output logic                  o_axi_awvalid,
    input  logic                  i_axi_awready,
    output logic [AXI_DATA_W-1:0] o_axi_wdata,
    output logic [AXI_STRB_W-1:0] o_axi_wstrb,
    output logic                  o_axi_wlast,
    output logic                  o_axi_wvalid,
    input  logic                  i_axi_wready,
    input  logic [  AXI_ID_W-1:0] i_axi_bid,
    input  logic [           1:0] i_axi_bresp,
    input  logic                  i_axi_bvalid,
    output logic                  o_axi_bready,
    output logic [  AXI_ID_W-1:0] o_axi_arid,
    output logic [AXI_ADDR_W-1:0] o_axi_araddr,
    output logic [           7:0] o_axi_arlen,
    output logic [           2:0] o_axi_arsize,
    output logic [           1:0] o_axi_arburst,
    output logic                  o_axi_arvalid,
    input  logic                  i_axi_arready,
    input  logic [  AXI_ID_W-1:0] i_axi_rid,
    input  logic [AXI_DATA_W-1:0] i_axi_rdata,
    input  logic [           1:0] i_axi_rresp,
    input  logic                  i_axi_rlast,
    input  logic                  i_axi_rvalid,
    output logic                  o_axi_rready,

    output logic o_irq
);

  localparam int N_REQ = N_REQUESTERS;

  // registers
  logic enable;
  logic resume;
  logic init_done;
  logic cpl_halted;
  logic idle;
  logic [TIME_W-1:0] time_now;
  logic [mh_ctl_pkg::N_IRQ-1:0] irq_cause;
  logic [AXI_ADDR_W-1:0] desc_base;
  logic [mh_ctl_pkg::RING_SIZE_W-1:0] desc_size;
  logic [mh_ctl_pkg::RING_IDX_W-1:0] desc_prod;
  logic [mh_ctl_pkg::RING_IDX_W-1:0] desc_cons;
  logic [AXI_ADDR_W-1:0] cpl_base;
  logic [mh_ctl_pkg::RING_SIZE_W-1:0] cpl_size;
  logic [mh_ctl_pkg::RING_IDX_W-1:0] cpl_prod;
  logic [mh_ctl_pkg::RING_IDX_W-1:0] cpl_cons;
  logic [AXI_ADDR_W-1:0] harq_base;
  logic [mh_ctl_pkg::HARQ_STRIDE_W-1:0] harq_stride;
  logic [mh_ctl_pkg::HARQ_SIZE_W-1:0] harq_size;
  logic cmd_valid;
  logic [PROC_W-1:0] cmd_proc;
  proc_cmd_e cmd_op;
  logic cmd_done;
  proc_entry_t cmd_entry;
  dec_cfg_t dec_cfg;
  logic parity_arm;
  logic parity_clear;
  logic [mh_regs_pkg::N_PARITY_MEMS-1:0] parity_inject;
  logic parity_done;
  car_cfg_t [N_CARRIERS-1:0] car_cfg;
  logic [N_CARRIERS-1:0] car_enable;
  logic [N_CARRIERS-1:0] car_abort;
  logic [N_CARRIERS-1:0] overrun;
  logic [N_CARRIERS-1:0] underrun;
  logic [N_CARRIERS-1:0][SF_W-1:0] car_subframe;
  logic [N_CARRIERS-1:0] car_subframe_valid;
  logic stat_job;
  logic stat_crc_fail;
  logic stat_killed;
  logic stat_cb;
  logic [K_IDX_W-1:0] qpp_idx;
  qpp_t qpp;
  logic [31:0][4:0] colperm;
  logic [3:0][6:0] rv_col;
  logic [N_SEEDS-1:0][30:0] seed;
  logic [23:0] crc_poly_a;
  logic [23:0] crc_poly_b;
  logic [23:0] crc_init_a;
  logic [23:0] crc_init_b;
  mh_crc_pkg::crc_mats_t crc_mats_a;
  mh_crc_pkg::crc_mats_t crc_mats_b;
  // matrices settle 18 cycles after a polynomial or start value write; the host
  // writes them only while no job is in a slot
  /* verilator lint_off UNUSEDSIGNAL */
  logic crc_mats_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  // unit to unit
  logic smp_valid;
  logic smp_ready;
  smp_t smp;
  logic sf_bad_valid;
  logic [CAR_W-1:0] sf_bad_carrier;
  logic [SF_W-1:0] sf_bad_subframe;
  logic bin_valid;
  bin_t bin;
  logic sf_valid;
  sf_event_t sf_event;
  logic [N_CARRIERS-1:0][SF_W-1:0] newest_sf;
  logic [N_CARRIERS-1:0] newest_sf_valid;
  logic fe_job_valid;
  logic fe_job_ready;
  fe_job_t fe_job;
  logic est_valid;
  est_t est;
  logic late_valid;
  logic [SLOT_W-1:0] late_slot;
  logic re_valid;
  logic re_ready;
  chest_re_t re;
  logic eq_valid;
  logic eq_ready;
  eq_re_t eq;
  logic td_valid;
  logic td_ready;
  idft_smp_t td;
  logic llr_valid;
  logic llr_ready;
  llr_grp_t llr;
  logic be_job_valid;
  logic be_job_ready;
  be_job_t be_job;
  logic seg_valid;
  logic seg_ready;
  logic [TB_W-1:0] seg_tb_size;
  mod_e seg_modulation;
  logic [RB_W-1:0] seg_num_rb;
  logic seg_rsp_valid;
  logic seg_legal;
  seg_t seg;
  logic stg_valid;
  logic stg_ready;
  cb_hdr_t stg_hdr;
  stage_beat_t stg;
  logic rrec_init_done;
  logic rrec_parity_inject;
  logic rrec_parity_injected;
  logic rrec_parity_err_valid;
  logic [SLOT_W-1:0] rrec_parity_err_slot;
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
  logic [N_JOB_SLOTS-1:0] harq_combined;
  logic harq_init_done;
  logic stg_rerun;
  logic dec_restart;
  logic dec_valid;
  logic dec_ready;
  cb_hdr_t dec_hdr;
  dec_beat_t dec;
  logic bits_valid;
  logic bits_ready;
  cb_hdr_t bits_hdr;
  dec_bits_t bits;
  cb_result_t result;
  logic err_valid;
  logic [SLOT_W-1:0] err_slot;
  kill_reason_e err_reason;
  logic inject_input;
  logic inject_ext;
  logic injected_input;
  logic injected_ext;
  logic res_valid;
  job_result_t res;
  logic out_err_valid;
  logic [SLOT_W-1:0] out_err_slot;
  logic admit_valid;
  logic [SLOT_W-1:0] admit_slot;
  logic kill_valid;
  logic [SLOT_W-1:0] kill_slot;
  logic [N_JOB_SLOTS-1:0] killed;
  logic enc_job_valid;
  logic enc_job_ready;
  enc_job_t enc_job;
  logic enc_done_valid;
  enc_done_t enc_done;
  logic [K_IDX_W-1:0] enc_qpp_idx;
  qpp_t enc_qpp;
  logic [SLOT_W:0] slots_used;
  logic [2:0] cpl_queued;
  logic [1:0] stage_used;
  logic [1:0] inbuf_used;

  // busy bitmaps
  logic [N_JOB_SLOTS-1:0] busy_chest;
  logic [N_JOB_SLOTS-1:0] busy_eq;
  logic [N_JOB_SLOTS-1:0] busy_idft;
  logic [N_JOB_SLOTS-1:0] busy_demap;
  logic [N_JOB_SLOTS-1:0] busy_rrec;
  logic [N_JOB_SLOTS-1:0] busy_harq;
  logic [N_JOB_SLOTS-1:0] busy_tdec;
  logic [N_JOB_SLOTS-1:0] busy_crc;
  logic [N_JOB_SLOTS-1:0] busy_enc;
  logic [N_JOB_SLOTS-1:0] busy;

  assign busy = busy_chest | busy_eq | busy_idft | busy_demap | busy_rrec | busy_harq | busy_tdec
      | busy_crc | busy_enc;

  // bus requester ports
  logic [N_REQ-1:0] ar_valid;
  logic [N_REQ-1:0] ar_ready;
  logic [N_REQ-1:0][AXI_ADDR_W-1:0] ar_addr;
  logic [N_REQ-1:0][7:0] ar_len;
  logic [N_REQ-1:0][REQ_ID_W-1:0] ar_id;
  logic [N_REQ-1:0] r_valid;
  logic [AXI_DATA_W-1:0] r_data;
  logic [1:0] r_resp;
  logic r_last;
  logic [REQ_ID_W-1:0] r_id;
  logic [N_REQ-1:0] aw_valid;
  logic [N_REQ-1:0] aw_ready;
  logic [N_REQ-1:0][AXI_ADDR_W-1:0] aw_addr;
  logic [N_REQ-1:0][7:0] aw_len;
  logic [N_REQ-1:0][REQ_ID_W-1:0] aw_id;
  logic [N_REQ-1:0] w_valid;
  logic [N_REQ-1:0] w_ready;
  logic [N_REQ-1:0][AXI_DATA_W-1:0] w_data;
  logic [N_REQ-1:0][AXI_STRB_W-1:0] w_strb;
  logic [N_REQ-1:0] w_last;
  logic [N_REQ-1:0] b_valid;
  logic [1:0] b_resp;
  logic [REQ_ID_W-1:0] b_id;

  always_comb begin
    for (int c = 0; c < N_CARRIERS; c++) car_enable[c] = car_cfg[c].enable;
  end

  // parity injection
  assign rrec_parity_inject = parity_inject[mh_regs_pkg::PARITY_STAGING];
  assign inject_input = parity_inject[mh_regs_pkg::PARITY_INPUT];
  assign inject_ext = parity_inject[mh_regs_pkg::PARITY_EXTRINSIC];
  assign parity_done = rrec_parity_injected || injected_input || injected_ext;

  mh_regs #(
      .ENABLE_256QAM(ENABLE_256QAM),
      .ENABLE_ENC(ENABLE_ENC)
  ) u_regs (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_axil_awaddr(i_axil_awaddr),
      .i_axil_awvalid(i_axil_awvalid),
      .o_axil_awready(o_axil_awready),
      .i_axil_wdata(i_axil_wdata),
      .i_axil_wstrb(i_axil_wstrb),
      .i_axil_wvalid(i_axil_wvalid),
      .o_axil_wready(o_axil_wready),
      .o_axil_bresp(o_axil_bresp),
      .o_axil_bvalid(o_axil_bvalid),
      .i_axil_bready(i_axil_bready),
      .i_axil_araddr(i_axil_araddr),
      .i_axil_arvalid(i_axil_arvalid),
      .o_axil_arready(o_axil_arready),
      .o_axil_rdata(o_axil_rdata),
      .o_axil_rresp(o_axil_rresp),
      .o_axil_rvalid(o_axil_rvalid),
      .i_axil_rready(i_axil_rready),
      .o_enable(enable),
      .o_resume(resume),
      .i_init_done(init_done),
      .i_cpl_halted(cpl_halted),
      .i_idle(idle),
      .o_time(time_now),
      .i_slots_used(slots_used),
      .i_stage_used(stage_used),
      .i_inbuf_used(inbuf_used),
      .i_cpl_queued(cpl_queued),
      .i_irq_cause(irq_cause),
      .o_irq(o_irq),
      .o_desc_base(desc_base),
      .o_desc_size(desc_size),
      .o_desc_prod(desc_prod),
      .i_desc_cons(desc_cons),
      .o_cpl_base(cpl_base),
      .o_cpl_size(cpl_size),
      .i_cpl_prod(cpl_prod),
      .o_cpl_cons(cpl_cons),
      .o_harq_base(harq_base),
      .o_harq_stride(harq_stride),
      .o_harq_size(harq_size),
      .o_cmd_valid(cmd_valid),
      .o_cmd_proc(cmd_proc),
      .o_cmd_op(cmd_op),
      .i_cmd_done(cmd_done),
      .i_cmd_entry(cmd_entry),
      .o_dec_cfg(dec_cfg),
      .o_parity_arm(parity_arm),
      .o_parity_clear(parity_clear),
      .o_parity_inject(parity_inject),
      .i_parity_done(parity_done),
      .o_car_cfg(car_cfg),
      .o_car_abort(car_abort),
      .i_overrun(overrun),
      .i_underrun(underrun),
      .i_car_subframe(car_subframe),
      .i_car_subframe_valid(car_subframe_valid),
      .i_stat_job(stat_job),
      .i_stat_crc_fail(stat_crc_fail),
      .i_stat_killed(stat_killed),
      .i_stat_cb(stat_cb),
      .i_qpp_idx(qpp_idx),
      .o_qpp(qpp),
      .i_enc_qpp_idx(enc_qpp_idx),
      .o_enc_qpp(enc_qpp),
      .o_colperm(colperm),
      .o_rv_col(rv_col),
      .o_seed(seed),
      .o_crc_poly_a(crc_poly_a),
      .o_crc_poly_b(crc_poly_b),
      .o_crc_init_a(crc_init_a),
      .o_crc_init_b(crc_init_b)
  );

  mh_ctl #(
      .ENABLE_256QAM(ENABLE_256QAM),
      .ENABLE_ENC(ENABLE_ENC)
  ) u_ctl (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_enable(enable),
      .i_resume(resume),
      .i_time(time_now),
      .i_desc_base(desc_base),
      .i_desc_size(desc_size),
      .i_desc_prod(desc_prod),
      .o_desc_cons(desc_cons),
      .i_cpl_base(cpl_base),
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
      .i_harq_init_done(harq_init_done),
      .i_rrec_init_done(rrec_init_done),
      .o_ar_valid(ar_valid[REQ_CTL]),
      .i_ar_ready(ar_ready[REQ_CTL]),
      .o_ar_addr(ar_addr[REQ_CTL]),
      .o_ar_len(ar_len[REQ_CTL]),
      .o_ar_id(ar_id[REQ_CTL]),
      .i_r_valid(r_valid[REQ_CTL]),
      .i_r_data(r_data),
      .i_r_resp(r_resp),
      .i_r_last(r_last),
      .i_r_id(r_id),
      .o_aw_valid(aw_valid[REQ_CTL]),
      .i_aw_ready(aw_ready[REQ_CTL]),
      .o_aw_addr(aw_addr[REQ_CTL]),
      .o_aw_len(aw_len[REQ_CTL]),
      .o_aw_id(aw_id[REQ_CTL]),
      .o_w_valid(w_valid[REQ_CTL]),
      .i_w_ready(w_ready[REQ_CTL]),
      .o_w_data(w_data[REQ_CTL]),
      .o_w_strb(w_strb[REQ_CTL]),
      .o_w_last(w_last[REQ_CTL]),
      .i_b_valid(b_valid[REQ_CTL]),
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
      .i_combined(harq_combined),
      .i_sf_bad_valid(sf_bad_valid),
      .i_sf_bad_carrier(sf_bad_carrier),
      .i_sf_bad_subframe(sf_bad_subframe),
      .i_sf_valid(sf_valid),
      .i_sf(sf_event),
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
      .i_parity_err_valid(rrec_parity_err_valid),
      .i_parity_err_slot(rrec_parity_err_slot),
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
      .i_busy(busy)
  );

  mh_ingress u_ingress (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_car_tvalid(i_car_tvalid),
      .o_car_tready(o_car_tready),
      .i_car_tdata(i_car_tdata),
      .i_car_tuser(i_car_tuser),
      .i_car_cfg(car_cfg),
      .o_smp_valid(smp_valid),
      .i_smp_ready(smp_ready),
      .o_smp(smp),
      .o_overrun(overrun),
      .o_underrun(underrun),
      .o_sf_bad_valid(sf_bad_valid),
      .o_sf_bad_carrier(sf_bad_carrier),
      .o_sf_bad_subframe(sf_bad_subframe),
      .o_car_subframe(car_subframe),
      .o_car_subframe_valid(car_subframe_valid)
  );

  mh_fft u_fft (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_smp_valid(smp_valid),
      .o_smp_ready(smp_ready),
      .i_smp(smp),
      .o_bin_valid(bin_valid),
      .o_bin(bin)
  );

  mh_chest u_chest (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_bin_valid(bin_valid),
      .i_bin(bin),
      .o_sf_valid(sf_valid),
      .o_sf(sf_event),
      .o_newest_sf(newest_sf),
      .o_newest_sf_valid(newest_sf_valid),
      .i_fe_job_valid(fe_job_valid),
      .o_fe_job_ready(fe_job_ready),
      .i_fe_job(fe_job),
      .o_est_valid(est_valid),
      .o_est(est),
      .o_late_valid(late_valid),
      .o_late_slot(late_slot),
      .o_re_valid(re_valid),
      .i_re_ready(re_ready),
      .o_re(re),
      .i_kill_valid(kill_valid),
      .i_kill_slot(kill_slot),
      .o_busy(busy_chest)
  );

  mh_eq u_eq (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_re_valid(re_valid),
      .o_re_ready(re_ready),
      .i_re(re),
      .o_eq_valid(eq_valid),
      .i_eq_ready(eq_ready),
      .o_eq(eq),
      .i_kill_valid(kill_valid),
      .i_kill_slot(kill_slot),
      .o_busy(busy_eq)
  );

  mh_idft u_idft (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_eq_valid(eq_valid),
      .o_eq_ready(eq_ready),
      .i_eq(eq),
      .o_td_valid(td_valid),
      .i_td_ready(td_ready),
      .o_td(td),
      .i_kill_valid(kill_valid),
      .i_kill_slot(kill_slot),
      .o_busy(busy_idft)
  );

  mh_demap #(
      .ENABLE_256QAM(ENABLE_256QAM)
  ) u_demap (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_td_valid(td_valid),
      .o_td_ready(td_ready),
      .i_td(td),
      .o_llr_valid(llr_valid),
      .i_llr_ready(llr_ready),
      .o_llr(llr),
      .i_kill_valid(kill_valid),
      .i_kill_slot(kill_slot),
      .o_busy(busy_demap)
  );

  mh_rrec u_rrec (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_be_job_valid(be_job_valid),
      .o_be_job_ready(be_job_ready),
      .i_be_job(be_job),
      .i_llr_valid(llr_valid),
      .o_llr_ready(llr_ready),
      .i_llr(llr),
      .i_colperm(colperm),
      .i_rv_col(rv_col),
      .o_stg_valid(stg_valid),
      .i_stg_ready(stg_ready),
      .o_stg_hdr(stg_hdr),
      .o_stg(stg),
      .i_stg_rerun(stg_rerun),
      .o_init_done(rrec_init_done),
      .i_seg_valid(seg_valid),
      .o_seg_ready(seg_ready),
      .i_seg_tb_size(seg_tb_size),
      .i_seg_modulation(seg_modulation),
      .i_seg_num_rb(seg_num_rb),
      .o_seg_rsp_valid(seg_rsp_valid),
      .o_seg_legal(seg_legal),
      .o_seg(seg),
      .i_parity_inject(rrec_parity_inject),
      .i_parity_clear(parity_clear),
      .o_parity_injected(rrec_parity_injected),
      .o_parity_err_valid(rrec_parity_err_valid),
      .o_parity_err_slot(rrec_parity_err_slot),
      .i_kill_valid(kill_valid),
      .i_kill_slot(kill_slot),
      .o_busy(busy_rrec),
      .o_stage_used(stage_used),
      // bank-conflict pulse, used by the unit testbench only
      /* verilator lint_off PINCONNECTEMPTY */
      .o_conflict()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  mh_harq u_harq (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_stg_valid(stg_valid),
      .o_stg_ready(stg_ready),
      .i_stg_hdr(stg_hdr),
      .i_stg(stg),
      .o_dec_valid(dec_valid),
      .i_dec_ready(dec_ready),
      .o_dec_hdr(dec_hdr),
      .o_dec(dec),
      .o_dec_restart(dec_restart),
      .o_stg_rerun(stg_rerun),
      .o_ar_valid(ar_valid[REQ_HARQ]),
      .i_ar_ready(ar_ready[REQ_HARQ]),
      .o_ar_addr(ar_addr[REQ_HARQ]),
      .o_ar_len(ar_len[REQ_HARQ]),
      .o_ar_id(ar_id[REQ_HARQ]),
      .i_r_valid(r_valid[REQ_HARQ]),
      .i_r_data(r_data),
      .i_r_resp(r_resp),
      .i_r_last(r_last),
      .i_r_id(r_id),
      .o_aw_valid(aw_valid[REQ_HARQ]),
      .i_aw_ready(aw_ready[REQ_HARQ]),
      .o_aw_addr(aw_addr[REQ_HARQ]),
      .o_aw_len(aw_len[REQ_HARQ]),
      .o_aw_id(aw_id[REQ_HARQ]),
      .o_w_valid(w_valid[REQ_HARQ]),
      .i_w_ready(w_ready[REQ_HARQ]),
      .o_w_data(w_data[REQ_HARQ]),
      .o_w_strb(w_strb[REQ_HARQ]),
      .o_w_last(w_last[REQ_HARQ]),
      .i_b_valid(b_valid[REQ_HARQ]),
      .i_b_resp(b_resp),
      .i_b_id(b_id),
      .i_harq_base(harq_base),
      .i_harq_stride(harq_stride),
      .i_harq_size(harq_size),
      .i_acq_valid(acq_valid),
      .o_acq_ready(acq_ready),
      .i_acq(acq),
      .o_acq_rsp_valid(acq_rsp_valid),
      .o_acq_rsp(acq_rsp),
      .i_rel_valid(rel_valid),
      .o_rel_ready(rel_ready),
      .i_rel(rel),
      .o_flags_valid(flags_valid),
      .o_flags(flags),
      .o_combined(harq_combined),
      .i_cmd_valid(cmd_valid),
      .i_cmd_proc(cmd_proc),
      .i_cmd_op(cmd_op),
      .o_cmd_done(cmd_done),
      .o_cmd_entry(cmd_entry),
      .o_init_done(harq_init_done),
      .i_admit_valid(admit_valid),
      .i_admit_slot(admit_slot),
      .i_kill_valid(kill_valid),
      .i_kill_slot(kill_slot),
      .o_busy(busy_harq)
  );

  mh_crc_matrix u_crc_matrix (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_poly_a(crc_poly_a),
      .i_poly_b(crc_poly_b),
      .i_init_a(crc_init_a),
      .i_init_b(crc_init_b),
      .o_mats_a(crc_mats_a),
      .o_mats_b(crc_mats_b),
      .o_valid(crc_mats_valid)
  );

  mh_tdec #(
      .N_ENGINES(N_ENGINES)
  ) u_tdec (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_dec_valid(dec_valid),
      .o_dec_ready(dec_ready),
      .i_dec_hdr(dec_hdr),
      .i_dec(dec),
      .i_dec_restart(dec_restart),
      .o_qpp_idx(qpp_idx),
      .i_qpp(qpp),
      .i_dec_cfg(dec_cfg),
      .i_mats_a(crc_mats_a),
      .i_mats_b(crc_mats_b),
      .o_bits_valid(bits_valid),
      .i_bits_ready(bits_ready),
      .o_bits_hdr(bits_hdr),
      .o_bits(bits),
      .o_result(result),
      .o_err_valid(err_valid),
      .o_err_slot(err_slot),
      .o_err_reason(err_reason),
      .i_inject_input(inject_input),
      .i_inject_ext(inject_ext),
      .i_inject_clear(parity_clear),
      .o_injected_input(injected_input),
      .o_injected_ext(injected_ext),
      .i_kill_valid(kill_valid),
      .i_kill_slot(kill_slot),
      .i_killed(killed),
      .o_busy(busy_tdec),
      .o_inbuf_used(inbuf_used)
  );

  mh_crc u_crc (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_bits_valid(bits_valid),
      .o_bits_ready(bits_ready),
      .i_bits_hdr(bits_hdr),
      .i_bits(bits),
      .i_result(result),
      .i_mats_a(crc_mats_a),
      .o_aw_valid(aw_valid[REQ_CRC]),
      .i_aw_ready(aw_ready[REQ_CRC]),
      .o_aw_addr(aw_addr[REQ_CRC]),
      .o_aw_len(aw_len[REQ_CRC]),
      .o_aw_id(aw_id[REQ_CRC]),
      .o_w_valid(w_valid[REQ_CRC]),
      .i_w_ready(w_ready[REQ_CRC]),
      .o_w_data(w_data[REQ_CRC]),
      .o_w_strb(w_strb[REQ_CRC]),
      .o_w_last(w_last[REQ_CRC]),
      .i_b_valid(b_valid[REQ_CRC]),
      .i_b_resp(b_resp),
      .i_b_id(b_id),
      .o_res_valid(res_valid),
      .o_res(res),
      .o_err_valid(out_err_valid),
      .o_err_slot(out_err_slot),
      .i_kill_valid(kill_valid),
      .i_kill_slot(kill_slot),
      .i_killed(killed),
      .o_busy(busy_crc)
  );

  // mh_crc only writes
  assign ar_valid[REQ_CRC] = 1'b0;
  assign ar_addr[REQ_CRC] = '0;
  assign ar_len[REQ_CRC] = '0;
  assign ar_id[REQ_CRC] = '0;

  if (ENABLE_ENC) begin : g_enc
    mh_enc u_enc (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_job_valid(enc_job_valid),
        .o_job_ready(enc_job_ready),
        .i_job(enc_job),
        .o_done_valid(enc_done_valid),
        .o_done(enc_done),
        .i_kill_valid(kill_valid),
        .i_kill_slot(kill_slot),
        .o_busy(busy_enc),
        .o_qpp_idx(enc_qpp_idx),
        .i_qpp(enc_qpp),
        .i_colperm(colperm),
        .i_rv_col(rv_col),
        .i_mats_a(crc_mats_a),
        .i_mats_b(crc_mats_b),
        .o_ar_valid(ar_valid[REQ_ENC]),
        .i_ar_ready(ar_ready[REQ_ENC]),
        .o_ar_addr(ar_addr[REQ_ENC]),
        .o_ar_len(ar_len[REQ_ENC]),
        .o_ar_id(ar_id[REQ_ENC]),
        .i_r_valid(r_valid[REQ_ENC]),
        .i_r_data(r_data),
        .i_r_resp(r_resp),
        .i_r_last(r_last),
        .i_r_id(r_id),
        .o_aw_valid(aw_valid[REQ_ENC]),
        .i_aw_ready(aw_ready[REQ_ENC]),
        .o_aw_addr(aw_addr[REQ_ENC]),
        .o_aw_len(aw_len[REQ_ENC]),
        .o_aw_id(aw_id[REQ_ENC]),
        .o_w_valid(w_valid[REQ_ENC]),
        .i_w_ready(w_ready[REQ_ENC]),
        .o_w_data(w_data[REQ_ENC]),
        .o_w_strb(w_strb[REQ_ENC]),
        .o_w_last(w_last[REQ_ENC]),
        .i_b_valid(b_valid[REQ_ENC]),
        .i_b_resp(b_resp),
        .i_b_id(b_id)
    );
  end else begin : g_no_enc
    // the encoder's requester port stays idle and its job port is never offered a job
    assign enc_job_ready = 1'b0;
    assign enc_done_valid = 1'b0;
    assign enc_done = '0;
    assign busy_enc = '0;
    assign enc_qpp_idx = '0;
    logic unused_enc;
    assign unused_enc = ^{enc_job_valid, enc_job, enc_qpp};
    assign ar_valid[REQ_ENC] = 1'b0;
    assign ar_addr[REQ_ENC] = '0;
    assign ar_len[REQ_ENC] = '0;
    assign ar_id[REQ_ENC] = '0;
    assign aw_valid[REQ_ENC] = 1'b0;
    assign aw_addr[REQ_ENC] = '0;
    assign aw_len[REQ_ENC] = '0;
    assign aw_id[REQ_ENC] = '0;
    assign w_valid[REQ_ENC] = 1'b0;
    assign w_data[REQ_ENC] = '0;
    assign w_strb[REQ_ENC] = '0;
    assign w_last[REQ_ENC] = 1'b0;
  end

  mh_bus #(
      .N_REQ(N_REQ)
  ) u_bus (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_ar_valid(ar_valid),
      .o_ar_ready(ar_ready),
      .i_ar_addr(ar_addr),
      .i_ar_len(ar_len),
      .i_ar_id(ar_id),
      .o_r_valid(r_valid),
      .o_r_data(r_data),
      .o_r_resp(r_resp),
      .o_r_last(r_last),
      .o_r_id(r_id),
      .i_aw_valid(aw_valid),
      .o_aw_ready(aw_ready),
      .i_aw_addr(aw_addr),
      .i_aw_len(aw_len),
      .i_aw_id(aw_id),
      .i_w_valid(w_valid),
      .o_w_ready(w_ready),
      .i_w_data(w_data),
      .i_w_strb(w_strb),
      .i_w_last(w_last),
      .o_b_valid(b_valid),
      .o_b_resp(b_resp),
      .o_b_id(b_id),
      .o_axi_awid(o_axi_awid),
      .o_axi_awaddr(o_axi_awaddr),
      .o_axi_awlen(o_axi_awlen),
      .o_axi_awsize(o_axi_awsize),
      .o_axi_awburst(o_axi_awburst),
      .o_axi_awvalid(o_axi_awvalid),
      .i_axi_awready(i_axi_awready),
      .o_axi_wdata(o_axi_wdata),
      .o_axi_wstrb(o_axi_wstrb),
      .o_axi_wlast(o_axi_wlast),
      .o_axi_wvalid(o_axi_wvalid),
      .i_axi_wready(i_axi_wready),
      .i_axi_bid(i_axi_bid),
      .i_axi_bresp(i_axi_bresp),
      .i_axi_bvalid(i_axi_bvalid),
      .o_axi_bready(o_axi_bready),
      .o_axi_arid(o_axi_arid),
      .o_axi_araddr(o_axi_araddr),
      .o_axi_arlen(o_axi_arlen),
      .o_axi_arsize(o_axi_arsize),
      .o_axi_arburst(o_axi_arburst),
      .o_axi_arvalid(o_axi_arvalid),
      .i_axi_arready(i_axi_arready),
      .i_axi_rid(i_axi_rid),
      .i_axi_rdata(i_axi_rdata),
      .i_axi_rresp(i_axi_rresp),
      .i_axi_rlast(i_axi_rlast),
      .i_axi_rvalid(i_axi_rvalid),
      .o_axi_rready(o_axi_rready)
  );

  // statistics: a code block leaves the decoder
  assign stat_cb = bits_valid && bits_ready && bits.last;

`ifndef SYNTHESIS
  a_no_request_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !init_done |-> !o_axi_arvalid && !o_axi_awvalid);
  a_carriers_ready_out_of_reset :
  assert property (@(posedge i_clk) o_car_tready == {N_CARRIERS{i_rst_n}});
  a_kill_slot_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) kill_valid |-> !$isunknown(kill_slot));

  // killed state of a slot, which mh_crc reads in place of kill marks on its queued writes
  a_kill_marks_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) kill_valid |-> killed[kill_slot]);

  for (genvar s = 0; s < N_JOB_SLOTS; s++) begin : g_killed_held
    a_killed_held_while_crc_busy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) killed[s] && busy_crc[s] |=> killed[s]);
  end

  // valid and data held until ready, unless the job's kill ends the transfer
  property p_hold(valid, ready, data, ended);
    @(posedge i_clk) disable iff (!i_rst_n) valid && !ready && !ended |=> valid && $stable(
        data
    );
  endproperty

  a_smp_hold :
  assert property (p_hold(smp_valid, smp_ready, smp, 1'b0));
  // mh_ctl withdraws a job offer in the cycle that the job's kill goes out
  property p_offer(valid, ready, data, slot);
    @(posedge i_clk) disable iff (!i_rst_n) valid && !ready |=> (valid && $stable(
        data
    )) || (kill_valid && kill_slot == $past(
        slot
    ));
  endproperty

  a_fe_job_hold :
  assert property (p_offer(fe_job_valid, fe_job_ready, fe_job, fe_job.slot));
  a_re_hold :
  assert property (p_hold(re_valid, re_ready, re, kill_valid && kill_slot == re.slot));
  a_eq_hold :
  assert property (p_hold(eq_valid, eq_ready, eq, kill_valid && kill_slot == eq.slot));
  a_td_hold :
  assert property (p_hold(td_valid, td_ready, td, kill_valid && kill_slot == td.slot));
  a_llr_hold :
  assert property (p_hold(llr_valid, llr_ready, llr, kill_valid && kill_slot == llr.slot));
  a_be_job_hold :
  assert property (p_offer(be_job_valid, be_job_ready, be_job, be_job.slot));
  a_seg_hold :
  assert property (p_hold(seg_valid, seg_ready, {seg_tb_size, seg_modulation, seg_num_rb}, 1'b0));
  a_acq_hold :
  assert property (p_hold(acq_valid, acq_ready, acq, 1'b0));
  a_rel_hold :
  assert property (p_hold(rel_valid, rel_ready, rel, 1'b0));
  a_enc_job_hold :
  assert property (p_offer(enc_job_valid, enc_job_ready, enc_job, enc_job.slot));

  // mh_harq asks for a rerun of the staged block after a fetch error, which restarts the drain
  a_stg_hold :
  assert property (p_hold(
      stg_valid, stg_ready, {stg_hdr, stg}, (kill_valid && kill_slot == stg_hdr.slot) || stg_rerun
  ));
  a_dec_hold :
  assert property (p_hold(
      dec_valid, dec_ready, {dec_hdr, dec}, kill_valid && kill_slot == dec_hdr.slot
  ));
  a_bits_hold :
  assert property (p_hold(
      bits_valid, bits_ready, {bits_hdr, bits, result}, kill_valid && kill_slot == bits_hdr.slot
  ));

  // requester ports of the bus
  for (genvar r = 0; r < N_REQ; r++) begin : g_bus_hold
    a_ar_hold :
    assert property (p_hold(ar_valid[r], ar_ready[r], {ar_addr[r], ar_len[r], ar_id[r]}, 1'b0));
    a_aw_hold :
    assert property (p_hold(aw_valid[r], aw_ready[r], {aw_addr[r], aw_len[r], aw_id[r]}, 1'b0));
    a_w_hold :
    assert property (p_hold(w_valid[r], w_ready[r], {w_data[r], w_strb[r], w_last[r]}, 1'b0));
  end

  // Parity injections held by the three memories, rebuilt from their ports. A memory that stored
  // flipped parity after a withdrawal fails a_parity_stored_held.
  logic [mh_regs_pkg::N_PARITY_MEMS-1:0] parity_held_r;
  logic [mh_regs_pkg::N_PARITY_MEMS-1:0] parity_stored;

  assign parity_stored = {injected_ext, injected_input, rrec_parity_injected};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) parity_held_r <= '0;
    else if (parity_clear) parity_held_r <= parity_inject;
    else parity_held_r <= parity_held_r & ~parity_stored;
  end

  a_parity_stored_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (parity_stored & ~parity_held_r) == '0);
  a_parity_one_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(parity_held_r));
  a_parity_arm_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) parity_arm == |parity_held_r);
`endif

endmodule
