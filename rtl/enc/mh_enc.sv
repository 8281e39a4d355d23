module mh_enc
  import mh_pkg::*;
  import mh_crc_pkg::*;
  import mh_enc_pkg::*;
(
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    input  logic                                         i_job_valid,
    output logic                                         o_job_ready,
    // modulation, allocation and carrier are already folded into the segmentation
    /* verilator lint_off UNUSEDSIGNAL */
    input  enc_job_t                                     i_job,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                         o_done_valid,
    output enc_done_t                                    o_done,
    input  logic                                         i_kill_valid,
    input  logic      [     SLOT_W-1:0]                  i_kill_slot,
    output logic      [N_JOB_SLOTS-1:0]                  o_busy,
    output logic      [    K_IDX_W-1:0]                  o_qpp_idx,
    input  qpp_t                                         i_qpp,
    input  logic      [     N_COLS-1:0][      COL_W-1:0] i_colperm,
    input  logic      [       N_RV-1:0][START_COL_W-1:0] i_rv_col,
    input  crc_mats_t                                    i_mats_a,
    input  crc_mats_t                                    i_mats_b,
    output logic                                         o_ar_valid,
    input  logic                                         i_ar_ready,
    output logic      [ AXI_ADDR_W-1:0]                  o_ar_addr,
    output logic      [            7:0]                  o_ar_len,
    output logic      [   REQ_ID_W-1:0]                  o_ar_id,
    input  logic                                         i_r_valid,
    input  logic      [ AXI_DATA_W-1:0]                  i_r_data,
    input  logic      [            1:0]                  i_r_resp,
    input  logic                                         i_r_last,
    // one id is used, responses are matched by order
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic      [   REQ_ID_W-1:0]                  i_r_id,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                         o_aw_valid,
    input  logic                                         i_aw_ready,
    output logic      [ AXI_ADDR_W-1:0]                  o_aw_addr,
    output logic      [            7:0]                  o_aw_len,
    output logic      [   REQ_ID_W-1:0]                  o_aw_id,
    output logic                                         o_w_valid,
    input  logic                                         i_w_ready,
    output logic      [ AXI_DATA_W-1:0]                  o_w_data,
    output logic      [ AXI_STRB_W-1:0]                  o_w_strb,
    output logic                                         o_w_last,
    input  logic                                         i_b_valid,
    input  logic      [            1:0]                  i_b_resp,
    // write responses are matched by order as well
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic      [   REQ_ID_W-1:0]                  i_b_id
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int N_FENCES = 8;
  localparam int FENCE_PTR_W = $clog2(N_FENCES);
  localparam int FENCE_CNT_W = $clog2(N_FENCES + 1);

  // a job that ended on a bus error, completed once its issued transactions are back
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    status_e status;
  } fence_t;

  logic          [N_JOB_SLOTS-1:0] dead_r;
  logic          [N_JOB_SLOTS-1:0] killed_r;
  logic          [N_JOB_SLOTS-1:0] dead;
  logic          [N_JOB_SLOTS-1:0] kill_hot;
  logic                            accept;
  logic                            run_r;

  // next job for the fill stage
  logic                            next_valid_r;
  enc_fill_job_t                   next_r;
  logic                            fill_take;

  // unit to unit
  logic                            reader_idle;
  logic                            read_err_valid;
  logic          [     SLOT_W-1:0] read_err_slot;
  logic                            beat_avail;
  logic          [     SLOT_W-1:0] beat_slot;
  logic                            beat_req;
  logic                            beat_valid;
  logic          [ AXI_DATA_W-1:0] beat_data;
  logic                            fill_ready;
  logic                            buf_ready;
  logic                            cb_wr_en;
  logic          [  CB_ADDR_W-1:0] cb_wr_addr;
  logic          [  CB_WORD_W-1:0] cb_wr_data;
  logic                            cb_blk_valid;
  enc_blk_t                        cb_blk;
  logic                            mat_ready;
  logic                            row_we;
  logic          [      ROW_W-1:0] row_index;
  logic          [   ROW_BITS-1:0] row_data;
  logic                            mat_blk_valid;
  enc_blk_t                        mat_blk;
  logic                            room;
  logic                            bits_valid;
  logic          [ GROUP_BITS-1:0] bits;
  logic          [GROUP_CNT_W-1:0] bits_count;
  logic          [     SLOT_W-1:0] bits_slot;
  logic                            job_start;
  logic          [ AXI_ADDR_W-1:0] out_addr;
  logic                            job_end;
  logic                            end_valid;
  logic          [     SLOT_W-1:0] end_slot;
  logic                            end_error;
  logic                            write_err_valid;
  logic          [     SLOT_W-1:0] write_err_slot;
  logic          [N_JOB_SLOTS-1:0] busy_reader;
  logic          [N_JOB_SLOTS-1:0] busy_fill;
  logic          [N_JOB_SLOTS-1:0] busy_turbo;
  logic          [N_JOB_SLOTS-1:0] busy_select;
  logic          [N_JOB_SLOTS-1:0] busy_writer;
  logic          [N_JOB_SLOTS-1:0] bus_busy_writer;

  // dropped slots: killed, or ended by a bus error
  always_comb begin
    kill_hot = '0;
    if (i_kill_valid) kill_hot[i_kill_slot] = 1'b1;
  end
  assign dead = dead_r | kill_hot;

  // job intake, closed during reset and in the cycle after it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) run_r <= 1'b0;
    else run_r <= 1'b1;
  end

  assign o_job_ready = run_r && reader_idle && !next_valid_r;
  assign accept = i_job_valid && o_job_ready;
  assign fill_take = next_valid_r && fill_ready && !dead[next_r.slot];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_valid_r <= 1'b0;
      next_r <= '0;
    end else begin
      if (accept) begin
        next_valid_r <= 1'b1;
        next_r.slot <= i_job.slot;
        next_r.tb_size <= i_job.tb_size;
        next_r.seg <= i_job.seg;
        next_r.start_col <= i_rv_col[i_job.rv];
        next_r.out_addr <= i_job.out_addr;
      end else if (fill_take || (next_valid_r && dead[next_r.slot])) begin
        next_valid_r <= 1'b0;
      end
    end
  end

  // bus errors
  logic                     read_err_new;
  logic                     write_err_new;
  logic                     fence_push_read;
  logic                     fence_push_write;
  fence_t                   fence_r          [N_FENCES];
  logic   [FENCE_PTR_W-1:0] fence_wr_r;
  logic   [FENCE_PTR_W-1:0] fence_rd_r;
  logic   [FENCE_CNT_W-1:0] fence_count_r;
  fence_t                   fence_head;
  logic                     fence_ready;
  logic                     fence_pop;
  logic                     end_done;

  assign read_err_new = read_err_valid && !dead[read_err_slot];
  assign write_err_new = write_err_valid && !dead[write_err_slot];
  assign fence_push_read = read_err_new;
  assign fence_push_write = write_err_new && !(read_err_new && read_err_slot == write_err_slot);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dead_r   <= '0;
      killed_r <= '0;
    end else begin
      for (int s = 0; s < N_JOB_SLOTS; s++) begin
        if (kill_hot[s]) begin
          dead_r[s]   <= 1'b1;
          killed_r[s] <= 1'b1;
        end else if (accept && i_job.slot == SLOT_W'(s)) begin
          dead_r[s]   <= 1'b0;
          killed_r[s] <= 1'b0;
        end else if ((read_err_new && read_err_slot == SLOT_W'(s)) ||
                     (write_err_new && write_err_slot == SLOT_W'(s))) begin
          dead_r[s] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (fence_push_read) begin
      fence_r[fence_wr_r].slot   <= read_err_slot;
      fence_r[fence_wr_r].status <= ST_INPUT_ERROR;
    end
    if (fence_push_write) begin
      fence_r[fence_wr_r+FENCE_PTR_W'(fence_push_read)].slot   <= write_err_slot;
      fence_r[fence_wr_r+FENCE_PTR_W'(fence_push_read)].status <= ST_OUTPUT_ERROR;
    end
  end

  assign fence_head = fence_r[fence_rd_r];
  assign end_done = end_valid && !dead[end_slot];
  assign fence_ready = (fence_count_r != '0) && !busy_reader[fence_head.slot] &&
      !bus_busy_writer[fence_head.slot];
  assign fence_pop = fence_ready && !end_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fence_wr_r <= '0;
      fence_rd_r <= '0;
      fence_count_r <= '0;
      o_done_valid <= 1'b0;
      o_done <= '0;
    end else begin
      fence_wr_r <= fence_wr_r + FENCE_PTR_W'(fence_push_read) + FENCE_PTR_W'(fence_push_write);
      if (fence_pop) fence_rd_r <= fence_rd_r + 1'b1;
      fence_count_r <= fence_count_r + FENCE_CNT_W'(fence_push_read) +
          FENCE_CNT_W'(fence_push_write) - FENCE_CNT_W'(fence_pop);
      o_done_valid <= end_done || (fence_pop && !killed_r[fence_head.slot]);
      if (end_done) begin
        o_done.slot   <= end_slot;
        o_done.status <= end_error ? ST_OUTPUT_ERROR : ST_OK;
      end else begin
        o_done.slot   <= fence_head.slot;
        o_done.status <= fence_head.status;
      end
    end
  end

  mh_enc_reader u_reader (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (accept),
      .i_slot      (i_job.slot),
      .i_addr      (i_job.in_addr),
      .i_tb_size   (i_job.tb_size),
      .o_idle      (reader_idle),
      .i_dead      (dead),
      .o_ar_valid  (o_ar_valid),
      .i_ar_ready  (i_ar_ready),
      .o_ar_addr   (o_ar_addr),
      .o_ar_len    (o_ar_len),
      .o_ar_id     (o_ar_id),
      .i_r_valid   (i_r_valid),
      .i_r_data    (i_r_data),
      .i_r_resp    (i_r_resp),
      .i_r_last    (i_r_last),
      .o_err_valid (read_err_valid),
      .o_err_slot  (read_err_slot),
      .o_beat_avail(beat_avail),
      .o_beat_slot (beat_slot),
      .i_beat_req  (beat_req),
      .o_beat_valid(beat_valid),
      .o_beat_data (beat_data),
      .o_busy      (busy_reader)
  );

  mh_enc_fill u_fill (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_job_valid (next_valid_r && !dead[next_r.slot]),
      .o_job_ready (fill_ready),
      .i_job       (next_r),
      .i_dead      (dead),
      .i_beat_avail(beat_avail),
      .i_beat_slot (beat_slot),
      .o_beat_req  (beat_req),
      .i_beat_valid(beat_valid),
      .i_beat_data (beat_data),
      .i_mats_a    (i_mats_a),
      .i_mats_b    (i_mats_b),
      .i_buf_ready (buf_ready),
      .o_wr_en     (cb_wr_en),
      .o_wr_addr   (cb_wr_addr),
      .o_wr_data   (cb_wr_data),
      .o_blk_valid (cb_blk_valid),
      .o_blk       (cb_blk),
      .o_busy      (busy_fill)
  );

  mh_enc_turbo u_turbo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_dead     (dead),
      .i_wr_en    (cb_wr_en),
      .i_wr_addr  (cb_wr_addr),
      .i_wr_data  (cb_wr_data),
      .i_blk_valid(cb_blk_valid),
      .i_blk      (cb_blk),
      .o_buf_ready(buf_ready),
      .o_qpp_idx  (o_qpp_idx),
      .i_qpp      (i_qpp),
      .i_mat_ready(mat_ready),
      .o_row_we   (row_we),
      .o_row_index(row_index),
      .o_row_data (row_data),
      .o_blk_valid(mat_blk_valid),
      .o_blk      (mat_blk),
      .o_busy     (busy_turbo)
  );

  mh_enc_select u_select (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_dead      (dead),
      .i_colperm   (i_colperm),
      .i_row_we    (row_we),
      .i_row_index (row_index),
      .i_row_data  (row_data),
      .i_blk_valid (mat_blk_valid),
      .i_blk       (mat_blk),
      .o_mat_ready (mat_ready),
      .i_room      (room),
      .o_bits_valid(bits_valid),
      .o_bits      (bits),
      .o_bits_count(bits_count),
      .o_bits_slot (bits_slot),
      .o_job_start (job_start),
      .o_out_addr  (out_addr),
      .o_job_end   (job_end),
      .o_busy      (busy_select)
  );

  mh_enc_writer u_writer (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_dead      (dead),
      .i_bits_valid(bits_valid),
      .i_bits      (bits),
      .i_bits_count(bits_count),
      .i_bits_slot (bits_slot),
      .i_job_start (job_start),
      .i_out_addr  (out_addr),
      .i_job_end   (job_end),
      .o_room      (room),
      .o_aw_valid  (o_aw_valid),
      .i_aw_ready  (i_aw_ready),
      .o_aw_addr   (o_aw_addr),
      .o_aw_len    (o_aw_len),
      .o_aw_id     (o_aw_id),
      .o_w_valid   (o_w_valid),
      .i_w_ready   (i_w_ready),
      .o_w_data    (o_w_data),
      .o_w_strb    (o_w_strb),
      .o_w_last    (o_w_last),
      .i_b_valid   (i_b_valid),
      .i_b_resp    (i_b_resp),
      .o_end_valid (end_valid),
      .o_end_slot  (end_slot),
      .o_end_error (end_error),
      .o_err_valid (write_err_valid),
      .o_err_slot  (write_err_slot),
      .o_bus_busy  (bus_busy_writer),
      .o_busy      (busy_writer)
  );

  // slots held anywhere in the unit, until their done is out
  always_comb begin
    o_busy = busy_reader | busy_fill | busy_turbo | busy_select | busy_writer;
    if (next_valid_r) o_busy[next_r.slot] = 1'b1;
    if (end_valid) o_busy[end_slot] = 1'b1;
    for (int n = 0; n < N_FENCES; n++) begin
      if (FENCE_PTR_W'(n - int'(fence_rd_r)) < FENCE_PTR_W'(fence_count_r) ||
          fence_count_r == FENCE_CNT_W'(N_FENCES))
        o_busy[fence_r[n].slot] = 1'b1;
    end
  end

`ifndef SYNTHESIS
  a_fence_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fence_count_r <= FENCE_CNT_W'(N_FENCES - 2));
  a_accept_free_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> !o_busy[i_job.slot]);
  a_done_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_done_valid |-> o_done.status inside {ST_OK, ST_INPUT_ERROR, ST_OUTPUT_ERROR});
`endif

endmodule
