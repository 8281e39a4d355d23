module mh_ram_sp #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 1024,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  logic [WIDTH-1:0] mem_r[DEPTH];

  // read data appears one cycle after the enable and is held until the next read
`ifndef SYNTHESIS
  logic             known;
  logic [WIDTH-1:0] unknown;

  mh_ram_check #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_check (
      .i_clk    (i_clk),
      .i_we     (i_en && i_we),
      .i_waddr  (i_addr),
      .i_re     (i_en && !i_we),
      .i_raddr  (i_addr),
      .o_known  (known),
      .o_unknown(unknown)
  );

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      if (i_we) mem_r[i_addr] <= i_wdata;
      else o_rdata <= known ? mem_r[i_addr] : unknown;
    end
  end
`else
  always_ff @(posedge i_clk) begin
    if (i_en) begin
      if (i_we) mem_r[i_addr] <= i_wdata;
      else o_rdata <= mem_r[i_addr];
    end
  end
`endif

endmodule
