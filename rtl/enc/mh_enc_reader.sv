module mh_enc_reader
  import mh_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_start,
    input  logic [     SLOT_W-1:0] i_slot,
    input  logic [ AXI_ADDR_W-1:0] i_addr,
    input  logic [       TB_W-1:0] i_tb_size,
    output logic                   o_idle,
    input  logic [N_JOB_SLOTS-1:0] i_dead,
    output logic                   o_ar_valid,
    input  logic                   i_ar_ready,
    output logic [ AXI_ADDR_W-1:0] o_ar_addr,
    output logic [            7:0] o_ar_len,
    output logic [   REQ_ID_W-1:0] o_ar_id,
    input  logic                   i_r_valid,
    input  logic [ AXI_DATA_W-1:0] i_r_data,
    input  logic [            1:0] i_r_resp,
    input  logic                   i_r_last,
    output logic                   o_err_valid,
    output logic [     SLOT_W-1:0] o_err_slot,
    output logic                   o_beat_avail,
    output logic [     SLOT_W-1:0] o_beat_slot,
    input  logic                   i_beat_req,
    output logic                   o_beat_valid,
    output logic [ AXI_DATA_W-1:0] o_beat_data,
    output logic [N_JOB_SLOTS-1:0] o_busy
);

  localparam int BURST_MAX = 16;
  localparam int BURST_W = $clog2(BURST_MAX);
  localparam int LANE_W = $clog2(AXI_STRB_W);
  localparam int BEATS_W = TB_W - 3 - LANE_W + 1;
  localparam int FIFO_DEPTH = 2 * BURST_MAX;
  localparam int FIFO_PTR_W = $clog2(FIFO_DEPTH);
  localparam int FIFO_CNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int N_RECORDS = 4;
  localparam int REC_PTR_W = $clog2(N_RECORDS);
  localparam int REC_CNT_W = $clog2(N_RECORDS + 1);
  localparam logic [1:0] RESP_OKAY = 2'b00;

  typedef struct packed {
    logic [SLOT_W-1:0]  slot;
    logic [BURST_W-1:0] len;
  } record_t;

  // request side
  logic                     job_active_r;
  logic    [    SLOT_W-1:0] job_slot_r;
  logic    [AXI_ADDR_W-1:0] next_addr_r;
  logic    [   BEATS_W-1:0] beats_left_r;
  logic                     ar_valid_r;
  logic    [AXI_ADDR_W-1:0] ar_addr_r;
  logic    [   BURST_W-1:0] ar_len_r;
  logic    [FIFO_CNT_W-1:0] reserved_r;
  logic    [     BURST_W:0] burst_beats;
  logic    [     BURST_W:0] page_room;
  logic                     can_issue;
  logic                     ar_fire;

  // burst records from request to consumption
  record_t                  rec_r         [N_RECORDS];
  logic    [ REC_PTR_W-1:0] rec_wr_r;
  logic    [ REC_PTR_W-1:0] rec_recv_r;
  logic    [ REC_PTR_W-1:0] rec_head_r;
  logic    [ REC_CNT_W-1:0] rec_count_r;
  logic    [   BURST_W-1:0] recv_beat_r;
  logic    [   BURST_W-1:0] head_beat_r;
  logic    [ N_RECORDS-1:0] rec_drop_r;
  logic    [ N_RECORDS-1:0] rec_arrived_r;
  logic    [ N_RECORDS-1:0] rec_held;

  // beat fifo
  logic    [FIFO_PTR_W-1:0] fifo_wr_r;
  logic    [FIFO_PTR_W-1:0] fifo_rd_r;
  logic    [FIFO_CNT_W-1:0] fifo_count_r;
  logic                     head_dead;
  logic                     pop;
  logic                     pop_live;
  logic                     rec_pop;
  logic                     beat_valid_r;
  logic                     err_valid_r;
  logic    [    SLOT_W-1:0] err_slot_r;

  assign o_idle = !job_active_r;

  // burst length
  assign page_room = (BURST_W + 1)'(BURST_MAX) - (BURST_W + 1)'(next_addr_r[LANE_W+:BURST_W]);
  assign burst_beats = (beats_left_r < BEATS_W'(page_room)) ? (BURST_W + 1)'(beats_left_r) :
      page_room;
  assign can_issue = job_active_r && !ar_valid_r && !i_dead[job_slot_r] &&
      (rec_count_r != REC_CNT_W'(N_RECORDS)) &&
      (FIFO_CNT_W'(reserved_r) + FIFO_CNT_W'(burst_beats) <= FIFO_CNT_W'(FIFO_DEPTH));
  assign ar_fire = ar_valid_r && i_ar_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_active_r <= 1'b0;
      job_slot_r <= '0;
      next_addr_r <= '0;
      beats_left_r <= '0;
      ar_valid_r <= 1'b0;
      ar_addr_r <= '0;
      ar_len_r <= '0;
    end else begin
      if (i_start) begin
        job_active_r <= 1'b1;
        job_slot_r   <= i_slot;
        next_addr_r  <= i_addr;
        beats_left_r <= BEATS_W'((i_tb_size + TB_W'(AXI_DATA_W - 1)) >> (LANE_W + 3));
      end else if (can_issue) begin
        ar_valid_r <= 1'b1;
        ar_addr_r <= next_addr_r;
        ar_len_r <= BURST_W'(burst_beats - 1'b1);
        next_addr_r <= next_addr_r + AXI_ADDR_W'({burst_beats, LANE_W'(0)});
        beats_left_r <= beats_left_r - BEATS_W'(burst_beats);
        if (beats_left_r == BEATS_W'(burst_beats)) job_active_r <= 1'b0;
      end else if (job_active_r && !ar_valid_r && i_dead[job_slot_r]) begin
        job_active_r <= 1'b0;
      end
      if (ar_fire) ar_valid_r <= 1'b0;
    end
  end

  assign o_ar_valid = ar_valid_r;
  assign o_ar_addr = ar_addr_r;
  assign o_ar_len = 8'(ar_len_r);
  assign o_ar_id = '0;

  // records, pushed when the request is raised
  assign head_dead = rec_drop_r[rec_head_r] || i_dead[rec_r[rec_head_r].slot];
  assign pop = (fifo_count_r != '0) && (head_dead || i_beat_req);
  assign pop_live = pop && !head_dead;
  assign rec_pop = pop && (head_beat_r == rec_r[rec_head_r].len);

  always_ff @(posedge i_clk) begin
    if (can_issue) begin
      rec_r[rec_wr_r].slot <= job_slot_r;
      rec_r[rec_wr_r].len  <= BURST_W'(burst_beats - 1'b1);
    end
  end

  // drop and arrival marks
  // A record of a dropped job keeps its own mark, so its beats are still discarded at the head
  // after the slot has been freed and given to a new job. Its slot is freed once the burst is
  // back, not when its beats reach the head behind another job's beats.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_drop_r <= '0;
      rec_arrived_r <= '0;
    end else begin
      for (int n = 0; n < N_RECORDS; n++) begin
        if (can_issue && rec_wr_r == REC_PTR_W'(n)) begin
          rec_drop_r[n] <= 1'b0;
          rec_arrived_r[n] <= 1'b0;
        end else begin
          if (i_dead[rec_r[n].slot]) rec_drop_r[n] <= 1'b1;
          if (i_r_valid && i_r_last && rec_recv_r == REC_PTR_W'(n)) rec_arrived_r[n] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_wr_r <= '0;
      rec_recv_r <= '0;
      rec_head_r <= '0;
      rec_count_r <= '0;
      recv_beat_r <= '0;
      head_beat_r <= '0;
      reserved_r <= '0;
      fifo_wr_r <= '0;
      fifo_rd_r <= '0;
      fifo_count_r <= '0;
      beat_valid_r <= 1'b0;
      err_valid_r <= 1'b0;
      err_slot_r <= '0;
    end else begin
      if (can_issue) rec_wr_r <= rec_wr_r + 1'b1;
      if (rec_pop) rec_head_r <= rec_head_r + 1'b1;
      case ({
        can_issue, rec_pop
      })
        2'b10:   rec_count_r <= rec_count_r + 1'b1;
        2'b01:   rec_count_r <= rec_count_r - 1'b1;
        default: ;
      endcase
      reserved_r  <= reserved_r + ((can_issue) ? FIFO_CNT_W'(burst_beats) : '0) - FIFO_CNT_W'(pop);

      // arrival
      err_valid_r <= i_r_valid && (i_r_resp != RESP_OKAY);
      err_slot_r  <= rec_r[rec_recv_r].slot;
      if (i_r_valid) begin
        fifo_wr_r <= fifo_wr_r + 1'b1;
        if (i_r_last) begin
          recv_beat_r <= '0;
          rec_recv_r  <= rec_recv_r + 1'b1;
        end else begin
          recv_beat_r <= recv_beat_r + 1'b1;
        end
      end

      // consumption, beats of a dropped job are discarded at the head
      if (pop) begin
        fifo_rd_r   <= fifo_rd_r + 1'b1;
        head_beat_r <= rec_pop ? '0 : head_beat_r + 1'b1;
      end
      fifo_count_r <= fifo_count_r + FIFO_CNT_W'(i_r_valid) - FIFO_CNT_W'(pop);
      beat_valid_r <= pop_live;
    end
  end

  mh_ram_1r1w #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(FIFO_DEPTH)
  ) u_beats (
      .i_clk  (i_clk),
      .i_we   (i_r_valid),
      .i_waddr(fifo_wr_r),
      .i_wdata(i_r_data),
      .i_re   (pop_live),
      .i_raddr(fifo_rd_r),
      .o_rdata(o_beat_data)
  );

  assign o_beat_avail = (fifo_count_r != '0) && !head_dead;
  assign o_beat_slot  = rec_r[rec_head_r].slot;
  assign o_beat_valid = beat_valid_r;
  assign o_err_valid  = err_valid_r;
  assign o_err_slot   = err_slot_r;

  // slots with reads not yet consumed, and dropped slots with reads not yet returned
  always_comb begin
    o_busy = '0;
    if (job_active_r || ar_valid_r) o_busy[job_slot_r] = 1'b1;
    for (int n = 0; n < N_RECORDS; n++) begin
      rec_held[n] = REC_PTR_W'(n - int'(rec_head_r)) < REC_PTR_W'(rec_count_r) ||
          rec_count_r == REC_CNT_W'(N_RECORDS);
      if (rec_held[n] && !(rec_drop_r[n] && rec_arrived_r[n])) o_busy[rec_r[n].slot] = 1'b1;
    end
  end

`ifndef SYNTHESIS
  logic slot_reused;

  always_comb begin
    slot_reused = 1'b0;
    for (int n = 0; n < N_RECORDS; n++)
    if (rec_held[n] && !rec_drop_r[n] && rec_r[n].slot == i_slot) slot_reused = 1'b1;
  end

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !job_active_r);
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_r_valid |-> fifo_count_r < FIFO_CNT_W'(FIFO_DEPTH));
  a_reserved_covers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_count_r <= reserved_r);
  a_r_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_r_valid |-> rec_count_r != '0);
  a_r_last_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_r_valid |-> i_r_last == (recv_beat_r == rec_r[rec_recv_r].len));
  a_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ar_valid && !i_ar_ready |=> o_ar_valid && $stable(
      o_ar_addr
  ) && $stable(
      o_ar_len
  ));
  a_start_records_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !slot_reused);
  a_no_4k_cross :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ar_valid |-> {1'b0, o_ar_addr[11:5]} + {4'd0, o_ar_len[3:0]} < 9'd128);
`endif

endmodule
