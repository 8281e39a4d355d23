// mh_ctl_admit with its segmentation answer limited to what mh_seg can send: at least one block
// of the smaller E (n_small = C - (G' mod C)) and K- no larger than K+
module mh_ctl_admit_domain
  import mh_pkg::*;
  import mh_ctl_pkg::*;
(
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic                                   i_desc_valid,
    output logic                                   o_desc_ready,
    input  desc_entry_t                            i_desc,
    input  logic        [   N_CARRIERS-1:0]        i_car_enable,
    input  logic        [HARQ_STRIDE_W-1:0]        i_harq_stride,
    input  logic        [  HARQ_SIZE_W-1:0]        i_harq_size,
    input  logic        [      N_SEEDS-1:0][SEED_W-1:0] i_seed,
    output logic                                   o_seg_valid,
    input  logic                                   i_seg_ready,
    output logic        [         TB_W-1:0]        o_seg_tb_size,
    output mod_e                                   o_seg_modulation,
    output logic        [         RB_W-1:0]        o_seg_num_rb,
    input  logic                                   i_seg_rsp_valid,
    input  logic                                   i_seg_legal,
    input  seg_t                                   i_seg,
    output logic                                   o_acq_valid,
    input  logic                                   i_acq_ready,
    output harq_acq_t                              o_acq,
    input  logic                                   i_acq_rsp_valid,
    input  harq_acq_rsp_t                          i_acq_rsp,
    input  logic                                   i_free_valid,
    input  logic        [       SLOT_W-1:0]        i_free_slot,
    input  logic                                   i_admit_hold,
    output logic                                   o_admit_valid,
    output logic        [       SLOT_W-1:0]        o_admit_slot,
    output job_rec_t                               o_admit_rec,
    output logic        [       TIME_W-1:0]        o_admit_deadline,
    output logic                                   o_rej_valid,
    input  logic                                   i_rej_ready,
    output cpl_t                                   o_rej_cpl,
    output logic                                   o_credit_return,
    output logic                                   o_desc_error
);

  seg_t seg;

  always_comb begin
    seg = i_seg;
    if (i_seg.n_small == '0) seg.n_small = C_W'(1);
    if (i_seg.k_minus > i_seg.k_plus) seg.k_minus = i_seg.k_plus;
  end

  mh_ctl_admit u_admit (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_desc_valid    (i_desc_valid),
      .o_desc_ready    (o_desc_ready),
      .i_desc          (i_desc),
      .i_car_enable    (i_car_enable),
      .i_harq_stride   (i_harq_stride),
      .i_harq_size     (i_harq_size),
      .i_seed          (i_seed),
      .o_seg_valid     (o_seg_valid),
      .i_seg_ready     (i_seg_ready),
      .o_seg_tb_size   (o_seg_tb_size),
      .o_seg_modulation(o_seg_modulation),
      .o_seg_num_rb    (o_seg_num_rb),
      .i_seg_rsp_valid (i_seg_rsp_valid),
      .i_seg_legal     (i_seg_legal),
      .i_seg           (seg),
      .o_acq_valid     (o_acq_valid),
      .i_acq_ready     (i_acq_ready),
      .o_acq           (o_acq),
      .i_acq_rsp_valid (i_acq_rsp_valid),
      .i_acq_rsp       (i_acq_rsp),
      .i_free_valid    (i_free_valid),
      .i_free_slot     (i_free_slot),
      .i_admit_hold    (i_admit_hold),
      .o_admit_valid   (o_admit_valid),
      .o_admit_slot    (o_admit_slot),
      .o_admit_rec     (o_admit_rec),
      .o_admit_deadline(o_admit_deadline),
      .o_rej_valid     (o_rej_valid),
      .i_rej_ready     (i_rej_ready),
      .o_rej_cpl       (o_rej_cpl),
      .o_credit_return (o_credit_return),
      .o_desc_error    (o_desc_error)
  );

endmodule
