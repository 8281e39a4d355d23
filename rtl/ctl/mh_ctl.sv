module mh_ctl
  import mh_pkg::*;
  import mh_ctl_pkg::*;
#(
    parameter bit ENABLE_256QAM = 1'b1,
    parameter bit ENABLE_ENC = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // registers
    input  logic                                 i_enable,
    input  logic                                 i_resume,
    input  logic [       TIME_W-1:0]             i_time,
    input  logic [   AXI_ADDR_W-1:0]             i_desc_base,
    input  logic [  RING_SIZE_W-1:0]             i_desc_size,
    input  logic [   RING_IDX_W-1:0]             i_desc_prod,
    output logic [   RING_IDX_W-1:0]             o_desc_cons,
    input  logic [   AXI_ADDR_W-1:0]             i_cpl_base,
    input  logic [  RING_SIZE_W-1:0]             i_cpl_size,
    input  logic [   RING_IDX_W-1:0]             i_cpl_cons,
    output logic [   RING_IDX_W-1:0]             o_cpl_prod,
    output logic                                 o_init_done,
    output logic                                 o_cpl_halted,
    output logic                                 o_idle,
    input  logic [   N_CARRIERS-1:0]             i_car_enable,
    input  logic [   N_CARRIERS-1:0]             i_car_abort,
    input  logic [HARQ_STRIDE_W-1:0]             i_harq_stride,
    input  logic [  HARQ_SIZE_W-1:0]             i_harq_size,
    input  logic [      N_SEEDS-1:0][SEED_W-1:0] i_seed,
    output logic [        N_IRQ-1:0]             o_irq_cause,
    output logic                                 o_stat_job,
    output logic                                 o_stat_crc_fail,
    output logic                                 o_stat_killed,
    output logic [         SLOT_W:0]             o_slots_used,
    output logic [              2:0]             o_cpl_queued,

    // initialization of the process table and staging buffers
    input logic i_harq_init_done,
    input logic i_rrec_init_done,

    // bus requester port
    output logic                  o_ar_valid,
    input  logic                  i_ar_ready,
    output logic [AXI_ADDR_W-1:0] o_ar_addr,
    output logic [           7:0] o_ar_len,
    output logic [  REQ_ID_W-1:0] o_ar_id,
    input  logic                  i_r_valid,
    input  logic [AXI_DATA_W-1:0] i_r_data,
    input  logic [           1:0] i_r_resp,
    input  logic                  i_r_last,
    input  logic [  REQ_ID_W-1:0] i_r_id,
    output logic                  o_aw_valid,
    input  logic                  i_aw_ready,
    output logic [AXI_ADDR_W-1:0] o_aw_addr,
    output logic [           7:0] o_aw_len,
    output logic [  REQ_ID_W-1:0] o_aw_id,
    output logic                  o_w_valid,
    input  logic                  i_w_ready,
    output logic [AXI_DATA_W-1:0] o_w_data,
    output logic [AXI_STRB_W-1:0] o_w_strb,
    output logic                  o_w_last,
    input  logic                  i_b_valid,
    input  logic [           1:0] i_b_resp,
    input  logic [  REQ_ID_W-1:0] i_b_id,

    // segmentation service
    output logic            o_seg_valid,
    input  logic            i_seg_ready,
    output logic [TB_W-1:0] o_seg_tb_size,
    output mod_e            o_seg_modulation,
    output logic [RB_W-1:0] o_seg_num_rb,
    input  logic            i_seg_rsp_valid,
    input  logic            i_seg_legal,
    input  seg_t            i_seg,

    // harq process table
    output logic                            o_acq_valid,
    input  logic                            i_acq_ready,
    output harq_acq_t                       o_acq,
    input  logic                            i_acq_rsp_valid,
    input  harq_acq_rsp_t                   i_acq_rsp,
    output logic                            o_rel_valid,
    input  logic                            i_rel_ready,
    output harq_rel_t                       o_rel,
    input  logic                            i_flags_valid,
    input  harq_flags_t                     i_flags,
    input  logic          [N_JOB_SLOTS-1:0] i_combined,

    // ingress
    input logic             i_sf_bad_valid,
    input logic [CAR_W-1:0] i_sf_bad_carrier,
    input logic [ SF_W-1:0] i_sf_bad_subframe,

    // channel estimation and re store
    input  logic                                 i_sf_valid,
    input  sf_event_t                            i_sf,
    input  logic      [N_CARRIERS-1:0][SF_W-1:0] i_newest_sf,
    input  logic      [N_CARRIERS-1:0]           i_newest_sf_valid,
    output logic                                 o_fe_job_valid,
    input  logic                                 i_fe_job_ready,
    output fe_job_t                              o_fe_job,
    input  logic                                 i_est_valid,
    input  est_t                                 i_est,
    input  logic                                 i_late_valid,
    input  logic      [    SLOT_W-1:0]           i_late_slot,

    // rate recovery
    output logic                 o_be_job_valid,
    input  logic                 i_be_job_ready,
    output be_job_t              o_be_job,
    input  logic                 i_parity_err_valid,
    input  logic    [SLOT_W-1:0] i_parity_err_slot,

    // decoder and output
    input logic                      i_err_valid,
    input logic         [SLOT_W-1:0] i_err_slot,
    input kill_reason_e              i_err_reason,
    input logic                      i_out_err_valid,
    input logic         [SLOT_W-1:0] i_out_err_slot,
    input logic                      i_res_valid,
    input job_result_t               i_res,

    // encoder
    output logic      o_enc_job_valid,
    input  logic      i_enc_job_ready,
    output enc_job_t  o_enc_job,
    input  logic      i_enc_done_valid,
    input  enc_done_t i_enc_done,

    // slot taken by an admitted job
    output logic              o_admit_valid,
    output logic [SLOT_W-1:0] o_admit_slot,

    // kill path, busy slots of every unit ORed
    output logic                   o_kill_valid,
    output logic [     SLOT_W-1:0] o_kill_slot,
    output logic [N_JOB_SLOTS-1:0] o_killed,
    input  logic [N_JOB_SLOTS-1:0] i_busy
);

  localparam int N = N_JOB_SLOTS;
  localparam int CREDIT_W = $clog2(N + 1);
  localparam int SF_HALF = 1 << (SF_W - 1);

  typedef enum logic [2:0] {
    D_IDLE,
    D_EVENT,
    D_READ,
    D_DATA,
    D_SEND
  } dsp_state_e;

  // registered events
  logic                                       init_r;
  logic         [N_CARRIERS-1:0]              abort_r;
  logic                                       sf_ev_valid_r;
  sf_event_t                                  sf_ev_r;
  logic                                       bad_ev_valid_r;
  logic         [     CAR_W-1:0]              bad_ev_car_r;
  logic         [      SF_W-1:0]              bad_ev_sf_r;
  logic                                       late_valid_r;
  logic         [    SLOT_W-1:0]              late_slot_r;
  logic                                       err_valid_r;
  logic         [    SLOT_W-1:0]              err_slot_r;
  kill_reason_e                               err_reason_r;
  logic                                       out_err_valid_r;
  logic         [    SLOT_W-1:0]              out_err_slot_r;
  logic                                       parity_valid_r;
  logic         [    SLOT_W-1:0]              parity_slot_r;
  logic         [N_CARRIERS-1:0][   SF_W-1:0] newest_r;
  logic         [N_CARRIERS-1:0]              newest_valid_r;
  logic         [         N-1:0]              busy_r;

  // slot state
  logic         [         N-1:0]              occ_r;
  logic         [         N-1:0]              ready_r;
  logic         [         N-1:0]              disp_r;
  logic         [         N-1:0]              pend_r;
  logic         [         N-1:0]              killed_r;
  logic         [         N-1:0]              res_r;
  logic         [         N-1:0]              est_r;
  logic         [         N-1:0]              cmpl_r;
  logic         [         N-1:0]              fetch_err_r;
  logic         [         N-1:0]              write_err_r;
  logic         [         N-1:0]              enc_r;
  logic         [         N-1:0]              enc_wait_r;
  logic         [         N-1:0]              enc_in_err_r;
  logic         [         N-1:0]              enc_out_err_r;
  logic         [      SLOT_W:0]              slots_used_r;
  logic         [         N-1:0][  CAR_W-1:0] car_r;
  logic         [         N-1:0][   SF_W-1:0] sf_r;
  logic         [         N-1:0][READY_W-1:0] eid_r;
  kill_reason_e [         N-1:0]              reason_r;
  // older_r[j][i]: slot i was admitted before slot j, one vector per slot
  logic         [         N-1:0][      N-1:0] older_r;

  logic         [   READY_W-1:0]              sf_entry;

  logic         [  CREDIT_W-1:0]              credit_r;

  // fetch and admission
  logic                                       fetch_take;
  logic                                       desc_valid;
  logic                                       desc_ready;
  desc_entry_t                                desc;
  logic                                       free_valid;
  logic         [    SLOT_W-1:0]              free_slot;
  logic                                       admit_hold;
  logic                                       admit_valid;
  logic         [    SLOT_W-1:0]              admit_slot;
  job_rec_t                                   admit_rec;
  logic         [    TIME_W-1:0]              admit_deadline;
  logic                                       rej_valid;
  logic                                       rej_ready;
  cpl_t                                       rej_cpl;
  logic                                       rej_credit;
  logic                                       desc_error;
  logic                                       admit_valid_r;
  logic         [    SLOT_W-1:0]              admit_slot_r;
  logic                                       adm_ready;
  logic         [   READY_W-1:0]              adm_eid;
  logic                                       adm_bad;
  logic                                       adm_stale;

  // kill path
  logic         [         N-1:0]              kill_set;
  kill_reason_e [         N-1:0]              kill_set_reason;
  logic         [         N-1:0]              lock;
  logic         [         N-1:0]              kill_lock;
  logic                                       kill_pick_valid;
  logic         [    SLOT_W-1:0]              kill_pick;
  logic                                       kill_valid_r;
  logic         [    SLOT_W-1:0]              kill_slot_r;

  // deadline sweep
  logic         [    SLOT_W-1:0]              sweep_ptr_r;
  logic         [    SLOT_W-1:0]              sweep_slot_r;
  logic                                       sweep_fresh_r;
  logic         [    TIME_W-1:0]              sweep_deadline;
  logic                                       sweep_hit;

  // dispatch
  dsp_state_e                                 dsp_state_r;
  logic         [   READY_W-1:0]              dsp_event_r;
  logic         [    SLOT_W-1:0]              dsp_slot_r;
  job_t                                       dsp_job_r;
  logic                                       fe_pending_r;
  logic                                       be_pending_r;
  logic                                       dsp_taken;
  logic                                       dsp_withdraw;
  logic         [         N-1:0]              cand;
  logic         [   N_READY-1:0]              ev_has;
  logic                                       ev_pick_valid;
  logic         [   READY_W-1:0]              ev_pick;
  logic         [         N-1:0]              slot_oldest;
  logic                                       slot_pick_valid;
  logic         [    SLOT_W-1:0]              slot_pick;

  // encoder hand-over
  logic         [         N-1:0]              enc_cand;
  logic                                       enc_rec_read;
  logic                                       enc_rec_grant;
  logic         [    SLOT_W-1:0]              enc_rec_slot;
  logic                                       enc_taken;
  logic         [    SLOT_W-1:0]              enc_taken_slot;
  logic         [         N-1:0]              enc_guard;

  // completion builder
  logic         [         N-1:0]              fin;
  logic                                       fin_take;
  logic         [    SLOT_W-1:0]              fin_take_slot;
  logic                                       rec_read;
  logic         [    SLOT_W-1:0]              rec_slot;
  logic                                       rec_grant;
  cpl_t                                       bld_cpl;
  logic                                       bld_cpl_valid;
  logic                                       bld_cpl_ready;
  logic                                       bld_free;
  logic         [    SLOT_W-1:0]              bld_free_slot;

  // job record memory
  logic                                       ram_re;
  logic         [    SLOT_W-1:0]              ram_raddr;
  job_rec_t                                   ram_rec;

  // completion queue and writer
  logic                                       cq_in_valid;
  logic                                       cq_in_ready;
  cpl_t                                       cq_in;
  logic                                       cq_valid;
  logic                                       cq_ready;
  cpl_t                                       cq_out;
  logic         [           2:0]              cq_count;
  logic                                       cq_prefer_rej_r;
  logic                                       written;
  status_e                                    written_status;
  logic                                       halt_event;

  // a job whose subframe is 2 to 511 behind the carrier's newest is no longer stored
  function automatic logic sf_stale(input logic [SF_W-1:0] newest, input logic newest_valid,
                                    input logic [SF_W-1:0] sf);
    logic [SF_W-1:0] behind;
    behind = newest - sf;
    return newest_valid && (behind >= SF_W'(2)) && (behind < SF_W'(SF_HALF));
  endfunction

  // input registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_r <= 1'b0;
      abort_r <= '0;
      sf_ev_valid_r <= 1'b0;
      sf_ev_r <= '0;
      bad_ev_valid_r <= 1'b0;
      bad_ev_car_r <= '0;
      bad_ev_sf_r <= '0;
      late_valid_r <= 1'b0;
      late_slot_r <= '0;
      err_valid_r <= 1'b0;
      err_slot_r <= '0;
      err_reason_r <= KILL_LATE;
      out_err_valid_r <= 1'b0;
      out_err_slot_r <= '0;
      parity_valid_r <= 1'b0;
      parity_slot_r <= '0;
      newest_r <= '0;
      newest_valid_r <= '0;
      busy_r <= '0;
    end else begin
      init_r <= i_harq_init_done && i_rrec_init_done;
      abort_r <= i_car_abort;
      sf_ev_valid_r <= i_sf_valid;
      sf_ev_r <= i_sf;
      bad_ev_valid_r <= i_sf_bad_valid;
      bad_ev_car_r <= i_sf_bad_carrier;
      bad_ev_sf_r <= i_sf_bad_subframe;
      late_valid_r <= i_late_valid;
      late_slot_r <= i_late_slot;
      err_valid_r <= i_err_valid;
      err_slot_r <= i_err_slot;
      err_reason_r <= i_err_reason;
      out_err_valid_r <= i_out_err_valid;
      out_err_slot_r <= i_out_err_slot;
      parity_valid_r <= i_parity_err_valid;
      parity_slot_r <= i_parity_err_slot;
      newest_r <= i_newest_sf;
      newest_valid_r <= i_newest_sf_valid;
      busy_r <= i_busy;
    end
  end

  // descriptor fetch
  mh_ctl_fetch u_fetch (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_run(i_enable && init_r),
      .i_credit(credit_r != '0),
      .o_take(fetch_take),
      .i_desc_base(i_desc_base),
      .i_desc_size(i_desc_size),
      .i_desc_prod(i_desc_prod),
      .o_desc_cons(o_desc_cons),
      .o_ar_valid(o_ar_valid),
      .i_ar_ready(i_ar_ready),
      .o_ar_addr(o_ar_addr),
      .o_ar_len(o_ar_len),
      .o_ar_id(o_ar_id),
      .i_r_valid(i_r_valid),
      .i_r_data(i_r_data),
      .i_r_resp(i_r_resp),
      .o_desc_valid(desc_valid),
      .i_desc_ready(desc_ready),
      .o_desc(desc)
  );

  // validation and acquire
  assign free_valid = !(&occ_r);
  assign free_slot  = first_one(~occ_r);
  assign admit_hold = sf_ev_valid_r || bad_ev_valid_r;

  mh_ctl_admit #(
      .ENABLE_256QAM(ENABLE_256QAM),
      .ENABLE_ENC(ENABLE_ENC)
  ) u_admit (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_desc_valid(desc_valid),
      .o_desc_ready(desc_ready),
      .i_desc(desc),
      .i_car_enable(i_car_enable),
      .i_harq_stride(i_harq_stride),
      .i_harq_size(i_harq_size),
      .i_seed(i_seed),
      .o_seg_valid(o_seg_valid),
      .i_seg_ready(i_seg_ready),
      .o_seg_tb_size(o_seg_tb_size),
      .o_seg_modulation(o_seg_modulation),
      .o_seg_num_rb(o_seg_num_rb),
      .i_seg_rsp_valid(i_seg_rsp_valid),
      .i_seg_legal(i_seg_legal),
      .i_seg(i_seg),
      .o_acq_valid(o_acq_valid),
      .i_acq_ready(i_acq_ready),
      .o_acq(o_acq),
      .i_acq_rsp_valid(i_acq_rsp_valid),
      .i_acq_rsp(i_acq_rsp),
      .i_free_valid(free_valid),
      .i_free_slot(free_slot),
      .i_admit_hold(admit_hold),
      .o_admit_valid(admit_valid),
      .o_admit_slot(admit_slot),
      .o_admit_rec(admit_rec),
      .o_admit_deadline(admit_deadline),
      .o_rej_valid(rej_valid),
      .i_rej_ready(rej_ready),
      .o_rej_cpl(rej_cpl),
      .o_credit_return(rej_credit),
      .o_desc_error(desc_error)
  );

  // the units clear their own state of a slot when a job takes it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      admit_valid_r <= 1'b0;
      admit_slot_r  <= '0;
    end else begin
      admit_valid_r <= admit_valid;
      admit_slot_r  <= admit_slot;
    end
  end

  assign o_admit_valid = admit_valid_r;
  assign o_admit_slot  = admit_slot_r;

  // ready and bad subframes
  mh_ctl_ready u_ready (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_sf_valid(sf_ev_valid_r),
      .i_sf(sf_ev_r),
      .o_sf_entry(sf_entry),
      .i_bad_valid(bad_ev_valid_r),
      .i_bad_carrier(bad_ev_car_r),
      .i_bad_subframe(bad_ev_sf_r),
      .i_lookup_carrier(admit_rec.job.carrier),
      .i_lookup_subframe(admit_rec.job.subframe),
      .o_lookup_ready(adm_ready),
      .o_lookup_entry(adm_eid),
      .o_lookup_bad(adm_bad),
      .i_waiting(ev_has),
      .o_pick_valid(ev_pick_valid),
      .o_pick(ev_pick)
  );

  assign adm_stale = sf_stale(
      newest_r[admit_rec.job.carrier], newest_valid_r[admit_rec.job.carrier], admit_rec.job.subframe
  );

  // kill requests from every source
  always_comb begin
    for (int s = 0; s < N; s++) begin
      logic match_sf_ev;
      logic match_bad_ev;
      match_sf_ev = sf_ev_valid_r && sf_ev_r.bad && (car_r[s] == sf_ev_r.carrier)
          && (sf_r[s] == sf_ev_r.subframe) && !disp_r[s] && !enc_r[s];
      match_bad_ev = bad_ev_valid_r && (car_r[s] == bad_ev_car_r) && (sf_r[s] == bad_ev_sf_r)
          && !enc_r[s];
      kill_set[s] = 1'b1;
      kill_set_reason[s] = KILL_LATE;
      if (abort_r[car_r[s]]) kill_set_reason[s] = KILL_ABORT;
      else if (match_sf_ev || match_bad_ev) kill_set_reason[s] = KILL_FRONT_END;
      else if (parity_valid_r && (parity_slot_r == SLOT_W'(s))) kill_set_reason[s] = KILL_PARITY;
      else if (err_valid_r && (err_slot_r == SLOT_W'(s))) kill_set_reason[s] = err_reason_r;
      else if (out_err_valid_r && (out_err_slot_r == SLOT_W'(s))) kill_set_reason[s] = KILL_OUTPUT;
      else if (late_valid_r && (late_slot_r == SLOT_W'(s))) kill_set_reason[s] = KILL_LATE;
      else if (sweep_hit && (sweep_slot_r == SLOT_W'(s))) kill_set_reason[s] = KILL_LATE;
      else kill_set[s] = 1'b0;
      kill_set[s] = kill_set[s] && occ_r[s] && !res_r[s] && !killed_r[s] && !pend_r[s]
          && !cmpl_r[s];
    end
  end

  // one kill per cycle; a slot is not finished while it is being handed to the front end or
  // while the encoder may not yet show it busy, and not killed while its record is read for
  // dispatch or in a cycle in which mh_chest or mh_rrec takes it
  assign dsp_taken = (o_fe_job_valid && i_fe_job_ready) || (o_be_job_valid && i_be_job_ready);

  always_comb begin
    lock = enc_guard;
    if (dsp_state_r inside {D_READ, D_DATA, D_SEND}) lock[dsp_slot_r] = 1'b1;
    kill_lock = lock;
    if ((dsp_state_r == D_SEND) && !dsp_taken) kill_lock[dsp_slot_r] = 1'b0;
  end
  assign kill_pick_valid = |(pend_r & ~kill_lock);
  assign kill_pick = first_one(pend_r & ~kill_lock);

  // A job killed while it is offered is withdrawn in the cycle its kill goes out, so that a unit
  // that holds off an offer never delays the kill.
  assign dsp_withdraw = (dsp_state_r == D_SEND) && kill_pick_valid && (kill_pick == dsp_slot_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kill_valid_r <= 1'b0;
      kill_slot_r  <= '0;
    end else begin
      kill_valid_r <= kill_pick_valid;
      kill_slot_r  <= kill_pick;
    end
  end

  assign o_kill_valid = kill_valid_r;
  assign o_kill_slot  = kill_slot_r;
  assign o_killed     = killed_r;

  // deadline and subframe sweep, one slot per cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_ptr_r   <= '0;
      sweep_slot_r  <= '0;
      sweep_fresh_r <= 1'b0;
    end else begin
      sweep_ptr_r   <= sweep_ptr_r + 1'b1;
      sweep_slot_r  <= sweep_ptr_r;
      sweep_fresh_r <= !(admit_valid && (admit_slot == sweep_ptr_r));
    end
  end

  always_comb begin
    logic [TIME_W-1:0] past;
    logic late;
    logic stale;
    past = i_time - sweep_deadline;
    late = (past != '0) && !past[TIME_W-1];
    stale = !disp_r[sweep_slot_r] && !enc_r[sweep_slot_r] && sf_stale(
        newest_r[car_r[sweep_slot_r]], newest_valid_r[car_r[sweep_slot_r]], sf_r[sweep_slot_r]);
    sweep_hit = sweep_fresh_r && occ_r[sweep_slot_r] && (late || stale);
  end

  mh_ram_1r1w #(
      .WIDTH(TIME_W),
      .DEPTH(N)
  ) u_deadline_ram (
      .i_clk(i_clk),
      .i_we(admit_valid),
      .i_waddr(admit_slot),
      .i_wdata(admit_deadline),
      .i_re(occ_r[sweep_ptr_r]),
      .i_raddr(sweep_ptr_r),
      .o_rdata(sweep_deadline)
  );

  // dispatch: oldest ready subframe first, then the oldest job of that subframe
  always_comb begin
    cand   = occ_r & ready_r & ~disp_r & ~pend_r & ~killed_r & ~cmpl_r;
    ev_has = '0;
    for (int s = 0; s < N; s++) if (cand[s]) ev_has[eid_r[s]] = 1'b1;
  end

  // the age matrix leaves exactly one oldest member of a non-empty group
  always_comb begin
    logic [N-1:0] group;
    for (int s = 0; s < N; s++) group[s] = cand[s] && (eid_r[s] == dsp_event_r);
    for (int s = 0; s < N; s++) slot_oldest[s] = group[s] && !(|(group & older_r[s]));
    slot_pick_valid = |group;
    slot_pick = index_of(slot_oldest);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dsp_state_r  <= D_IDLE;
      dsp_event_r  <= '0;
      dsp_slot_r   <= '0;
      fe_pending_r <= 1'b0;
      be_pending_r <= 1'b0;
    end else begin
      case (dsp_state_r)
        D_IDLE: begin
          if (ev_pick_valid) begin
            dsp_event_r <= ev_pick;
            dsp_state_r <= D_EVENT;
          end
        end
        D_EVENT: begin
          if (slot_pick_valid) begin
            dsp_slot_r  <= slot_pick;
            dsp_state_r <= D_READ;
          end else begin
            dsp_state_r <= D_IDLE;
          end
        end
        D_READ:  dsp_state_r <= D_DATA;
        D_DATA: begin
          fe_pending_r <= 1'b1;
          be_pending_r <= 1'b1;
          dsp_state_r  <= D_SEND;
        end
        D_SEND: begin
          if (i_fe_job_ready || dsp_withdraw) fe_pending_r <= 1'b0;
          if (i_be_job_ready || dsp_withdraw) be_pending_r <= 1'b0;
          if (dsp_withdraw || ((!fe_pending_r || i_fe_job_ready)
              && (!be_pending_r || i_be_job_ready))) begin
            dsp_state_r <= D_IDLE;
          end
        end
        default: dsp_state_r <= D_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (dsp_state_r == D_DATA) dsp_job_r <= ram_rec.job;
  end

  assign o_fe_job_valid = (dsp_state_r == D_SEND) && fe_pending_r;
  assign o_be_job_valid = (dsp_state_r == D_SEND) && be_pending_r;

  always_comb begin
    o_fe_job.slot = dsp_job_r.slot;
    o_fe_job.carrier = dsp_job_r.carrier;
    o_fe_job.subframe = dsp_job_r.subframe;
    o_fe_job.modulation = dsp_job_r.modulation;
    o_fe_job.rb_start = dsp_job_r.rb_start;
    o_fe_job.num_rb = dsp_job_r.num_rb;
    o_fe_job.zc_root = dsp_job_r.zc_root;
    o_fe_job.n_cs = dsp_job_r.n_cs;
    o_fe_job.c_init = dsp_job_r.c_init;
    o_be_job.slot = dsp_job_r.slot;
    o_be_job.modulation = dsp_job_r.modulation;
    o_be_job.num_rb = dsp_job_r.num_rb;
    o_be_job.rv = dsp_job_r.rv;
    o_be_job.harq_proc = dsp_job_r.harq_proc;
    o_be_job.harq_mode = dsp_job_r.harq_mode;
    o_be_job.tb_size = dsp_job_r.tb_size;
    o_be_job.seg = dsp_job_r.seg;
    o_be_job.out_addr = dsp_job_r.out_addr;
  end

  // finished jobs: a result or a kill, and no unit holds the slot
  assign fin = occ_r & (res_r | killed_r) & ~pend_r & ~cmpl_r & ~i_busy & ~busy_r & ~lock;

  mh_ctl_finish u_finish (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_finished(fin),
      .o_take(fin_take),
      .o_take_slot(fin_take_slot),
      .i_killed(killed_r),
      .i_reason(reason_r),
      .i_has_result(res_r),
      .i_has_estimate(est_r),
      .i_fetch_error(fetch_err_r),
      .i_combined(i_combined),
      .i_write_error(write_err_r),
      .i_encode(enc_r),
      .i_input_error(enc_in_err_r),
      .i_enc_output_error(enc_out_err_r),
      .o_rec_read(rec_read),
      .o_rec_slot(rec_slot),
      .i_rec_grant(rec_grant),
      .i_rec(ram_rec),
      .i_res_valid(i_res_valid),
      .i_res(i_res),
      .i_est_valid(i_est_valid),
      .i_est(i_est),
      .o_rel_valid(o_rel_valid),
      .i_rel_ready(i_rel_ready),
      .o_rel(o_rel),
      .o_cpl_valid(bld_cpl_valid),
      .i_cpl_ready(bld_cpl_ready),
      .o_cpl(bld_cpl),
      .o_free(bld_free),
      .o_free_slot(bld_free_slot)
  );

  // job records, read by dispatch first, then the encoder hand-over, then the completion builder
  always_comb begin
    enc_rec_grant = (dsp_state_r != D_READ);
    rec_grant = (dsp_state_r != D_READ) && !enc_rec_read;
    ram_re = (dsp_state_r == D_READ) || enc_rec_read || rec_read;
    if (dsp_state_r == D_READ) ram_raddr = dsp_slot_r;
    else if (enc_rec_read) ram_raddr = enc_rec_slot;
    else ram_raddr = rec_slot;
  end

  mh_ram_1r1w #(
      .WIDTH($bits(job_rec_t)),
      .DEPTH(N)
  ) u_job_ram (
      .i_clk(i_clk),
      .i_we(admit_valid),
      .i_waddr(admit_slot),
      .i_wdata(admit_rec),
      .i_re(ram_re),
      .i_raddr(ram_raddr),
      .o_rdata(ram_rec)
  );

  // slot table
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      occ_r <= '0;
      ready_r <= '0;
      disp_r <= '0;
      pend_r <= '0;
      killed_r <= '0;
      res_r <= '0;
      est_r <= '0;
      cmpl_r <= '0;
      fetch_err_r <= '0;
      write_err_r <= '0;
      enc_r <= '0;
      enc_wait_r <= '0;
      enc_in_err_r <= '0;
      enc_out_err_r <= '0;
      car_r <= '0;
      sf_r <= '0;
      eid_r <= '0;
      reason_r <= '{default: KILL_LATE};
      older_r <= '0;
    end else begin
      // subframe ready: the new entry replaces the carrier's older one
      if (sf_ev_valid_r) begin
        for (int s = 0; s < N; s++) begin
          if (ready_r[s] && (eid_r[s] == sf_entry)) ready_r[s] <= 1'b0;
          if (occ_r[s] && !disp_r[s] && !enc_r[s] && !sf_ev_r.bad
              && (car_r[s] == sf_ev_r.carrier) && (sf_r[s] == sf_ev_r.subframe)) begin
            ready_r[s] <= 1'b1;
            eid_r[s]   <= sf_entry;
          end
        end
      end

      for (int s = 0; s < N; s++) begin
        if (kill_set[s]) begin
          pend_r[s]   <= 1'b1;
          reason_r[s] <= kill_set_reason[s];
        end
      end

      if (kill_pick_valid) begin
        pend_r[kill_pick]   <= 1'b0;
        killed_r[kill_pick] <= 1'b1;
      end

      if (dsp_state_r == D_EVENT) disp_r <= disp_r | slot_oldest;

      if (i_res_valid && occ_r[i_res.slot] && !cmpl_r[i_res.slot]) res_r[i_res.slot] <= 1'b1;
      if (i_enc_done_valid && occ_r[i_enc_done.slot] && !cmpl_r[i_enc_done.slot]) begin
        res_r[i_enc_done.slot] <= 1'b1;
        enc_in_err_r[i_enc_done.slot] <= (i_enc_done.status == ST_INPUT_ERROR);
        enc_out_err_r[i_enc_done.slot] <= (i_enc_done.status == ST_OUTPUT_ERROR);
      end
      if (enc_taken) enc_wait_r[enc_taken_slot] <= 1'b0;
      if (i_est_valid) est_r[i_est.slot] <= 1'b1;
      if (i_flags_valid) begin
        if (i_flags.fetch_error) fetch_err_r[i_flags.slot] <= 1'b1;
        if (i_flags.write_error) write_err_r[i_flags.slot] <= 1'b1;
      end

      if (fin_take) cmpl_r[fin_take_slot] <= 1'b1;
      if (bld_free) begin
        occ_r[bld_free_slot]   <= 1'b0;
        cmpl_r[bld_free_slot]  <= 1'b0;
        ready_r[bld_free_slot] <= 1'b0;
      end

      if (admit_valid) begin
        occ_r[admit_slot] <= 1'b1;
        car_r[admit_slot] <= admit_rec.job.carrier;
        sf_r[admit_slot] <= admit_rec.job.subframe;
        ready_r[admit_slot] <= !admit_rec.encode && adm_ready && !adm_bad;
        eid_r[admit_slot] <= adm_eid;
        disp_r[admit_slot] <= 1'b0;
        pend_r[admit_slot] <= !admit_rec.encode && (adm_bad || adm_stale);
        reason_r[admit_slot] <= adm_bad ? KILL_FRONT_END : KILL_LATE;
        killed_r[admit_slot] <= 1'b0;
        res_r[admit_slot] <= 1'b0;
        est_r[admit_slot] <= 1'b0;
        cmpl_r[admit_slot] <= 1'b0;
        fetch_err_r[admit_slot] <= 1'b0;
        write_err_r[admit_slot] <= 1'b0;
        enc_r[admit_slot] <= admit_rec.encode;
        enc_wait_r[admit_slot] <= admit_rec.encode;
        enc_in_err_r[admit_slot] <= 1'b0;
        enc_out_err_r[admit_slot] <= 1'b0;
        older_r[admit_slot] <= occ_r;
        for (int j = 0; j < N; j++) older_r[j][admit_slot] <= 1'b0;
      end
    end
  end

  // slot credits: taken at fetch, returned by a rejection or a freed slot
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r <= CREDIT_W'(N);
    end else begin
      credit_r <= credit_r - CREDIT_W'(fetch_take) + CREDIT_W'(rej_credit) + CREDIT_W'(bld_free);
    end
  end

  // completion queue, finished jobs and rejections alternate
  always_comb begin
    logic take_rej;
    take_rej = rej_valid && (!bld_cpl_valid || cq_prefer_rej_r);
    cq_in_valid = rej_valid || bld_cpl_valid;
    cq_in = take_rej ? rej_cpl : bld_cpl;
    cq_in.finish_time = i_time;
    rej_ready = take_rej && cq_in_ready;
    bld_cpl_ready = !take_rej && bld_cpl_valid && cq_in_ready;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cq_prefer_rej_r <= 1'b0;
    else if (cq_in_valid && cq_in_ready) cq_prefer_rej_r <= !rej_ready;
  end

  mh_fifo #(
      .WIDTH($bits(cpl_t)),
      .DEPTH(4)
  ) u_cpl_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(cq_in_valid),
      .o_ready(cq_in_ready),
      .i_data (cq_in),
      .o_valid(cq_valid),
      .i_ready(cq_ready),
      .o_data (cq_out),
      .o_count(cq_count)
  );

  mh_ctl_cpl u_cpl (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_cpl_valid(cq_valid),
      .o_cpl_ready(cq_ready),
      .i_cpl(cq_out),
      .i_cpl_base(i_cpl_base),
      .i_cpl_size(i_cpl_size),
      .i_cpl_cons(i_cpl_cons),
      .o_cpl_prod(o_cpl_prod),
      .i_resume(i_resume),
      .o_halted(o_cpl_halted),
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
      .o_written(written),
      .o_written_status(written_status),
      .o_halt_event(halt_event)
  );

  // interrupt causes and statistics
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_irq_cause <= '0;
      o_stat_job <= 1'b0;
      o_stat_crc_fail <= 1'b0;
      o_stat_killed <= 1'b0;
    end else begin
      o_irq_cause <= '0;
      o_irq_cause[IRQ_CPL] <= written;
      o_irq_cause[IRQ_CPL_HALT] <= halt_event;
      o_irq_cause[IRQ_PARITY] <= parity_valid_r || (err_valid_r && (err_reason_r == KILL_PARITY));
      o_irq_cause[IRQ_DESC_ERROR] <= desc_error;
      o_stat_job <= written;
      o_stat_crc_fail <= written && (written_status == ST_CRC_FAIL);
      o_stat_killed <= written && (written_status inside {ST_FRONT_END_ERROR, ST_LATE,
          ST_DECODER_TIMEOUT, ST_PARITY_ERROR, ST_OUTPUT_ERROR, ST_ABORTED, ST_INPUT_ERROR});
    end
  end

  assign o_init_done = init_r;
  assign o_idle = !(|occ_r);

  // queue levels
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) slots_used_r <= '0;
    else slots_used_r <= slots_used_r + (SLOT_W + 1)'(admit_valid) - (SLOT_W + 1)'(bld_free);
  end

  assign o_slots_used = slots_used_r;
  assign o_cpl_queued = cq_count;

  // encode jobs go to the encoder in admission order, beside the front-end dispatch
  assign enc_cand = occ_r & enc_wait_r & ~pend_r & ~killed_r & ~cmpl_r;

  mh_ctl_enc u_enc (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_waiting(enc_cand),
      .i_older(older_r),
      .i_kill_valid(kill_pick_valid),
      .i_kill_slot(kill_pick),
      .o_rec_read(enc_rec_read),
      .o_rec_slot(enc_rec_slot),
      .i_rec_grant(enc_rec_grant),
      .i_rec(ram_rec),
      .o_job_valid(o_enc_job_valid),
      .i_job_ready(i_enc_job_ready),
      .o_job(o_enc_job),
      .o_taken(enc_taken),
      .o_taken_slot(enc_taken_slot),
      .o_guard(enc_guard)
  );

  // every read and write of this requester uses its own single id
  logic unused_bus;
  assign unused_bus = ^{i_r_last, i_r_id, i_b_id};

`ifndef SYNTHESIS
  a_fe_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fe_job_valid && !i_fe_job_ready && !dsp_withdraw |=> o_fe_job_valid && $stable(
      o_fe_job
  ));
  a_be_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_be_job_valid && !i_be_job_ready && !dsp_withdraw |=> o_be_job_valid && $stable(
      o_be_job
  ));
  a_withdraw_with_kill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dsp_withdraw |=> o_kill_valid && (o_kill_slot == $past(
      dsp_slot_r
  )) && !o_fe_job_valid && !o_be_job_valid);
  a_kill_occupied :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_kill_valid |-> occ_r[o_kill_slot] && killed_r[o_kill_slot]);
  a_admit_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) admit_valid |-> !occ_r[admit_slot]);
  a_admit_event_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_admit_valid |-> occ_r[o_admit_slot] && !cmpl_r[o_admit_slot]);
  a_cpl_queue_depth :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cq_count <= 3'd4);
  a_credit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(credit_r) + 32'($countones(
      occ_r
  )) <= N);
  a_dispatch_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_fe_job_valid || o_be_job_valid) |-> occ_r[dsp_slot_r] && !killed_r[dsp_slot_r]);
  a_result_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_res_valid |-> occ_r[i_res.slot]);
  a_output_error_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_out_err_valid |-> occ_r[i_out_err_slot] && !enc_r[i_out_err_slot]);
  a_output_error_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_err_valid_r |=> pend_r[$past(
      out_err_slot_r
  )] || killed_r[$past(
      out_err_slot_r
  )] || res_r[$past(
      out_err_slot_r
  )]);
  a_oldest_slot_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (dsp_state_r == D_EVENT) && slot_pick_valid |-> $onehot(
      slot_oldest
  ));
  a_slots_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(slots_used_r) == $countones(occ_r));
  a_encode_not_dispatched :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fe_job_valid |-> !enc_r[dsp_slot_r]);
  a_encode_done_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_enc_done_valid |-> occ_r[i_enc_done.slot] && enc_r[i_enc_done.slot] && !enc_wait_r[i_enc_done.slot]);
  a_encode_done_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_enc_done_valid |-> i_enc_done.status inside {ST_OK, ST_INPUT_ERROR, ST_OUTPUT_ERROR});
  a_no_kill_in_dispatch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) kill_pick_valid |-> !kill_lock[kill_pick]);

  // process held by each slot, from grants and accepted releases
  logic [N-1:0] sva_hold_r;
  logic [N-1:0] sva_released_r;
  logic [N-1:0][PROC_W-1:0] sva_proc_r;
  logic [PROC_W-1:0] sva_acq_proc_r;
  logic sva_granted;
  logic sva_grant_shared;
  logic [N-1:0] sva_live;

  assign sva_granted = i_acq_rsp_valid && (i_acq_rsp.result == ACQ_GRANTED);
  assign sva_live = occ_r & ~enc_r & ~sva_released_r;

  always_comb begin
    sva_grant_shared = 1'b0;
    for (int s = 0; s < N; s++) begin
      if (sva_hold_r[s] && (sva_proc_r[s] == sva_acq_proc_r)) sva_grant_shared = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_acq_valid && i_acq_ready) sva_acq_proc_r <= o_acq.harq_proc;
    if (!i_rst_n) begin
      sva_hold_r <= '0;
      sva_released_r <= '0;
    end else begin
      if (o_rel_valid && i_rel_ready) begin
        sva_hold_r[o_rel.slot] <= 1'b0;
        sva_released_r[o_rel.slot] <= 1'b1;
      end
      if (sva_granted) begin
        sva_hold_r[i_acq_rsp.slot] <= 1'b1;
        sva_proc_r[i_acq_rsp.slot] <= sva_acq_proc_r;
      end
      if (admit_valid) sva_released_r[admit_slot] <= 1'b0;
    end
  end

  // a process has one owner job, which holds it from admission to its release, and every exit
  // releases it before the completion is queued
  a_grant_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sva_granted |-> !sva_grant_shared);
  a_release_holder :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rel_valid && i_rel_ready |-> sva_hold_r[o_rel.slot]
      && (o_rel.harq_proc == sva_proc_r[o_rel.slot]));
  a_live_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (sva_live & ~sva_hold_r) == '0);
  a_free_released :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bld_free |-> !sva_hold_r[bld_free_slot]);

  // cycles of each stage of an ended job that mh_ctl spends itself: late without a kill request,
  // kill requested, in the completion builder, ended and not yet taken by the builder, waiting
  // without a kill request for a subframe that has left the re store; waits on the units, the
  // process table and a full completion queue are not counted
  logic [N-1:0][TIME_W-1:0] sva_deadline_r;
  logic [N-1:0][4:0] sva_stage;
  logic [N-1:0][4:0][9:0] sva_stage_age_r;
  logic [N-1:0][9:0] sva_kill_hold_r;
  logic sva_build_wait;

  always_comb begin
    for (int s = 0; s < N; s++) begin
      logic [TIME_W-1:0] past;
      logic [  SF_W-1:0] behind;
      past = i_time - sva_deadline_r[s];
      sva_stage[s][0] = occ_r[s] && (past != '0) && !past[TIME_W-1] && !pend_r[s] && !killed_r[s]
          && !res_r[s];
      sva_stage[s][1] = occ_r[s] && pend_r[s];
      sva_stage[s][2] = occ_r[s] && cmpl_r[s];
      sva_stage[s][3] = occ_r[s] && (killed_r[s] || res_r[s]) && !pend_r[s] && !cmpl_r[s];
      // timed from the newest subframe at the port, a register ahead of the sweep
      behind = i_newest_sf[car_r[s]] - sf_r[s];
      sva_stage[s][4] = occ_r[s] && !disp_r[s] && !enc_r[s] && i_newest_sf_valid[car_r[s]]
          && (behind >= 2) && (behind <= 511) && !pend_r[s] && !killed_r[s] && !res_r[s];
    end
    sva_build_wait = (o_rel_valid && !i_rel_ready) || (cq_in_valid && !cq_in_ready);
  end

  always_ff @(posedge i_clk) begin
    if (admit_valid) sva_deadline_r[admit_slot] <= admit_deadline;
    if (!i_rst_n) begin
      sva_stage_age_r <= '0;
      sva_kill_hold_r <= '0;
    end else begin
      for (int s = 0; s < N; s++) begin
        logic hand_wait;
        hand_wait = (dsp_slot_r == SLOT_W'(s))
            && ((o_fe_job_valid && !i_fe_job_ready) || (o_be_job_valid && !i_be_job_ready));
        if (!sva_stage[s][0]) sva_stage_age_r[s][0] <= '0;
        else if (sva_stage_age_r[s][0] != '1) sva_stage_age_r[s][0] <= sva_stage_age_r[s][0] + 1'b1;
        if (!sva_stage[s][1]) sva_stage_age_r[s][1] <= '0;
        else if (!hand_wait && (sva_stage_age_r[s][1] != '1))
          sva_stage_age_r[s][1] <= sva_stage_age_r[s][1] + 1'b1;
        if (!sva_stage[s][1]) sva_kill_hold_r[s] <= '0;
        else if (hand_wait && (sva_kill_hold_r[s] != '1))
          sva_kill_hold_r[s] <= sva_kill_hold_r[s] + 1'b1;
        if (!sva_stage[s][2]) sva_stage_age_r[s][2] <= '0;
        else if (!sva_build_wait && (sva_stage_age_r[s][2] != '1))
          sva_stage_age_r[s][2] <= sva_stage_age_r[s][2] + 1'b1;
        if (!sva_stage[s][3]) sva_stage_age_r[s][3] <= '0;
        else if (!sva_build_wait && !i_busy[s] && !busy_r[s] && (sva_stage_age_r[s][3] != '1))
          sva_stage_age_r[s][3] <= sva_stage_age_r[s][3] + 1'b1;
        if (!sva_stage[s][4]) sva_stage_age_r[s][4] <= '0;
        else sva_stage_age_r[s][4] <= sva_stage_age_r[s][4] + 10'(sva_stage_age_r[s][4] != '1);
      end
    end
  end

  for (genvar s = 0; s < N; s++) begin : g_stage_bounds
    a_sweep_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(sva_stage_age_r[s][0]) <= N + 1);
    a_overwrite_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(sva_stage_age_r[s][4]) <= N + 1);
    // past two slots a waiting kill can also be passed by jobs admitted into lower slots, at most
    // one in 7 cycles of its wait with hand-over holds, so T <= N + 4 + ceil((T + H) / 7)
    if (N <= 2) begin : g_kill_two
      a_kill_bound :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(sva_stage_age_r[s][1]) <= N + 4);
    end else begin : g_kill_many
      a_kill_bound :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          6 * 32'(sva_stage_age_r[s][1]) <= 7 * (N + 4) + 32'(sva_kill_hold_r[s]) + 6);
    end
    a_build_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) sva_stage_age_r[s][2] <= 10'd7);
    a_release_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        32'(sva_stage_age_r[s][3]) <= 3 + (N - 1) * 8);
  end

  if (!ENABLE_ENC) begin : g_no_encoder
    a_no_encode_job :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_enc_job_valid && !i_enc_done_valid);
  end
`endif

endmodule
