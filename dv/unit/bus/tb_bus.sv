module tb_bus;
  import mh_pkg::*;

  localparam int N = N_REQUESTERS;
  localparam int MEM_WORDS = 8192;
  localparam int BURSTS_PER_REQ = 60;
  localparam int PHASES = 5;
  localparam int RESET_PHASE = 3;
  localparam int RESET_AFTER = 1200;
  localparam int RESET_CYCLES = 4;
  localparam int W_ORDER_DEPTH = 8;
  localparam int ADDR_PAYLOAD_W = AXI_ID_W + AXI_ADDR_W + 8 + 3 + 2;
  localparam int W_PAYLOAD_W = AXI_DATA_W + AXI_STRB_W + 1;
  localparam int SEL_W = AXI_ID_W - REQ_ID_W;
  localparam logic [2:0] BEAT_SIZE = 3'd5;
  localparam logic [1:0] BURST_INCR = 2'b01;

  // per phase: bursts per requester and channel, longest gap between requests (0 holds them
  // up) and whether the backpressure changes every 64 cycles; a reset cuts phase 3 short
  localparam int PHASE_BURSTS[PHASES] = '{BURSTS_PER_REQ, 150, 100, 1000, BURSTS_PER_REQ};
  localparam int PHASE_GAP[PHASES] = '{1, 0, 5, 0, 0};
  localparam bit PHASE_BURSTY[PHASES] = '{0, 1, 1, 1, 0};

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic [N-1:0] ar_valid, ar_ready, aw_valid, aw_ready, w_valid, w_ready, w_last, r_valid, b_valid;
  logic [N-1:0][AXI_ADDR_W-1:0] ar_addr, aw_addr;
  logic [N-1:0][7:0] ar_len, aw_len;
  logic [N-1:0][REQ_ID_W-1:0] ar_id, aw_id;
  logic [N-1:0][AXI_DATA_W-1:0] w_data;
  logic [N-1:0][AXI_STRB_W-1:0] w_strb;
  logic [AXI_DATA_W-1:0] r_data;
  logic [1:0] r_resp, b_resp;
  logic r_last;
  logic [REQ_ID_W-1:0] r_id, b_id;

  logic [AXI_ID_W-1:0] awid, bid, arid, rid;
  logic [AXI_ADDR_W-1:0] awaddr, araddr;
  logic [7:0] awlen, arlen;
  logic [2:0] awsize, arsize;
  logic [1:0] awburst, arburst, bresp, rresp;
  logic awvalid, awready, wvalid, wready, wlast, bvalid, bready, arvalid, arready, rvalid, rready, rlast;
  logic [AXI_DATA_W-1:0] wdata, rdata;
  logic [AXI_STRB_W-1:0] wstrb;

  mh_bus u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_ar_valid(ar_valid),
      .o_ar_ready(ar_ready),
      .i_ar_addr(ar_addr),
      .i_ar_len(ar_len),
      .i_ar_id(ar_id),
      .o_r_valid(r_valid),
      .o_r_data(r_data),
      .o_r_resp(r_resp),
      .o_r_last(r_last),
      .o_r_id(r_id),
      .i_aw_valid(aw_valid),
      .o_aw_ready(aw_ready),
      .i_aw_addr(aw_addr),
      .i_aw_len(aw_len),
      .i_aw_id(aw_id),
      .i_w_valid(w_valid),
      .o_w_ready(w_ready),
      .i_w_data(w_data),
      .i_w_strb(w_strb),
      .i_w_last(w_last),
      .o_b_valid(b_valid),
      .o_b_resp(b_resp),
      .o_b_id(b_id),
      .o_axi_awid(awid),
      .o_axi_awaddr(awaddr),
      .o_axi_awlen(awlen),
      .o_axi_awsize(awsize),
      .o_axi_awburst(awburst),
      .o_axi_awvalid(awvalid),
      .i_axi_awready(awready),
      .o_axi_wdata(wdata),
      .o_axi_wstrb(wstrb),
      .o_axi_wlast(wlast),
      .o_axi_wvalid(wvalid),
      .i_axi_wready(wready),
      .i_axi_bid(bid),
      .i_axi_bresp(bresp),
      .i_axi_bvalid(bvalid),
      .o_axi_bready(bready),
      .o_axi_arid(arid),
      .o_axi_araddr(araddr),
      .o_axi_arlen(arlen),
      .o_axi_arsize(arsize),
      .o_axi_arburst(arburst),
      .o_axi_arvalid(arvalid),
      .i_axi_arready(arready),
      .i_axi_rid(rid),
      .i_axi_rdata(rdata),
      .i_axi_rresp(rresp),
      .i_axi_rlast(rlast),
      .i_axi_rvalid(rvalid),
      .o_axi_rready(rready)
  );

  // memory: one 256-bit word per 32-byte address, pattern from the address
  function automatic logic [AXI_DATA_W-1:0] pattern(input logic [AXI_ADDR_W-1:0] addr);
    return {8{addr[31:0] ^ 32'h5a5a0000}};
  endfunction

  // written data differs from the memory's pattern and from phase to phase
  function automatic logic [AXI_DATA_W-1:0] write_word(input logic [AXI_ADDR_W-1:0] addr, input int p);
    return pattern(addr) ^ {AXI_DATA_W{1'b1}} ^ AXI_DATA_W'(p);
  endfunction

  // every seventh burst answers slverr
  function automatic logic is_error(input logic [AXI_ADDR_W-1:0] addr);
    return ((addr >> 9) % 7) == 3;
  endfunction

  logic [AXI_DATA_W-1:0] mem[MEM_WORDS];
  int errors = 0;
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // read side of the memory: queue of accepted bursts, random delay
  typedef struct {
    logic [AXI_ID_W-1:0] id;
    logic [AXI_ADDR_W-1:0] addr;
    int len;
    longint ready_at;
  } burst_t;
  burst_t rq[$];
  burst_t wq[$];
  int r_beat = 0;

  int phase = 0;
  int busy_percent = 30;
  logic stop = 1'b0;

  always @(posedge clk) begin
    if (PHASE_BURSTY[phase] && cycle % 64 == 0) busy_percent <= $urandom_range(90);
    arready <= ($urandom_range(99) >= busy_percent);
    awready <= ($urandom_range(99) >= busy_percent);
    wready <= ($urandom_range(99) >= busy_percent);
  end

  // the master's valid outputs are unknown until the first clock edge in reset, so nothing is
  // taken while reset is low
  always @(posedge clk) begin
    if (rst_n && arvalid && arready) rq.push_back('{arid, araddr, int'(arlen), cycle + $urandom_range(40, 5)});
    if (rst_n && awvalid && awready) wq.push_back('{awid, awaddr, int'(awlen), 0});
  end

  initial begin
    rvalid = 1'b0;
    forever begin
      @(posedge clk);

      // a reset drops every burst, so nothing from before it is returned after it
      if (!rst_n) begin
        rvalid <= 1'b0;
        rq.delete();
        r_beat = 0;
        continue;
      end

      // a beat stays on the bus until it is taken
      if (rvalid && !rready) continue;
      rvalid <= 1'b0;
      if (rq.size() > 0 && rq[0].ready_at <= cycle && $urandom_range(99) >= 20) begin
        rvalid <= 1'b1;
        rid <= rq[0].id;
        rdata <= mem[(rq[0].addr>>5)+r_beat];
        rresp <= is_error(rq[0].addr) ? 2'b10 : 2'b00;
        rlast <= (r_beat == rq[0].len);
        if (r_beat == rq[0].len) begin
          r_beat = 0;
          void'(rq.pop_front());
        end else r_beat++;
      end
    end
  end

  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    logic last;
  } beat_t;
  beat_t w_beats[$];
  int w_beat = 0;
  initial bvalid = 1'b0;
  logic [AXI_ID_W-1:0] b_pending[$];
  always @(posedge clk) begin
    if (!rst_n) begin
      wq.delete();
      w_beats.delete();
      b_pending.delete();
      w_beat = 0;
    end
    if (!bvalid || bready || !rst_n) bvalid <= 1'b0;
    if (rst_n && wvalid && wready) w_beats.push_back('{wdata, wlast});

    // AXI4 lets write data arrive ahead of its address, so beats wait here for it
    while (wq.size() > 0 && w_beats.size() > 0) begin
      beat_t beat;
      beat = w_beats.pop_front();
      mem[(wq[0].addr>>5)+w_beat] <= beat.data;
      if (beat.last != (w_beat == wq[0].len)) begin
        $display("TEST FAILED: wlast at beat %0d of %0d", w_beat, wq[0].len);
        errors++;
      end
      if (beat.last) begin
        b_pending.push_back(wq[0].id);
        void'(wq.pop_front());
        w_beat = 0;
      end else w_beat++;
    end
    if ((!bvalid || bready) && b_pending.size() > 0 && $urandom_range(99) >= 40) begin
      bvalid <= 1'b1;
      bid <= b_pending.pop_front();
      bresp <= 2'b00;
    end
  end

  // requesters: each reads its own region and writes another, then checks
  int reads_done[N];
  int writes_done[N];
  int beats_seen[N];

  for (genvar q = 0; q < N; q++) begin : g_req
    logic [AXI_ADDR_W-1:0] base_rd;
    logic [AXI_ADDR_W-1:0] base_wr;
    int expect_len[$];
    logic [AXI_ADDR_W-1:0] expect_addr[$];
    int beat = 0;
    assign base_rd = AXI_ADDR_W'(q * 32768);
    assign base_wr = AXI_ADDR_W'(131072 + q * 32768);

    initial begin
      ar_valid[q] = 1'b0;
      aw_valid[q] = 1'b0;
      w_valid[q] = 1'b0;
      w_last[q] = 1'b0;
      reads_done[q] = 0;
      writes_done[q] = 0;
      @(posedge rst_n);
      fork
        begin : reads
          for (int k = 0; k < BURSTS_PER_REQ; k++) begin
            int len;
            logic [AXI_ADDR_W-1:0] addr;
            len = $urandom_range(15);
            addr = base_rd + AXI_ADDR_W'(k * 512);
            expect_len.push_back(len);
            expect_addr.push_back(addr);
            @(posedge clk);
            ar_valid[q] <= 1'b1;
            ar_addr[q] <= addr;
            ar_len[q] <= 8'(len);
            ar_id[q] <= REQ_ID_W'(k);
            do @(posedge clk); while (!ar_ready[q]);
            ar_valid[q] <= 1'b0;
          end
        end
        begin : writes
          for (int k = 0; k < BURSTS_PER_REQ; k++) begin
            int len;
            logic [AXI_ADDR_W-1:0] addr;
            len = $urandom_range(15);
            addr = base_wr + AXI_ADDR_W'(k * 512);
            @(posedge clk);
            aw_valid[q] <= 1'b1;
            aw_addr[q] <= addr;
            aw_len[q] <= 8'(len);
            aw_id[q] <= REQ_ID_W'(k);
            do @(posedge clk); while (!aw_ready[q]);
            aw_valid[q] <= 1'b0;
            for (int b = 0; b <= len; b++) begin
              w_valid[q] <= 1'b1;
              w_data[q] <= write_word(addr + AXI_ADDR_W'(b * 32), 0);
              w_strb[q] <= '1;
              w_last[q] <= (b == len);
              do @(posedge clk); while (!w_ready[q]);
            end
            w_valid[q] <= 1'b0;
            w_last[q] <= 1'b0;
          end
        end
      join

      // later phases: the address and data of writes go apart, so that a requester can hold
      // its next address request while its earlier bursts still send data; a reset stops them
      for (int p = 1; p < PHASES; p++) begin
        logic [AXI_ADDR_W-1:0] data_addr[$];
        int data_len[$];
        wait (phase == p);
        data_addr.delete();
        data_len.delete();
        fork
          begin : held_reads
            for (int k = 0; k < PHASE_BURSTS[p] && !stop; k++) begin
              int len;
              int gap;
              logic [AXI_ADDR_W-1:0] addr;
              len  = $urandom_range(15);
              addr = base_rd + AXI_ADDR_W'((k % BURSTS_PER_REQ) * 512);
              expect_len.push_back(len);
              expect_addr.push_back(addr);
              ar_valid[q] <= 1'b1;
              ar_addr[q] <= addr;
              ar_len[q] <= 8'(len);
              ar_id[q] <= REQ_ID_W'(k);
              do @(posedge clk); while (!ar_ready[q] && !stop);
              if (stop) break;
              gap = $urandom_range(PHASE_GAP[p]);
              if (gap > 0) begin
                ar_valid[q] <= 1'b0;
                repeat (gap) @(posedge clk);
              end
            end
            ar_valid[q] <= 1'b0;
          end
          begin : held_write_addresses
            for (int k = 0; k < PHASE_BURSTS[p] && !stop; k++) begin
              int len;
              int gap;
              logic [AXI_ADDR_W-1:0] addr;
              len  = $urandom_range(15);
              addr = base_wr + AXI_ADDR_W'((k % BURSTS_PER_REQ) * 512);
              aw_valid[q] <= 1'b1;
              aw_addr[q] <= addr;
              aw_len[q] <= 8'(len);
              aw_id[q] <= REQ_ID_W'(k);
              do @(posedge clk); while (!aw_ready[q] && !stop);
              if (stop) break;
              data_len.push_back(len);
              data_addr.push_back(addr);
              gap = $urandom_range(PHASE_GAP[p]);
              if (gap > 0) begin
                aw_valid[q] <= 1'b0;
                repeat (gap) @(posedge clk);
              end
            end
            aw_valid[q] <= 1'b0;
          end
          begin : held_write_data
            for (int k = 0; k < PHASE_BURSTS[p] && !stop; k++) begin
              int len;
              int gap;
              logic [AXI_ADDR_W-1:0] addr;
              while (data_len.size() == 0 && !stop) @(posedge clk);
              if (stop) break;
              len  = data_len.pop_front();
              addr = data_addr.pop_front();
              for (int b = 0; b <= len; b++) begin
                w_valid[q] <= 1'b1;
                w_data[q] <= write_word(addr + AXI_ADDR_W'(b * 32), p);
                w_strb[q] <= '1;
                w_last[q] <= (b == len);
                do @(posedge clk); while (!w_ready[q] && !stop);
                if (stop) break;
              end
              gap = $urandom_range(PHASE_GAP[p]);
              if (gap > 0) begin
                w_valid[q] <= 1'b0;
                w_last[q] <= 1'b0;
                repeat (gap) @(posedge clk);
              end
            end
            w_valid[q] <= 1'b0;
            w_last[q] <= 1'b0;
          end
        join
      end
    end

    // reads lost to a reset are forgotten; the stop flag is needed too, because the first
    // request after the reset is queued in the reset's last clock edge
    always @(posedge clk) begin
      if (stop && !rst_n) begin
        expect_len.delete();
        expect_addr.delete();
        beat = 0;
      end
      if (rst_n && r_valid[q]) begin

        if (expect_addr.size() == 0) begin
          $display("TEST FAILED: requester %0d got unexpected read data", q);
          errors++;
        end else begin
          if (r_data !== pattern(expect_addr[0] + AXI_ADDR_W'(beat * 32))) begin
            $display("TEST FAILED: requester %0d read data wrong at beat %0d", q, beat);
            errors++;
          end
          if (r_resp !== (is_error(expect_addr[0]) ? 2'b10 : 2'b00)) begin
            $display("TEST FAILED: requester %0d response code wrong", q);
            errors++;
          end
          beats_seen[q]++;
          if (r_last) begin
            if (beat != expect_len[0]) begin
              $display("TEST FAILED: requester %0d rlast at beat %0d of %0d", q, beat, expect_len[0]);
              errors++;
            end
            void'(expect_len.pop_front());
            void'(expect_addr.pop_front());
            beat = 0;
            reads_done[q]++;
          end else beat++;
        end
      end
      if (rst_n && b_valid[q]) writes_done[q]++;
    end
  end

  // order of service and the AXI4 hold rule, checked at the ports
  logic [N-1:0][ADDR_PAYLOAD_W-1:0] ar_expected;
  logic [N-1:0][ADDR_PAYLOAD_W-1:0] aw_expected;
  int w_open;

  for (genvar q = 0; q < N; q++) begin : g_expected
    assign ar_expected[q] = {SEL_W'(q), ar_id[q], ar_addr[q], ar_len[q], BEAT_SIZE, BURST_INCR};
    assign aw_expected[q] = {SEL_W'(q), aw_id[q], aw_addr[q], aw_len[q], BEAT_SIZE, BURST_INCR};
  end

  // write bursts whose address was taken and whose last beat was not
  always @(posedge clk) begin
    if (!rst_n) w_open <= 0;
    else w_open <= w_open + $countones(aw_valid & aw_ready) - $countones(w_valid & w_ready & w_last);
  end

  tb_bus_order #(
      .N(N),
      .PAYLOAD_W(ADDR_PAYLOAD_W),
      .CHANNEL("ar")
  ) u_ar_order (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_request(ar_valid),
      .i_grant(ar_ready),
      .i_request_payload(ar_expected),
      .i_slot_free(!arvalid || arready),
      .i_master_valid(arvalid),
      .i_master_ready(arready),
      .i_master_payload({arid, araddr, arlen, arsize, arburst})
  );

  tb_bus_order #(
      .N(N),
      .PAYLOAD_W(ADDR_PAYLOAD_W),
      .CHANNEL("aw")
  ) u_aw_order (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_request(aw_valid),
      .i_grant(aw_ready),
      .i_request_payload(aw_expected),
      .i_slot_free((!awvalid || awready) && w_open < W_ORDER_DEPTH),
      .i_master_valid(awvalid),
      .i_master_ready(awready),
      .i_master_payload({awid, awaddr, awlen, awsize, awburst})
  );

  tb_bus_hold #(
      .PAYLOAD_W(ADDR_PAYLOAD_W),
      .CHANNEL("ar")
  ) u_ar_hold (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_valid(arvalid),
      .i_ready(arready),
      .i_payload({arid, araddr, arlen, arsize, arburst})
  );

  tb_bus_hold #(
      .PAYLOAD_W(ADDR_PAYLOAD_W),
      .CHANNEL("aw")
  ) u_aw_hold (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_valid(awvalid),
      .i_ready(awready),
      .i_payload({awid, awaddr, awlen, awsize, awburst})
  );

  tb_bus_hold #(
      .PAYLOAD_W(W_PAYLOAD_W),
      .CHANNEL("w")
  ) u_w_hold (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_valid(wvalid),
      .i_ready(wready),
      .i_payload({wdata, wstrb, wlast})
  );

  // reset: master valids low from the first edge in reset, and after the reset under traffic
  // every requester asks in the first cycle and requester 0 is taken on both channels
  logic rst_n_q = 1'b1;
  int first_cycles_checked = 0;

  always @(posedge clk) begin
    rst_n_q <= rst_n;
    if (!rst_n && !rst_n_q && (arvalid || awvalid || wvalid || r_valid != '0 || b_valid != '0)) begin
      $display("TEST FAILED: valid output in reset: ar %0b aw %0b w %0b r %b b %b", arvalid, awvalid,
               wvalid, r_valid, b_valid);
      errors++;
    end
    if (rst_n && !rst_n_q && phase == RESET_PHASE + 1) begin
      first_cycles_checked++;
      if (ar_valid != '1 || aw_valid != '1 || ar_ready != N'(1) || aw_ready != N'(1)) begin
        $display("TEST FAILED: first cycle after reset: ar %b taken %b, aw %b taken %b", ar_valid,
                 ar_ready, aw_valid, aw_ready);
        errors++;
      end
    end
  end

  function automatic string list_of(input int values[N]);
    string text = "";
    for (int q = 0; q < N; q++) text = {text, $sformatf(" %0d", values[q])};
    return text;
  endfunction

  initial begin
    int all_done;
    int target;
    int completed = 0;
    for (int a = 0; a < MEM_WORDS; a++) mem[a] = pattern(AXI_ADDR_W'(a * 32));
    repeat (5) @(posedge clk);
    rst_n  <= 1'b1;
    target = 0;
    for (int p = 0; p < PHASES; p++) begin
      phase = p;

      // reset under held traffic, then every requester asks in the first cycle after it
      if (p == RESET_PHASE) begin
        repeat (RESET_AFTER) @(posedge clk);
        if (reads_done[0] >= target + PHASE_BURSTS[p]) begin
          $display("TEST FAILED: the reset phase ended before its reset");
          errors++;
        end
        stop = 1'b1;
        rst_n <= 1'b0;
        repeat (RESET_CYCLES) @(posedge clk);
        for (int q = 0; q < N; q++) begin
          reads_done[q]  = 0;
          writes_done[q] = 0;
        end
        target = 0;
        stop   = 1'b0;
        rst_n <= 1'b1;
        $display("bus: reset under traffic at cycle %0d", cycle);
        continue;
      end

      target += PHASE_BURSTS[p];
      for (int t = 0; t < 200000; t++) begin
        @(posedge clk);
        all_done = 1;
        for (int q = 0; q < N; q++) if (reads_done[q] != target || writes_done[q] != target) all_done = 0;
        if (all_done) break;
      end
      if (!all_done) begin
        $display("TEST FAILED: watchdog, traffic of phase %0d incomplete", p);
        for (int q = 0; q < N; q++)
          $display("requester %0d: %0d reads %0d writes", q, reads_done[q], writes_done[q]);
        errors++;
        break;
      end
      completed += PHASE_BURSTS[p];
      $display("bus: phase %0d done at cycle %0d", p, cycle);
    end
    if (w_beats.size() != 0) begin
      $display("TEST FAILED: %0d write beats without an address", w_beats.size());
      errors++;
    end
    // write data of the last phase landed where it was addressed, in order
    for (int q = 0; q < N; q++)
      for (int k = 0; k < BURSTS_PER_REQ; k++) begin
        logic [AXI_ADDR_W-1:0] addr;
        addr = AXI_ADDR_W'(131072 + q * 32768 + k * 512);
        if (mem[addr>>5] !== write_word(addr, PHASES - 1)) begin
          $display("TEST FAILED: write of requester %0d burst %0d not in memory", q, k);
          errors++;
        end
      end
    $display("bus: %0d reads and %0d writes per requester completed in %0d cycles", completed,
             completed, cycle);
    $display("bus: ar grants%s, longest wait in other grants%s", list_of(u_ar_order.grants),
             list_of(u_ar_order.longest_wait));
    $display("bus: aw grants%s, longest wait in other grants%s", list_of(u_aw_order.grants),
             list_of(u_aw_order.longest_wait));
    $display("bus: master cycles with valid held for ready: ar %0d aw %0d w %0d", u_ar_hold.stalls,
             u_aw_hold.stalls, u_w_hold.stalls);

    // the held phase must reach the bound, and every hold check must have had a stall to check
    for (int q = 0; q < N; q++)
      if (u_ar_order.longest_wait[q] != N - 1 || u_aw_order.longest_wait[q] != N - 1) begin
        $display("TEST FAILED: requester %0d never waited the full %0d grants", q, N - 1);
        errors++;
      end
    if (first_cycles_checked != 1) begin
      $display("TEST FAILED: the first cycle after the reset under traffic was not checked");
      errors++;
    end
    if (u_ar_hold.stalls == 0 || u_aw_hold.stalls == 0 || u_w_hold.stalls == 0) begin
      $display("TEST FAILED: a master channel was never held");
      errors++;
    end
    errors += u_ar_order.errors + u_aw_order.errors + u_ar_hold.errors + u_aw_hold.errors +
        u_w_hold.errors;
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
