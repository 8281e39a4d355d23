module mh_idft_stage
  import mh_idft_pkg::*;
  import mh_idft_table_pkg::*;
#(
    parameter int STAGE = 0
) (
    input  logic     i_clk,
    input  logic     i_rst_n,
    input  logic     i_wr_valid,
    output logic     o_wr_ready,
    input  idft_wr_t i_wr,
    output logic     o_wr_valid,
    input  logic     i_wr_ready,
    output idft_wr_t o_wr
);

  localparam int A_W = IDFT_ADDR_W;
  localparam int D_W = IDFT_DATA_W;
  localparam int P_W = IDFT_PHASE_W;
  localparam int R_MAX = IDFT_RADIX_MAX;
  localparam int CMUL_W = D_W + IDFT_COEF_W;
  // butterfly to output register
  localparam int LAT = 7;

  // radices of this stage over every size, and whether any size gives it more than one row
  // of a group, which is what makes its twiddles differ from one
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [R_MAX:1] stage_radices();
    idft_plan_t plan;
    logic [R_MAX:1] radices;
    radices = '0;
    for (int m = 1; m <= IDFT_N_MAX / 12; m++) begin
      plan = idft_plan(7'(m));
      if (plan.size != '0) radices[plan.stage[STAGE].radix] = 1'b1;
    end
    return radices;
  endfunction

  function automatic logic stage_turns();
    idft_plan_t plan;
    logic turns;
    turns = 1'b0;
    for (int m = 1; m <= IDFT_N_MAX / 12; m++) begin
      plan = idft_plan(7'(m));
      if (plan.size != '0 && plan.stage[STAGE].stride != A_W'(1)) turns = 1'b1;
    end
    return turns;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  localparam logic [R_MAX:1] RADICES = stage_radices();
  localparam logic TURNS = stage_turns();

  logic adv;
  logic addr_valid_r;
  logic tag_valid_r;
  logic hold_active_r;

  // stage buffer
  logic rd_avail;
  // the plan carries every stage and the output settings, this stage reads its own part
  /* verilator lint_off UNUSEDSIGNAL */
  idft_plan_t rd_plan;
  idft_stage_cfg_t cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [6:0] rd_num_rb;
  logic rd_en;
  logic [A_W-1:0] rd_addr;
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
      .i_rd_addr  (rd_addr),
      .i_rd_last  (rd_last),
      .o_rd_data  (rd_data)
  );

  assign cfg = rd_plan.stage[STAGE];

  // read sequence: group (base, k1) takes k2 = 0..radix-1 at base + k1 + k2*stride
  logic [A_W-1:0] count_r;
  logic [2:0] k2_r;
  logic [A_W-1:0] k1_r;
  logic [A_W-1:0] base_r;
  logic [A_W-1:0] row_r;
  logic [A_W-1:0] k2_offset_r;
  logic [P_W-1:0] increment_r;
  logic [P_W-1:0] phase_r;
  logic group_end;
  logic [2:0] last_radix_r;
  logic radix_wait;

  // a symbol of another radix starts only once the held group is out, so that a short group
  // cannot overwrite a longer one
  assign radix_wait = (count_r == '0) && (cfg.radix != last_radix_r) &&
      (hold_active_r || tag_valid_r || addr_valid_r);
  assign rd_en = adv && rd_avail && !radix_wait;
  assign rd_addr = row_r + k2_offset_r;
  assign rd_last = (count_r == rd_plan.size - 1'b1);
  assign group_end = (k2_r == cfg.radix - 1'b1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      k2_r <= '0;
      k1_r <= '0;
      base_r <= '0;
      row_r <= '0;
      k2_offset_r <= '0;
      increment_r <= '0;
      phase_r <= '0;
      last_radix_r <= '0;
    end else if (rd_en) begin
      last_radix_r <= cfg.radix;
      if (rd_last) begin
        count_r <= '0;
        k2_r <= '0;
        k1_r <= '0;
        base_r <= '0;
        row_r <= '0;
        k2_offset_r <= '0;
        increment_r <= '0;
        phase_r <= '0;
      end else begin
        count_r <= count_r + 1'b1;
        if (!group_end) begin
          k2_r <= k2_r + 1'b1;
          k2_offset_r <= k2_offset_r + cfg.stride;
          phase_r <= phase_r + increment_r;
        end else begin
          k2_r <= '0;
          k2_offset_r <= '0;
          phase_r <= '0;
          if (k1_r != cfg.stride - 1'b1) begin
            k1_r <= k1_r + 1'b1;
            row_r <= row_r + 1'b1;
            increment_r <= increment_r + cfg.step;
          end else begin
            k1_r <= '0;
            base_r <= base_r + cfg.span;
            row_r <= base_r + cfg.span;
            increment_r <= '0;
          end
        end
      end
    end
  end

  // read tag, one stage for the buffer address and one aligned with the buffer data
  logic [2:0] addr_k2_r;
  logic addr_group_end_r;
  logic [2:0] addr_radix_r;
  logic [A_W-1:0] addr_addr_r;
  logic [P_W-1:0] addr_phase_r;
  logic addr_sym_last_r;
  logic [6:0] addr_num_rb_r;
  logic [2:0] tag_k2_r;
  logic tag_group_end_r;
  logic [2:0] tag_radix_r;
  logic [A_W-1:0] tag_addr_r;
  logic [P_W-1:0] tag_phase_r;
  logic tag_sym_last_r;
  logic [6:0] tag_num_rb_r;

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
      addr_k2_r <= k2_r;
      addr_group_end_r <= group_end;
      addr_radix_r <= cfg.radix;
      addr_addr_r <= rd_addr;
      addr_phase_r <= phase_r;
      addr_sym_last_r <= rd_last;
      addr_num_rb_r <= rd_num_rb;
    end
    if (adv && addr_valid_r) begin
      tag_k2_r <= addr_k2_r;
      tag_group_end_r <= addr_group_end_r;
      tag_radix_r <= addr_radix_r;
      tag_addr_r <= addr_addr_r;
      tag_phase_r <= addr_phase_r;
      tag_sym_last_r <= addr_sym_last_r;
      tag_num_rb_r <= addr_num_rb_r;
    end
  end

  // collect a group, then hold it while its outputs are formed
  // Only the first address, the address stride and the phase increment of a group are kept,
  // because element k2 of a group sits at k2 strides from the first and turns by k2 increments.
  idft_cplx_t collect_x_r[R_MAX-1];
  logic [A_W-1:0] collect_addr_r;
  logic [A_W-1:0] collect_stride_r;
  logic [P_W-1:0] collect_increment_r;
  idft_cplx_t hold_x_r[R_MAX];
  logic [A_W-1:0] hold_addr_r;
  logic [A_W-1:0] hold_stride_r;
  logic [P_W-1:0] hold_increment_r;
  logic [2:0] hold_radix_r;
  logic hold_sym_last_r;
  logic [6:0] hold_num_rb_r;
  logic [2:0] hold_index_r;
  logic [A_W-1:0] tag_stride;
  logic collect;
  logic load;
  logic emit;
  logic emit_end;

  assign collect = adv && tag_valid_r && !tag_group_end_r;
  assign load = adv && tag_valid_r && tag_group_end_r;
  assign emit = adv && hold_active_r;
  assign emit_end = (hold_index_r == hold_radix_r - 1'b1);
  assign tag_stride = tag_addr_r - collect_addr_r;

  always_ff @(posedge i_clk) begin
    if (collect) begin
      collect_x_r[tag_k2_r[1:0]] <= rd_data;
      if (tag_k2_r == 3'd0) collect_addr_r <= tag_addr_r;
      if (tag_k2_r == 3'd1) begin
        collect_stride_r <= tag_stride;
        collect_increment_r <= tag_phase_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      for (int i = 0; i < R_MAX; i++) begin
        if (i == int'(tag_k2_r)) hold_x_r[i] <= rd_data;
        else if (i < R_MAX - 1) hold_x_r[i] <= collect_x_r[i];
      end
      hold_addr_r <= (tag_k2_r == 3'd0) ? tag_addr_r : collect_addr_r;
      hold_stride_r <= (tag_k2_r == 3'd1) ? tag_stride : collect_stride_r;
      hold_increment_r <= (tag_k2_r == 3'd1) ? tag_phase_r : collect_increment_r;
      hold_radix_r <= tag_radix_r;
      hold_sym_last_r <= tag_sym_last_r;
      hold_num_rb_r <= tag_num_rb_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_active_r <= 1'b0;
      hold_index_r  <= '0;
    end else if (load) begin
      hold_active_r <= 1'b1;
      hold_index_r  <= '0;
    end else if (emit) begin
      hold_active_r <= !emit_end;
      hold_index_r  <= hold_index_r + 1'b1;
    end
  end

  idft_cplx_t bfly_y;

  mh_idft_bfly #(
      .RADICES(RADICES)
  ) u_bfly (
      .i_clk  (i_clk),
      .i_en   (adv),
      .i_radix(hold_radix_r),
      .i_index(hold_index_r),
      .i_x0   (hold_x_r[0]),
      .i_x1   (hold_x_r[1]),
      .i_x2   (hold_x_r[2]),
      .i_x3   (hold_x_r[3]),
      .i_x4   (hold_x_r[4]),
      .o_y    (bfly_y)
  );

  logic signed [IDFT_COEF_W-1:0] tw_re;
  logic signed [IDFT_COEF_W-1:0] tw_im;
  logic [P_W-1:0] emit_phase_r;

  // the outputs of a group leave on consecutive advancing cycles
  always_ff @(posedge i_clk) begin
    if (adv) emit_phase_r <= (hold_index_r == '0) ? '0 : emit_phase_r + hold_increment_r;
  end

  // A stage with a stride of one for every size turns by a phase of zero, which the twiddle
  // unit gives as exactly one, so the constant takes its place.
  if (TURNS) begin : g_twiddle
    mh_idft_twiddle u_twiddle (
        .i_clk  (i_clk),
        .i_en   (adv),
        .i_phase(emit_phase_r),
        .o_re   (tw_re),
        .o_im   (tw_im)
    );
  end else begin : g_no_twiddle
    assign tw_re = IDFT_COEF_W'(1 << IDFT_COEF_FRAC);
    assign tw_im = '0;
  end

  // side band along the butterfly and multiplier
  logic [LAT-1:0] pipe_valid_r;
  logic [A_W-1:0] pipe_addr_r[LAT];
  logic pipe_sym_last_r[LAT];
  logic [6:0] pipe_num_rb_r[LAT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) pipe_valid_r <= '0;
    else if (adv) pipe_valid_r <= {pipe_valid_r[LAT-2:0], emit};
  end

  always_ff @(posedge i_clk) begin
    if (adv) begin
      pipe_addr_r[0] <= (hold_index_r == '0) ? hold_addr_r : pipe_addr_r[0] + hold_stride_r;
      pipe_sym_last_r[0] <= hold_sym_last_r && emit_end;
      pipe_num_rb_r[0] <= hold_num_rb_r;
      for (int i = 1; i < LAT; i++) begin
        pipe_addr_r[i] <= pipe_addr_r[i-1];
        pipe_sym_last_r[i] <= pipe_sym_last_r[i-1];
        pipe_num_rb_r[i] <= pipe_num_rb_r[i-1];
      end
    end
  end

  // twiddle multiply
  logic signed [CMUL_W-1:0] prod_rr_r;
  logic signed [CMUL_W-1:0] prod_ii_r;
  logic signed [CMUL_W-1:0] prod_ri_r;
  logic signed [CMUL_W-1:0] prod_ir_r;
  logic signed [CMUL_W:0] cmul_re;
  logic signed [CMUL_W:0] cmul_im;
  idft_cplx_t out_data_r;

  always_ff @(posedge i_clk) begin
    if (adv) begin
      prod_rr_r <= CMUL_W'(bfly_y.re) * CMUL_W'(tw_re);
      prod_ii_r <= CMUL_W'(bfly_y.im) * CMUL_W'(tw_im);
      prod_ri_r <= CMUL_W'(bfly_y.re) * CMUL_W'(tw_im);
      prod_ir_r <= CMUL_W'(bfly_y.im) * CMUL_W'(tw_re);
    end
  end

  localparam logic signed [CMUL_W:0] CMUL_ROUND = (CMUL_W + 1)'(1) <<< (IDFT_COEF_FRAC - 1);

  assign cmul_re = (CMUL_W + 1)'(prod_rr_r) - (CMUL_W + 1)'(prod_ii_r) + CMUL_ROUND;
  assign cmul_im = (CMUL_W + 1)'(prod_ri_r) + (CMUL_W + 1)'(prod_ir_r) + CMUL_ROUND;

  always_ff @(posedge i_clk) begin
    if (adv) begin
      out_data_r.re <= saturate(cmul_re >>> IDFT_COEF_FRAC);
      out_data_r.im <= saturate(cmul_im >>> IDFT_COEF_FRAC);
    end
  end

  function automatic logic signed [D_W-1:0] saturate(input logic signed [CMUL_W:0] v);
    localparam logic signed [CMUL_W:0] HI = (CMUL_W + 1)'((1 <<< (D_W - 1)) - 1);
    localparam logic signed [CMUL_W:0] LO = -(CMUL_W + 1)'(1 <<< (D_W - 1));
    if (v > HI) return D_W'(HI);
    if (v < LO) return D_W'(LO);
    return D_W'(v);
  endfunction

  assign adv = !o_wr_valid || i_wr_ready;
  assign o_wr_valid = pipe_valid_r[LAT-1];
  assign o_wr.addr = pipe_addr_r[LAT-1];
  assign o_wr.num_rb = pipe_num_rb_r[LAT-1];
  assign o_wr.sym_last = pipe_sym_last_r[LAT-1];
  assign o_wr.data = out_data_r;

`ifndef SYNTHESIS
  a_hold_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load |-> !hold_active_r || (emit && emit_end));
  a_no_turn :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      emit && !TURNS && hold_index_r != '0 |-> hold_increment_r == '0);
  a_radix_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_en |-> cfg.radix >= 3'd1 && cfg.radix <= 3'(R_MAX));
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_valid && !i_wr_ready |=> o_wr_valid && $stable(
      o_wr
  ));
`endif

endmodule
