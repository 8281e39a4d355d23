module mh_ctl_cpl_formal
  import mh_pkg::*;
  import mh_ctl_pkg::*;
  import mh_formal_ring_pkg::*;
#(
    parameter int N_OUT = 4,
    parameter int MAX_WRITES = 5,
    parameter int PROGRESS_BOUND = 8,
    localparam int CNT_W = $clog2(N_OUT + 1),
    localparam int PTR_W = $clog2(N_OUT)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                   i_cpl_valid,
    input cpl_t                   i_cpl,
    input logic [ AXI_ADDR_W-1:0] i_cpl_base,
    input logic [RING_SIZE_W-1:0] i_cpl_size,
    input logic [ RING_IDX_W-1:0] i_cpl_cons,
    input logic                   i_resume,
    input logic                   i_aw_ready,
    input logic                   i_w_ready,
    input logic                   i_b_valid,
    input logic [            1:0] i_b_resp
);

  logic o_cpl_ready;
  logic [RING_IDX_W-1:0] o_cpl_prod;
  logic o_aw_valid;
  logic [AXI_ADDR_W-1:0] o_aw_addr;
  logic o_w_valid;
  logic [AXI_DATA_W-1:0] o_w_data;
  logic o_written;

  /* verilator lint_off UNUSEDSIGNAL */
  // constant burst fields and event outputs outside the ring properties
  logic o_halted;
  logic [7:0] o_aw_len;
  logic [REQ_ID_W-1:0] o_aw_id;
  logic [AXI_STRB_W-1:0] o_w_strb;
  logic o_w_last;
  status_e o_written_status;
  logic o_halt_event;
  /* verilator lint_on UNUSEDSIGNAL */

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
      .i_cpl_size(i_cpl_size),
      .i_cpl_cons(i_cpl_cons),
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

  // ring arithmetic written from the specification
  logic [RING_IDX_W-1:0] wrap_mask;
  logic [  RING_IDX_W:0] entries;

  assign wrap_mask = RING_IDX_W'((32'd2 << i_cpl_size) - 32'd1);
  assign entries   = (RING_IDX_W + 1)'(32'd1 << i_cpl_size);

  // each completion carries its ring position in the descriptor index field
  logic take;
  logic aw_hs;
  logic w_hs;
  /* verilator lint_off UNUSEDSIGNAL */
  // only the descriptor index of a written completion is checked
  cpl_t w_cpl;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [RING_IDX_W-1:0] w_tag;
  logic [RING_IDX_W-1:0] in_idx_r;

  assign take  = i_cpl_valid && o_cpl_ready;
  assign aw_hs = o_aw_valid && i_aw_ready;
  assign w_hs  = o_w_valid && i_w_ready;
  assign w_cpl = cpl_t'(o_w_data[$bits(cpl_t)-1:0]);
  assign w_tag = w_cpl.desc_index[RING_IDX_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) in_idx_r <= '0;
    else if (take) in_idx_r <= (in_idx_r + 1'b1) & wrap_mask;
  end

  // addresses of writes issued and awaiting data, tags of writes awaiting a response
  logic [AXI_ADDR_W-1:0] aw_queue_r[N_OUT];
  logic [PTR_W-1:0] aw_rd_r;
  logic [PTR_W-1:0] aw_wr_r;
  logic [CNT_W-1:0] aw_count_r;
  logic [RING_IDX_W-1:0] b_queue_r[N_OUT];
  logic [PTR_W-1:0] b_rd_r;
  logic [PTR_W-1:0] b_wr_r;
  logic [CNT_W-1:0] b_count_r;
  logic [RING_IDX_W-1:0] b_tag;

  assign b_tag = b_queue_r[b_rd_r];

  always_ff @(posedge i_clk) begin
    if (aw_hs) aw_queue_r[aw_wr_r] <= o_aw_addr;
    if (w_hs) b_queue_r[b_wr_r] <= w_tag;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_rd_r <= '0;
      aw_wr_r <= '0;
      aw_count_r <= '0;
      b_rd_r <= '0;
      b_wr_r <= '0;
      b_count_r <= '0;
    end else begin
      if (aw_hs) aw_wr_r <= aw_wr_r + 1'b1;
      if (w_hs) aw_rd_r <= aw_rd_r + 1'b1;
      aw_count_r <= aw_count_r + CNT_W'(aw_hs) - CNT_W'(w_hs);
      if (w_hs) b_wr_r <= b_wr_r + 1'b1;
      if (i_b_valid) b_rd_r <= b_rd_r + 1'b1;
      b_count_r <= b_count_r + CNT_W'(w_hs) - CNT_W'(i_b_valid);
    end
  end

  // ring memory as the host sees it: the tag of the last write answered OKAY per entry
  localparam int MAX_ENTRIES = 4;

  logic [RING_IDX_W-1:0] ring_tag_r[MAX_ENTRIES];
  logic [MAX_ENTRIES-1:0] ring_set_r;
  logic [1:0] prod_entry;

  assign prod_entry = 2'(o_cpl_prod % RING_IDX_W'(entries));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_set_r <= '0;
    end else if (i_b_valid && i_b_resp == RESP_OKAY) begin
      ring_set_r[2'(b_tag%RING_IDX_W'(entries))] <= 1'b1;
      ring_tag_r[2'(b_tag%RING_IDX_W'(entries))] <= b_tag;
    end
  end

  // completions taken and not yet published, counted without wrap
  logic [CNT_W:0] pending_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) pending_r <= '0;
    else pending_r <= pending_r + (CNT_W + 1)'(take) - (CNT_W + 1)'(o_written);
  end

  // invariants that tie the references to the writer, for induction
  localparam logic [2:0] ENTRY_FREE = 3'd0;
  localparam logic [2:0] ENTRY_ISSUED = 3'd2;
  localparam logic [2:0] ENTRY_OKAY = 3'd3;

  logic h_alloc;
  logic h_entries;
  logic [N_OUT-1:0] queued;
  logic h_queues;

  always_comb begin
    h_alloc = dut.alloc_idx_r == in_idx_r && dut.prod_r == o_cpl_prod &&
        (in_idx_r & ~wrap_mask) == '0 && (o_cpl_prod & ~wrap_mask) == '0 &&
        dut.alloc_r == PTR_W'(dut.head_r + PTR_W'(pending_r)) &&
        dut.u_w_order.rd_ptr_r == aw_rd_r && dut.u_w_order.wr_ptr_r == aw_wr_r &&
        dut.u_w_order.count_r == aw_count_r && dut.u_b_order.rd_ptr_r == b_rd_r &&
        dut.u_b_order.wr_ptr_r == b_wr_r && dut.u_b_order.count_r == b_count_r &&
        aw_wr_r == PTR_W'(aw_rd_r + PTR_W'(aw_count_r)) &&
        b_wr_r == PTR_W'(b_rd_r + PTR_W'(b_count_r)) &&
        32'(aw_count_r) + 32'(b_count_r) + 32'(dut.aw_valid_r) <= N_OUT &&
        (!dut.aw_valid_r || (dut.state_r[dut.aw_entry_r] == ENTRY_ISSUED &&
                             dut.aw_addr_r == dut.addr_r[dut.aw_entry_r]));
    h_entries = 1'b1;
    for (int k = 0; k < N_OUT; k++) begin
      if (dut.state_r[k] > 3'd4) h_entries = 1'b0;
    end
    for (int k = 0; k < N_OUT; k++) begin
      logic [PTR_W-1:0] e;
      logic [RING_IDX_W-1:0] idx;
      e   = PTR_W'(dut.head_r + PTR_W'(k));
      idx = (o_cpl_prod + RING_IDX_W'(k)) & wrap_mask;
      if (k < 32'(pending_r)) begin
        if (dut.state_r[e] == ENTRY_FREE ||
            dut.data_r[e].desc_index != 16'(idx) ||
            dut.addr_r[e] != entry_addr(
                i_cpl_base, idx, i_cpl_size
            ))
          h_entries = 1'b0;
        if ((dut.state_r[e] == ENTRY_ISSUED || dut.state_r[e] == ENTRY_OKAY) && 32'(distance(
                idx, i_cpl_cons, wrap_mask
            )) >= 32'(entries))
          h_entries = 1'b0;
        if (dut.state_r[e] == ENTRY_OKAY &&
            !(ring_set_r[2'(idx%RING_IDX_W'(entries))] &&
              ring_tag_r[2'(idx%RING_IDX_W'(entries))] == idx))
          h_entries = 1'b0;
      end else if (dut.state_r[e] != ENTRY_FREE) begin
        h_entries = 1'b0;
      end
    end
    h_queues = 1'b1;
    queued   = '0;
    if (dut.aw_valid_r) queued[dut.aw_entry_r] = 1'b1;
    for (int i = 0; i < N_OUT; i++) begin
      logic [PTR_W-1:0] w_offset;
      logic [PTR_W-1:0] b_offset;
      w_offset = PTR_W'(i) - aw_rd_r;
      b_offset = PTR_W'(i) - b_rd_r;
      if (CNT_W'(w_offset) < aw_count_r) begin
        if (queued[dut.u_w_order.mem_r[i]] || aw_queue_r[i] != dut.addr_r[dut.u_w_order.mem_r[i]])
          h_queues = 1'b0;
        queued[dut.u_w_order.mem_r[i]] = 1'b1;
      end
      if (CNT_W'(b_offset) < b_count_r) begin
        if (queued[dut.u_b_order.mem_r[i]] || b_queue_r[i] != ((o_cpl_prod + RING_IDX_W'(
                PTR_W'(dut.u_b_order.mem_r[i] - dut.head_r))) & wrap_mask))
          h_queues = 1'b0;
        queued[dut.u_b_order.mem_r[i]] = 1'b1;
      end
    end
    for (int e = 0; e < N_OUT; e++) begin
      if (queued[e] != (dut.state_r[e] == ENTRY_ISSUED)) h_queues = 1'b0;
    end
  end

`ifdef FORMAL
`ifndef RING_N
  `define RING_N 2
`endif

  // reset in the first cycle
  logic started_r = 1'b0;
  logic past_valid_r;
  logic [AXI_ADDR_W-1:0] base_r;
  logic [RING_SIZE_W-1:0] size_r;
  logic [RING_IDX_W-1:0] cons_r;
  logic [RING_IDX_W-1:0] prod_r;
  logic cpl_wait_r;
  cpl_t cpl_r;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    past_valid_r <= i_rst_n;
    base_r <= i_cpl_base;
    size_r <= i_cpl_size;
    cons_r <= i_cpl_cons;
    prod_r <= o_cpl_prod;
    cpl_wait_r <= i_cpl_valid && !o_cpl_ready;
    cpl_r <= i_cpl;
  end

  // small fixed ring; the host frees only published entries; a completion is
  // held until taken; a response answers a write whose data was sent
  always_comb begin
    if (!started_r) assume (!i_rst_n);
    assume (i_cpl_size == RING_SIZE_W'(`RING_N));
    assume (i_cpl_base[4:0] == '0);
    assume ((i_cpl_cons & ~wrap_mask) == '0);
    if (started_r) assume (i_cpl_base == base_r && i_cpl_size == size_r);
    if (!i_rst_n || !past_valid_r) assume (i_cpl_cons == '0);
    if (started_r && past_valid_r && i_rst_n) begin
      assume (distance(i_cpl_cons, cons_r, wrap_mask) <= distance(prod_r, cons_r, wrap_mask));
      if (cpl_wait_r) assume (i_cpl_valid && i_cpl == cpl_r);
    end
    if (i_cpl_valid) assume (i_cpl.desc_index == 16'(in_idx_r));
    if (i_b_valid) assume (b_count_r != '0);
  end

`ifdef PROGRESS
  // responsive bus and host: every write is answered OKAY in the next cycle
  // and the host frees each entry as soon as it is published
  logic w_hs_r;

  always_ff @(posedge i_clk) w_hs_r <= i_rst_n && w_hs;

  always_comb begin
    assume (i_aw_ready && i_w_ready);
    assume (i_b_valid == w_hs_r && i_b_resp == RESP_OKAY);
    if (started_r && past_valid_r && i_rst_n) assume (i_cpl_cons == prod_r);
  end

  // with every write answered OKAY the writer never halts or retries
  logic h_responsive;

  always_comb begin
    h_responsive = !dut.halted_r && b_count_r == CNT_W'(w_hs_r) && aw_count_r <= CNT_W'(1);
    for (int e = 0; e < N_OUT; e++) begin
      if (dut.state_r[e] == 3'd4 || dut.retried_r[e]) h_responsive = 1'b0;
    end
  end
`endif

  // cycles since the oldest taken completion was last published
  localparam int AGE_W = $clog2(PROGRESS_BOUND + 1);

  logic [AGE_W-1:0] age_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || o_written || pending_r == '0) age_r <= '0;
    else if (age_r != AGE_W'(PROGRESS_BOUND)) age_r <= age_r + 1'b1;
  end

  // properties in one-expression form
  logic p_w_entry;
  logic p_w_room;
  logic p_publish;
  logic p_never_full;
  logic p_taken_bound;
  logic p_progress;

  assign p_w_entry = !w_hs || (aw_count_r != '0 && aw_queue_r[aw_rd_r] == entry_addr(
      i_cpl_base, w_tag, i_cpl_size
  ));
  assign p_w_room = !w_hs || (32'(distance(
      w_tag, o_cpl_prod, wrap_mask
  )) < 32'(pending_r) && 32'(distance(
      w_tag, i_cpl_cons, wrap_mask
  )) < 32'(entries));
  assign p_publish = !o_written || (ring_set_r[prod_entry] && ring_tag_r[prod_entry] == o_cpl_prod);
  assign p_never_full = 32'(distance(o_cpl_prod, i_cpl_cons, wrap_mask)) <= 32'(entries);
  assign p_taken_bound = 32'(pending_r) <= N_OUT &&
      in_idx_r == ((o_cpl_prod + RING_IDX_W'(pending_r)) & wrap_mask);
  assign p_progress = age_r < AGE_W'(PROGRESS_BOUND);

  always_comb begin
    if (started_r && i_rst_n) begin
`ifdef PROGRESS
      assert (p_progress);
      assert (h_responsive);
`endif
      assert (p_w_entry);
      assert (p_w_room);
      assert (p_publish);
      assert (p_never_full);
      assert (p_taken_bound);
`ifndef NO_HELPERS
      assert (h_alloc);
      assert (h_entries);
      assert (h_queues);
`endif
    end
  end

  // reachability
  always_comb begin
    if (started_r && i_rst_n) begin
      cover (o_written && o_cpl_prod == RING_IDX_W'(7) && i_cpl_size == RING_SIZE_W'(2));
      cover (o_written && dut.retried_r[dut.head_r]);
      cover (32'(pending_r) == N_OUT);
    end
  end
`else
  a_w_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      w_hs |-> aw_count_r != '0 && aw_queue_r[aw_rd_r] == entry_addr(
      i_cpl_base, w_tag, i_cpl_size
  ));
  a_w_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_hs |-> 32'(distance(
      w_tag, o_cpl_prod, wrap_mask
  )) < 32'(pending_r) && 32'(distance(
      w_tag, i_cpl_cons, wrap_mask
  )) < 32'(entries));
  a_publish :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_written |-> ring_set_r[prod_entry] && ring_tag_r[prod_entry] == o_cpl_prod);
  a_never_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(distance(
      o_cpl_prod, i_cpl_cons, wrap_mask
  )) <= 32'(entries));
  a_taken_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(pending_r) <= N_OUT && in_idx_r == ((o_cpl_prod + RING_IDX_W'(pending_r)) & wrap_mask));
`ifdef PROGRESS
  a_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pending_r != '0 |-> ##[0:PROGRESS_BOUND-1] o_written);
`endif  a_helpers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) h_alloc && h_entries && h_queues);
  m_ring_fixed :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) $stable(
      i_cpl_base
  ) && $stable(
      i_cpl_size
  ) && i_cpl_base[4:0] == '0);
  m_cons :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) ##1 distance(
      i_cpl_cons, $past(i_cpl_cons), wrap_mask
  ) <= distance(
      $past(o_cpl_prod), $past(i_cpl_cons), wrap_mask
  ));
  m_cpl_hold :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cpl_valid && !o_cpl_ready |=> i_cpl_valid && $stable(
      i_cpl
  ));
  m_tag :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cpl_valid |-> i_cpl.desc_index == 16'(in_idx_r));
  m_b_expected :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_b_valid |-> b_count_r != '0);
`endif

endmodule
