module mh_idft_out
  import mh_pkg::*;
  import mh_idft_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_wr_valid,
    output logic                   o_wr_ready,
    input  idft_wr_t               i_wr,
    output logic                   o_valid,
    input  logic                   i_ready,
    output logic signed [EQ_W-1:0] o_re,
    output logic signed [EQ_W-1:0] o_im,
    output logic                   o_first,
    output logic                   o_last
);

  localparam int A_W = IDFT_ADDR_W;
  localparam int D_W = IDFT_DATA_W;
  localparam int GAIN_W = 16;
  localparam int PROD_W = D_W + GAIN_W + 1;

  logic adv;
  logic rd_avail;
  idft_plan_t rd_plan;
  // the symbol size travels in the plan here
  /* verilator lint_off UNUSEDSIGNAL */
  logic [6:0] rd_num_rb;
  /* verilator lint_on UNUSEDSIGNAL */
  logic rd_en;
  logic [A_W-1:0] rd_addr_r;
  logic rd_last;
  idft_cplx_t rd_data;

  mh_idft_buf u_buf (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_wr_valid (i_wr_valid),
      .o_wr_ready (o_wr_ready),
      .i_wr       (i_wr),
      .o_rd_avail (rd_avail),
      .o_rd_plan  (rd_plan),
      .o_rd_num_rb(rd_num_rb),
      .i_rd_adv   (adv),
      .i_rd_en    (rd_en),
      .i_rd_addr  (rd_addr_r),
      .i_rd_last  (rd_last),
      .o_rd_data  (rd_data)
  );

  // digit-reversed read: the first stage's output index is the fastest digit
  logic [A_W-1:0] count_r;
  logic [2:0] digit_r[IDFT_STAGES];
  logic [IDFT_STAGES-1:0] digit_full;
  logic [IDFT_STAGES-1:0] carry;
  logic signed [11:0] step;

  assign rd_en   = adv && rd_avail;
  assign rd_last = (count_r == rd_plan.size - 1'b1);

  always_comb begin
    carry = '0;
    step  = '0;
    for (int s = 0; s < IDFT_STAGES; s++) begin
      digit_full[s] = (digit_r[s] == rd_plan.stage[s].radix - 1'b1);
    end
    for (int s = IDFT_STAGES - 1; s >= 0; s--) begin
      if (!digit_full[s]) begin
        carry = '0;
        carry[s] = 1'b1;
        step = rd_plan.stage[s].delta;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r   <= '0;
      rd_addr_r <= '0;
      for (int s = 0; s < IDFT_STAGES; s++) digit_r[s] <= '0;
    end else if (rd_en) begin
      if (rd_last) begin
        count_r   <= '0;
        rd_addr_r <= '0;
        for (int s = 0; s < IDFT_STAGES; s++) digit_r[s] <= '0;
      end else begin
        count_r   <= count_r + 1'b1;
        rd_addr_r <= A_W'($signed({1'b0, rd_addr_r}) + step);
        for (int s = 0; s < IDFT_STAGES; s++) begin
          if (carry[s]) digit_r[s] <= digit_r[s] + 1'b1;
          else if (carry > (IDFT_STAGES'(1) << s)) digit_r[s] <= '0;
        end
      end
    end
  end

  // read tag, one stage for the buffer address and one aligned with the buffer data
  logic addr_valid_r;
  logic addr_first_r;
  logic addr_last_r;
  logic [GAIN_W-1:0] addr_gain_r;
  logic tag_valid_r;
  logic tag_first_r;
  logic tag_last_r;
  logic [GAIN_W-1:0] tag_gain_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      addr_valid_r <= 1'b0;
      tag_valid_r  <= 1'b0;
    end else if (adv) begin
      addr_valid_r <= rd_en;
      tag_valid_r  <= addr_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_en) begin
      addr_first_r <= (count_r == '0);
      addr_last_r  <= rd_last;
      addr_gain_r  <= rd_plan.gain;
    end
    if (adv && addr_valid_r) begin
      tag_first_r <= addr_first_r;
      tag_last_r  <= addr_last_r;
      tag_gain_r  <= addr_gain_r;
    end
  end

  // size gain, then round to the output format
  logic gain_valid_r;
  logic gain_first_r;
  logic gain_last_r;
  logic signed [PROD_W-1:0] gain_re_r;
  logic signed [PROD_W-1:0] gain_im_r;
  logic signed [PROD_W-1:0] gain_round;
  logic out_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gain_valid_r <= 1'b0;
      out_valid_r  <= 1'b0;
    end else if (adv) begin
      gain_valid_r <= tag_valid_r;
      out_valid_r  <= gain_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (adv) begin
      gain_first_r <= tag_first_r;
      gain_last_r <= tag_last_r;
      gain_re_r <= PROD_W'(rd_data.re) * $signed({1'b0, tag_gain_r});
      gain_im_r <= PROD_W'(rd_data.im) * $signed({1'b0, tag_gain_r});
    end
  end

  assign gain_round = PROD_W'(1) <<< (IDFT_COEF_FRAC + IDFT_GUARD - 1);

  function automatic logic signed [EQ_W-1:0] saturate(input logic signed [PROD_W-1:0] v);
    localparam logic signed [PROD_W-1:0] HI = PROD_W'((1 <<< (EQ_W - 1)) - 1);
    localparam logic signed [PROD_W-1:0] LO = -PROD_W'(1 <<< (EQ_W - 1));
    if (v > HI) return EQ_W'(HI);
    if (v < LO) return EQ_W'(LO);
    return EQ_W'(v);
  endfunction

  always_ff @(posedge i_clk) begin
    if (adv) begin
      o_first <= gain_first_r;
      o_last <= gain_last_r;
      o_re <= saturate((gain_re_r + gain_round) >>> (IDFT_COEF_FRAC + IDFT_GUARD));
      o_im <= saturate((gain_im_r + gain_round) >>> (IDFT_COEF_FRAC + IDFT_GUARD));
    end
  end

  assign adv = !out_valid_r || i_ready;
  assign o_valid = out_valid_r;

`ifndef SYNTHESIS
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready |=> o_valid && $stable(
      {o_re, o_im, o_first, o_last}
  ));
  a_digits_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_en && rd_last |-> &digit_full);
`endif

endmodule
