`timescale 1ns / 1ps

module tb_regs;

  import mh_pkg::*;

  localparam int WATCHDOG_CYCLES = 200_000;

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;
  always #1.252 i_clk = ~i_clk;

  logic [15:0] awaddr;
  logic awvalid;
  logic awready;
  logic [31:0] wdata;
  logic [3:0] wstrb;
  logic wvalid;
  logic wready;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [15:0] araddr;
  logic arvalid;
  logic arready;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic rvalid;
  logic rready;

  logic enable;
  logic resume;
  logic init_done;
  logic cpl_halted;
  logic idle;
  logic [31:0] time_value;
  logic [6:0] irq_cause;
  logic irq;
  logic [39:0] desc_base;
  logic [3:0] desc_size;
  logic [12:0] desc_prod;
  logic [12:0] desc_cons;
  logic [39:0] cpl_base;
  logic [3:0] cpl_size;
  logic [12:0] cpl_prod;
  logic [12:0] cpl_cons;
  logic [39:0] harq_base;
  logic [23:0] harq_stride;
  logic [31:0] harq_size;
  logic cmd_valid;
  logic [10:0] cmd_proc;
  proc_cmd_e cmd_op;
  logic cmd_done;
  proc_entry_t cmd_entry;
  dec_cfg_t dec_cfg;
  logic parity_arm;
  logic parity_clear;
  logic [2:0] parity_inject;
  logic parity_done;
  car_cfg_t [3:0] car_cfg;
  logic [3:0] car_abort;
  logic [3:0] overrun;
  logic [3:0] underrun;
  logic [3:0][9:0] car_subframe;
  logic [3:0] car_subframe_valid;
  logic stat_job;
  logic stat_crc_fail;
  logic stat_killed;
  logic stat_cb;
  logic [7:0] qpp_idx;
  qpp_t qpp;
  logic [7:0] enc_qpp_idx;
  qpp_t enc_qpp;
  logic [6:0] slots_used;
  logic [1:0] stage_used;
  logic [1:0] inbuf_used;
  logic [2:0] cpl_queued;
  logic [31:0][4:0] colperm;
  logic [3:0][6:0] rv_col;
  logic [15:0][30:0] seed;
  logic [23:0] poly_a;
  logic [23:0] poly_b;
  logic [23:0] init_a;
  logic [23:0] init_b;

  mh_regs #(
      .ENABLE_256QAM(1'b1),
      .ENABLE_ENC(1'b1)
  ) dut (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_axil_awaddr(awaddr),
      .i_axil_awvalid(awvalid),
      .o_axil_awready(awready),
      .i_axil_wdata(wdata),
      .i_axil_wstrb(wstrb),
      .i_axil_wvalid(wvalid),
      .o_axil_wready(wready),
      .o_axil_bresp(bresp),
      .o_axil_bvalid(bvalid),
      .i_axil_bready(bready),
      .i_axil_araddr(araddr),
      .i_axil_arvalid(arvalid),
      .o_axil_arready(arready),
      .o_axil_rdata(rdata),
      .o_axil_rresp(rresp),
      .o_axil_rvalid(rvalid),
      .i_axil_rready(rready),
      .o_enable(enable),
      .o_resume(resume),
      .i_init_done(init_done),
      .i_cpl_halted(cpl_halted),
      .i_idle(idle),
      .o_time(time_value),
      .i_slots_used(slots_used),
      .i_stage_used(stage_used),
      .i_inbuf_used(inbuf_used),
      .i_cpl_queued(cpl_queued),
      .i_irq_cause(irq_cause),
      .o_irq(irq),
      .o_desc_base(desc_base),
      .o_desc_size(desc_size),
      .o_desc_prod(desc_prod),
      .i_desc_cons(desc_cons),
      .o_cpl_base(cpl_base),
      .o_cpl_size(cpl_size),
      .i_cpl_prod(cpl_prod),
      .o_cpl_cons(cpl_cons),
      .o_harq_base(harq_base),
      .o_harq_stride(harq_stride),
      .o_harq_size(harq_size),
      .o_cmd_valid(cmd_valid),
      .o_cmd_proc(cmd_proc),
      .o_cmd_op(cmd_op),
      .i_cmd_done(cmd_done),
      .i_cmd_entry(cmd_entry),
      .o_dec_cfg(dec_cfg),
      .o_parity_arm(parity_arm),
      .o_parity_clear(parity_clear),
      .o_parity_inject(parity_inject),
      .i_parity_done(parity_done),
      .o_car_cfg(car_cfg),
      .o_car_abort(car_abort),
      .i_overrun(overrun),
      .i_underrun(underrun),
      .i_car_subframe(car_subframe),
      .i_car_subframe_valid(car_subframe_valid),
      .i_stat_job(stat_job),
      .i_stat_crc_fail(stat_crc_fail),
      .i_stat_killed(stat_killed),
      .i_stat_cb(stat_cb),
      .i_qpp_idx(qpp_idx),
      .o_qpp(qpp),
      .i_enc_qpp_idx(enc_qpp_idx),
      .o_enc_qpp(enc_qpp),
      .o_colperm(colperm),
      .o_rv_col(rv_col),
      .o_seed(seed),
      .o_crc_poly_a(poly_a),
      .o_crc_poly_b(poly_b),
      .o_crc_init_a(init_a),
      .o_crc_init_b(init_b)
  );

  int errors = 0;
  int cycle = 0;

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  task automatic check(input string what, input logic [31:0] got, input logic [31:0] want);
    if (got !== want) begin
      errors++;
      $display("ERROR %s: got %08x want %08x", what, got, want);
    end
  endtask

  // axi4-lite master
  task automatic axil_write(input logic [15:0] addr, input logic [31:0] data,
                            input logic [3:0] strb = 4'hF);
    awaddr  <= addr;
    awvalid <= 1'b1;
    wdata   <= data;
    wstrb   <= strb;
    wvalid  <= 1'b1;
    do @(posedge i_clk); while (!(awready && wready));
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    bready  <= 1'b1;
    do @(posedge i_clk); while (!bvalid);
    check($sformatf("bresp %04x", addr), 32'(bresp), 32'd0);
    bready <= 1'b0;
  endtask

  task automatic axil_read(input logic [15:0] addr, output logic [31:0] data);
    araddr  <= addr;
    arvalid <= 1'b1;
    do @(posedge i_clk); while (!arready);
    arvalid <= 1'b0;
    rready  <= 1'b1;
    do @(posedge i_clk); while (!rvalid);
    data = rdata;
    check($sformatf("rresp %04x", addr), 32'(rresp), 32'd0);
    rready <= 1'b0;
  endtask

  task automatic expect_read(input logic [15:0] addr, input logic [31:0] want);
    logic [31:0] got;
    axil_read(addr, got);
    check($sformatf("read %04x", addr), got, want);
  endtask

  // register list from the interface specification: address, reset value, writable mask
  typedef struct {
    logic [15:0] addr;
    logic [31:0] reset;
    logic [31:0] rw_mask;
    string name;
  } reg_spec_t;

  reg_spec_t rw_regs[$];

  task automatic add_rw(input string name, input logic [15:0] addr, input logic [31:0] reset,
                        input logic [31:0] mask);
    reg_spec_t r;
    r.name = name;
    r.addr = addr;
    r.reset = reset;
    r.rw_mask = mask;
    rw_regs.push_back(r);
  endtask

  initial begin
    add_rw("CTRL", 16'h0008, 32'h0, 32'h1);
    add_rw("IRQ_ENABLE", 16'h0014, 32'h0, 32'h7F);
    add_rw("DESC_BASE_LO", 16'h0020, 32'h0, 32'hFFFF_FFE0);
    add_rw("DESC_BASE_HI", 16'h0024, 32'h0, 32'hFF);
    add_rw("DESC_SIZE", 16'h0028, 32'h1, 32'hF);
    add_rw("DESC_PROD", 16'h002C, 32'h0, 32'h1FFF);
    add_rw("CPL_BASE_LO", 16'h0034, 32'h0, 32'hFFFF_FFE0);
    add_rw("CPL_BASE_HI", 16'h0038, 32'h0, 32'hFF);
    add_rw("CPL_SIZE", 16'h003C, 32'h1, 32'hF);
    add_rw("CPL_CONS", 16'h0044, 32'h0, 32'h1FFF);
    add_rw("HARQ_BASE_LO", 16'h0050, 32'h0, 32'hFFFF_FE00);
    add_rw("HARQ_BASE_HI", 16'h0054, 32'h0, 32'hFF);
    add_rw("HARQ_STRIDE", 16'h0058, 32'h0, 32'h00FF_FE00);
    add_rw("HARQ_SIZE", 16'h005C, 32'h0, 32'hFFFF_FE00);
    // the field text gives cap 6, scale 6, early stop on; the hex value 0x00010604 in the
    // register table disagrees with it in the cap field
    add_rw("DEC_CTRL", 16'h0070, 32'h0001_0606, 32'h0001_0F0F);
    add_rw("DEC_WATCHDOG", 16'h0074, 32'h000F_FFFF, 32'h000F_FFFF);
    add_rw("PARITY_INJECT", 16'h0078, 32'h0, 32'h0000_0103);
    add_rw("CRC_POLY_A", 16'h0200, 32'h0086_4CFB, 32'h00FF_FFFF);
    add_rw("CRC_POLY_B", 16'h0204, 32'h0080_0063, 32'h00FF_FFFF);
    add_rw("CRC_INIT_A", 16'h0208, 32'h00FF_FFFF, 32'h00FF_FFFF);
    add_rw("CRC_INIT_B", 16'h020C, 32'h00FF_FFFF, 32'h00FF_FFFF);
    for (int c = 0; c < 4; c++) begin
      logic [15:0] b;
      b = 16'h0080 + 16'(32 * c);
      add_rw($sformatf("CAR_CTRL%0d", c), b + 16'h0, 32'h0, 32'h1);
      add_rw($sformatf("CAR_CP%0d", c), b + 16'h4, 32'h0090_00A0, 32'h01FF_01FF);
      add_rw($sformatf("CAR_TOFF%0d", c), b + 16'h8, 32'h0, 32'h7FF);
      add_rw($sformatf("CAR_NCO%0d", c), b + 16'hC, 32'h0, 32'hFFFF_FFFF);
      add_rw($sformatf("CAR_GAP%0d", c), b + 16'h10, 32'h0100, 32'hFFFF);
    end
  end

  // read-only registers and their reset values (inputs held at zero)
  typedef struct {
    logic [15:0] addr;
    logic [31:0] reset;
    string name;
  } ro_spec_t;

  ro_spec_t ro_regs[$];

  task automatic add_ro(input string name, input logic [15:0] addr, input logic [31:0] reset);
    ro_spec_t r;
    r.name  = name;
    r.addr  = addr;
    r.reset = reset;
    ro_regs.push_back(r);
  endtask

  initial begin
    add_ro("ID", 16'h0000, 32'h4D48_4244);
    // 256qam, encoder, 16 engines, 2^11 processes, 64 slots
    add_ro("BUILD", 16'h0004, 32'h400B_1003);
    add_ro("STATUS", 16'h000C, 32'h0);
    add_ro("IRQ_STATUS", 16'h0010, 32'h0);
    add_ro("DESC_CONS", 16'h0030, 32'h0);
    add_ro("CPL_PROD", 16'h0040, 32'h0);
    add_ro("PROC_CMD", 16'h0060, 32'h0);
    add_ro("PROC_STATUS", 16'h0064, 32'h0);
    add_ro("PROC_TB_SIZE", 16'h0068, 32'h0);
    add_ro("STAT_JOBS", 16'h0100, 32'h0);
    add_ro("STAT_CRC_FAIL", 16'h0104, 32'h0);
    add_ro("STAT_KILLED", 16'h0108, 32'h0);
    add_ro("STAT_CB", 16'h010C, 32'h0);
    add_ro("QUEUE_LEVEL", 16'h001C, 32'h0);
    for (int c = 0; c < 4; c++) begin
      add_ro($sformatf("CAR_STATUS%0d", c), 16'h0094 + 16'(32 * c), 32'h0);
      add_ro($sformatf("CAR_SUBFRAME%0d", c), 16'h0098 + 16'(32 * c), 32'h0);
    end
  end

  // one-cycle event pulses, driven on the falling edge: 0 job, 1 crc fail, 2 killed,
  // 3 code block, 4 command done
  int pulse_req[5] = '{0, 0, 0, 0, 0};

  always @(negedge i_clk) begin
    stat_job <= pulse_req[0] > 0;
    stat_crc_fail <= pulse_req[1] > 0;
    stat_killed <= pulse_req[2] > 0;
    stat_cb <= pulse_req[3] > 0;
    cmd_done <= pulse_req[4] > 0;
    for (int k = 0; k < 5; k++) if (pulse_req[k] > 0) pulse_req[k]--;
  end

  task automatic pulse(input int which);
    pulse_req[which]++;
    while (pulse_req[which] != 0) @(posedge i_clk);
    @(posedge i_clk);
  endtask

  // Stand-ins for the staging, decoder input and extrinsic memories. Each holds an injection
  // from its hand-over until the register withdraws it or a write of that memory stores it.
  // store_on_write makes a memory write in the cycle in which a register write applies.
  logic [2:0] held;
  logic [2:0] store_req = '0;
  logic [2:0] store_on_write = '0;
  logic [2:0] store;
  int used[3] = '{0, 0, 0};

  assign store = store_req | (parity_clear ? store_on_write : 3'b000);
  assign parity_done = |(held & store);

  always @(posedge i_clk) begin
    for (int m = 0; m < 3; m++) begin
      if (i_rst_n && held[m] && store[m]) used[m]++;
      if (!i_rst_n) held[m] <= 1'b0;
      else if (parity_inject[m]) held[m] <= 1'b1;
      else if (parity_clear || store[m]) held[m] <= 1'b0;
    end
    if (i_rst_n && (parity_arm !== |held)) begin
      errors++;
      $display("ERROR cycle %0d: parity arm %b with memories holding %b", cycle, parity_arm, held);
    end
    if (i_rst_n && !$onehot0(held)) begin
      errors++;
      $display("ERROR cycle %0d: memories holding %b", cycle, held);
    end
  end

  task automatic store_in(input int m);
    @(negedge i_clk);
    store_req[m] = 1'b1;
    @(negedge i_clk);
    store_req[m] = 1'b0;
  endtask

  task automatic parity_write(input logic [31:0] data, input logic [3:0] strb = 4'hF,
                              input int store_mem = -1);
    store_on_write = (store_mem >= 0) ? 3'(1 << store_mem) : 3'b000;
    axil_write(16'h0078, data, strb);
    store_on_write = '0;
  endtask

  task automatic expect_parity(input string what, input logic [2:0] want_held,
                               input logic [31:0] want_read, input int want_used[3]);
    check({what, ": held"}, 32'(held), 32'(want_held));
    for (int m = 0; m < 3; m++) check($sformatf("%s: used %0d", what, m), used[m], want_used[m]);
    expect_read(16'h0078, want_read);
  endtask

  logic [31:0] value;
  logic [31:0] value2;
  bit second_taken;
  logic [6:0] rv_model[4];
  logic [4:0] colperm_model[32];
  logic [30:0] seed_model[16];
  logic [12:0] f1_model[188];
  logic [12:0] f2_model[188];
  logic [15:0] unmapped[13] = '{
      16'h0114,
      16'h004C,
      16'h006C,
      16'h007C,
      16'h009C,
      16'h0110,
      16'h01FC,
      16'h0220,
      16'h0340,
      16'h06F0,
      16'h07FC,
      16'h0800,
      16'hFFFC
  };
  int resume_seen;
  int abort_seen;
  int cmd_seen;

  always @(posedge i_clk) begin
    if (resume) resume_seen++;
    if (car_abort != 0) abort_seen++;
    if (cmd_valid) cmd_seen++;
  end

  initial begin
    awvalid = 1'b0;
    wvalid = 1'b0;
    bready = 1'b0;
    arvalid = 1'b0;
    rready = 1'b0;
    awaddr = '0;
    araddr = '0;
    wdata = '0;
    wstrb = '0;
    init_done = 1'b0;
    cpl_halted = 1'b0;
    idle = 1'b0;
    irq_cause = '0;
    desc_cons = '0;
    cpl_prod = '0;
    cmd_entry = '0;
    overrun = '0;
    underrun = '0;
    car_subframe = '0;
    car_subframe_valid = '0;
    qpp_idx = '0;
    enc_qpp_idx = '0;
    slots_used = '0;
    stage_used = '0;
    inbuf_used = '0;
    cpl_queued = '0;

    // no ready or valid while in reset, even with requests pending
    repeat (3) @(posedge i_clk);
    awvalid <= 1'b1;
    wvalid  <= 1'b1;
    arvalid <= 1'b1;
    awaddr  <= 16'h0014;
    wdata   <= 32'h7F;
    wstrb   <= 4'hF;
    araddr  <= 16'h0000;
    repeat (3) begin
      @(posedge i_clk);
      if (awready || wready || arready || bvalid || rvalid) begin
        errors++;
        $display("ERROR handshake while in reset");
      end
    end

    // access in the first cycle after reset: requests are already up when reset ends
    i_rst_n <= 1'b1;
    @(posedge i_clk);
    check("arready first cycle", 32'(arready), 32'd1);
    check("awready first cycle", 32'(awready), 32'd1);
    arvalid <= 1'b0;
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    rready  <= 1'b1;
    bready  <= 1'b1;
    do @(posedge i_clk); while (!rvalid);
    check("first read ID", rdata, 32'h4D48_4244);
    while (!bvalid) @(posedge i_clk);
    @(posedge i_clk);
    rready <= 1'b0;
    bready <= 1'b0;
    expect_read(16'h0014, 32'h7F);
    axil_write(16'h0014, 32'h0);

    // reset values
    foreach (rw_regs[i]) expect_read(rw_regs[i].addr, rw_regs[i].reset);
    foreach (ro_regs[i]) expect_read(ro_regs[i].addr, ro_regs[i].reset);
    check("poly_a out", 32'(poly_a), 32'h86_4CFB);
    check("poly_b out", 32'(poly_b), 32'h80_0063);
    check("init_a out", 32'(init_a), 32'hFF_FFFF);
    check("init_b out", 32'(init_b), 32'hFF_FFFF);
    check("dec cap", 32'(dec_cfg.iter_cap), 32'd6);
    check("dec scale", 32'(dec_cfg.ext_scale), 32'd6);
    check("dec early", 32'(dec_cfg.early_stop), 32'd1);
    check("dec watchdog", 32'(dec_cfg.watchdog), 32'hF_FFFF);
    check("cp long", 32'(car_cfg[2].cp_long), 32'd160);
    check("cp short", 32'(car_cfg[2].cp_short), 32'd144);
    check("gap", 32'(car_cfg[3].underrun_gap), 32'd256);

    // rw fields: all ones, then zeros, then a pattern; unused bits read zero
    foreach (rw_regs[i]) begin
      logic [31:0] want;
      axil_write(rw_regs[i].addr, 32'hFFFF_FFFF);
      want = rw_regs[i].rw_mask;
      // memory 3 arms nothing
      if (rw_regs[i].addr == 16'h0078) want = 32'h3;
      expect_read(rw_regs[i].addr, want);
      axil_write(rw_regs[i].addr, 32'h0);
      want = 32'h0;
      // an iteration cap of 0 reads back as 1
      if (rw_regs[i].addr == 16'h0070) want = 32'h1;
      expect_read(rw_regs[i].addr, want);
      axil_write(rw_regs[i].addr, 32'hA5C3_5A3C);
      want = 32'hA5C3_5A3C & rw_regs[i].rw_mask;
      expect_read(rw_regs[i].addr, want);
    end

    // outputs follow the registers
    axil_write(16'h0020, 32'h1234_5660);
    axil_write(16'h0024, 32'h0000_00AB);
    check("desc base", 32'(desc_base >> 8), 32'hAB12_3456);
    check("desc base low", 32'(desc_base[7:0]), 32'h60);
    axil_write(16'h0050, 32'hFFFF_FFFF);
    axil_write(16'h0054, 32'h0000_0001);
    check("harq base", 32'(harq_base >> 8), 32'h01FF_FFFE);
    check("harq base low", 32'(harq_base[7:0]), 32'h00);
    axil_write(16'h0058, 32'h0000_7000);
    check("harq stride", 32'(harq_stride), 32'h7000);
    axil_write(16'h005C, 32'h1000_0200);
    check("harq size", harq_size, 32'h1000_0200);
    // a write to another register leaves HARQ_STRIDE alone
    expect_read(16'h0058, 32'h0000_7000);
    check("harq stride after other writes", 32'(harq_stride), 32'h7000);
    axil_write(16'h00C8, 32'h0000_0400);
    check("toff sign", 32'(unsigned'(car_cfg[2].timing_offset)), 32'h0000_FC00);
    axil_write(16'h00AC, 32'hDEAD_BEEF);
    check("nco", car_cfg[1].nco_freq, 32'hDEAD_BEEF);
    axil_write(16'h0208, 32'h0012_3456);
    axil_write(16'h020C, 32'h0065_4321);
    check("init_a", 32'(init_a), 32'h12_3456);
    check("init_b", 32'(init_b), 32'h65_4321);

    // byte strobes
    axil_write(16'h008C, 32'h1111_1111);
    axil_write(16'h008C, 32'h2222_2222, 4'b0100);
    expect_read(16'h008C, 32'h1122_1111);

    // a strobe that leaves out the byte of a field keeps the field
    axil_write(16'h0008, 32'h1);
    axil_write(16'h0008, 32'h0, 4'b1110);
    expect_read(16'h0008, 32'h1);
    axil_write(16'h0008, 32'h0);
    axil_write(16'h0070, 32'h0001_0A03);
    axil_write(16'h0070, 32'h0000_0000, 4'b1001);
    expect_read(16'h0070, 32'h0001_0A01);
    axil_write(16'h0070, 32'h0000_0000, 4'b0010);
    expect_read(16'h0070, 32'h0001_0001);
    axil_write(16'h0070, 32'h0001_0606);
    axil_write(16'h0078, 32'h0000_0100, 4'b1101);
    expect_read(16'h0078, 32'h0000_0000);
    axil_write(16'h0078, 32'h0000_0100);
    axil_write(16'h0078, 32'h0000_0000, 4'b1101);
    expect_read(16'h0078, 32'h0000_0100);
    axil_write(16'h0078, 32'h0000_0000);

    // a second read arrives while the first one's data is held by RREADY low
    araddr  <= 16'h0000;
    arvalid <= 1'b1;
    do @(posedge i_clk); while (!arready);
    araddr <= 16'h0058;
    second_taken = 0;
    do @(posedge i_clk); while (!rvalid);
    repeat (4) begin
      if (!second_taken && arready) begin
        second_taken = 1;
        arvalid <= 1'b0;
      end
      @(posedge i_clk);
      check("first read held", {31'd0, rvalid}, 32'd1);
      check("first read data held", rdata, 32'h4D48_4244);
    end
    rready <= 1'b1;
    @(posedge i_clk);
    while (!second_taken) begin
      @(posedge i_clk);
      if (arready) begin
        second_taken = 1;
        arvalid <= 1'b0;
      end
    end
    while (!rvalid) @(posedge i_clk);
    check("second read", rdata, 32'h0000_7000);
    rready <= 1'b0;
    @(posedge i_clk);

    // read-only registers ignore writes
    foreach (ro_regs[i]) begin
      if (ro_regs[i].name.substr(0, 9) == "CAR_STATUS") continue;
      if (ro_regs[i].name == "IRQ_STATUS" || ro_regs[i].name == "PROC_CMD") continue;
      axil_write(ro_regs[i].addr, 32'hFFFF_FFFF);
      expect_read(ro_regs[i].addr, ro_regs[i].reset);
    end
    check("no command from writes before init", 32'(cmd_seen), 32'd0);

    // status and index inputs
    init_done = 1'b1;
    cpl_halted = 1'b1;
    idle = 1'b1;
    desc_cons = 13'h1ABC;
    cpl_prod = 13'h0123;
    car_subframe[1] = 10'h2A5;
    car_subframe_valid[1] = 1'b1;
    expect_read(16'h000C, 32'h7);
    expect_read(16'h0030, 32'h1ABC);
    expect_read(16'h0040, 32'h0123);
    expect_read(16'h00B8, 32'h0001_02A5);
    expect_read(16'h0098, 32'h0);

    // time counts every cycle
    axil_read(16'h0018, value);
    axil_read(16'h0018, value2);
    if (value2 - value == 0 || value2 - value > 10) begin
      errors++;
      $display("ERROR time step %0d", value2 - value);
    end
    if (time_value == 0) begin
      errors++;
      $display("ERROR time output");
    end

    // w1s pulses
    resume_seen = 0;
    axil_write(16'h0008, 32'h3);
    repeat (2) @(posedge i_clk);
    check("resume pulses", 32'(resume_seen), 32'd1);
    expect_read(16'h0008, 32'h1);
    check("enable out", 32'(enable), 32'd1);
    axil_write(16'h0008, 32'h0);
    abort_seen = 0;
    axil_write(16'h00E0, 32'h3);
    repeat (2) @(posedge i_clk);
    check("abort pulses", 32'(abort_seen), 32'd1);
    expect_read(16'h00E0, 32'h1);
    check("car enable out", 32'(car_cfg[3].enable), 32'd1);

    // irq status w1c and o_irq
    axil_write(16'h0014, 32'h0);
    irq_cause = 7'b1000011;
    @(posedge i_clk);
    irq_cause  = 7'b0;
    overrun[2] = 1'b1;
    @(posedge i_clk);
    overrun[2]  = 1'b0;
    underrun[0] = 1'b1;
    @(posedge i_clk);
    underrun[0] = 1'b0;
    expect_read(16'h0010, 32'h4F);
    expect_read(16'h00D4, 32'h1);
    expect_read(16'h0094, 32'h2);
    check("irq off while disabled", 32'(irq), 32'd0);
    axil_write(16'h0014, 32'h40);
    repeat (2) @(posedge i_clk);
    check("irq on", 32'(irq), 32'd1);
    axil_write(16'h0010, 32'h41);
    expect_read(16'h0010, 32'h0E);
    repeat (2) @(posedge i_clk);
    check("irq off after clear", 32'(irq), 32'd0);
    axil_write(16'h0010, 32'hFF);
    expect_read(16'h0010, 32'h0);
    axil_write(16'h00D4, 32'h2);
    expect_read(16'h00D4, 32'h1);
    axil_write(16'h00D4, 32'h1);
    expect_read(16'h00D4, 32'h0);
    axil_write(16'h0094, 32'h3);
    expect_read(16'h0094, 32'h0);
    axil_write(16'h0014, 32'h0);

    // process command
    cmd_seen = 0;
    axil_write(16'h0060, 32'h0000_2123);
    @(posedge i_clk);
    check("cmd issued", 32'(cmd_seen), 32'd1);
    check("cmd proc", 32'(cmd_proc), 32'h123);
    check("cmd op", 32'(cmd_op), 32'd2);
    expect_read(16'h0064, 32'h1);
    axil_write(16'h0060, 32'h0000_3005);
    @(posedge i_clk);
    check("cmd dropped while busy", 32'(cmd_seen), 32'd1);
    cmd_entry.valid = 1'b1;
    cmd_entry.owned = 1'b1;
    cmd_entry.owner = 6'd45;
    cmd_entry.ndi = 1'b1;
    cmd_entry.disabled = 1'b0;
    cmd_entry.error_mark = 1'b1;
    cmd_entry.invalidate_at_release = 1'b1;
    cmd_entry.tb_size = 18'h2_A5A8;
    pulse(4);
    // busy 0, valid, owned, owner 45, ndi, error mark, invalidate
    expect_read(16'h0064, 32'h0000_1B6E);
    expect_read(16'h0068, 32'h0002_A5A8);
    expect_read(16'h0010, 32'h20);
    axil_write(16'h0010, 32'h20);
    axil_write(16'h0060, 32'h0000_1005);
    @(posedge i_clk);
    check("cmd after done", 32'(cmd_seen), 32'd2);
    check("cmd op flush", 32'(cmd_op), 32'd1);
    pulse(4);

    // parity injection: arm, then a write of the named memory stores it
    parity_write(32'h0000_0000);
    used = '{0, 0, 0};
    parity_write(32'h0000_0102);
    expect_parity("arm extrinsic", 3'b100, 32'h0000_0102, '{0, 0, 0});
    store_in(1);
    expect_parity("store in another memory", 3'b100, 32'h0000_0102, '{0, 0, 0});
    store_in(2);
    expect_parity("stored", 3'b000, 32'h0000_0002, '{0, 0, 1});
    store_in(2);
    expect_parity("store with nothing held", 3'b000, 32'h0000_0002, '{0, 0, 1});

    // cancel
    parity_write(32'h0000_0101);
    expect_parity("arm input", 3'b010, 32'h0000_0101, '{0, 0, 1});
    parity_write(32'h0000_0001);
    expect_parity("cancel", 3'b000, 32'h0000_0001, '{0, 0, 1});
    store_in(1);
    expect_parity("store after cancel", 3'b000, 32'h0000_0001, '{0, 0, 1});

    // move to another memory and to memory 3
    parity_write(32'h0000_0100);
    parity_write(32'h0000_0102);
    expect_parity("move staging to extrinsic", 3'b100, 32'h0000_0102, '{0, 0, 1});
    store_in(0);
    expect_parity("store in the old memory", 3'b100, 32'h0000_0102, '{0, 0, 1});
    store_in(2);
    expect_parity("store in the new memory", 3'b000, 32'h0000_0002, '{0, 0, 2});
    parity_write(32'h0000_0101);
    parity_write(32'h0000_0103);
    expect_parity("move to memory 3", 3'b000, 32'h0000_0003, '{0, 0, 2});
    parity_write(32'h0000_0103);
    expect_parity("memory 3 from idle", 3'b000, 32'h0000_0003, '{0, 0, 2});

    // a re-arm of the same memory leaves one injection
    parity_write(32'h0000_0100);
    parity_write(32'h0000_0100);
    expect_parity("re-arm", 3'b001, 32'h0000_0100, '{0, 0, 2});
    store_in(0);
    store_in(0);
    expect_parity("two stores after a re-arm", 3'b000, 32'h0000_0000, '{1, 0, 2});

    // register writes in the cycle of the injected write: the store keeps its injection and the
    // write applies after it
    parity_write(32'h0000_0101);
    parity_write(32'h0000_0100, 4'hF, 1);
    expect_parity("move with the store", 3'b001, 32'h0000_0100, '{1, 1, 2});
    parity_write(32'h0000_0000, 4'hF, 0);
    expect_parity("cancel with the store", 3'b000, 32'h0000_0000, '{2, 1, 2});
    parity_write(32'h0000_0102);
    parity_write(32'h0000_0102, 4'hF, 2);
    expect_parity("re-arm with the store", 3'b100, 32'h0000_0102, '{2, 1, 3});
    store_in(2);
    expect_parity("store after a re-arm with the store", 3'b000, 32'h0000_0002, '{2, 1, 4});
    parity_write(32'h0000_0101);
    parity_write(32'h0000_0100, 4'hF, 0);
    expect_parity("store in a memory that holds nothing", 3'b001, 32'h0000_0100, '{2, 1, 4});

    // byte 1 not strobed keeps bit 8 as it reads in the cycle of the write
    parity_write(32'h0000_0102, 4'b0001);
    expect_parity("move without byte 1", 3'b100, 32'h0000_0102, '{2, 1, 4});
    parity_write(32'h0000_0000, 4'b0010);
    expect_parity("cancel without byte 0", 3'b000, 32'h0000_0002, '{2, 1, 4});
    parity_write(32'h0000_0101);
    parity_write(32'h0000_0000, 4'b0001, 1);
    expect_parity("byte 0 only with the store", 3'b001, 32'h0000_0100, '{2, 2, 4});
    parity_write(32'h0000_0000);
    expect_parity("cancel", 3'b000, 32'h0000_0000, '{2, 2, 4});

    // statistics
    repeat (5) pulse(0);
    repeat (3) pulse(1);
    repeat (7) pulse(2);
    repeat (9) pulse(3);
    expect_read(16'h0100, 32'd5);
    expect_read(16'h0104, 32'd3);
    expect_read(16'h0108, 32'd7);
    expect_read(16'h010C, 32'd9);

    // unmapped addresses read zero and ignore writes
    foreach (unmapped[i]) begin
      axil_write(unmapped[i], 32'hFFFF_FFFF);
      expect_read(unmapped[i], 32'h0);
    end

    // tables
    for (int v = 0; v < 4; v++) begin
      rv_model[v] = 7'($urandom);
      axil_write(16'h0210 + 16'(4 * v), $urandom & 32'hFFFF_FF80 | 32'(rv_model[v]));
    end
    for (int i = 0; i < 32; i++) begin
      colperm_model[i] = 5'($urandom);
      axil_write(16'h0280 + 16'(4 * i), $urandom & 32'hFFFF_FFE0 | 32'(colperm_model[i]));
    end
    for (int i = 0; i < 16; i++) begin
      seed_model[i] = 31'($urandom);
      axil_write(16'h0300 + 16'(4 * i), {1'b1, seed_model[i]});
    end
    for (int i = 0; i < 188; i++) begin
      f1_model[i] = 13'($urandom);
      f2_model[i] = 13'($urandom);
      axil_write(16'h0400 + 16'(4 * i), {3'b111, f2_model[i], 3'b111, f1_model[i]});
    end
    for (int v = 0; v < 4; v++) begin
      expect_read(16'h0210 + 16'(4 * v), 32'(rv_model[v]));
      check($sformatf("rv_col out %0d", v), 32'(rv_col[v]), 32'(rv_model[v]));
    end
    for (int i = 0; i < 32; i++) begin
      expect_read(16'h0280 + 16'(4 * i), 32'(colperm_model[i]));
      check($sformatf("colperm out %0d", i), 32'(colperm[i]), 32'(colperm_model[i]));
    end
    for (int i = 0; i < 16; i++) begin
      expect_read(16'h0300 + 16'(4 * i), 32'(seed_model[i]));
      check($sformatf("seed out %0d", i), 32'(seed[i]), 32'(seed_model[i]));
    end
    for (int i = 0; i < 188; i++) begin
      expect_read(16'h0400 + 16'(4 * i), {3'b0, f2_model[i], 3'b0, f1_model[i]});
      qpp_idx = 8'(i);
      enc_qpp_idx = 8'(187 - i);
      #0.1;
      check($sformatf("qpp f1 %0d", i), 32'(qpp.f1), 32'(f1_model[i]));
      check($sformatf("qpp f2 %0d", i), 32'(qpp.f2), 32'(f2_model[i]));
      check($sformatf("encoder qpp f1 %0d", 187 - i), 32'(enc_qpp.f1), 32'(f1_model[187-i]));
      check($sformatf("encoder qpp f2 %0d", 187 - i), 32'(enc_qpp.f2), 32'(f2_model[187-i]));
    end

    // queue levels: each field from its own input
    slots_used = 7'd64;
    stage_used = 2'd2;
    inbuf_used = 2'd1;
    cpl_queued = 3'd4;
    expect_read(16'h001C, 32'h0004_1240);
    slots_used = 7'd37;
    stage_used = 2'd1;
    inbuf_used = 2'd2;
    cpl_queued = 3'd3;
    expect_read(16'h001C, 32'h0003_2125);
    slots_used = '0;
    stage_used = '0;
    inbuf_used = '0;
    cpl_queued = '0;

    // reset in mid-traffic: a read and a write in flight, then registers back to reset values
    // while the tables keep their contents
    axil_write(16'h0028, 32'h7);
    araddr  <= 16'h0000;
    arvalid <= 1'b1;
    @(posedge i_clk);
    arvalid <= 1'b0;
    i_rst_n <= 1'b0;
    @(posedge i_clk);
    if (rvalid || bvalid || arready || awready) begin
      errors++;
      $display("ERROR valid or ready in reset");
    end
    @(posedge i_clk);
    if (rvalid || bvalid || arready || awready) begin
      errors++;
      $display("ERROR valid or ready in reset");
    end
    araddr  <= 16'h0028;
    arvalid <= 1'b1;
    i_rst_n <= 1'b1;
    @(posedge i_clk);
    check("arready first cycle after second reset", 32'(arready), 32'd1);
    arvalid <= 1'b0;
    rready  <= 1'b1;
    do @(posedge i_clk); while (!rvalid);
    check("DESC_SIZE after reset", rdata, 32'h1);
    rready <= 1'b0;
    @(posedge i_clk);
    foreach (rw_regs[i]) expect_read(rw_regs[i].addr, rw_regs[i].reset);
    expect_read(16'h0100, 32'h0);
    expect_read(16'h0300 + 16'(4 * 5), 32'(seed_model[5]));

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
