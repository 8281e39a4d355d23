module mh_ingress
  import mh_pkg::*;
  import mh_ingress_pkg::*;
(
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic     [N_CARRIERS-1:0]              i_car_tvalid,
    output logic     [N_CARRIERS-1:0]              o_car_tready,
    input  logic     [N_CARRIERS-1:0][       31:0] i_car_tdata,
    input  logic     [N_CARRIERS-1:0][TUSER_W-1:0] i_car_tuser,
    input  car_cfg_t [N_CARRIERS-1:0]              i_car_cfg,
    output logic                                   o_smp_valid,
    input  logic                                   i_smp_ready,
    output smp_t                                   o_smp,
    output logic     [N_CARRIERS-1:0]              o_overrun,
    output logic     [N_CARRIERS-1:0]              o_underrun,
    output logic                                   o_sf_bad_valid,
    output logic     [     CAR_W-1:0]              o_sf_bad_carrier,
    output logic     [      SF_W-1:0]              o_sf_bad_subframe,
    output logic     [N_CARRIERS-1:0][   SF_W-1:0] o_car_subframe,
    output logic     [N_CARRIERS-1:0]              o_car_subframe_valid
);

  localparam int OUT_DEPTH = 16;
  localparam int OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int ORDER_DEPTH = 2 * N_CARRIERS;
  localparam int ORDER_CNT_W = $clog2(ORDER_DEPTH + 1);

  logic [N_CARRIERS-1:0] rd_en;
  logic [WORD_ADDR_W-1:0] rd_addr;
  logic [N_CARRIERS-1:0][4*SAMPLE_W-1:0] rd_data;
  logic [N_CARRIERS-1:0] sym_valid;
  ring_sym_t [N_CARRIERS-1:0] sym;
  logic [N_CARRIERS-1:0] sym_pop;
  logic [N_CARRIERS-1:0] sym_done;
  logic [N_CARRIERS-1:0] bad_valid;
  logic [N_CARRIERS-1:0][SF_W-1:0] bad_subframe;
  logic [N_CARRIERS-1:0] bad_ready;

  logic [N_CARRIERS-1:0] done_pend_r;
  logic order_push;
  logic [CAR_W-1:0] order_push_carrier;
  logic order_push_ready;
  logic order_valid;
  logic [CAR_W-1:0] order_carrier;
  logic order_pop;
  logic [ORDER_CNT_W-1:0] order_count;

  logic event_valid_r;
  logic [CAR_W-1:0] event_carrier_r;
  logic [SF_W-1:0] event_subframe_r;

  logic raw_valid;
  raw_smp_t raw_smp;
  logic derot_valid;
  smp_t derot_smp;
  logic out_push_ready;
  logic [OUT_CNT_W-1:0] out_count;
  logic [OUT_CNT_W-1:0] out_space;

  // the streams have no back-pressure, so ready follows the reset input itself
  // and a sample in the first cycle after reset is taken
  assign o_car_tready = {N_CARRIERS{i_rst_n}};

  for (genvar c = 0; c < N_CARRIERS; c++) begin : g_lane
    mh_ingress_lane u_lane (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_cfg           (i_car_cfg[c]),
        .i_valid         (i_car_tvalid[c]),
        .i_data          (i_car_tdata[c]),
        .i_user          (i_car_tuser[c]),
        .i_rd_en         (rd_en[c]),
        .i_rd_addr       (rd_addr),
        .o_rd_data       (rd_data[c]),
        .o_sym_valid     (sym_valid[c]),
        .o_sym           (sym[c]),
        .i_sym_pop       (sym_pop[c]),
        .o_sym_done      (sym_done[c]),
        .o_overrun       (o_overrun[c]),
        .o_underrun      (o_underrun[c]),
        .o_bad_valid     (bad_valid[c]),
        .o_bad_subframe  (bad_subframe[c]),
        .i_bad_ready     (bad_ready[c]),
        .o_subframe      (o_car_subframe[c]),
        .o_subframe_valid(o_car_subframe_valid[c])
    );
  end

  // completion order, lowest carrier first within a cycle
  always_comb begin
    order_push = 1'b0;
    order_push_carrier = '0;
    for (int c = N_CARRIERS - 1; c >= 0; c--) begin
      if (done_pend_r[c]) begin
        order_push = 1'b1;
        order_push_carrier = CAR_W'(c);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_pend_r <= '0;
    end else begin
      for (int c = 0; c < N_CARRIERS; c++) begin
        if (sym_done[c]) done_pend_r[c] <= 1'b1;
        else if (order_push && order_push_carrier == CAR_W'(c)) done_pend_r[c] <= 1'b0;
      end
    end
  end

  mh_fifo #(
      .WIDTH(CAR_W),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(order_push),
      .o_ready(order_push_ready),
      .i_data (order_push_carrier),
      .o_valid(order_valid),
      .i_ready(order_pop),
      .o_data (order_carrier),
      .o_count(order_count)
  );

  // bad subframe events, one per cycle
  always_comb begin
    bad_ready = '0;
    for (int c = N_CARRIERS - 1; c >= 0; c--) begin
      if (bad_valid[c]) bad_ready = N_CARRIERS'(1) << c;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) event_valid_r <= 1'b0;
    else event_valid_r <= bad_valid != '0;
  end

  always_ff @(posedge i_clk) begin
    for (int c = N_CARRIERS - 1; c >= 0; c--) begin
      if (bad_valid[c]) begin
        event_carrier_r  <= CAR_W'(c);
        event_subframe_r <= bad_subframe[c];
      end
    end
  end

  assign o_sf_bad_valid = event_valid_r;
  assign o_sf_bad_carrier = event_carrier_r;
  assign o_sf_bad_subframe = event_subframe_r;

  // ring reader and derotator
  assign out_space = OUT_CNT_W'(OUT_DEPTH) - out_count;

  mh_ingress_stream #(
      .CREDITS(OUT_DEPTH)
  ) u_stream (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_order_valid  (order_valid),
      .i_order_carrier(order_carrier),
      .o_order_pop    (order_pop),
      .i_sym_valid    (sym_valid),
      .i_sym          (sym),
      .o_sym_pop      (sym_pop),
      .o_rd_en        (rd_en),
      .o_rd_addr      (rd_addr),
      .i_rd_data      (rd_data),
      .i_space        (out_space),
      .i_space_used   (derot_valid),
      .o_valid        (raw_valid),
      .o_smp          (raw_smp)
  );

  mh_ingress_derot u_derot (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(raw_valid),
      .i_smp  (raw_smp),
      .o_valid(derot_valid),
      .o_smp  (derot_smp)
  );

  mh_fifo #(
      .WIDTH($bits(smp_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(derot_valid),
      .o_ready(out_push_ready),
      .i_data (derot_smp),
      .o_valid(o_smp_valid),
      .i_ready(i_smp_ready),
      .o_data (o_smp),
      .o_count(out_count)
  );

`ifndef SYNTHESIS
  a_order_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) order_push |-> order_push_ready);
  a_order_depth :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) order_count <= ORDER_CNT_W'(ORDER_DEPTH));
  a_done_registered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (sym_done & done_pend_r) == '0);
  a_out_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) derot_valid |-> out_push_ready);
  a_smp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_smp_valid && !i_smp_ready |=> o_smp_valid && $stable(
      o_smp
  ));
  a_one_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(rd_en));
  a_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> o_car_tready == '0);
`endif

endmodule
