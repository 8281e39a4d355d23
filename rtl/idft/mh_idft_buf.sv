module mh_idft_buf
  import mh_idft_pkg::*;
  import mh_idft_table_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_wr_valid,
    output logic                         o_wr_ready,
    input  idft_wr_t                     i_wr,
    output logic                         o_rd_avail,
    output idft_plan_t                   o_rd_plan,
    output logic       [            6:0] o_rd_num_rb,
    input  logic                         i_rd_en,
    input  logic       [IDFT_ADDR_W-1:0] i_rd_addr,
    input  logic                         i_rd_last,
    output idft_cplx_t                   o_rd_data
);

  localparam int WORD_W = $bits(idft_cplx_t);

  logic [1:0] full_r;
  logic wr_bank_r;
  logic rd_bank_r;
  logic data_bank_r;
  idft_plan_t plan_r[2];
  logic [6:0] num_rb_r[2];
  logic wr_fire;
  logic [1:0] bank_en;
  logic [1:0] bank_we;
  logic [IDFT_ADDR_W-1:0] bank_addr[2];
  logic [WORD_W-1:0] bank_rdata[2];

  assign o_wr_ready = !full_r[wr_bank_r];
  assign wr_fire = i_wr_valid && o_wr_ready;
  assign o_rd_avail = full_r[rd_bank_r];
  assign o_rd_plan = plan_r[rd_bank_r];
  assign o_rd_num_rb = num_rb_r[rd_bank_r];

  // bank state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      full_r <= '0;
      wr_bank_r <= 1'b0;
      rd_bank_r <= 1'b0;
    end else begin
      if (wr_fire && i_wr.sym_last) begin
        full_r[wr_bank_r] <= 1'b1;
        wr_bank_r <= !wr_bank_r;
      end
      if (i_rd_en && i_rd_last) begin
        full_r[rd_bank_r] <= 1'b0;
        rd_bank_r <= !rd_bank_r;
      end
    end
  end

  // symbol settings per bank
  always_ff @(posedge i_clk) begin
    if (wr_fire) begin
      plan_r[wr_bank_r]   <= idft_plan(i_wr.num_rb);
      num_rb_r[wr_bank_r] <= i_wr.num_rb;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) data_bank_r <= 1'b0;
    else if (i_rd_en) data_bank_r <= rd_bank_r;
  end

  // banks
  for (genvar b = 0; b < 2; b++) begin : g_bank
    assign bank_we[b]   = wr_fire && (wr_bank_r == 1'(b));
    assign bank_en[b]   = bank_we[b] || (i_rd_en && (rd_bank_r == 1'(b)));
    assign bank_addr[b] = bank_we[b] ? i_wr.addr : i_rd_addr;

    mh_ram_sp #(
        .WIDTH(WORD_W),
        .DEPTH(IDFT_N_MAX)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (bank_en[b]),
        .i_we   (bank_we[b]),
        .i_addr (bank_addr[b]),
        .i_wdata(i_wr.data),
        .o_rdata(bank_rdata[b])
    );
  end

  assign o_rd_data = bank_rdata[data_bank_r];

`ifndef SYNTHESIS
  a_read_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_en |-> o_rd_avail);
  a_bank_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(bank_we[0] && i_rd_en && !rd_bank_r) && !(bank_we[1] && i_rd_en && rd_bank_r));
  a_write_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_fire |-> i_wr.addr < IDFT_ADDR_W'(IDFT_N_MAX));
  a_read_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_en |-> i_rd_addr < o_rd_plan.size);
`endif

endmodule
