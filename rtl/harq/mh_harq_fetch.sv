module mh_harq_fetch
  import mh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // block to fetch
    input  logic                  i_start,
    input  logic [AXI_ADDR_W-1:0] i_addr,
    input  logic [           8:0] i_beats,
    input  logic                  i_abort,
    input  logic                  i_flush_steps,
    output logic                  o_busy,

    // stored steps in trellis order, d0 in the low bits
    output logic [               5:0]                 o_step_count,
    input  logic                                      i_step_pop,
    output logic [STEPS_PER_BEAT-1:0][2:0][LLR_W-1:0] o_steps,
    output logic [STEPS_PER_BEAT-1:0]                 o_step_error,

    // read channels
    output logic                  o_ar_valid,
    input  logic                  i_ar_ready,
    output logic [AXI_ADDR_W-1:0] o_ar_addr,
    output logic [           7:0] o_ar_len,
    output logic [  REQ_ID_W-1:0] o_ar_id,
    input  logic                  i_r_valid,
    input  logic [AXI_DATA_W-1:0] i_r_data,
    input  logic [           1:0] i_r_resp,
    input  logic                  i_r_last,
    input  logic [  REQ_ID_W-1:0] i_r_id
);

  localparam int RET_DEPTH = 256;
  localparam int RET_W = $clog2(RET_DEPTH);
  localparam int MAX_OUTSTANDING = 16;
  localparam int BURST = 16;
  localparam int STEP_DEPTH = 32;
  localparam int SPTR_W = $clog2(STEP_DEPTH);
  localparam int STEP_W = 3 * LLR_W + 1;

  // issue side
  logic issuing_r;
  logic ar_waiting_r;
  logic [AXI_ADDR_W-1:0] ar_addr_r;
  logic [8:0] beats_left_r;
  logic [RET_W:0] reserved_r;
  logic [4:0] outstanding_r;
  logic [4:0] burst_len;
  logic ar_fire;

  // return buffer
  logic [RET_W-1:0] ret_wr_r;
  logic [RET_W-1:0] ret_rd_r;
  logic [RET_W:0] ret_count_r;
  logic [AXI_DATA_W-1:0] ret_rdata;
  logic r_fire;
  logic ret_read;
  logic ret_read_q_r;
  logic discard_r;

  // step fifo
  logic [STEP_DEPTH-1:0][STEP_W-1:0] steps_r;
  logic [SPTR_W-1:0] step_rd_r;
  logic [SPTR_W-1:0] step_wr_r;
  logic [SPTR_W:0] step_count_r;
  logic step_push;

  assign burst_len = (beats_left_r < 9'(BURST)) ? 5'(beats_left_r) : 5'(BURST);
  // a request offered in the previous cycle and not taken stays offered across an abort; its
  // beats come back while discard_r is set and are dropped with the other reads of the pass
  assign o_ar_valid = ar_waiting_r || (issuing_r && !i_abort &&
      outstanding_r < 5'(MAX_OUTSTANDING) &&
      reserved_r + (RET_W + 1)'(burst_len) <= (RET_W + 1)'(RET_DEPTH));
  assign o_ar_addr = ar_addr_r;
  assign o_ar_len = 8'(burst_len - 1'b1);
  assign o_ar_id = '0;
  assign ar_fire = o_ar_valid && i_ar_ready;
  assign r_fire = i_r_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issuing_r <= 1'b0;
      ar_waiting_r <= 1'b0;
      beats_left_r <= '0;
      outstanding_r <= '0;
      reserved_r <= '0;
    end else begin
      if (i_start) begin
        issuing_r <= 1'b1;
        beats_left_r <= i_beats;
      end else if (i_abort) begin
        issuing_r <= 1'b0;
      end else if (ar_fire) begin
        beats_left_r <= beats_left_r - 9'(burst_len);
        if (beats_left_r == 9'(burst_len)) issuing_r <= 1'b0;
      end
      ar_waiting_r <= o_ar_valid && !i_ar_ready;
      outstanding_r <= outstanding_r + 5'(ar_fire) - 5'(r_fire && i_r_last);
      reserved_r <= reserved_r + (ar_fire ? (RET_W + 1)'(burst_len) : '0) - (RET_W + 1)'(ret_read);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) ar_addr_r <= i_addr;
    else if (ar_fire) ar_addr_r <= ar_addr_r + AXI_ADDR_W'(BURST * AXI_STRB_W);
  end

  // space is reserved before each request, so r is never stalled; bits 255:252 of a stored beat
  // hold no soft value, so bit 255 carries the error response and the memory stays 256 wide
  mh_ram_1r1w #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(RET_DEPTH)
  ) u_return (
      .i_clk  (i_clk),
      .i_we   (r_fire),
      .i_waddr(ret_wr_r),
      .i_wdata({i_r_resp != 2'b00, i_r_data[AXI_DATA_W-2:0]}),
      .i_re   (ret_read),
      .i_raddr(ret_rd_r),
      .o_rdata(ret_rdata)
  );

  logic unused_pad;
  assign unused_pad = i_r_data[AXI_DATA_W-1];

  assign ret_read = ret_count_r != '0 && !ret_read_q_r &&
      (discard_r || step_count_r <= (SPTR_W + 1)'(STEP_DEPTH - 2 * HARQ_STEPS_PER_BEAT));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ret_wr_r <= '0;
      ret_rd_r <= '0;
      ret_count_r <= '0;
      ret_read_q_r <= 1'b0;
      discard_r <= 1'b0;
    end else begin
      if (r_fire) ret_wr_r <= ret_wr_r + 1'b1;
      if (ret_read) ret_rd_r <= ret_rd_r + 1'b1;
      ret_count_r  <= ret_count_r + (RET_W + 1)'(r_fire) - (RET_W + 1)'(ret_read);
      ret_read_q_r <= ret_read;
      if (i_abort) discard_r <= 1'b1;
      else if (i_start) discard_r <= 1'b0;
    end
  end

  // unpack fourteen steps of a beat
  assign step_push = ret_read_q_r && !discard_r && !i_flush_steps;

  always_ff @(posedge i_clk) begin
    if (step_push) begin
      for (int j = 0; j < HARQ_STEPS_PER_BEAT; j++) begin
        steps_r[step_wr_r+SPTR_W'(j)] <= {ret_rdata[AXI_DATA_W-1], ret_rdata[18*j+:18]};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush_steps || i_abort) begin
      step_rd_r <= '0;
      step_wr_r <= '0;
      step_count_r <= '0;
    end else begin
      if (step_push) step_wr_r <= step_wr_r + SPTR_W'(HARQ_STEPS_PER_BEAT);
      if (i_step_pop) step_rd_r <= step_rd_r + SPTR_W'(STEPS_PER_BEAT);
      step_count_r <= step_count_r + (step_push ? (SPTR_W + 1)'(HARQ_STEPS_PER_BEAT) : '0) -
          (i_step_pop ? (SPTR_W + 1)'(STEPS_PER_BEAT) : '0);
    end
  end

  always_comb begin
    for (int s = 0; s < STEPS_PER_BEAT; s++) begin
      o_steps[s][0]   = steps_r[step_rd_r+SPTR_W'(s)][LLR_W-1:0];
      o_steps[s][1]   = steps_r[step_rd_r+SPTR_W'(s)][2*LLR_W-1:LLR_W];
      o_steps[s][2]   = steps_r[step_rd_r+SPTR_W'(s)][3*LLR_W-1:2*LLR_W];
      o_step_error[s] = steps_r[step_rd_r+SPTR_W'(s)][STEP_W-1];
    end
  end

  assign o_step_count = 6'(step_count_r);
  assign o_busy = issuing_r || ar_waiting_r || outstanding_r != '0 || ret_count_r != '0 || ret_read_q_r;

`ifndef SYNTHESIS
  a_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ar_valid && !i_ar_ready |=> o_ar_valid && $stable(
      o_ar_addr
  ) && $stable(
      o_ar_len
  ));
  a_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reserved_r <= (RET_W + 1)'(RET_DEPTH));
  a_no_unexpected_r :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_r_valid |-> outstanding_r != '0 && i_r_id == '0);
  a_step_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      step_count_r <= (SPTR_W + 1)'(STEP_DEPTH));
  a_pop_available :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_step_pop |-> step_count_r >= (SPTR_W + 1)'(STEPS_PER_BEAT));
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !issuing_r && !ar_waiting_r);
  a_no_4k_cross :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ar_valid |-> o_ar_addr[11:0] + 12'(32 * (int'(o_ar_len) + 1) - 1) >= o_ar_addr[11:0]);
`endif

endmodule
