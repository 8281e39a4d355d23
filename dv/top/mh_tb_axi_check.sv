module mh_tb_axi_check
  import mh_pkg::*;
  import mh_tb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [N_CARRIERS-1:0] i_car_tready,

    // axi4-lite
    input logic                   i_axil_awvalid,
    input logic                   i_axil_awready,
    input logic                   i_axil_wvalid,
    input logic                   i_axil_wready,
    input logic [            1:0] i_axil_bresp,
    input logic                   i_axil_bvalid,
    input logic                   i_axil_bready,
    input logic                   i_axil_arvalid,
    input logic                   i_axil_arready,
    input logic [AXIL_DATA_W-1:0] i_axil_rdata,
    input logic [            1:0] i_axil_rresp,
    input logic                   i_axil_rvalid,
    input logic                   i_axil_rready,

    // axi4 master
    input logic [  AXI_ID_W-1:0] i_awid,
    input logic [AXI_ADDR_W-1:0] i_awaddr,
    input logic [           7:0] i_awlen,
    input logic [           2:0] i_awsize,
    input logic [           1:0] i_awburst,
    input logic                  i_awvalid,
    input logic                  i_awready,
    input logic [AXI_DATA_W-1:0] i_wdata,
    input logic [AXI_STRB_W-1:0] i_wstrb,
    input logic                  i_wlast,
    input logic                  i_wvalid,
    input logic                  i_wready,
    input logic [  AXI_ID_W-1:0] i_bid,
    input logic [           1:0] i_bresp,
    input logic                  i_bvalid,
    input logic                  i_bready,
    input logic [  AXI_ID_W-1:0] i_arid,
    input logic [AXI_ADDR_W-1:0] i_araddr,
    input logic [           7:0] i_arlen,
    input logic [           2:0] i_arsize,
    input logic [           1:0] i_arburst,
    input logic                  i_arvalid,
    input logic                  i_arready,
    input logic [  AXI_ID_W-1:0] i_rid,
    input logic [AXI_DATA_W-1:0] i_rdata,
    input logic [           1:0] i_rresp,
    input logic                  i_rlast,
    input logic                  i_rvalid,
    input logic                  i_rready
);

  localparam logic [2:0] SIZE_32 = 3'd5;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam int MAX_BEATS = 16;

  // burst bookkeeping for wlast, rlast and response order
  int aw_lens[$];
  int w_done_early[$];
  int w_position = 0;
  int ar_lens[$];
  int r_position = 0;
  longint aw_total = 0;
  longint wlast_total = 0;
  longint b_total = 0;
  int axil_reads = 0;
  int axil_writes_aw = 0;
  int axil_writes_w = 0;
  int axil_responses_b = 0;
  logic wlast_bad = 1'b0;
  logic rlast_bad = 1'b0;
  logic b_early = 1'b0;
  logic r_unasked = 1'b0;
  logic axil_r_unasked = 1'b0;
  logic axil_b_unasked = 1'b0;

  // clock edges seen with i_rst_n low, so the first reset cycle is not checked
  int reset_age = 0;
  always @(posedge i_clk) reset_age <= i_rst_n ? 0 : (reset_age < 2 ? reset_age + 1 : reset_age);

  always @(posedge i_clk) begin
    int len;
    wlast_bad <= 1'b0;
    rlast_bad <= 1'b0;
    b_early <= 1'b0;
    r_unasked <= 1'b0;
    axil_r_unasked <= 1'b0;
    axil_b_unasked <= 1'b0;
    if (!i_rst_n) begin
      aw_lens.delete();
      w_done_early.delete();
      ar_lens.delete();
      w_position = 0;
      r_position = 0;
      aw_total = 0;
      wlast_total = 0;
      b_total = 0;
      axil_reads = 0;
      axil_writes_aw = 0;
      axil_writes_w = 0;
      axil_responses_b = 0;
    end else begin
      // a b needs both its aw and its last w beat in an earlier cycle
      if (i_bvalid && b_total >= ((aw_total < wlast_total) ? aw_total : wlast_total))
        b_early <= 1'b1;
      if (i_bvalid && i_bready) b_total++;

      if (i_awvalid && i_awready) begin
        aw_total++;
        if (w_done_early.size() > 0) begin
          if (w_done_early.pop_front() != int'(i_awlen) + 1) wlast_bad <= 1'b1;
        end else begin
          if (aw_lens.size() == 0 && w_position > int'(i_awlen)) wlast_bad <= 1'b1;
          aw_lens.push_back(int'(i_awlen));
        end
      end
      if (i_wvalid && i_wready) begin
        if (i_wlast) wlast_total++;
        if (aw_lens.size() > 0) begin
          len = aw_lens[0];
          if (i_wlast != (w_position == len) || w_position > len) wlast_bad <= 1'b1;
          if (i_wlast) begin
            void'(aw_lens.pop_front());
            w_position = 0;
          end else w_position++;
        end else if (i_wlast) begin
          w_done_early.push_back(w_position + 1);
          w_position = 0;
        end else w_position++;
      end

      // the memory model answers reads in order
      if (i_arvalid && i_arready) ar_lens.push_back(int'(i_arlen));
      if (i_rvalid && ar_lens.size() == 0) r_unasked <= 1'b1;
      if (i_rvalid && i_rready && ar_lens.size() > 0) begin
        if (i_rlast != (r_position == ar_lens[0])) rlast_bad <= 1'b1;
        if (i_rlast) begin
          void'(ar_lens.pop_front());
          r_position = 0;
        end else r_position++;
      end

      // register port responses must match a request
      if (i_axil_arvalid && i_axil_arready) axil_reads++;
      if (i_axil_rvalid && axil_reads == 0) axil_r_unasked <= 1'b1;
      if (i_axil_rvalid && i_axil_rready && axil_reads > 0) axil_reads--;
      if (i_axil_awvalid && i_axil_awready) axil_writes_aw++;
      if (i_axil_wvalid && i_axil_wready) axil_writes_w++;
      if (i_axil_bvalid && (axil_responses_b >= axil_writes_aw || axil_responses_b >= axil_writes_w))
        axil_b_unasked <= 1'b1;
      if (i_axil_bvalid && i_axil_bready) axil_responses_b++;
    end
  end

  function automatic bit crosses_4k(input logic [AXI_ADDR_W-1:0] addr, input logic [7:0] len);
    return (int'(addr[11:0]) + (int'(len) + 1) * 32) > 4096;
  endfunction

  // master requests
  a_ar_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_arvalid |-> int'(i_arlen) < MAX_BEATS)
  else fail($sformatf("AR burst of %0d beats at %h", int'(i_arlen) + 1, i_araddr));
  a_aw_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_awvalid |-> int'(i_awlen) < MAX_BEATS)
  else fail($sformatf("AW burst of %0d beats at %h", int'(i_awlen) + 1, i_awaddr));
  a_ar_4k :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_arvalid |-> !crosses_4k(
      i_araddr, i_arlen
  ))
  else fail($sformatf("AR burst at %h len %0d crosses 4 KB", i_araddr, i_arlen));
  a_aw_4k :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_awvalid |-> !crosses_4k(
      i_awaddr, i_awlen
  ))
  else fail($sformatf("AW burst at %h len %0d crosses 4 KB", i_awaddr, i_awlen));
  a_ar_form :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_arvalid |-> i_arsize == SIZE_32 && i_arburst == BURST_INCR && i_araddr[4:0] == '0)
  else fail($sformatf("AR at %h size %0d burst %0d", i_araddr, i_arsize, i_arburst));
  a_aw_form :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_awvalid |-> i_awsize == SIZE_32 && i_awburst == BURST_INCR && i_awaddr[4:0] == '0)
  else fail($sformatf("AW at %h size %0d burst %0d", i_awaddr, i_awsize, i_awburst));

  // payload held under backpressure
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_arvalid && !i_arready |=> i_arvalid && $stable(
      {i_arid, i_araddr, i_arlen, i_arsize, i_arburst}
  ))
  else fail("AR dropped or changed while stalled");
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_awvalid && !i_awready |=> i_awvalid && $stable(
      {i_awid, i_awaddr, i_awlen, i_awsize, i_awburst}
  ))
  else fail("AW dropped or changed while stalled");
  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wvalid && !i_wready |=> i_wvalid && $stable(
      {i_wdata, i_wstrb, i_wlast}
  ))
  else fail("W dropped or changed while stalled");
  a_r_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rvalid && !i_rready |=> i_rvalid && $stable(
      {i_rid, i_rdata, i_rresp, i_rlast}
  ))
  else fail("R dropped or changed while stalled");
  a_b_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_bvalid && !i_bready |=> i_bvalid && $stable(
      {i_bid, i_bresp}
  ))
  else fail("B dropped or changed while stalled");

  // burst framing and response order
  a_wlast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !wlast_bad)
  else fail("WLAST not on the last beat of its AW burst");
  a_rlast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !rlast_bad)
  else fail("RLAST not on the last beat of its AR burst");
  a_b_after_wlast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !b_early)
  else fail("B before its AW and last W beat");
  a_r_asked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !r_unasked)
  else fail("R beat without an outstanding AR");

  // register port
  a_axil_r_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_axil_rvalid && !i_axil_rready |=> i_axil_rvalid && $stable(
      {i_axil_rdata, i_axil_rresp}
  ))
  else fail("AXI4-Lite R dropped or changed while stalled");
  a_axil_b_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_axil_bvalid && !i_axil_bready |=> i_axil_bvalid && $stable(
      i_axil_bresp
  ))
  else fail("AXI4-Lite B dropped or changed while stalled");
  a_axil_r_asked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !axil_r_unasked)
  else fail("AXI4-Lite R without an outstanding read");
  a_axil_b_asked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !axil_b_unasked)
  else fail("AXI4-Lite B without an outstanding write");

  // from the second cycle of reset every ready and valid output is low
  a_reset_quiet :
  assert property (@(posedge i_clk) !i_rst_n && reset_age > 0 |-> !(|i_car_tready) &&
      !i_axil_awready && !i_axil_wready && !i_axil_bvalid && !i_axil_arready && !i_axil_rvalid &&
      !i_awvalid && !i_wvalid && !i_arvalid && !i_bready && !i_rready)
  else fail("ready or valid output high while i_rst_n is low");

  // carrier streams have no back-pressure outside reset
  a_car_ready :
  assert property (@(posedge i_clk) i_rst_n |-> &i_car_tready)
  else fail($sformatf("o_car_tready %b low outside reset", i_car_tready));

endmodule
