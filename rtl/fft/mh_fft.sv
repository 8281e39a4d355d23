module mh_fft
  import mh_pkg::*;
  import mh_fft_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_smp_valid,
    output logic o_smp_ready,
    input  smp_t i_smp,
    output logic o_bin_valid,
    output bin_t o_bin
);

  localparam int TAG_DEPTH = 4;
  localparam int TAG_CNT_W = $clog2(TAG_DEPTH + 1);

  logic ready_r;
  logic accept;

  logic in_valid_r;
  cplx_t in_data_r;
  logic [LOG2_N-1:0] in_pos_r;
  fft_tag_t in_tag_r;
  fft_tag_t tag_next;

  logic tag_push;
  logic tag_push_ready;
  logic tag_valid;
  fft_tag_t tag_head;
  logic tag_pop;
  logic [TAG_CNT_W-1:0] tag_count;

  logic [N_PAIRS:0] pair_valid;
  cplx_t pair_data[N_PAIRS+1];
  logic [N_PAIRS-1:0] mid_valid;
  cplx_t mid_data[N_PAIRS];
  logic [N_PAIRS-1:0] rot_valid;
  cplx_t rot_data[N_PAIRS];
  logic core_valid;
  cplx_t core_data;

  // never stalls, so ready only follows reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) ready_r <= 1'b0;
    else ready_r <= 1'b1;
  end

  assign o_smp_ready = ready_r;
  assign accept = i_smp_valid && ready_r;

  // input register with fractional bits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
      in_pos_r   <= '0;
    end else begin
      in_valid_r <= accept;
      if (accept) in_pos_r <= in_pos_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    in_data_r.re <= DATA_W'(i_smp.re) <<< IN_FRAC;
    in_data_r.im <= DATA_W'(i_smp.im) <<< IN_FRAC;
  end

  // symbol tags, bad if any sample is bad
  always_comb begin
    tag_next.carrier = i_smp.carrier;
    tag_next.subframe = i_smp.subframe;
    tag_next.symbol = i_smp.symbol;
    tag_next.bad = i_smp.bad;
    if (in_pos_r != '0) begin
      tag_next = in_tag_r;
      tag_next.bad = in_tag_r.bad || i_smp.bad;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) in_tag_r <= tag_next;
  end

  assign tag_push = accept && in_pos_r == '1;

  mh_fifo #(
      .WIDTH($bits(fft_tag_t)),
      .DEPTH(TAG_DEPTH)
  ) u_tags (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(tag_push),
      .o_ready(tag_push_ready),
      .i_data (tag_next),
      .o_valid(tag_valid),
      .i_ready(tag_pop),
      .o_data (tag_head),
      .o_count(tag_count)
  );

  // radix-2^2 stages, twiddle after each pair
  assign pair_valid[0] = in_valid_r;
  assign pair_data[0]  = in_data_r;

  for (genvar p = 0; p < N_PAIRS; p++) begin : g_pair
    localparam int DELAY = (FFT_SIZE / 2) >> (2 * p);

    mh_fft_bf #(
        .DELAY (DELAY),
        .ROTATE(1'b0)
    ) u_bf_first (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(pair_valid[p]),
        .i_data (pair_data[p]),
        .o_valid(mid_valid[p]),
        .o_data (mid_data[p])
    );

    mh_fft_bf #(
        .DELAY (DELAY / 2),
        .ROTATE(1'b1)
    ) u_bf_second (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(mid_valid[p]),
        .i_data (mid_data[p]),
        .o_valid(rot_valid[p]),
        .o_data (rot_data[p])
    );

    mh_fft_twiddle #(
        .POINTS(2 * DELAY)
    ) u_twiddle (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(rot_valid[p]),
        .i_data (rot_data[p]),
        .o_valid(pair_valid[p+1]),
        .o_data (pair_data[p+1])
    );
  end

  mh_fft_bf_last u_bf_last (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(pair_valid[N_PAIRS]),
      .i_data (pair_data[N_PAIRS]),
      .o_valid(core_valid),
      .o_data (core_data)
  );

  // natural order, used bins only
  mh_fft_reorder u_reorder (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (core_valid),
      .i_data     (core_data),
      .i_tag      (tag_head),
      .o_tag_pop  (tag_pop),
      .o_bin_valid(o_bin_valid),
      .o_bin      (o_bin)
  );

`ifndef SYNTHESIS
  a_first_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept |-> i_smp.first == (in_pos_r == '0));
  a_last_at_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept |-> i_smp.last == (in_pos_r == '1));
  a_tag_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tag_push |-> tag_push_ready);
  a_tag_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tag_pop |-> tag_valid);
  a_tag_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tag_count <= TAG_CNT_W'(3));
  a_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_smp_ready);
`endif

endmodule
