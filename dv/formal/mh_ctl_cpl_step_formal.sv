module mh_ctl_cpl_step_formal
  import mh_pkg::*;
  import mh_ctl_pkg::*;
#(
    parameter int N_OUT = 4,
    parameter int MAX_WRITES = 5,
    parameter int CPL_SIZE = 1,
    parameter int WRITE_STEP = 8,
    localparam int CNT_W = $clog2(N_OUT + 1),
    localparam int IDX_W = CPL_SIZE + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                  i_cpl_valid,
    input cpl_t                  i_cpl,
    input logic [AXI_ADDR_W-1:0] i_cpl_base,
    input logic [     IDX_W-1:0] i_consume,
    input logic                  i_resume,
    input logic                  i_aw_ready,
    input logic                  i_w_ready,
    input logic                  i_b_valid,
    input logic [           1:0] i_b_resp
);

  logic o_cpl_ready;
  logic o_halted;
  logic o_aw_valid;
  logic o_w_valid;
  logic o_written;

  /* verilator lint_off UNUSEDSIGNAL */
  // index bits above the wrap bit stay zero
  logic [RING_IDX_W-1:0] o_cpl_prod;
  // addresses, data and burst fields never steer the writer
  logic [AXI_ADDR_W-1:0] o_aw_addr;
  logic [7:0] o_aw_len;
  logic [REQ_ID_W-1:0] o_aw_id;
  logic [AXI_DATA_W-1:0] o_w_data;
  logic [AXI_STRB_W-1:0] o_w_strb;
  logic o_w_last;
  status_e o_written_status;
  logic o_halt_event;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [RING_SIZE_W-1:0] cpl_size;
  logic [RING_IDX_W-1:0] cpl_cons_r;

  assign cpl_size = RING_SIZE_W'(CPL_SIZE);

  mh_ctl_cpl #(
      .N_OUT(N_OUT),
      .MAX_WRITES(MAX_WRITES)
  ) dut (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_cpl_valid(i_cpl_valid),
      .o_cpl_ready(o_cpl_ready),
      .i_cpl(i_cpl),
      .i_cpl_base(i_cpl_base),
      .i_cpl_size(cpl_size),
      .i_cpl_cons(cpl_cons_r),
      .o_cpl_prod(o_cpl_prod),
      .i_resume(i_resume),
      .o_halted(o_halted),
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
      .o_written(o_written),
      .o_written_status(o_written_status),
      .o_halt_event(o_halt_event)
  );

  // host consumer: frees any number of published entries per cycle
  logic [IDX_W-1:0] cons_r;
  logic [IDX_W-1:0] prod;
  logic [IDX_W-1:0] published;
  logic [  IDX_W:0] entries;

  assign prod = IDX_W'(o_cpl_prod);
  assign published = prod - cons_r;
  assign entries = (IDX_W + 1)'(1) << CPL_SIZE;
  assign cpl_cons_r = RING_IDX_W'(cons_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cons_r <= '0;
    else cons_r <= cons_r + i_consume;
  end

  // writes whose data was sent and whose response has not arrived
  logic w_hs;
  logic [CNT_W-1:0] unanswered_r;

  assign w_hs = o_w_valid && i_w_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) unanswered_r <= '0;
    else unanswered_r <= unanswered_r + CNT_W'(w_hs) - CNT_W'(i_b_valid);
  end

  // completions taken and not yet published
  logic take;
  logic [CNT_W-1:0] pending_r;

  assign take = i_cpl_valid && o_cpl_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) pending_r <= '0;
    else pending_r <= pending_r + CNT_W'(take) - CNT_W'(o_written);
  end

  // counted cycles since the last publish or error response while a completion is offered or
  // held; bus waits, a full ring and a halt are not counted
  logic step_held;
  logic step_event;
  logic step_wait;
  logic [3:0] step_age_r;

  assign step_held = i_cpl_valid || (pending_r != '0);
  assign step_event = o_written || (i_b_valid && (i_b_resp != RESP_OKAY));
  assign step_wait = (o_aw_valid && !i_aw_ready) || (o_w_valid && !i_w_ready)
      || ((unanswered_r != '0) && !i_b_valid) || o_halted || ((IDX_W + 1)'(published) == entries);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !step_held || step_event) step_age_r <= '0;
    else if (!step_wait && (step_age_r != '1)) step_age_r <= step_age_r + 1'b1;
  end

  logic p_write_step;

  assign p_write_step = 32'(step_age_r) <= WRITE_STEP;

  // helper invariants for induction
  localparam int PTR_W = $clog2(N_OUT);
  localparam logic [2:0] ENTRY_FREE = 3'd0;
  localparam logic [2:0] ENTRY_WAIT = 3'd1;
  localparam logic [2:0] ENTRY_ISSUED = 3'd2;
  localparam logic [2:0] ENTRY_OKAY = 3'd3;
  localparam logic [2:0] ENTRY_FAILED = 3'd4;

  logic [PTR_W-1:0] w_first;
  logic [PTR_W-1:0] b_first;
  logic [CNT_W-1:0] w_count;
  logic [CNT_W-1:0] b_count;
  logic [2:0] head_state;

  assign w_first = dut.u_w_order.rd_ptr_r;
  assign b_first = dut.u_b_order.rd_ptr_r;
  assign w_count = dut.u_w_order.count_r;
  assign b_count = dut.u_b_order.count_r;
  assign head_state = dut.state_r[dut.head_r];

  // held entries sit in one block from the head, an issued or answered entry keeps its room, each
  // issued entry sits in exactly one of the address register, the W order and the B order, and
  // only a halted writer holds a failed entry
  logic h_held;
  logic h_issued;
  logic [N_OUT-1:0] listed;
  logic [N_OUT-1:0] listed_twice;

  always_comb begin
    h_held = dut.alloc_r == PTR_W'(dut.head_r + PTR_W'(pending_r)) && 32'(pending_r) <= N_OUT
        && 32'(published) <= 32'(entries);
    for (int e = 0; e < N_OUT; e++) begin
      logic [PTR_W-1:0] behind;
      behind = PTR_W'(e) - dut.head_r;
      if ((dut.state_r[e] != ENTRY_FREE) != (32'(behind) < 32'(pending_r))) h_held = 1'b0;
      if ((dut.state_r[e] == ENTRY_ISSUED || dut.state_r[e] == ENTRY_OKAY)
          && (32'(published) + 32'(behind) >= 32'(entries)))
        h_held = 1'b0;
      if (32'(dut.state_r[e]) > 32'(ENTRY_FAILED)) h_held = 1'b0;
      if ((dut.state_r[e] == ENTRY_FAILED) && !dut.halted_r) h_held = 1'b0;
    end

    h_issued = dut.u_w_order.wr_ptr_r == PTR_W'(w_first + PTR_W'(w_count))
        && dut.u_b_order.wr_ptr_r == PTR_W'(b_first + PTR_W'(b_count))
        && 32'(w_count) <= N_OUT && 32'(b_count) <= N_OUT && unanswered_r == b_count;
    listed = '0;
    listed_twice = '0;
    if (dut.aw_valid_r) listed[dut.aw_entry_r] = 1'b1;
    for (int i = 0; i < N_OUT; i++) begin
      logic [PTR_W-1:0] w_slot;
      logic [PTR_W-1:0] b_slot;
      w_slot = w_first + PTR_W'(i);
      b_slot = b_first + PTR_W'(i);
      if (32'(i) < 32'(w_count)) begin
        if (listed[dut.u_w_order.mem_r[w_slot]]) listed_twice[dut.u_w_order.mem_r[w_slot]] = 1'b1;
        listed[dut.u_w_order.mem_r[w_slot]] = 1'b1;
      end
      if (32'(i) < 32'(b_count)) begin
        if (listed[dut.u_b_order.mem_r[b_slot]]) listed_twice[dut.u_b_order.mem_r[b_slot]] = 1'b1;
        listed[dut.u_b_order.mem_r[b_slot]] = 1'b1;
      end
    end
    if (listed_twice != '0) h_issued = 1'b0;
    for (int e = 0; e < N_OUT; e++) begin
      if (listed[e] != (dut.state_r[e] == ENTRY_ISSUED)) h_issued = 1'b0;
    end
  end

  // counted cycles left until the head entry is published: the writes ahead of it in issue
  // order leave one per counted cycle, and each stage (issue, address, data, response) takes one
  function automatic logic [3:0] max4(input logic [3:0] a, input logic [3:0] b);
    return (a > b) ? a : b;
  endfunction

  logic [CNT_W:0] head_place;
  logic [3:0] head_left;
  logic h_step;

  always_comb begin
    head_place = (CNT_W + 1)'(b_count) + (CNT_W + 1)'(w_count) + (CNT_W + 1)'(dut.aw_valid_r);
    if (dut.aw_valid_r && dut.aw_entry_r == dut.head_r)
      head_place = (CNT_W + 1)'(b_count) + (CNT_W + 1)'(w_count);
    for (int i = N_OUT - 1; i >= 0; i--) begin
      if ((32'(i) < 32'(w_count)) && (dut.u_w_order.mem_r[w_first+PTR_W'(i)] == dut.head_r))
        head_place = (CNT_W + 1)'(b_count) + (CNT_W + 1)'(i);
    end
    for (int i = N_OUT - 1; i >= 0; i--) begin
      if ((32'(i) < 32'(b_count)) && (dut.u_b_order.mem_r[b_first+PTR_W'(i)] == dut.head_r))
        head_place = (CNT_W + 1)'(i);
    end

    head_left = '0;
    if (pending_r == '0) begin
      head_left = 4'd5;
    end else if (head_state != ENTRY_OKAY) begin
      if (head_state == ENTRY_WAIT || head_state == ENTRY_FAILED) head_left = 4'd4;
      if (b_count != '0) head_left = max4(head_left, 4'd1 + 4'(head_place));
      if ((w_count != '0) && (head_place >= (CNT_W + 1)'(b_count)))
        head_left = max4(head_left, 4'd2 + 4'(head_place) - 4'(b_count));
      if (dut.aw_valid_r && (head_place >= (CNT_W + 1)'(b_count) + (CNT_W + 1)'(w_count)))
        head_left = max4(head_left, 4'd3 + 4'(head_place) - 4'(b_count) - 4'(w_count));
    end

    h_step = 32'(step_age_r) + 32'(head_left) <= WRITE_STEP;
  end

`ifdef FORMAL
  // reset in the first cycle
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  // the host frees only published entries; a response answers a write whose data was sent
  always_comb begin
    if (!started_r) assume (!i_rst_n);
    assume (i_consume <= published);
    if (i_b_valid) assume (unanswered_r != '0);
  end

  always_comb begin
    if (started_r && i_rst_n) begin
      assert (p_write_step);
`ifndef NO_HELPERS
      assert (h_held);
      assert (h_issued);
      assert (h_step);
`endif
    end
  end

  // a halt seen since reset, for the cover of a publish after RESUME
  logic halt_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) halt_seen_r <= 1'b0;
    else if (o_halted) halt_seen_r <= 1'b1;
  end

  // reachability
  always_comb begin
    if (started_r && i_rst_n) begin
      cover (o_written && prod == '1);
      cover (o_written && dut.retried_r[dut.head_r]);
      cover (o_written && halt_seen_r && !o_halted);
      cover (32'(pending_r) == N_OUT);
      cover (step_held && (32'(published) == 32'(entries)));
      // the longest step
      cover (step_event && (step_age_r == 4'd5));
    end
  end
`else
  m_consume :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_consume <= published);
  m_b_expected :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_b_valid |-> unanswered_r != '0);

  a_write_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p_write_step);
  a_helpers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) h_held && h_issued && h_step);
`endif

endmodule
