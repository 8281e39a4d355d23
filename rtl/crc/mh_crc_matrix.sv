module mh_crc_matrix
  import mh_crc_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic      [CRC_W-1:0] i_poly_a,
    input  logic      [CRC_W-1:0] i_poly_b,
    input  logic      [CRC_W-1:0] i_init_a,
    input  logic      [CRC_W-1:0] i_init_b,
    output crc_mats_t             o_mats_a,
    output crc_mats_t             o_mats_b,
    output logic                  o_valid
);

  localparam int N_POLYS = 2;
  localparam int STEP_CNT_W = $clog2(CRC_STEP + 1);
  localparam int SETTLE_CYCLES = CRC_STEP + 2;
  localparam int QUIET_W = $clog2(SETTLE_CYCLES + 1);

  typedef enum logic [1:0] {
    S_START,
    S_STEP,
    S_DONE
  } state_e;

  state_e                                state_r;
  state_e                                state_nxt;
  logic      [STEP_CNT_W-1:0]            step_r;
  logic      [   N_POLYS-1:0][CRC_W-1:0] poly_r;
  logic      [   N_POLYS-1:0][CRC_W-1:0] poly_in;
  logic      [   N_POLYS-1:0][CRC_W-1:0] init_r;
  logic      [   N_POLYS-1:0][CRC_W-1:0] init_in;
  crc_mat_t  [   N_POLYS-1:0]            work_r;
  crc_mats_t [   N_POLYS-1:0]            mats_r;
  logic                                  valid_r;
  logic                                  changed;

  assign poly_in[0] = i_poly_a;
  assign poly_in[1] = i_poly_b;
  assign init_in[0] = i_init_a;
  assign init_in[1] = i_init_b;
  assign changed = (poly_in != poly_r) || (init_in != init_r);

  // one serial crc step applied to every column at once
  function automatic crc_mat_t step_matrix(input crc_mat_t mat, input logic [CRC_W-1:0] poly,
                                           input logic [STEP_CNT_W-1:0] bit_index);
    crc_mat_t next;
    logic [CRC_COLS-1:0] feedback;
    feedback = mat[CRC_W-1];
    feedback[CRC_W+int'(bit_index)] = ~feedback[CRC_W+int'(bit_index)];
    for (int r = 0; r < CRC_W; r++) begin
      next[r] = (r == 0) ? '0 : mat[r-1];
      if (poly[r]) next[r] = next[r] ^ feedback;
    end
    return next;
  endfunction

  // eight serial steps with zero input undone, which needs the D^0 coefficient set
  function automatic logic [CRC_W-1:0] back_byte(input logic [CRC_W-1:0] state,
                                                 input logic [CRC_W-1:0] poly);
    logic [CRC_W-1:0] value;
    logic             feedback;
    value = state;
    for (int i = 0; i < CRC_HALF; i++) begin
      feedback = value[0];
      value = (value ^ (feedback ? poly : '0)) >> 1;
      value[CRC_W-1] = feedback;
    end
    return value;
  endfunction

  function automatic crc_mat_t identity_matrix();
    crc_mat_t mat;
    mat = '0;
    for (int r = 0; r < CRC_W; r++) mat[r][r] = 1'b1;
    return mat;
  endfunction

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      S_START: state_nxt = S_STEP;
      // a value written during the pass starts it again, so the last write sets the settle time
      S_STEP: begin
        if (changed) state_nxt = S_START;
        else if (step_r == STEP_CNT_W'(CRC_STEP - 1)) state_nxt = S_DONE;
      end
      S_DONE:  if (changed) state_nxt = S_START;
      default: state_nxt = S_START;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= S_START;
      step_r  <= '0;
      valid_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      if (state_nxt == S_STEP && state_r == S_STEP) step_r <= step_r + 1'b1;
      else step_r <= '0;
      if (state_r == S_START) valid_r <= 1'b0;
      else if (state_r == S_STEP && state_nxt == S_DONE) valid_r <= 1'b1;
    end
  end

  // matrix datapath
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < N_POLYS; p++) begin
      case (state_r)
        S_START: begin
          poly_r[p] <= poly_in[p];
          init_r[p] <= init_in[p];
          work_r[p] <= identity_matrix();
        end
        S_STEP: begin
          work_r[p] <= step_matrix(work_r[p], poly_r[p], step_r);
          if (step_r == '0) begin
            mats_r[p].init <= init_r[p];
            mats_r[p].filler_init[0] <= init_r[p];
          end else if (step_r < STEP_CNT_W'(CRC_FILLER_BYTES)) begin
            mats_r[p].filler_init[step_r[CRC_FILLER_IDX_W-1:0]] <=
                back_byte(mats_r[p].filler_init[step_r[CRC_FILLER_IDX_W-1:0]-1'b1], poly_r[p]);
          end
          if (step_r == STEP_CNT_W'(CRC_HALF)) mats_r[p].half <= work_r[p];
          if (step_r == STEP_CNT_W'(CRC_STEP - 1))
            mats_r[p].full <= step_matrix(work_r[p], poly_r[p], step_r);
        end
        default: ;
      endcase
    end
  end

  assign o_mats_a = mats_r[0];
  assign o_mats_b = mats_r[1];
  assign o_valid  = valid_r;

`ifndef SYNTHESIS
  // cycles since the inputs last changed
  logic [N_POLYS-1:0][CRC_W-1:0] sva_poly_r;
  logic [N_POLYS-1:0][CRC_W-1:0] sva_init_r;
  logic [QUIET_W-1:0] sva_quiet_r;

  always_ff @(posedge i_clk) begin
    sva_poly_r <= poly_in;
    sva_init_r <= init_in;
    if (!i_rst_n || (poly_in != sva_poly_r) || (init_in != sva_init_r)) sva_quiet_r <= '0;
    else if (sva_quiet_r != QUIET_W'(SETTLE_CYCLES)) sva_quiet_r <= sva_quiet_r + 1'b1;
  end

  a_settle_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sva_quiet_r >= QUIET_W'(SETTLE_CYCLES - 1) |-> valid_r);

  a_step_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step_r < STEP_CNT_W'(CRC_STEP));
  a_valid_only_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r |-> state_r != S_STEP);
  a_poly_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r != S_START |=> $stable(
      poly_r
  ) && $stable(
      init_r
  ));
`endif

endmodule
