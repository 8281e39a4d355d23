module mh_ctl_killed_formal
  import mh_pkg::*;
  import mh_ctl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                  i_enable,
    input logic                  i_resume,
    input logic [    TIME_W-1:0] i_time,
    input logic [AXI_ADDR_W-1:0] i_desc_base,
    input logic [RING_IDX_W-1:0] i_desc_prod,
    input logic [AXI_ADDR_W-1:0] i_cpl_base,
    input logic [RING_IDX_W-1:0] i_cpl_cons,
    input logic [N_CARRIERS-1:0] i_car_enable,
    input logic [N_CARRIERS-1:0] i_car_abort,
    input logic                  i_harq_init_done,
    input logic                  i_rrec_init_done,

    input logic                  i_ar_ready,
    input logic                  i_r_valid,
    input logic [AXI_DATA_W-1:0] i_r_data,
    input logic [           1:0] i_r_resp,
    input logic                  i_aw_ready,
    input logic                  i_w_ready,
    input logic                  i_b_valid,
    input logic [           1:0] i_b_resp,

    input logic                                      i_seg_ready,
    input logic                                      i_seg_rsp_valid,
    input logic                                      i_seg_legal,
    input seg_t                                      i_seg,
    input logic                                      i_acq_ready,
    input logic                                      i_acq_rsp_valid,
    input harq_acq_rsp_t                             i_acq_rsp,
    input logic                                      i_rel_ready,
    input logic                                      i_flags_valid,
    input harq_flags_t                               i_flags,
    input logic          [N_JOB_SLOTS-1:0]           i_combined,
    input logic                                      i_sf_bad_valid,
    input logic          [      CAR_W-1:0]           i_sf_bad_carrier,
    input logic          [       SF_W-1:0]           i_sf_bad_subframe,
    input logic                                      i_sf_valid,
    input sf_event_t                                 i_sf,
    input logic          [ N_CARRIERS-1:0][SF_W-1:0] i_newest_sf,
    input logic          [ N_CARRIERS-1:0]           i_newest_sf_valid,
    input logic                                      i_fe_job_ready,
    input logic                                      i_est_valid,
    input est_t                                      i_est,
    input logic                                      i_late_valid,
    input logic          [     SLOT_W-1:0]           i_late_slot,
    input logic                                      i_be_job_ready,
    input logic                                      i_parity_err_valid,
    input logic          [     SLOT_W-1:0]           i_parity_err_slot,
    input logic                                      i_err_valid,
    input logic          [     SLOT_W-1:0]           i_err_slot,
    input kill_reason_e                              i_err_reason,
    input logic                                      i_out_err_valid,
    input logic          [     SLOT_W-1:0]           i_out_err_slot,
    input logic                                      i_res_valid,
    input job_result_t                               i_res,
    input logic                                      i_enc_job_ready,
    input logic                                      i_enc_done_valid,
    input enc_done_t                                 i_enc_done,
    input logic          [N_JOB_SLOTS-1:0]           i_busy,
    input logic          [N_JOB_SLOTS-1:0]           i_busy_crc
);

  localparam int N = N_JOB_SLOTS;

  // the job table environment with every answer bound lifted, so units, the process table and
  // the handshakes may wait any number of cycles
  mh_ctl_bound_formal #(
      .HAND_BOUND(256),
      .BUSY_BOUND(256),
      .REL_BOUND (256)
  ) u_env (
      .*
  );

  // kill rule: o_killed of a slot holds from its kill until a new job is admitted into the slot,
  // and does not drop while mh_crc shows the slot busy
  logic [N-1:0] killed;
  logic [N-1:0] killed_prev_r;
  logic [N-1:0] crc_busy_r;

  assign killed = u_env.dut.o_killed;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      killed_prev_r <= '0;
      crc_busy_r <= '0;
    end else begin
      killed_prev_r <= killed;
      crc_busy_r <= i_busy_crc;
    end
  end

  logic p_kill_marks_slot;
  logic p_killed_held;
  logic h_killed_free;

  always_comb begin
    p_kill_marks_slot = !u_env.dut.o_kill_valid || killed[u_env.dut.o_kill_slot];
    p_killed_held = (killed_prev_r & crc_busy_r & ~killed) == '0;
    // a killed slot that has passed the finish stage is not busy in mh_crc
    h_killed_free = ((killed & (u_env.dut.cmpl_r | ~u_env.dut.occ_r)) & ~(killed_prev_r & ~crc_busy_r))
        == '0;
  end

`ifdef FORMAL
  always_comb begin
    // mh_crc is one of the units whose busy bitmaps mh_ctl sees ORed, and it never starts to show
    // a slot busy while the slot is killed
    assume ((i_busy_crc & ~i_busy) == '0);
    assume ((i_busy_crc & ~crc_busy_r & killed_prev_r) == '0);
    if (u_env.started_r && i_rst_n) begin
`ifndef KILLED_RULE_ONLY
      assert (h_killed_free);
`endif
      assert (p_kill_marks_slot);
      assert (p_killed_held);
    end
  end
`else
  a_kill_marks_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p_kill_marks_slot);
  a_killed_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p_killed_held);
`endif

endmodule
