module mh_harq_table_formal
  import mh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                        i_acq_valid,
    input harq_acq_t                   i_acq,
    input logic                        i_rel_valid,
    input harq_rel_t                   i_rel,
    input logic      [N_JOB_SLOTS-1:0] i_fetch_error,
    input logic      [N_JOB_SLOTS-1:0] i_write_error,
    input logic                        i_mark_valid,
    input logic      [     PROC_W-1:0] i_mark_proc,
    input logic                        i_cmd_valid,
    input logic      [     PROC_W-1:0] i_cmd_proc,
    input proc_cmd_e                   i_cmd_op,

    // process watched in simulation; formal picks it inside the memory
    input logic [PROC_W-1:0] i_track_proc
);

  logic o_acq_ready;
  logic o_acq_rsp_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // mode and stored-data flag are outside ownership
  harq_acq_rsp_t o_acq_rsp;
  /* verilator lint_on UNUSEDSIGNAL */
  logic o_rel_ready;
  logic o_init_done;

  /* verilator lint_off UNUSEDSIGNAL */
  // outputs outside ownership
  logic o_cmd_done;
  proc_entry_t o_cmd_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  mh_harq_table dut (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_acq_valid(i_acq_valid),
      .o_acq_ready(o_acq_ready),
      .i_acq(i_acq),
      .o_acq_rsp_valid(o_acq_rsp_valid),
      .o_acq_rsp(o_acq_rsp),
      .i_rel_valid(i_rel_valid),
      .o_rel_ready(o_rel_ready),
      .i_rel(i_rel),
      .i_fetch_error(i_fetch_error),
      .i_write_error(i_write_error),
      .i_mark_valid(i_mark_valid),
      .i_mark_proc(i_mark_proc),
      .i_cmd_valid(i_cmd_valid),
      .i_cmd_proc(i_cmd_proc),
      .i_cmd_op(i_cmd_op),
      .o_cmd_done(o_cmd_done),
      .o_cmd_entry(o_cmd_entry),
      .o_init_done(o_init_done)
  );

  // watched process and its stored entry
  logic [PROC_W-1:0] track_proc;
  proc_entry_t track_entry;

`ifdef FORMAL
  assign track_proc  = dut.u_table.track_addr_r;
  assign track_entry = dut.u_table.track_data_r;
`else
  assign track_proc  = i_track_proc;
  assign track_entry = dut.u_table.mem_r[i_track_proc];
`endif

  // acquires and releases taken at the ports
  logic acq_take;
  logic rel_take;

  assign acq_take = i_acq_valid && o_acq_ready;
  assign rel_take = i_rel_valid && o_rel_ready;

  // the same ops two cycles later, when the answer and the write-back happen
  logic op1_valid_r;
  logic op1_acquire_r;
  logic [PROC_W-1:0] op1_proc_r;
  logic [SLOT_W-1:0] op1_slot_r;
  logic op2_valid_r;
  logic op2_acquire_r;
  logic [PROC_W-1:0] op2_proc_r;
  logic [SLOT_W-1:0] op2_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op1_valid_r <= 1'b0;
      op2_valid_r <= 1'b0;
    end else begin
      op1_valid_r <= acq_take || rel_take;
      op2_valid_r <= op1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    op1_acquire_r <= acq_take;
    op1_proc_r <= acq_take ? i_acq.harq_proc : i_rel.harq_proc;
    op1_slot_r <= acq_take ? i_acq.slot : i_rel.slot;
    op2_acquire_r <= op1_acquire_r;
    op2_proc_r <= op1_proc_r;
    op2_slot_r <= op1_slot_r;
  end

  // reference owner of the watched process, from grants and owner releases
  logic ref_owned_r;
  logic [SLOT_W-1:0] ref_owner_r;
  logic op2_here;
  logic granted;
  logic busy;
  logic owner_release;
  logic other_release;

  assign op2_here = op2_valid_r && op2_proc_r == track_proc;
  assign granted = op2_here && op2_acquire_r && o_acq_rsp.result == ACQ_GRANTED;
  assign busy = op2_here && op2_acquire_r && o_acq_rsp.result == ACQ_BUSY;
  assign owner_release = op2_here && !op2_acquire_r && ref_owned_r && ref_owner_r == op2_slot_r;
  assign other_release = op2_here && !op2_acquire_r && !(ref_owned_r && ref_owner_r == op2_slot_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_owned_r <= 1'b0;
      ref_owner_r <= '0;
    end else if (granted) begin
      ref_owned_r <= 1'b1;
      ref_owner_r <= op2_slot_r;
    end else if (owner_release) begin
      ref_owned_r <= 1'b0;
      ref_owner_r <= '0;
    end
  end

  // invariants that tie the reference to the pipeline, for induction
  localparam logic [1:0] PIPE_ACQUIRE = 2'd0;
  localparam logic [1:0] PIPE_RELEASE = 2'd1;

  logic ref_next_owned;
  logic [SLOT_W-1:0] ref_next_owner;
  logic s1_here;
  logic s2_here;
  logic h_idle_in_init;
  logic h_swept;
  logic h_stage1;
  logic h_stage2;
  logic h_read;
  logic h_write_back;

  always_comb begin
    ref_next_owned = ref_owned_r;
    ref_next_owner = ref_owner_r;
    if (granted) begin
      ref_next_owned = 1'b1;
      ref_next_owner = op2_slot_r;
    end else if (owner_release) begin
      ref_next_owned = 1'b0;
    end
  end

  assign s1_here = dut.s1_valid_r && dut.s1_op_r.proc == track_proc;
  assign s2_here = dut.s2_valid_r && dut.s2_proc_r == track_proc;
  assign h_idle_in_init = o_init_done || (!ref_owned_r && !op1_valid_r && !op2_valid_r &&
                                          !dut.s1_valid_r && !dut.s2_valid_r);
  assign h_swept = o_init_done || dut.init_addr_r <= track_proc || !track_entry.owned;
  assign h_stage1 = op1_valid_r == (dut.s1_valid_r && (dut.s1_op_r.op == PIPE_ACQUIRE ||
                                                       dut.s1_op_r.op == PIPE_RELEASE)) &&
      (!op1_valid_r || (dut.s1_op_r.proc == op1_proc_r && dut.s1_op_r.slot == op1_slot_r &&
                        (dut.s1_op_r.op == PIPE_ACQUIRE) == op1_acquire_r));
  assign h_stage2 = !op2_valid_r || (dut.s2_valid_r && dut.s2_proc_r == op2_proc_r);
  assign h_read = !s1_here || dut.ram_rdata == track_entry;
  assign h_write_back = !s2_here || (dut.s2_entry_r.owned == ref_next_owned &&
                                     (!ref_next_owned || dut.s2_entry_r.owner == ref_next_owner));

`ifdef FORMAL
  // reset in the first cycle
  logic started_r = 1'b0;
  logic past_valid_r;
  logic acq_wait_r;
  logic rel_wait_r;
  harq_acq_t acq_hold_r;
  harq_rel_t rel_hold_r;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    past_valid_r <= i_rst_n;
    acq_wait_r <= i_acq_valid && !o_acq_ready;
    rel_wait_r <= i_rel_valid && !o_rel_ready;
    acq_hold_r <= i_acq;
    rel_hold_r <= i_rel;
  end

  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (started_r && past_valid_r && i_rst_n) begin
      if (acq_wait_r) assume (i_acq_valid && i_acq == acq_hold_r);
      if (rel_wait_r) assume (i_rel_valid && i_rel == rel_hold_r);
    end
  end

  // properties in one-expression form
  logic p_answer_aligned;
  logic p_grant_unowned;
  logic p_busy_owned;
  logic p_single_owner;
  logic p_release_kept;

  assign p_answer_aligned = o_acq_rsp_valid == (op2_valid_r && op2_acquire_r) &&
      (!o_acq_rsp_valid || o_acq_rsp.slot == op2_slot_r);
  assign p_grant_unowned = !(granted && ref_owned_r);
  assign p_busy_owned = !(busy && !ref_owned_r);
  assign p_single_owner = !o_init_done || (track_entry.owned == ref_owned_r &&
                                           (!ref_owned_r || track_entry.owner == ref_owner_r));
  assign p_release_kept = !other_release || (dut.ram_we && dut.ram_addr == track_proc &&
                                             dut.ram_wdata == track_entry);

  always_comb begin
    if (started_r && i_rst_n) begin
      assert (p_answer_aligned);
      assert (p_grant_unowned);
      assert (p_busy_owned);
      assert (p_single_owner);
      assert (p_release_kept);
      assert (h_idle_in_init);
      assert (h_swept);
      assert (h_stage1);
      assert (h_stage2);
      assert (h_read);
      assert (h_write_back);
    end
  end

  // reachability
  always_comb begin
    if (started_r && i_rst_n) begin
      cover (granted);
      cover (busy);
      cover (owner_release);
      cover (other_release && ref_owned_r);
    end
  end
`else
  a_answer_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_acq_rsp_valid == (op2_valid_r && op2_acquire_r) &&
      (!o_acq_rsp_valid || o_acq_rsp.slot == op2_slot_r));
  a_grant_unowned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) granted |-> !ref_owned_r);
  a_busy_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy |-> ref_owned_r);
  a_single_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_init_done |-> track_entry.owned == ref_owned_r &&
      (!ref_owned_r || track_entry.owner == ref_owner_r));
  a_release_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      other_release |-> dut.ram_we && dut.ram_addr == track_proc && dut.ram_wdata == track_entry);
  a_helpers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      h_idle_in_init && h_swept && h_stage1 && h_stage2 && h_read && h_write_back);
  m_acq_hold :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      i_acq_valid && !o_acq_ready |=> i_acq_valid && $stable(
      i_acq
  ));
  m_rel_hold :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rel_valid && !o_rel_ready |=> i_rel_valid && $stable(
      i_rel
  ));
  m_track_fixed :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) $stable(i_track_proc));
`endif

endmodule
