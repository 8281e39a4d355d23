// Stand-in for the testbench self-check only: a register file and a copy engine that
// moves TB_SIZE/8 bytes from IN_ADDR to OUT_ADDR, with none of the receiver's behaviour.
// +standin_fault=<n> plants one deliberate fault for the negative self-checks.
module mh_tb_standin
  import mh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic [N_CARRIERS-1:0]              i_car_tvalid,
    output logic [N_CARRIERS-1:0]              o_car_tready,
    input  logic [N_CARRIERS-1:0][       31:0] i_car_tdata,
    input  logic [N_CARRIERS-1:0][TUSER_W-1:0] i_car_tuser,

    input  logic [AXIL_ADDR_W-1:0] i_axil_awaddr,
    input  logic                   i_axil_awvalid,
    output logic                   o_axil_awready,
    input  logic [AXIL_DATA_W-1:0] i_axil_wdata,
    input  logic [            3:0] i_axil_wstrb,
    input  logic                   i_axil_wvalid,
    output logic                   o_axil_wready,
    output logic [            1:0] o_axil_bresp,
    output logic                   o_axil_bvalid,
    input  logic                   i_axil_bready,
    input  logic [AXIL_ADDR_W-1:0] i_axil_araddr,
    input  logic                   i_axil_arvalid,
    output logic                   o_axil_arready,
    output logic [AXIL_DATA_W-1:0] o_axil_rdata,
    output logic [            1:0] o_axil_rresp,
    output logic                   o_axil_rvalid,
    input  logic                   i_axil_rready,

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
    output logic                  o_axi_rready,

    output logic o_irq
);

  localparam int INIT_CYCLES = 300;
  localparam int WORDS = 1 << (AXIL_ADDR_W - 2);

  // word indices of the registers it implements
  localparam int R_ID = 'h000 / 4;
  localparam int R_BUILD = 'h004 / 4;
  localparam int R_CTRL = 'h008 / 4;
  localparam int R_STATUS = 'h00C / 4;
  localparam int R_IRQ_STATUS = 'h010 / 4;
  localparam int R_IRQ_ENABLE = 'h014 / 4;
  localparam int R_TIME = 'h018 / 4;
  localparam int R_DESC_BASE_LO = 'h020 / 4;
  localparam int R_DESC_BASE_HI = 'h024 / 4;
  localparam int R_DESC_SIZE = 'h028 / 4;
  localparam int R_DESC_PROD = 'h02C / 4;
  localparam int R_DESC_CONS = 'h030 / 4;
  localparam int R_CPL_BASE_LO = 'h034 / 4;
  localparam int R_CPL_BASE_HI = 'h038 / 4;
  localparam int R_CPL_SIZE = 'h03C / 4;
  localparam int R_CPL_PROD = 'h040 / 4;
  localparam int R_CPL_CONS = 'h044 / 4;
  localparam int R_DEC_CTRL = 'h070 / 4;
  localparam int R_DEC_WATCHDOG = 'h074 / 4;
  localparam int R_STAT_JOBS = 'h100 / 4;
  localparam int R_CRC_POLY_A = 'h200 / 4;
  localparam int R_CRC_POLY_B = 'h204 / 4;
  localparam int R_CRC_INIT_A = 'h208 / 4;
  localparam int R_CRC_INIT_B = 'h20C / 4;

  logic [31:0] regs[WORDS];
  int fault = 0;
  int init_count;
  bit busy = 1'b0;
  bit halted = 1'b0;
  bit resume = 1'b0;
  bit aw_have;
  bit w_have;
  bit ar_have;
  logic [AXIL_ADDR_W-1:0] aw_addr;
  logic [AXIL_ADDR_W-1:0] ar_addr;
  logic [AXIL_DATA_W-1:0] w_data;
  int jobs = 0;

  initial void'($value$plusargs("standin_fault=%d", fault));

  function automatic void reset_regs();
    for (int i = 0; i < WORDS; i++) if (i < 'h210 / 4 || i >= 'h700 / 4) regs[i] = '0;
    regs[R_ID] = 32'h4D48_4244;
    regs[R_BUILD] = {8'(N_JOB_SLOTS), 8'($clog2(N_PROCESSES)), 3'b000, 5'(N_ENGINES), 6'b0, 2'b11};
    regs[R_DESC_SIZE] = 32'd1;
    regs[R_CPL_SIZE] = 32'd1;
    regs[R_DEC_CTRL] = 32'h0001_0606;
    regs[R_DEC_WATCHDOG] = 32'h000F_FFFF;
    for (int c = 0; c < N_CARRIERS; c++) begin
      regs[('h084+'h20*c)/4] = 32'h0090_00A0;
      regs[('h090+'h20*c)/4] = 32'h0000_0100;
    end
    regs[R_CRC_POLY_A] = 32'h0086_4CFB;
    regs[R_CRC_POLY_B] = 32'h0080_0063;
    regs[R_CRC_INIT_A] = 32'h00FF_FFFF;
    regs[R_CRC_INIT_B] = 32'h00FF_FFFF;
  endfunction

  function automatic bit read_only(input int word);
    return word == R_ID || word == R_BUILD || word == R_STATUS || word == R_TIME ||
        word == R_DESC_CONS || word == R_CPL_PROD || (word >= R_STAT_JOBS && word < R_STAT_JOBS + 4);
  endfunction

  function automatic logic [31:0] read_reg(input int word);
    if (word == R_STATUS) return {29'b0, !busy, halted, init_count >= INIT_CYCLES};
    return regs[word];
  endfunction

  // carrier lanes take every sample outside reset; faults 5 drops ready once after reset
  int ready_hole = 0;
  assign o_car_tready = {N_CARRIERS{i_rst_n && !(fault == 5 && ready_hole == 1)}};
  assign o_axi_rready = i_rst_n;
  assign o_axi_bready = i_rst_n;
  assign o_irq = |(regs[R_IRQ_STATUS] & regs[R_IRQ_ENABLE]);

  // register port
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      reset_regs();
      init_count = 0;
      aw_have = 1'b0;
      w_have = 1'b0;
      ar_have = 1'b0;
      ready_hole = 0;
      o_axil_awready <= 1'b0;
      o_axil_wready  <= 1'b0;
      o_axil_bvalid  <= 1'b0;
      o_axil_arready <= fault == 11;
      o_axil_rvalid  <= 1'b0;
    end else begin
      if (init_count < INIT_CYCLES) init_count++;
      if (ready_hole < 2) ready_hole++;
      regs[R_TIME] = regs[R_TIME] + 1;
      if (i_axil_awvalid && o_axil_awready) begin
        aw_addr = i_axil_awaddr;
        aw_have = 1'b1;
      end
      if (i_axil_wvalid && o_axil_wready) begin
        w_data = i_axil_wdata;
        w_have = 1'b1;
      end
      if (o_axil_bvalid && i_axil_bready) o_axil_bvalid <= 1'b0;
      if (aw_have && w_have && !(o_axil_bvalid && !i_axil_bready)) begin
        int word;
        word = int'(aw_addr[AXIL_ADDR_W-1:2]);
        if (word == R_IRQ_STATUS) regs[word] = regs[word] & ~w_data;
        else if (word == R_CTRL) begin
          regs[word] = w_data & 32'h1;
          if (w_data[1]) resume = 1'b1;
        end else if (!read_only(word)) regs[word] = w_data;
        aw_have = 1'b0;
        w_have  = 1'b0;
        o_axil_bvalid <= 1'b1;
        o_axil_bresp  <= 2'b00;
      end
      if (i_axil_arvalid && o_axil_arready) begin
        ar_addr = i_axil_araddr;
        ar_have = 1'b1;
      end
      if (o_axil_rvalid && i_axil_rready) o_axil_rvalid <= 1'b0;
      if (ar_have && !(o_axil_rvalid && !i_axil_rready)) begin
        o_axil_rdata  <= read_reg(int'(ar_addr[AXIL_ADDR_W-1:2]));
        o_axil_rresp  <= 2'b00;
        o_axil_rvalid <= 1'b1;
        ar_have = 1'b0;
      end
      o_axil_awready <= !aw_have;
      o_axil_wready  <= !w_have;
      o_axil_arready <= !ar_have;
    end
  end

  // master port
  function automatic void master_idle();
    o_axi_arvalid <= 1'b0;
    o_axi_awvalid <= 1'b0;
    o_axi_wvalid  <= 1'b0;
  endfunction

  task automatic axi_read(input logic [AXI_ADDR_W-1:0] addr, input int beats,
                          inout logic [AXI_DATA_W-1:0] data[$], inout bit err);
    o_axi_arid <= {REQ_CTL, 4'h0};
    o_axi_araddr <= addr;
    o_axi_arlen <= 8'(beats - 1);
    o_axi_arsize <= 3'd5;
    o_axi_arburst <= 2'b01;
    o_axi_arvalid <= 1'b1;
    do @(posedge i_clk); while (!i_axi_arready);
    o_axi_arvalid <= 1'b0;
    forever begin
      @(posedge i_clk);
      if (i_axi_rvalid) begin
        data.push_back(i_axi_rdata);
        if (i_axi_rresp != 2'b00) err = 1'b1;
        if (i_axi_rlast) break;
      end
    end
  endtask

  task automatic axi_write(input logic [AXI_ADDR_W-1:0] addr, input logic [1:0] requester,
                           input logic [AXI_DATA_W-1:0] data[$],
                           input logic [AXI_STRB_W-1:0] strb[$], output bit err);
    o_axi_awid <= {requester, 4'h0};
    o_axi_awaddr <= addr;
    o_axi_awlen <= 8'(data.size() - 1);
    o_axi_awsize <= 3'd5;
    o_axi_awburst <= 2'b01;
    o_axi_awvalid <= 1'b1;
    fork
      begin
        do @(posedge i_clk); while (!i_axi_awready);
        o_axi_awvalid <= 1'b0;
      end
      begin
        foreach (data[b]) begin
          o_axi_wdata  <= data[b];
          o_axi_wstrb  <= strb[b];
          o_axi_wlast  <= b == data.size() - 1 && !(fault == 4 && data.size() > 1);
          o_axi_wvalid <= 1'b1;
          do begin
            @(posedge i_clk);
            if (fault == 8 && !i_axi_wready) o_axi_wdata <= ~data[b];
          end while (!i_axi_wready);
        end
        o_axi_wvalid <= 1'b0;
      end
    join
    do @(posedge i_clk); while (!i_axi_bvalid);
    err = i_axi_bresp != 2'b00;
  endtask

  function automatic int beats_to_4k(input logic [AXI_ADDR_W-1:0] addr);
    return (4096 - int'(addr[11:0])) / 32;
  endfunction

  // copy bytes from one aligned buffer to another in legal bursts
  task automatic copy(input logic [AXI_ADDR_W-1:0] from, input logic [AXI_ADDR_W-1:0] to,
                      input int bytes, output bit err);
    logic [AXI_DATA_W-1:0] beats[$];
    logic [AXI_DATA_W-1:0] chunk[$];
    logic [AXI_STRB_W-1:0] strb[$];
    int total;
    int done;
    int len;
    bit part_err;
    err   = 1'b0;
    total = (bytes + 31) / 32;
    done  = 0;
    while (done < total) begin
      len = total - done;
      if (len > 16) len = 16;
      if (len > beats_to_4k(from + AXI_ADDR_W'(done * 32)))
        len = beats_to_4k(from + AXI_ADDR_W'(done * 32));
      axi_read(from + AXI_ADDR_W'(done * 32), len, beats, err);
      done += len;
    end
    if (fault == 2 && jobs == 0) beats[0][7:0] = ~beats[0][7:0];

    done = 0;
    while (done < total) begin
      len = total - done;
      if (len > 16) len = 16;
      if (fault != 1 && len > beats_to_4k(to + AXI_ADDR_W'(done * 32)))
        len = beats_to_4k(to + AXI_ADDR_W'(done * 32));
      chunk.delete();
      strb.delete();
      for (int b = done; b < done + len; b++) begin
        chunk.push_back(beats[b]);
        if (b == total - 1 && bytes % 32 != 0) strb.push_back((AXI_STRB_W'(1) << (bytes % 32)) - 1);
        else strb.push_back('1);
      end
      axi_write(to + AXI_ADDR_W'(done * 32), REQ_CRC, chunk, strb, part_err);
      err |= part_err;
      done += len;
    end
  endtask

  function automatic logic [AXI_ADDR_W-1:0] ring_addr(input int lo, input int hi, input int index,
                                                      input int log2_size);
    return {hi[7:0], lo[31:5], 5'b0} + AXI_ADDR_W'((index & ((1 << log2_size) - 1)) * 32);
  endfunction

  task automatic engine();
    logic [AXI_DATA_W-1:0] beats[$];
    logic [AXI_DATA_W-1:0] desc;
    logic [AXI_DATA_W-1:0] cpl;
    logic [AXI_DATA_W-1:0] one[$];
    logic [AXI_STRB_W-1:0] all[$];
    bit err;
    int cons;
    int log2_size;
    int mask;
    int attempts;
    all.push_back('1);
    if (fault == 7) axi_read('0, 1, beats, err);
    forever begin
      @(posedge i_clk);
      log2_size = int'(regs[R_DESC_SIZE][3:0]);
      mask = (2 << log2_size) - 1;
      cons = int'(regs[R_DESC_CONS]);
      if (!(regs[R_CTRL][0] && init_count >= INIT_CYCLES) ||
          ((int'(regs[R_DESC_PROD]) ^ cons) & mask) == 0)
        continue;
      busy = 1'b1;

      // fetch
      beats.delete();
      err = 1'b0;
      axi_read(ring_addr(regs[R_DESC_BASE_LO], regs[R_DESC_BASE_HI], cons, log2_size), 1, beats,
               err);
      regs[R_DESC_CONS] = 32'((cons + 1) & mask);
      desc = beats[0];
      cpl = '0;
      cpl[31:16] = 16'(cons);
      cpl[64+:11] = desc[32+:11];
      cpl[64+16+:10] = desc[32+16+:10];
      if (err) begin
        cpl[3:0] = 4'd4;
        cpl[64+:32] = '0;
        regs[R_IRQ_STATUS][6] = 1'b1;
      end else if (desc[3:0] != 4'd1 && desc[3:0] != 4'd2) cpl[3:0] = 4'd2;
      else begin
        copy({desc[6*32+8+:8], desc[7*32+:32]}, {desc[6*32+:8], desc[5*32+:32]},
             int'(desc[3*32+:18]) / 8, err);
        cpl[3:0] = err ? 4'd9 : 4'd0;
        cpl[13:8] = 6'(1 + jobs % 63);
        cpl[3*32+:32] = 32'd1;
        cpl[4*32+:8] = fault == 6 ? 8'd2 : 8'd1;
        cpl[4*32+16+:8] = 8'd1;
      end

      // completion, retried on an error response
      attempts = 0;
      while (!(fault == 9 && jobs == 5) && !(fault == 10 && jobs == 4)) begin
        log2_size = int'(regs[R_CPL_SIZE][3:0]);
        mask = (2 << log2_size) - 1;
        while (((int'(regs[R_CPL_PROD]) ^ int'(regs[R_CPL_CONS])) & mask) == (1 << log2_size))
        @(posedge i_clk);
        cpl[6*32+:32] = regs[R_TIME];
        one.delete();
        one.push_back(cpl);
        axi_write(ring_addr(
                  regs[R_CPL_BASE_LO], regs[R_CPL_BASE_HI], int'(regs[R_CPL_PROD]), log2_size),
                  REQ_CTL, one, all, err);
        if (!err) break;
        cpl[32+5] = 1'b1;
        attempts++;

        // after four retries the ring halts with the completion held until a resume
        if (attempts > 4) begin
          halted = 1'b1;
          resume = 1'b0;
          regs[R_IRQ_STATUS][1] = 1'b1;
          wait (resume);
          halted   = 1'b0;
          attempts = 0;
        end
      end
      if (!(fault == 9 && jobs == 5)) regs[R_CPL_PROD] = 32'((int'(regs[R_CPL_PROD]) + 1) & mask);
      if (fault == 3 && jobs == 2) begin
        one.delete();
        one.push_back(cpl);
        axi_write(ring_addr(
                  regs[R_CPL_BASE_LO], regs[R_CPL_BASE_HI], int'(regs[R_CPL_PROD]), log2_size),
                  REQ_CTL, one, all, err);
        regs[R_CPL_PROD] = 32'((int'(regs[R_CPL_PROD]) + 1) & mask);
      end
      regs[R_IRQ_STATUS][0] = 1'b1;
      regs[R_STAT_JOBS]++;
      jobs++;
      busy = 1'b0;
    end
  endtask

  // the engine restarts at every reset
  initial begin
    master_idle();
    forever begin
      wait (i_rst_n === 1'b1);
      fork
        engine();
      join_none
      wait (i_rst_n === 1'b0);
      disable fork;
      busy = 1'b0;
      @(posedge i_clk);
      master_idle();
    end
  end

endmodule
