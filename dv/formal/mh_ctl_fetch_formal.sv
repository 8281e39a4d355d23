module mh_ctl_fetch_formal
  import mh_pkg::*;
  import mh_ctl_pkg::*;
  import mh_formal_ring_pkg::*;
#(
    parameter  int DEPTH = 4,
    localparam int CNT_W = $clog2(DEPTH + 1),
    localparam int PTR_W = $clog2(DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                   i_run,
    input logic                   i_credit,
    input logic [ AXI_ADDR_W-1:0] i_desc_base,
    input logic [RING_SIZE_W-1:0] i_desc_size,
    input logic [ RING_IDX_W-1:0] i_desc_prod,
    input logic                   i_ar_ready,
    input logic                   i_r_valid,
    input logic [ AXI_DATA_W-1:0] i_r_data,
    input logic [            1:0] i_r_resp,
    input logic                   i_desc_ready
);

  logic [RING_IDX_W-1:0] o_desc_cons;
  logic o_ar_valid;
  logic [AXI_ADDR_W-1:0] o_ar_addr;
  logic o_desc_valid;

  /* verilator lint_off UNUSEDSIGNAL */
  // the error flag and the credit take are outside the ring order
  desc_entry_t o_desc;
  logic o_take;
  // constant length and id, checked by the bus
  logic [7:0] o_ar_len;
  logic [REQ_ID_W-1:0] o_ar_id;
  /* verilator lint_on UNUSEDSIGNAL */

  mh_ctl_fetch #(
      .DEPTH(DEPTH)
  ) dut (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_run(i_run),
      .i_credit(i_credit),
      .o_take(o_take),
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
      .o_desc_valid(o_desc_valid),
      .i_desc_ready(i_desc_ready),
      .o_desc(o_desc)
  );

  // ring arithmetic written from the specification
  logic [RING_IDX_W-1:0] wrap_mask;
  logic [  RING_IDX_W:0] entries;

  assign wrap_mask = RING_IDX_W'((32'd2 << i_desc_size) - 32'd1);
  assign entries   = (RING_IDX_W + 1)'(32'd1 << i_desc_size);

  // reference ring positions: next read issued, next read returned, next descriptor out
  logic ar_hs;
  logic out_hs;
  logic [RING_IDX_W-1:0] ar_idx_r;
  logic [RING_IDX_W-1:0] r_idx_r;
  logic [RING_IDX_W-1:0] out_idx_r;
  logic [CNT_W-1:0] reads_open_r;

  assign ar_hs  = o_ar_valid && i_ar_ready;
  assign out_hs = o_desc_valid && i_desc_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_idx_r <= '0;
      r_idx_r <= '0;
      out_idx_r <= '0;
      reads_open_r <= '0;
    end else begin
      if (ar_hs) ar_idx_r <= (ar_idx_r + 1'b1) & wrap_mask;
      if (i_r_valid) r_idx_r <= (r_idx_r + 1'b1) & wrap_mask;
      if (out_hs) out_idx_r <= (out_idx_r + 1'b1) & wrap_mask;
      reads_open_r <= reads_open_r + CNT_W'(ar_hs) - CNT_W'(i_r_valid);
    end
  end

  // the memory answers each read with its own address in the low bits
  logic [AXI_ADDR_W-1:0] out_tag;

  assign out_tag = o_desc.desc[AXI_ADDR_W-1:0];

  // descriptors still in the output buffer sit at consecutive ring positions
  logic h_buffer;
  logic [CNT_W-1:0] buffer_count;

  assign buffer_count = dut.u_desc_fifo.count_r;

  always_comb begin
    h_buffer = dut.u_desc_fifo.wr_ptr_r == PTR_W'(dut.u_desc_fifo.rd_ptr_r + PTR_W'(buffer_count));
    for (int i = 0; i < DEPTH; i++) begin
      logic [PTR_W-1:0] offset;
      /* verilator lint_off UNUSEDSIGNAL */
      desc_entry_t held;
      /* verilator lint_on UNUSEDSIGNAL */
      offset = PTR_W'(i) - dut.u_desc_fifo.rd_ptr_r;
      held   = dut.u_desc_fifo.mem_r[i];
      if (CNT_W'(offset) < buffer_count) begin
        if (held.index != ((out_idx_r + RING_IDX_W'(offset)) & wrap_mask)) h_buffer = 1'b0;
        if (held.desc[AXI_ADDR_W-1:0] != entry_addr(i_desc_base, held.index, i_desc_size))
          h_buffer = 1'b0;
      end
    end
  end

  logic h_counts;
  logic h_ring;

  assign h_counts = dut.fetch_idx_r == ((ar_idx_r + RING_IDX_W'(o_ar_valid)) & wrap_mask) &&
      dut.pending_r == reads_open_r + CNT_W'(o_ar_valid) &&
      r_idx_r == ((out_idx_r + RING_IDX_W'(buffer_count)) & wrap_mask) &&
      ar_idx_r == ((r_idx_r + RING_IDX_W'(reads_open_r)) & wrap_mask) &&
      distance(
      dut.fetch_idx_r, r_idx_r, wrap_mask
  ) == RING_IDX_W'(reads_open_r) + RING_IDX_W'(o_ar_valid) && 32'(reads_open_r) + 32'(o_ar_valid) +
      32'(buffer_count) <= DEPTH && (!o_ar_valid || o_ar_addr == entry_addr(
      i_desc_base, ar_idx_r, i_desc_size
  ));
  assign h_ring = (ar_idx_r & ~wrap_mask) == '0 && (r_idx_r & ~wrap_mask) == '0 &&
      (out_idx_r & ~wrap_mask) == '0 && (dut.fetch_idx_r & ~wrap_mask) == '0 &&
      distance(
      dut.fetch_idx_r, r_idx_r, wrap_mask
  ) <= distance(
      i_desc_prod, r_idx_r, wrap_mask
  );

`ifdef FORMAL
  // reset in the first cycle
  logic started_r = 1'b0;
  logic past_valid_r;
  logic [AXI_ADDR_W-1:0] base_r;
  logic [RING_SIZE_W-1:0] size_r;
  logic [RING_IDX_W-1:0] prod_r;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    past_valid_r <= i_rst_n;
    base_r <= i_desc_base;
    size_r <= i_desc_size;
    prod_r <= i_desc_prod;
  end

  // small fixed ring, a host that posts one entry at a time and never more
  // than the ring holds, and a memory that answers only reads it was given
  always_comb begin
    if (!started_r) assume (!i_rst_n);
    assume (i_desc_size == RING_SIZE_W'(1) || i_desc_size == RING_SIZE_W'(2));
    assume (i_desc_base[4:0] == '0);
    if (started_r) assume (i_desc_base == base_r && i_desc_size == size_r);
    assume (32'(distance(
        i_desc_prod, o_desc_cons, wrap_mask
    )) <= 32'(entries) && (i_desc_prod & ~wrap_mask) == '0);
    if (started_r && past_valid_r && i_rst_n)
      assume (i_desc_prod == prod_r || i_desc_prod == ((prod_r + 1'b1) & wrap_mask));
    if (i_r_valid) begin
      assume (reads_open_r != '0);
      assume (i_r_data[AXI_ADDR_W-1:0] == entry_addr(i_desc_base, r_idx_r, i_desc_size));
    end
  end

  // properties in one-expression form
  logic p_ar_order;
  logic p_ar_posted;
  logic p_out_order;
  logic p_cons;
  logic p_r_room;

  assign p_ar_order = !ar_hs || o_ar_addr == entry_addr(i_desc_base, ar_idx_r, i_desc_size);
  assign p_ar_posted = !ar_hs || (distance(
      i_desc_prod, ar_idx_r, wrap_mask
  ) != '0 && 32'(distance(
      i_desc_prod, ar_idx_r, wrap_mask
  )) <= 32'(entries));
  assign p_out_order = !out_hs || (o_desc.index == out_idx_r && out_tag == entry_addr(
      i_desc_base, out_idx_r, i_desc_size
  ));
  assign p_cons = o_desc_cons == r_idx_r;
  assign p_r_room = !i_r_valid || dut.fifo_ready;

  always_comb begin
    if (started_r && i_rst_n) begin
      assert (p_ar_order);
      assert (p_ar_posted);
      assert (p_out_order);
      assert (p_cons);
      assert (p_r_room);
      assert (h_buffer);
      assert (h_counts);
      assert (h_ring);
    end
  end

  // reachability
  always_comb begin
    if (started_r && i_rst_n) begin
      cover (out_hs && out_idx_r == RING_IDX_W'(7) && i_desc_size == RING_SIZE_W'(2));
      cover (out_hs && out_idx_r == RING_IDX_W'(3) && i_desc_size == RING_SIZE_W'(1));
      cover (buffer_count == CNT_W'(DEPTH));
    end
  end
`else
  a_ar_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ar_hs |-> o_ar_addr == entry_addr(
      i_desc_base, ar_idx_r, i_desc_size
  ));
  a_ar_posted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ar_hs |-> distance(
      i_desc_prod, ar_idx_r, wrap_mask
  ) != '0 && 32'(distance(
      i_desc_prod, ar_idx_r, wrap_mask
  )) <= 32'(entries));
  a_out_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_hs |-> o_desc.index == out_idx_r &&
      out_tag == entry_addr(
      i_desc_base, out_idx_r, i_desc_size
  ));
  a_cons :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_desc_cons == r_idx_r);
  a_r_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_r_valid |-> dut.fifo_ready);
  a_helpers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) h_buffer && h_counts && h_ring);
  m_ring_fixed :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) $stable(
      i_desc_base
  ) && $stable(
      i_desc_size
  ) && i_desc_base[4:0] == '0);
  m_prod_bound :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) 32'(distance(
      i_desc_prod, o_desc_cons, wrap_mask
  )) <= 32'(entries));
  m_prod_step :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) ##1 i_desc_prod == $past(
      i_desc_prod
  ) || i_desc_prod == (($past(
      i_desc_prod
  ) + 1'b1) & wrap_mask));
  m_r_answers :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      i_r_valid |-> reads_open_r != '0 &&
      i_r_data[AXI_ADDR_W-1:0] == entry_addr(
      i_desc_base, r_idx_r, i_desc_size
  ));
`endif

endmodule
