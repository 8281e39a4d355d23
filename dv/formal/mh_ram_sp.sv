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

  // The solver picks one address at the start and keeps it. Only that word
  // is stored, and a read of any other word returns a free value, so every
  // behaviour of the real memory is included.
  logic [ADDR_W-1:0] track_addr_r;
  logic [ WIDTH-1:0] track_data_r;
  logic [ WIDTH-1:0] other_data;

  always_ff @(posedge i_clk) track_addr_r <= track_addr_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      if (i_we) begin
        if (i_addr == track_addr_r) track_data_r <= i_wdata;
      end else begin
        o_rdata <= (i_addr == track_addr_r) ? track_data_r : other_data;
      end
    end
  end

endmodule
