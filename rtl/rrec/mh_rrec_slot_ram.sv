module mh_rrec_slot_ram
  import mh_pkg::*;
  import mh_rrec_pkg::*;
(
    input logic i_clk,

    input  logic [N_BANKS-1:0][N_HALVES-1:0]                  i_en,
    input  logic [N_BANKS-1:0][N_HALVES-1:0]                  i_we,
    input  logic [N_BANKS-1:0][N_HALVES-1:0][HALF_ADDR_W-1:0] i_addr,
    input  logic [N_BANKS-1:0][N_HALVES-1:0][     WORD_W-1:0] i_wdata,
    output logic [N_BANKS-1:0][N_HALVES-1:0][     WORD_W-1:0] o_rdata
);

  for (genvar b = 0; b < N_BANKS; b++) begin : g_bank
    for (genvar h = 0; h < N_HALVES; h++) begin : g_half
      mh_ram_sp #(
          .WIDTH(WORD_W),
          .DEPTH(HALF_DEPTH)
      ) u_ram (
          .i_clk  (i_clk),
          .i_en   (i_en[b][h]),
          .i_we   (i_we[b][h]),
          .i_addr (i_addr[b][h]),
          .i_wdata(i_wdata[b][h]),
          .o_rdata(o_rdata[b][h])
      );
    end
  end

endmodule
