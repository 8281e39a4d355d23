module mh_rrec_order_formal
  import mh_pkg::*;
  import mh_rrec_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                                i_be_job_valid,
    input be_job_t                             i_be_job,
    input logic                                i_llr_valid,
    input llr_grp_t                            i_llr,
    input logic     [N_COLS-1:0][   COL_W-1:0] i_colperm,
    input logic     [  N_RV-1:0][RV_COL_W-1:0] i_rv_col,
    input logic                                i_stg_ready,
    input logic                                i_stg_rerun,
    input logic                                i_seg_valid,
    input logic     [  TB_W-1:0]               i_seg_tb_size,
    input mod_e                                i_seg_modulation,
    input logic     [  RB_W-1:0]               i_seg_num_rb,
    input logic                                i_parity_inject,
    input logic                                i_parity_clear,
    input logic                                i_kill_valid,
    input logic     [SLOT_W-1:0]               i_kill_slot
);

  /* verilator lint_off UNUSEDSIGNAL */
  // only the drain order and the job queue are under proof
  logic                           o_be_job_ready;
  logic                           o_llr_ready;
  logic                           o_stg_valid;
  cb_hdr_t                        o_stg_hdr;
  stage_beat_t                    o_stg;
  logic                           o_init_done;
  logic                           o_seg_ready;
  logic                           o_seg_rsp_valid;
  logic                           o_seg_legal;
  seg_t                           o_seg;
  logic                           o_parity_injected;
  logic                           o_parity_err_valid;
  logic        [      SLOT_W-1:0] o_parity_err_slot;
  logic        [ N_JOB_SLOTS-1:0] o_busy;
  logic        [STAGE_SLOT_W-1:0] o_stage_used;
  logic                           o_conflict;
  /* verilator lint_on UNUSEDSIGNAL */

  mh_rrec dut (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_be_job_valid    (i_be_job_valid),
      .o_be_job_ready    (o_be_job_ready),
      .i_be_job          (i_be_job),
      .i_llr_valid       (i_llr_valid),
      .o_llr_ready       (o_llr_ready),
      .i_llr             (i_llr),
      .i_colperm         (i_colperm),
      .i_rv_col          (i_rv_col),
      .o_stg_valid       (o_stg_valid),
      .i_stg_ready       (i_stg_ready),
      .o_stg_hdr         (o_stg_hdr),
      .o_stg             (o_stg),
      .i_stg_rerun       (i_stg_rerun),
      .o_init_done       (o_init_done),
      .i_seg_valid       (i_seg_valid),
      .o_seg_ready       (o_seg_ready),
      .i_seg_tb_size     (i_seg_tb_size),
      .i_seg_modulation  (i_seg_modulation),
      .i_seg_num_rb      (i_seg_num_rb),
      .o_seg_rsp_valid   (o_seg_rsp_valid),
      .o_seg_legal       (o_seg_legal),
      .o_seg             (o_seg),
      .i_parity_inject   (i_parity_inject),
      .i_parity_clear    (i_parity_clear),
      .o_parity_injected (o_parity_injected),
      .o_parity_err_valid(o_parity_err_valid),
      .o_parity_err_slot (o_parity_err_slot),
      .i_kill_valid      (i_kill_valid),
      .i_kill_slot       (i_kill_slot),
      .o_busy            (o_busy),
      .o_stage_used      (o_stage_used),
      .o_conflict        (o_conflict)
  );

  // state codes of the staging slots, in the order of their enumeration
  localparam logic [2:0] STATE_SETTLE = 3'd2;
  localparam logic [2:0] STATE_FULL = 3'd3;
  localparam logic [2:0] STATE_DRAIN = 3'd4;
  localparam logic [2:0] STATE_CLEAR = 3'd5;

  // The drain order holds at most one block, so the removal of a killed head block from behind
  // a second one is never taken. The inputs are free apart from reset.
  logic [1:0] full_count;
  logic [1:0] drain_count;
  logic p_order_single;
  logic h_states;
  logic h_order_full;
  logic h_order_head;
  logic h_drain;
  logic h_settle;

  assign full_count = 2'(dut.ss_r[0] == STATE_FULL) + 2'(dut.ss_r[1] == STATE_FULL);
  assign drain_count = 2'(dut.ss_r[0] == STATE_DRAIN) + 2'(dut.ss_r[1] == STATE_DRAIN);

  assign p_order_single = dut.order_count_r <= 2'd1;
  assign h_states = dut.ss_r[0] <= STATE_CLEAR && dut.ss_r[1] <= STATE_CLEAR;
  assign h_order_full = dut.order_count_r == full_count;
  assign h_order_head = dut.order_count_r == '0 || dut.ss_r[dut.order_r[0]] == STATE_FULL;
  // two settling blocks that will both turn full settle in different cycles
  assign h_settle = !(dut.ss_r[0] == STATE_SETTLE && dut.ss_r[1] == STATE_SETTLE &&
                      dut.ss_settle_r[0] == dut.ss_settle_r[1] && !dut.ss_abort_r[0] &&
                      !dut.ss_abort_r[1]);
  assign h_drain = dut.drain_active == (drain_count != '0) && drain_count <= 2'd1 &&
      (!dut.drain_active || dut.ss_r[dut.drain_slot_r] == STATE_DRAIN);

  // The job queue keeps one entry per queued job, in a gap-free run from entry 0, and matches
  // the busy bitmap of queued slots, so a killed slot leaves both in the cycle after its kill.
  // The queue task assumes what mh_ctl guarantees: an offer names a slot that no unit holds
  // and never meets that slot's kill.
  localparam int DEPTH = N_JOB_SLOTS;

  logic p_queue_gap_free;
  logic p_queue_distinct;
  logic p_queue_bitmap;
  logic p_queue_killed;
  logic past_kill_valid_r = 1'b0;
  logic [SLOT_W-1:0] past_kill_slot_r;
  logic [N_JOB_SLOTS-1:0] decoded;

  always_ff @(posedge i_clk) begin
    past_kill_valid_r <= i_rst_n && i_kill_valid;
    past_kill_slot_r  <= i_kill_slot;
  end

  always_comb begin
    decoded = '0;
    p_queue_distinct = 1'b1;
    for (int i = 0; i < DEPTH; i++) begin
      if (dut.queue_valid_r[i]) decoded[dut.queue_slot_r[i]] = 1'b1;
      for (int j = i + 1; j < DEPTH; j++) begin
        if (dut.queue_valid_r[j] && dut.queue_slot_r[i] == dut.queue_slot_r[j])
          p_queue_distinct = 1'b0;
      end
    end
  end

  assign p_queue_gap_free = (dut.queue_valid_r & (dut.queue_valid_r + 1'b1)) == '0;
  assign p_queue_bitmap   = decoded == dut.queued_r;
  assign p_queue_killed   = !(past_kill_valid_r && dut.queued_r[past_kill_slot_r]);

`ifdef FORMAL
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  always_comb begin
    if (started_r && i_rst_n) begin
      assert (p_order_single);
      assert (h_states);
      assert (h_order_full);
      assert (h_order_head);
      assert (h_drain);
      assert (h_settle);
    end
  end

`ifdef QUEUE_PROOF
  always_comb begin
    if (i_be_job_valid) assume (!o_busy[i_be_job.slot]);
    if (i_be_job_valid && i_kill_valid) assume (i_kill_slot != i_be_job.slot);
  end

  always_comb begin
    if (started_r && i_rst_n) begin
      assert (p_queue_gap_free);
      assert (p_queue_distinct);
      assert (p_queue_bitmap);
      assert (p_queue_killed);
    end
  end
`endif

`else
  a_order_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p_order_single);
  a_helpers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      h_states && h_order_full && h_order_head && h_drain && h_settle);
  a_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      p_queue_gap_free && p_queue_distinct && p_queue_bitmap && p_queue_killed);
`endif

endmodule
