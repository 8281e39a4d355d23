module mh_bus_formal
  import mh_pkg::*;
#(
    parameter int N_REQ = N_REQUESTERS,
    parameter int W_ORDER_DEPTH = 8,
    localparam int IDX_W = $clog2(N_REQ),
    localparam int SEL_W = AXI_ID_W - REQ_ID_W,
    localparam int CNT_W = $clog2(W_ORDER_DEPTH + 1),
    localparam int PTR_W = $clog2(W_ORDER_DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    // requester side
    input logic [N_REQ-1:0]                 i_ar_valid,
    input logic [N_REQ-1:0][AXI_ADDR_W-1:0] i_ar_addr,
    input logic [N_REQ-1:0][           7:0] i_ar_len,
    input logic [N_REQ-1:0][  REQ_ID_W-1:0] i_ar_id,
    input logic [N_REQ-1:0]                 i_aw_valid,
    input logic [N_REQ-1:0][AXI_ADDR_W-1:0] i_aw_addr,
    input logic [N_REQ-1:0][           7:0] i_aw_len,
    input logic [N_REQ-1:0][  REQ_ID_W-1:0] i_aw_id,
    input logic [N_REQ-1:0]                 i_w_valid,
    input logic [N_REQ-1:0][AXI_DATA_W-1:0] i_w_data,
    input logic [N_REQ-1:0][AXI_STRB_W-1:0] i_w_strb,
    input logic [N_REQ-1:0]                 i_w_last,

    // memory side
    input logic                  i_axi_awready,
    input logic                  i_axi_wready,
    input logic [  AXI_ID_W-1:0] i_axi_bid,
    input logic [           1:0] i_axi_bresp,
    input logic                  i_axi_bvalid,
    input logic                  i_axi_arready,
    input logic [  AXI_ID_W-1:0] i_axi_rid,
    input logic [AXI_DATA_W-1:0] i_axi_rdata,
    input logic [           1:0] i_axi_rresp,
    input logic                  i_axi_rlast,
    input logic                  i_axi_rvalid
);

  logic [N_REQ-1:0] o_ar_ready;
  logic [N_REQ-1:0] o_r_valid;
  logic [AXI_DATA_W-1:0] o_r_data;
  logic [1:0] o_r_resp;
  logic o_r_last;
  logic [REQ_ID_W-1:0] o_r_id;
  logic [N_REQ-1:0] o_aw_ready;
  logic [N_REQ-1:0] o_w_ready;
  logic [N_REQ-1:0] o_b_valid;
  logic [1:0] o_b_resp;
  logic [REQ_ID_W-1:0] o_b_id;
  logic [AXI_ID_W-1:0] o_axi_awid;
  logic [AXI_ADDR_W-1:0] o_axi_awaddr;
  logic [7:0] o_axi_awlen;
  logic o_axi_awvalid;
  logic [AXI_DATA_W-1:0] o_axi_wdata;
  logic [AXI_STRB_W-1:0] o_axi_wstrb;
  logic o_axi_wlast;
  logic o_axi_wvalid;
  logic o_axi_bready;
  logic [AXI_ID_W-1:0] o_axi_arid;
  logic [AXI_ADDR_W-1:0] o_axi_araddr;
  logic [7:0] o_axi_arlen;
  logic o_axi_arvalid;
  logic o_axi_rready;

  /* verilator lint_off UNUSEDSIGNAL */
  // size and burst type are constants that the bus checks itself
  logic [2:0] o_axi_awsize;
  logic [1:0] o_axi_awburst;
  logic [2:0] o_axi_arsize;
  logic [1:0] o_axi_arburst;
  /* verilator lint_on UNUSEDSIGNAL */

  mh_bus #(
      .N_REQ(N_REQ),
      .W_ORDER_DEPTH(W_ORDER_DEPTH)
  ) dut (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_ar_valid(i_ar_valid),
      .o_ar_ready(o_ar_ready),
      .i_ar_addr(i_ar_addr),
      .i_ar_len(i_ar_len),
      .i_ar_id(i_ar_id),
      .o_r_valid(o_r_valid),
      .o_r_data(o_r_data),
      .o_r_resp(o_r_resp),
      .o_r_last(o_r_last),
      .o_r_id(o_r_id),
      .i_aw_valid(i_aw_valid),
      .o_aw_ready(o_aw_ready),
      .i_aw_addr(i_aw_addr),
      .i_aw_len(i_aw_len),
      .i_aw_id(i_aw_id),
      .i_w_valid(i_w_valid),
      .o_w_ready(o_w_ready),
      .i_w_data(i_w_data),
      .i_w_strb(i_w_strb),
      .i_w_last(i_w_last),
      .o_b_valid(o_b_valid),
      .o_b_resp(o_b_resp),
      .o_b_id(o_b_id),
      .o_axi_awid(o_axi_awid),
      .o_axi_awaddr(o_axi_awaddr),
      .o_axi_awlen(o_axi_awlen),
      .o_axi_awsize(o_axi_awsize),
      .o_axi_awburst(o_axi_awburst),
      .o_axi_awvalid(o_axi_awvalid),
      .i_axi_awready(i_axi_awready),
      .o_axi_wdata(o_axi_wdata),
      .o_axi_wstrb(o_axi_wstrb),
      .o_axi_wlast(o_axi_wlast),
      .o_axi_wvalid(o_axi_wvalid),
      .i_axi_wready(i_axi_wready),
      .i_axi_bid(i_axi_bid),
      .i_axi_bresp(i_axi_bresp),
      .i_axi_bvalid(i_axi_bvalid),
      .o_axi_bready(o_axi_bready),
      .o_axi_arid(o_axi_arid),
      .o_axi_araddr(o_axi_araddr),
      .o_axi_arlen(o_axi_arlen),
      .o_axi_arsize(o_axi_arsize),
      .o_axi_arburst(o_axi_arburst),
      .o_axi_arvalid(o_axi_arvalid),
      .i_axi_arready(i_axi_arready),
      .i_axi_rid(i_axi_rid),
      .i_axi_rdata(i_axi_rdata),
      .i_axi_rresp(i_axi_rresp),
      .i_axi_rlast(i_axi_rlast),
      .i_axi_rvalid(i_axi_rvalid),
      .o_axi_rready(o_axi_rready)
  );

  // handshakes seen at the ports
  logic [N_REQ-1:0] ar_hs;
  logic [N_REQ-1:0] aw_hs;
  logic [N_REQ-1:0] w_hs;
  logic r_beat;
  logic b_beat;

  assign ar_hs  = i_ar_valid & o_ar_ready;
  assign aw_hs  = i_aw_valid & o_aw_ready;
  assign w_hs   = i_w_valid & o_w_ready;
  assign r_beat = i_axi_rvalid && o_axi_rready;
  assign b_beat = i_axi_bvalid && o_axi_bready;

  function automatic logic [IDX_W-1:0] first_index(input logic [N_REQ-1:0] bits);
    first_index = '0;
    for (int q = N_REQ - 1; q >= 0; q--) if (bits[q]) first_index = IDX_W'(q);
  endfunction

  // reference w order, pushed on aw handshakes, popped on last w beats
  logic [IDX_W-1:0] order_r[W_ORDER_DEPTH];
  logic [PTR_W-1:0] order_wr_r;
  logic [PTR_W-1:0] order_rd_r;
  logic [CNT_W-1:0] order_count_r;
  logic [IDX_W-1:0] order_head;
  logic order_push;
  logic order_pop;

  assign order_head = order_r[order_rd_r];
  assign order_push = aw_hs != '0;
  assign order_pop  = (w_hs != '0) && i_w_last[first_index(w_hs)];

  always_ff @(posedge i_clk) begin
    if (order_push) order_r[order_wr_r] <= first_index(aw_hs);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      order_wr_r <= '0;
      order_rd_r <= '0;
      order_count_r <= '0;
    end else begin
      if (order_push) order_wr_r <= order_wr_r + 1'b1;
      if (order_pop) order_rd_r <= order_rd_r + 1'b1;
      order_count_r <= order_count_r + CNT_W'(order_push) - CNT_W'(order_pop);
    end
  end

  // slots of the reference queue that hold an entry
  logic [W_ORDER_DEPTH-1:0] order_held;

  always_comb begin
    for (int i = 0; i < W_ORDER_DEPTH; i++) begin
      order_held[i] = CNT_W'(PTR_W'(PTR_W'(i) - order_rd_r)) < order_count_r;
    end
  end

  if (W_ORDER_DEPTH != (1 << PTR_W)) begin : g_bad_depth
    $error("mh_bus_formal needs a power-of-two order depth");
  end


  // the reference queue matches the bus's own order queue
  logic h_order_match;

  always_comb begin
    h_order_match = order_wr_r == PTR_W'(order_rd_r + PTR_W'(order_count_r)) &&
        order_count_r == dut.u_w_order.count_r &&
        order_rd_r == dut.u_w_order.rd_ptr_r && order_wr_r == dut.u_w_order.wr_ptr_r;
    for (int i = 0; i < W_ORDER_DEPTH; i++) begin
      if (order_held[i] && order_r[i] != dut.u_w_order.mem_r[i]) h_order_match = 1'b0;
    end
  end

`ifdef FORMAL
  // reset in the first cycle
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  // last cycle's transfers
  logic past_valid_r;
  logic r_beat_r;
  logic [SEL_W-1:0] r_sel_r;
  logic [REQ_ID_W-1:0] r_id_r;
  logic [AXI_DATA_W-1:0] r_data_r;
  logic [1:0] r_resp_r;
  logic r_last_r;
  logic b_beat_r;
  logic [SEL_W-1:0] b_sel_r;
  logic [REQ_ID_W-1:0] b_id_r;
  logic [1:0] b_resp_r;
  logic ar_hs_r;
  logic [IDX_W-1:0] ar_idx_r;
  logic [REQ_ID_W-1:0] ar_id_r;
  logic [AXI_ADDR_W-1:0] ar_addr_r;
  logic [7:0] ar_len_r;
  logic aw_hs_r;
  logic [IDX_W-1:0] aw_idx_r;
  logic [REQ_ID_W-1:0] aw_id_r;
  logic [AXI_ADDR_W-1:0] aw_addr_r;
  logic [7:0] aw_len_r;
  logic w_hs_r;
  logic [AXI_DATA_W-1:0] w_data_r;
  logic [AXI_STRB_W-1:0] w_strb_r;
  logic w_last_r;

  always_ff @(posedge i_clk) begin
    past_valid_r <= i_rst_n;
    r_beat_r <= i_rst_n && r_beat;
    r_sel_r <= i_axi_rid[AXI_ID_W-1-:SEL_W];
    r_id_r <= i_axi_rid[REQ_ID_W-1:0];
    r_data_r <= i_axi_rdata;
    r_resp_r <= i_axi_rresp;
    r_last_r <= i_axi_rlast;
    b_beat_r <= i_rst_n && b_beat;
    b_sel_r <= i_axi_bid[AXI_ID_W-1-:SEL_W];
    b_id_r <= i_axi_bid[REQ_ID_W-1:0];
    b_resp_r <= i_axi_bresp;
    ar_hs_r <= i_rst_n && (ar_hs != '0);
    ar_idx_r <= first_index(ar_hs);
    ar_id_r <= i_ar_id[first_index(ar_hs)];
    ar_addr_r <= i_ar_addr[first_index(ar_hs)];
    ar_len_r <= i_ar_len[first_index(ar_hs)];
    aw_hs_r <= i_rst_n && (aw_hs != '0);
    aw_idx_r <= first_index(aw_hs);
    aw_id_r <= i_aw_id[first_index(aw_hs)];
    aw_addr_r <= i_aw_addr[first_index(aw_hs)];
    aw_len_r <= i_aw_len[first_index(aw_hs)];
    w_hs_r <= i_rst_n && (w_hs != '0);
    w_data_r <= i_w_data[first_index(w_hs)];
    w_strb_r <= i_w_strb[first_index(w_hs)];
    w_last_r <= i_w_last[first_index(w_hs)];
  end

  // requests left waiting last cycle
  logic [N_REQ-1:0] ar_pending_r;
  logic [N_REQ-1:0] aw_pending_r;
  logic [N_REQ-1:0] w_pending_r;
  logic [N_REQ-1:0][AXI_ADDR_W-1:0] ar_hold_addr_r;
  logic [N_REQ-1:0][7:0] ar_hold_len_r;
  logic [N_REQ-1:0][REQ_ID_W-1:0] ar_hold_id_r;
  logic [N_REQ-1:0][AXI_ADDR_W-1:0] aw_hold_addr_r;
  logic [N_REQ-1:0][7:0] aw_hold_len_r;
  logic [N_REQ-1:0][REQ_ID_W-1:0] aw_hold_id_r;
  logic [N_REQ-1:0][AXI_DATA_W-1:0] w_hold_data_r;
  logic [N_REQ-1:0][AXI_STRB_W-1:0] w_hold_strb_r;
  logic [N_REQ-1:0] w_hold_last_r;

  always_ff @(posedge i_clk) begin
    ar_pending_r <= i_ar_valid & ~o_ar_ready;
    aw_pending_r <= i_aw_valid & ~o_aw_ready;
    w_pending_r <= i_w_valid & ~o_w_ready;
    ar_hold_addr_r <= i_ar_addr;
    ar_hold_len_r <= i_ar_len;
    ar_hold_id_r <= i_ar_id;
    aw_hold_addr_r <= i_aw_addr;
    aw_hold_len_r <= i_aw_len;
    aw_hold_id_r <= i_aw_id;
    w_hold_data_r <= i_w_data;
    w_hold_strb_r <= i_w_strb;
    w_hold_last_r <= i_w_last;
  end

  // requesters hold a request and its payload until it is taken
  always_comb begin
    if (started_r && past_valid_r && i_rst_n) begin
      for (int q = 0; q < N_REQ; q++) begin
        if (ar_pending_r[q])
          assume (i_ar_valid[q] && i_ar_addr[q] == ar_hold_addr_r[q] &&
                  i_ar_len[q] == ar_hold_len_r[q] && i_ar_id[q] == ar_hold_id_r[q]);
        if (aw_pending_r[q])
          assume (i_aw_valid[q] && i_aw_addr[q] == aw_hold_addr_r[q] &&
                  i_aw_len[q] == aw_hold_len_r[q] && i_aw_id[q] == aw_hold_id_r[q]);
        if (w_pending_r[q])
          assume (i_w_valid[q] && i_w_data[q] == w_hold_data_r[q] &&
                  i_w_strb[q] == w_hold_strb_r[q] && i_w_last[q] == w_hold_last_r[q]);
      end
    end
  end

  // expected requester outputs
  logic [N_REQ-1:0] r_expect;
  logic [N_REQ-1:0] b_expect;

  assign r_expect = r_beat_r ? N_REQ'(1) << r_sel_r : '0;
  assign b_expect = b_beat_r ? N_REQ'(1) << b_sel_r : '0;

  // properties in one-expression form
  logic p_r_route;
  logic p_r_payload;
  logic p_b_route;
  logic p_b_payload;
  logic p_w_order;
  logic p_w_payload;
  logic p_ar_requested;
  logic p_aw_requested;
  logic p_ar_single;
  logic p_aw_single;
  logic p_ar_tagged;
  logic p_aw_tagged;
  logic p_order_bound;

  assign p_r_route = o_r_valid == r_expect;
  assign p_r_payload = !r_beat_r || (o_r_data == r_data_r && o_r_resp == r_resp_r &&
                                     o_r_last == r_last_r && o_r_id == r_id_r);
  assign p_b_route = o_b_valid == b_expect;
  assign p_b_payload = !b_beat_r || (o_b_resp == b_resp_r && o_b_id == b_id_r);
  assign p_w_order = w_hs == '0 || (order_count_r != '0 && w_hs == N_REQ'(1) << order_head);
  assign p_w_payload = !w_hs_r || (o_axi_wvalid && o_axi_wdata == w_data_r &&
                                   o_axi_wstrb == w_strb_r && o_axi_wlast == w_last_r);
  assign p_ar_requested = (o_ar_ready & ~i_ar_valid) == '0;
  assign p_aw_requested = (o_aw_ready & ~i_aw_valid) == '0;
  assign p_ar_single = (o_ar_ready & (o_ar_ready - 1'b1)) == '0;
  assign p_aw_single = (o_aw_ready & (o_aw_ready - 1'b1)) == '0;
  assign p_ar_tagged = !ar_hs_r || (o_axi_arvalid && o_axi_arid == {SEL_W'(ar_idx_r), ar_id_r} &&
                                    o_axi_araddr == ar_addr_r && o_axi_arlen == ar_len_r);
  assign p_aw_tagged = !aw_hs_r || (o_axi_awvalid && o_axi_awid == {SEL_W'(aw_idx_r), aw_id_r} &&
                                    o_axi_awaddr == aw_addr_r && o_axi_awlen == aw_len_r);
  assign p_order_bound = order_count_r <= CNT_W'(W_ORDER_DEPTH);

  always_comb begin
    if (started_r && past_valid_r && i_rst_n) begin
      assert (p_r_route);
      assert (p_r_payload);
      assert (p_b_route);
      assert (p_b_payload);
      assert (p_w_payload);
      assert (p_ar_tagged);
      assert (p_aw_tagged);
    end
    if (started_r && i_rst_n) begin
      assert (p_w_order);
      assert (p_ar_requested);
      assert (p_aw_requested);
      assert (p_ar_single);
      assert (p_aw_single);
      assert (p_order_bound);
      assert (h_order_match);
    end
  end

  // reachability
  always_comb begin
    if (started_r && i_rst_n) begin
      cover (o_r_valid[N_REQ-1] && o_r_last);
      cover (o_b_valid[1]);
      cover (w_hs[2] && order_count_r == CNT_W'(2) && order_r[order_wr_r-1'b1] == IDX_W'(3));
      cover (order_count_r == CNT_W'(W_ORDER_DEPTH));
      cover (ar_hs[3] && i_ar_valid[0]);
    end
  end
`else
  a_r_route :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      r_beat |=> o_r_valid == N_REQ'(1) << $past(
      i_axi_rid[AXI_ID_W-1-:SEL_W]
  ));
  a_r_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !r_beat |=> o_r_valid == '0);
  a_r_payload :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_beat |=> o_r_data == $past(
      i_axi_rdata
  ) && o_r_resp == $past(
      i_axi_rresp
  ) && o_r_last == $past(
      i_axi_rlast
  ) && o_r_id == $past(
      i_axi_rid[REQ_ID_W-1:0]
  ));
  a_b_route :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      b_beat |=> o_b_valid == N_REQ'(1) << $past(
      i_axi_bid[AXI_ID_W-1-:SEL_W]
  ));
  a_b_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !b_beat |=> o_b_valid == '0);
  a_b_payload :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_beat |=> o_b_resp == $past(
      i_axi_bresp
  ) && o_b_id == $past(
      i_axi_bid[REQ_ID_W-1:0]
  ));
  a_w_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      w_hs != '0 |-> order_count_r != '0 && w_hs == N_REQ'(1) << order_head);
  a_w_payload :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      w_hs != '0 |=> o_axi_wvalid && o_axi_wdata == $past(
      i_w_data[first_index(w_hs)]
  ) && o_axi_wstrb == $past(
      i_w_strb[first_index(w_hs)]
  ) && o_axi_wlast == $past(
      i_w_last[first_index(w_hs)]
  ));
  a_ar_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_ar_ready & ~i_ar_valid) == '0);
  a_aw_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_aw_ready & ~i_aw_valid) == '0);
  a_ar_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_ar_ready));
  a_aw_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_aw_ready));
  a_ar_tagged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ar_hs != '0 |=> o_axi_arvalid && o_axi_arid == {SEL_W'($past(
      first_index(ar_hs)
  )), $past(
      i_ar_id[first_index(ar_hs)]
  )} && o_axi_araddr == $past(
      i_ar_addr[first_index(ar_hs)]
  ) && o_axi_arlen == $past(
      i_ar_len[first_index(ar_hs)]
  ));
  a_aw_tagged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      aw_hs != '0 |=> o_axi_awvalid && o_axi_awid == {SEL_W'($past(
      first_index(aw_hs)
  )), $past(
      i_aw_id[first_index(aw_hs)]
  )} && o_axi_awaddr == $past(
      i_aw_addr[first_index(aw_hs)]
  ) && o_axi_awlen == $past(
      i_aw_len[first_index(aw_hs)]
  ));
  a_order_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) order_count_r <= CNT_W'(W_ORDER_DEPTH));
  a_order_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) h_order_match);

  for (genvar q = 0; q < N_REQ; q++) begin : g_hold
    m_ar_hold :
    assume property (@(posedge i_clk) disable iff (!i_rst_n)
        i_ar_valid[q] && !o_ar_ready[q] |=> i_ar_valid[q] && $stable(
        i_ar_addr[q]
    ) && $stable(
        i_ar_len[q]
    ) && $stable(
        i_ar_id[q]
    ));
    m_aw_hold :
    assume property (@(posedge i_clk) disable iff (!i_rst_n)
        i_aw_valid[q] && !o_aw_ready[q] |=> i_aw_valid[q] && $stable(
        i_aw_addr[q]
    ) && $stable(
        i_aw_len[q]
    ) && $stable(
        i_aw_id[q]
    ));
    m_w_hold :
    assume property (@(posedge i_clk) disable iff (!i_rst_n)
        i_w_valid[q] && !o_w_ready[q] |=> i_w_valid[q] && $stable(
        i_w_data[q]
    ) && $stable(
        i_w_strb[q]
    ) && $stable(
        i_w_last[q]
    ));
  end
`endif

endmodule
