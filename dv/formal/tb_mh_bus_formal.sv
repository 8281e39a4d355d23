module tb_mh_bus_formal;
  import mh_pkg::*;

  localparam int N = N_REQUESTERS;
  localparam int CYCLES = 40000;
  localparam int MAX_BURSTS = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  logic [N-1:0] ar_valid;
  logic [N-1:0][AXI_ADDR_W-1:0] ar_addr;
  logic [N-1:0][7:0] ar_len;
  logic [N-1:0][REQ_ID_W-1:0] ar_id;
  logic [N-1:0] aw_valid;
  logic [N-1:0][AXI_ADDR_W-1:0] aw_addr;
  logic [N-1:0][7:0] aw_len;
  logic [N-1:0][REQ_ID_W-1:0] aw_id;
  logic [N-1:0] w_valid;
  logic [N-1:0][AXI_DATA_W-1:0] w_data;
  logic [N-1:0][AXI_STRB_W-1:0] w_strb;
  logic [N-1:0] w_last;
  logic awready;
  logic wready;
  logic [AXI_ID_W-1:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic arready;
  logic [AXI_ID_W-1:0] rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;

  mh_bus_formal u_formal (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_ar_valid(ar_valid),
      .i_ar_addr(ar_addr),
      .i_ar_len(ar_len),
      .i_ar_id(ar_id),
      .i_aw_valid(aw_valid),
      .i_aw_addr(aw_addr),
      .i_aw_len(aw_len),
      .i_aw_id(aw_id),
      .i_w_valid(w_valid),
      .i_w_data(w_data),
      .i_w_strb(w_strb),
      .i_w_last(w_last),
      .i_axi_awready(awready),
      .i_axi_wready(wready),
      .i_axi_bid(bid),
      .i_axi_bresp(bresp),
      .i_axi_bvalid(bvalid),
      .i_axi_arready(arready),
      .i_axi_rid(rid),
      .i_axi_rdata(rdata),
      .i_axi_rresp(rresp),
      .i_axi_rlast(rlast),
      .i_axi_rvalid(rvalid)
  );

  function automatic logic [AXI_ADDR_W-1:0] legal_addr(input logic [7:0] len);
    logic [6:0] word;
    word = 7'($urandom_range(0, 127 - int'(len)));
    return {28'($urandom), word, 5'b0};
  endfunction

  function automatic logic [AXI_DATA_W-1:0] random_beat();
    logic [AXI_DATA_W-1:0] beat;
    for (int i = 0; i < AXI_DATA_W / 32; i++) beat[i*32+:32] = $urandom;
    return beat;
  endfunction

  // per-requester bursts granted on aw and not yet sent on w
  int w_bursts[N];
  int w_beat[N];
  logic [7:0] w_len[N][$];
  int r_routed;
  int w_sent;
  int cycle;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_valid <= '0;
      aw_valid <= '0;
      w_valid  <= '0;
      for (int q = 0; q < N; q++) begin
        w_bursts[q] <= 0;
        w_beat[q]   <= 0;
        w_len[q].delete();
      end
    end else begin
      for (int q = 0; q < N; q++) begin
        // read requests
        if (!ar_valid[q] || u_formal.o_ar_ready[q]) begin
          ar_valid[q] <= $urandom_range(0, 3) == 0;
          ar_len[q] <= 8'($urandom_range(0, 15));
          ar_id[q] <= REQ_ID_W'($urandom);
          ar_addr[q] <= legal_addr(8'd15);
        end

        // write requests, at most a few bursts ahead of their data
        if (!aw_valid[q] || u_formal.o_aw_ready[q]) begin
          logic [7:0] len;
          len = 8'($urandom_range(0, 3));
          aw_valid[q] <= $urandom_range(
              0, 3
          ) == 0 && w_len[q].size() + int'(aw_valid[q]) < MAX_BURSTS;
          aw_len[q] <= len;
          aw_id[q] <= REQ_ID_W'($urandom);
          aw_addr[q] <= legal_addr(len);
        end
        if (aw_valid[q] && u_formal.o_aw_ready[q]) w_len[q].push_back(aw_len[q]);

        // write data of granted bursts, in order
        if (w_valid[q] && u_formal.o_w_ready[q]) begin
          if (w_last[q]) begin
            void'(w_len[q].pop_front());
            w_beat[q] <= 0;
          end else begin
            w_beat[q] <= w_beat[q] + 1;
          end
        end
      end
    end
  end

  // w beats are offered for the oldest granted burst of each requester
  always_ff @(posedge clk) begin
    for (int q = 0; q < N; q++) begin
      if (rst_n && (!w_valid[q] || u_formal.o_w_ready[q])) begin
        int beat;
        int bursts;
        beat = (w_valid[q] && u_formal.o_w_ready[q]) ? (w_last[q] ? 0 : w_beat[q] + 1) : w_beat[q];
        bursts = w_len[q].size() - ((w_valid[q] && u_formal.o_w_ready[q] && w_last[q]) ? 1 : 0) +
            ((aw_valid[q] && u_formal.o_aw_ready[q]) ? 1 : 0);
        w_valid[q] <= bursts > 0 && $urandom_range(0, 2) != 0;
        w_data[q]  <= random_beat();
        w_strb[q]  <= {8{$urandom}};
        if (bursts > 0) begin
          logic [7:0] len;
          int skip;
          skip = (w_valid[q] && u_formal.o_w_ready[q] && w_last[q]) ? 1 : 0;
          len  = (w_len[q].size() > skip) ? w_len[q][skip] : aw_len[q];
          w_last[q] <= beat == int'(len);
        end else begin
          w_last[q] <= 1'b0;
        end
      end
    end
  end

  // memory side: random readiness and responses
  always_ff @(posedge clk) begin
    awready <= $urandom_range(0, 2) != 0;
    wready <= $urandom_range(0, 3) != 0;
    arready <= $urandom_range(0, 2) != 0;
    rvalid <= rst_n && $urandom_range(0, 1) == 0;
    rid <= AXI_ID_W'($urandom);
    rdata <= random_beat();
    rresp <= 2'($urandom);
    rlast <= 1'($urandom);
    bvalid <= rst_n && $urandom_range(0, 3) == 0;
    bid <= AXI_ID_W'($urandom);
    bresp <= 2'($urandom);
  end

  always_ff @(posedge clk) begin
    if (rst_n && u_formal.o_r_valid != '0) r_routed <= r_routed + 1;
    if (rst_n && u_formal.o_axi_wvalid && u_formal.i_axi_wready && u_formal.o_axi_wlast)
      w_sent <= w_sent + 1;
  end

  initial begin
    r_routed = 0;
    w_sent   = 0;
    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      // reset at the start and twice under traffic
      rst_n = !(cycle < 4 || (cycle >= 15000 && cycle < 15003) || cycle == 30000);
    end
    if (r_routed < 1000 || w_sent < 1000) begin
      $display("TEST FAILED: too little traffic (%0d read beats, %0d write bursts)", r_routed,
               w_sent);
    end else begin
      $display("read beats %0d, write bursts %0d", r_routed, w_sent);
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
