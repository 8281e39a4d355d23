module mh_bdm
  import mh_pkg::*;
#(
    parameter bit ENABLE_256QAM = 1'b1,
    parameter bit ENABLE_ENC = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // carriers
    input  logic [N_CARRIERS-1:0]              i_car_tvalid,
    output logic [N_CARRIERS-1:0]              o_car_tready,
    input  logic [N_CARRIERS-1:0][       31:0] i_car_tdata,
    input  logic [N_CARRIERS-1:0][TUSER_W-1:0] i_car_tuser,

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
    output logic                  o_axi_rready,

    output logic o_irq
);

  // placeholder until the units are wired in
  assign o_car_tready = '0;
  assign o_axil_awready = 1'b0;
  assign o_axil_wready = 1'b0;
  assign o_axil_bresp = '0;
  assign o_axil_bvalid = 1'b0;
  assign o_axil_arready = 1'b0;
  assign o_axil_rdata = '0;
  assign o_axil_rresp = '0;
  assign o_axil_rvalid = 1'b0;
  assign o_axi_awid = '0;
  assign o_axi_awaddr = '0;
  assign o_axi_awlen = '0;
  assign o_axi_awsize = 3'd5;
  assign o_axi_awburst = 2'b01;
  assign o_axi_awvalid = 1'b0;
  assign o_axi_wdata = '0;
  assign o_axi_wstrb = '0;
  assign o_axi_wlast = 1'b0;
  assign o_axi_wvalid = 1'b0;
  assign o_axi_bready = 1'b1;
  assign o_axi_arid = '0;
  assign o_axi_araddr = '0;
  assign o_axi_arlen = '0;
  assign o_axi_arsize = 3'd5;
  assign o_axi_arburst = 2'b01;
  assign o_axi_arvalid = 1'b0;
  assign o_axi_rready = 1'b1;
  assign o_irq = 1'b0;

endmodule
