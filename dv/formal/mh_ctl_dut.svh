  // four-entry rings
  localparam logic [RING_SIZE_W-1:0] RING_N = RING_SIZE_W'(2);

  // the HARQ window only decides legality, which the segmentation and acquire answers leave
  // free, so it is fixed to keep its multiplier out of the solver
  localparam logic [HARQ_STRIDE_W-1:0] HARQ_STRIDE = HARQ_STRIDE_W'(32'h0008_0000);
  localparam logic [HARQ_SIZE_W-1:0] HARQ_SIZE = HARQ_SIZE_W'(32'h0040_0000);

  /* verilator lint_off UNUSEDSIGNAL */
  // outputs outside the properties
  logic [RING_IDX_W-1:0] o_desc_cons;
  logic [RING_IDX_W-1:0] o_cpl_prod;
  logic o_init_done;
  logic o_cpl_halted;
  logic o_idle;
  logic [N_IRQ-1:0] o_irq_cause;
  logic o_stat_job;
  logic o_stat_crc_fail;
  logic o_stat_killed;
  logic [SLOT_W:0] o_slots_used;
  logic [2:0] o_cpl_queued;
  logic o_ar_valid;
  logic [AXI_ADDR_W-1:0] o_ar_addr;
  logic [7:0] o_ar_len;
  logic [REQ_ID_W-1:0] o_ar_id;
  logic o_aw_valid;
  logic [AXI_ADDR_W-1:0] o_aw_addr;
  logic [7:0] o_aw_len;
  logic [REQ_ID_W-1:0] o_aw_id;
  logic o_w_valid;
  logic [AXI_DATA_W-1:0] o_w_data;
  logic [AXI_STRB_W-1:0] o_w_strb;
  logic o_w_last;
  logic o_seg_valid;
  logic [TB_W-1:0] o_seg_tb_size;
  mod_e o_seg_modulation;
  logic [RB_W-1:0] o_seg_num_rb;
  logic o_acq_valid;
  harq_acq_t o_acq;
  logic o_rel_valid;
  harq_rel_t o_rel;
  logic o_fe_job_valid;
  fe_job_t o_fe_job;
  logic o_be_job_valid;
  be_job_t o_be_job;
  logic o_enc_job_valid;
  enc_job_t o_enc_job;
  logic o_admit_valid;
  logic [SLOT_W-1:0] o_admit_slot;
  logic o_kill_valid;
  logic [SLOT_W-1:0] o_kill_slot;
  /* verilator lint_on UNUSEDSIGNAL */

  mh_ctl dut (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_enable(i_enable),
      .i_resume(i_resume),
      .i_time(i_time),
      .i_desc_base(i_desc_base),
      .i_desc_size(RING_N),
      .i_desc_prod(i_desc_prod),
      .o_desc_cons(o_desc_cons),
      .i_cpl_base(i_cpl_base),
      .i_cpl_size(RING_N),
      .i_cpl_cons(i_cpl_cons),
      .o_cpl_prod(o_cpl_prod),
      .o_init_done(o_init_done),
      .o_cpl_halted(o_cpl_halted),
      .o_idle(o_idle),
      .i_car_enable(i_car_enable),
      .i_car_abort(i_car_abort),
      .i_harq_stride(HARQ_STRIDE),
      .i_harq_size(HARQ_SIZE),
      .i_seed('0),
      .o_irq_cause(o_irq_cause),
      .o_stat_job(o_stat_job),
      .o_stat_crc_fail(o_stat_crc_fail),
      .o_stat_killed(o_stat_killed),
      .o_slots_used(o_slots_used),
      .o_cpl_queued(o_cpl_queued),
      .i_harq_init_done(harq_init_done),
      .i_rrec_init_done(i_rrec_init_done),
      .o_ar_valid(o_ar_valid),
      .i_ar_ready(i_ar_ready),
      .o_ar_addr(o_ar_addr),
      .o_ar_len(o_ar_len),
      .o_ar_id(o_ar_id),
      .i_r_valid(i_r_valid),
      .i_r_data(i_r_data),
      .i_r_resp(i_r_resp),
      .i_r_last(1'b1),
      .i_r_id('0),
      .o_aw_valid(o_aw_valid),
      .i_aw_ready(i_aw_ready),
      .o_aw_addr(o_aw_addr),
      .o_aw_len(o_aw_len),
      .o_aw_id(o_aw_id),
      .o_w_valid(o_w_valid),
      .i_w_ready(i_w_ready),
      .o_w_data(o_w_data),
      .o_w_strb(o_w_strb),
      .o_w_last(o_w_last),
      .i_b_valid(i_b_valid),
      .i_b_resp(i_b_resp),
      .i_b_id('0),
      .o_seg_valid(o_seg_valid),
      .i_seg_ready(i_seg_ready),
      .o_seg_tb_size(o_seg_tb_size),
      .o_seg_modulation(o_seg_modulation),
      .o_seg_num_rb(o_seg_num_rb),
      .i_seg_rsp_valid(i_seg_rsp_valid),
      .i_seg_legal(i_seg_legal),
      .i_seg(i_seg),
      .o_acq_valid(o_acq_valid),
      .i_acq_ready(acq_ready),
      .o_acq(o_acq),
      .i_acq_rsp_valid(acq_rsp_valid),
      .i_acq_rsp(acq_rsp),
      .o_rel_valid(o_rel_valid),
      .i_rel_ready(rel_ready),
      .o_rel(o_rel),
      .i_flags_valid(i_flags_valid),
      .i_flags(i_flags),
      .i_combined(i_combined),
      .i_sf_bad_valid(i_sf_bad_valid),
      .i_sf_bad_carrier(i_sf_bad_carrier),
      .i_sf_bad_subframe(i_sf_bad_subframe),
      .i_sf_valid(i_sf_valid),
      .i_sf(i_sf),
      .i_newest_sf(i_newest_sf),
      .i_newest_sf_valid(i_newest_sf_valid),
      .o_fe_job_valid(o_fe_job_valid),
      .i_fe_job_ready(i_fe_job_ready),
      .o_fe_job(o_fe_job),
      .i_est_valid(i_est_valid),
      .i_est(i_est),
      .i_late_valid(i_late_valid),
      .i_late_slot(i_late_slot),
      .o_be_job_valid(o_be_job_valid),
      .i_be_job_ready(i_be_job_ready),
      .o_be_job(o_be_job),
      .i_parity_err_valid(i_parity_err_valid),
      .i_parity_err_slot(i_parity_err_slot),
      .i_err_valid(i_err_valid),
      .i_err_slot(i_err_slot),
      .i_err_reason(i_err_reason),
      .i_out_err_valid(i_out_err_valid),
      .i_out_err_slot(i_out_err_slot),
      .i_res_valid(i_res_valid),
      .i_res(i_res),
      .o_enc_job_valid(o_enc_job_valid),
      .i_enc_job_ready(i_enc_job_ready),
      .o_enc_job(o_enc_job),
      .i_enc_done_valid(i_enc_done_valid),
      .i_enc_done(i_enc_done),
      .o_admit_valid(o_admit_valid),
      .o_admit_slot(o_admit_slot),
      .o_kill_valid(o_kill_valid),
      .o_kill_slot(o_kill_slot),
      .i_busy(i_busy)
  );
