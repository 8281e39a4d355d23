module mh_ctl_finish
  import mh_pkg::*;
  import mh_ctl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // finished slots and their state
    input  logic         [N_JOB_SLOTS-1:0] i_finished,
    output logic                           o_take,
    output logic         [     SLOT_W-1:0] o_take_slot,
    input  logic         [N_JOB_SLOTS-1:0] i_killed,
    input  kill_reason_e [N_JOB_SLOTS-1:0] i_reason,
    input  logic         [N_JOB_SLOTS-1:0] i_has_result,
    input  logic         [N_JOB_SLOTS-1:0] i_has_estimate,
    input  logic         [N_JOB_SLOTS-1:0] i_fetch_error,
    input  logic         [N_JOB_SLOTS-1:0] i_combined,
    input  logic         [N_JOB_SLOTS-1:0] i_write_error,
    input  logic         [N_JOB_SLOTS-1:0] i_encode,
    input  logic         [N_JOB_SLOTS-1:0] i_input_error,
    input  logic         [N_JOB_SLOTS-1:0] i_enc_output_error,

    // job record read, shared with dispatch
    output logic                  o_rec_read,
    output logic     [SLOT_W-1:0] o_rec_slot,
    input  logic                  i_rec_grant,
    input  job_rec_t              i_rec,

    // results and estimates as they arrive
    input logic        i_res_valid,
    input job_result_t i_res,
    input logic        i_est_valid,
    input est_t        i_est,

    // harq release, then the completion
    output logic                   o_rel_valid,
    input  logic                   i_rel_ready,
    output harq_rel_t              o_rel,
    output logic                   o_cpl_valid,
    input  logic                   i_cpl_ready,
    output cpl_t                   o_cpl,
    output logic                   o_free,
    output logic      [SLOT_W-1:0] o_free_slot
);

  localparam int N = N_JOB_SLOTS;

  typedef enum logic [2:0] {
    B_IDLE,
    B_READ,
    B_DATA,
    B_REL,
    B_CPL
  } state_e;

  state_e                    state_r;
  logic         [SLOT_W-1:0] slot_r;
  job_rec_t                  rec_r;
  res_rec_t                  res_r;
  est_rec_t                  est_r;
  logic                      killed_r;
  kill_reason_e              reason_r;
  logic                      has_res_r;
  logic                      has_est_r;
  logic                      fetch_err_r;
  logic                      combined_r;
  logic                      write_err_r;
  logic                      input_err_r;
  logic                      enc_out_err_r;
  res_rec_t                  res_wdata;
  res_rec_t                  ram_res;
  est_rec_t                  est_wdata;
  est_rec_t                  ram_est;
  logic                      read;

  logic         [     N-1:0] after_last;
  logic         [     N-1:0] finished_after;

  // round-robin from the slot served last, so a finished job in a high slot is not passed again
  // and again by jobs that finish in lower slots
  assign after_last = ~((N'(2) << slot_r) - N'(1));
  assign finished_after = i_finished & after_last;

  assign o_take = (state_r == B_IDLE) && (|i_finished);
  assign o_take_slot = (|finished_after) ? first_one(finished_after) : first_one(i_finished);
  assign read = (state_r == B_READ) && i_rec_grant;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= B_IDLE;
      slot_r <= '0;
      killed_r <= 1'b0;
      reason_r <= KILL_LATE;
      has_res_r <= 1'b0;
      has_est_r <= 1'b0;
      fetch_err_r <= 1'b0;
      combined_r <= 1'b0;
      write_err_r <= 1'b0;
      input_err_r <= 1'b0;
      enc_out_err_r <= 1'b0;
    end else begin
      case (state_r)
        B_IDLE: begin
          if (o_take) begin
            slot_r  <= o_take_slot;
            state_r <= B_READ;
          end
        end
        B_READ:  if (i_rec_grant) state_r <= B_DATA;
        B_DATA: begin
          killed_r <= i_killed[slot_r];
          reason_r <= i_reason[slot_r];
          has_res_r <= i_has_result[slot_r];
          has_est_r <= i_has_estimate[slot_r];
          fetch_err_r <= i_fetch_error[slot_r];
          combined_r <= i_combined[slot_r];
          write_err_r <= i_write_error[slot_r];
          input_err_r <= i_input_error[slot_r];
          enc_out_err_r <= i_enc_output_error[slot_r];
          state_r <= B_REL;
        end
        B_REL:   if (rec_r.encode || i_rel_ready) state_r <= B_CPL;
        B_CPL:   if (i_cpl_ready) state_r <= B_IDLE;
        default: state_r <= B_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == B_DATA) begin
      rec_r <= i_rec;
      res_r <= ram_res;
      est_r <= ram_est;
    end
  end

  assign o_rec_read = (state_r == B_READ);
  assign o_rec_slot = slot_r;

  // result and estimate memories
  always_comb begin
    res_wdata.tb_crc_ok = i_res.tb_crc_ok;
    res_wdata.cb_crc_ok = i_res.cb_crc_ok;
    res_wdata.max_iterations = i_res.max_iterations;
    res_wdata.all_zero = i_res.all_zero;
    est_wdata.noise_var = i_est.noise_var;
    est_wdata.timing_offset = i_est.timing_offset;
  end

  mh_ram_1r1w #(
      .WIDTH($bits(res_rec_t)),
      .DEPTH(N)
  ) u_res_ram (
      .i_clk(i_clk),
      .i_we(i_res_valid),
      .i_waddr(i_res.slot),
      .i_wdata(res_wdata),
      .i_re(read && i_has_result[slot_r] && !i_encode[slot_r]),
      .i_raddr(slot_r),
      .o_rdata(ram_res)
  );

  mh_ram_1r1w #(
      .WIDTH($bits(est_rec_t)),
      .DEPTH(N)
  ) u_est_ram (
      .i_clk(i_clk),
      .i_we(i_est_valid),
      .i_waddr(i_est.slot),
      .i_wdata(est_wdata),
      .i_re(read && i_has_estimate[slot_r]),
      .i_raddr(slot_r),
      .o_rdata(ram_est)
  );

  // release first, so a job posted after the completion finds its process free; an encode job
  // holds no process
  assign o_rel_valid = (state_r == B_REL) && !rec_r.encode;
  always_comb begin
    o_rel.slot = slot_r;
    o_rel.harq_proc = rec_r.job.harq_proc;
    o_rel.invalidate = killed_r;
  end

  always_comb begin
    o_cpl = '0;
    o_cpl.slot = slot_r;
    o_cpl.desc_index = rec_r.desc_index;
    o_cpl.harq_proc = rec_r.job.harq_proc;
    o_cpl.subframe = rec_r.job.subframe;
    o_cpl.num_cb = 8'(rec_r.job.seg.c);
    o_cpl.flags.fetch_error = fetch_err_r;
    o_cpl.flags.write_error = write_err_r;
    o_cpl.flags.no_stored_data = rec_r.no_stored_data;
    o_cpl.flags.mode_retx = combined_r;
    o_cpl.flags.mode_disabled = (rec_r.job.harq_mode == HM_DISABLED);
    if (has_est_r) begin
      o_cpl.noise_var = est_r.noise_var;
      o_cpl.timing_offset = est_r.timing_offset;
    end
    if (killed_r) begin
      o_cpl.status = status_of_kill(reason_r);
    end else begin
      o_cpl.cb_crc_ok = res_r.cb_crc_ok;
      o_cpl.max_iterations = res_r.max_iterations;
      o_cpl.flags.all_zero = res_r.all_zero;
      if (!res_r.tb_crc_ok || res_r.all_zero) o_cpl.status = ST_CRC_FAIL;
      else o_cpl.status = ST_OK;
    end
    if (rec_r.encode) begin
      o_cpl.flags = '0;
      o_cpl.cb_crc_ok = '0;
      o_cpl.max_iterations = '0;
      o_cpl.noise_var = '0;
      o_cpl.timing_offset = '0;
      if (killed_r) o_cpl.status = status_of_kill(reason_r);
      else if (input_err_r) o_cpl.status = ST_INPUT_ERROR;
      else if (enc_out_err_r) o_cpl.status = ST_OUTPUT_ERROR;
      else o_cpl.status = ST_OK;
    end
  end
  assign o_cpl_valid = (state_r == B_CPL);

  assign o_free = (state_r == B_CPL) && i_cpl_ready;
  assign o_free_slot = slot_r;

  logic unused_rec;
  assign unused_rec = ^rec_r.in_addr;

`ifndef SYNTHESIS
  a_rel_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rel_valid && !i_rel_ready |=> o_rel_valid && $stable(
      o_rel
  ));
  a_cpl_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cpl_valid && !i_cpl_ready |=> o_cpl_valid && $stable(
      o_cpl
  ));
  a_combined_retx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == B_REL && combined_r |-> rec_r.job.harq_mode == HM_RETX && !rec_r.encode);
  a_result_or_kill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == B_REL |-> killed_r || has_res_r);
`endif

endmodule
