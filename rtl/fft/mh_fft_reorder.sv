module mh_fft_reorder
  import mh_pkg::*;
  import mh_fft_pkg::*;
(
    input  logic     i_clk,
    input  logic     i_rst_n,
    input  logic     i_valid,
    input  cplx_t    i_data,
    input  fft_tag_t i_tag,
    output logic     o_tag_pop,
    output logic     o_bin_valid,
    output bin_t     o_bin
);

  localparam int WHOLE_W = DATA_W - OUT_FRAC;
  localparam logic signed [WHOLE_W-1:0] RE_MAX = WHOLE_W'(2 ** (RE_W - 1) - 1);
  localparam logic signed [WHOLE_W-1:0] RE_MIN = -WHOLE_W'(2 ** (RE_W - 1));

  typedef struct packed {
    logic signed [RE_W-1:0] re;
    logic signed [RE_W-1:0] im;
  } bin_word_t;

  // write side, bit-reversed order
  logic [LOG2_N-1:0] wr_pos_r;
  logic wr_bank_r;
  logic [LOG2_N-1:0] bin_index;
  logic [LOG2_N-1:0] subcarrier;
  logic used;
  logic wr_en;
  bin_word_t wr_word;
  logic symbol_done;
  fft_tag_t tag_r[2];

  // read side, subcarrier order
  logic rd_active_r;
  logic rd_bank_r;
  logic [SC_W-1:0] rd_sc_r;
  logic rd_en;
  logic data_bank_r;
  bin_word_t rd_word;
  logic [1:0] bank_en;
  logic [1:0] bank_we;
  logic [SC_W-1:0] bank_addr[2];
  bin_word_t bank_rdata[2];
  logic out_valid_r;
  logic [SC_W-1:0] out_sc_r;
  fft_tag_t out_tag_r;

  // drop the fractional bits with round half to even, then saturate
  function automatic logic signed [RE_W-1:0] clip(input logic signed [DATA_W-1:0] value);
    logic signed [WHOLE_W-1:0] whole;
    logic round_up;
    whole = value[DATA_W-1:OUT_FRAC];
    round_up = value[OUT_FRAC-1] && (value[OUT_FRAC-2:0] != '0 || whole[0]);
    if (whole >= RE_MAX) return RE_MAX[RE_W-1:0];
    if (whole < RE_MIN) return RE_MIN[RE_W-1:0];
    return whole[RE_W-1:0] + RE_W'(round_up);
  endfunction

  // used subcarrier k sits in bin (k - 600) mod 2048
  assign bin_index = bit_reverse(wr_pos_r);
  assign subcarrier = bin_index + LOG2_N'(BIN_OFFSET);
  assign used = subcarrier < LOG2_N'(N_USED);

  assign wr_en = i_valid && used;
  assign wr_word.re = clip(i_data.re);
  assign wr_word.im = clip(i_data.im);
  assign symbol_done = i_valid && wr_pos_r == '1;
  assign o_tag_pop = i_valid && wr_pos_r == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_pos_r  <= '0;
      wr_bank_r <= 1'b0;
    end else begin
      if (i_valid) wr_pos_r <= wr_pos_r + 1'b1;
      if (symbol_done) wr_bank_r <= !wr_bank_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_tag_pop) tag_r[wr_bank_r] <= i_tag;
  end

  // reorder buffer, one one-port bank per symbol, written and drained in turn
  for (genvar b = 0; b < 2; b++) begin : g_bank
    assign bank_we[b]   = wr_en && (wr_bank_r == 1'(b));
    assign bank_en[b]   = bank_we[b] || (rd_en && (rd_bank_r == 1'(b)));
    assign bank_addr[b] = bank_we[b] ? SC_W'(subcarrier) : rd_sc_r;

    mh_ram_sp #(
        .WIDTH($bits(bin_word_t)),
        .DEPTH(N_USED)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (bank_en[b]),
        .i_we   (bank_we[b]),
        .i_addr (bank_addr[b]),
        .i_wdata(wr_word),
        .o_rdata(bank_rdata[b])
    );
  end

  assign rd_word = bank_rdata[data_bank_r];

  // drain a bank once its symbol is complete
  assign rd_en   = rd_active_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_active_r <= 1'b0;
      rd_bank_r <= 1'b0;
      rd_sc_r <= '0;
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= rd_active_r;
      if (symbol_done) begin
        rd_active_r <= 1'b1;
        rd_bank_r <= wr_bank_r;
        rd_sc_r <= '0;
      end else if (rd_active_r) begin
        rd_sc_r <= rd_sc_r + 1'b1;
        if (rd_sc_r == SC_W'(N_USED - 1)) rd_active_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) data_bank_r <= 1'b0;
    else if (rd_en) data_bank_r <= rd_bank_r;
  end

  always_ff @(posedge i_clk) begin
    out_sc_r  <= rd_sc_r;
    out_tag_r <= tag_r[rd_bank_r];
  end

  always_comb begin
    o_bin = '0;
    o_bin.carrier = out_tag_r.carrier;
    o_bin.subframe = out_tag_r.subframe;
    o_bin.symbol = out_tag_r.symbol;
    o_bin.bad = out_tag_r.bad;
    o_bin.first = out_sc_r == '0;
    o_bin.last = out_sc_r == SC_W'(N_USED - 1);
    o_bin.sc = out_sc_r;
    o_bin.re = rd_word.re;
    o_bin.im = rd_word.im;
  end

  assign o_bin_valid = out_valid_r;

`ifndef SYNTHESIS
  // a bank is drained before its next symbol completes
  a_drain_before_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) symbol_done |-> !rd_active_r);
  a_no_bank_clash :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_en && rd_active_r |-> wr_bank_r != rd_bank_r);
`endif

endmodule
