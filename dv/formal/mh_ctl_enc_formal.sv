module mh_ctl_enc_formal
  import mh_pkg::*;
  import mh_ctl_pkg::*;
#(
    localparam int N = N_JOB_SLOTS,
    localparam int CNT_W = SLOT_W + 1,
    localparam int TAG_W = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // an encode job admitted into the lowest free slot, with a tag in its record
    input logic             i_admit,
    input logic [TAG_W-1:0] i_admit_tag,

    // a kill requested for a slot, picked later, and a finished slot freed
    input logic              i_pend,
    input logic [SLOT_W-1:0] i_pend_slot,
    input logic              i_kill,
    input logic [SLOT_W-1:0] i_kill_slot,
    input logic              i_free,
    input logic [SLOT_W-1:0] i_free_slot,

    input logic i_rec_grant,
    input logic i_job_ready
);

  logic                              o_rec_read;
  logic     [SLOT_W-1:0]             o_rec_slot;
  logic                              o_job_valid;
  enc_job_t                          o_job;
  logic                              o_taken;
  logic     [SLOT_W-1:0]             o_taken_slot;
  logic     [     N-1:0]             o_guard;

  // reference: slots, the waiting jobs as a queue in admission order, record tags
  logic     [     N-1:0]             occ_r;
  logic     [     N-1:0]             wait_r;
  logic     [     N-1:0]             killed_r;
  logic     [     N-1:0]             pend_r;
  logic     [     N-1:0]             live;
  logic     [     N-1:0][     N-1:0] older_r;
  logic     [     N-1:0][SLOT_W-1:0] queue_r;
  logic     [ CNT_W-1:0]             queue_count_r;
  logic     [     N-1:0][SLOT_W-1:0] queue_nxt;
  logic     [ CNT_W-1:0]             queue_count_nxt;
  logic     [     N-1:0][ TAG_W-1:0] tag_r;
  logic     [     N-1:0]             waiting;
  logic                              admit;
  logic     [SLOT_W-1:0]             admit_slot;
  job_rec_t                          rec_r;

  // as mh_ctl offers them: a slot with a kill requested is no longer waiting
  assign live = occ_r & wait_r & ~killed_r;
  assign waiting = live & ~pend_r;
  assign admit = i_admit && !(&occ_r);
  assign admit_slot = first_one(~occ_r);

  mh_ctl_enc dut (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_waiting(waiting),
      .i_older(older_r),
      .i_kill_valid(i_kill),
      .i_kill_slot(i_kill_slot),
      .o_rec_read(o_rec_read),
      .o_rec_slot(o_rec_slot),
      .i_rec_grant(i_rec_grant),
      .i_rec(rec_r),
      .o_job_valid(o_job_valid),
      .i_job_ready(i_job_ready),
      .o_job(o_job),
      .o_taken(o_taken),
      .o_taken_slot(o_taken_slot),
      .o_guard(o_guard)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      occ_r <= '0;
      wait_r <= '0;
      killed_r <= '0;
      pend_r <= '0;
      older_r <= '0;
      tag_r <= '0;
    end else begin
      if (i_pend) pend_r[i_pend_slot] <= 1'b1;
      if (i_kill) begin
        killed_r[i_kill_slot] <= 1'b1;
        pend_r[i_kill_slot]   <= 1'b0;
      end
      if (o_taken) wait_r[o_taken_slot] <= 1'b0;
      if (i_free) occ_r[i_free_slot] <= 1'b0;
      if (admit) begin
        occ_r[admit_slot] <= 1'b1;
        wait_r[admit_slot] <= 1'b1;
        killed_r[admit_slot] <= 1'b0;
        pend_r[admit_slot] <= 1'b0;
        tag_r[admit_slot] <= i_admit_tag;
        older_r[admit_slot] <= occ_r;
        for (int j = 0; j < N; j++) older_r[j][admit_slot] <= 1'b0;
      end
    end
  end

  // live jobs leave the queue when taken or killed, admitted ones join at its tail
  always_comb begin
    queue_nxt = queue_r;
    queue_count_nxt = '0;
    for (int i = 0; i < N; i++) begin
      if ((CNT_W'(i) < queue_count_r) && !(i_kill && (i_kill_slot == queue_r[i]))
          && !(o_taken && (o_taken_slot == queue_r[i]))) begin
        queue_nxt[queue_count_nxt[SLOT_W-1:0]] = queue_r[i];
        queue_count_nxt = queue_count_nxt + 1'b1;
      end
    end
    if (admit) begin
      queue_nxt[queue_count_nxt[SLOT_W-1:0]] = admit_slot;
      queue_count_nxt = queue_count_nxt + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_r <= '0;
      queue_count_r <= '0;
    end else begin
      queue_r <= queue_nxt;
      queue_count_r <= queue_count_nxt;
    end
  end

  // the job record memory answers one cycle after the read with the slot's tag
  always_ff @(posedge i_clk) begin
    if (o_rec_read && i_rec_grant) begin
      rec_r <= '0;
      rec_r.encode <= 1'b1;
      rec_r.job.tb_size <= TB_W'(tag_r[o_rec_slot]);
    end
  end

  logic p_taken_waiting;
  logic p_taken_oldest;
  logic p_taken_record;
  logic p_offer_live;
  logic h_waiting_window;
  logic h_slot;

  assign p_taken_waiting = !o_taken || live[o_taken_slot];
  assign p_taken_record = !o_taken || (o_job.tb_size == TB_W'(tag_r[o_taken_slot]) && o_job.slot
      == o_taken_slot);
  assign p_offer_live = !o_job_valid || live[o_job.slot];

  // every job admitted before the one taken has a kill requested
  always_comb begin
    logic found;
    found = 1'b0;
    p_taken_oldest = 1'b1;
    for (int i = 0; i < N; i++) begin
      if (CNT_W'(i) < queue_count_r) begin
        if (queue_r[i] == o_taken_slot) found = 1'b1;
        else if (!found && !pend_r[queue_r[i]]) p_taken_oldest = 1'b0;
      end
    end
    if (o_taken && !found) p_taken_oldest = 1'b0;
    if (!o_taken) p_taken_oldest = 1'b1;
  end

  // the queue holds exactly the live jobs, and the age matrix agrees with its order
  always_comb begin
    logic [N-1:0] listed;
    h_waiting_window = 1'b1;
    listed = '0;
    if (32'(queue_count_r) > N) h_waiting_window = 1'b0;
    for (int i = 0; i < N; i++) begin
      if (CNT_W'(i) < queue_count_r) begin
        if (listed[queue_r[i]]) h_waiting_window = 1'b0;
        listed[queue_r[i]] = 1'b1;
        for (int j = i + 1; j < N; j++) begin
          if ((CNT_W'(j) < queue_count_r)
              && (!older_r[queue_r[j]][queue_r[i]] || older_r[queue_r[i]][queue_r[j]]))
            h_waiting_window = 1'b0;
        end
      end
    end
    if (listed != live) h_waiting_window = 1'b0;
    for (int i = 0; i < N; i++) if (older_r[i][i]) h_waiting_window = 1'b0;
  end

  // the job in hand is live, no live job older than it lacks a kill request, and its record
  // is the slot's own
  logic h_hand;

  assign h_slot = (dut.state_r == 2'd0) || live[dut.slot_r];

  always_comb begin
    logic found;
    found  = 1'b0;
    h_hand = 1'b1;
    if (dut.state_r != 2'd0) begin
      for (int i = 0; i < N; i++) begin
        if (CNT_W'(i) < queue_count_r) begin
          if (queue_r[i] == dut.slot_r) found = 1'b1;
          else if (!found && !pend_r[queue_r[i]]) h_hand = 1'b0;
        end
      end
      if (!found) h_hand = 1'b0;
    end
    if ((dut.state_r == 2'd2) && (rec_r.job.tb_size != TB_W'(tag_r[dut.slot_r]))) h_hand = 1'b0;
    if ((dut.state_r == 2'd3) && (dut.rec_r.job.tb_size != TB_W'(tag_r[dut.slot_r]))) h_hand = 1'b0;
  end

`ifdef FORMAL
  logic started_r = 1'b0;
  logic past_valid_r = 1'b0;
  logic past_offer_r;
  logic past_kill_r;
  enc_job_t past_job_r;
  logic [2:0] stall_r;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    past_valid_r <= started_r && i_rst_n;
    past_offer_r <= o_job_valid && !i_job_ready;
    past_kill_r <= i_kill && (i_kill_slot == o_job.slot);
    past_job_r <= o_job;
  end

  // a waiting job is taken within a few cycles while the encoder and the memory are ready
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || o_taken || i_kill || (waiting == '0)) stall_r <= '0;
    else if (stall_r != 3'd7) stall_r <= stall_r + 1'b1;
  end

  // kills only of live slots, frees only of ended slots not in hand
  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (i_pend) assume (occ_r[i_pend_slot] && !killed_r[i_pend_slot] && !pend_r[i_pend_slot]);
    if (i_kill) assume (pend_r[i_kill_slot]);
    if (i_free) begin
      assume (occ_r[i_free_slot] && (killed_r[i_free_slot] || !wait_r[i_free_slot]));
      assume (!o_guard[i_free_slot] && !(o_taken && (o_taken_slot == i_free_slot)));
      assume (!(i_kill && (i_kill_slot == i_free_slot)));
    end
`ifdef PROGRESS
    assume (i_job_ready && i_rec_grant);
`endif
  end

  always_comb begin
    if (started_r && i_rst_n) begin
      assert (p_taken_waiting);
      assert (p_taken_oldest);
      assert (p_taken_record);
      assert (p_offer_live);
      assert (h_waiting_window);
      assert (h_slot);
      assert (h_hand);
      if (past_valid_r && past_offer_r && !past_kill_r) assert (o_job_valid);
      if (past_valid_r && past_offer_r && !past_kill_r) assert (o_job == past_job_r);
`ifdef PROGRESS
      assert (stall_r <= 3'd4);
`endif
    end
  end

  always_comb begin
    if (started_r && i_rst_n) begin
      cover (o_taken && (queue_count_r == CNT_W'(N)));
      cover (past_valid_r && past_offer_r && past_kill_r && !o_job_valid);
    end
  end
`else
  a_taken_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p_taken_waiting);
  a_taken_oldest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p_taken_oldest);
  a_taken_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p_taken_record);
  a_offer_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p_offer_live);
  a_offer_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_job_valid && !i_job_ready && !(i_kill && i_kill_slot == o_job.slot) |=> o_job_valid
      && $stable(
      o_job
  ));
  a_helpers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) h_waiting_window && h_slot && h_hand);
  m_pend_live :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pend |-> occ_r[i_pend_slot] && !killed_r[i_pend_slot] && !pend_r[i_pend_slot]);
  m_kill_pending :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_kill |-> pend_r[i_kill_slot]);
  m_free_ended :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      i_free |-> occ_r[i_free_slot] && (killed_r[i_free_slot] || !wait_r[i_free_slot])
      && !o_guard[i_free_slot] && !(o_taken && o_taken_slot == i_free_slot)
      && !(i_kill && i_kill_slot == i_free_slot));
`endif

endmodule
