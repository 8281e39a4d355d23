module mh_ram_sp #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 1024,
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

  // read data appears one cycle after the enable; a write returns no data
  always_ff @(posedge i_clk) begin
    if (i_en) begin
      if (i_we) mem_r[i_addr] <= i_wdata;
      else o_rdata <= mem_r[i_addr];
    end
  end

endmodule
