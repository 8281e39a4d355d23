module mh_rrec_slot_ram
  import mh_pkg::*;
  import mh_rrec_pkg::*;
(
    input logic i_clk,

    input  logic [N_PLANES-1:0][N_BANKS-1:0]                  i_re,
    input  logic [N_PLANES-1:0][N_BANKS-1:0][BANK_ADDR_W-1:0] i_raddr,
    output logic [N_PLANES-1:0][N_BANKS-1:0][    ENTRY_W-1:0] o_rdata,
    input  logic [N_PLANES-1:0][N_BANKS-1:0]                  i_we,
    input  logic [N_PLANES-1:0][N_BANKS-1:0][BANK_ADDR_W-1:0] i_waddr,
    input  logic [N_PLANES-1:0][N_BANKS-1:0][    ENTRY_W-1:0] i_wdata
);

  for (genvar p = 0; p < N_PLANES; p++) begin : g_plane
    for (genvar b = 0; b < N_BANKS; b++) begin : g_bank
      mh_ram_1r1w #(
          .WIDTH(ENTRY_W),
          .DEPTH(BANK_DEPTH)
      ) u_bank (
          .i_clk  (i_clk),
          .i_we   (i_we[p][b]),
          .i_waddr(i_waddr[p][b]),
          .i_wdata(i_wdata[p][b]),
          .i_re   (i_re[p][b]),
          .i_raddr(i_raddr[p][b]),
          .o_rdata(o_rdata[p][b])
      );
    end
  end

endmodule
