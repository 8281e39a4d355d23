module mh_chest_stream
  import mh_pkg::*;
  import mh_chest_pkg::*;
  import mh_chest_table_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_start,
    input  logic      [       SLOT_W-1:0] i_slot,
    input  logic      [        CAR_W-1:0] i_carrier,
    input  logic      [         SF_W-1:0] i_subframe,
    input  mod_e                          i_modulation,
    input  logic      [         RB_W-1:0] i_rb_start,
    input  logic      [         RB_W-1:0] i_num_rb,
    input  logic      [             30:0] i_c_init,
    input  logic      [       NVAR_W-1:0] i_noise,
    input  logic                          i_abort,
    output logic                          o_rd_valid,
    output logic      [        CAR_W-1:0] o_rd_carrier,
    output logic      [ STORE_ADDR_W-1:0] o_rd_addr,
    output logic      [SYMBOL_SLOT_W-1:0] o_rd_slot,
    output logic      [         SF_W-1:0] o_rd_subframe,
    input  logic                          i_rd_grant,
    input  logic                          i_rd_data_valid,
    input  logic      [       WORD_W-1:0] i_rd_data,
    input  logic                          i_rd_tag_ok,
    output logic                          o_cb_en,
    output logic      [    CB_ADDR_W-1:0] o_cb_addr,
    input  logic      [         CB_W-1:0] i_cb_ref3,
    input  logic      [         CB_W-1:0] i_cb_ref10,
    output logic                          o_re_valid,
    input  logic                          i_re_ready,
    output chest_re_t                     o_re,
    input  logic                          i_kill_valid,
    input  logic      [       SLOT_W-1:0] i_kill_slot,
    output logic                          o_done,
    output logic                          o_late,
    output logic                          o_active,
    output logic      [  N_JOB_SLOTS-1:0] o_busy
);

  localparam int STAGES = 3;
  localparam int OUT_DEPTH = 12;
  localparam int CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int DIFF_W = H_W + 1;
  localparam int PROD_W = DIFF_W + INTERP_W;

  logic y_valid;
  logic y_ready;
  chest_y_t y;
  logic pop;
  logic [STAGES-1:0] valid_r;
  chest_re_t side_r[STAGES];
  logic [CNT_W-1:0] fifo_count;
  logic [CNT_W-1:0] in_flight;
  logic fifo_ready;
  logic [N_JOB_SLOTS-1:0] fifo_busy;
  logic [N_JOB_SLOTS-1:0] pipe_busy;
  logic reader_active;

  logic signed [H_W-1:0] ref_re_s2_r;
  logic signed [H_W-1:0] ref_im_s2_r;
  logic signed [DIFF_W-1:0] diff_re_s2_r;
  logic signed [DIFF_W-1:0] diff_im_s2_r;
  logic signed [H_W-1:0] ref_re_s3_r;
  logic signed [H_W-1:0] ref_im_s3_r;
  logic signed [PROD_W-1:0] prod_re_s3_r;
  logic signed [PROD_W-1:0] prod_im_s3_r;
  logic signed [PROD_W:0] h_re;
  logic signed [PROD_W:0] h_im;
  chest_re_t out_nxt;

  function automatic logic signed [H_W-1:0] clip_h(input logic signed [PROD_W:0] value);
    logic signed [H_W-1:0] result;
    if (value > (PROD_W + 1)'(2 ** (H_W - 1) - 1)) result = H_W'(2 ** (H_W - 1) - 1);
    else if (value < -(PROD_W + 1)'(2 ** (H_W - 1))) result = -H_W'(2 ** (H_W - 1));
    else result = H_W'(value);
    return result;
  endfunction

  mh_chest_reader #(
      .REFERENCE(1'b0)
  ) u_reader (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_start(i_start),
      .i_carrier(i_carrier),
      .i_subframe(i_subframe),
      .i_rb_start(i_rb_start),
      .i_num_rb(i_num_rb),
      .i_abort(i_abort),
      .o_rd_valid(o_rd_valid),
      .o_rd_carrier(o_rd_carrier),
      .o_rd_addr(o_rd_addr),
      .o_rd_slot(o_rd_slot),
      .o_rd_subframe(o_rd_subframe),
      .i_rd_grant(i_rd_grant),
      .i_rd_data_valid(i_rd_data_valid),
      .i_rd_data(i_rd_data),
      .i_rd_tag_ok(i_rd_tag_ok),
      .o_y_valid(y_valid),
      .i_y_ready(y_ready),
      .o_y(y),
      .o_late(o_late),
      .o_active(reader_active)
  );

  // credit towards the output fifo
  always_comb begin
    in_flight = '0;
    for (int s = 0; s < STAGES; s++) in_flight = in_flight + CNT_W'(valid_r[s]);
  end
  assign y_ready = (CNT_W'(fifo_count + in_flight) < CNT_W'(OUT_DEPTH - 1)) && !i_abort;
  assign pop = y_valid && y_ready;

  // channel buffer read at the element index
  assign o_cb_en = pop;
  assign o_cb_addr = y.index;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], pop && !(i_kill_valid && i_kill_slot == i_slot)};
      for (int s = 0; s < STAGES - 1; s++) begin
        if (i_kill_valid && side_r[s].slot == i_kill_slot) valid_r[s+1] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    side_r[0].slot <= i_slot;
    side_r[0].modulation <= i_modulation;
    side_r[0].c_init <= i_c_init;
    side_r[0].num_rb <= i_num_rb;
    side_r[0].symbol <= y.ordinal;
    side_r[0].first <= y.first;
    side_r[0].last <= y.last;
    side_r[0].last_job <= y.last_job;
    side_r[0].y_re <= y.y_re;
    side_r[0].y_im <= y.y_im;
    side_r[0].h_re <= '0;
    side_r[0].h_im <= '0;
    side_r[0].noise_var <= i_noise;
    for (int s = 1; s < STAGES; s++) side_r[s] <= side_r[s-1];
  end

  // linear interpolation between the reference symbols, extrapolated outside them
  assign h_re = ((PROD_W + 1)'($signed(
      {ref_re_s3_r, 12'd0}
  )) + (PROD_W + 1)'(prod_re_s3_r) + (PROD_W + 1)'(2 ** 11)) >>> 12;
  assign h_im = ((PROD_W + 1)'($signed(
      {ref_im_s3_r, 12'd0}
  )) + (PROD_W + 1)'(prod_im_s3_r) + (PROD_W + 1)'(2 ** 11)) >>> 12;

  always_ff @(posedge i_clk) begin
    ref_re_s2_r <= i_cb_ref3[CB_W-1-:H_W];
    ref_im_s2_r <= i_cb_ref3[H_W-1:0];
    diff_re_s2_r <= DIFF_W'($signed(
        i_cb_ref10[CB_W-1-:H_W]
    )) - DIFF_W'($signed(
        i_cb_ref3[CB_W-1-:H_W]
    ));
    diff_im_s2_r <= DIFF_W'($signed(i_cb_ref10[H_W-1:0])) - DIFF_W'($signed(i_cb_ref3[H_W-1:0]));

    ref_re_s3_r <= ref_re_s2_r;
    ref_im_s3_r <= ref_im_s2_r;
    prod_re_s3_r <= diff_re_s2_r * $signed(interp_weight(side_r[1].symbol));
    prod_im_s3_r <= diff_im_s2_r * $signed(interp_weight(side_r[1].symbol));
  end

  always_comb begin
    out_nxt = side_r[STAGES-1];
    out_nxt.h_re = clip_h(h_re);
    out_nxt.h_im = clip_h(h_im);
  end

  mh_slot_fifo #(
      .WIDTH($bits(chest_re_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(valid_r[STAGES-1]),
      .o_ready(fifo_ready),
      .i_data(out_nxt),
      .i_slot(out_nxt.slot),
      .o_valid(o_re_valid),
      .i_ready(i_re_ready),
      .o_data(o_re),
      .o_count(fifo_count),
      .i_kill_valid(i_kill_valid),
      .i_kill_slot(i_kill_slot),
      .o_busy(fifo_busy)
  );

  always_comb begin
    pipe_busy = '0;
    for (int s = 0; s < STAGES; s++) begin
      if (valid_r[s]) pipe_busy[side_r[s].slot] = 1'b1;
    end
  end

  assign o_busy   = pipe_busy | fifo_busy;
  assign o_done   = pop && y.last_job;
  assign o_active = reader_active;

`ifndef SYNTHESIS
  a_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[STAGES-1] |-> fifo_ready);
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_re_valid && !i_re_ready |=> (o_re_valid && $stable(
      o_re
  )) || i_kill_valid);
`endif

endmodule
