module mh_harq
  import mh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // staged sums from mh_rrec
    input  logic        i_stg_valid,
    output logic        o_stg_ready,
    input  cb_hdr_t     i_stg_hdr,
    input  stage_beat_t i_stg,

    // decoder feed
    output logic      o_dec_valid,
    input  logic      i_dec_ready,
    output cb_hdr_t   o_dec_hdr,
    output dec_beat_t o_dec,
    output logic      o_dec_restart,

    // request to mh_rrec to drain the current block again
    output logic o_stg_rerun,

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

    // buffer window
    input logic [AXI_ADDR_W-1:0] i_harq_base,
    input logic [          23:0] i_harq_stride,
    input logic [          31:0] i_harq_size,

    // process table
    input  logic                            i_acq_valid,
    output logic                            o_acq_ready,
    input  harq_acq_t                       i_acq,
    output logic                            o_acq_rsp_valid,
    output harq_acq_rsp_t                   o_acq_rsp,
    input  logic                            i_rel_valid,
    output logic                            o_rel_ready,
    input  harq_rel_t                       i_rel,
    output logic                            o_flags_valid,
    output harq_flags_t                     o_flags,
    output logic          [N_JOB_SLOTS-1:0] o_combined,
    input  logic                            i_cmd_valid,
    input  logic          [     PROC_W-1:0] i_cmd_proc,
    input  proc_cmd_e                       i_cmd_op,
    output logic                            o_cmd_done,
    output proc_entry_t                     o_cmd_entry,
    output logic                            o_init_done,

    // slot taken by an admitted job
    input logic              i_admit_valid,
    input logic [SLOT_W-1:0] i_admit_slot,

    // kill
    input  logic                   i_kill_valid,
    input  logic [     SLOT_W-1:0] i_kill_slot,
    output logic [N_JOB_SLOTS-1:0] o_busy
);

  logic [N_JOB_SLOTS-1:0] killed_r;
  logic [N_JOB_SLOTS-1:0] fetch_failed_r;
  logic [N_JOB_SLOTS-1:0] write_error_r;
  logic fetch_error_valid;
  logic [SLOT_W-1:0] fetch_error_slot;
  logic [PROC_W-1:0] fetch_error_proc;
  logic combined_valid;
  logic [SLOT_W-1:0] combined_slot;
  logic [N_JOB_SLOTS-1:0] combined_r;
  logic write_error_valid;
  logic [SLOT_W-1:0] write_error_slot;
  logic [N_JOB_SLOTS-1:0] comb_busy;
  logic table_init_done;

  // fetch engine
  logic fetch_start;
  logic [AXI_ADDR_W-1:0] fetch_addr;
  logic [8:0] fetch_beats;
  logic fetch_abort;
  logic fetch_flush;
  logic fetch_busy;
  logic [5:0] step_count;
  logic step_pop;
  logic [STEPS_PER_BEAT-1:0][2:0][LLR_W-1:0] steps;
  logic [STEPS_PER_BEAT-1:0] step_error;
  logic [SLOT_W-1:0] fetch_slot_r;
  logic ar_valid;
  logic aw_valid;

  mh_harq_table u_table (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_acq_valid    (i_acq_valid),
      .o_acq_ready    (o_acq_ready),
      .i_acq          (i_acq),
      .o_acq_rsp_valid(o_acq_rsp_valid),
      .o_acq_rsp      (o_acq_rsp),
      .i_rel_valid    (i_rel_valid),
      .o_rel_ready    (o_rel_ready),
      .i_rel          (i_rel),
      .i_fetch_error  (fetch_failed_r),
      .i_write_error  (write_error_r),
      .i_mark_valid   (fetch_error_valid),
      .i_mark_proc    (fetch_error_proc),
      .i_cmd_valid    (i_cmd_valid),
      .i_cmd_proc     (i_cmd_proc),
      .i_cmd_op       (i_cmd_op),
      .o_cmd_done     (o_cmd_done),
      .o_cmd_entry    (o_cmd_entry),
      .o_init_done    (table_init_done)
  );

  // Per-slot job flags are cleared when a job takes the slot. An encode job takes a slot without
  // an acquire, so the acquire cannot clear them.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      killed_r <= '0;
      fetch_failed_r <= '0;
      write_error_r <= '0;
      combined_r <= '0;
    end else begin
      if (i_admit_valid) begin
        killed_r[i_admit_slot] <= 1'b0;
        fetch_failed_r[i_admit_slot] <= 1'b0;
        write_error_r[i_admit_slot] <= 1'b0;
        combined_r[i_admit_slot] <= 1'b0;
      end
      if (i_kill_valid) killed_r[i_kill_slot] <= 1'b1;
      if (fetch_error_valid) fetch_failed_r[fetch_error_slot] <= 1'b1;
      if (combined_valid) combined_r[combined_slot] <= 1'b1;
      if (write_error_valid) write_error_r[write_error_slot] <= 1'b1;
    end
  end

  mh_harq_comb u_comb (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_stg_valid        (i_stg_valid && table_init_done),
      .o_stg_ready        (o_stg_ready),
      .i_stg_hdr          (i_stg_hdr),
      .i_stg              (i_stg),
      .o_dec_valid        (o_dec_valid),
      .i_dec_ready        (i_dec_ready),
      .o_dec_hdr          (o_dec_hdr),
      .o_dec              (o_dec),
      .o_dec_restart      (o_dec_restart),
      .o_stg_rerun        (o_stg_rerun),
      .i_harq_base        (i_harq_base),
      .i_harq_stride      (i_harq_stride),
      .i_kill_valid       (i_kill_valid),
      .i_kill_slot        (i_kill_slot),
      .i_killed           (killed_r),
      .i_fetch_failed     (fetch_failed_r),
      .o_fetch_error_valid(fetch_error_valid),
      .o_fetch_error_slot (fetch_error_slot),
      .o_fetch_error_proc (fetch_error_proc),
      .o_combined_valid   (combined_valid),
      .o_combined_slot    (combined_slot),
      .o_write_error_valid(write_error_valid),
      .o_write_error_slot (write_error_slot),
      .o_busy             (comb_busy),
      .o_fetch_start      (fetch_start),
      .o_fetch_addr       (fetch_addr),
      .o_fetch_beats      (fetch_beats),
      .o_fetch_abort      (fetch_abort),
      .o_fetch_flush      (fetch_flush),
      .i_fetch_busy       (fetch_busy),
      .i_step_count       (step_count),
      .o_step_pop         (step_pop),
      .i_steps            (steps),
      .i_step_error       (step_error),
      .o_aw_valid         (aw_valid),
      .i_aw_ready         (i_aw_ready),
      .o_aw_addr          (o_aw_addr),
      .o_aw_len           (o_aw_len),
      .o_aw_id            (o_aw_id),
      .o_w_valid          (o_w_valid),
      .i_w_ready          (i_w_ready),
      .o_w_data           (o_w_data),
      .o_w_strb           (o_w_strb),
      .o_w_last           (o_w_last),
      .i_b_valid          (i_b_valid),
      .i_b_resp           (i_b_resp),
      .i_b_id             (i_b_id)
  );

  mh_harq_fetch u_fetch (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (fetch_start),
      .i_addr       (fetch_addr),
      .i_beats      (fetch_beats),
      .i_abort      (fetch_abort),
      .i_flush_steps(fetch_flush),
      .o_busy       (fetch_busy),
      .o_step_count (step_count),
      .i_step_pop   (step_pop),
      .o_steps      (steps),
      .o_step_error (step_error),
      .o_ar_valid   (ar_valid),
      .i_ar_ready   (i_ar_ready),
      .o_ar_addr    (o_ar_addr),
      .o_ar_len     (o_ar_len),
      .o_ar_id      (o_ar_id),
      .i_r_valid    (i_r_valid),
      .i_r_data     (i_r_data),
      .i_r_resp     (i_r_resp),
      .i_r_last     (i_r_last),
      .i_r_id       (i_r_id)
  );

  // no request before the table sweep has finished
  assign o_ar_valid = ar_valid && table_init_done;
  assign o_aw_valid = aw_valid && table_init_done;

  always_ff @(posedge i_clk) begin
    if (fetch_start) fetch_slot_r <= i_stg_hdr.slot;
  end

  // error flags reach mh_ctl as they happen, one slot per cycle, and the
  // slot stays busy until its report is out so the completion sees it
  logic [N_JOB_SLOTS-1:0] report_fetch_r;
  logic [N_JOB_SLOTS-1:0] report_write_r;
  logic [N_JOB_SLOTS-1:0] report_any;
  logic [SLOT_W-1:0] report_slot;
  logic report_valid;

  assign report_any = report_fetch_r | report_write_r;

  always_comb begin
    report_valid = 1'b0;
    report_slot  = '0;
    for (int slot = N_JOB_SLOTS - 1; slot >= 0; slot--) begin
      if (report_any[slot]) begin
        report_valid = 1'b1;
        report_slot  = SLOT_W'(slot);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      report_fetch_r <= '0;
      report_write_r <= '0;
      o_flags_valid  <= 1'b0;
    end else begin
      o_flags_valid <= report_valid;
      if (report_valid) begin
        report_fetch_r[report_slot] <= 1'b0;
        report_write_r[report_slot] <= 1'b0;
      end
      if (fetch_error_valid) report_fetch_r[fetch_error_slot] <= 1'b1;
      if (write_error_valid) report_write_r[write_error_slot] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (report_valid) begin
      o_flags.slot <= report_slot;
      o_flags.fetch_error <= report_fetch_r[report_slot];
      o_flags.write_error <= report_write_r[report_slot];
    end
  end

  always_comb begin
    o_busy = comb_busy | report_fetch_r | report_write_r;
    if (fetch_busy) o_busy[fetch_slot_r] = 1'b1;
  end

  assign o_init_done = table_init_done;
  assign o_combined  = combined_r;

`ifndef SYNTHESIS
  logic [AXI_ADDR_W-1:0] region_end;
  assign region_end = (AXI_ADDR_W'(i_stg_hdr.harq_proc) + 1'b1) * AXI_ADDR_W'(i_harq_stride);

  a_region_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_stg_valid && o_stg_ready && i_stg_hdr.harq_mode != HM_DISABLED |->
      region_end <= AXI_ADDR_W'(i_harq_size));
  a_block_in_stride :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_stg_valid && o_stg_ready && i_stg_hdr.harq_mode != HM_DISABLED |->
      AXI_ADDR_W'(i_stg_hdr.cb + 1'b1) * AXI_ADDR_W'(CB_BYTES) <= AXI_ADDR_W'(i_harq_stride));
  a_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ar_valid |-> o_ar_addr[4:0] == '0);
  a_aligned_w :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_aw_valid |-> o_aw_addr[4:0] == '0);

  // a job starts with clean flags, whether or not it acquires a process
  logic [N_JOB_SLOTS-1:0] sva_flagged;
  assign sva_flagged = killed_r | fetch_failed_r | write_error_r | combined_r;

  a_admit_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_admit_valid |=> !sva_flagged[$past(
      i_admit_slot
  )]);
`endif

endmodule
