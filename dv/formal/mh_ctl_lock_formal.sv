module mh_ctl_lock_formal
  import mh_pkg::*;
  import mh_ctl_pkg::*;
#(
    localparam int N = N_JOB_SLOTS
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                                 i_enable,
    input logic                                 i_resume,
    input logic [       TIME_W-1:0]             i_time,
    input logic [   AXI_ADDR_W-1:0]             i_desc_base,
    input logic [   RING_IDX_W-1:0]             i_desc_prod,
    input logic [   AXI_ADDR_W-1:0]             i_cpl_base,
    input logic [   RING_IDX_W-1:0]             i_cpl_cons,
    input logic [   N_CARRIERS-1:0]             i_car_enable,
    input logic [   N_CARRIERS-1:0]             i_car_abort,
    input logic                                 i_rrec_init_done,

    input logic                  i_ar_ready,
    input logic                  i_r_valid,
    input logic [AXI_DATA_W-1:0] i_r_data,
    input logic [           1:0] i_r_resp,
    input logic                  i_aw_ready,
    input logic                  i_w_ready,
    input logic                  i_b_valid,
    input logic [           1:0] i_b_resp,

    input logic                i_seg_ready,
    input logic                i_seg_rsp_valid,
    input logic                i_seg_legal,
    input seg_t                i_seg,
    input logic                i_flags_valid,
    input harq_flags_t         i_flags,
    input logic [N-1:0]        i_combined,
    input logic                i_sf_bad_valid,
    input logic [   CAR_W-1:0] i_sf_bad_carrier,
    input logic [    SF_W-1:0] i_sf_bad_subframe,
    input logic                i_sf_valid,
    input sf_event_t           i_sf,
    input logic [N_CARRIERS-1:0][SF_W-1:0] i_newest_sf,
    input logic [N_CARRIERS-1:0] i_newest_sf_valid,
    input logic                i_fe_job_ready,
    input logic                i_est_valid,
    input est_t                i_est,
    input logic                i_late_valid,
    input logic [  SLOT_W-1:0] i_late_slot,
    input logic                i_be_job_ready,
    input logic                i_parity_err_valid,
    input logic [  SLOT_W-1:0] i_parity_err_slot,
    input logic                i_err_valid,
    input logic [  SLOT_W-1:0] i_err_slot,
    input kill_reason_e        i_err_reason,
    input logic                i_out_err_valid,
    input logic [  SLOT_W-1:0] i_out_err_slot,
    input logic                i_res_valid,
    input job_result_t         i_res,
    input logic                i_enc_job_ready,
    input logic                i_enc_done_valid,
    input enc_done_t           i_enc_done,
    input logic [N-1:0]        i_busy,

    // process table side
    input logic [N-1:0] i_fetch_error,
    input logic [N-1:0] i_write_error,
    input logic i_mark_valid,
    input logic [PROC_W-1:0] i_mark_proc,
    input logic i_cmd_valid,
    input logic [PROC_W-1:0] i_cmd_proc,
    input proc_cmd_e i_cmd_op,

    // process watched in simulation; formal picks it inside the memory
    input logic [PROC_W-1:0] i_track_proc
);

  logic acq_ready;
  logic acq_rsp_valid;
  harq_acq_rsp_t acq_rsp;
  logic rel_ready;
  logic harq_init_done;

  /* verilator lint_off UNUSEDSIGNAL */
  // table outputs outside ownership
  logic cmd_done;
  proc_entry_t cmd_entry;
  /* verilator lint_on UNUSEDSIGNAL */

`include "mh_ctl_dut.svh"

  mh_harq_table u_table (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_acq_valid(o_acq_valid),
      .o_acq_ready(acq_ready),
      .i_acq(o_acq),
      .o_acq_rsp_valid(acq_rsp_valid),
      .o_acq_rsp(acq_rsp),
      .i_rel_valid(o_rel_valid),
      .o_rel_ready(rel_ready),
      .i_rel(o_rel),
      .i_fetch_error(i_fetch_error),
      .i_write_error(i_write_error),
      .i_mark_valid(i_mark_valid),
      .i_mark_proc(i_mark_proc),
      .i_cmd_valid(i_cmd_valid),
      .i_cmd_proc(i_cmd_proc),
      .i_cmd_op(i_cmd_op),
      .o_cmd_done(cmd_done),
      .o_cmd_entry(cmd_entry),
      .o_init_done(harq_init_done)
  );

  // watched process and its entry as the next access will see it
  logic [PROC_W-1:0] track_proc;
  proc_entry_t track_entry;
  proc_entry_t track_next;

`ifdef FORMAL
  assign track_proc  = u_table.u_table.track_addr_r;
  assign track_entry = u_table.u_table.track_data_r;
`else
  assign track_proc  = i_track_proc;
  assign track_entry = u_table.u_table.mem_r[i_track_proc];
`endif

  assign track_next = (u_table.s2_valid_r && (u_table.s2_proc_r == track_proc))
      ? u_table.s2_entry_r : track_entry;

  // reference: which slot holds which process, from grants and accepted releases
  logic acq_take;
  logic rel_take;
  logic [PROC_W-1:0] acq_proc_r;
  logic [N-1:0] hold_r;
  logic [N-1:0][PROC_W-1:0] proc_r;
  logic [N-1:0][1:0] rel_age_r;
  logic granted;

  assign acq_take = o_acq_valid && acq_ready;
  assign rel_take = o_rel_valid && rel_ready;
  assign granted  = acq_rsp_valid && (acq_rsp.result == ACQ_GRANTED);

  always_ff @(posedge i_clk) begin
    if (acq_take) acq_proc_r <= o_acq.harq_proc;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r <= '0;
      proc_r <= '0;
      rel_age_r <= '1;
    end else begin
      for (int s = 0; s < N; s++) begin
        if (rel_age_r[s] != 2'd3) rel_age_r[s] <= rel_age_r[s] + 1'b1;
      end
      if (rel_take) begin
        hold_r[o_rel.slot] <= 1'b0;
        rel_age_r[o_rel.slot] <= '0;
      end
      if (granted) begin
        hold_r[acq_rsp.slot] <= 1'b1;
        proc_r[acq_rsp.slot] <= acq_proc_r;
      end
    end
  end

  // a job in flight: admitted, a decode job, and its release not yet accepted
  logic [N-1:0] released_r;
  logic [N-1:0] live;
  logic [N-1:0] admitting;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      released_r <= '0;
    end else begin
      if (rel_take) released_r[o_rel.slot] <= 1'b1;
      if (dut.admit_valid) released_r[dut.admit_slot] <= 1'b0;
    end
  end

  localparam logic [3:0] ADMIT_STATE = 4'd8;

  always_comb begin
    for (int s = 0; s < N; s++) begin
      live[s] = dut.occ_r[s] && !dut.enc_r[s] && !released_r[s];
      admitting[s] = (dut.u_admit.state_r == ADMIT_STATE) && (dut.u_admit.slot_r == SLOT_W'(s));
    end
  end

  // environment state for the assumptions
  logic [2:0] reads_r;
  logic [2:0] writes_r;
  logic seg_wait_r;
  logic acq_pend_r;
  logic [SLOT_W-1:0] acq_slot_r;
  logic acquiring;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reads_r <= '0;
      writes_r <= '0;
      seg_wait_r <= 1'b0;
      acq_pend_r <= 1'b0;
      acq_slot_r <= '0;
    end else begin
      reads_r <= reads_r + 3'(o_ar_valid && i_ar_ready) - 3'(i_r_valid);
      writes_r <= writes_r + 3'(o_w_valid && i_w_ready) - 3'(i_b_valid);
      if (o_seg_valid && i_seg_ready) seg_wait_r <= 1'b1;
      else if (i_seg_rsp_valid) seg_wait_r <= 1'b0;
      if (acq_take) begin
        acq_pend_r <= 1'b1;
        acq_slot_r <= o_acq.slot;
      end else if (acq_rsp_valid) begin
        acq_pend_r <= 1'b0;
      end
    end
  end

  // an acquire of the watched process on its way to the reference
  assign acquiring = (acq_pend_r && (acq_proc_r == track_proc))
      && ((track_next.owner == acq_slot_r) || (track_entry.owner == acq_slot_r));

  // exits, recorded when the kill is picked and seen at the release
  logic [N-1:0] kill_dispatched_r;
  logic [N-1:0] kill_busy_r;
  logic rel_killed;
  kill_reason_e rel_reason;
  logic rel_dispatched;
  logic rel_busy;
  logic rel_result;

  always_ff @(posedge i_clk) begin
    if (dut.kill_pick_valid) begin
      kill_dispatched_r[dut.kill_pick] <= dut.disp_r[dut.kill_pick];
      kill_busy_r[dut.kill_pick] <= dut.busy_r[dut.kill_pick] || i_busy[dut.kill_pick];
    end
  end

  assign rel_killed = rel_take && dut.u_finish.killed_r;
  assign rel_reason = dut.u_finish.reason_r;
  assign rel_dispatched = kill_dispatched_r[o_rel.slot];
  assign rel_busy = kill_busy_r[o_rel.slot];
  assign rel_result = rel_take && !dut.u_finish.killed_r;

  logic p_release_right;
  logic p_grant_exclusive;
  logic p_live_holds;
  logic p_free_released;
  logic p_lock_owned;
  logic p_owner_locks;
  logic p_unlock_bound;

  assign p_release_right = !rel_take || (hold_r[o_rel.slot] && (o_rel.harq_proc == proc_r[o_rel.slot]));
  always_comb begin
    p_grant_exclusive = 1'b1;
    for (int s = 0; s < N; s++) begin
      if (granted && (acq_proc_r == track_proc) && hold_r[s] && (proc_r[s] == track_proc))
        p_grant_exclusive = 1'b0;
    end
  end

  assign p_free_released = !dut.bld_free || !hold_r[dut.bld_free_slot];

  always_comb begin
    p_live_holds  = 1'b1;
    p_owner_locks = 1'b1;
    for (int s = 0; s < N; s++) begin
      if (live[s] && !hold_r[s]) p_live_holds = 1'b0;
      if (harq_init_done && hold_r[s] && (proc_r[s] == track_proc)
          && !(track_next.owned && (track_next.owner == SLOT_W'(s))))
        p_owner_locks = 1'b0;
    end
  end

  // a locked process has an owner job in flight, or its owner's acquire or release is under way
  assign p_lock_owned = !harq_init_done || !track_next.owned
      || ((live[track_next.owner] || admitting[track_next.owner])
          && hold_r[track_next.owner] && (proc_r[track_next.owner] == track_proc))
      || (rel_age_r[track_next.owner] < 2'd2) || acquiring;
  assign p_unlock_bound = !harq_init_done || !track_entry.owned || hold_r[track_entry.owner]
      || (rel_age_r[track_entry.owner] < 2'd3) || acquiring;


`ifdef FORMAL
  logic started_r = 1'b0;
  logic [AXI_ADDR_W-1:0] desc_base_r;
  logic [AXI_ADDR_W-1:0] cpl_base_r;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    desc_base_r <= i_desc_base;
    cpl_base_r <= i_cpl_base;
  end

  // reset is free after the first cycle; bus, units and host answer only what was asked
  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (started_r) begin
      assume (i_desc_base == desc_base_r);
      assume (i_cpl_base == cpl_base_r);
    end
    assume (i_desc_base[4:0] == '0);
    assume (i_cpl_base[4:0] == '0);
    if (i_r_valid) assume (reads_r != '0);
    if (i_b_valid) assume (writes_r != '0);
    if (i_seg_rsp_valid) assume (seg_wait_r);
    if (i_res_valid) begin
      assume (dut.occ_r[i_res.slot] && dut.disp_r[i_res.slot] && !dut.enc_r[i_res.slot]);
    end
    if (i_enc_done_valid) begin
      assume (dut.occ_r[i_enc_done.slot] && dut.enc_r[i_enc_done.slot]
              && !dut.enc_wait_r[i_enc_done.slot]);
      assume (i_enc_done.status inside {ST_OK, ST_INPUT_ERROR, ST_OUTPUT_ERROR});
    end
  end

  always_comb begin
    if (started_r && i_rst_n) begin
      assert (p_release_right);
      assert (p_grant_exclusive);
      assert (p_live_holds);
      assert (p_free_released);
      assert (p_owner_locks);
      assert (p_lock_owned);
      assert (p_unlock_bound);
    end
  end

  // every exit reaches the release of the watched process
  logic rel_here;

  assign rel_here = rel_take && (o_rel.harq_proc == track_proc);

  always_comb begin
    if (started_r && i_rst_n) begin
      cover (rel_here && rel_result && dut.u_finish.res_r.tb_crc_ok && !dut.u_finish.res_r.all_zero);
      cover (rel_here && rel_result && !dut.u_finish.res_r.tb_crc_ok);
      cover (rel_here && rel_result && dut.u_finish.fetch_err_r);
      cover (rel_here && rel_result && dut.u_finish.write_err_r);
      cover (rel_here && rel_killed && (rel_reason == KILL_LATE) && !rel_dispatched);
      cover (rel_here && rel_killed && (rel_reason == KILL_LATE) && rel_dispatched);
      cover (rel_here && rel_killed && (rel_reason == KILL_ABORT) && !rel_dispatched);
      cover (rel_here && rel_killed && (rel_reason == KILL_ABORT) && rel_dispatched);
      cover (rel_here && rel_killed && (rel_reason == KILL_ABORT) && rel_busy);
      cover (rel_here && rel_killed && (rel_reason == KILL_PARITY));
      cover (rel_here && rel_killed && (rel_reason == KILL_TIMEOUT));
      cover (rel_here && rel_killed && (rel_reason == KILL_OUTPUT));
      cover (rel_here && rel_killed && (rel_reason == KILL_FRONT_END));
      cover (rel_here && track_next.invalidate_at_release);
    end
    if (started_r) cover (!i_rst_n && harq_init_done && track_entry.owned);
  end
`endif

endmodule
