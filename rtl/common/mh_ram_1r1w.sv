module mh_ram_1r1w #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 1024,
    parameter  bit MASK   = 1'b0,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic [ WIDTH-1:0] i_wmask = '1,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata
);

  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [WIDTH-1:0] write_bits;

  // bit write mask, every bit when MASK is off
  assign write_bits = MASK ? i_wmask : '1;

  if (MASK) begin : g_masked
    always_ff @(posedge i_clk) begin
      if (i_we) mem_r[i_waddr] <= (mem_r[i_waddr] & ~write_bits) | (i_wdata & write_bits);
    end
  end else begin : g_whole
    always_ff @(posedge i_clk) begin
      if (i_we) mem_r[i_waddr] <= i_wdata;
    end
  end

  // a read of the address written in the same cycle returns the old word; read data is held
  // until the next read
`ifndef SYNTHESIS
  logic             known;
  logic [WIDTH-1:0] unknown;

  mh_ram_check #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .MASK (MASK)
  ) u_check (
      .i_clk    (i_clk),
      .i_we     (i_we),
      .i_waddr  (i_waddr),
      .i_wmask  (write_bits),
      .i_re     (i_re),
      .i_raddr  (i_raddr),
      .o_known  (known),
      .o_unknown(unknown)
  );

  always_ff @(posedge i_clk) begin
    if (i_re) o_rdata <= known ? mem_r[i_raddr] : unknown;
  end
`else
  always_ff @(posedge i_clk) begin
    if (i_re) o_rdata <= mem_r[i_raddr];
  end
`endif

endmodule
