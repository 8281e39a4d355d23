module mh_harq_comb
  import mh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // staged sums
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

    // request to drain the staged block again
    output logic o_stg_rerun,

    // buffer window
    input logic [AXI_ADDR_W-1:0] i_harq_base,
    input logic [          23:0] i_harq_stride,

    // job state
    input  logic                   i_kill_valid,
    input  logic [     SLOT_W-1:0] i_kill_slot,
    input  logic [N_JOB_SLOTS-1:0] i_killed,
    input  logic [N_JOB_SLOTS-1:0] i_fetch_failed,
    output logic                   o_fetch_error_valid,
    output logic [     SLOT_W-1:0] o_fetch_error_slot,
    output logic [     PROC_W-1:0] o_fetch_error_proc,
    output logic                   o_combined_valid,
    output logic [     SLOT_W-1:0] o_combined_slot,
    output logic                   o_write_error_valid,
    output logic [     SLOT_W-1:0] o_write_error_slot,
    output logic [N_JOB_SLOTS-1:0] o_busy,

    // fetch engine
    output logic                                      o_fetch_start,
    output logic [    AXI_ADDR_W-1:0]                 o_fetch_addr,
    output logic [               8:0]                 o_fetch_beats,
    output logic                                      o_fetch_abort,
    output logic                                      o_fetch_flush,
    input  logic                                      i_fetch_busy,
    input  logic [               5:0]                 i_step_count,
    output logic                                      o_step_pop,
    input  logic [STEPS_PER_BEAT-1:0][2:0][LLR_W-1:0] i_steps,
    input  logic [STEPS_PER_BEAT-1:0]                 i_step_error,

    // write channels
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
    input  logic [  REQ_ID_W-1:0] i_b_id
);

  localparam int BURST = 16;
  localparam int PK_DEPTH = 32;
  localparam int PK_W = $clog2(PK_DEPTH);
  localparam int WB_DEPTH = 64;
  localparam int WB_W = $clog2(WB_DEPTH);
  localparam int AWQ_DEPTH = 16;
  localparam int WLEN_DEPTH = 4;
  localparam int BQ_DEPTH = 32;
  localparam int STEP_BITS = 3 * LLR_W;
  localparam int NB_MUL = 9363;
  localparam int NB_SHIFT = 17;

  typedef enum logic [2:0] {
    BK_IDLE,
    BK_SETUP,
    BK_WAIT_FETCH,
    BK_RUN,
    BK_FINISH,
    BK_DROP
  } blk_state_e;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0] len;
    logic [SLOT_W-1:0] slot;
  } aw_entry_t;

  blk_state_e bk_r;
  cb_hdr_t hdr_r;
  logic retx_r;
  logic write_back_r;
  logic blk_sent_r;
  logic rerun;
  logic head_error;
  logic drop;
  logic [AXI_ADDR_W-1:0] blk_addr_r;
  logic [8:0] blk_beats_r;
  logic blk_abort;
  logic stg_fire;
  logic [STEPS_PER_BEAT-1:0][2:0][LLR_W-1:0] combined;

  logic [STEPS_PER_BEAT-1:0][2:0][STAGE_W-1:0] stg_sums;

  // packer
  logic [PK_DEPTH-1:0][STEP_BITS-1:0] pk_r;
  logic [PK_W-1:0] pk_rd_r;
  logic [PK_W-1:0] pk_wr_r;
  logic [PK_W:0] pk_count_r;
  logic pk_final_r;
  logic pk_emit;
  logic [PK_W:0] pk_emit_steps;
  logic [AXI_DATA_W-1:0] pk_beat;
  logic pk_last_beat;

  // write buffer and bursts
  logic [WB_W-1:0] wb_wr_r;
  logic [WB_W-1:0] wb_burst_start_r;
  logic [WB_W-1:0] wb_rd_r;
  logic [WB_W:0] wb_count_r;
  logic [4:0] burst_beats_r;
  logic [AXI_ADDR_W-1:0] burst_addr_r;
  logic burst_push;
  aw_entry_t burst_entry;
  logic awq_ready;
  logic awq_valid;
  aw_entry_t awq_head;
  logic [$clog2(AWQ_DEPTH+1)-1:0] awq_count;
  logic aw_fire;
  logic [WB_W:0] w_allowed_r;
  logic wb_read;
  logic wb_read_q_r;
  logic [AXI_DATA_W-1:0] wb_rdata;
  logic wq_ready;
  logic [1:0] wq_count;
  logic [3:0] wlen_q_data;
  logic wlen_valid;
  logic wlen_ready;
  logic [4:0] w_beat_r;
  logic w_fire;
  logic bq_ready;
  logic bq_valid;
  logic [SLOT_W-1:0] bq_slot;
  logic [$clog2(BQ_DEPTH+1)-1:0] bq_count;
  logic [$clog2(WLEN_DEPTH+1)-1:0] wlen_count;
  logic [N_JOB_SLOTS-1:0][5:0] pending_r;

  function automatic logic [LLR_W-1:0] saturate(input logic signed [STAGE_W:0] x);
    if (x > (STAGE_W + 1)'(LLR_MAX)) return LLR_W'(LLR_MAX);
    if (x < -(STAGE_W + 1)'(LLR_MAX)) return LLR_W'(-LLR_MAX);
    return x[LLR_W-1:0];
  endfunction

  // block setup
  assign blk_abort = i_kill_valid && i_kill_slot == hdr_r.slot &&
      bk_r inside {BK_SETUP, BK_WAIT_FETCH, BK_RUN, BK_FINISH, BK_DROP};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bk_r <= BK_IDLE;
    end else if (blk_abort) begin
      bk_r <= BK_IDLE;
    end else begin
      case (bk_r)
        // a block whose kill arrives with its first beat is withdrawn by the drain
        BK_IDLE:
        if (i_stg_valid && !(i_kill_valid && i_kill_slot == i_stg_hdr.slot)) begin
          bk_r <= i_killed[i_stg_hdr.slot] ? BK_DROP : BK_SETUP;
        end
        BK_SETUP: bk_r <= BK_WAIT_FETCH;
        BK_WAIT_FETCH: if (!retx_r || !i_fetch_busy) bk_r <= BK_RUN;
        BK_RUN: if (stg_fire && i_stg.last) bk_r <= write_back_r ? BK_FINISH : BK_IDLE;
        BK_FINISH: if (pk_final_r && pk_count_r == '0 && !pk_emit) bk_r <= BK_IDLE;
        BK_DROP: if (stg_fire && i_stg.last) bk_r <= BK_IDLE;
        default: bk_r <= BK_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (bk_r == BK_IDLE && i_stg_valid) begin
      hdr_r <= i_stg_hdr;
      retx_r <= i_stg_hdr.harq_mode == HM_RETX && !i_fetch_failed[i_stg_hdr.slot];
      write_back_r <= i_stg_hdr.harq_mode != HM_DISABLED;
    end
    if (bk_r == BK_SETUP) begin
      blk_addr_r <= i_harq_base + AXI_ADDR_W'(hdr_r.harq_proc) * AXI_ADDR_W'(i_harq_stride) +
          AXI_ADDR_W'(hdr_r.cb) * AXI_ADDR_W'(CB_BYTES);
      blk_beats_r <= 9'(((K_W + 15)'(hdr_r.k) + (K_W + 15)'(4 + HARQ_STEPS_PER_BEAT - 1)) *
                        (K_W + 15)'(NB_MUL) >> NB_SHIFT);
    end
    if (rerun) retx_r <= 1'b0;
  end

  // a fetch error at the head of the pass drops what the pass produced and runs it again
  // from the staging slot with stored values of zero; the beat already offered to the decoder
  // is delivered first, so the restart follows it
  assign head_error = retx_r && i_step_count >= 6'(STEPS_PER_BEAT) && |i_step_error;
  assign rerun = bk_r == BK_RUN && head_error && i_stg_valid && !o_dec_valid && !blk_abort;
  assign drop = blk_abort || rerun;
  assign o_stg_rerun = rerun;
  assign o_dec_restart = rerun && blk_sent_r;

  always_ff @(posedge i_clk) begin
    if (bk_r == BK_IDLE || rerun) blk_sent_r <= 1'b0;
    else if (stg_fire && bk_r == BK_RUN) blk_sent_r <= 1'b1;
  end

  assign o_fetch_start = bk_r == BK_WAIT_FETCH && retx_r && !i_fetch_busy && !blk_abort;
  assign o_fetch_addr = blk_addr_r;
  assign o_fetch_beats = blk_beats_r;
  assign o_fetch_abort = (blk_abort && retx_r && bk_r == BK_RUN) || rerun;
  assign o_fetch_flush = bk_r == BK_RUN && stg_fire && i_stg.last && retx_r;

  // combine
  assign stg_sums = i_stg[$bits(stage_beat_t)-1:1];

  always_comb begin
    for (int s = 0; s < STEPS_PER_BEAT; s++) begin

      for (int p = 0; p < 3; p++) begin
        if (retx_r)
          combined[s][p] = saturate(
            (STAGE_W + 1)'($signed(stg_sums[s][p])) + (STAGE_W + 1)'($signed(i_steps[s][p]))
          );
        else combined[s][p] = saturate((STAGE_W + 1)'($signed(stg_sums[s][p])));
      end
    end
  end

  assign o_stg_ready = (bk_r == BK_DROP) || (bk_r == BK_RUN &&
      (!o_dec_valid || i_dec_ready) &&
      (!retx_r || i_step_count >= 6'(STEPS_PER_BEAT)) && !head_error &&
      (!write_back_r || (pk_count_r <= (PK_W + 1)'(PK_DEPTH - STEPS_PER_BEAT) &&
                         wb_count_r <= (WB_W + 1)'(WB_DEPTH - 2) &&
                         awq_count <= 5'(AWQ_DEPTH - 3)))) && !drop;
  assign stg_fire = i_stg_valid && o_stg_ready;
  assign o_step_pop = stg_fire && bk_r == BK_RUN && retx_r;

  assign o_fetch_error_valid = rerun;
  assign o_fetch_error_slot = hdr_r.slot;
  assign o_fetch_error_proc = hdr_r.harq_proc;

  // the last beat of a pass that kept its stored data
  assign o_combined_valid = bk_r == BK_RUN && stg_fire && i_stg.last && retx_r;
  assign o_combined_slot = hdr_r.slot;

  // decoder output register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_dec_valid <= 1'b0;
    end else if (stg_fire && bk_r == BK_RUN) begin
      o_dec_valid <= 1'b1;
    end else if (i_dec_ready || (i_kill_valid && i_kill_slot == o_dec_hdr.slot)) begin
      o_dec_valid <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (stg_fire && bk_r == BK_RUN) begin
      o_dec_hdr  <= hdr_r;
      o_dec.llr  <= combined;
      o_dec.last <= i_stg.last;
    end
  end

  // pack four steps a cycle into beats of fourteen
  assign pk_emit_steps = (pk_count_r >= (PK_W + 1)'(HARQ_STEPS_PER_BEAT)) ?
      (PK_W + 1)'(HARQ_STEPS_PER_BEAT) : pk_count_r;
  assign pk_emit = write_back_r && bk_r inside {BK_RUN, BK_FINISH} &&
      (pk_count_r >= (PK_W + 1)'(HARQ_STEPS_PER_BEAT) || (pk_final_r && pk_count_r != '0));
  assign pk_last_beat = pk_final_r && pk_count_r <= (PK_W + 1)'(HARQ_STEPS_PER_BEAT);

  always_comb begin
    pk_beat = '0;
    for (int j = 0; j < HARQ_STEPS_PER_BEAT; j++) begin
      if ((PK_W + 1)'(j) < pk_emit_steps) pk_beat[18*j+:18] = pk_r[pk_rd_r+PK_W'(j)];
    end
  end

  always_ff @(posedge i_clk) begin
    if (stg_fire && bk_r == BK_RUN && write_back_r) begin
      for (int s = 0; s < STEPS_PER_BEAT; s++) pk_r[pk_wr_r+PK_W'(s)] <= combined[s];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || drop || bk_r == BK_IDLE) begin
      pk_rd_r <= '0;
      pk_wr_r <= '0;
      pk_count_r <= '0;
      pk_final_r <= 1'b0;
    end else begin
      if (stg_fire && bk_r == BK_RUN && write_back_r) pk_wr_r <= pk_wr_r + PK_W'(STEPS_PER_BEAT);
      if (pk_emit) pk_rd_r <= pk_rd_r + PK_W'(pk_emit_steps);
      pk_count_r <= pk_count_r +
          ((stg_fire && bk_r == BK_RUN && write_back_r) ? (PK_W + 1)'(STEPS_PER_BEAT) : '0) -
          (pk_emit ? pk_emit_steps : '0);
      if (stg_fire && bk_r == BK_RUN && i_stg.last) pk_final_r <= 1'b1;
    end
  end

  // write buffer; a burst is queued for aw once all its beats are in
  mh_ram_1r1w #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(WB_DEPTH)
  ) u_wbuf (
      .i_clk  (i_clk),
      .i_we   (pk_emit),
      .i_waddr(wb_wr_r),
      .i_wdata(pk_beat),
      .i_re   (wb_read),
      .i_raddr(wb_rd_r),
      .o_rdata(wb_rdata)
  );

  assign burst_push = pk_emit && (burst_beats_r == 5'(BURST - 1) || pk_last_beat);
  assign burst_entry.addr = burst_addr_r;
  assign burst_entry.len = 8'(burst_beats_r);
  assign burst_entry.slot = hdr_r.slot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_wr_r <= '0;
      wb_burst_start_r <= '0;
      burst_beats_r <= '0;
    end else if (drop) begin
      // beats of an unfinished burst are dropped, finished bursts still go out
      wb_wr_r <= wb_burst_start_r;
      burst_beats_r <= '0;
    end else if (pk_emit) begin
      wb_wr_r <= wb_wr_r + 1'b1;
      burst_beats_r <= burst_push ? '0 : burst_beats_r + 1'b1;
      if (burst_push) wb_burst_start_r <= wb_wr_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (bk_r == BK_WAIT_FETCH || rerun) burst_addr_r <= blk_addr_r;
    else if (burst_push) burst_addr_r <= burst_addr_r + AXI_ADDR_W'(BURST * AXI_STRB_W);
  end

  mh_fifo #(
      .WIDTH($bits(aw_entry_t)),
      .DEPTH(AWQ_DEPTH)
  ) u_awq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(burst_push && !drop),
      .o_ready(awq_ready),
      .i_data (burst_entry),
      .o_valid(awq_valid),
      .i_ready(aw_fire),
      .o_data (awq_head),
      .o_count(awq_count)
  );

  assign o_aw_valid = awq_valid && bq_ready && wlen_ready;
  assign o_aw_addr = awq_head.addr;
  assign o_aw_len = awq_head.len;
  assign o_aw_id = '0;
  assign aw_fire = o_aw_valid && i_aw_ready;

  // w beats follow their aw
  mh_fifo #(
      .WIDTH(4),
      .DEPTH(WLEN_DEPTH)
  ) u_wlen (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(aw_fire),
      .o_ready(wlen_ready),
      .i_data (awq_head.len[3:0]),
      .o_valid(wlen_valid),
      .i_ready(w_fire && o_w_last),
      .o_data (wlen_q_data),
      .o_count(wlen_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_allowed_r <= '0;
      wb_rd_r <= '0;
      wb_read_q_r <= 1'b0;
      wb_count_r <= '0;
      w_beat_r <= '0;
    end else begin
      w_allowed_r <= w_allowed_r + (aw_fire ? (WB_W + 1)'(awq_head.len) + 1'b1 : '0) -
          (WB_W + 1)'(wb_read);
      if (wb_read) wb_rd_r <= wb_rd_r + 1'b1;
      wb_read_q_r <= wb_read;
      wb_count_r <= (drop ? (wb_count_r - (WB_W + 1)'(burst_beats_r)) :
                     (wb_count_r + (WB_W + 1)'(pk_emit))) - (WB_W + 1)'(w_fire);
      if (w_fire) w_beat_r <= o_w_last ? '0 : w_beat_r + 1'b1;
    end
  end

  assign wb_read = w_allowed_r != '0 && (2'(wq_count) + 2'(wb_read_q_r)) < 2'd2;

  mh_fifo #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(2)
  ) u_wq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(wb_read_q_r),
      .o_ready(wq_ready),
      .i_data (wb_rdata),
      .o_valid(o_w_valid),
      .i_ready(i_w_ready),
      .o_data (o_w_data),
      .o_count(wq_count)
  );

  assign w_fire   = o_w_valid && i_w_ready;
  assign o_w_strb = '1;
  assign o_w_last = wlen_valid && w_beat_r == 5'(wlen_q_data);

  // write responses, counted per slot
  mh_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(BQ_DEPTH)
  ) u_bq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(aw_fire),
      .o_ready(bq_ready),
      .i_data (awq_head.slot),
      .o_valid(bq_valid),
      .i_ready(i_b_valid),
      .o_data (bq_slot),
      .o_count(bq_count)
  );

  assign o_write_error_valid = i_b_valid && i_b_resp != 2'b00;
  assign o_write_error_slot  = bq_slot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
    end else begin
      for (int s = 0; s < N_JOB_SLOTS; s++) begin
        pending_r[s] <= pending_r[s] +
            6'(burst_push && !drop && hdr_r.slot == SLOT_W'(s)) -
            6'(i_b_valid && bq_slot == SLOT_W'(s));
      end
    end
  end

  always_comb begin
    o_busy = '0;
    for (int s = 0; s < N_JOB_SLOTS; s++) o_busy[s] = pending_r[s] != '0;
    if (bk_r != BK_IDLE) o_busy[hdr_r.slot] = 1'b1;
    if (o_dec_valid) o_busy[o_dec_hdr.slot] = 1'b1;
  end

`ifndef SYNTHESIS
  // a rerun restarts the block at the drain, so it is the only exemption besides the kill
  a_stg_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_stg_valid && !o_stg_ready && !(i_kill_valid && i_kill_slot == i_stg_hdr.slot) && !rerun |=>
      i_stg_valid && $stable(
      i_stg
  ) && $stable(
      i_stg_hdr
  ));
  a_dec_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dec_valid && !i_dec_ready && !(i_kill_valid && i_kill_slot == o_dec_hdr.slot) |=>
      o_dec_valid && $stable(
      o_dec
  ) && $stable(
      o_dec_hdr
  ));
  // Staged beats are taken without a header filter. This holds because a kill reaches mh_rrec
  // and mh_harq in the same cycle, so a beat taken always belongs to the block in progress.
  a_header_constant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stg_fire && bk_r inside {BK_RUN, BK_DROP} |-> i_stg_hdr == hdr_r);
  a_aw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_aw_valid && !i_aw_ready |=> o_aw_valid && $stable(
      o_aw_addr
  ) && $stable(
      o_aw_len
  ));
  a_aw_whole_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      aw_fire |-> w_allowed_r + (WB_W + 1)'(awq_head.len) + 1'b1 <= wb_count_r);
  a_no_4k_cross :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_aw_valid |-> 13'(o_aw_addr[11:0]) + 13'(32 * (int'(o_aw_len) + 1)) <= 13'd4096);
  a_rerun_not_accepted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rerun |-> !stg_fire);
  a_awq_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) burst_push && !drop |-> awq_ready);
  a_b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_b_valid |-> bq_valid && i_b_id == '0);
  a_wbuf_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wb_count_r <= (WB_W + 1)'(WB_DEPTH));
  a_wq_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wb_read_q_r |-> wq_ready);
  a_w_after_aw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_w_valid |-> wlen_count != '0);
  a_bq_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_fire |-> bq_count < ($clog2(
      BQ_DEPTH + 1
  ))'(BQ_DEPTH));
  a_combined_retx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_combined_valid |-> hdr_r.harq_mode == HM_RETX && !i_fetch_failed[hdr_r.slot]);
  a_pk_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pk_count_r <= (PK_W + 1)'(PK_DEPTH));
`endif

endmodule
