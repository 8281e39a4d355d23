module mh_crc
  import mh_pkg::*;
  import mh_crc_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_bits_valid,
    output logic                          o_bits_ready,
    // the header travels whole, this unit reads its segmentation and output fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  cb_hdr_t                       i_bits_hdr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  dec_bits_t                     i_bits,
    input  cb_result_t                    i_result,
    input  crc_mats_t                     i_mats_a,
    output logic                          o_aw_valid,
    input  logic                          i_aw_ready,
    output logic        [ AXI_ADDR_W-1:0] o_aw_addr,
    output logic        [            7:0] o_aw_len,
    output logic        [   REQ_ID_W-1:0] o_aw_id,
    output logic                          o_w_valid,
    input  logic                          i_w_ready,
    output logic        [ AXI_DATA_W-1:0] o_w_data,
    output logic        [ AXI_STRB_W-1:0] o_w_strb,
    output logic                          o_w_last,
    input  logic                          i_b_valid,
    input  logic        [            1:0] i_b_resp,
    input  logic        [   REQ_ID_W-1:0] i_b_id,
    output logic                          o_res_valid,
    output job_result_t                   o_res,
    output logic                          o_err_valid,
    output logic        [     SLOT_W-1:0] o_err_slot,
    input  logic                          i_kill_valid,
    input  logic        [     SLOT_W-1:0] i_kill_slot,
    input  logic        [N_JOB_SLOTS-1:0] i_killed,
    output logic        [N_JOB_SLOTS-1:0] o_busy
);

  // a half update of the crc engine takes exactly one byte
  localparam int BYTE_W = CRC_HALF;
  localparam int CB_IDX_W = $clog2(C_MAX);
  localparam int LANE_W = $clog2(AXI_STRB_W);
  localparam int BURST_MAX = 16;
  localparam int BURST_W = $clog2(BURST_MAX);
  localparam int PAGE_BEATS = 4096 / AXI_STRB_W;
  localparam int BUF_DEPTH = 2 * BURST_MAX;
  localparam int BUF_PTR_W = $clog2(BUF_DEPTH);
  localparam int BUF_CNT_W = $clog2(BUF_DEPTH + 1);
  localparam int DESC_DEPTH = 4;
  localparam int DESC_PTR_W = $clog2(DESC_DEPTH);
  localparam int OUTSTANDING = 8;
  localparam int OUT_PTR_W = $clog2(OUTSTANDING);
  localparam int TB_BYTE_W = TB_W - 3;
  localparam int BEAT_IDX_W = TB_BYTE_W - LANE_W + 1;
  localparam int CRC_BYTES = CRC_W / BYTE_W;
  localparam logic [1:0] RESP_OKAY = 2'b00;

  // one burst ready to issue, with the job result on the job's last burst
  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [BURST_W-1:0] len;
    logic [SLOT_W-1:0] slot;
    logic job_last;
    logic killed;
    logic tb_crc_ok;
    logic [C_MAX-1:0] cb_crc_ok;
    logic [7:0] max_iterations;
    logic all_zero;
  } desc_t;

  typedef struct packed {
    logic [BURST_W-1:0] len;
    logic drop;
  } wjob_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
  } beat_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic last;
  } wbeat_t;

  // output write errors
  logic [N_JOB_SLOTS-1:0] failed_r;
  logic                   fail_now;
  logic [     SLOT_W-1:0] fail_slot;

  // A slot is killed from its kill until mh_ctl admits a new job into it. A slot whose write was
  // answered with an error is treated as killed from the next cycle until its kill arrives.
  function automatic logic slot_killed(input logic [SLOT_W-1:0] slot);
    return i_killed[slot] || (i_kill_valid && (slot == i_kill_slot)) || failed_r[slot];
  endfunction

  // input stage
  logic              job_active_r;
  logic [SLOT_W-1:0] job_slot_r;
  logic              dropping;
  logic              in_job_r;
  logic              kill_in;
  logic [   K_W-1:0] cb_beat;
  logic [SLOT_W-1:0] in_slot_r;
  logic              accept;
  logic [   K_W-1:0] cb_beat_r;
  logic              room;

  // Every beat of a killed slot is taken and dropped, whether it arrives before or after the
  // kill, so a block that an upstream unit lets through late never opens a job here.
  assign dropping = slot_killed(i_bits_hdr.slot);
  assign o_bits_ready = dropping || room;
  assign accept = i_bits_valid && room && !dropping;

  // a kill restarts the block count at once, even when the next job's beat is taken in that cycle
  assign kill_in = in_job_r && slot_killed(in_slot_r);
  assign cb_beat = kill_in ? '0 : cb_beat_r;

  // bytes of the beat that belong to the transport block stream
  logic [1:0]             keep;
  logic [1:0][BYTE_W-1:0] stream_byte;

  always_comb begin
    logic [K_W-1:0] lead;
    logic [K_W-1:0] end_byte;
    lead = (i_bits_hdr.cb == '0) ? (i_bits_hdr.filler >> 3) : '0;
    end_byte = (i_bits_hdr.k >> 3) - ((i_bits_hdr.c > C_W'(1)) ? K_W'(CRC_BYTES) : '0);
    for (int n = 0; n < 2; n++) begin
      logic [K_W-1:0] index;
      index = {cb_beat[K_W-2:0], 1'b0} + K_W'(n);
      keep[n] = (index >= lead) && (index < end_byte);
      stream_byte[n] = i_bits.bits[n*BYTE_W+:BYTE_W];
    end
  end

  // stage a
  logic                                    a_valid_r;
  logic       [           1:0]             a_keep_r;
  logic       [           1:0][BYTE_W-1:0] a_byte_r;
  logic                                    a_job_first_r;
  logic                                    a_cb_last_r;
  logic                                    a_final_r;
  logic       [    SLOT_W-1:0]             a_slot_r;
  logic       [  CB_IDX_W-1:0]             a_cb_r;
  logic       [ TB_BYTE_W-1:0]             a_tb_bytes_r;
  logic       [AXI_ADDR_W-1:0]             a_out_addr_r;
  cb_result_t                              a_result_r;
  logic                                    a_kill;

  assign a_kill = a_valid_r && slot_killed(a_slot_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_valid_r <= 1'b0;
      cb_beat_r <= '0;
      in_job_r  <= 1'b0;
    end else begin
      a_valid_r <= accept;
      if (accept) cb_beat_r <= i_bits.last ? '0 : cb_beat + 1'b1;
      if (accept) begin
        in_slot_r <= i_bits_hdr.slot;
        in_job_r  <= !(i_bits.last && i_bits_hdr.last_cb);
      end
      if (kill_in && !accept) begin
        in_job_r  <= 1'b0;
        cb_beat_r <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      a_keep_r <= keep;
      a_byte_r <= stream_byte;
      a_job_first_r <= (i_bits_hdr.cb == '0) && (cb_beat == '0);
      a_cb_last_r <= i_bits.last;
      a_final_r <= i_bits.last && i_bits_hdr.last_cb;
      a_slot_r <= i_bits_hdr.slot;
      a_cb_r <= i_bits_hdr.cb[CB_IDX_W-1:0];
      a_tb_bytes_r <= i_bits_hdr.tb_size[TB_W-1:3];
      a_out_addr_r <= i_bits_hdr.out_addr;
      a_result_r <= i_result;
    end
  end

  // stage b, tb crc and packing
  logic                   b_valid;
  logic  [ TB_BYTE_W-1:0] tb_index_r;
  logic  [ TB_BYTE_W-1:0] tb_bytes;
  logic  [BEAT_IDX_W-1:0] beat_index_r;
  logic  [AXI_ADDR_W-1:0] out_addr_r;
  beat_t                  beat_r;
  logic  [     C_MAX-1:0] cb_ok_r;
  logic  [           7:0] max_iter_r;
  logic                   all_zero_r;
  logic                   crc_clear;
  logic                   crc_valid;
  logic                   crc_half;
  logic  [  CRC_STEP-1:0] crc_data;
  logic                   crc_zero;
  logic  [     CRC_W-1:0] crc_value;
  logic                   job_kill;

  // A beat that opens no job continues only the job open here in its own slot. Beats of a job
  // whose first block never arrived are dropped, because the packing state still belongs to an
  // earlier job, killed or done, and its output address would be reused.
  assign b_valid = a_valid_r && !a_kill &&
      (a_job_first_r || (job_active_r && (job_slot_r == a_slot_r)));
  assign job_kill = job_active_r && slot_killed(job_slot_r);
  assign tb_bytes = a_tb_bytes_r;

  // kept bytes in stream order, one kept byte uses the half update
  always_comb begin
    crc_valid = b_valid && (a_keep_r != '0);
    crc_half  = (a_keep_r != 2'b11);
    crc_data  = {a_byte_r[1], a_byte_r[0]};
    if (a_keep_r == 2'b10) crc_data = {a_byte_r[0], a_byte_r[1]};
  end

  assign crc_clear = b_valid && a_job_first_r;

  mh_crc_engine u_tb_crc (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_mats (i_mats_a),
      .i_clear(crc_clear),
      .i_valid(crc_valid),
      .i_half (crc_half),
      .i_data (crc_data),
      .o_crc  (crc_value),
      .o_zero (crc_zero)
  );

  // transport block bytes into beats, msb first within a byte
  function automatic logic [BYTE_W-1:0] msb_first(input logic [BYTE_W-1:0] value);
    logic [BYTE_W-1:0] result;
    for (int i = 0; i < BYTE_W; i++) result[BYTE_W-1-i] = value[i];
    return result;
  endfunction

  logic                  beat_write;
  beat_t                 beat_out;
  beat_t                 beat_nxt;
  logic  [TB_BYTE_W-1:0] tb_index_nxt;
  logic                  tb_done;
  logic                  pack_write;
  beat_t                 pack_beat;
  logic                  pack_done;
  logic                  tail_write;
  beat_t                 tail_beat;
  logic                  tail_valid_r;
  beat_t                 tail_beat_r;

  always_comb begin
    logic [TB_BYTE_W-1:0] index;
    beat_nxt = (b_valid && a_job_first_r) ? '0 : beat_r;
    index = (b_valid && a_job_first_r) ? '0 : tb_index_r;
    pack_write = 1'b0;
    pack_beat = '0;
    pack_done = 1'b0;
    tail_write = 1'b0;
    tail_beat = '0;
    for (int n = 0; n < 2; n++) begin
      if (b_valid && a_keep_r[n]) begin
        if (index < tb_bytes) begin
          beat_nxt.data[index[LANE_W-1:0]*BYTE_W+:BYTE_W] = msb_first(a_byte_r[n]);
          beat_nxt.strb[index[LANE_W-1:0]] = 1'b1;
          if (index[LANE_W-1:0] == '1 || index == tb_bytes - 1'b1) begin
            if (pack_write) begin
              tail_write = 1'b1;
              tail_beat  = beat_nxt;
            end else begin
              pack_write = 1'b1;
              pack_beat  = beat_nxt;
              pack_done  = (index == tb_bytes - 1'b1);
            end
            beat_nxt = '0;
          end
        end
        index = index + 1'b1;
      end
    end
    tb_index_nxt = index;
  end

  // a beat pair can fill lane 31 and then hold the last TB byte alone, which makes two beats;
  // the second one is written a cycle later, when only TB CRC bytes of the job can follow
  assign beat_write = pack_write || (tail_valid_r && !job_kill);
  assign beat_out = tail_valid_r ? tail_beat_r : pack_beat;
  assign tb_done = tail_valid_r || pack_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) tail_valid_r <= 1'b0;
    else tail_valid_r <= tail_write && !job_kill;
  end

  always_ff @(posedge i_clk) begin
    if (tail_write) tail_beat_r <= tail_beat;
  end

  // bursts of up to 16 beats that stay within a 4 KB page
  logic  [AXI_ADDR_W-1:0] beat_addr;
  logic  [AXI_ADDR_W-1:0] burst_addr_r;
  logic  [     BURST_W:0] burst_beats_r;
  logic                   burst_close;
  logic                   held_r;
  desc_t                  held_desc_r;
  logic                   final_r;
  logic                   desc_push;
  desc_t                  desc_in;
  logic  [BEAT_IDX_W-1:0] beat_index;

  assign beat_index = (b_valid && a_job_first_r) ? '0 : beat_index_r;
  assign beat_addr = ((b_valid && a_job_first_r) ? a_out_addr_r : out_addr_r) +
      AXI_ADDR_W'({beat_index, {LANE_W{1'b0}}});
  assign burst_close = beat_write && (tb_done || burst_beats_r == (BURST_W + 1)'(BURST_MAX - 1) ||
                                      beat_addr[11:LANE_W] == (12 - LANE_W)'(PAGE_BEATS - 1));

  always_comb begin
    desc_push = 1'b0;
    desc_in   = '0;
    if (job_kill && (held_r || burst_beats_r != '0)) begin
      // beats already buffered for the killed job are dropped by the writer
      desc_push = 1'b1;
      desc_in = held_r ? held_desc_r : '{
          addr: burst_addr_r,
          len: BURST_W'(burst_beats_r - 1'b1),
          slot: job_slot_r,
          job_last: 1'b0,
          killed: 1'b1,
          default: '0
      };
      desc_in.killed = 1'b1;
    end else if (final_r && held_r) begin
      desc_push = 1'b1;
      desc_in = held_desc_r;
      desc_in.tb_crc_ok = crc_zero;
      desc_in.cb_crc_ok = cb_ok_r;
      desc_in.max_iterations = max_iter_r;
      desc_in.all_zero = all_zero_r;
    end else if (burst_close && !tb_done) begin
      desc_push = 1'b1;
      desc_in = '{
          addr: (burst_beats_r == '0) ? beat_addr : burst_addr_r,
          len: BURST_W'(burst_beats_r),
          slot: a_slot_r,
          job_last: 1'b0,
          killed: 1'b0,
          default: '0
      };
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_active_r <= 1'b0;
      held_r <= 1'b0;
      final_r <= 1'b0;
      burst_beats_r <= '0;
    end else begin
      // A kill in the last cycle of a job can meet the first beat of the next job in stage b.
      // Only the killed job's state is cleared, because the other beat has already passed a_kill.
      final_r <= b_valid && a_final_r;
      if (b_valid && a_job_first_r) job_active_r <= 1'b1;
      else if (final_r || job_kill) job_active_r <= 1'b0;
      if (beat_write) begin
        if (burst_close) burst_beats_r <= '0;
        else burst_beats_r <= burst_beats_r + 1'b1;
      end else if (job_kill) begin
        burst_beats_r <= '0;
      end
      if (burst_close && tb_done) held_r <= 1'b1;
      else if (final_r || job_kill) held_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_valid) begin
      beat_r <= beat_nxt;
      tb_index_r <= tb_index_nxt;
      if (a_job_first_r) begin
        job_slot_r   <= a_slot_r;
        out_addr_r   <= a_out_addr_r;
        beat_index_r <= '0;
      end
      if (a_cb_last_r) begin
        cb_ok_r[a_cb_r] <= a_result_r.crc_ok;
        if (8'(a_result_r.iterations) > max_iter_r || a_job_first_r) begin
          max_iter_r <= 8'(a_result_r.iterations);
        end
        all_zero_r <= (all_zero_r && !a_job_first_r) || a_result_r.all_zero;
      end
      if (a_job_first_r) begin
        cb_ok_r <= '0;
        if (a_cb_last_r) cb_ok_r[a_cb_r] <= a_result_r.crc_ok;
        if (!a_cb_last_r) begin
          max_iter_r <= '0;
          all_zero_r <= 1'b0;
        end
      end
    end
    if (beat_write) beat_index_r <= beat_index + 1'b1;
    if (beat_write && burst_beats_r == '0) burst_addr_r <= beat_addr;
    if (burst_close && tb_done) begin
      held_desc_r <= '{
          addr: (burst_beats_r == '0) ? beat_addr : burst_addr_r,
          len: BURST_W'(burst_beats_r),
          slot: a_slot_r,
          job_last: 1'b1,
          killed: 1'b0,
          default: '0
      };
    end
  end

  // beat buffer
  logic  [BUF_PTR_W-1:0] wr_ptr_r;
  logic  [BUF_PTR_W-1:0] rd_ptr_r;
  logic  [BUF_CNT_W-1:0] buf_count_r;
  logic                  buf_read;
  logic  [BUF_CNT_W-1:0] buf_release;
  beat_t                 buf_rdata;

  mh_ram_1r1w #(
      .WIDTH($bits(beat_t)),
      .DEPTH(BUF_DEPTH)
  ) u_buf (
      .i_clk  (i_clk),
      .i_we   (beat_write),
      .i_waddr(wr_ptr_r),
      .i_wdata(beat_out),
      .i_re   (buf_read),
      .i_raddr(rd_ptr_r),
      .o_rdata(buf_rdata)
  );

  // burst descriptors, marked when their job is killed
  desc_t [DESC_DEPTH-1:0] desc_r;
  logic  [DESC_DEPTH-1:0] desc_valid_r;
  logic  [DESC_PTR_W-1:0] desc_head_r;
  logic  [DESC_PTR_W-1:0] desc_tail_r;
  logic                   desc_pop;
  logic  [  DESC_PTR_W:0] desc_count;
  desc_t                  desc_head;

  assign desc_head = desc_r[desc_head_r];
  always_comb begin
    desc_count = '0;
    for (int n = 0; n < DESC_DEPTH; n++)
    desc_count = desc_count + (DESC_PTR_W + 1)'(desc_valid_r[n]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      desc_valid_r <= '0;
      desc_head_r  <= '0;
      desc_tail_r  <= '0;
    end else begin
      if (desc_push) begin
        desc_r[desc_tail_r] <= desc_in;
        desc_valid_r[desc_tail_r] <= 1'b1;
        desc_tail_r <= desc_tail_r + 1'b1;
      end
      if (desc_pop) begin
        desc_valid_r[desc_head_r] <= 1'b0;
        desc_head_r <= desc_head_r + 1'b1;
      end
      if (i_kill_valid) begin
        for (int n = 0; n < DESC_DEPTH; n++) begin
          if (desc_valid_r[n] && desc_r[n].slot == i_kill_slot) desc_r[n].killed <= 1'b1;
        end
      end
    end
  end

  // input flow control leaves room for the beats in flight
  assign room = (32'(buf_count_r) < BUF_DEPTH - 3) && (32'(desc_count) < DESC_DEPTH - 1);

  // write address issue, a killed burst is only dropped from the buffer
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic job_last;
    logic killed;
    logic tb_crc_ok;
    logic [C_MAX-1:0] cb_crc_ok;
    logic [7:0] max_iterations;
    logic all_zero;
  } track_t;

  logic                     aw_valid_r;
  logic                     wq_ready;
  logic                     wq_valid;
  wjob_t                    wq_head;
  logic                     wq_pop;
  track_t [OUTSTANDING-1:0] track_r;
  logic   [OUTSTANDING-1:0] track_valid_r;
  logic   [  OUT_PTR_W-1:0] track_head_r;
  logic   [  OUT_PTR_W-1:0] track_tail_r;
  logic                     track_room;
  logic                     aw_load;
  wjob_t                    wq_in;
  logic   [   DESC_PTR_W:0] wq_count;
  logic                     desc_drop;

  // no burst is issued for a slot from the cycle of its error response on
  assign desc_drop = desc_head.killed || slot_killed(desc_head.slot) ||
      (fail_now && (desc_head.slot == fail_slot));
  assign wq_in = '{len: desc_head.len, drop: desc_drop};

  assign track_room = !track_valid_r[track_tail_r];
  assign aw_load = desc_valid_r[desc_head_r] && wq_ready && (!aw_valid_r || i_aw_ready) &&
      (desc_drop || track_room);
  assign desc_pop = aw_load;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_valid_r <= 1'b0;
    end else begin
      if (aw_load && !desc_drop) aw_valid_r <= 1'b1;
      else if (i_aw_ready) aw_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_load && !desc_drop) begin
      o_aw_addr <= desc_head.addr;
      o_aw_len  <= 8'(desc_head.len);
    end
  end

  assign o_aw_valid = aw_valid_r;
  assign o_aw_id = '0;

  mh_fifo #(
      .WIDTH($bits(wjob_t)),
      .DEPTH(DESC_DEPTH)
  ) u_wq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(aw_load),
      .o_ready(wq_ready),
      .i_data (wq_in),
      .o_valid(wq_valid),
      .i_ready(wq_pop),
      .o_data (wq_head),
      .o_count(wq_count)
  );

  // write data from the beat buffer through a two-entry output queue
  localparam int WOUT_DEPTH = 2;

  logic   [BURST_W-1:0] w_beat_r;
  logic                 read_pending_r;
  logic                 read_last_r;
  logic   [        1:0] wout_count;
  logic                 wout_ready;
  wbeat_t               wout;
  wbeat_t               wout_in;

  assign wout_in = '{data: buf_rdata.data, strb: buf_rdata.strb, last: read_last_r};

  assign buf_read = wq_valid && !wq_head.drop &&
      (32'(wout_count) + 32'(read_pending_r) < WOUT_DEPTH);
  assign wq_pop = wq_valid && (wq_head.drop || (buf_read && w_beat_r == wq_head.len));
  assign buf_release = !wq_valid ? '0 : wq_head.drop ? BUF_CNT_W'(wq_head.len) + 1'b1 :
      BUF_CNT_W'(buf_read);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_beat_r <= '0;
      read_pending_r <= 1'b0;
      rd_ptr_r <= '0;
      wr_ptr_r <= '0;
      buf_count_r <= '0;
    end else begin
      read_pending_r <= buf_read;
      read_last_r <= buf_read && (w_beat_r == wq_head.len);
      if (buf_read) w_beat_r <= (w_beat_r == wq_head.len) ? '0 : w_beat_r + 1'b1;
      rd_ptr_r <= rd_ptr_r + BUF_PTR_W'(buf_release);
      if (beat_write) wr_ptr_r <= wr_ptr_r + 1'b1;
      buf_count_r <= buf_count_r + BUF_CNT_W'(beat_write) - buf_release;
    end
  end

  mh_fifo #(
      .WIDTH($bits(wbeat_t)),
      .DEPTH(WOUT_DEPTH)
  ) u_wout (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(read_pending_r),
      .o_ready(wout_ready),
      .i_data (wout_in),
      .o_valid(o_w_valid),
      .i_ready(i_w_ready),
      .o_data (wout),
      .o_count(wout_count)
  );

  assign o_w_data = wout.data;
  assign o_w_strb = wout.strb;
  assign o_w_last = wout.last;

  // write responses in issue order, the job result follows its last response
  track_t track_head;

  assign track_head = track_r[track_head_r];

  // the first error response of a live job raises its kill request
  assign fail_slot = track_head.slot;
  assign fail_now = i_b_valid && (i_b_resp != RESP_OKAY) && !track_head.killed &&
      !slot_killed(fail_slot);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      failed_r <= '0;
      o_err_valid <= 1'b0;
      o_err_slot <= '0;
    end else begin
      for (int s = 0; s < N_JOB_SLOTS; s++) begin
        if (i_killed[s] || (i_kill_valid && (i_kill_slot == SLOT_W'(s)))) failed_r[s] <= 1'b0;
      end
      if (fail_now) failed_r[fail_slot] <= 1'b1;
      o_err_valid <= fail_now;
      if (fail_now) o_err_slot <= fail_slot;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_valid_r <= '0;
      track_head_r <= '0;
      track_tail_r <= '0;
      o_res_valid <= 1'b0;
    end else begin
      o_res_valid <= 1'b0;
      if (aw_load && !desc_drop) begin
        track_r[track_tail_r] <= '{
            slot: desc_head.slot,
            job_last: desc_head.job_last,
            killed: 1'b0,
            tb_crc_ok: desc_head.tb_crc_ok,
            cb_crc_ok: desc_head.cb_crc_ok,
            max_iterations: desc_head.max_iterations,
            all_zero: desc_head.all_zero
        };
        track_valid_r[track_tail_r] <= 1'b1;
        track_tail_r <= track_tail_r + 1'b1;
      end
      if (i_b_valid) begin
        track_valid_r[track_head_r] <= 1'b0;
        track_head_r <= track_head_r + 1'b1;
        if (track_head.job_last) begin
          o_res_valid <= !track_head.killed && !slot_killed(track_head.slot) && !fail_now;
        end
      end
      if (i_kill_valid) begin
        for (int n = 0; n < OUTSTANDING; n++) begin
          if (track_valid_r[n] && track_r[n].slot == i_kill_slot) track_r[n].killed <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_b_valid && track_head.job_last) begin
      o_res <= '{
          slot: track_head.slot,
          tb_crc_ok: track_head.tb_crc_ok,
          cb_crc_ok: track_head.cb_crc_ok,
          max_iterations: track_head.max_iterations,
          all_zero: track_head.all_zero
      };
    end
  end

  // slots held
  always_comb begin
    o_busy = failed_r;
    if (job_active_r) o_busy[job_slot_r] = 1'b1;
    if (a_valid_r) o_busy[a_slot_r] = 1'b1;
    for (int n = 0; n < DESC_DEPTH; n++) if (desc_valid_r[n]) o_busy[desc_r[n].slot] = 1'b1;
    for (int n = 0; n < OUTSTANDING; n++) if (track_valid_r[n]) o_busy[track_r[n].slot] = 1'b1;
  end

`ifndef SYNTHESIS
  a_bits_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_kill_valid)
      i_bits_valid && !o_bits_ready |=> i_bits_valid && $stable(
      i_bits
  ));
  a_aw_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_aw_valid && !i_aw_ready |=> o_aw_valid && $stable(
      o_aw_addr
  ) && $stable(
      o_aw_len
  ));
  a_aw_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_aw_valid |-> (32'(o_aw_addr[11:0]) + 32 * (32'(o_aw_len) + 1)) <= 4096);
  a_aw_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_aw_valid |-> o_aw_addr[LANE_W-1:0] == '0);
  a_buf_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(buf_count_r) <= BUF_DEPTH);
  a_buf_whole_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      aw_load |-> 32'(buf_count_r) >= 32'(desc_head.len) + 1);
  a_desc_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) desc_push |-> !desc_valid_r[desc_tail_r]);
  a_wout_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_pending_r |-> wout_ready);
  a_tail_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tail_valid_r |-> !pack_write);
  a_tail_not_final :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tail_valid_r |-> !final_r);
  a_crc_zero_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) crc_zero == (crc_value == '0));
  a_wq_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(wq_count) <= DESC_DEPTH);
  a_b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_b_valid |-> track_valid_r[track_head_r] && i_b_id == '0);

  // killed slots
  logic [N_JOB_SLOTS-1:0] sva_killed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) sva_killed_r <= '0;
    else sva_killed_r <= i_killed;
  end

  a_killed_beat_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_bits_valid && i_killed[i_bits_hdr.slot] |-> o_bits_ready && !accept);
  a_killed_not_staged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) a_valid_r |-> !sva_killed_r[a_slot_r]);
  a_killed_job_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      job_active_r |-> !sva_killed_r[job_slot_r]);
  a_killed_no_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      aw_load && !desc_drop |-> !i_killed[desc_head.slot]);
  a_killed_no_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_res_valid |-> !sva_killed_r[o_res.slot]);

  for (genvar s = 0; s < N_JOB_SLOTS; s++) begin : g_killed_busy
    a_killed_stays_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(o_busy[s]) |-> !sva_killed_r[s]);
  end

  // output write errors, per slot until a new job is admitted into it
  logic [N_JOB_SLOTS-1:0] sva_failed_r;
  logic [N_JOB_SLOTS-1:0] sva_requested_r;
  logic                   sva_error_resp;

  assign sva_error_resp = i_b_valid && (i_b_resp != RESP_OKAY);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_failed_r <= '0;
      sva_requested_r <= '0;
    end else begin
      for (int s = 0; s < N_JOB_SLOTS; s++) begin
        if (sva_killed_r[s] && !i_killed[s]) begin
          sva_failed_r[s] <= 1'b0;
          sva_requested_r[s] <= 1'b0;
        end
      end
      if (sva_error_resp) sva_failed_r[track_head.slot] <= 1'b1;
      if (o_err_valid) sva_requested_r[o_err_slot] <= 1'b1;
    end
  end

  a_err_request_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_err_valid |-> sva_failed_r[o_err_slot] && !sva_requested_r[o_err_slot]
      && !sva_killed_r[o_err_slot]);
  a_err_no_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      aw_load && !desc_drop |-> !sva_failed_r[desc_head.slot]
      && !(sva_error_resp && (track_head.slot == desc_head.slot)));
  a_err_no_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_res_valid |-> !sva_failed_r[o_res.slot]);

  for (genvar s = 0; s < N_JOB_SLOTS; s++) begin : g_err_busy
    a_err_busy_until_kill :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        sva_requested_r[s] && !i_killed[s] && !sva_killed_r[s] |-> o_busy[s]);
  end

  // output window of the job last seen in each slot, from its block headers
  logic [N_JOB_SLOTS-1:0][AXI_ADDR_W-1:0] sva_out_addr_r;
  logic [N_JOB_SLOTS-1:0][ TB_BYTE_W-1:0] sva_out_bytes_r;

  always_ff @(posedge i_clk) begin
    if (accept) begin
      sva_out_addr_r[i_bits_hdr.slot]  <= i_bits_hdr.out_addr;
      sva_out_bytes_r[i_bits_hdr.slot] <= i_bits_hdr.tb_size[TB_W-1:3];
    end
  end

  // every beat and every burst lies inside the output of its own job
  a_beat_in_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pack_write |-> (beat_addr >= a_out_addr_r) &&
      (64'(beat_addr - a_out_addr_r) < 64'(tb_bytes)));
  a_burst_in_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      aw_load && !desc_drop |-> (desc_head.addr >= sva_out_addr_r[desc_head.slot]) &&
      (64'(desc_head.addr - sva_out_addr_r[desc_head.slot]) + AXI_STRB_W * 64'(desc_head.len) <
       64'(sva_out_bytes_r[desc_head.slot])));
`endif

endmodule
