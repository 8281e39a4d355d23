module mh_ctl_bound_formal
  import mh_pkg::*;
  import mh_ctl_pkg::*;
#(
    // answer bounds assumed for the units and the process table, in cycles
    parameter int HAND_BOUND = 1,
    parameter int BUSY_BOUND = 1,
    parameter int REL_BOUND = 1,
    // stage bounds in cycles that mh_ctl spends itself
    parameter int SWEEP_BOUND = 3,
    parameter int PICK_BOUND = 6,
    parameter int FINISH_BOUND = 7,
    parameter int RELEASE_BOUND = 3 + (N_JOB_SLOTS - 1) * 8,
    // add the kill rule and mh_crc's busy bitmap
    parameter bit KILL_RULE = 1'b0,
    localparam int N = N_JOB_SLOTS,
    localparam int AGE_W = 8
) (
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

    input logic                                     i_seg_ready,
    input logic                                     i_seg_rsp_valid,
    input logic                                     i_seg_legal,
    input seg_t                                     i_seg,
    input logic                                     i_acq_ready,
    input logic                                     i_acq_rsp_valid,
    input harq_acq_rsp_t                            i_acq_rsp,
    input logic                                     i_rel_ready,
    input logic                                     i_flags_valid,
    input harq_flags_t                              i_flags,
    input logic          [         N-1:0]           i_combined,
    input logic                                     i_sf_bad_valid,
    input logic          [     CAR_W-1:0]           i_sf_bad_carrier,
    input logic          [      SF_W-1:0]           i_sf_bad_subframe,
    input logic                                     i_sf_valid,
    input sf_event_t                                i_sf,
    input logic          [N_CARRIERS-1:0][SF_W-1:0] i_newest_sf,
    input logic          [N_CARRIERS-1:0]           i_newest_sf_valid,
    input logic                                     i_fe_job_ready,
    input logic                                     i_est_valid,
    input est_t                                     i_est,
    input logic                                     i_late_valid,
    input logic          [    SLOT_W-1:0]           i_late_slot,
    input logic                                     i_be_job_ready,
    input logic                                     i_parity_err_valid,
    input logic          [    SLOT_W-1:0]           i_parity_err_slot,
    input logic                                     i_err_valid,
    input logic          [    SLOT_W-1:0]           i_err_slot,
    input kill_reason_e                             i_err_reason,
    input logic                                     i_out_err_valid,
    input logic          [    SLOT_W-1:0]           i_out_err_slot,
    input logic                                     i_res_valid,
    input job_result_t                              i_res,
    input logic                                     i_enc_job_ready,
    input logic                                     i_enc_done_valid,
    input enc_done_t                                i_enc_done,
    input logic          [         N-1:0]           i_busy,
    // read only with KILL_RULE
    input logic          [         N-1:0]           i_busy_crc
);

  logic harq_init_done;
  logic acq_ready;
  logic acq_rsp_valid;
  harq_acq_rsp_t acq_rsp;
  logic rel_ready;

  assign harq_init_done = i_harq_init_done;
  assign acq_ready = i_acq_ready;
  assign acq_rsp_valid = i_acq_rsp_valid;
  assign acq_rsp = i_acq_rsp;
  assign rel_ready = i_rel_ready;

  `include "mh_ctl_dut.svh"

  // environment state: outstanding requests and how long each side has waited
  logic [2:0] reads_r;
  logic seg_wait_r;
  logic acq_wait_r;
  logic [SLOT_W-1:0] acq_slot_r;
  logic [2:0] writes_r;
  logic [AGE_W-1:0] fe_wait_r;
  logic [AGE_W-1:0] be_wait_r;
  logic [AGE_W-1:0] enc_wait_r;
  logic [AGE_W-1:0] rel_wait_r;
  logic [N-1:0][AGE_W-1:0] busy_age_r;
  logic [N-1:0] answered_r;

  function automatic logic [AGE_W-1:0] wait_next(input logic [AGE_W-1:0] count,
                                                 input logic waiting);
    if (!waiting) return '0;
    return (count == '1) ? count : count + 1'b1;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reads_r <= '0;
      seg_wait_r <= 1'b0;
      acq_wait_r <= 1'b0;
      acq_slot_r <= '0;
      writes_r <= '0;
      fe_wait_r <= '0;
      be_wait_r <= '0;
      enc_wait_r <= '0;
      rel_wait_r <= '0;
    end else begin
      reads_r <= reads_r + 3'(o_ar_valid && i_ar_ready) - 3'(i_r_valid);
      if (o_seg_valid && i_seg_ready) seg_wait_r <= 1'b1;
      else if (i_seg_rsp_valid) seg_wait_r <= 1'b0;
      if (o_acq_valid && i_acq_ready) begin
        acq_wait_r <= 1'b1;
        acq_slot_r <= o_acq.slot;
      end else if (i_acq_rsp_valid) begin
        acq_wait_r <= 1'b0;
      end
      writes_r   <= writes_r + 3'(o_w_valid && i_w_ready) - 3'(i_b_valid);
      fe_wait_r  <= wait_next(fe_wait_r, o_fe_job_valid && !i_fe_job_ready);
      be_wait_r  <= wait_next(be_wait_r, o_be_job_valid && !i_be_job_ready);
      enc_wait_r <= wait_next(enc_wait_r, o_enc_job_valid && !i_enc_job_ready);
      rel_wait_r <= wait_next(rel_wait_r, o_rel_valid && !i_rel_ready);
    end
  end

  // a unit holds a slot for at most BUSY_BOUND cycles after the kill is sent or the result or
  // encoder end is reported
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      answered_r <= '0;
      busy_age_r <= '0;
    end else begin
      for (int s = 0; s < N; s++) begin
        logic answer;
        answer = (o_kill_valid && (o_kill_slot == SLOT_W'(s)))
            || (i_res_valid && (i_res.slot == SLOT_W'(s)))
            || (i_enc_done_valid && (i_enc_done.slot == SLOT_W'(s)));
        if (dut.admit_valid && (dut.admit_slot == SLOT_W'(s))) begin
          answered_r[s] <= 1'b0;
          busy_age_r[s] <= '0;
        end else if (answer || answered_r[s]) begin
          answered_r[s] <= 1'b1;
          busy_age_r[s] <= wait_next(busy_age_r[s], 1'b1);
        end
      end
    end
  end

  // deadline, carrier and subframe of each slot as admitted
  logic [N-1:0][TIME_W-1:0] deadline_r;
  logic [N-1:0][CAR_W-1:0] carrier_r;
  logic [N-1:0][SF_W-1:0] subframe_r;
  logic [N-1:0] late;
  logic [N-1:0] gone;

  // a subframe 2 to 511 behind the newest one of its carrier at the port has left the re store
  always_comb begin
    for (int s = 0; s < N; s++) begin
      logic [TIME_W-1:0] past;
      logic [  SF_W-1:0] behind;
      past = i_time - deadline_r[s];
      late[s] = (past != '0) && !past[TIME_W-1];
      behind = i_newest_sf[carrier_r[s]] - subframe_r[s];
      gone[s] = i_newest_sf_valid[carrier_r[s]] && (behind >= 2) && (behind <= 511);
    end
  end

  always_ff @(posedge i_clk) begin
    if (dut.admit_valid) begin
      deadline_r[dut.admit_slot] <= dut.admit_deadline;
      carrier_r[dut.admit_slot]  <= dut.admit_rec.job.carrier;
      subframe_r[dut.admit_slot] <= dut.admit_rec.job.subframe;
    end
  end

  // stages of an ended job, each timed on its own: late without a kill request, kill requested,
  // in the completion builder, ended and not yet taken by the builder, waiting without a kill
  // request for a subframe that has left the re store
  logic [N-1:0][4:0] stage;
  logic [N-1:0][4:0][AGE_W-1:0] stage_age_r;

  always_comb begin
    for (int s = 0; s < N; s++) begin
      stage[s][0] = dut.occ_r[s] && late[s] && !dut.pend_r[s] && !dut.killed_r[s] && !dut.res_r[s];
      stage[s][1] = dut.occ_r[s] && dut.pend_r[s];
      stage[s][2] = dut.occ_r[s] && dut.cmpl_r[s];
      stage[s][3] = dut.occ_r[s] && (dut.killed_r[s] || dut.res_r[s]) && !dut.pend_r[s]
          && !dut.cmpl_r[s];
      stage[s][4] = dut.occ_r[s] && !dut.disp_r[s] && !dut.enc_r[s] && gone[s] && !dut.pend_r[s]
          && !dut.killed_r[s] && !dut.res_r[s];
    end
  end

  // waits on the units, the process table and the completion writer
  logic [N-1:0] hand_wait;
  logic [N-1:0] busy_wait;
  logic build_wait;

  always_comb begin
    for (int s = 0; s < N; s++) begin
      hand_wait[s] = (dut.dsp_slot_r == SLOT_W'(s))
          && ((o_fe_job_valid && !i_fe_job_ready) || (o_be_job_valid && !i_be_job_ready));
    end
    busy_wait  = i_busy | dut.busy_r;
    build_wait = (o_rel_valid && !i_rel_ready) || (dut.cq_in_valid && !dut.cq_in_ready);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_age_r <= '0;
    end else begin
      for (int s = 0; s < N; s++) begin
        // a stage pauses while mh_ctl waits on a unit, the process table or a full completion
        // queue, so each bound counts only the cycles that mh_ctl spends itself
        if (!stage[s][0]) stage_age_r[s][0] <= '0;
        else stage_age_r[s][0] <= wait_next(stage_age_r[s][0], 1'b1);
        if (!stage[s][1]) stage_age_r[s][1] <= '0;
        else if (!hand_wait[s]) stage_age_r[s][1] <= wait_next(stage_age_r[s][1], 1'b1);
        if (!stage[s][2]) stage_age_r[s][2] <= '0;
        else if (!build_wait) stage_age_r[s][2] <= wait_next(stage_age_r[s][2], 1'b1);
        if (!stage[s][3]) stage_age_r[s][3] <= '0;
        else if (!build_wait && !busy_wait[s])
          stage_age_r[s][3] <= wait_next(stage_age_r[s][3], 1'b1);
        if (!stage[s][4]) stage_age_r[s][4] <= '0;
        else stage_age_r[s][4] <= wait_next(stage_age_r[s][4], 1'b1);
      end
    end
  end

  logic p_sweep_bound;
  logic p_overwrite_bound;
  logic overwrite_longest;
  logic p_pick_bound;
  logic p_finish_bound;
  logic p_release_bound;

  always_comb begin
    p_sweep_bound = 1'b1;
    p_overwrite_bound = 1'b1;
    overwrite_longest = 1'b0;
    p_pick_bound = 1'b1;
    p_finish_bound = 1'b1;
    p_release_bound = 1'b1;
    for (int s = 0; s < N; s++) begin
      if (32'(stage_age_r[s][0]) > SWEEP_BOUND) p_sweep_bound = 1'b0;
      if (32'(stage_age_r[s][4]) > SWEEP_BOUND) p_overwrite_bound = 1'b0;
      if ((32'(stage_age_r[s][4]) == SWEEP_BOUND) && dut.pend_r[s]) overwrite_longest = 1'b1;
      if (32'(stage_age_r[s][1]) > PICK_BOUND) p_pick_bound = 1'b0;
      if (32'(stage_age_r[s][2]) > FINISH_BOUND) p_finish_bound = 1'b0;
      if (32'(stage_age_r[s][3]) > RELEASE_BOUND) p_release_bound = 1'b0;
    end
  end

  // invariants of the slot table, dispatch, encoder hand-over and completion builder, for
  // induction
  localparam logic [2:0] D_READ = 3'd2;
  localparam logic [2:0] D_DATA = 3'd3;
  localparam logic [2:0] D_SEND = 3'd4;
  localparam logic [2:0] B_IDLE = 3'd0;

  logic h_slots;
  logic h_age_matrix;
  logic h_dispatch;
  logic h_guard;
  logic h_builder;
  logic h_admit;
  logic h_finish_rank;
  logic h_sweep;
  logic h_answered;

  always_comb begin
    h_slots = ((dut.pend_r | dut.cmpl_r) & ~dut.occ_r) == '0 && (dut.pend_r & dut.killed_r) == '0
        && (dut.pend_r & dut.cmpl_r) == '0 && ((dut.ready_r | dut.disp_r) & dut.enc_r & dut.occ_r) == '0
        && (dut.res_r & dut.occ_r & ~dut.disp_r & ~dut.enc_r) == '0
        && (dut.res_r & dut.occ_r & dut.enc_wait_r) == '0
        && (dut.cmpl_r & ~(dut.killed_r | dut.res_r)) == '0;
    h_age_matrix = 1'b1;
    for (int i = 0; i < N; i++) begin
      if (dut.older_r[i][i]) h_age_matrix = 1'b0;
      for (int j = 0; j < N; j++) begin
        if ((i != j) && dut.occ_r[i] && dut.occ_r[j] && (dut.older_r[i][j] == dut.older_r[j][i]))
          h_age_matrix = 1'b0;
      end
    end
    h_dispatch = !(dut.dsp_state_r inside {D_READ, D_DATA, D_SEND})
        || (dut.occ_r[dut.dsp_slot_r] && dut.disp_r[dut.dsp_slot_r] && !dut.enc_r[dut.dsp_slot_r]
            && !dut.killed_r[dut.dsp_slot_r] && !dut.cmpl_r[dut.dsp_slot_r]
            && !dut.res_r[dut.dsp_slot_r]);
    if ((dut.dsp_state_r != D_SEND) && (dut.fe_pending_r || dut.be_pending_r)) h_dispatch = 1'b0;
    h_guard = (dut.enc_guard & ~(dut.occ_r & dut.enc_r & ~dut.enc_wait_r)) == '0
        && (dut.enc_wait_r & dut.occ_r & ~dut.enc_r) == '0
        && ((dut.u_enc.state_r == 2'd0) || (dut.occ_r[dut.u_enc.slot_r] && dut.enc_r[dut.u_enc.slot_r]
            && dut.enc_wait_r[dut.u_enc.slot_r] && !dut.killed_r[dut.u_enc.slot_r]
            && !dut.cmpl_r[dut.u_enc.slot_r]));
    // the sweep reads the deadline one cycle ahead of its compare
    h_sweep = ((dut.sweep_slot_r == SLOT_W'(dut.sweep_ptr_r - 1'b1))
               || ((dut.sweep_ptr_r == '0) && (dut.sweep_slot_r == '0) && !dut.sweep_fresh_r))
        && (!dut.sweep_fresh_r || !dut.occ_r[dut.sweep_slot_r]
            || (dut.sweep_deadline == deadline_r[dut.sweep_slot_r]));
    for (int s = 0; s < N; s++) begin
      if (dut.occ_r[s] && (dut.u_deadline_ram.mem_r[s] != deadline_r[s])) h_sweep = 1'b0;
      if (dut.occ_r[s] && ((dut.car_r[s] != carrier_r[s]) || (dut.sf_r[s] != subframe_r[s])))
        h_sweep = 1'b0;
    end

    // cycles of the completion builder stage so far, by builder state
    case (dut.u_finish.state_r)
      3'd1: h_finish_rank = 32'(stage_age_r[dut.u_finish.slot_r][2]) <= 2;
      3'd2: h_finish_rank = 32'(stage_age_r[dut.u_finish.slot_r][2]) <= 3;
      3'd3: h_finish_rank = 32'(stage_age_r[dut.u_finish.slot_r][2]) <= 4;
      3'd4: begin
        h_finish_rank = (32'(stage_age_r[dut.u_finish.slot_r][2]) <= 5)
            || ((32'(stage_age_r[dut.u_finish.slot_r][2]) == 6) && !dut.cq_prefer_rej_r);
      end
      default: h_finish_rank = 1'b1;
    endcase
    // a job with a result, or killed before this cycle, has been answered
    h_answered = 1'b1;
    for (int s = 0; s < N; s++) begin
      if (dut.occ_r[s] && (dut.res_r[s] || (dut.killed_r[s] && !(o_kill_valid && (o_kill_slot == SLOT_W'(s)))))
          && !answered_r[s])
        h_answered = 1'b0;
    end

    h_admit = !(dut.u_admit.state_r inside {4'd6, 4'd7, 4'd8}) || !dut.occ_r[dut.u_admit.slot_r];
    h_builder = (dut.u_finish.state_r == B_IDLE) ? (dut.cmpl_r == '0)
        : (dut.cmpl_r == (N'(1) << dut.u_finish.slot_r));
  end

`ifdef FORMAL
  logic started_r = 1'b0;
  logic past_valid_r = 1'b0;
  logic [AXI_ADDR_W-1:0] desc_base_r;
  logic [AXI_ADDR_W-1:0] cpl_base_r;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    past_valid_r <= started_r;
    desc_base_r <= i_desc_base;
    cpl_base_r <= i_cpl_base;
  end

  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (started_r) assume (i_rst_n);
    if (past_valid_r) begin
      assume (i_desc_base == desc_base_r);
      assume (i_cpl_base == cpl_base_r);
    end
    assume (i_desc_base[4:0] == '0);
    assume (i_cpl_base[4:0] == '0);

    // the bus answers only what was issued
    if (i_r_valid) assume (reads_r != '0);
    if (i_b_valid) assume (writes_r != '0);

    // segmentation and acquire answer only what was asked
    if (i_seg_rsp_valid) assume (seg_wait_r);
    if (i_acq_rsp_valid) assume (acq_wait_r && (i_acq_rsp.slot == acq_slot_r));

    // units take their jobs and release the process table in time
    if (32'(fe_wait_r) >= HAND_BOUND) assume (i_fe_job_ready);
    if (32'(be_wait_r) >= HAND_BOUND) assume (i_be_job_ready);
    if (32'(enc_wait_r) >= HAND_BOUND) assume (i_enc_job_ready);
    if (32'(rel_wait_r) >= REL_BOUND) assume (i_rel_ready);

    // results only for dispatched decode jobs, encoder ends only for jobs it took
    // and only once both front-end units took the job
    if (i_res_valid) begin
      assume (dut.occ_r[i_res.slot] && dut.disp_r[i_res.slot] && !dut.enc_r[i_res.slot]);
      assume (!((dut.dsp_state_r inside {D_READ, D_DATA, D_SEND}) && (dut.dsp_slot_r == i_res.slot)));
    end
    if (i_enc_done_valid) begin
      assume (dut.occ_r[i_enc_done.slot] && dut.enc_r[i_enc_done.slot]
              && !dut.enc_wait_r[i_enc_done.slot]);
      assume (i_enc_done.status inside {ST_OK, ST_INPUT_ERROR, ST_OUTPUT_ERROR});
    end

    // busy bits drop in time once a job is answered
    for (int s = 0; s < N; s++) begin
      if (answered_r[s] && (32'(busy_age_r[s]) >= BUSY_BOUND)) assume (!i_busy[s]);
    end
  end

  always_comb begin
    if (started_r && i_rst_n) begin
      assert (h_slots);
      assert (h_age_matrix);
      assert (h_dispatch);
      assert (h_guard);
      assert (h_builder);
      assert (h_admit);
`ifdef STAGE_SWEEP
      assert (h_sweep);
      assert (p_sweep_bound);
      assert (p_overwrite_bound);
`endif
`ifdef STAGE_SWEEP_COVER
      // the longest wait that the bound allows, ended by the kill request
      cover (overwrite_longest);
`endif
`ifdef STAGE_PICK
      assert (p_pick_bound);
`endif
`ifdef STAGE_FINISH
      assert (h_finish_rank);
      assert (p_finish_bound);
`endif
`ifdef STAGE_RELEASE
      assert (h_answered);
      assert (p_release_bound);
`endif
    end
  end
`endif

  // kill rule: o_killed of a slot holds from its kill until a new job is admitted into the slot,
  // and does not drop while mh_crc shows the slot busy
  if (KILL_RULE) begin : g_kill_rule
    logic [N-1:0] killed;
    logic [N-1:0] killed_prev_r;
    logic [N-1:0] crc_busy_r;

    assign killed = dut.o_killed;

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
      p_kill_marks_slot = !o_kill_valid || killed[o_kill_slot];
      p_killed_held = (killed_prev_r & crc_busy_r & ~killed) == '0;
      // a killed slot that has passed the finish stage is not busy in mh_crc
      h_killed_free = ((killed & (dut.cmpl_r | ~dut.occ_r)) & ~(killed_prev_r & ~crc_busy_r)) == '0;
    end

`ifdef FORMAL
    always_comb begin
      // mh_crc is one of the units whose busy bitmaps mh_ctl sees ORed, and it never starts to
      // show a slot busy while the slot is killed
      assume ((i_busy_crc & ~i_busy) == '0);
      assume ((i_busy_crc & ~crc_busy_r & killed_prev_r) == '0);
      if (started_r && i_rst_n) begin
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
  end

endmodule
