module tb_mh_bdm #(
    parameter bit ENABLE_256QAM = 1'b1,
    parameter bit ENABLE_ENC = 1'b1
);
  import mh_pkg::*;
  import mh_tb_pkg::*;

  localparam int RING_ENTRY = 32;
  localparam int AXIL_TIMEOUT = 2000;
  localparam int INIT_TIMEOUT = 21000;
  localparam int IDLE_TIMEOUT = 10000;
  localparam int FIRST_ACCESS_LIMIT = 64;
  localparam logic [255:0] POISON = {8{32'hC0DEDEAD}};
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam int NO_COMPLETION = 255;
  localparam longint RECOVERY_LIMIT = 4000;
  localparam logic [1:0] REQUESTER_OUTPUT = 2'd2;

  // settings
  string case_dir = "case";
  int sample_period = 13;
  longint max_cycles = 2_000_000;
  int dram_latency = 120;
  int dram_latency_max = 0;
  int backpressure = 0;
  longint reset_at = -1;
  bit reset_when_busy = 1'b0;
  int desc_log2 = 5;
  int cpl_log2 = 3;
  logic [AXI_ADDR_W-1:0] desc_base = 40'hF0_0000_0000;
  logic [AXI_ADDR_W-1:0] cpl_base = 40'hF0_0010_0000;
  int poll_interval = 2000;
  int selftest = 0;
  int seed = 1;
  string dump_dir = "";
  bit keep_going = 1'b0;
  bit reg_reset_only = 1'b0;
  bit reg_reset_done = 1'b0;
  longint reset_release = 0;

  // clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;
  always @(posedge clk) tb_cycle++;

  // host side of the ports
  logic [N_CARRIERS-1:0] car_tvalid = '0;
  logic [N_CARRIERS-1:0][31:0] car_tdata = '0;
  logic [N_CARRIERS-1:0][TUSER_W-1:0] car_tuser = '0;
  logic [AXIL_ADDR_W-1:0] axil_awaddr = '0;
  logic axil_awvalid = 1'b0;
  logic [AXIL_DATA_W-1:0] axil_wdata = '0;
  logic [3:0] axil_wstrb = '0;
  logic axil_wvalid = 1'b0;
  logic axil_bready = 1'b0;
  logic [AXIL_ADDR_W-1:0] axil_araddr = '0;
  logic axil_arvalid = 1'b0;
  logic axil_rready = 1'b0;

  // block side of the ports, from the design or the stand-in
  typedef struct packed {
    logic [N_CARRIERS-1:0] car_tready;
    logic axil_awready;
    logic axil_wready;
    logic [1:0] axil_bresp;
    logic axil_bvalid;
    logic axil_arready;
    logic [AXIL_DATA_W-1:0] axil_rdata;
    logic [1:0] axil_rresp;
    logic axil_rvalid;
    logic [AXI_ID_W-1:0] awid;
    logic [AXI_ADDR_W-1:0] awaddr;
    logic [7:0] awlen;
    logic [2:0] awsize;
    logic [1:0] awburst;
    logic awvalid;
    logic [AXI_DATA_W-1:0] wdata;
    logic [AXI_STRB_W-1:0] wstrb;
    logic wlast;
    logic wvalid;
    logic bready;
    logic [AXI_ID_W-1:0] arid;
    logic [AXI_ADDR_W-1:0] araddr;
    logic [7:0] arlen;
    logic [2:0] arsize;
    logic [1:0] arburst;
    logic arvalid;
    logic rready;
    logic irq;
  } block_out_t;

  block_out_t dut_out;
  block_out_t standin_out;
  block_out_t blk;
  logic use_standin = 1'b0;
  assign blk = use_standin ? standin_out : dut_out;

  // memory side
  logic axi_awready;
  logic axi_wready;
  logic [AXI_ID_W-1:0] axi_bid;
  logic [1:0] axi_bresp;
  logic axi_bvalid;
  logic axi_arready;
  logic [AXI_ID_W-1:0] axi_rid;
  logic [AXI_DATA_W-1:0] axi_rdata;
  logic [1:0] axi_rresp;
  logic axi_rlast;
  logic axi_rvalid;

  mh_bdm #(
      .ENABLE_256QAM(ENABLE_256QAM),
      .ENABLE_ENC   (ENABLE_ENC)
  ) u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n && !use_standin),
      .i_car_tvalid  (car_tvalid),
      .o_car_tready  (dut_out.car_tready),
      .i_car_tdata   (car_tdata),
      .i_car_tuser   (car_tuser),
      .i_axil_awaddr (axil_awaddr),
      .i_axil_awvalid(axil_awvalid && !use_standin),
      .o_axil_awready(dut_out.axil_awready),
      .i_axil_wdata  (axil_wdata),
      .i_axil_wstrb  (axil_wstrb),
      .i_axil_wvalid (axil_wvalid && !use_standin),
      .o_axil_wready (dut_out.axil_wready),
      .o_axil_bresp  (dut_out.axil_bresp),
      .o_axil_bvalid (dut_out.axil_bvalid),
      .i_axil_bready (axil_bready),
      .i_axil_araddr (axil_araddr),
      .i_axil_arvalid(axil_arvalid && !use_standin),
      .o_axil_arready(dut_out.axil_arready),
      .o_axil_rdata  (dut_out.axil_rdata),
      .o_axil_rresp  (dut_out.axil_rresp),
      .o_axil_rvalid (dut_out.axil_rvalid),
      .i_axil_rready (axil_rready),
      .o_axi_awid    (dut_out.awid),
      .o_axi_awaddr  (dut_out.awaddr),
      .o_axi_awlen   (dut_out.awlen),
      .o_axi_awsize  (dut_out.awsize),
      .o_axi_awburst (dut_out.awburst),
      .o_axi_awvalid (dut_out.awvalid),
      .i_axi_awready (axi_awready && !use_standin),
      .o_axi_wdata   (dut_out.wdata),
      .o_axi_wstrb   (dut_out.wstrb),
      .o_axi_wlast   (dut_out.wlast),
      .o_axi_wvalid  (dut_out.wvalid),
      .i_axi_wready  (axi_wready && !use_standin),
      .i_axi_bid     (axi_bid),
      .i_axi_bresp   (axi_bresp),
      .i_axi_bvalid  (axi_bvalid && !use_standin),
      .o_axi_bready  (dut_out.bready),
      .o_axi_arid    (dut_out.arid),
      .o_axi_araddr  (dut_out.araddr),
      .o_axi_arlen   (dut_out.arlen),
      .o_axi_arsize  (dut_out.arsize),
      .o_axi_arburst (dut_out.arburst),
      .o_axi_arvalid (dut_out.arvalid),
      .i_axi_arready (axi_arready && !use_standin),
      .i_axi_rid     (axi_rid),
      .i_axi_rdata   (axi_rdata),
      .i_axi_rresp   (axi_rresp),
      .i_axi_rlast   (axi_rlast),
      .i_axi_rvalid  (axi_rvalid && !use_standin),
      .o_axi_rready  (dut_out.rready),
      .o_irq         (dut_out.irq)
  );

  mh_tb_standin u_standin (
      .i_clk         (clk),
      .i_rst_n       (rst_n && use_standin),
      .i_car_tvalid  (car_tvalid),
      .o_car_tready  (standin_out.car_tready),
      .i_car_tdata   (car_tdata),
      .i_car_tuser   (car_tuser),
      .i_axil_awaddr (axil_awaddr),
      .i_axil_awvalid(axil_awvalid && use_standin),
      .o_axil_awready(standin_out.axil_awready),
      .i_axil_wdata  (axil_wdata),
      .i_axil_wstrb  (axil_wstrb),
      .i_axil_wvalid (axil_wvalid && use_standin),
      .o_axil_wready (standin_out.axil_wready),
      .o_axil_bresp  (standin_out.axil_bresp),
      .o_axil_bvalid (standin_out.axil_bvalid),
      .i_axil_bready (axil_bready),
      .i_axil_araddr (axil_araddr),
      .i_axil_arvalid(axil_arvalid && use_standin),
      .o_axil_arready(standin_out.axil_arready),
      .o_axil_rdata  (standin_out.axil_rdata),
      .o_axil_rresp  (standin_out.axil_rresp),
      .o_axil_rvalid (standin_out.axil_rvalid),
      .i_axil_rready (axil_rready),
      .o_axi_awid    (standin_out.awid),
      .o_axi_awaddr  (standin_out.awaddr),
      .o_axi_awlen   (standin_out.awlen),
      .o_axi_awsize  (standin_out.awsize),
      .o_axi_awburst (standin_out.awburst),
      .o_axi_awvalid (standin_out.awvalid),
      .i_axi_awready (axi_awready && use_standin),
      .o_axi_wdata   (standin_out.wdata),
      .o_axi_wstrb   (standin_out.wstrb),
      .o_axi_wlast   (standin_out.wlast),
      .o_axi_wvalid  (standin_out.wvalid),
      .i_axi_wready  (axi_wready && use_standin),
      .i_axi_bid     (axi_bid),
      .i_axi_bresp   (axi_bresp),
      .i_axi_bvalid  (axi_bvalid && use_standin),
      .o_axi_bready  (standin_out.bready),
      .o_axi_arid    (standin_out.arid),
      .o_axi_araddr  (standin_out.araddr),
      .o_axi_arlen   (standin_out.arlen),
      .o_axi_arsize  (standin_out.arsize),
      .o_axi_arburst (standin_out.arburst),
      .o_axi_arvalid (standin_out.arvalid),
      .i_axi_arready (axi_arready && use_standin),
      .i_axi_rid     (axi_rid),
      .i_axi_rdata   (axi_rdata),
      .i_axi_rresp   (axi_rresp),
      .i_axi_rlast   (axi_rlast),
      .i_axi_rvalid  (axi_rvalid && use_standin),
      .o_axi_rready  (standin_out.rready),
      .o_irq         (standin_out.irq)
  );

  mh_tb_dram u_dram (
      .i_clk    (clk),
      .i_flush  (!rst_n),
      .i_awid   (blk.awid),
      .i_awaddr (blk.awaddr),
      .i_awlen  (blk.awlen),
      .i_awvalid(blk.awvalid),
      .o_awready(axi_awready),
      .i_wdata  (blk.wdata),
      .i_wstrb  (blk.wstrb),
      .i_wlast  (blk.wlast),
      .i_wvalid (blk.wvalid),
      .o_wready (axi_wready),
      .o_bid    (axi_bid),
      .o_bresp  (axi_bresp),
      .o_bvalid (axi_bvalid),
      .i_bready (blk.bready),
      .i_arid   (blk.arid),
      .i_araddr (blk.araddr),
      .i_arlen  (blk.arlen),
      .i_arvalid(blk.arvalid),
      .o_arready(axi_arready),
      .o_rid    (axi_rid),
      .o_rdata  (axi_rdata),
      .o_rresp  (axi_rresp),
      .o_rlast  (axi_rlast),
      .o_rvalid (axi_rvalid),
      .i_rready (blk.rready)
  );

  mh_tb_axi_check u_check (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_car_tready  (blk.car_tready),
      .i_axil_awvalid(axil_awvalid),
      .i_axil_awready(blk.axil_awready),
      .i_axil_wvalid (axil_wvalid),
      .i_axil_wready (blk.axil_wready),
      .i_axil_bresp  (blk.axil_bresp),
      .i_axil_bvalid (blk.axil_bvalid),
      .i_axil_bready (axil_bready),
      .i_axil_arvalid(axil_arvalid),
      .i_axil_arready(blk.axil_arready),
      .i_axil_rdata  (blk.axil_rdata),
      .i_axil_rresp  (blk.axil_rresp),
      .i_axil_rvalid (blk.axil_rvalid),
      .i_axil_rready (axil_rready),
      .i_awid        (blk.awid),
      .i_awaddr      (blk.awaddr),
      .i_awlen       (blk.awlen),
      .i_awsize      (blk.awsize),
      .i_awburst     (blk.awburst),
      .i_awvalid     (blk.awvalid),
      .i_awready     (axi_awready),
      .i_wdata       (blk.wdata),
      .i_wstrb       (blk.wstrb),
      .i_wlast       (blk.wlast),
      .i_wvalid      (blk.wvalid),
      .i_wready      (axi_wready),
      .i_bid         (axi_bid),
      .i_bresp       (axi_bresp),
      .i_bvalid      (axi_bvalid),
      .i_bready      (blk.bready),
      .i_arid        (blk.arid),
      .i_araddr      (blk.araddr),
      .i_arlen       (blk.arlen),
      .i_arsize      (blk.arsize),
      .i_arburst     (blk.arburst),
      .i_arvalid     (blk.arvalid),
      .i_arready     (axi_arready),
      .i_rid         (axi_rid),
      .i_rdata       (axi_rdata),
      .i_rresp       (axi_rresp),
      .i_rlast       (axi_rlast),
      .i_rvalid      (axi_rvalid),
      .i_rready      (blk.rready)
  );

  // unit error flags and the decoder's output to mh_crc, probed for recovery figures only
  typedef struct {
    longint cycle;
    int slot;
    string source;
  } probe_t;

  probe_t probes[$];

  always @(posedge clk) begin
    if (rst_n && !use_standin) begin
      if (u_dut.u_tdec.o_err_valid)
        probes.push_back('{
            cycle: tb_cycle,
            slot: int'(u_dut.u_tdec.o_err_slot),
            source: u_dut.u_tdec.o_err_reason == KILL_TIMEOUT ? "watchdog" :
                u_dut.u_tdec.o_err_reason == KILL_PARITY ? "decoder parity" : "decoder error"
        });
      if (u_dut.u_rrec.o_parity_err_valid)
        probes.push_back('{
            cycle: tb_cycle,
            slot: int'(u_dut.u_rrec.o_parity_err_slot),
            source: "staging parity"
        });
      if (u_dut.u_tdec.o_bits_valid && u_dut.u_tdec.i_bits_ready && u_dut.u_tdec.o_bits.last &&
          u_dut.u_tdec.o_bits_hdr.last_cb)
        probes.push_back('{
            cycle: tb_cycle,
            slot: int'(u_dut.u_tdec.o_bits_hdr.slot),
            source: "end of decode"
        });
    end
  end

  // first probe of a source and slot inside a window, -1 if none
  function automatic longint probe_cycle(input string source, input int slot, input longint after,
                                         input longint upto);
    foreach (probes[i])
    if (probes[i].source == source && probes[i].slot == slot && probes[i].cycle >= after &&
        probes[i].cycle <= upto)
      return probes[i].cycle;
    return -1;
  endfunction

  // case contents
  typedef struct {
    int after_cpl;
    int after_sf;
    longint deadline_rel;
    logic [255:0] beat;
  } desc_line_t;

  typedef struct {
    int status;
    logic [31:0] flags_mask;
    logic [31:0] flags;
    int num_cb;
    logic [31:0] cb_crc_ok;
    int out_bytes;
    // a job that an abort may catch in flight ends either as above or with these
    int alt_status;
    logic [31:0] alt_flags_mask;
    logic [31:0] alt_flags;
  } expect_line_t;

  desc_line_t descs[$];
  expect_line_t expects[$];
  logic [7:0] out_bytes[int][$];
  logic [42:0] samples[N_CARRIERS][$];

  // run state
  int completed[$];
  int completed_total = 0;
  int expected_total = 0;
  bit posted[int];
  int epoch_completions = 0;
  int epoch_crc_fail = 0;
  int epoch_killed = 0;
  // code blocks of jobs that an abort could catch in flight and that ended by their result
  int epoch_cb_settled = 0;
  int status_histogram[16] = '{default: 0};
  int index_line[int];
  logic [7:0] tail_snapshot[int][$];
  int desc_prod = 0;
  int desc_cons_seen = 0;
  int cpl_cons = 0;
  int markers[N_CARRIERS];
  bit muted[N_CARRIERS] = '{default: 1'b0};
  string actions[$];
  int next_action = 0;
  bit carriers_run = 1'b0;
  bit reset_kick[N_CARRIERS];
  bit axil_read_busy = 1'b0;
  bit axil_write_busy = 1'b0;
  int iter_cap = 6;
  int irq_enable_mask = 0;
  bit check_cpl_irq = 1'b0;
  logic [31:0] last_finish = 0;
  bit have_finish = 1'b0;
  bit reset_fired = 1'b0;
  bit reset_due = 1'b0;
  int reset_outstanding = 0;
  int halts = 0;
  longint axil_reads = 0;
  longint axil_writes = 0;
  longint entry_free_cycle[4096] = '{default: 0};

  // case checks beyond the completion fields
  typedef struct {
    string kind;
    longint value;
  } event_t;

  typedef struct {
    int status;
    logic [31:0] flags;
    logic [31:0] cb_crc_ok;
    int num_cb;
    int max_iter;
    logic [31:0] estimates;
    longint written;
    logic [63:0] out_hash;
    logic [63:0] harq_hash;
  } record_t;

  logic [AXI_ADDR_W-1:0] harq_addr[int][$];
  logic [AXI_ADDR_W-1:0] unread_addr[int];
  int harq_beats[int][$];
  event_t events[int];
  int iter_expect[int];
  int est_expect[int][4];
  int stat_expect[string];
  int stat_expect_high[string];
  logic [31:0] irq_check_mask = '0;
  logic [31:0] irq_check_value = '0;
  bit irq_check = 1'b0;
  logic [31:0] car_status_mask[int];
  logic [31:0] car_status_value[int];
  int build_256qam = 1;
  int build_enc = 1;
  logic [31:0] irq_seen = '0;
  record_t ref_records[int];
  bit have_ref = 1'b0;
  int dump_fd = 0;
  longint post_cycle[int];
  longint deadline_cycle[int];
  longint abort_cycle[N_CARRIERS] = '{default: -1};
  longint abort_taken_cycle[N_CARRIERS] = '{default: -1};
  longint abort_bvalid_cycle[N_CARRIERS] = '{default: -1};
  int fetch_across_abort[int];
  int line_index[int];
  longint poke_cycle[int];
  int same_cycle_pairs = 0;
  int same_cycle_sweeps = 0;
  int same_cycle_wanted = 0;
  logic [31:0] table_written[string][int];
  logic [31:0] abort_time[N_CARRIERS];
  longint arm_cycle = -1;
  longint marker_cycles[N_CARRIERS][$];
  longint recovery_worst = -1;
  int recovery_count = 0;
  int watchdog_cycles = 32'h000F_FFFF;

  // completion fields and output windows that a case gives per descriptor
  typedef struct {
    string name;
    logic [31:0] mask;
    logic [31:0] value;
  } field_check_t;

  typedef struct {
    logic [AXI_ADDR_W-1:0] low;
    logic [AXI_ADDR_W-1:0] high;
  } window_t;

  // first output write of a job against that of an earlier job, within a cycle budget
  typedef struct {
    int line;
    int from;
    longint limit;
  } pace_t;

  field_check_t field_checks[int][$];
  pace_t paces[$];
  bit est_killed[int];
  bit reserved_zero[int];
  window_t windows[int];
  longint cpl_written[int];

  function automatic bit stall();
    return backpressure > 0 && $urandom_range(99) < backpressure;
  endfunction

  // axi4-lite host
  task automatic axil_read_at(input logic [15:0] addr, output logic [31:0] data,
                              output longint ar_cycle);
    longint start;
    data = '0;
    ar_cycle = -1;
    while (axil_read_busy) @(posedge clk);
    axil_read_busy = 1'b1;
    axil_araddr  <= addr;
    axil_arvalid <= 1'b1;
    start = tb_cycle;
    do begin
      @(posedge clk);
      if (tb_cycle - start > AXIL_TIMEOUT) begin
        fail($sformatf("AXI4-Lite read of %h not accepted", addr));
        axil_arvalid <= 1'b0;
        axil_read_busy = 1'b0;
        return;
      end
    end while (!blk.axil_arready);
    ar_cycle = tb_cycle;
    axil_arvalid <= 1'b0;
    axil_rready  <= !stall();
    do begin
      @(posedge clk);
      if (tb_cycle - start > AXIL_TIMEOUT) begin
        fail($sformatf("AXI4-Lite read of %h got no response", addr));
        axil_rready <= 1'b0;
        axil_read_busy = 1'b0;
        return;
      end
      if (!(blk.axil_rvalid && axil_rready)) axil_rready <= !stall();
    end while (!(blk.axil_rvalid && axil_rready));
    axil_rready <= 1'b0;
    data = blk.axil_rdata;
    if (blk.axil_rresp != RESP_OKAY)
      fail($sformatf("AXI4-Lite read of %h answered %0d", addr, blk.axil_rresp));
    axil_reads++;
    axil_read_busy = 1'b0;
  endtask

  task automatic axil_read(input logic [15:0] addr, output logic [31:0] data);
    longint ar_cycle;
    axil_read_at(addr, data, ar_cycle);
  endtask

  // taken_cycle is the cycle in which address and data were both taken, bvalid_cycle the first
  // cycle with the response offered
  task automatic axil_write_at(input logic [15:0] addr, input logic [31:0] data,
                               output longint taken_cycle, output longint bvalid_cycle);
    axil_write_strobe_at(addr, data, 4'hF, taken_cycle, bvalid_cycle);
  endtask

  task automatic axil_write_strobe_at(input logic [15:0] addr, input logic [31:0] data,
                                      input logic [3:0] strobe, output longint taken_cycle,
                                      output longint bvalid_cycle);
    longint start;
    bit aw_done;
    bit w_done;
    taken_cycle  = -1;
    bvalid_cycle = -1;
    while (axil_write_busy) @(posedge clk);
    axil_write_busy = 1'b1;
    start = tb_cycle;
    aw_done = 1'b0;
    w_done = 1'b0;
    axil_awaddr  <= addr;
    axil_wdata   <= data;
    axil_wstrb   <= strobe;

    // address and data start independently under backpressure
    axil_awvalid <= !stall();
    axil_wvalid  <= !stall();
    do begin
      @(posedge clk);
      if (tb_cycle - start > AXIL_TIMEOUT) begin
        fail($sformatf("AXI4-Lite write of %h not accepted", addr));
        axil_awvalid <= 1'b0;
        axil_wvalid  <= 1'b0;
        axil_write_busy = 1'b0;
        return;
      end
      if (axil_awvalid && blk.axil_awready) aw_done = 1'b1;
      if (axil_wvalid && blk.axil_wready) w_done = 1'b1;
      axil_awvalid <= !aw_done && (axil_awvalid || !stall());
      axil_wvalid  <= !w_done && (axil_wvalid || !stall());
    end while (!(aw_done && w_done));
    taken_cycle = tb_cycle;

    axil_bready <= !stall();
    do begin
      @(posedge clk);
      if (tb_cycle - start > AXIL_TIMEOUT) begin
        fail($sformatf("AXI4-Lite write of %h got no response", addr));
        axil_bready <= 1'b0;
        axil_write_busy = 1'b0;
        return;
      end
      if (blk.axil_bvalid && bvalid_cycle < 0) bvalid_cycle = tb_cycle;
      if (!(blk.axil_bvalid && axil_bready)) axil_bready <= !stall();
    end while (!(blk.axil_bvalid && axil_bready));
    axil_bready <= 1'b0;
    if (blk.axil_bresp != RESP_OKAY)
      fail($sformatf("AXI4-Lite write of %h answered %0d", addr, blk.axil_bresp));
    axil_writes++;
    axil_write_busy = 1'b0;
  endtask

  task automatic axil_write(input logic [15:0] addr, input logic [31:0] data);
    longint taken_cycle;
    longint bvalid_cycle;
    axil_write_at(addr, data, taken_cycle, bvalid_cycle);
  endtask

  task automatic reg_read(input string name, input int index, output logic [31:0] data);
    axil_read(reg_addr(name, index), data);
  endtask

  task automatic reg_write(input string name, input int index, input logic [31:0] data);
    axil_write(reg_addr(name, index), data);
  endtask

  // write, then compare the read-back bits the header marks as read-write
  task automatic reg_write_check(input string name, input int index, input logic [31:0] data);
    logic [31:0] value;
    logic [31:0] mask;
    logic [31:0] expected;
    reg_write(name, index, data);
    mask = 32'(mh_reg_rw_mask(name));
    if (mask == 0) return;
    reg_read(name, index, value);
    expected = 32'(mh_reg_expect(name, data));
    if ((value & mask) != expected)
      fail($sformatf(
           "%s[%0d] wrote %h, read back %h, expected %h under mask %h",
           name,
           index,
           data,
           value,
           expected,
           mask
           ));
  endtask

  // a write and a read of one address, the read presented offset cycles after the write (before
  // it when negative); returns the cycles in which the read address and the write were taken
  task automatic axil_read_write(input logic [15:0] addr, input logic [31:0] data, input int offset,
                                 output logic [31:0] read_data, output longint ar_cycle,
                                 output longint taken_cycle);
    longint start;
    longint aw_cycle;
    longint w_cycle;
    int step;
    int write_step;
    int read_step;
    bit r_done;
    bit b_done;
    read_data = '0;
    ar_cycle = -1;
    taken_cycle = -1;
    aw_cycle = -1;
    w_cycle = -1;
    while (axil_read_busy || axil_write_busy) @(posedge clk);
    axil_read_busy = 1'b1;
    axil_write_busy = 1'b1;
    write_step = offset < 0 ? -offset : 0;
    read_step = offset < 0 ? 0 : offset;
    r_done = 1'b0;
    b_done = 1'b0;
    step = 0;
    start = tb_cycle;
    while (!(r_done && b_done) && tb_cycle - start <= AXIL_TIMEOUT) begin
      if (step == write_step) begin
        axil_awaddr  <= addr;
        axil_awvalid <= 1'b1;
        axil_wdata   <= data;
        axil_wstrb   <= 4'hF;
        axil_wvalid  <= 1'b1;
      end
      if (step == read_step) begin
        axil_araddr  <= addr;
        axil_arvalid <= 1'b1;
      end
      @(posedge clk);
      step++;
      if (axil_arvalid && blk.axil_arready) begin
        ar_cycle = tb_cycle;
        axil_arvalid <= 1'b0;
        axil_rready  <= 1'b1;
      end
      if (axil_awvalid && blk.axil_awready) begin
        aw_cycle = tb_cycle;
        axil_awvalid <= 1'b0;
      end
      if (axil_wvalid && blk.axil_wready) begin
        w_cycle = tb_cycle;
        axil_wvalid <= 1'b0;
      end
      if (taken_cycle < 0 && aw_cycle >= 0 && w_cycle >= 0) begin
        taken_cycle = aw_cycle > w_cycle ? aw_cycle : w_cycle;
        axil_bready <= 1'b1;
      end
      if (axil_rready && blk.axil_rvalid) begin
        r_done = 1'b1;
        read_data = blk.axil_rdata;
        axil_rready <= 1'b0;
        if (blk.axil_rresp != RESP_OKAY)
          fail($sformatf("AXI4-Lite read of %h answered %0d", addr, blk.axil_rresp));
      end
      if (axil_bready && blk.axil_bvalid) begin
        b_done = 1'b1;
        axil_bready <= 1'b0;
        if (blk.axil_bresp != RESP_OKAY)
          fail($sformatf("AXI4-Lite write of %h answered %0d", addr, blk.axil_bresp));
      end
    end
    if (!(r_done && b_done)) begin
      fail($sformatf("AXI4-Lite read and write of %h together not finished in %0d cycles", addr,
                     AXIL_TIMEOUT));
      axil_arvalid <= 1'b0;
      axil_awvalid <= 1'b0;
      axil_wvalid  <= 1'b0;
      axil_rready  <= 1'b0;
      axil_bready  <= 1'b0;
    end else begin
      axil_reads++;
      axil_writes++;
    end
    if (aw_cycle != w_cycle)
      note($sformatf("write of %h: address taken at cycle %0d, data at %0d", addr, aw_cycle, w_cycle));
    axil_read_busy  = 1'b0;
    axil_write_busy = 1'b0;
  endtask

  // A read taken in the cycle of a write of its register, or earlier, returns the value before
  // the write, and a later one the value after it. The register toggles between two values,
  // with the read presented from three cycles before to three cycles after each write, and
  // ends holding the first value.
  task automatic same_cycle_sweep(input string name, input int index, input logic [31:0] first,
                                  input logic [31:0] second);
    logic [31:0] mask;
    logic [31:0] current;
    logic [31:0] next;
    logic [31:0] value;
    logic [31:0] expected;
    longint ar_cycle;
    longint taken_cycle;
    int earlier;
    int same;
    int later;
    mask = 32'(mh_reg_rw_mask(name));
    if (mh_reg_expect(name, first) == mh_reg_expect(name, second)) begin
      fail($sformatf("%s[%0d]: %h and %h read back alike, the sweep cannot tell them apart", name,
                     index, first, second));
      return;
    end
    earlier = 0;
    same = 0;
    later = 0;
    reg_write_check(name, index, first);
    current = first;
    for (int offset = -3; offset <= 3; offset++) begin
      next = (current == first) ? second : first;
      axil_read_write(reg_addr(name, index), next, offset, value, ar_cycle, taken_cycle);
      if (ar_cycle < 0 || taken_cycle < 0) return;
      if (ar_cycle < taken_cycle) earlier++;
      else if (ar_cycle == taken_cycle) same++;
      else later++;
      expected = 32'(mh_reg_expect(name, (ar_cycle <= taken_cycle) ? current : next));
      if ((value & mask) != expected)
        fail($sformatf(
             "%s[%0d]: read taken at cycle %0d, write of %h over %h taken at %0d, read %h, expected %h under mask %h",
             name, index, ar_cycle, next, current, taken_cycle, value, expected, mask));
      current = next;
      reg_read(name, index, value);
      if ((value & mask) != 32'(mh_reg_expect(name, current)))
        fail($sformatf("%s[%0d]: read after the write returned %h, expected %h under mask %h",
                       name, index, value, mh_reg_expect(name, current), mask));
    end
    if (current != first) reg_write_check(name, index, first);
    note($sformatf("%s[%0d]: reads taken before, with and after a write: %0d, %0d, %0d", name,
                   index, earlier, same, later));
    same_cycle_pairs += same;
    same_cycle_sweeps++;
  endtask

  // case files
  function automatic bit read_lines(input string path, inout string lines[$], input bit needed);
    int fd;
    string line;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      if (needed) fail($sformatf("cannot open %s", path));
      return 1'b0;
    end
    while ($fgets(
        line, fd
    ) > 0) begin
      while (line.len() > 0 && (line[line.len()-1] == "\n" || line[line.len()-1] == 8'd13))
      line = line.substr(0, line.len() - 2);
      if (line.len() == 0 || line[0] == "#") continue;
      lines.push_back(line);
    end
    $fclose(fd);
    return 1'b1;
  endfunction

  function automatic void split(input string line, output string tokens[$]);
    string token;
    token = "";
    tokens.delete();
    for (int i = 0; i < line.len(); i++) begin
      if (line[i] == " " || line[i] == "\t") begin
        if (token.len() > 0) tokens.push_back(token);
        token = "";
      end else token = {token, string'(line[i])};
    end
    if (token.len() > 0) tokens.push_back(token);
  endfunction

  // wider than string::atohex
  function automatic bit parse_hex(input string text, output logic [63:0] value);
    value = '0;
    if (text.len() == 0 || text.len() > 16) return 1'b0;
    for (int i = 0; i < text.len(); i++) begin
      byte ch;
      ch = text[i];
      if (ch >= "0" && ch <= "9") value = {value[59:0], 4'(ch - "0")};
      else if (ch >= "a" && ch <= "f") value = {value[59:0], 4'(ch - "a" + 10)};
      else if (ch >= "A" && ch <= "F") value = {value[59:0], 4'(ch - "A" + 10)};
      else return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit parse_dec(input string text, output longint value);
    value = 0;
    if (text.len() == 0) return 1'b0;
    for (int i = 0; i < text.len(); i++) begin
      if (text[i] < "0" || text[i] > "9") return 1'b0;
      value = value * 10 + longint'(text[i] - "0");
    end
    return 1'b1;
  endfunction

  function automatic void load_params();
    int read_error_count = 0;
    int write_error_count = 0;
    string lines[$];
    string tokens[$];
    longint number;
    logic [63:0] addr;
    longint count;
    bit ok;
    if (!read_lines({case_dir, "/params.txt"}, lines, 1'b0)) return;
    foreach (lines[i]) begin
      split(lines[i], tokens);
      ok = tokens.size() >= 2;
      if (ok && tokens[0] == "CASE_NOTE") begin
        note({"case: ", lines[i].substr(10, lines[i].len() - 1)});
        continue;
      end
      if (ok && (tokens[0] == "ERR_READ_ADDR" || tokens[0] == "ERR_WRITE_ADDR" ||
                 tokens[0] == "DESC_BASE" || tokens[0] == "CPL_BASE")) begin
        count = 1;
        // a call with output arguments inside a short-circuit expression clobbers them
        ok = parse_hex(tokens[1], addr);
        if (tokens.size() > 2) begin
          if (!parse_dec(tokens[2], count)) ok = 1'b0;
        end
        if (!ok);
        else if (tokens[0] == "DESC_BASE") desc_base = AXI_ADDR_W'(addr);
        else if (tokens[0] == "CPL_BASE") cpl_base = AXI_ADDR_W'(addr);
        else if (tokens[0] == "ERR_READ_ADDR") begin
          u_dram.err_read_addr.push_back(AXI_ADDR_W'(addr));
          u_dram.err_read_left.push_back(int'(count));
        end else begin
          u_dram.err_write_addr.push_back(AXI_ADDR_W'(addr));
          u_dram.err_write_left.push_back(int'(count));
        end
      end else if (ok) begin
        ok = parse_dec(tokens[1], number);
        if (tokens.size() != 2) ok = 1'b0;
        if (!ok);
        else if (tokens[0] == "SAMPLE_PERIOD") sample_period = int'(number);
        else if (tokens[0] == "MAX_CYCLES") max_cycles = number;
        else if (tokens[0] == "DRAM_LATENCY") dram_latency = int'(number);
        else if (tokens[0] == "DRAM_LATENCY_MAX") dram_latency_max = int'(number);
        else if (tokens[0] == "BACKPRESSURE") backpressure = int'(number);
        else if (tokens[0] == "RESET_AT_CYCLE") reset_at = number;
        else if (tokens[0] == "RESET_WHEN_BUSY") reset_when_busy = number != 0;
        else if (tokens[0] == "DESC_LOG2") desc_log2 = int'(number);
        else if (tokens[0] == "CPL_LOG2") cpl_log2 = int'(number);
        else if (tokens[0] == "ERR_READ_COUNT") read_error_count = int'(number);
        else if (tokens[0] == "ERR_WRITE_COUNT") write_error_count = int'(number);
        else if (tokens[0] == "CAR_MUTE" && number < N_CARRIERS) muted[number] = 1'b1;
        else ok = 1'b0;
      end
      if (!ok) fail($sformatf("params.txt: unparsed line '%s'", lines[i]));
    end

    // a count line applies to every error address of its direction
    if (read_error_count > 0)
      foreach (u_dram.err_read_left[i]) u_dram.err_read_left[i] = read_error_count;
    if (write_error_count > 0)
      foreach (u_dram.err_write_left[i]) u_dram.err_write_left[i] = write_error_count;
  endfunction

  function automatic void load_checks();
    string lines[$];
    string tokens[$];
    longint a;
    longint b;
    logic [63:0] hex_a;
    logic [63:0] hex_b;
    bit ok;
    if (!read_lines({case_dir, "/checks.txt"}, lines, 1'b0)) return;
    foreach (lines[i]) begin
      split(lines[i], tokens);
      ok = 1'b0;
      if (tokens.size() == 4 && tokens[0] == "harq") begin
        ok = parse_dec(tokens[1], a);
        if (!parse_hex(tokens[2], hex_a)) ok = 1'b0;
        if (!parse_dec(tokens[3], b)) ok = 1'b0;
        if (ok) begin
          harq_addr[int'(a)].push_back(AXI_ADDR_W'(hex_a));
          harq_beats[int'(a)].push_back(int'(b));
        end
      end else if (tokens.size() == 4 && tokens[0] == "event") begin
        ok = parse_dec(tokens[1], a);
        if (!parse_dec(tokens[3], b)) ok = 1'b0;
        if (!(tokens[2] inside {"bus", "abort", "late", "arm", "watchdog", "cap", "delay", "dependent"}))
          ok = 1'b0;
        if (ok) events[int'(a)] = '{kind: tokens[2], value: b};
      end else if (tokens.size() == 3 && tokens[0] == "unread") begin
        ok = parse_dec(tokens[1], a);
        if (!parse_hex(tokens[2], hex_a)) ok = 1'b0;
        if (ok) unread_addr[int'(a)] = AXI_ADDR_W'(hex_a);
      end else if (tokens.size() == 6 && tokens[0] == "est") begin
        int values[4];
        longint number;
        ok = parse_dec(tokens[1], a);
        for (int k = 0; k < 4; k++) begin
          string text;
          bit negative;
          text = tokens[2+k];
          negative = text.len() > 1 && text[0] == "-";
          if (negative) text = text.substr(1, text.len() - 1);
          if (!parse_dec(text, number)) ok = 1'b0;
          values[k] = negative ? -int'(number) : int'(number);
        end
        if (ok) est_expect[int'(a)] = values;
      end else if (tokens.size() == 3 && tokens[0] == "fetch_across_abort") begin
        ok = parse_dec(tokens[1], a);
        if (!parse_dec(tokens[2], b) || b >= N_CARRIERS) ok = 1'b0;
        if (ok) fetch_across_abort[int'(a)] = int'(b);
      end else if (tokens.size() == 2 && tokens[0] == "same_cycle") begin
        ok = parse_dec(tokens[1], a);
        if (ok) same_cycle_wanted = int'(a);
      end else if (tokens.size() == 5 && tokens[0] == "field") begin
        ok = parse_dec(tokens[1], a);
        if (!parse_hex(tokens[3], hex_a)) ok = 1'b0;
        if (!parse_hex(tokens[4], hex_b)) ok = 1'b0;
        if (mh_field_mask(tokens[2]) == 0) ok = 1'b0;
        if (ok)
          field_checks[int'(a)].push_back('{name: tokens[2], mask: hex_a[31:0], value: hex_b[31:0]});
      end else if (tokens.size() == 2 && tokens[0] == "est_killed") begin
        ok = parse_dec(tokens[1], a);
        if (ok) est_killed[int'(a)] = 1'b1;
      end else if (tokens.size() == 2 && tokens[0] == "reserved_zero") begin
        ok = parse_dec(tokens[1], a);
        if (ok) reserved_zero[int'(a)] = 1'b1;
      end else if (tokens.size() == 4 && tokens[0] == "window") begin
        ok = parse_dec(tokens[1], a);
        if (!parse_hex(tokens[2], hex_a)) ok = 1'b0;
        if (!parse_hex(tokens[3], hex_b) || hex_b <= hex_a) ok = 1'b0;
        if (ok) windows[int'(a)] = '{low: AXI_ADDR_W'(hex_a), high: AXI_ADDR_W'(hex_b)};
      end else if (tokens.size() == 4 && tokens[0] == "pace") begin
        longint limit;
        ok = parse_dec(tokens[1], a);
        if (!parse_dec(tokens[2], b)) ok = 1'b0;
        if (!parse_dec(tokens[3], limit)) ok = 1'b0;
        if (ok) paces.push_back('{line: int'(a), from: int'(b), limit: limit});
      end else if (tokens.size() == 3 && tokens[0] == "iter") begin
        ok = parse_dec(tokens[1], a);
        if (!parse_dec(tokens[2], b)) ok = 1'b0;
        if (ok) iter_expect[int'(a)] = int'(b);
      end else if (tokens.size() == 3 && tokens[0] == "stat") begin
        ok = parse_dec(tokens[2], a);
        if (mh_reg_addr(tokens[1], 0) < 0) ok = 1'b0;
        if (ok) stat_expect[tokens[1]] = int'(a);
      end else if (tokens.size() == 4 && tokens[0] == "stat") begin
        // a range where the case does not know how far a killed job got
        ok = parse_dec(tokens[2], a);
        if (!parse_dec(tokens[3], b) || b < a) ok = 1'b0;
        if (mh_reg_addr(tokens[1], 0) < 0) ok = 1'b0;
        if (ok) begin
          stat_expect[tokens[1]] = int'(a);
          stat_expect_high[tokens[1]] = int'(b);
        end
      end else if (tokens.size() == 3 && tokens[0] == "irq") begin
        ok = parse_hex(tokens[1], hex_a);
        if (!parse_hex(tokens[2], hex_b)) ok = 1'b0;
        irq_check = ok;
        irq_check_mask = hex_a[31:0];
        irq_check_value = hex_b[31:0];
      end else if (tokens.size() == 4 && tokens[0] == "car_status") begin
        ok = parse_dec(tokens[1], a);
        if (a >= N_CARRIERS) ok = 1'b0;
        if (!parse_hex(tokens[2], hex_a)) ok = 1'b0;
        if (!parse_hex(tokens[3], hex_b)) ok = 1'b0;
        if (ok) begin
          car_status_mask[int'(a)] = hex_a[31:0];
          car_status_value[int'(a)] = hex_b[31:0];
        end
      end else if (tokens.size() == 3 && tokens[0] == "build") begin
        ok = parse_dec(tokens[1], a);
        if (!parse_dec(tokens[2], b)) ok = 1'b0;
        build_256qam = int'(a);
        build_enc = int'(b);
      end
      if (!ok) fail($sformatf("checks.txt: unparsed line '%s'", lines[i]));
    end
    if (build_256qam != int'(ENABLE_256QAM) || build_enc != int'(ENABLE_ENC))
      fail($sformatf(
           "the case is for the build with 256QAM %0d and encoder %0d, this simulator has %0d and %0d",
           build_256qam,
           build_enc,
           ENABLE_256QAM,
           ENABLE_ENC
           ));
  endfunction

  // completions of the run without the fault, from its dump
  function automatic void load_reference(input string path);
    string lines[$];
    int line;
    record_t r;
    void'(read_lines(path, lines, 1'b1));
    foreach (lines[i]) begin
      if ($sscanf(
              lines[i],
              "%d %d %h %h %d %d %h %d %h %h",
              line,
              r.status,
              r.flags,
              r.cb_crc_ok,
              r.num_cb,
              r.max_iter,
              r.estimates,
              r.written,
              r.out_hash,
              r.harq_hash
          ) != 10) begin
        fail($sformatf("%s: unparsed line '%s'", path, lines[i]));
        continue;
      end
      ref_records[line] = r;
    end
    have_ref = 1'b1;
    note($sformatf("run without the fault: %0d completions", ref_records.num()));
  endfunction

  function automatic logic [63:0] hash_bytes(input logic [AXI_ADDR_W-1:0] addr, input int count,
                                             input logic [63:0] seed);
    logic [63:0] h;
    h = seed;
    for (int b = 0; b < count; b++) h = (h ^ 64'(u_dram.peek_byte(addr + AXI_ADDR_W'(b)))) * 64'h100000001B3;
    return h;
  endfunction

  function automatic void load_case();
    string lines[$];
    string path;
    int words[8];
    int fields;
    int byte_value;
    desc_line_t d;
    expect_line_t e;
    string elines[$];
    int fd;

    void'(read_lines({case_dir, "/descs.txt"}, lines, 1'b1));
    foreach (lines[i]) begin
      fields = $sscanf(
          lines[i],
          "%d %d %d %h %h %h %h %h %h %h %h",
          d.after_cpl,
          d.after_sf,
          d.deadline_rel,
          words[0],
          words[1],
          words[2],
          words[3],
          words[4],
          words[5],
          words[6],
          words[7]
      );
      if (fields != 11) begin
        fail($sformatf("descs.txt: unparsed line '%s'", lines[i]));
        continue;
      end
      for (int w = 0; w < 8; w++) d.beat[32*w+:32] = words[w];
      descs.push_back(d);
    end

    void'(read_lines({case_dir, "/actions.txt"}, actions, 1'b0));
    load_checks();

    void'(read_lines({case_dir, "/expect.txt"}, elines, 1'b1));
    foreach (elines[i]) begin
      string tokens[$];
      e.alt_status = -1;
      split(elines[i], tokens);
      if (tokens.size() == 9)
        fields = $sscanf(
            elines[i],
            "%d %h %h %d %h %d %d %h %h",
            e.status,
            e.flags_mask,
            e.flags,
            e.num_cb,
            e.cb_crc_ok,
            e.out_bytes,
            e.alt_status,
            e.alt_flags_mask,
            e.alt_flags
        );
      else
        fields = $sscanf(
            elines[i],
            "%d %h %h %d %h %d",
            e.status,
            e.flags_mask,
            e.flags,
            e.num_cb,
            e.cb_crc_ok,
            e.out_bytes
        );
      if (fields != tokens.size() || (fields != 6 && fields != 9)) begin
        fail($sformatf("expect.txt: unparsed line '%s'", elines[i]));
        continue;
      end
      expects.push_back(e);
      if (e.status != NO_COMPLETION) expected_total++;
      if (e.out_bytes > 0) begin
        string blines[$];
        path = $sformatf("%s/out%0d.txt", case_dir, i);
        void'(read_lines(path, blines, 1'b1));
        if (blines.size() != e.out_bytes)
          fail($sformatf("%s holds %0d bytes, expect.txt says %0d", path, blines.size(), e.out_bytes
               ));
        foreach (blines[b]) begin
          if ($sscanf(blines[b], "%h", byte_value) != 1)
            fail($sformatf("%s: unparsed line '%s'", path, blines[b]));
          out_bytes[i].push_back(8'(byte_value));
        end
      end
    end
    if (expects.size() != descs.size())
      fail($sformatf("expect.txt has %0d lines for %0d descriptors", expects.size(), descs.size()));
    if (descs.size() == 0) fail("descs.txt holds no descriptor");

    for (int c = 0; c < N_CARRIERS; c++) begin
      logic [31:0] tdata;
      logic [TUSER_W-1:0] tuser;
      string sline;
      path = $sformatf("%s/carrier%0d.txt", case_dir, c);
      fd   = $fopen(path, "r");
      if (fd == 0) continue;
      while ($fgets(
          sline, fd
      ) > 0) begin
        if (sline.len() < 2 || sline[0] == "#") continue;
        if ($sscanf(sline, "%h %h", tdata, tuser) != 2) begin
          fail($sformatf("%s: unparsed line '%s'", path, sline));
          continue;
        end
        samples[c].push_back({tuser, tdata});
      end
      $fclose(fd);
      note($sformatf("carrier %0d: %0d samples", c, samples[c].size()));
    end

    fd = $fopen({case_dir, "/dram.txt"}, "r");
    if (fd != 0) $fclose(fd);
    if (fd != 0) note($sformatf("dram.txt: %0d beats", u_dram.load({case_dir, "/dram.txt"})));
  endfunction

  // carriers deliver one sample each sample_period cycles and hold it while not ready
  task automatic carrier_driver(input int c);
    int index;
    bit filler;
    index = 0;
    forever begin
      filler = 1'b0;
      if (carriers_run && index < samples[c].size()) begin
        car_tdata[c] <= muted[c] ? '0 : samples[c][index][31:0];
        car_tuser[c] <= samples[c][index][42:32];
      end else if (reset_kick[c]) begin
        filler = 1'b1;
        car_tdata[c] <= '0;
        car_tuser[c] <= '0;
      end else begin
        @(posedge clk);
        continue;
      end
      car_tvalid[c] <= 1'b1;
      do @(posedge clk); while (!blk.car_tready[c]);
      reset_kick[c] = 1'b0;
      if (!filler) begin
        if (samples[c][index][32]) begin
          markers[c]++;
          marker_cycles[c].push_back(tb_cycle);
        end
        index++;
      end
      // Valid stays high into a sample of the next cycle. Verilator orders two writes of one bit
      // in one time step by their place in the source, so a clear here would win over the set.
      if (sample_period > 1 || !carriers_run || index >= samples[c].size()) car_tvalid[c] <= 1'b0;
      repeat (sample_period - 1) @(posedge clk);
    end
  endtask

  // The registers that the common check leaves out, read by the reg_reset test. STATUS is
  // read first, well before the clearing sweep can set INIT_DONE.
  task automatic check_reset_extra(input bit after_traffic);
    localparam int INIT_EARLIEST = 1000;
    logic [15:0] unmapped[13] = '{
        16'h006C,
        16'h007C,
        16'h009C,
        16'h00BC,
        16'h00DC,
        16'h00FC,
        16'h0110,
        16'h0220,
        16'h0340,
        16'h06F0,
        16'h1000,
        16'h8000,
        16'hFFFC
    };
    logic [31:0] value;
    logic [31:0] expected;
    logic [31:0] previous;
    logic [31:0] time_read;
    longint time_cycle;
    longint ar_cycle;
    int reset_value;

    axil_read_at(reg_addr("STATUS"), value, ar_cycle);
    void'(mh_reg_reset("STATUS", reset_value));
    if (ar_cycle - reset_release > INIT_EARLIEST)
      note($sformatf("STATUS read %0d cycles after reset, INIT_DONE not compared",
                     ar_cycle - reset_release));
    else if (value != 32'(reset_value))
      fail($sformatf("STATUS %0d cycles after reset reads %h, expected %h",
                     ar_cycle - reset_release, value, reset_value));

    foreach (unmapped[i]) begin
      axil_read(unmapped[i], value);
      if (value != 0) fail($sformatf("unmapped address %h reads %h", unmapped[i], value));
    end

    // TIME counts from 0 at the end of reset, sampled between the address and data handshakes
    axil_read_at(reg_addr("TIME"), value, ar_cycle);
    if (longint'(value) + 2 < ar_cycle - reset_release || longint'(value) > tb_cycle - reset_release + 1)
      fail($sformatf("TIME reads %0d, read between cycles %0d and %0d after reset", value,
                     ar_cycle - reset_release, tb_cycle - reset_release));
    previous = value;
    time_read = value;
    time_cycle = ar_cycle - reset_release;
    axil_read_at(reg_addr("TIME"), value, ar_cycle);
    if (value <= previous || longint'(value) > tb_cycle - reset_release + 1)
      fail($sformatf("TIME reads %0d after %0d, at cycle %0d after reset", value, previous,
                     tb_cycle - reset_release));

    void'(mh_reg_reset("QUEUE_LEVEL", reset_value));
    reg_read("QUEUE_LEVEL", 0, value);
    if (value != 32'(reset_value))
      fail($sformatf("QUEUE_LEVEL after reset reads %h, expected %h", value, reset_value));
    void'(mh_reg_reset("PROC_CMD", reset_value));
    reg_read("PROC_CMD", 0, value);
    if (value != 32'(reset_value))
      fail($sformatf("PROC_CMD (write only) after reset reads %h, expected %h", value,
                     reset_value));

    // the whole BUILD word, unused bits included
    expected = 32'(mh_field_put("BUILD_ENABLE_256QAM", int'(ENABLE_256QAM)) |
                   mh_field_put("BUILD_ENABLE_ENC", int'(ENABLE_ENC)) |
                   mh_field_put("BUILD_N_ENGINES", N_ENGINES) |
                   mh_field_put("BUILD_LOG2_N_PROCESSES", $clog2(N_PROCESSES)) |
                   mh_field_put("BUILD_N_JOB_SLOTS", N_JOB_SLOTS));
    if (ENABLE_256QAM && ENABLE_ENC && expected != 32'(mh_const("BUILD_DEFAULT")))
      fail($sformatf("the default build should read BUILD %h, the header gives %h", expected,
                     mh_const("BUILD_DEFAULT")));
    reg_read("BUILD", 0, value);
    if (value != expected) fail($sformatf("BUILD reads %h, expected %h", value, expected));

    // only a marker taken while the carrier is enabled sets the flag, and reset disables it
    if (after_traffic)
      for (int c = 0; c < N_CARRIERS; c++) begin
        reg_read("CAR_SUBFRAME", c, value);
        if (value[16]) fail($sformatf("CAR_SUBFRAME[%0d] reads %h after reset", c, value));
      end
    note($sformatf("register reset values read %s reset, TIME %0d at cycle %0d after it",
                   after_traffic ? string'("after the traffic") : string'("after power-on"), time_read,
                   time_cycle));
  endtask

  // reset values and build parameters
  task automatic check_reset_values(input bit after_traffic);
    string names[$] = '{
        "ID",
        "CTRL",
        "IRQ_STATUS",
        "IRQ_ENABLE",
        "DESC_BASE_LO",
        "DESC_BASE_HI",
        "DESC_SIZE",
        "DESC_PROD",
        "DESC_CONS",
        "CPL_BASE_LO",
        "CPL_BASE_HI",
        "CPL_SIZE",
        "CPL_PROD",
        "CPL_CONS",
        "HARQ_BASE_LO",
        "HARQ_BASE_HI",
        "HARQ_STRIDE",
        "HARQ_SIZE",
        "PROC_STATUS",
        "PROC_TB_SIZE",
        "DEC_CTRL",
        "DEC_WATCHDOG",
        "PARITY_INJECT",
        "CAR_CTRL",
        "CAR_CP",
        "CAR_TOFF",
        "CAR_NCO",
        "CAR_GAP",
        "CAR_STATUS",
        "CAR_SUBFRAME",
        "STAT_JOBS",
        "STAT_CRC_FAIL",
        "STAT_KILLED",
        "STAT_CB",
        "CRC_POLY_A",
        "CRC_POLY_B",
        "CRC_INIT_A",
        "CRC_INIT_B"
    };
    logic [15:0] unmapped[3] = '{16'h0048, 16'h004C, 16'h0FFC};
    logic [31:0] value;
    int reset_value;
    if (reg_reset_only) check_reset_extra(after_traffic);
    foreach (names[i]) begin
      // carriers still run after a reset in traffic, and whether a disabled lane loads
      // CAR_SUBFRAME from their markers is left open
      if (after_traffic && (names[i] == "IRQ_ENABLE" || names[i] == "CAR_SUBFRAME")) continue;
      for (int index = 0; index < mh_reg_count(names[i]); index++) begin
        if (mh_reg_reset(names[i], reset_value) != 1) begin
          fail($sformatf("register header gives no reset value for %s", names[i]));
          break;
        end
        reg_read(names[i], index, value);
        if (value != 32'(reset_value))
          fail($sformatf(
               "%s[%0d] after reset reads %h, expected %h", names[i], index, value, reset_value));
      end
    end

    reg_read("STATUS", 0, value);
    if (mh_field_get("STATUS_CPL_HALTED", value) != 0) fail("STATUS.CPL_HALTED set after reset");

    reg_read("BUILD", 0, value);
    if (mh_field_get(
            "BUILD_ENABLE_256QAM", value
        ) != int'(ENABLE_256QAM) || mh_field_get(
            "BUILD_ENABLE_ENC", value
        ) != int'(ENABLE_ENC) || mh_field_get(
            "BUILD_N_ENGINES", value
        ) != N_ENGINES || mh_field_get(
            "BUILD_LOG2_N_PROCESSES", value
        ) != $clog2(
            N_PROCESSES
        ) || mh_field_get(
            "BUILD_N_JOB_SLOTS", value
        ) != N_JOB_SLOTS)
      fail($sformatf("BUILD reads %h, not the build with 256QAM %0d and encoder %0d", value,
                     ENABLE_256QAM, ENABLE_ENC));

    // unmapped addresses read 0
    foreach (unmapped[i]) begin
      axil_read(unmapped[i], value);
      if (value != 0) fail($sformatf("unmapped address %h reads %h", unmapped[i], value));
    end
  endtask

  // the RV_COL, COLPERM, SEED and QPP tables keep their contents through a reset
  task automatic check_tables_kept(input string after);
    string names[4] = '{"RV_COL", "COLPERM", "SEED", "QPP"};
    logic [31:0] value;
    logic [31:0] mask;
    logic [31:0] expected;
    int wrong;
    int first_wrong;
    logic [31:0] first_value;
    foreach (names[n]) begin
      mask = 32'(mh_reg_rw_mask(names[n]));
      wrong = 0;
      first_wrong = -1;
      first_value = '0;
      for (int index = 0; index < mh_reg_count(names[n]); index++) begin
        if (!table_written.exists(names[n]) || !table_written[names[n]].exists(index)) begin
          fail($sformatf("%s[%0d] was not written before the reset", names[n], index));
          continue;
        end
        reg_read(names[n], index, value);
        expected = 32'(mh_reg_expect(names[n], table_written[names[n]][index]));
        if ((value & mask) != expected) begin
          if (first_wrong < 0) begin
            first_wrong = index;
            first_value = value;
          end
          wrong++;
        end
      end
      if (wrong > 0)
        fail($sformatf("%s: %0d of %0d entries changed by the reset %s, first %s[%0d] reads %h, written %h",
                       names[n], wrong, mh_reg_count(names[n]), after, names[n], first_wrong,
                       first_value, mh_reg_expect(names[n], table_written[names[n]][first_wrong])));
    end
    note($sformatf("tables read back after the reset %s", after));
  endtask

  // every table entry written with another value, then a reset with no job and no register
  // traffic, so that values held only before the first reset cannot pass the check
  task automatic tables_across_quiet_reset();
    string names[4] = '{"RV_COL", "COLPERM", "SEED", "QPP"};
    logic [31:0] value;
    foreach (names[n])
    for (int index = 0; index < mh_reg_count(names[n]); index++) begin
      if (!table_written.exists(names[n]) || !table_written[names[n]].exists(index)) continue;
      value = table_written[names[n]][index];

      // the start columns stay below 96, the others take the complement of every field
      if (names[n] == "RV_COL") value = 32'(95) - (value & 32'h7F) % 96;
      else value = ~value & 32'(mh_reg_rw_mask(names[n]));
      if (mh_reg_expect(names[n], value) == mh_reg_expect(names[n], table_written[names[n]][index]))
        fail($sformatf("%s[%0d]: the second value %h reads like the first", names[n], index, value));
      reg_write_check(names[n], index, value);
      table_written[names[n]][index] = value;
    end
    rst_n <= 1'b0;
    repeat (16) @(posedge clk);
    rst_n <= 1'b1;
    reset_release = tb_cycle;
    check_tables_kept("with no traffic");
  endtask

  // no master request may appear before the block reports INIT_DONE
  task automatic wait_init_done();
    logic [31:0] value;
    longint ar_cycle;
    longint start;
    start = tb_cycle;
    forever begin
      axil_read_at(reg_addr("STATUS"), value, ar_cycle);
      if (mh_field_get("STATUS_INIT_DONE", value) == 1) break;
      if (u_dram.first_request_cycle >= 0 && u_dram.first_request_cycle + 1 < ar_cycle) begin
        fail($sformatf("master request at cycle %0d before INIT_DONE", u_dram.first_request_cycle));
        return;
      end
      if (tb_cycle - start > INIT_TIMEOUT) begin
        fail($sformatf("STATUS.INIT_DONE not set %0d cycles after reset", INIT_TIMEOUT));
        return;
      end
      repeat (32) @(posedge clk);
    end
    note($sformatf("INIT_DONE %0d cycles after reset", tb_cycle - start));
  endtask

  task automatic apply_setup();
    string lines[$];
    string op;
    string name;
    int index;
    logic [31:0] value;
    void'(read_lines({case_dir, "/setup.txt"}, lines, 1'b1));
    foreach (lines[i]) begin
      if ($sscanf(lines[i], "%s %s %h %h", op, name, index, value) != 4 || op != "W") begin
        fail($sformatf("setup.txt: unparsed line '%s'", lines[i]));
        continue;
      end
      if (mh_reg_addr(name, index) < 0) begin
        fail($sformatf("setup.txt: register %s[%0d] unknown to the register header", name, index));
        continue;
      end
      reg_write_check(name, index, value);
      if (name inside {"RV_COL", "COLPERM", "SEED", "QPP"}) table_written[name][index] = value;
      if (name == "DEC_CTRL") iter_cap = mh_reg_expect("DEC_CTRL", value) & 32'hF;
      if (name == "DEC_WATCHDOG") watchdog_cycles = int'(value);
    end
    note($sformatf("setup: %0d register writes", lines.size()));
  endtask

  task automatic start_rings();
    desc_prod = 0;
    desc_cons_seen = 0;
    cpl_cons = 0;
    have_finish = 1'b0;
    index_line.delete();
    for (int e = 0; e < (1 << cpl_log2); e++) begin
      u_dram.poke_beat(cpl_base + AXI_ADDR_W'(e * RING_ENTRY), POISON);
      entry_free_cycle[e] = tb_cycle;
    end
    reg_write_check("DESC_BASE_LO", 0, desc_base[31:0]);
    reg_write_check("DESC_BASE_HI", 0, 32'(desc_base[39:32]));
    reg_write_check("DESC_SIZE", 0, desc_log2);
    reg_write_check("CPL_BASE_LO", 0, cpl_base[31:0]);
    reg_write_check("CPL_BASE_HI", 0, 32'(cpl_base[39:32]));
    reg_write_check("CPL_SIZE", 0, cpl_log2);
    irq_enable_mask = mh_const("IRQ_ALL_MASK");
    reg_write_check("IRQ_ENABLE", 0, irq_enable_mask);
    reg_write_check("CTRL", 0, mh_field_put("CTRL_ENABLE", 1));
  endtask

  function automatic bit is_done(input int line);
    foreach (completed[i]) if (completed[i] == line) return 1'b1;
    return 1'b0;
  endfunction

  // a negative count waits for one descriptor instead, -1 for the first line
  function automatic bit cpl_reached(input longint after_cpl);
    if (after_cpl >= 0) return completed_total >= after_cpl;
    return is_done(int'(-after_cpl - 1));
  endfunction

  // jobs in flight at a reset end without a completion, and the host posts them again unless
  // the case expects none
  function automatic void forget_lost_jobs();
    foreach (index_line[index])
    if (expects[index_line[index]].status != NO_COMPLETION) begin
      posted.delete(index_line[index]);
      note($sformatf(
           "descriptor %0d was in flight at the reset and will be posted again", index_line[index]
           ));
    end
    index_line.delete();
  endfunction

  // host actions, in file order, each once its trigger holds
  task automatic run_actions();
    string tokens[$];
    longint after_cpl;
    longint after_sf;
    longint after_cycles;
    longint pause;
    bit parsed;
    int index;
    logic [31:0] value;
    logic [31:0] mask;
    logic [31:0] wanted;
    while (next_action < actions.size()) begin
      split(actions[next_action], tokens);
      parsed = tokens.size() >= 5;
      if (parsed) begin
        if (!parse_dec(tokens[0], after_cpl)) parsed = 1'b0;
        if (!parse_dec(tokens[1], after_sf)) parsed = 1'b0;
        if (!parse_dec(tokens[2], after_cycles)) parsed = 1'b0;
      end
      if (!parsed) begin
        fail($sformatf("actions.txt: unparsed line '%s'", actions[next_action]));
        return;
      end
      while (!cpl_reached(after_cpl) || markers[0] < after_sf || tb_cycle < after_cycles)
      @(posedge clk);
      if (tokens[3] == "W" && (tokens.size() == 7 || tokens.size() == 8) && $sscanf(
              {tokens[5], " ", tokens[6]}, "%h %h", index, value
          ) == 2) begin
        // an optional eighth word gives the byte strobe, all four bytes by default
        logic [3:0] strobe;
        strobe = 4'hF;
        if (tokens.size() == 8 && $sscanf(tokens[7], "%h", strobe) != 1)
          fail($sformatf("actions.txt: unparsed line '%s'", actions[next_action]));
        else if (mh_reg_addr(tokens[4], index) < 0)
          fail($sformatf(
               "actions.txt: register %s[%0d] unknown to the register header", tokens[4], index));
        else begin
          longint taken_cycle;
          longint bvalid_cycle;
          note($sformatf("action: %s[%0d] = %h, strobe %h", tokens[4], index, value, strobe));
          axil_write_strobe_at(reg_addr(tokens[4], index), value, strobe, taken_cycle,
                               bvalid_cycle);
          if (tokens[4] == "CAR_CTRL" && mh_field_get("CAR_CTRL_ABORT", value) != 0 &&
              index < N_CARRIERS) begin
            abort_cycle[index] = tb_cycle;
            abort_taken_cycle[index] = taken_cycle;
            abort_bvalid_cycle[index] = bvalid_cycle;

            // TIME after the write response, later than the abort took effect
            reg_read("TIME", 0, abort_time[index]);
          end
          if (tokens[4] == "PARITY_INJECT" && mh_field_get("PARITY_INJECT_ARM", value) != 0)
            arm_cycle = tb_cycle;
          if (tokens[4] == "DEC_WATCHDOG") watchdog_cycles = int'(value);
          if (tokens[4] == "IRQ_ENABLE") irq_enable_mask = mh_reg_expect("IRQ_ENABLE", value);
          if (tokens[4] == "DEC_CTRL") iter_cap = mh_reg_expect("DEC_CTRL", value) & 32'hF;
        end
      end else if (tokens[3] == "R" && tokens.size() == 6 && $sscanf(
              tokens[5], "%h", index
          ) == 1) begin
        logic [31:0] time_now;
        if (mh_reg_addr(tokens[4], index) < 0)
          fail($sformatf(
               "actions.txt: register %s[%0d] unknown to the register header", tokens[4], index));
        else begin
          reg_read(tokens[4], index, value);
          reg_read("TIME", 0, time_now);
          note($sformatf("read: %s[%0d] = %h at TIME %0d after %0d markers, %0d completions",
                         tokens[4], index, value, time_now, markers[0], completed_total));
        end
      end else if (tokens[3] == "E" && tokens.size() == 8 && $sscanf(
              {tokens[5], " ", tokens[6], " ", tokens[7]}, "%h %h %h", index, mask, wanted
          ) == 3) begin
        if (mh_reg_addr(tokens[4], index) < 0)
          fail($sformatf(
               "actions.txt: register %s[%0d] unknown to the register header", tokens[4], index));
        else begin
          reg_read(tokens[4], index, value);
          if ((value & mask) != wanted)
            fail($sformatf("%s[%0d] = %h, expected %h under mask %h", tokens[4], index, value,
                           wanted, mask));
          else note($sformatf("read: %s[%0d] = %h as expected", tokens[4], index, value));
        end
      end else if (tokens[3] == "U" && tokens.size() == 7 && $sscanf(
              {tokens[5], " ", tokens[6]}, "%h %h", index, value
          ) == 2) begin
        longint start;
        logic [31:0] status;
        start = tb_cycle;
        if (mh_reg_addr(tokens[4], index) < 0)
          fail($sformatf(
               "actions.txt: register %s[%0d] unknown to the register header", tokens[4], index));
        else
          forever begin
            reg_read(tokens[4], index, status);
            if ((status & value) == 0) break;
            if (tb_cycle - start > AXIL_TIMEOUT) begin
              fail($sformatf("%s[%0d] & %h still set after %0d cycles", tokens[4], index, value,
                             AXIL_TIMEOUT));
              break;
            end
          end
      end else if ((tokens[3] == "B" || tokens[3] == "A") && tokens.size() == 6) begin
        logic [AXI_ADDR_W-1:0] low;
        logic [AXI_ADDR_W-1:0] high;
        int scanned;
        longint seen;
        bit is_write;
        if ($sscanf({tokens[4], " ", tokens[5]}, "%h %h", low, high) != 2) begin
          fail($sformatf("actions.txt: unparsed line '%s'", actions[next_action]));
          return;
        end

        // wait for the first write (B) or read (A) burst into the range after the trigger
        is_write = tokens[3] == "B";
        scanned = u_dram.requests.size();
        seen = -1;
        while (seen < 0) begin
          @(posedge clk);
          while (seen < 0 && scanned < u_dram.requests.size()) begin
            if (u_dram.requests[scanned].is_write == is_write &&
                u_dram.requests[scanned].addr < high &&
                u_dram.requests[scanned].addr +
                AXI_ADDR_W'((u_dram.requests[scanned].len + 1) * (AXI_DATA_W / 8)) > low)
              seen = u_dram.requests[scanned].cycle;
            scanned++;
          end
        end
        note($sformatf("action: %s burst into %h to %h at cycle %0d",
                       is_write ? string'("write") : string'("read"), low, high, seen));
      end else if (tokens[3] == "S" && tokens.size() == 8 && $sscanf(
              {tokens[5], " ", tokens[6], " ", tokens[7]}, "%h %h %h", index, value, mask
          ) == 3) begin
        if (mh_reg_addr(tokens[4], index) < 0)
          fail($sformatf(
               "actions.txt: register %s[%0d] unknown to the register header", tokens[4], index));
        else same_cycle_sweep(tokens[4], index, value, mask);
      end else if (tokens[3] == "P" && tokens.size() == 5) begin
        if (!parse_dec(tokens[4], pause)) begin
          fail($sformatf("actions.txt: unparsed line '%s'", actions[next_action]));
          return;
        end
        repeat (pause) @(posedge clk);
      end else begin
        fail($sformatf("actions.txt: unparsed line '%s'", actions[next_action]));
        return;
      end
      next_action++;
    end
  endtask

  // descriptors in order, each once its completion and marker counts are reached
  task automatic post_descriptors();
    logic [31:0] value;
    logic [255:0] beat;
    logic [AXI_ADDR_W-1:0] out_addr;
    int ring_size;
    int outstanding;
    ring_size = 1 << desc_log2;
    foreach (descs[line]) begin
      if (posted.exists(line)) continue;
      while (!cpl_reached(descs[line].after_cpl) || markers[0] < descs[line].after_sf)
      repeat (16) @(posedge clk);

      // room in the ring, and descriptor indices stay unique among jobs in flight
      forever begin
        outstanding = index_line.size();
        if (((desc_prod - desc_cons_seen) & mh_ring_index_mask(
                desc_log2
            )) < ring_size && outstanding < 2 * ring_size - 1)
          break;
        reg_read("DESC_CONS", 0, value);
        desc_cons_seen = int'(value);
        repeat (16) @(posedge clk);
      end

      beat = descs[line].beat;
      if (descs[line].deadline_rel != 0) begin
        reg_read("TIME", 0, value);
        beat = beat_field_set(beat, "DESC_DEADLINE", value + 32'(descs[line].deadline_rel));
        deadline_cycle[line] = tb_cycle + descs[line].deadline_rel;
      end
      u_dram.poke_beat(desc_base + AXI_ADDR_W'(mh_ring_slot(desc_prod, desc_log2) * RING_ENTRY),
                       beat);
      if (index_line.exists(desc_prod))
        fail($sformatf("descriptor index %h reused while in flight", desc_prod));
      index_line[desc_prod] = line;
      line_index[line] = desc_prod;
      poke_cycle[line] = tb_cycle;
      posted[line] = 1'b1;

      // bytes past the output in its last beat must survive the job
      if (expects[line].out_bytes > 0) begin
        out_addr = {
          beat_field(beat, "DESC_OUT_ADDR_HI") [7:0], beat_field(beat, "DESC_OUT_ADDR_LO")
        };
        tail_snapshot[line].delete();
        for (int b = expects[line].out_bytes; b % 32 != 0; b++)
        tail_snapshot[line].push_back(u_dram.peek_byte(out_addr + AXI_ADDR_W'(b)));
      end

      desc_prod = (desc_prod + 1) & mh_ring_index_mask(desc_log2);
      reg_write("DESC_PROD", 0, desc_prod);
      post_cycle[line] = tb_cycle;
    end
  endtask

  function automatic bit killed_early(input int status);
    return status != mh_const("ST_OK") && status != mh_const("ST_CRC_FAIL");
  endfunction

  // output bytes as the block wrote them, for a model that takes them further
  function automatic void dump_output(input int line, input logic [AXI_ADDR_W-1:0] addr,
                                      input int count);
    int fd;
    fd = $fopen($sformatf("%s/out%0d.txt", dump_dir, line), "w");
    if (fd == 0) begin
      fail($sformatf("cannot write %s/out%0d.txt", dump_dir, line));
      return;
    end
    for (int b = 0; b < count; b++) $fwrite(fd, "%02h\n", u_dram.peek_byte(addr + AXI_ADDR_W'(b)));
    $fclose(fd);
  endfunction

  function automatic void check_completion(input logic [255:0] cpl, input int entry,
                                           input logic [31:0] time_now);
    int index;
    int line;
    int status;
    int flags;
    string who;
    logic [255:0] desc;
    expect_line_t e;
    logic [AXI_ADDR_W-1:0] out_addr;
    int mismatches;
    int first_bad;

    if (cpl == POISON) begin
      fail($sformatf("completion ring entry %0d not written before CPL_PROD passed it", entry));
      return;
    end
    index = int'(beat_field(cpl, "CPL_DESC_INDEX"));
    if (!index_line.exists(index)) begin
      fail($sformatf("completion with DESC_INDEX %h matches no descriptor in flight", index));
      return;
    end
    line = index_line[index];
    index_line.delete(index);
    if (is_done(line)) begin
      fail($sformatf("second completion for descriptor %0d", line));
      return;
    end
    if (expects[line].status == NO_COMPLETION) begin
      fail($sformatf(
           "completion for descriptor %0d, which the case expects to end without one", line));
      return;
    end
    completed.push_back(line);
    completed_total++;
    epoch_completions++;
    desc = descs[line].beat;
    e = expects[line];
    who = $sformatf("descriptor %0d (index %h)", line, index);

    status = int'(beat_field(cpl, "CPL_STATUS"));
    flags = int'(beat_field(cpl, "CPL_FLAGS"));
    if (e.alt_status >= 0 && status == e.alt_status && status != e.status) begin
      e.status = e.alt_status;
      e.flags_mask = e.alt_flags_mask;
      e.flags = e.alt_flags;
      e.out_bytes = 0;
      note($sformatf("%s: ended by the abort in flight", who));
    end

    // an error response to a write of this entry must show as RETRIED
    begin
      int errors;
      errors = u_dram.write_errors(cpl_base + AXI_ADDR_W'(entry * RING_ENTRY),
                                   entry_free_cycle[entry], tb_cycle);
      if (((flags & mh_const("FLAG_RETRIED")) != 0) != (errors > 0))
        fail($sformatf("%s: flags %h after %0d error responses to its completion write", who,
                       flags, errors));
    end
    status_histogram[status]++;
    if (e.alt_status >= 0 && status inside {mh_const("ST_OK"), mh_const("ST_CRC_FAIL")})
      epoch_cb_settled += e.num_cb;
    if (status == mh_const("ST_CRC_FAIL")) epoch_crc_fail++;
    if (status inside {mh_const("ST_FRONT_END_ERROR"), mh_const("ST_LATE"),
                       mh_const("ST_DECODER_TIMEOUT"), mh_const("ST_PARITY_ERROR"),
                       mh_const("ST_OUTPUT_ERROR"), mh_const("ST_ABORTED"),
                       mh_const("ST_INPUT_ERROR")})
      epoch_killed++;
    note($sformatf(
         "%s: status %0d flags %h slot %0d cb %0d crc_ok %h iter %0d finish %0d",
         who,
         status,
         flags,
         beat_field(
             cpl, "CPL_SLOT"
         ),
         beat_field(
             cpl, "CPL_NUM_CB"
         ),
         beat_field(
             cpl, "CPL_CB_CRC_OK"
         ),
         beat_field(
             cpl, "CPL_MAX_ITER"
         ),
         beat_field(
             cpl, "CPL_FINISH_TIME"
         )
         ));

    if (status != e.status) fail($sformatf("%s: status %0d, expected %0d", who, status, e.status));
    if ((flags & e.flags_mask) != e.flags)
      fail($sformatf("%s: flags %h, expected %h under mask %h", who, flags, e.flags, e.flags_mask));
    if (status != mh_const("ST_DESC_ERROR")) begin
      if (beat_field(cpl, "CPL_HARQ_PROC") != beat_field(desc, "DESC_HARQ_PROC"))
        fail($sformatf(
             "%s: HARQ_PROC %0d, descriptor has %0d",
             who,
             beat_field(
                 cpl, "CPL_HARQ_PROC"
             ),
             beat_field(
                 desc, "DESC_HARQ_PROC"
             )
             ));
      if (beat_field(cpl, "CPL_SUBFRAME") != beat_field(desc, "DESC_SUBFRAME"))
        fail($sformatf(
             "%s: SUBFRAME %0d, descriptor has %0d",
             who,
             beat_field(
                 cpl, "CPL_SUBFRAME"
             ),
             beat_field(
                 desc, "DESC_SUBFRAME"
             )
             ));
    end
    if (status == mh_const(
            "ST_ILLEGAL"
        ) || status == mh_const(
            "ST_PROCESS_BUSY"
        ) || status == mh_const(
            "ST_DESC_ERROR"
        )) begin
      if (beat_field(cpl, "CPL_SLOT") != 0)
        fail($sformatf("%s: rejected job reports slot %0d", who, beat_field(cpl, "CPL_SLOT")));
    end
    if (!killed_early(status) && e.status == status) begin
      if (beat_field(cpl, "CPL_NUM_CB") != e.num_cb)
        fail($sformatf("%s: NUM_CB %0d, expected %0d", who, beat_field(cpl, "CPL_NUM_CB"), e.num_cb
             ));
      if (beat_field(cpl, "CPL_CB_CRC_OK") != e.cb_crc_ok)
        fail($sformatf(
             "%s: CB_CRC_OK %h, expected %h", who, beat_field(cpl, "CPL_CB_CRC_OK"), e.cb_crc_ok));
      if (int'(beat_field(cpl, "CPL_MAX_ITER")) > iter_cap)
        fail($sformatf(
             "%s: MAX_ITER %0d above the cap %0d", who, beat_field(cpl, "CPL_MAX_ITER"), iter_cap));
    end

    // finish times follow ring order and lie in the past
    if (have_finish && $signed(beat_field(cpl, "CPL_FINISH_TIME") - last_finish) < 0)
      fail($sformatf(
           "%s: FINISH_TIME %0d before the previous completion's %0d",
           who,
           beat_field(
               cpl, "CPL_FINISH_TIME"
           ),
           last_finish
           ));
    if ($signed(time_now - beat_field(cpl, "CPL_FINISH_TIME")) < 0)
      fail($sformatf(
           "%s: FINISH_TIME %0d after TIME %0d", who, beat_field(cpl, "CPL_FINISH_TIME"), time_now
           ));
    last_finish = beat_field(cpl, "CPL_FINISH_TIME");
    have_finish = 1'b1;

    // decoded bytes
    if (e.out_bytes > 0) begin
      out_addr = {beat_field(desc, "DESC_OUT_ADDR_HI") [7:0], beat_field(desc, "DESC_OUT_ADDR_LO")};
      if (dump_dir != "") dump_output(line, out_addr, e.out_bytes);
      mismatches = 0;
      first_bad = -1;
      for (int b = 0; b < out_bytes[line].size(); b++)
      if (u_dram.peek_byte(out_addr + AXI_ADDR_W'(b)) != out_bytes[line][b]) begin
        if (first_bad < 0) first_bad = b;
        mismatches++;
      end
      if (mismatches > 0)
        fail($sformatf(
             "%s: %0d of %0d output bytes differ, first at byte %0d (%h, expected %h)",
             who,
             mismatches,
             e.out_bytes,
             first_bad,
             u_dram.peek_byte(
                 out_addr + AXI_ADDR_W'(first_bad)
             ),
             out_bytes[line][first_bad]
             ));
      for (int b = 0; b < tail_snapshot[line].size(); b++)
      if (u_dram.peek_byte(out_addr + AXI_ADDR_W'(e.out_bytes + b)) != tail_snapshot[line][b]) begin
        fail($sformatf("%s: byte %0d past the output was written", who, e.out_bytes + b));
        break;
      end
    end

    if (iter_expect.exists(line) && status == e.status && !killed_early(status) &&
        int'(beat_field(cpl, "CPL_MAX_ITER")) != iter_expect[line])
      fail($sformatf(
           "%s: MAX_ITER %0d, expected %0d", who, beat_field(cpl, "CPL_MAX_ITER"), iter_expect[line]
           ));
    if (field_checks.exists(line))
      foreach (field_checks[line][i]) begin
        field_check_t check;
        logic [31:0] value;
        check = field_checks[line][i];
        value = beat_field(cpl, check.name);
        if ((value & check.mask) != check.value)
          fail($sformatf("%s: %s %h, expected %h under mask %h", who, check.name, value,
                         check.value, check.mask));
      end
    if (reserved_zero.exists(line)) begin
      logic [255:0] used;
      string names[12] = '{
          "CPL_STATUS",
          "CPL_SLOT",
          "CPL_DESC_INDEX",
          "CPL_FLAGS",
          "CPL_HARQ_PROC",
          "CPL_SUBFRAME",
          "CPL_CB_CRC_OK",
          "CPL_NUM_CB",
          "CPL_MAX_ITER",
          "CPL_NOISE_VAR",
          "CPL_TIMING_OFFSET",
          "CPL_FINISH_TIME"
      };
      used = '0;
      foreach (names[i]) used[32*mh_field_word(names[i])+:32] |= 32'(mh_field_mask(names[i]));
      if ((cpl & ~used) != '0)
        fail($sformatf("%s: bits outside the completion fields set (%h)", who, cpl & ~used));
    end
    cpl_written[line] = u_dram.last_write_cycle(cpl_base + AXI_ADDR_W'(entry * RING_ENTRY));

    // a job killed after its front end keeps its estimates
    if (est_expect.exists(line) && status == e.status &&
        (!killed_early(status) || est_killed.exists(line))) begin
      int noise;
      int timing;
      noise  = int'(beat_field(cpl, "CPL_NOISE_VAR"));
      timing = int'($signed(16'(beat_field(cpl, "CPL_TIMING_OFFSET"))));
      if (noise < est_expect[line][0] - est_expect[line][1] ||
          noise > est_expect[line][0] + est_expect[line][1])
        fail($sformatf("%s: NOISE_VAR %0d, the model gives %0d +- %0d", who, noise,
                       est_expect[line][0], est_expect[line][1]));
      if (timing < est_expect[line][2] - est_expect[line][3] ||
          timing > est_expect[line][2] + est_expect[line][3])
        fail($sformatf("%s: TIMING_OFFSET %0d, the model gives %0d +- %0d", who, timing,
                       est_expect[line][2], est_expect[line][3]));
    end
    check_against_reference(cpl, desc, line, entry, who);
  endfunction

  // how far an aborted job had come, from its master requests before the abort
  function automatic string abort_stage(input int line, input logic [255:0] desc,
                                        input longint abort_at);
    logic [AXI_ADDR_W-1:0] out_addr;
    longint after;
    bit harq_read;
    bit harq_write;
    bit output_write;
    after = post_cycle.exists(line) ? post_cycle[line] : 0;
    out_addr = {beat_field(desc, "DESC_OUT_ADDR_HI") [7:0], beat_field(desc, "DESC_OUT_ADDR_LO")};
    harq_read = 1'b0;
    harq_write = 1'b0;
    if (harq_addr.exists(line))
      foreach (harq_addr[line][i]) begin
        logic [AXI_ADDR_W-1:0] high;
        high = harq_addr[line][i] + AXI_ADDR_W'(harq_beats[line][i] * 32);
        if (u_dram.first_burst(harq_addr[line][i], high, 1'b0, after, abort_at) >= 0)
          harq_read = 1'b1;
        if (u_dram.first_burst(harq_addr[line][i], high, 1'b1, after, abort_at) >= 0)
          harq_write = 1'b1;
      end
    output_write = u_dram.first_burst(out_addr, out_addr + AXI_ADDR_W'(1 << 16), 1'b1, after,
                                      abort_at) >= 0;
    if (output_write) return "after its first output write";
    if (harq_write) return "during its HARQ write-back";
    if (harq_read) return "after its first HARQ read";
    if (!harq_addr.exists(line)) return "(no HARQ area known)";
    return "before any master request of its own";
  endfunction

  // the last error response on the job's own addresses, picked by its status: the output
  // buffer for OUTPUT_ERROR, the transport block for INPUT_ERROR, the ring entry for
  // DESC_ERROR, and the completion ring entry otherwise
  function automatic longint own_error(input logic [255:0] cpl, input logic [255:0] desc,
                                       input int line, input int entry, input longint written,
                                       output string source);
    int status;
    int bytes;
    int qm;
    longint after;
    logic [AXI_ADDR_W-1:0] low;
    status = int'(beat_field(cpl, "CPL_STATUS"));
    after = post_cycle.exists(line) ? post_cycle[line] : 0;
    qm = 2 * (int'(beat_field(desc, "DESC_MODULATION")) + 1);
    if (status == mh_const("ST_OUTPUT_ERROR")) begin
      low = {beat_field(desc, "DESC_OUT_ADDR_HI") [7:0], beat_field(desc, "DESC_OUT_ADDR_LO")};

      // an encode job writes G = 144 M Qm bits, a decode job the TB
      if (beat_field(desc, "DESC_OPCODE") == mh_const("OPCODE_ENCODE"))
        bytes = 18 * int'(beat_field(desc, "DESC_NUM_RB")) * qm;
      else bytes = int'(beat_field(desc, "DESC_TB_SIZE")) / 8;
      source = "its output buffer";
    end else if (status == mh_const("ST_INPUT_ERROR")) begin
      low = {beat_field(desc, "DESC_IN_ADDR_HI") [7:0], beat_field(desc, "DESC_IN_ADDR_LO")};
      bytes = int'(beat_field(desc, "DESC_TB_SIZE")) / 8;
      source = "its transport block";
    end else if (status == mh_const("ST_DESC_ERROR")) begin
      low = desc_base + AXI_ADDR_W'(
          mh_ring_slot(int'(beat_field(cpl, "CPL_DESC_INDEX")), desc_log2) * RING_ENTRY);
      bytes = RING_ENTRY;
      source = "its descriptor ring entry";
    end else begin
      low = cpl_base + AXI_ADDR_W'(entry * RING_ENTRY);
      bytes = RING_ENTRY;
      after = entry_free_cycle[entry];
      source = "its completion ring entry";
    end
    return u_dram.last_error_in(low, low + AXI_ADDR_W'(bytes), after, written);
  endfunction

  // the completion against the run without the fault, and the recovery time of a faulted job
  function automatic void check_against_reference(input logic [255:0] cpl, input logic [255:0] desc,
                                                  input int line, input int entry,
                                                  input string who);
    record_t r;
    record_t q;
    logic [AXI_ADDR_W-1:0] out_addr;
    longint event_cycle;
    longint figure;
    string kind;
    string source;
    r.status = int'(beat_field(cpl, "CPL_STATUS"));
    r.flags = beat_field(cpl, "CPL_FLAGS");
    r.cb_crc_ok = beat_field(cpl, "CPL_CB_CRC_OK");
    r.num_cb = int'(beat_field(cpl, "CPL_NUM_CB"));
    r.max_iter = int'(beat_field(cpl, "CPL_MAX_ITER"));
    r.estimates = cpl[32*5+:32];
    r.written = u_dram.last_write_cycle(cpl_base + AXI_ADDR_W'(entry * RING_ENTRY));
    r.out_hash = '0;
    r.harq_hash = '0;

    // memory contents are hashed only when a run without the fault takes part
    if (have_ref || dump_fd != 0) begin
      out_addr = {beat_field(desc, "DESC_OUT_ADDR_HI") [7:0], beat_field(desc, "DESC_OUT_ADDR_LO")};
      r.out_hash = hash_bytes(out_addr, int'(beat_field(desc, "DESC_TB_SIZE")) / 8,
                              64'hCBF29CE484222325);
      r.harq_hash = 64'hCBF29CE484222325;
      if (harq_addr.exists(line))
        foreach (harq_addr[line][i])
        r.harq_hash = hash_bytes(harq_addr[line][i], harq_beats[line][i] * 32, r.harq_hash);
    end
    if (r.written < 0) fail($sformatf("%s: no write of completion ring entry %0d seen", who, entry));
    if (dump_fd != 0)
      $fdisplay(dump_fd, "%0d %0d %h %h %0d %0d %h %0d %h %h", line, r.status, r.flags, r.cb_crc_ok,
                r.num_cb, r.max_iter, r.estimates, r.written, r.out_hash, r.harq_hash);

    kind = events.exists(line) ? events[line].kind : "";
    if (have_ref && kind == "") begin
      if (!ref_records.exists(line))
        fail($sformatf("%s: no completion in the run without the fault", who));
      else begin
        q = ref_records[line];
        if (r.status != q.status || r.flags != q.flags || r.cb_crc_ok != q.cb_crc_ok ||
            r.num_cb != q.num_cb || r.max_iter != q.max_iter || r.estimates != q.estimates)
          fail($sformatf(
               "%s: completion differs from the run without the fault (status %0d/%0d flags %h/%h crc_ok %h/%h iter %0d/%0d estimates %h/%h)",
               who, r.status, q.status, r.flags, q.flags, r.cb_crc_ok, q.cb_crc_ok, r.max_iter,
               q.max_iter, r.estimates, q.estimates));
        if (r.out_hash != q.out_hash)
          fail($sformatf("%s: output bytes differ from the run without the fault", who));
        if (r.harq_hash != q.harq_hash)
          fail($sformatf("%s: HARQ buffer differs from the run without the fault", who));
      end
    end
    if (kind == "" || kind == "dependent") return;

    // recovery time
    event_cycle = -1;
    source = kind;
    if (kind == "bus") begin
      event_cycle = own_error(cpl, desc, line, entry, r.written, source);
      if (event_cycle < 0) begin
        fail($sformatf("%s: no error response on %s before its completion", who, source));
        return;
      end
    end
    else if (kind == "abort") begin
      int carrier;
      carrier = int'(beat_field(desc, "DESC_CARRIER"));
      event_cycle = abort_cycle[carrier];

      // a job that an abort can catch in flight may finish first, but only before the write
      if (r.status != mh_const("ST_ABORTED")) begin
        if (event_cycle >= 0 &&
            $signed(beat_field(cpl, "CPL_FINISH_TIME") - abort_time[carrier]) > 0)
          fail($sformatf("%s: status %0d queued at TIME %0d, after the abort of its carrier at %0d",
                         who, r.status, beat_field(cpl, "CPL_FINISH_TIME"), abort_time[carrier]));
        return;
      end
      if (event_cycle >= 0) note($sformatf("%s: aborted %s", who, abort_stage(line, desc, event_cycle)));

      // a beat that the abort must precede the fetch of, so that its block was still combining
      if (unread_addr.exists(line) && event_cycle >= 0 &&
          u_dram.first_burst(unread_addr[line], unread_addr[line] + AXI_ADDR_W'(AXI_DATA_W / 8), 1'b0,
                             post_cycle[line], event_cycle) >= 0)
        fail($sformatf("%s: the beat at %h was read before the abort, so the case missed its block's combine pass",
                       who, unread_addr[line]));
    end
    else if (kind == "late") begin
      if (deadline_cycle.exists(line) && deadline_cycle[line] < r.written) begin
        event_cycle = deadline_cycle[line];
        source = "deadline";
      end else begin
        event_cycle = post_cycle[line];
        source = "post";
        // a subframe becomes too old when the first symbol of a newer one is stored, which
        // the ports show only as the arrival of that symbol's last sample
        foreach (marker_cycles[int'(beat_field(desc, "DESC_CARRIER"))][i]) begin
          longint stored;
          stored = marker_cycles[int'(beat_field(desc, "DESC_CARRIER"))][i] +
              longint'(sample_period) * (160 + 2048);
          if (stored < r.written && stored > event_cycle) begin
            event_cycle = stored;
            source = "first symbol after a marker";
          end
        end
      end
    end else if (kind == "arm" || kind == "watchdog" || kind == "cap") begin
      int slot;
      slot = int'(beat_field(cpl, "CPL_SLOT"));
      if (kind == "watchdog") source = "watchdog";
      else if (kind == "cap") source = "end of decode";
      else source = events[line].value == 0 ? "staging parity" : "decoder parity";
      event_cycle = probe_cycle(source, slot, post_cycle[line], r.written);
    end else if (kind == "delay") begin
      if (!have_ref) fail($sformatf("%s: no run without the fault to measure the delay", who));
      else if (!ref_records.exists(line))
        fail($sformatf("%s: no completion in the run without the fault", who));
      else event_cycle = ref_records[line].written;
      source = "the run without the fault";
    end
    if (event_cycle < 0) begin
      fail($sformatf("%s: no %s event seen for the recovery time", who, kind));
      return;
    end
    figure = r.written - event_cycle;

    // that arrival precedes the store by the FFT's read and pipeline, so the figure is shown only
    if (source == "first symbol after a marker") begin
      note($sformatf("%s: completion %0d cycles after the arrival of the first symbol that made its subframe old (includes the FFT latency, not checked)",
                     who, figure));
      return;
    end
    recovery_count++;
    if (recovery_count == 1 || figure > recovery_worst) recovery_worst = figure;
    note($sformatf("%s: recovery %0d cycles (%s, from %s)", who, figure, kind, source));
    if (figure > RECOVERY_LIMIT)
      fail($sformatf("%s: completion written %0d cycles after its %s event, above %0d", who,
                     figure, kind, RECOVERY_LIMIT));
  endfunction

  // completions after the interrupt, or by polling CPL_PROD
  task automatic collect_completions();
    logic [31:0] irq_status;
    logic [31:0] prod;
    logic [31:0] time_now;
    int waited;
    int found;
    while (completed_total < expected_total) begin
      waited = 0;
      while (!blk.irq && waited < poll_interval) begin
        @(posedge clk);
        waited++;
      end

      reg_read("IRQ_STATUS", 0, irq_status);
      irq_seen |= irq_status;
      if ((irq_status & irq_enable_mask) != 0) begin
        repeat (2) @(posedge clk);
        if (!blk.irq)
          fail($sformatf(
               "o_irq low while IRQ_STATUS %h and IRQ_ENABLE %h", irq_status, irq_enable_mask));
      end
      if (check_cpl_irq && mh_field_get("IRQ_CPL", irq_status) == 0)
        fail("completions written without IRQ_STATUS.CPL");
      if (irq_status != 0) reg_write("IRQ_STATUS", 0, irq_status);
      if (mh_field_get("IRQ_CPL_HALT", irq_status) != 0) begin
        logic [31:0] status;
        halts++;
        reg_read("STATUS", 0, status);
        if (mh_field_get("STATUS_CPL_HALTED", status) != 1)
          fail("IRQ_STATUS.CPL_HALT without STATUS.CPL_HALTED");
        note("completion ring halted, resuming");
        reg_write("CTRL", 0, mh_field_put("CTRL_ENABLE", 1) | mh_field_put("CTRL_RESUME", 1));
      end

      reg_read("CPL_PROD", 0, prod);
      reg_read("TIME", 0, time_now);
      if (((int'(prod) - cpl_cons) & mh_ring_index_mask(cpl_log2)) > (1 << cpl_log2))
        fail($sformatf("CPL_PROD %h more than the ring ahead of CPL_CONS %h", prod, cpl_cons));
      found = 0;
      while (cpl_cons != int'(prod) && (fail_count == 0 || keep_going)) begin
        logic [AXI_ADDR_W-1:0] entry_addr;
        entry_addr = cpl_base + AXI_ADDR_W'(mh_ring_slot(cpl_cons, cpl_log2) * RING_ENTRY);
        check_completion(u_dram.peek_beat(entry_addr), mh_ring_slot(cpl_cons, cpl_log2), time_now);
        u_dram.poke_beat(entry_addr, POISON);
        entry_free_cycle[mh_ring_slot(cpl_cons, cpl_log2)] = tb_cycle;
        cpl_cons = (cpl_cons + 1) & mh_ring_index_mask(cpl_log2);
        found++;
      end
      if (found > 0) reg_write("CPL_CONS", 0, cpl_cons);
      check_cpl_irq = found > 0 && mh_field_get("IRQ_CPL", irq_status) == 0;
      if (fail_count > 0 && !keep_going) return;
    end
  endtask

  task automatic host_epoch(input bit first);
    if (first) begin
      logic [31:0] value;
      reg_read("ID", 0, value);
    end
    check_reset_values(!first);
    if (reg_reset_only && !first) begin
      check_tables_kept("in traffic");
      tables_across_quiet_reset();
    end
    if (reg_reset_only && (!first || reset_at < 0)) begin
      reg_reset_done = 1'b1;
      finish_test("register reset values read");
    end
    wait_init_done();
    apply_setup();
    start_rings();
    carriers_run = 1'b1;
    fork
      post_descriptors();
      collect_completions();
      run_actions();
    join
  endtask

  // reset in mid-traffic, then an access on every port in the first cycle after it
  task automatic mid_reset();
    logic [31:0] first_write;
    longint released;
    bit read_done;
    bit write_done;
    logic [31:0] value;
    int reset_cycles;

    reset_fired = 1'b1;
    reset_cycles = (sample_period + 3 > 16) ? sample_period + 3 : 16;
    first_write = 32'h0000_005A & mh_const("IRQ_ALL_MASK");
    reset_outstanding = u_dram.outstanding();
    note($sformatf(
         "reset for %0d cycles with %0d memory transactions outstanding",
         reset_cycles,
         reset_outstanding
         ));
    for (int c = 0; c < N_CARRIERS; c++) reset_kick[c] = 1'b1;
    axil_read_busy  = 1'b1;
    axil_write_busy = 1'b1;
    axil_arvalid <= 1'b0;
    axil_awvalid <= 1'b0;
    axil_wvalid <= 1'b0;
    axil_rready <= 1'b0;
    axil_bready <= 1'b0;
    rst_n <= 1'b0;

    // register traffic waits for the second reset cycle, where every ready must already be low
    @(posedge clk);
    axil_araddr  <= reg_addr("ID");
    axil_arvalid <= 1'b1;
    axil_rready  <= 1'b0;
    axil_awaddr  <= reg_addr("IRQ_ENABLE");
    axil_awvalid <= 1'b1;
    axil_wdata   <= first_write;
    axil_wstrb   <= 4'hF;
    axil_wvalid  <= 1'b1;
    axil_bready  <= 1'b0;
    repeat (reset_cycles - 1) @(posedge clk);
    rst_n <= 1'b1;
    released   = tb_cycle;
    reset_release = released;

    read_done  = 1'b0;
    write_done = 1'b0;
    fork
      begin
        do @(posedge clk); while (!blk.axil_arready && tb_cycle - released < AXIL_TIMEOUT);
        axil_arvalid <= 1'b0;
        axil_rready  <= 1'b1;
        do @(posedge clk); while (!blk.axil_rvalid && tb_cycle - released < AXIL_TIMEOUT);
        axil_rready <= 1'b0;
        if (blk.axil_rvalid) begin
          read_done = 1'b1;
          if (blk.axil_rdata != 32'(mh_const("ID_VALUE")) || blk.axil_rresp != RESP_OKAY)
            fail($sformatf(
                 "ID read in the first cycle after reset returned %h resp %0d",
                 blk.axil_rdata,
                 blk.axil_rresp
                 ));
        end
        if (tb_cycle - released > FIRST_ACCESS_LIMIT)
          fail($sformatf("ID read after reset took %0d cycles", tb_cycle - released));
      end
      begin
        bit aw_done;
        bit w_done;
        aw_done = 1'b0;
        w_done  = 1'b0;
        do begin
          @(posedge clk);
          if (axil_awvalid && blk.axil_awready) aw_done = 1'b1;
          if (axil_wvalid && blk.axil_wready) w_done = 1'b1;
          axil_awvalid <= !aw_done;
          axil_wvalid  <= !w_done;
        end while (!(aw_done && w_done) && tb_cycle - released < AXIL_TIMEOUT);
        axil_awvalid <= 1'b0;
        axil_wvalid  <= 1'b0;
        axil_bready  <= 1'b1;
        do @(posedge clk); while (!blk.axil_bvalid && tb_cycle - released < AXIL_TIMEOUT);
        axil_bready <= 1'b0;
        if (blk.axil_bvalid) begin
          write_done = 1'b1;
          if (blk.axil_bresp != RESP_OKAY)
            fail($sformatf("write in the first cycle after reset answered %0d", blk.axil_bresp));
        end
        if (tb_cycle - released > FIRST_ACCESS_LIMIT)
          fail($sformatf("write after reset took %0d cycles", tb_cycle - released));
      end
    join
    if (!read_done) fail("ID read presented at reset release got no response");
    if (!write_done) fail("write presented at reset release got no response");
    axil_read_busy  = 1'b0;
    axil_write_busy = 1'b0;

    reg_read("IRQ_ENABLE", 0, value);
    if (value != 32'(mh_reg_expect("IRQ_ENABLE", first_write)))
      fail($sformatf(
           "IRQ_ENABLE written at reset release reads %h, expected %h",
           value,
           mh_reg_expect(
               "IRQ_ENABLE", first_write
           )
           ));

    epoch_completions = 0;
    epoch_crc_fail = 0;
    epoch_killed = 0;
    epoch_cb_settled = 0;
    check_cpl_irq = 1'b0;
  endtask

  function automatic bit overlaps(input logic [AXI_ADDR_W-1:0] start, input int len,
                                  input window_t window);
    return start < window.high && start + AXI_ADDR_W'((len + 1) * (AXI_DATA_W / 8)) > window.low;
  endfunction

  // every strobed byte of the output requester lies in the window of a job, and a job's
  // window sees no burst and no response once its completion is written
  function automatic void check_output_windows();
    if (windows.num() == 0) return;
    foreach (u_dram.write_spans[i]) begin
      bit contained;
      if (u_dram.write_spans[i].id[AXI_ID_W-1-:2] != REQUESTER_OUTPUT) continue;
      contained = 1'b0;
      foreach (windows[line])
      if (u_dram.write_spans[i].low >= windows[line].low &&
          u_dram.write_spans[i].high <= windows[line].high)
        contained = 1'b1;
      if (!contained)
        fail($sformatf("output write of bytes %h to %h at cycle %0d lies outside the output of every job",
                       u_dram.write_spans[i].low, u_dram.write_spans[i].high - 1,
                       u_dram.write_spans[i].cycle));
    end
    foreach (windows[line]) begin
      int bursts;
      longint answered;
      if (!cpl_written.exists(line)) continue;
      bursts = 0;
      answered = -1;
      foreach (u_dram.requests[i])
      if (u_dram.requests[i].is_write && overlaps(u_dram.requests[i].addr, u_dram.requests[i].len,
                                                  windows[line])) begin
        bursts++;
        if (u_dram.requests[i].cycle >= cpl_written[line])
          fail($sformatf("descriptor %0d: output burst at %h issued at cycle %0d, its completion written at %0d",
                         line, u_dram.requests[i].addr, u_dram.requests[i].cycle,
                         cpl_written[line]));
      end
      foreach (u_dram.write_responses[i])
      if (overlaps(u_dram.write_responses[i].addr, u_dram.write_responses[i].len, windows[line])) begin
        answered = u_dram.write_responses[i].cycle;
        if (answered >= cpl_written[line])
          fail($sformatf("descriptor %0d: output burst at %h answered at cycle %0d, its completion written at %0d",
                         line, u_dram.write_responses[i].addr, answered, cpl_written[line]));
      end
      note($sformatf("descriptor %0d: %0d output bursts, last answered at cycle %0d, completion written at %0d",
                     line, bursts, answered, cpl_written[line]));
    end
  endfunction

  // cycle in which the first write burst into a job's output was taken, -1 if none
  function automatic longint first_output_write(input int line);
    logic [255:0] desc;
    logic [AXI_ADDR_W-1:0] low;
    if (!poke_cycle.exists(line)) return -1;
    desc = descs[line].beat;
    low  = {beat_field(desc, "DESC_OUT_ADDR_HI") [7:0], beat_field(desc, "DESC_OUT_ADDR_LO")};
    return u_dram.first_burst(low, low + AXI_ADDR_W'(beat_field(desc, "DESC_TB_SIZE") / 8), 1'b1,
                              poke_cycle[line], tb_cycle);
  endfunction

  // one failure for the job furthest over its budget, with the number of jobs over
  function automatic void check_pace();
    int over;
    int worst;
    longint worst_gap;
    over = 0;
    worst = -1;
    worst_gap = 0;
    foreach (paces[i]) begin
      longint first;
      longint from;
      first = first_output_write(paces[i].line);
      from  = first_output_write(paces[i].from);
      if (first < 0 || from < 0) begin
        fail($sformatf("descriptor %0d: no output write of it or of descriptor %0d to measure",
                       paces[i].line, paces[i].from));
        continue;
      end
      note($sformatf("descriptor %0d: first output write %0d cycles after that of descriptor %0d (budget %0d)",
                     paces[i].line, first - from, paces[i].from, paces[i].limit));
      if (first - from > paces[i].limit) begin
        over++;
        if (worst < 0 || first - from - paces[i].limit > worst_gap) begin
          worst = i;
          worst_gap = first - from - paces[i].limit;
        end
      end
    end
    if (worst >= 0)
      fail($sformatf("%0d of %0d jobs over the front-end budget, furthest descriptor %0d: first output write %0d cycles after that of descriptor %0d, budget %0d",
                     over, paces.size(), paces[worst].line,
                     paces[worst].limit + worst_gap, paces[worst].from, paces[worst].limit));
  endfunction

  task automatic final_checks();
    logic [31:0] value;
    logic [31:0] prod;
    longint start;

    start = tb_cycle;
    forever begin
      reg_read("STATUS", 0, value);
      if (mh_field_get("STATUS_IDLE", value) == 1) break;
      if (tb_cycle - start > IDLE_TIMEOUT) begin
        fail($sformatf("STATUS.IDLE not set %0d cycles after the last completion", IDLE_TIMEOUT));
        break;
      end
      repeat (32) @(posedge clk);
    end
    reg_read("DESC_CONS", 0, value);
    if (int'(value) != desc_prod) fail($sformatf("DESC_CONS %h, DESC_PROD %h", value, desc_prod));
    reg_read("CPL_PROD", 0, prod);
    if (int'(prod) != cpl_cons)
      fail($sformatf("CPL_PROD %h moved past the last completion %h", prod, cpl_cons));
    reg_read("STAT_JOBS", 0, value);
    if (int'(value) != epoch_completions)
      fail($sformatf("STAT_JOBS %0d for %0d completions", value, epoch_completions));
    reg_read("STAT_CRC_FAIL", 0, value);
    if (int'(value) != epoch_crc_fail)
      fail($sformatf("STAT_CRC_FAIL %0d for %0d CRC_FAIL completions", value, epoch_crc_fail));
    foreach (stat_expect[name]) begin
      reg_read(name, 0, value);
      if (stat_expect_high.exists(name)) begin
        int low;

        // the range leaves open every block of a job that an abort could catch in flight, and
        // such a job that ended by its result counts all its blocks
        low = stat_expect[name] + ((name == "STAT_CB") ? epoch_cb_settled : 0);
        if (int'(value) < low || int'(value) > stat_expect_high[name])
          fail($sformatf("%s %0d, the model expects %0d to %0d", name, value, low,
                         stat_expect_high[name]));
        else note($sformatf("%s within %0d to %0d", name, low, stat_expect_high[name]));
      end else if (int'(value) != stat_expect[name])
        fail($sformatf("%s %0d, the model expects %0d", name, value, stat_expect[name]));
    end
    // without the model's count, from the completions, each checked against the model
    reg_read("STAT_KILLED", 0, value);
    note($sformatf("STAT_KILLED %0d", value));
    if (!stat_expect.exists("STAT_KILLED") && int'(value) != epoch_killed)
      fail($sformatf("STAT_KILLED %0d for %0d completions with a kill status", value,
                     epoch_killed));
    reg_read("STAT_CB", 0, value);
    note($sformatf("STAT_CB %0d", value));
    for (int c = 0; c < N_CARRIERS; c++) begin
      reg_read("CAR_STATUS", c, value);
      if (value != 0) note($sformatf("CAR_STATUS[%0d] %h", c, value));
      if (car_status_mask.exists(c) && (value & car_status_mask[c]) != car_status_value[c])
        fail($sformatf("CAR_STATUS[%0d] %h, expected %h under mask %h", c, value,
                       car_status_value[c], car_status_mask[c]));
    end
    reg_read("IRQ_STATUS", 0, value);
    irq_seen |= value;
    note($sformatf("interrupt causes seen %h", irq_seen));
    if (irq_check && (irq_seen & irq_check_mask) != irq_check_value)
      fail($sformatf("interrupt causes seen %h, expected %h under mask %h", irq_seen,
                     irq_check_value, irq_check_mask));
    if (recovery_count > 0)
      note($sformatf("recovery worst %0d cycles over %0d faulted jobs (limit %0d)", recovery_worst,
                     recovery_count, RECOVERY_LIMIT));
    check_fetch_across_abort();
    if (same_cycle_wanted > 0) begin
      if (same_cycle_sweeps != same_cycle_wanted)
        fail($sformatf("%0d of %0d read and write sweeps ran", same_cycle_sweeps,
                       same_cycle_wanted));
      else if (same_cycle_pairs == 0)
        fail("no read was taken in the cycle of a write of its register, so that rule was not exercised");
      else
        note($sformatf("%0d sweeps, %0d reads taken in the cycle of the write", same_cycle_sweeps,
                       same_cycle_pairs));
    end

    repeat ((dram_latency_max > dram_latency ? dram_latency_max : dram_latency) + 64) @(posedge clk);
    if (!u_dram.idle())
      fail($sformatf("%0d memory transactions outstanding at the end", u_dram.outstanding()));
    if (reset_at >= 0 && !reset_fired)
      fail($sformatf("the case ended before RESET_AT_CYCLE %0d", reset_at));
  endtask

  // a descriptor read before an abort write was taken and returned after the cycle after its
  // BVALID, so the job was admitted after the abort applied
  function automatic void check_fetch_across_abort();
    foreach (fetch_across_abort[line]) begin
      int carrier;
      logic [AXI_ADDR_W-1:0] addr;
      longint requested;
      longint returned;
      carrier = fetch_across_abort[line];
      if (!line_index.exists(line)) begin
        fail($sformatf("descriptor %0d was never posted", line));
        continue;
      end
      addr = desc_base + AXI_ADDR_W'(mh_ring_slot(line_index[line], desc_log2) * RING_ENTRY);
      requested = u_dram.first_burst(addr, addr + AXI_ADDR_W'(RING_ENTRY), 1'b0,
                                     poke_cycle[line], tb_cycle);
      returned = u_dram.read_return(addr, addr + AXI_ADDR_W'(RING_ENTRY), poke_cycle[line]);
      if (abort_taken_cycle[carrier] < 0 || abort_bvalid_cycle[carrier] < 0)
        fail($sformatf("descriptor %0d: no abort of carrier %0d was written", line, carrier));
      else if (requested < 0 || requested >= abort_taken_cycle[carrier])
        fail($sformatf("descriptor %0d: read at cycle %0d, not before the abort write taken at %0d",
                       line, requested, abort_taken_cycle[carrier]));
      else if (returned < 0 || returned <= abort_bvalid_cycle[carrier] + 1)
        fail($sformatf("descriptor %0d: read data at cycle %0d, not after the abort's BVALID at %0d and the cycle after it",
                       line, returned, abort_bvalid_cycle[carrier]));
      else
        note($sformatf("descriptor %0d: read at cycle %0d, abort write taken at %0d with BVALID at %0d, read data at %0d",
                       line, requested, abort_taken_cycle[carrier], abort_bvalid_cycle[carrier],
                       returned));
    end
  endfunction

  function automatic void finish_test(input string why);
    longint read_beats;
    longint write_beats;
    if (mh_dpi_errors() > 0)
      fail($sformatf("%0d unknown names asked of the register header", mh_dpi_errors()));
    read_beats  = 0;
    write_beats = 0;
    $display("---- summary ----");
    $display("cycles %0d, %s", tb_cycle, why);
    $display("completions %0d of %0d, register reads %0d, writes %0d, ring halts %0d",
             completed_total, expected_total, axil_reads, axil_writes, halts);
    for (int s = 0; s < 16; s++)
    if (status_histogram[s] > 0) $display("  status %0d: %0d", s, status_histogram[s]);
    for (int r = 0; r < N_REQUESTERS; r++) begin
      $display("requester %0d: reads %0d bursts %0d beats, writes %0d bursts %0d beats", r,
               u_dram.stat_read_bursts[r], u_dram.stat_read_beats[r], u_dram.stat_write_bursts[r],
               u_dram.stat_write_beats[r]);
      read_beats += u_dram.stat_read_beats[r];
      write_beats += u_dram.stat_write_beats[r];
    end
    $display(
        "DRAM: %0d beats read, %0d written (%0d bytes), %0d read and %0d write errors injected",
        read_beats, write_beats, (read_beats + write_beats) * 32, u_dram.stat_read_errors,
        u_dram.stat_write_errors);
    $display("DRAM: at most %0d reads outstanding, %0d transactions flushed by reset",
             u_dram.stat_max_reads, u_dram.stat_flushed);
    if (dump_fd != 0) $fclose(dump_fd);
    if (fail_count == 0 && (completed_total == expected_total || reg_reset_done) &&
        descs.size() > 0) begin
      $display("TEST PASSED");
    end else begin
      if (fail_count == 0) fail("not every descriptor completed");
      foreach (fail_reasons[i])
      if (fail_repeats[fail_reasons[i]] > 1)
        $display("reason: %s (%0d times)", fail_reasons[i], fail_repeats[fail_reasons[i]]);
      else $display("reason: %s", fail_reasons[i]);
      if (fail_repeats.num() > fail_reasons.size())
        $display("reason: %0d further kinds of failure", fail_repeats.num() - fail_reasons.size());
      $display("TEST FAILED");
      $fatal(1, "top-level test failed");
    end
    $finish;
  endfunction

  // watchdog and early stop after a failure
  initial begin
    wait (tb_cycle >= max_cycles);
    fail($sformatf(
         "watchdog: %0d cycles with %0d of %0d completions",
         max_cycles,
         completed_total,
         expected_total
         ));
    finish_test("watchdog");
  end

  initial begin
    wait (fail_count > 0 && !keep_going);
    repeat (50) @(posedge clk);
    finish_test("stopped after a failure");
  end

  // carriers
  for (genvar c = 0; c < N_CARRIERS; c++) begin : g_carrier
    initial begin
      reset_kick[c] = 1'b0;
      markers[c] = 0;
      wait (tb_cycle > 0);
      carrier_driver(c);
    end
  end

  // main sequence
  initial begin
    int value;
    string where;
    void'($value$plusargs("case=%s", case_dir));
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    selftest = $test$plusargs("selftest") ? 1 : 0;
    use_standin = selftest != 0;
    load_params();
    load_case();
    if ($value$plusargs("bp=%d", value)) backpressure = value;
    if ($value$plusargs("latency=%d", value)) dram_latency = value;
    if ($value$plusargs("latency_max=%d", value)) dram_latency_max = value;
    if ($value$plusargs("sample_period=%d", value)) sample_period = value;
    if ($value$plusargs("max_cycles=%d", value)) max_cycles = value;
    if ($value$plusargs("reset_at=%d", value)) reset_at = value;
    if ($test$plusargs("reset_when_busy")) reset_when_busy = 1'b1;
    if ($value$plusargs("poll=%d", value)) poll_interval = value;
    if ($value$plusargs("ref=%s", where)) load_reference(where);
    if ($value$plusargs("ref_dump=%s", where)) begin
      dump_fd = $fopen(where, "w");
      if (dump_fd == 0) fail($sformatf("cannot write %s", where));
    end
    void'($value$plusargs("dump=%s", dump_dir));
    keep_going = $test$plusargs("keep_going");
    reg_reset_only = $test$plusargs("reg_reset");
    if (sample_period < 1) sample_period = 1;
    u_dram.latency = dram_latency;
    u_dram.latency_max = dram_latency_max;
    u_dram.backpressure = backpressure;
    where = selftest ? string'(" on the stand-in") : string'("");
    note($sformatf(
         "case %s%s: %0d descriptors, sample period %0d, latency %0d to %0d, backpressure %0d%%, reset at %0d",
         case_dir,
         where,
         descs.size(),
         sample_period,
         dram_latency,
         dram_latency_max > dram_latency ? dram_latency_max : dram_latency,
         backpressure,
         reset_at
         ));

    // power-on reset
    rst_n = 1'b0;
    repeat (16) @(posedge clk);
    rst_n <= 1'b1;
    reset_release = tb_cycle;

    fork
      begin
        fork
          host_epoch(1'b1);
          begin
            if (reset_at < 0) forever @(posedge clk);
            wait (tb_cycle >= reset_at);

            // optionally hold the reset back until the memory port has a transaction open
            while (reset_when_busy && u_dram.outstanding() == 0) @(posedge clk);
            reset_due = 1'b1;
          end
        join_any
        disable fork;
      end
    join
    if (reset_due && fail_count == 0) begin
      forget_lost_jobs();
      mid_reset();
      host_epoch(1'b0);
    end
    check_output_windows();
    check_pace();
    if (fail_count == 0) final_checks();
    finish_test("end of case");
  end

endmodule
