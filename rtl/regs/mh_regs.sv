module mh_regs
  import mh_pkg::*;
  import mh_regs_pkg::*;
#(
    parameter bit ENABLE_256QAM = 1'b1,
    parameter bit ENABLE_ENC = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // axi4-lite slave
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

    // control and status
    output logic              o_enable,
    output logic              o_resume,
    input  logic              i_init_done,
    input  logic              i_cpl_halted,
    input  logic              i_idle,
    output logic [TIME_W-1:0] o_time,

    // queue levels
    input logic [SLOT_W:0] i_slots_used,
    input logic [     1:0] i_stage_used,
    input logic [     1:0] i_inbuf_used,
    input logic [     2:0] i_cpl_queued,

    // interrupt
    input  logic [N_IRQ-1:0] i_irq_cause,
    output logic             o_irq,

    // rings
    output logic [ AXI_ADDR_W-1:0] o_desc_base,
    output logic [RING_SIZE_W-1:0] o_desc_size,
    output logic [ RING_IDX_W-1:0] o_desc_prod,
    input  logic [ RING_IDX_W-1:0] i_desc_cons,
    output logic [ AXI_ADDR_W-1:0] o_cpl_base,
    output logic [RING_SIZE_W-1:0] o_cpl_size,
    input  logic [ RING_IDX_W-1:0] i_cpl_prod,
    output logic [ RING_IDX_W-1:0] o_cpl_cons,

    // harq window and process commands
    output logic        [   AXI_ADDR_W-1:0] o_harq_base,
    output logic        [HARQ_STRIDE_W-1:0] o_harq_stride,
    output logic        [  HARQ_SIZE_W-1:0] o_harq_size,
    output logic                            o_cmd_valid,
    output logic        [       PROC_W-1:0] o_cmd_proc,
    output proc_cmd_e                       o_cmd_op,
    input  logic                            i_cmd_done,
    input  proc_entry_t                     i_cmd_entry,

    // decoder settings and parity injection
    output dec_cfg_t                     o_dec_cfg,
    output logic                         o_parity_arm,
    output logic                         o_parity_clear,
    output logic     [N_PARITY_MEMS-1:0] o_parity_inject,
    input  logic                         i_parity_done,

    // carriers
    output car_cfg_t [N_CARRIERS-1:0]           o_car_cfg,
    output logic     [N_CARRIERS-1:0]           o_car_abort,
    input  logic     [N_CARRIERS-1:0]           i_overrun,
    input  logic     [N_CARRIERS-1:0]           i_underrun,
    input  logic     [N_CARRIERS-1:0][SF_W-1:0] i_car_subframe,
    input  logic     [N_CARRIERS-1:0]           i_car_subframe_valid,

    // statistics events
    input logic i_stat_job,
    input logic i_stat_crc_fail,
    input logic i_stat_killed,
    input logic i_stat_cb,

    // tables
    input  logic [K_IDX_W-1:0]               i_qpp_idx,
    output qpp_t                             o_qpp,
    input  logic [K_IDX_W-1:0]               i_enc_qpp_idx,
    output qpp_t                             o_enc_qpp,
    output logic [ N_COLS-1:0][   COL_W-1:0] o_colperm,
    output logic [   N_RV-1:0][RV_COL_W-1:0] o_rv_col,
    output logic [N_SEEDS-1:0][  SEED_W-1:0] o_seed,
    output logic [ POLY_W-1:0]               o_crc_poly_a,
    output logic [ POLY_W-1:0]               o_crc_poly_b,
    output logic [ POLY_W-1:0]               o_crc_init_a,
    output logic [ POLY_W-1:0]               o_crc_init_b
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam int CAR_REG_W = 3;

  // write channel
  logic                                        wr_stage_r;
  logic        [AXIL_ADDR_W-1:2]               wr_addr_r;
  logic        [AXIL_DATA_W-1:0]               wr_data_r;
  logic        [AXIL_DATA_W-1:0]               wr_mask_r;
  logic                                        bvalid_r;
  logic                                        wr_take;

  // read channel
  logic                                        rd_stage_r;
  logic        [AXIL_ADDR_W-1:2]               rd_addr_r;
  logic        [AXIL_DATA_W-1:0]               rdata_r;
  logic                                        rvalid_r;
  logic        [AXIL_DATA_W-1:0]               rd_word;
  logic                                        rd_take;

  // registers
  logic                                        enable_r;
  logic                                        resume_r;
  logic        [      N_IRQ-1:0]               irq_status_r;
  logic        [      N_IRQ-1:0]               irq_enable_r;
  logic                                        irq_r;
  logic        [     TIME_W-1:0]               time_r;
  logic        [           31:5]               desc_base_lo_r;
  logic        [            7:0]               desc_base_hi_r;
  logic        [RING_SIZE_W-1:0]               desc_size_r;
  logic        [ RING_IDX_W-1:0]               desc_prod_r;
  logic        [           31:5]               cpl_base_lo_r;
  logic        [            7:0]               cpl_base_hi_r;
  logic        [RING_SIZE_W-1:0]               cpl_size_r;
  logic        [ RING_IDX_W-1:0]               cpl_cons_r;
  logic        [           31:9]               harq_base_lo_r;
  logic        [            7:0]               harq_base_hi_r;
  logic        [           23:9]               harq_stride_r;
  logic        [           31:9]               harq_size_r;
  logic                                        cmd_valid_r;
  logic        [     PROC_W-1:0]               cmd_proc_r;
  proc_cmd_e                                   cmd_op_r;
  logic                                        proc_busy_r;
  proc_entry_t                                 proc_entry_r;
  logic        [            3:0]               iter_cap_r;
  logic        [            3:0]               ext_scale_r;
  logic                                        early_stop_r;
  logic        [           19:0]               watchdog_r;
  logic        [            1:0]               parity_mem_r;
  logic                                        parity_arm_r;
  logic        [     POLY_W-1:0]               poly_a_r;
  logic        [     POLY_W-1:0]               poly_b_r;
  logic        [     POLY_W-1:0]               init_a_r;
  logic        [     POLY_W-1:0]               init_b_r;
  logic        [           31:0]               stat_jobs_r;
  logic        [           31:0]               stat_crc_fail_r;
  logic        [           31:0]               stat_killed_r;
  logic        [           31:0]               stat_cb_r;

  logic        [ N_CARRIERS-1:0]               car_enable_r;
  logic        [ N_CARRIERS-1:0]               car_abort_r;
  logic        [ N_CARRIERS-1:0][         8:0] car_cp_long_r;
  logic        [ N_CARRIERS-1:0][         8:0] car_cp_short_r;
  logic        [ N_CARRIERS-1:0][        10:0] car_toff_r;
  logic        [ N_CARRIERS-1:0][        31:0] car_nco_r;
  logic        [ N_CARRIERS-1:0][        15:0] car_gap_r;
  logic        [ N_CARRIERS-1:0][         1:0] car_status_r;

  // tables, not reset
  logic        [       N_RV-1:0][RV_COL_W-1:0] rv_col_r;
  logic        [     N_COLS-1:0][   COL_W-1:0] colperm_r;
  logic        [    N_SEEDS-1:0][  SEED_W-1:0] seed_r;
  logic        [        K_W-1:0]               qpp_f1_r           [N_K_SIZES];
  logic        [        K_W-1:0]               qpp_f2_r           [N_K_SIZES];

  // write decode
  logic        [AXIL_DATA_W-1:0]               wdata;
  logic        [AXIL_DATA_W-1:0]               wmask;
  logic                                        w_ctrl;
  logic                                        w_irq_status;
  logic                                        w_irq_enable;
  logic                                        w_desc_base_lo;
  logic                                        w_desc_base_hi;
  logic                                        w_desc_size;
  logic                                        w_desc_prod;
  logic                                        w_cpl_base_lo;
  logic                                        w_cpl_base_hi;
  logic                                        w_cpl_size;
  logic                                        w_cpl_cons;
  logic                                        w_harq_base_lo;
  logic                                        w_harq_base_hi;
  logic                                        w_harq_stride;
  logic                                        w_harq_size;
  logic                                        w_proc_cmd;
  logic                                        w_dec_ctrl;
  logic                                        w_dec_watchdog;
  logic                                        w_parity_inject;
  logic                                        w_poly_a;
  logic                                        w_poly_b;
  logic                                        w_init_a;
  logic                                        w_init_b;
  logic                                        w_car;
  logic                                        w_rv_col;
  logic                                        w_colperm;
  logic                                        w_seed;
  logic                                        w_qpp;
  logic        [      CAR_W-1:0]               w_car_idx;
  logic        [  CAR_REG_W-1:0]               w_car_reg;
  logic        [            3:0]               iter_cap_wr;
  logic        [      N_IRQ-1:0]               irq_set;
  logic        [            1:0]               parity_mem_wr;
  logic                                        parity_arm_wr;

  // the byte offset inside a word is ignored
  logic                                        unused_byte_offset;
  assign unused_byte_offset = ^{i_axil_awaddr[1:0], i_axil_araddr[1:0]};

  function automatic logic [AXIL_DATA_W-1:0] merge(input logic [AXIL_DATA_W-1:0] old,
                                                   input logic [AXIL_DATA_W-1:0] data,
                                                   input logic [AXIL_DATA_W-1:0] mask);
    return (old & ~mask) | (data & mask);
  endfunction

  // axi4-lite handshakes
  assign wr_take = i_axil_awvalid && i_axil_wvalid && !wr_stage_r && !bvalid_r;
  assign rd_take = i_axil_arvalid && !rd_stage_r && !rvalid_r;

  assign o_axil_awready = i_rst_n && wr_take;
  assign o_axil_wready = i_rst_n && wr_take;
  assign o_axil_bvalid = i_rst_n && bvalid_r;
  assign o_axil_bresp = RESP_OKAY;
  assign o_axil_arready = i_rst_n && rd_take;
  assign o_axil_rvalid = i_rst_n && rvalid_r;
  assign o_axil_rresp = RESP_OKAY;
  assign o_axil_rdata = rdata_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_stage_r <= 1'b0;
      bvalid_r   <= 1'b0;
      rd_stage_r <= 1'b0;
      rvalid_r   <= 1'b0;
    end else begin
      wr_stage_r <= wr_take;
      if (wr_stage_r) bvalid_r <= 1'b1;
      else if (i_axil_bready) bvalid_r <= 1'b0;
      rd_stage_r <= rd_take;
      if (rd_stage_r) rvalid_r <= 1'b1;
      else if (i_axil_rready) rvalid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (wr_take) begin
      wr_addr_r <= i_axil_awaddr[AXIL_ADDR_W-1:2];
      wr_data_r <= i_axil_wdata;
      for (int b = 0; b < 4; b++) wr_mask_r[8*b+:8] <= {8{i_axil_wstrb[b]}};
    end
    if (rd_take) rd_addr_r <= i_axil_araddr[AXIL_ADDR_W-1:2];
    if (rd_stage_r) rdata_r <= rd_word;
  end

  // write decode
  assign wdata = wr_data_r & wr_mask_r;
  assign wmask = wr_mask_r;

  always_comb begin
    w_ctrl = 1'b0;
    w_irq_status = 1'b0;
    w_irq_enable = 1'b0;
    w_desc_base_lo = 1'b0;
    w_desc_base_hi = 1'b0;
    w_desc_size = 1'b0;
    w_desc_prod = 1'b0;
    w_cpl_base_lo = 1'b0;
    w_cpl_base_hi = 1'b0;
    w_cpl_size = 1'b0;
    w_cpl_cons = 1'b0;
    w_harq_base_lo = 1'b0;
    w_harq_base_hi = 1'b0;
    w_harq_stride = 1'b0;
    w_harq_size = 1'b0;
    w_proc_cmd = 1'b0;
    w_dec_ctrl = 1'b0;
    w_dec_watchdog = 1'b0;
    w_parity_inject = 1'b0;
    w_poly_a = 1'b0;
    w_poly_b = 1'b0;
    w_init_a = 1'b0;
    w_init_b = 1'b0;
    if (wr_stage_r) begin
      case ({
        wr_addr_r, 2'b00
      })
        A_CTRL: w_ctrl = 1'b1;
        A_IRQ_STATUS: w_irq_status = 1'b1;
        A_IRQ_ENABLE: w_irq_enable = 1'b1;
        A_DESC_BASE_LO: w_desc_base_lo = 1'b1;
        A_DESC_BASE_HI: w_desc_base_hi = 1'b1;
        A_DESC_SIZE: w_desc_size = 1'b1;
        A_DESC_PROD: w_desc_prod = 1'b1;
        A_CPL_BASE_LO: w_cpl_base_lo = 1'b1;
        A_CPL_BASE_HI: w_cpl_base_hi = 1'b1;
        A_CPL_SIZE: w_cpl_size = 1'b1;
        A_CPL_CONS: w_cpl_cons = 1'b1;
        A_HARQ_BASE_LO: w_harq_base_lo = 1'b1;
        A_HARQ_BASE_HI: w_harq_base_hi = 1'b1;
        A_HARQ_STRIDE: w_harq_stride = 1'b1;
        A_HARQ_SIZE: w_harq_size = 1'b1;
        A_PROC_CMD: w_proc_cmd = 1'b1;
        A_DEC_CTRL: w_dec_ctrl = 1'b1;
        A_DEC_WATCHDOG: w_dec_watchdog = 1'b1;
        A_PARITY_INJECT: w_parity_inject = 1'b1;
        A_CRC_POLY_A: w_poly_a = 1'b1;
        A_CRC_POLY_B: w_poly_b = 1'b1;
        A_CRC_INIT_A: w_init_a = 1'b1;
        A_CRC_INIT_B: w_init_b = 1'b1;
        default: ;
      endcase
    end
  end

  // table and carrier windows
  assign w_car = wr_stage_r && (wr_addr_r[AXIL_ADDR_W-1:7] == 9'd1);
  assign w_car_idx = wr_addr_r[6:5];
  assign w_car_reg = wr_addr_r[4:2];
  assign w_rv_col = wr_stage_r && (wr_addr_r[AXIL_ADDR_W-1:4] == 12'h021);
  assign w_colperm = wr_stage_r && (wr_addr_r[AXIL_ADDR_W-1:7] == 9'd5);
  assign w_seed = wr_stage_r && (wr_addr_r[AXIL_ADDR_W-1:6] == 10'd12);
  assign w_qpp = wr_stage_r && (wr_addr_r[AXIL_ADDR_W-1:10] == 6'd1)
      && (wr_addr_r[9:2] < 8'(N_K_SIZES));

  // interrupt causes
  always_comb begin
    irq_set = i_irq_cause;
    irq_set[IRQ_OVERRUN] = irq_set[IRQ_OVERRUN] || (|i_overrun);
    irq_set[IRQ_UNDERRUN] = irq_set[IRQ_UNDERRUN] || (|i_underrun);
    irq_set[IRQ_PROC_DONE] = irq_set[IRQ_PROC_DONE] || i_cmd_done;
  end

  assign iter_cap_wr   = wmask[0] ? wdata[3:0] : iter_cap_r;

  // parity injection
  assign parity_mem_wr = wmask[0] ? wdata[1:0] : parity_mem_r;
  assign parity_arm_wr = (wmask[8] ? wdata[8] : parity_arm_r) && (parity_mem_wr != PARITY_NONE);

  // control registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r <= 1'b0;
      resume_r <= 1'b0;
      irq_status_r <= '0;
      irq_enable_r <= '0;
      irq_r <= 1'b0;
      time_r <= '0;
      desc_base_lo_r <= '0;
      desc_base_hi_r <= '0;
      desc_size_r <= RING_SIZE_W'(1);
      desc_prod_r <= '0;
      cpl_base_lo_r <= '0;
      cpl_base_hi_r <= '0;
      cpl_size_r <= RING_SIZE_W'(1);
      cpl_cons_r <= '0;
      harq_base_lo_r <= '0;
      harq_base_hi_r <= '0;
      harq_stride_r <= '0;
      harq_size_r <= '0;
      cmd_valid_r <= 1'b0;
      cmd_proc_r <= '0;
      cmd_op_r <= PC_READ;
      proc_busy_r <= 1'b0;
      proc_entry_r <= '0;
      iter_cap_r <= DEC_CTRL_RESET[3:0];
      ext_scale_r <= DEC_CTRL_RESET[11:8];
      early_stop_r <= DEC_CTRL_RESET[16];
      watchdog_r <= DEC_WATCHDOG_RESET[19:0];
      parity_mem_r <= '0;
      parity_arm_r <= 1'b0;
      poly_a_r <= POLY_A_RESET;
      poly_b_r <= POLY_B_RESET;
      init_a_r <= CRC_INIT_RESET;
      init_b_r <= CRC_INIT_RESET;
      stat_jobs_r <= '0;
      stat_crc_fail_r <= '0;
      stat_killed_r <= '0;
      stat_cb_r <= '0;
    end else begin
      time_r <= time_r + 1'b1;
      irq_r  <= |(irq_status_r & irq_enable_r);

      if (w_ctrl) enable_r <= wmask[0] ? wdata[0] : enable_r;
      resume_r <= w_ctrl && wdata[1];

      irq_status_r <= (irq_status_r & ~(w_irq_status ? wdata[N_IRQ-1:0] : '0)) | irq_set;
      if (w_irq_enable) irq_enable_r <= N_IRQ'(merge(32'(irq_enable_r), wdata, wmask));

      if (w_desc_base_lo) desc_base_lo_r <= 27'(merge({desc_base_lo_r, 5'd0}, wdata, wmask) >> 5);
      if (w_desc_base_hi) desc_base_hi_r <= 8'(merge(32'(desc_base_hi_r), wdata, wmask));
      if (w_desc_size) desc_size_r <= RING_SIZE_W'(merge(32'(desc_size_r), wdata, wmask));
      if (w_desc_prod) desc_prod_r <= RING_IDX_W'(merge(32'(desc_prod_r), wdata, wmask));
      if (w_cpl_base_lo) cpl_base_lo_r <= 27'(merge({cpl_base_lo_r, 5'd0}, wdata, wmask) >> 5);
      if (w_cpl_base_hi) cpl_base_hi_r <= 8'(merge(32'(cpl_base_hi_r), wdata, wmask));
      if (w_cpl_size) cpl_size_r <= RING_SIZE_W'(merge(32'(cpl_size_r), wdata, wmask));
      if (w_cpl_cons) cpl_cons_r <= RING_IDX_W'(merge(32'(cpl_cons_r), wdata, wmask));
      if (w_harq_base_lo) harq_base_lo_r <= 23'(merge({harq_base_lo_r, 9'd0}, wdata, wmask) >> 9);
      if (w_harq_base_hi) harq_base_hi_r <= 8'(merge(32'(harq_base_hi_r), wdata, wmask));
      if (w_harq_stride) begin
        harq_stride_r <= 15'(merge({8'd0, harq_stride_r, 9'd0}, wdata, wmask) >> 9);
      end
      if (w_harq_size) harq_size_r <= 23'(merge({harq_size_r, 9'd0}, wdata, wmask) >> 9);

      // a command is dropped while one is running or before the table is cleared
      cmd_valid_r <= w_proc_cmd && !proc_busy_r && i_init_done;
      if (w_proc_cmd && !proc_busy_r && i_init_done) begin
        cmd_proc_r <= wdata[PROC_W-1:0];
        cmd_op_r <= proc_cmd_e'(wdata[13:12]);
        proc_busy_r <= 1'b1;
      end else if (i_cmd_done) begin
        proc_busy_r <= 1'b0;
      end
      if (i_cmd_done) proc_entry_r <= i_cmd_entry;

      if (w_dec_ctrl) begin
        iter_cap_r <= (iter_cap_wr == 4'd0) ? 4'd1 : iter_cap_wr;
        if (wmask[8]) ext_scale_r <= wdata[11:8];
        if (wmask[16]) early_stop_r <= wdata[16];
      end
      if (w_dec_watchdog) watchdog_r <= 20'(merge(32'(watchdog_r), wdata, wmask));

      // a write in the cycle of an injected store still applies
      if (w_parity_inject) begin
        parity_mem_r <= parity_mem_wr;
        parity_arm_r <= parity_arm_wr;
      end else if (i_parity_done) begin
        parity_arm_r <= 1'b0;
      end

      if (w_poly_a) poly_a_r <= POLY_W'(merge(32'(poly_a_r), wdata, wmask));
      if (w_poly_b) poly_b_r <= POLY_W'(merge(32'(poly_b_r), wdata, wmask));
      if (w_init_a) init_a_r <= POLY_W'(merge(32'(init_a_r), wdata, wmask));
      if (w_init_b) init_b_r <= POLY_W'(merge(32'(init_b_r), wdata, wmask));

      if (i_stat_job) stat_jobs_r <= stat_jobs_r + 1'b1;
      if (i_stat_crc_fail) stat_crc_fail_r <= stat_crc_fail_r + 1'b1;
      if (i_stat_killed) stat_killed_r <= stat_killed_r + 1'b1;
      if (i_stat_cb) stat_cb_r <= stat_cb_r + 1'b1;
    end
  end

  // carrier registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      car_enable_r <= '0;
      car_abort_r  <= '0;
      car_status_r <= '0;
      for (int c = 0; c < N_CARRIERS; c++) begin
        car_cp_long_r[c] <= CAR_CP_RESET[8:0];
        car_cp_short_r[c] <= CAR_CP_RESET[24:16];
        car_toff_r[c] <= '0;
        car_nco_r[c] <= '0;
        car_gap_r[c] <= CAR_GAP_RESET[15:0];
      end
    end else begin
      for (int c = 0; c < N_CARRIERS; c++) begin
        logic sel;
        sel = w_car && (w_car_idx == CAR_W'(c));
        car_abort_r[c] <= sel && (w_car_reg == CR_CTRL) && wdata[1];
        if (sel && (w_car_reg == CR_CTRL) && wmask[0]) car_enable_r[c] <= wdata[0];
        if (sel && (w_car_reg == CR_CP)) begin
          car_cp_long_r[c]  <= 9'(merge(32'(car_cp_long_r[c]), wdata, wmask));
          car_cp_short_r[c] <= 9'(merge({7'd0, car_cp_short_r[c], 16'd0}, wdata, wmask) >> 16);
        end
        if (sel && (w_car_reg == CR_TOFF)) begin
          car_toff_r[c] <= 11'(merge(32'(car_toff_r[c]), wdata, wmask));
        end
        if (sel && (w_car_reg == CR_NCO)) car_nco_r[c] <= merge(car_nco_r[c], wdata, wmask);
        if (sel && (w_car_reg == CR_GAP))
          car_gap_r[c] <= 16'(merge(32'(car_gap_r[c]), wdata, wmask));
        // a new error wins over a clear in the same cycle
        car_status_r[c] <= (car_status_r[c] & ~((sel && (w_car_reg == CR_STATUS)) ?
            wdata[1:0] : 2'b00)) | {i_underrun[c], i_overrun[c]};
      end
    end
  end

  // tables
  always_ff @(posedge i_clk) begin
    if (w_rv_col)
      rv_col_r[wr_addr_r[3:2]] <= RV_COL_W'(merge(32'(rv_col_r[wr_addr_r[3:2]]), wdata, wmask));
    if (w_colperm) begin
      colperm_r[wr_addr_r[6:2]] <= COL_W'(merge(32'(colperm_r[wr_addr_r[6:2]]), wdata, wmask));
    end
    if (w_seed) seed_r[wr_addr_r[5:2]] <= SEED_W'(merge(32'(seed_r[wr_addr_r[5:2]]), wdata, wmask));
    if (w_qpp) begin
      qpp_f1_r[wr_addr_r[9:2]] <= K_W'(merge(32'(qpp_f1_r[wr_addr_r[9:2]]), wdata, wmask));
      qpp_f2_r[wr_addr_r[9:2]] <= K_W'(merge(
          {3'd0, qpp_f2_r[wr_addr_r[9:2]], 16'd0}, wdata, wmask
      ) >> 16);
    end
  end

  // read mux
  always_comb begin
    logic [CAR_W-1:0] car;
    car = rd_addr_r[6:5];
    rd_word = '0;
    case ({
      rd_addr_r, 2'b00
    })
      A_ID: rd_word = ID_VALUE;
      A_BUILD: begin
        rd_word[0] = ENABLE_256QAM;
        rd_word[1] = ENABLE_ENC;
        rd_word[12:8] = 5'(N_ENGINES);
        rd_word[23:16] = 8'(PROC_W);
        rd_word[31:24] = 8'(N_JOB_SLOTS);
      end
      A_CTRL: rd_word[0] = enable_r;
      A_STATUS: rd_word[2:0] = {i_idle, i_cpl_halted, i_init_done};
      A_IRQ_STATUS: rd_word[N_IRQ-1:0] = irq_status_r;
      A_IRQ_ENABLE: rd_word[N_IRQ-1:0] = irq_enable_r;
      A_TIME: rd_word = time_r;
      A_QUEUE_LEVEL: begin
        rd_word[SLOT_W:0] = i_slots_used;
        rd_word[9:8] = i_stage_used;
        rd_word[13:12] = i_inbuf_used;
        rd_word[18:16] = i_cpl_queued;
      end
      A_DESC_BASE_LO: rd_word[31:5] = desc_base_lo_r;
      A_DESC_BASE_HI: rd_word[7:0] = desc_base_hi_r;
      A_DESC_SIZE: rd_word[RING_SIZE_W-1:0] = desc_size_r;
      A_DESC_PROD: rd_word[RING_IDX_W-1:0] = desc_prod_r;
      A_DESC_CONS: rd_word[RING_IDX_W-1:0] = i_desc_cons;
      A_CPL_BASE_LO: rd_word[31:5] = cpl_base_lo_r;
      A_CPL_BASE_HI: rd_word[7:0] = cpl_base_hi_r;
      A_CPL_SIZE: rd_word[RING_SIZE_W-1:0] = cpl_size_r;
      A_CPL_PROD: rd_word[RING_IDX_W-1:0] = i_cpl_prod;
      A_CPL_CONS: rd_word[RING_IDX_W-1:0] = cpl_cons_r;
      A_HARQ_BASE_LO: rd_word[31:9] = harq_base_lo_r;
      A_HARQ_BASE_HI: rd_word[7:0] = harq_base_hi_r;
      A_HARQ_STRIDE: rd_word[23:9] = harq_stride_r;
      A_HARQ_SIZE: rd_word[31:9] = harq_size_r;
      A_PROC_STATUS: begin
        rd_word[0]   = proc_busy_r;
        rd_word[1]   = proc_entry_r.valid;
        rd_word[2]   = proc_entry_r.owned;
        rd_word[8:3] = proc_entry_r.owner;
        rd_word[9]   = proc_entry_r.ndi;
        rd_word[10]  = proc_entry_r.disabled;
        rd_word[11]  = proc_entry_r.error_mark;
        rd_word[12]  = proc_entry_r.invalidate_at_release;
      end
      A_PROC_TB_SIZE: rd_word[TB_W-1:0] = proc_entry_r.tb_size;
      A_DEC_CTRL: begin
        rd_word[3:0]  = iter_cap_r;
        rd_word[11:8] = ext_scale_r;
        rd_word[16]   = early_stop_r;
      end
      A_DEC_WATCHDOG: rd_word[19:0] = watchdog_r;
      A_PARITY_INJECT: begin
        rd_word[1:0] = parity_mem_r;
        rd_word[8]   = parity_arm_r;
      end
      A_STAT_JOBS: rd_word = stat_jobs_r;
      A_STAT_CRC_FAIL: rd_word = stat_crc_fail_r;
      A_STAT_KILLED: rd_word = stat_killed_r;
      A_STAT_CB: rd_word = stat_cb_r;
      A_CRC_POLY_A: rd_word[POLY_W-1:0] = poly_a_r;
      A_CRC_POLY_B: rd_word[POLY_W-1:0] = poly_b_r;
      A_CRC_INIT_A: rd_word[POLY_W-1:0] = init_a_r;
      A_CRC_INIT_B: rd_word[POLY_W-1:0] = init_b_r;
      default: begin
        if (rd_addr_r[AXIL_ADDR_W-1:7] == 9'd1) begin
          case (rd_addr_r[4:2])
            CR_CTRL: rd_word[0] = car_enable_r[car];
            CR_CP: begin
              rd_word[8:0]   = car_cp_long_r[car];
              rd_word[24:16] = car_cp_short_r[car];
            end
            CR_TOFF: rd_word[10:0] = car_toff_r[car];
            CR_NCO: rd_word = car_nco_r[car];
            CR_GAP: rd_word[15:0] = car_gap_r[car];
            CR_STATUS: rd_word[1:0] = car_status_r[car];
            CR_SUBFRAME: begin
              rd_word[SF_W-1:0] = i_car_subframe[car];
              rd_word[16] = i_car_subframe_valid[car];
            end
            default: ;
          endcase
        end else if (rd_addr_r[AXIL_ADDR_W-1:4] == 12'h021) begin
          rd_word[RV_COL_W-1:0] = rv_col_r[rd_addr_r[3:2]];
        end else if (rd_addr_r[AXIL_ADDR_W-1:7] == 9'd5) begin
          rd_word[COL_W-1:0] = colperm_r[rd_addr_r[6:2]];
        end else if (rd_addr_r[AXIL_ADDR_W-1:6] == 10'd12) begin
          rd_word[SEED_W-1:0] = seed_r[rd_addr_r[5:2]];
        end else if ((rd_addr_r[AXIL_ADDR_W-1:10] == 6'd1) && (rd_addr_r[9:2] < 8'(N_K_SIZES)))
        begin
          rd_word[K_W-1:0] = qpp_f1_r[rd_addr_r[9:2]];
          rd_word[16+:K_W] = qpp_f2_r[rd_addr_r[9:2]];
        end
      end
    endcase
  end

  // outputs
  assign o_enable = enable_r;
  assign o_resume = resume_r;
  assign o_time = time_r;
  assign o_irq = irq_r;
  assign o_desc_base = {desc_base_hi_r, desc_base_lo_r, 5'd0};
  assign o_desc_size = desc_size_r;
  assign o_desc_prod = desc_prod_r;
  assign o_cpl_base = {cpl_base_hi_r, cpl_base_lo_r, 5'd0};
  assign o_cpl_size = cpl_size_r;
  assign o_cpl_cons = cpl_cons_r;
  assign o_harq_base = {harq_base_hi_r, harq_base_lo_r, 9'd0};
  assign o_harq_stride = {harq_stride_r, 9'd0};
  assign o_harq_size = {harq_size_r, 9'd0};
  assign o_cmd_valid = cmd_valid_r;
  assign o_cmd_proc = cmd_proc_r;
  assign o_cmd_op = cmd_op_r;
  assign o_parity_arm = parity_arm_r;
  assign o_parity_clear = w_parity_inject;

  always_comb begin
    for (int m = 0; m < N_PARITY_MEMS; m++) begin
      o_parity_inject[m] = w_parity_inject && parity_arm_wr && (parity_mem_wr == 2'(m));
    end
  end

  assign o_crc_poly_a = poly_a_r;
  assign o_crc_poly_b = poly_b_r;
  assign o_crc_init_a = init_a_r;
  assign o_crc_init_b = init_b_r;
  assign o_rv_col = rv_col_r;
  assign o_colperm = colperm_r;
  assign o_seed = seed_r;
  assign o_car_abort = car_abort_r;

  always_comb begin
    o_dec_cfg.iter_cap   = iter_cap_r;
    o_dec_cfg.ext_scale  = ext_scale_r;
    o_dec_cfg.early_stop = early_stop_r;
    o_dec_cfg.watchdog   = watchdog_r;
    for (int c = 0; c < N_CARRIERS; c++) begin
      o_car_cfg[c].enable = car_enable_r[c];
      o_car_cfg[c].cp_long = car_cp_long_r[c];
      o_car_cfg[c].cp_short = car_cp_short_r[c];
      o_car_cfg[c].timing_offset = 16'(signed'(car_toff_r[c]));
      o_car_cfg[c].nco_freq = car_nco_r[c];
      o_car_cfg[c].underrun_gap = car_gap_r[c];
    end
  end

  // qpp lookups for the decoder and the encoder, an index past the table reads zero
  always_comb begin
    o_qpp = '0;
    if (i_qpp_idx < K_IDX_W'(N_K_SIZES)) begin
      o_qpp.f1 = qpp_f1_r[i_qpp_idx];
      o_qpp.f2 = qpp_f2_r[i_qpp_idx];
    end
    o_enc_qpp = '0;
    if (ENABLE_ENC && (i_enc_qpp_idx < K_IDX_W'(N_K_SIZES))) begin
      o_enc_qpp.f1 = qpp_f1_r[i_enc_qpp_idx];
      o_enc_qpp.f2 = qpp_f2_r[i_enc_qpp_idx];
    end
  end

`ifndef SYNTHESIS
  a_bvalid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axil_bvalid && !i_axil_bready |=> o_axil_bvalid);
  a_rvalid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axil_rvalid && !i_axil_rready |=> o_axil_rvalid && $stable(
      o_axil_rdata
  ));
  a_one_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(wr_stage_r && bvalid_r));
  a_one_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(rd_stage_r && rvalid_r));
  a_cmd_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cmd_valid |-> proc_busy_r);
  a_parity_none_unarmed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      parity_arm_r |-> parity_mem_r != PARITY_NONE);
  a_parity_inject_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_parity_inject));
  a_parity_inject_armed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |o_parity_inject |=> parity_arm_r);
  a_parity_done_armed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_parity_done |-> parity_arm_r);
`endif

endmodule
