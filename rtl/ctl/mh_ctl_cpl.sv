module mh_ctl_cpl
  import mh_pkg::*;
  import mh_ctl_pkg::*;
#(
    parameter int N_OUT = 4,
    parameter int MAX_WRITES = 5
) (
    input logic i_clk,
    input logic i_rst_n,

    // completions in finishing order
    input  logic i_cpl_valid,
    output logic o_cpl_ready,
    input  cpl_t i_cpl,

    // completion ring
    input  logic [ AXI_ADDR_W-1:0] i_cpl_base,
    input  logic [RING_SIZE_W-1:0] i_cpl_size,
    input  logic [ RING_IDX_W-1:0] i_cpl_cons,
    output logic [ RING_IDX_W-1:0] o_cpl_prod,
    input  logic                   i_resume,
    output logic                   o_halted,

    // write half of the bus requester port
    output logic                  o_aw_valid,
    input  logic                  i_aw_ready,
    output logic [AXI_ADDR_W-1:0] o_aw_addr,
    output logic [           7:0] o_aw_len,
    output logic [  REQ_ID_W-1:0] o_aw_id,
    output logic                  o_w_valid,
    input  logic                  i_w_ready,
    output logic [AXI_DATA_W-1:0] o_w_data,
    output logic [AXI_STRB_W-1:0] o_w_strb,
    output logic                  o_w_last,
    input  logic                  i_b_valid,
    input  logic [           1:0] i_b_resp,

    // events
    output logic    o_written,
    output status_e o_written_status,
    output logic    o_halt_event
);

  localparam int ENTRY_W = $clog2(N_OUT);
  localparam int TRIES_W = $clog2(MAX_WRITES + 1);
  localparam logic [REQ_ID_W-1:0] WRITE_ID = REQ_ID_W'(1);

  typedef enum logic [2:0] {
    E_FREE,
    E_WAIT,
    E_ISSUED,
    E_OKAY,
    E_FAILED
  } entry_state_e;

  entry_state_e [     N_OUT-1:0]                 state_r;
  cpl_t         [     N_OUT-1:0]                 data_r;
  logic         [     N_OUT-1:0][AXI_ADDR_W-1:0] addr_r;
  logic         [     N_OUT-1:0][   TRIES_W-1:0] tries_r;
  logic         [     N_OUT-1:0]                 retried_r;

  logic         [   ENTRY_W-1:0]                 alloc_r;
  logic         [   ENTRY_W-1:0]                 head_r;
  logic         [RING_IDX_W-1:0]                 alloc_idx_r;
  logic         [RING_IDX_W-1:0]                 prod_r;
  logic                                          halted_r;
  logic                                          aw_valid_r;
  logic         [AXI_ADDR_W-1:0]                 aw_addr_r;
  logic         [   ENTRY_W-1:0]                 aw_entry_r;

  logic                                          take;
  logic                                          issue;
  logic         [   ENTRY_W-1:0]                 issue_entry;
  logic         [     N_OUT-1:0]                 has_room;
  logic                                          aw_done;
  logic                                          w_done;
  logic                                          retire;
  logic                                          fail_now;

  logic                                          wq_valid;
  logic         [   ENTRY_W-1:0]                 wq_entry;
  logic                                          wq_ready;
  logic                                          bq_valid;
  logic         [   ENTRY_W-1:0]                 bq_entry;
  logic                                          bq_ready;
  logic         [     ENTRY_W:0]                 wq_count;
  logic         [     ENTRY_W:0]                 bq_count;

  assign take = i_cpl_valid && o_cpl_ready;
  assign o_cpl_ready = (state_r[alloc_r] == E_FREE);
  assign aw_done = o_aw_valid && i_aw_ready;
  assign w_done = o_w_valid && i_w_ready;
  assign retire = (state_r[head_r] == E_OKAY);

  // an entry is written only while the ring has room for it; its distance from
  // the consumer is counted through the published entries and its place behind
  // the head, because with a two-entry ring four held completions reach past the
  // index wrap and a modular distance would call the fifth one free
  logic [RING_IDX_W-1:0] published;

  assign published = (prod_r - i_cpl_cons) & ring_wrap_mask(i_cpl_size);

  always_comb begin
    for (int e = 0; e < N_OUT; e++) begin
      logic [ENTRY_W-1:0] behind;
      behind = ENTRY_W'(e) - head_r;
      has_room[e] = (32'(published) + 32'(behind)) < (32'd1 << i_cpl_size);
    end
  end

  // oldest waiting entry first
  always_comb begin
    issue = 1'b0;
    issue_entry = head_r;
    for (int k = N_OUT - 1; k >= 0; k--) begin
      logic [ENTRY_W-1:0] e;
      e = head_r + ENTRY_W'(k);
      if ((state_r[e] == E_WAIT) && has_room[e]) begin
        issue = 1'b1;
        issue_entry = e;
      end
    end
    issue = issue && !halted_r && (!aw_valid_r || i_aw_ready) && wq_ready;
  end

  // b response of the oldest issued write
  assign fail_now = i_b_valid && (i_b_resp != RESP_OKAY)
      && (32'(tries_r[bq_entry]) + 1 >= MAX_WRITES);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= '{default: E_FREE};
      addr_r <= '0;
      tries_r <= '0;
      retried_r <= '0;
      alloc_r <= '0;
      head_r <= '0;
      alloc_idx_r <= '0;
      prod_r <= '0;
      halted_r <= 1'b0;
      aw_valid_r <= 1'b0;
      aw_addr_r <= '0;
      aw_entry_r <= '0;
    end else begin
      if (take) begin
        state_r[alloc_r] <= E_WAIT;
        addr_r[alloc_r] <= ring_addr(i_cpl_base, alloc_idx_r, i_cpl_size);
        tries_r[alloc_r] <= '0;
        retried_r[alloc_r] <= 1'b0;
        alloc_r <= alloc_r + 1'b1;
        alloc_idx_r <= ring_next(alloc_idx_r, i_cpl_size);
      end

      if (issue) begin
        aw_valid_r <= 1'b1;
        aw_addr_r <= addr_r[issue_entry];
        aw_entry_r <= issue_entry;
        state_r[issue_entry] <= E_ISSUED;
      end else if (i_aw_ready) begin
        aw_valid_r <= 1'b0;
      end

      if (i_b_valid) begin
        if (i_b_resp == RESP_OKAY) begin
          state_r[bq_entry] <= E_OKAY;
        end else begin
          tries_r[bq_entry]   <= tries_r[bq_entry] + 1'b1;
          retried_r[bq_entry] <= 1'b1;
          state_r[bq_entry]   <= fail_now ? E_FAILED : E_WAIT;
        end
      end

      // resume retries every held completion from scratch
      if (fail_now) begin
        halted_r <= 1'b1;
      end else if (i_resume && halted_r) begin
        halted_r <= 1'b0;
        for (int e = 0; e < N_OUT; e++) begin
          if (state_r[e] == E_FAILED) begin
            state_r[e] <= E_WAIT;
            tries_r[e] <= '0;
          end
        end
      end

      if (retire) begin
        state_r[head_r] <= E_FREE;
        head_r <= head_r + 1'b1;
        prod_r <= ring_next(prod_r, i_cpl_size);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) data_r[alloc_r] <= i_cpl;
  end

  // issue order for the w beats and the b responses
  mh_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(N_OUT)
  ) u_w_order (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(aw_done),
      .o_ready(wq_ready),
      .i_data (aw_entry_r),
      .o_valid(wq_valid),
      .i_ready(w_done),
      .o_data (wq_entry),
      .o_count(wq_count)
  );

  mh_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(N_OUT)
  ) u_b_order (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(w_done),
      .o_ready(bq_ready),
      .i_data (wq_entry),
      .o_valid(bq_valid),
      .i_ready(i_b_valid),
      .o_data (bq_entry),
      .o_count(bq_count)
  );

  assign o_aw_valid = aw_valid_r;
  assign o_aw_addr = aw_addr_r;
  assign o_aw_len = 8'd0;
  assign o_aw_id = WRITE_ID;

  always_comb begin
    cpl_t beat;
    beat = data_r[wq_entry];
    beat.flags.ring_retry = retried_r[wq_entry];
    o_w_data = AXI_DATA_W'(beat);
  end
  assign o_w_valid = wq_valid;
  assign o_w_strb = '1;
  assign o_w_last = 1'b1;

  assign o_cpl_prod = prod_r;
  assign o_halted = halted_r;
  assign o_written = retire;
  assign o_written_status = status_e'(data_r[head_r].status);
  assign o_halt_event = fail_now;

`ifndef SYNTHESIS
  a_aw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_aw_valid && !i_aw_ready |=> o_aw_valid && $stable(
      o_aw_addr
  ));
  a_w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_w_valid && !i_w_ready |=> o_w_valid && $stable(
      o_w_data
  ));
  a_b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_b_valid |-> bq_valid);
  a_b_order_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_done |-> bq_ready);
  a_b_entry_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_b_valid |-> state_r[bq_entry] == E_ISSUED);
  a_prod_behind_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(RING_IDX_W'(alloc_idx_r - prod_r) & ring_wrap_mask(
      i_cpl_size
  )) <= N_OUT);
  a_order_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(wq_count) + 32'(bq_count) <= N_OUT);

  // while a completion is offered or held, a publish or an error response comes within 8 cycles
  // of the last one, not counting bus waits, a ring held full by the host and a halt
  logic sva_held;
  logic sva_event;
  logic sva_wait;
  logic [7:0] sva_step_age_r;

  always_comb begin
    sva_held = i_cpl_valid;
    for (int e = 0; e < N_OUT; e++) if (state_r[e] != E_FREE) sva_held = 1'b1;
    sva_event = retire || (i_b_valid && (i_b_resp != RESP_OKAY));
    sva_wait = (o_aw_valid && !i_aw_ready) || (o_w_valid && !i_w_ready) || (bq_valid && !i_b_valid)
        || halted_r || !has_room[head_r];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !sva_held || sva_event) sva_step_age_r <= '0;
    else if (!sva_wait && (sva_step_age_r != '1)) sva_step_age_r <= sva_step_age_r + 1'b1;
  end

  a_write_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sva_step_age_r <= 8'd8);
`endif

endmodule
