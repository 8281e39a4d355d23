module mh_bus
  import mh_pkg::*;
#(
    parameter int N_REQ = N_REQUESTERS,
    parameter int W_ORDER_DEPTH = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // requester side
    input  logic [N_REQ-1:0]                 i_ar_valid,
    output logic [N_REQ-1:0]                 o_ar_ready,
    input  logic [N_REQ-1:0][AXI_ADDR_W-1:0] i_ar_addr,
    input  logic [N_REQ-1:0][           7:0] i_ar_len,
    input  logic [N_REQ-1:0][  REQ_ID_W-1:0] i_ar_id,
    output logic [N_REQ-1:0]                 o_r_valid,
    output logic [AXI_DATA_W-1:0]            o_r_data,
    output logic [           1:0]            o_r_resp,
    output logic                             o_r_last,
    output logic [  REQ_ID_W-1:0]            o_r_id,
    input  logic [N_REQ-1:0]                 i_aw_valid,
    output logic [N_REQ-1:0]                 o_aw_ready,
    input  logic [N_REQ-1:0][AXI_ADDR_W-1:0] i_aw_addr,
    input  logic [N_REQ-1:0][           7:0] i_aw_len,
    input  logic [N_REQ-1:0][  REQ_ID_W-1:0] i_aw_id,
    input  logic [N_REQ-1:0]                 i_w_valid,
    output logic [N_REQ-1:0]                 o_w_ready,
    input  logic [N_REQ-1:0][AXI_DATA_W-1:0] i_w_data,
    input  logic [N_REQ-1:0][AXI_STRB_W-1:0] i_w_strb,
    input  logic [N_REQ-1:0]                 i_w_last,
    output logic [N_REQ-1:0]                 o_b_valid,
    output logic [           1:0]            o_b_resp,
    output logic [  REQ_ID_W-1:0]            o_b_id,

    // axi4 master
    output logic [  AXI_ID_W-1:0] o_axi_awid,
    output logic [AXI_ADDR_W-1:0] o_axi_awaddr,
    output logic [           7:0] o_axi_awlen,
    output logic [           2:0] o_axi_awsize,
    output logic [           1:0] o_axi_awburst,
    output logic                  o_axi_awvalid,
    input  logic                  i_axi_awready,
    output logic [AXI_DATA_W-1:0] o_axi_wdata,
    output logic [AXI_STRB_W-1:0] o_axi_wstrb,
    output logic                  o_axi_wlast,
    output logic                  o_axi_wvalid,
    input  logic                  i_axi_wready,
    input  logic [  AXI_ID_W-1:0] i_axi_bid,
    input  logic [           1:0] i_axi_bresp,
    input  logic                  i_axi_bvalid,
    output logic                  o_axi_bready,
    output logic [  AXI_ID_W-1:0] o_axi_arid,
    output logic [AXI_ADDR_W-1:0] o_axi_araddr,
    output logic [           7:0] o_axi_arlen,
    output logic [           2:0] o_axi_arsize,
    output logic [           1:0] o_axi_arburst,
    output logic                  o_axi_arvalid,
    input  logic                  i_axi_arready,
    input  logic [  AXI_ID_W-1:0] i_axi_rid,
    input  logic [AXI_DATA_W-1:0] i_axi_rdata,
    input  logic [           1:0] i_axi_rresp,
    input  logic                  i_axi_rlast,
    input  logic                  i_axi_rvalid,
    output logic                  o_axi_rready
);

  localparam int IDX_W = $clog2(N_REQ);
  localparam int SEL_W = AXI_ID_W - REQ_ID_W;
  localparam logic [2:0] BEAT_SIZE = 3'd5;
  localparam logic [1:0] BURST_INCR = 2'b01;

  // read address
  logic [N_REQ-1:0] ar_grant;
  logic [IDX_W-1:0] ar_grant_idx;
  logic ar_any;
  logic ar_slot_free;
  logic ar_take;

  assign ar_slot_free = !o_axi_arvalid || i_axi_arready;
  assign ar_take = ar_slot_free && ar_any;
  assign o_ar_ready = ar_slot_free ? ar_grant : '0;

  mh_bus_arb #(
      .N(N_REQ)
  ) u_ar_arb (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_request(i_ar_valid),
      .i_advance(ar_take),
      .o_grant(ar_grant),
      .o_grant_idx(ar_grant_idx),
      .o_any(ar_any)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_axi_arvalid <= 1'b0;
    end else if (ar_slot_free) begin
      o_axi_arvalid <= ar_any;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_take) begin
      o_axi_arid <= {SEL_W'(ar_grant_idx), i_ar_id[ar_grant_idx]};
      o_axi_araddr <= i_ar_addr[ar_grant_idx];
      o_axi_arlen <= i_ar_len[ar_grant_idx];
    end
  end

  assign o_axi_arsize = BEAT_SIZE;
  assign o_axi_arburst = BURST_INCR;

  // read data, routed by the upper id bits; requesters never stall, and
  // nothing is taken while in reset
  assign o_axi_rready = i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_r_valid <= '0;
    end else begin
      o_r_valid <= '0;
      if (i_axi_rvalid) o_r_valid[i_axi_rid[AXI_ID_W-1-:SEL_W]] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_axi_rvalid) begin
      o_r_data <= i_axi_rdata;
      o_r_resp <= i_axi_rresp;
      o_r_last <= i_axi_rlast;
      o_r_id <= i_axi_rid[REQ_ID_W-1:0];
    end
  end

  // write response, routed the same way
  assign o_axi_bready = i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_b_valid <= '0;
    end else begin
      o_b_valid <= '0;
      if (i_axi_bvalid) o_b_valid[i_axi_bid[AXI_ID_W-1-:SEL_W]] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_axi_bvalid) begin
      o_b_resp <= i_axi_bresp;
      o_b_id <= i_axi_bid[REQ_ID_W-1:0];
    end
  end

  // write address, with the winner queued for the w channel
  logic [N_REQ-1:0] aw_grant;
  logic [IDX_W-1:0] aw_grant_idx;
  logic aw_any;
  logic aw_slot_free;
  logic aw_take;
  logic order_ready;
  logic order_valid;
  logic [IDX_W-1:0] order_head;
  logic order_pop;
  logic [$clog2(W_ORDER_DEPTH+1)-1:0] order_count;

  assign aw_slot_free = (!o_axi_awvalid || i_axi_awready) && order_ready;
  assign aw_take = aw_slot_free && aw_any;
  assign o_aw_ready = aw_slot_free ? aw_grant : '0;

  mh_bus_arb #(
      .N(N_REQ)
  ) u_aw_arb (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_request(i_aw_valid),
      .i_advance(aw_take),
      .o_grant(aw_grant),
      .o_grant_idx(aw_grant_idx),
      .o_any(aw_any)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_axi_awvalid <= 1'b0;
    end else if (!o_axi_awvalid || i_axi_awready) begin
      o_axi_awvalid <= aw_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_take) begin
      o_axi_awid <= {SEL_W'(aw_grant_idx), i_aw_id[aw_grant_idx]};
      o_axi_awaddr <= i_aw_addr[aw_grant_idx];
      o_axi_awlen <= i_aw_len[aw_grant_idx];
    end
  end

  assign o_axi_awsize = BEAT_SIZE;
  assign o_axi_awburst = BURST_INCR;

  mh_fifo #(
      .WIDTH(IDX_W),
      .DEPTH(W_ORDER_DEPTH)
  ) u_w_order (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(aw_take),
      .o_ready(order_ready),
      .i_data(aw_grant_idx),
      .o_valid(order_valid),
      .i_ready(order_pop),
      .o_data(order_head),
      .o_count(order_count)
  );

  // write data in address order, one burst at a time
  logic w_slot_free;
  logic w_take;

  assign w_slot_free = !o_axi_wvalid || i_axi_wready;
  assign w_take = w_slot_free && order_valid && i_w_valid[order_head];
  assign order_pop = w_take && i_w_last[order_head];

  always_comb begin
    o_w_ready = '0;
    if (w_slot_free && order_valid) o_w_ready[order_head] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_axi_wvalid <= 1'b0;
    end else if (w_slot_free) begin
      o_axi_wvalid <= w_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (w_take) begin
      o_axi_wdata <= i_w_data[order_head];
      o_axi_wstrb <= i_w_strb[order_head];
      o_axi_wlast <= i_w_last[order_head];
    end
  end

`ifndef SYNTHESIS
  function automatic logic crosses_4k(input logic [11:0] offset, input logic [7:0] len);
    return 13'({1'b0, offset} + {len, 5'b11111}) >= 13'd4096;
  endfunction

  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_arvalid && !i_axi_arready |=> o_axi_arvalid && $stable(o_axi_araddr) && $stable(o_axi_arid));
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_awvalid && !i_axi_awready |=> o_axi_awvalid && $stable(o_axi_awaddr) && $stable(o_axi_awid));
  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_wvalid && !i_axi_wready |=> o_axi_wvalid && $stable(o_axi_wdata) && $stable(o_axi_wlast));
  a_ar_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axi_arvalid |-> o_axi_arlen < 8'd16);
  a_aw_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axi_awvalid |-> o_axi_awlen < 8'd16);
  a_ar_4k :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_arvalid |-> !crosses_4k(o_axi_araddr[11:0], o_axi_arlen));
  a_aw_4k :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_awvalid |-> !crosses_4k(o_axi_awaddr[11:0], o_axi_awlen));
  a_ar_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axi_arvalid |-> o_axi_araddr[4:0] == '0);
  a_aw_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axi_awvalid |-> o_axi_awaddr[4:0] == '0);
  a_w_has_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_w_ready != '0) |-> order_valid);
  a_r_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_r_valid));
  a_b_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_b_valid));
  a_order_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) order_count <= ($clog2(W_ORDER_DEPTH + 1))'(W_ORDER_DEPTH));
`endif

endmodule
