module mh_enc_writer
  import mh_pkg::*;
  import mh_enc_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic [N_JOB_SLOTS-1:0] i_dead,
    input  logic                   i_bits_valid,
    input  logic [ GROUP_BITS-1:0] i_bits,
    input  logic [GROUP_CNT_W-1:0] i_bits_count,
    input  logic [     SLOT_W-1:0] i_bits_slot,
    input  logic                   i_job_start,
    input  logic [ AXI_ADDR_W-1:0] i_out_addr,
    input  logic                   i_job_end,
    output logic                   o_room,
    output logic                   o_aw_valid,
    input  logic                   i_aw_ready,
    output logic [ AXI_ADDR_W-1:0] o_aw_addr,
    output logic [            7:0] o_aw_len,
    output logic [   REQ_ID_W-1:0] o_aw_id,
    output logic                   o_w_valid,
    input  logic                   i_w_ready,
    output logic [ AXI_DATA_W-1:0] o_w_data,
    output logic [ AXI_STRB_W-1:0] o_w_strb,
    output logic                   o_w_last,
    input  logic                   i_b_valid,
    input  logic [            1:0] i_b_resp,
    output logic                   o_end_valid,
    output logic [     SLOT_W-1:0] o_end_slot,
    output logic                   o_end_error,
    output logic                   o_err_valid,
    output logic [     SLOT_W-1:0] o_err_slot,
    output logic [N_JOB_SLOTS-1:0] o_bus_busy,
    output logic [N_JOB_SLOTS-1:0] o_busy
);

  localparam int BURST_MAX = 16;
  localparam int BURST_W = $clog2(BURST_MAX);
  localparam int LANE_W = $clog2(AXI_STRB_W);
  localparam int FILL_W = $clog2(AXI_DATA_W);
  localparam int BUF_DEPTH = 2 * BURST_MAX;
  localparam int BUF_PTR_W = $clog2(BUF_DEPTH);
  localparam int BUF_CNT_W = $clog2(BUF_DEPTH + 1);
  localparam int N_DESC = 8;
  localparam int DESC_PTR_W = $clog2(N_DESC);
  localparam int DESC_CNT_W = $clog2(N_DESC + 1);
  localparam int N_OUT = 8;
  localparam int OUT_PTR_W = $clog2(N_OUT);
  localparam int OUT_CNT_W = $clog2(N_OUT + 1);
  localparam int N_WQ = 4;
  localparam int WQ_PTR_W = $clog2(N_WQ);
  localparam int WQ_CNT_W = $clog2(N_WQ + 1);
  // beats and bursts that bits already in the selection pipeline (four groups) can still complete
  localparam int BEAT_MARGIN = 3;
  localparam int DESC_MARGIN = 3;
  localparam logic [1:0] RESP_OKAY = 2'b00;

  // a burst fully in the beat buffer
  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [BURST_W-1:0] len;
    logic [SLOT_W-1:0] slot;
    logic job_last;
    logic [LANE_W-1:0] last_bytes;
  } desc_t;

  typedef struct packed {
    logic [BURST_W-1:0] len;
    logic silent;
    logic job_last;
    logic [LANE_W-1:0] last_bytes;
  } wq_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic job_last;
  } out_t;

  // packer
  logic                              active_r;
  logic  [               SLOT_W-1:0] slot_r;
  logic  [           AXI_DATA_W-1:0] acc_r;
  logic  [               FILL_W-1:0] fill_r;
  logic  [           AXI_ADDR_W-1:0] addr_r;
  logic  [           AXI_ADDR_W-1:0] burst_addr_r;
  logic  [              BURST_W-1:0] burst_beats_r;
  logic  [            BUF_PTR_W-1:0] burst_start_r;
  logic                              flush_r;
  logic  [           AXI_DATA_W-1:0] flush_data_r;
  logic  [               FILL_W-1:0] flush_fill_r;
  logic                              dead;
  logic  [AXI_DATA_W+GROUP_BITS-1:0] merged;
  logic  [                 FILL_W:0] fill_sum;
  logic                              beat_full;
  logic                              beat_we;
  logic  [           AXI_DATA_W-1:0] beat_stream;
  logic                              beat_last;
  logic  [               LANE_W-1:0] beat_bytes;
  logic  [           AXI_DATA_W-1:0] beat_axi;
  logic                              burst_close;

  // beat buffer
  logic  [            BUF_PTR_W-1:0] buf_wr_r;
  logic  [            BUF_PTR_W-1:0] buf_rd_r;
  logic  [            BUF_CNT_W-1:0] buf_used_r;
  logic  [            BUF_CNT_W-1:0] buf_free;
  logic                              rollback;
  logic                              w_read;
  logic  [           AXI_DATA_W-1:0] w_data_q;
  logic                              silent_pop;
  logic  [                BURST_W:0] silent_beats;

  // bursts
  desc_t                             desc_r        [N_DESC];
  logic  [           DESC_PTR_W-1:0] desc_wr_r;
  logic  [           DESC_PTR_W-1:0] desc_rd_r;
  logic  [           DESC_CNT_W-1:0] desc_count_r;
  desc_t                             desc_head;
  logic                              desc_push;
  logic                              desc_pop;
  logic                              aw_valid_r;
  desc_t                             aw_r;
  logic                              aw_fire;
  logic                              silent_push;

  // write queue, outstanding responses
  wq_t                               wq_r          [  N_WQ];
  logic  [             WQ_PTR_W-1:0] wq_wr_r;
  logic  [             WQ_PTR_W-1:0] wq_rd_r;
  logic  [             WQ_CNT_W-1:0] wq_count_r;
  logic                              wq_push;
  logic                              wq_pop;
  wq_t                               wq_in;
  out_t                              out_r         [ N_OUT];
  logic  [            OUT_PTR_W-1:0] out_wr_r;
  logic  [            OUT_PTR_W-1:0] out_rd_r;
  logic  [            OUT_CNT_W-1:0] out_count_r;

  assign dead = active_r && i_dead[slot_r];

  // packing, stream bit n of a beat goes to byte n/8, bit 7 - n mod 8
  assign merged = {{GROUP_BITS{1'b0}}, acc_r} | ((AXI_DATA_W + GROUP_BITS)'(i_bits) << fill_r);
  assign fill_sum = {1'b0, fill_r} + (FILL_W + 1)'(i_bits_count);
  assign beat_full = i_bits_valid && !dead && fill_sum[FILL_W];

  always_comb begin
    beat_we = 1'b0;
    beat_stream = merged[AXI_DATA_W-1:0];
    beat_last = 1'b0;
    beat_bytes = '0;
    if (flush_r) begin
      beat_we = !dead;
      beat_stream = flush_data_r;
      beat_last = 1'b1;
      beat_bytes = LANE_W'(flush_fill_r >> 3);
    end else if (i_bits_valid && !dead && i_job_end && !fill_sum[FILL_W]) begin
      beat_we = 1'b1;
      beat_last = 1'b1;
      beat_bytes = LANE_W'(fill_sum[FILL_W-1:0] >> 3);
    end else if (beat_full) begin
      beat_we   = 1'b1;
      beat_last = i_job_end && (fill_sum[FILL_W-1:0] == '0);
    end
    for (int n = 0; n < AXI_DATA_W; n++) beat_axi[{n[FILL_W-1:3], ~n[2:0]}] = beat_stream[n];
  end

  // a burst ends at a 512-byte boundary, so it never crosses 4 KB, or with the job
  assign burst_close = beat_we && (beat_last || (addr_r[LANE_W+:BURST_W] == '1));
  assign desc_push = burst_close;
  assign rollback = dead;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      slot_r <= '0;
      acc_r <= '0;
      fill_r <= '0;
      addr_r <= '0;
      burst_addr_r <= '0;
      burst_beats_r <= '0;
      flush_r <= 1'b0;
      flush_data_r <= '0;
      flush_fill_r <= '0;
    end else if (dead) begin
      active_r <= 1'b0;
      flush_r <= 1'b0;
      acc_r <= '0;
      fill_r <= '0;
      burst_beats_r <= '0;
    end else if (flush_r) begin
      flush_r  <= 1'b0;
      active_r <= 1'b0;
    end else if (i_bits_valid) begin
      acc_r  <= beat_full ? AXI_DATA_W'(merged[AXI_DATA_W+:GROUP_BITS]) : merged[AXI_DATA_W-1:0];
      fill_r <= fill_sum[FILL_W-1:0];
      if (i_job_start) begin
        active_r <= 1'b1;
        slot_r <= i_bits_slot;
        addr_r <= i_out_addr;
        burst_addr_r <= i_out_addr;
        burst_beats_r <= '0;
      end else if (beat_we) begin
        addr_r <= addr_r + AXI_ADDR_W'(AXI_STRB_W);
        if (burst_close) begin
          burst_addr_r  <= addr_r + AXI_ADDR_W'(AXI_STRB_W);
          burst_beats_r <= '0;
        end else begin
          burst_beats_r <= burst_beats_r + 1'b1;
        end
      end
      if (i_job_end) begin
        acc_r  <= '0;
        fill_r <= '0;
        if (beat_full && fill_sum[FILL_W-1:0] != '0) begin
          flush_r <= 1'b1;
          flush_data_r <= AXI_DATA_W'(merged[AXI_DATA_W+:GROUP_BITS]);
          flush_fill_r <= fill_sum[FILL_W-1:0];
        end else begin
          active_r <= 1'b0;
        end
      end
    end
  end

  // beat buffer; the beats of an unfinished burst of a dropped job are taken back
  assign buf_free = BUF_CNT_W'(BUF_DEPTH) - buf_used_r;
  assign o_room = (buf_free >= BUF_CNT_W'(BEAT_MARGIN)) &&
      (desc_count_r <= DESC_CNT_W'(N_DESC - DESC_MARGIN)) && !flush_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      buf_wr_r <= '0;
      buf_used_r <= '0;
      burst_start_r <= '0;
    end else begin
      if (rollback) begin
        buf_wr_r <= burst_start_r;
      end else if (beat_we) begin
        buf_wr_r <= buf_wr_r + 1'b1;
        if (burst_close) burst_start_r <= buf_wr_r + 1'b1;
      end
      buf_used_r <= buf_used_r + BUF_CNT_W'(beat_we) -
          (rollback ? BUF_CNT_W'(burst_beats_r) : '0) - BUF_CNT_W'(w_read) -
          (silent_pop ? BUF_CNT_W'(silent_beats) : '0);
    end
  end

  mh_ram_1r1w #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(BUF_DEPTH)
  ) u_beats (
      .i_clk  (i_clk),
      .i_we   (beat_we),
      .i_waddr(buf_wr_r),
      .i_wdata(beat_axi),
      .i_re   (w_read),
      .i_raddr(buf_rd_r),
      .o_rdata(w_data_q)
  );

  // burst descriptors
  always_ff @(posedge i_clk) begin
    if (desc_push) begin
      desc_r[desc_wr_r].addr <= burst_addr_r;
      desc_r[desc_wr_r].len <= burst_beats_r;
      desc_r[desc_wr_r].slot <= slot_r;
      desc_r[desc_wr_r].job_last <= beat_last;
      desc_r[desc_wr_r].last_bytes <= beat_bytes;
    end
  end

  assign desc_head = desc_r[desc_rd_r];
  assign silent_push = !aw_valid_r && (desc_count_r != '0) && i_dead[desc_head.slot] &&
      (wq_count_r != WQ_CNT_W'(N_WQ));
  assign desc_pop = silent_push || (!aw_valid_r && (desc_count_r != '0) &&
      !i_dead[desc_head.slot] && (wq_count_r != WQ_CNT_W'(N_WQ)) &&
      (out_count_r != OUT_CNT_W'(N_OUT)));
  assign aw_fire = aw_valid_r && i_aw_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      desc_wr_r <= '0;
      desc_rd_r <= '0;
      desc_count_r <= '0;
      aw_valid_r <= 1'b0;
      aw_r <= '0;
    end else begin
      if (desc_push) desc_wr_r <= desc_wr_r + 1'b1;
      if (desc_pop) desc_rd_r <= desc_rd_r + 1'b1;
      desc_count_r <= desc_count_r + DESC_CNT_W'(desc_push) - DESC_CNT_W'(desc_pop);
      if (desc_pop && !silent_push) begin
        aw_valid_r <= 1'b1;
        aw_r <= desc_head;
      end else if (aw_fire) begin
        aw_valid_r <= 1'b0;
      end
    end
  end

  assign o_aw_valid = aw_valid_r;
  assign o_aw_addr = aw_r.addr;
  assign o_aw_len = 8'(aw_r.len);
  assign o_aw_id = '0;

  // w queue, in aw order; a dropped burst passes through it silently to free its beats
  assign wq_push = silent_push || aw_fire;
  assign wq_in.len = silent_push ? desc_head.len : aw_r.len;
  assign wq_in.silent = silent_push;
  assign wq_in.job_last = aw_r.job_last;
  assign wq_in.last_bytes = aw_r.last_bytes;

  // w sender; a ram word is visible in the skid two cycles after its read, so three entries
  // keep one beat per cycle under back-pressure
  localparam int SKID = 4;
  localparam int SKID_PTR_W = $clog2(SKID);
  localparam int SKID_CNT_W = $clog2(SKID + 1);

  logic [SKID_CNT_W-1:0] skid_count_r;
  logic [SKID_PTR_W-1:0] skid_head_r;
  logic                  read_pending_r;
  logic [   BURST_W-1:0] w_beat_r;
  logic                  w_tail;
  logic [AXI_DATA_W-1:0] skid_data_r    [SKID];
  logic [AXI_STRB_W-1:0] skid_strb_r    [SKID];
  logic                  skid_last_r    [SKID];
  logic                  w_fire;
  logic [AXI_STRB_W-1:0] read_strb_r;
  logic                  read_last_r;
  logic [AXI_STRB_W-1:0] beat_strb;
  logic [SKID_PTR_W-1:0] skid_in;

  assign silent_pop = (wq_count_r != '0) && wq_r[wq_rd_r].silent;
  assign silent_beats = (BURST_W + 1)'(wq_r[wq_rd_r].len) + 1'b1;
  assign w_read = (wq_count_r != '0) && !wq_r[wq_rd_r].silent &&
      (skid_count_r + SKID_CNT_W'(read_pending_r) < SKID_CNT_W'(SKID - 1));
  assign w_tail = (w_beat_r == wq_r[wq_rd_r].len);
  assign wq_pop = silent_pop || (w_read && w_tail);
  assign w_fire = o_w_valid && i_w_ready;

  always_comb begin
    beat_strb = '1;
    if (wq_r[wq_rd_r].job_last && w_tail && wq_r[wq_rd_r].last_bytes != '0) begin
      for (int n = 0; n < AXI_STRB_W; n++) beat_strb[n] = (LANE_W'(n) < wq_r[wq_rd_r].last_bytes);
    end
  end

  always_ff @(posedge i_clk) begin
    if (wq_push) wq_r[wq_wr_r] <= wq_in;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wq_wr_r <= '0;
      wq_rd_r <= '0;
      wq_count_r <= '0;
      w_beat_r <= '0;
      buf_rd_r <= '0;
      read_pending_r <= 1'b0;
      read_strb_r <= '0;
      read_last_r <= 1'b0;
      skid_count_r <= '0;
      skid_head_r <= '0;
    end else begin
      if (wq_push) wq_wr_r <= wq_wr_r + 1'b1;
      if (wq_pop) wq_rd_r <= wq_rd_r + 1'b1;
      wq_count_r <= wq_count_r + WQ_CNT_W'(wq_push) - WQ_CNT_W'(wq_pop);
      if (silent_pop) buf_rd_r <= buf_rd_r + BUF_PTR_W'(silent_beats);
      if (w_read) begin
        buf_rd_r <= buf_rd_r + 1'b1;
        w_beat_r <= w_tail ? '0 : w_beat_r + 1'b1;
        read_strb_r <= beat_strb;
        read_last_r <= w_tail;
      end
      read_pending_r <= w_read;
      if (w_fire) skid_head_r <= skid_head_r + 1'b1;
      skid_count_r <= skid_count_r + SKID_CNT_W'(read_pending_r) - SKID_CNT_W'(w_fire);
    end
  end

  assign skid_in = skid_head_r + SKID_PTR_W'(skid_count_r);

  always_ff @(posedge i_clk) begin
    if (read_pending_r) begin
      skid_data_r[skid_in] <= w_data_q;
      skid_strb_r[skid_in] <= read_strb_r;
      skid_last_r[skid_in] <= read_last_r;
    end
  end

  assign o_w_valid = (skid_count_r != '0);
  assign o_w_data  = skid_data_r[skid_head_r];
  assign o_w_strb  = skid_strb_r[skid_head_r];
  assign o_w_last  = skid_last_r[skid_head_r];

  // responses, in aw order on one id
  always_ff @(posedge i_clk) begin
    if (aw_fire) begin
      out_r[out_wr_r].slot <= aw_r.slot;
      out_r[out_wr_r].job_last <= aw_r.job_last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_wr_r <= '0;
      out_rd_r <= '0;
      out_count_r <= '0;
      o_end_valid <= 1'b0;
      o_end_slot <= '0;
      o_end_error <= 1'b0;
      o_err_valid <= 1'b0;
      o_err_slot <= '0;
    end else begin
      if (aw_fire) out_wr_r <= out_wr_r + 1'b1;
      if (i_b_valid) out_rd_r <= out_rd_r + 1'b1;
      out_count_r <= out_count_r + OUT_CNT_W'(aw_fire) - OUT_CNT_W'(i_b_valid);
      o_end_valid <= i_b_valid && out_r[out_rd_r].job_last;
      o_end_slot  <= out_r[out_rd_r].slot;
      o_end_error <= (i_b_resp != RESP_OKAY);
      o_err_valid <= i_b_valid && !out_r[out_rd_r].job_last && (i_b_resp != RESP_OKAY);
      o_err_slot  <= out_r[out_rd_r].slot;
    end
  end

  // slots with issued writes, and slots held anywhere here
  always_comb begin
    o_bus_busy = '0;
    if (aw_valid_r) o_bus_busy[aw_r.slot] = 1'b1;
    for (int n = 0; n < N_OUT; n++) begin
      if (OUT_PTR_W'(n - int'(out_rd_r)) < OUT_PTR_W'(out_count_r) ||
          out_count_r == OUT_CNT_W'(N_OUT))
        o_bus_busy[out_r[n].slot] = 1'b1;
    end
    o_busy = o_bus_busy;
    if (active_r) o_busy[slot_r] = 1'b1;
    for (int n = 0; n < N_DESC; n++) begin
      if (DESC_PTR_W'(n - int'(desc_rd_r)) < DESC_PTR_W'(desc_count_r) ||
          desc_count_r == DESC_CNT_W'(N_DESC))
        o_busy[desc_r[n].slot] = 1'b1;
    end
  end

`ifndef SYNTHESIS
  a_buf_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_we && !rollback |-> buf_used_r < BUF_CNT_W'(BUF_DEPTH));
  a_desc_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      desc_push |-> desc_count_r < DESC_CNT_W'(N_DESC));
  a_b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_b_valid |-> out_count_r != '0);
  a_aw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_aw_valid && !i_aw_ready |=> o_aw_valid && $stable(
      o_aw_addr
  ) && $stable(
      o_aw_len
  ));
  a_w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_w_valid && !i_w_ready |=> o_w_valid && $stable(
      o_w_data
  ) && $stable(
      o_w_last
  ));
  a_no_4k_cross :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_aw_valid |-> {1'b0, o_aw_addr[11:5]} + {4'd0, o_aw_len[3:0]} < 9'd128);
  a_skid_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_pending_r |-> skid_count_r < SKID_CNT_W'(SKID));
  a_flush_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flush_r |-> !i_bits_valid);
  a_start_no_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_bits_valid && i_job_start |-> !fill_sum[FILL_W] && !i_job_end && !active_r);
`endif

endmodule
