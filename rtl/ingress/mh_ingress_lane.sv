module mh_ingress_lane
  import mh_pkg::*;
  import mh_ingress_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  car_cfg_t                    i_cfg,
    input  logic                        i_valid,
    input  sample_t                     i_data,
    input  logic      [    TUSER_W-1:0] i_user,
    input  logic                        i_rd_en,
    input  logic      [WORD_ADDR_W-1:0] i_rd_addr,
    output logic      [ 4*SAMPLE_W-1:0] o_rd_data,
    output logic                        o_sym_valid,
    output ring_sym_t                   o_sym,
    input  logic                        i_sym_pop,
    output logic                        o_sym_done,
    output logic                        o_overrun,
    output logic                        o_underrun,
    output logic                        o_bad_valid,
    output logic      [       SF_W-1:0] o_bad_subframe,
    input  logic                        i_bad_ready,
    output logic      [       SF_W-1:0] o_subframe,
    output logic                        o_subframe_valid
);

  localparam logic [COUNT_W-1:0] COUNT_LAST = COUNT_W'(SF_SAMPLES - 1);
  localparam logic [COUNT_W-1:0] COUNT_SAT = COUNT_W'(SF_SAMPLES);
  localparam logic [DATA_OFFSET_W-1:0] DATA_LAST = DATA_OFFSET_W'(FFT_SIZE - 1);
  localparam logic [PTR_W-1:0] RING_FULL = PTR_W'(RING_SAMPLES);
  localparam int WORD_W = 4 * SAMPLE_W;

  logic enable;

  // input register
  logic in_valid_r;
  sample_t in_data_r;
  logic in_marker_r;
  logic [SF_W-1:0] in_number_r;

  // marker timing
  logic [PHASE_W-1:0] phase_r;
  logic marker_seen_r;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] start_r;
  logic predict_r;
  logic [CP_W-1:0] cp_long_r;
  logic [CP_W-1:0] cp_short_r;
  logic [SF_W-1:0] car_sf_r;
  logic car_sf_valid_r;

  // window
  logic win_active_r;
  logic [SYM_W-1:0] win_sym_r;
  logic [CP_W-1:0] win_cp_left_r;
  logic [DATA_OFFSET_W-1:0] win_data_r;
  logic [SF_W-1:0] win_sf_r;
  logic win_bad_r;
  logic win_predicted_r;
  logic [CP_W-1:0] win_cp_long_r;
  logic [CP_W-1:0] win_cp_short_r;

  // ring
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] sym_start_r;
  logic [PTR_W-1:0] rd_ptr_r;
  sample_t pair_r;
  logic sym_drop_r;
  logic [PHASE_W-1:0] sym_phase_r;
  logic [PHASE_W-1:0] sym_freq_r;
  logic wr_pend_r;
  logic [WORD_ADDR_W-1:0] wr_addr_r;
  logic [WORD_W-1:0] wr_data_r;

  // symbol queue
  ring_sym_t queue_r[2];
  logic queue_head_r;
  logic [1:0] queue_count_r;

  // errors
  logic [15:0] gap_count_r;
  logic gap_hit_r;
  logic bad_pend_r;
  logic [SF_W-1:0] bad_sf_r;
  logic overrun_r;
  logic underrun_r;
  logic sym_done_r;

  // sample decode
  logic valid;
  logic marker;
  logic seen;
  logic [COUNT_W-1:0] count;
  logic [COUNT_W-1:0] start_point;
  logic predict;
  logic [CP_W-1:0] cp_long;
  logic [CP_W-1:0] cp_short;
  logic [SF_W-1:0] car_sf;
  logic [DATA_OFFSET_W-1:0] since_enable_r;
  logic [DATA_OFFSET_W-1:0] late_gap;
  logic late_start;
  logic timed_start;
  logic start_now;
  logic truncate;

  logic active;
  logic [SYM_W-1:0] cur_sym;
  logic [CP_W-1:0] cur_cp_left;
  logic [DATA_OFFSET_W-1:0] cur_data;
  logic [CP_W-1:0] cur_cp_long;
  logic [CP_W-1:0] cur_cp_short;
  logic [SF_W-1:0] cur_sf;
  logic cur_bad;
  logic in_cp;
  logic in_data;
  logic sym_end;
  logic win_end;
  logic [SYM_W-1:0] next_sym;

  logic early_marker;
  logic long_subframe;
  logic gap_error;
  logic ring_full;
  logic ring_error;
  logic timing_error;
  logic old_window_bad;
  logic new_window_bad;
  logic [SF_W-1:0] old_sf;
  logic write_sample;
  logic word_ready;
  logic commit;
  logic rollback;
  logic ram_write;
  ring_sym_t entry;

  assign enable = i_cfg.enable;

  // input register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) in_valid_r <= 1'b0;
    else in_valid_r <= i_valid && enable;
  end

  always_ff @(posedge i_clk) begin
    in_data_r   <= i_data;
    in_marker_r <= i_user[0];
    in_number_r <= i_user[TUSER_W-1:1];
  end

  // marker and window start
  assign valid = in_valid_r && enable;
  assign marker = valid && in_marker_r;
  assign seen = marker_seen_r || marker;
  assign count = marker ? '0 : (count_r == COUNT_SAT) ? COUNT_SAT : count_r + 1'b1;
  assign predict = marker ? i_cfg.timing_offset < 0 : predict_r;
  assign cp_long = marker ? i_cfg.cp_long : cp_long_r;
  assign cp_short = marker ? i_cfg.cp_short : cp_short_r;
  assign car_sf = marker ? in_number_r : car_sf_r;

  // negative offsets start the window before the marker that names it
  always_comb begin
    start_point = start_r;
    if (marker) begin
      if (i_cfg.timing_offset < 0) start_point = COUNT_W'(SF_SAMPLES + 32'(i_cfg.timing_offset));
      else start_point = COUNT_W'(i_cfg.timing_offset);
    end
  end

  assign timed_start = valid && seen && count == start_point && count != COUNT_SAT;

  // a negative offset window that was not predicted from the previous marker
  // starts at its own marker, provided it began after the enable and the
  // samples already passed are all cyclic prefix
  assign late_gap = DATA_OFFSET_W'(-i_cfg.timing_offset);
  assign late_start = marker && i_cfg.timing_offset < 0 && !(win_active_r && win_predicted_r) &&
      since_enable_r >= late_gap && DATA_OFFSET_W'(i_cfg.cp_long) >= late_gap;

  assign start_now = timed_start || late_start;
  assign truncate = start_now && win_active_r;

  // position of this sample in its window
  always_comb begin
    active = win_active_r;
    cur_sym = win_sym_r;
    cur_cp_left = win_cp_left_r;
    cur_data = win_data_r;
    cur_cp_long = win_cp_long_r;
    cur_cp_short = win_cp_short_r;
    old_sf = (marker && win_predicted_r) ? in_number_r : win_sf_r;
    cur_sf = old_sf;
    if (start_now) begin
      active = 1'b1;
      cur_sym = '0;
      cur_cp_left = late_start ? cp_long - CP_W'(late_gap) : cp_long;
      cur_data = '0;
      cur_cp_long = cp_long;
      cur_cp_short = cp_short;
      cur_sf = (predict && !late_start) ? car_sf + 1'b1 : car_sf;
    end
  end

  assign in_cp = valid && active && cur_cp_left != '0;
  assign in_data = valid && active && cur_cp_left == '0;
  assign sym_end = in_data && cur_data == DATA_LAST;
  assign win_end = sym_end && cur_sym == SYM_W'(LAST_SYMBOL);
  assign next_sym = cur_sym + 1'b1;

  // errors
  assign early_marker = marker && marker_seen_r && count_r < COUNT_LAST;
  assign long_subframe = valid && !marker && marker_seen_r && count_r == COUNT_LAST;
  assign gap_error = enable && !in_valid_r && !gap_hit_r && gap_count_r == i_cfg.underrun_gap;
  assign ring_full = (wr_ptr_r - rd_ptr_r) == RING_FULL;
  assign ring_error = in_data && !sym_drop_r && ring_full && !truncate;
  assign timing_error = early_marker || long_subframe || gap_error;

  // the window in progress takes a timing error, the sample's own window a ring error
  assign old_window_bad = win_active_r && (truncate || timing_error || (ring_error && !start_now));
  assign new_window_bad = start_now && (ring_error || (timing_error && !win_active_r));
  assign cur_bad = start_now ? new_window_bad : (win_bad_r || old_window_bad);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !enable) begin
      phase_r <= '0;
      marker_seen_r <= 1'b0;
      count_r <= '0;
      start_r <= '0;
      predict_r <= 1'b0;
      cp_long_r <= '0;
      cp_short_r <= '0;
    end else if (valid) begin
      phase_r <= phase_r + i_cfg.nco_freq;
      marker_seen_r <= seen;
      count_r <= count;
      start_r <= start_point;
      predict_r <= predict;
      cp_long_r <= cp_long;
      cp_short_r <= cp_short;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !enable) since_enable_r <= '0;
    else if (valid && since_enable_r != '1) since_enable_r <= since_enable_r + 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      car_sf_r <= '0;
      car_sf_valid_r <= 1'b0;
    end else if (marker) begin
      car_sf_r <= in_number_r;
      car_sf_valid_r <= 1'b1;
    end
  end

  // window state after this sample
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !enable) begin
      win_active_r <= 1'b0;
      win_sym_r <= '0;
      win_cp_left_r <= '0;
      win_data_r <= '0;
      win_sf_r <= '0;
      win_bad_r <= 1'b0;
      win_predicted_r <= 1'b0;
      win_cp_long_r <= '0;
      win_cp_short_r <= '0;
    end else begin
      win_bad_r <= cur_bad;
      if (start_now) begin
        win_predicted_r <= predict && !late_start;
        win_cp_long_r   <= cp_long;
        win_cp_short_r  <= cp_short;
      end else if (marker) begin
        win_predicted_r <= 1'b0;
      end
      win_sf_r <= cur_sf;
      if (valid) begin
        win_active_r <= active && !win_end;
        win_sym_r <= cur_sym;
        win_cp_left_r <= cur_cp_left;
        win_data_r <= cur_data;
        if (in_cp) win_cp_left_r <= cur_cp_left - 1'b1;
        if (in_data) win_data_r <= cur_data + 1'b1;
        if (sym_end) begin
          win_sym_r <= next_sym;
          win_data_r <= '0;
          win_cp_left_r <= (next_sym == SYM_W'(N_SYMBOLS / 2)) ? cur_cp_long : cur_cp_short;
        end
      end
    end
  end

  // ring write, two samples per word
  assign write_sample = in_data && !sym_drop_r && !ring_full;
  assign word_ready = write_sample && wr_ptr_r[0];
  assign commit = sym_end && !sym_drop_r && !ring_error;
  assign rollback = truncate || (sym_end && !commit) || !enable;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      sym_start_r <= '0;
      sym_drop_r <= 1'b0;
    end else if (rollback) begin
      wr_ptr_r   <= sym_start_r;
      sym_drop_r <= 1'b0;
    end else begin
      if (write_sample) wr_ptr_r <= wr_ptr_r + 1'b1;
      if (ring_error) sym_drop_r <= 1'b1;
      if (commit) sym_start_r <= wr_ptr_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (write_sample && !wr_ptr_r[0]) pair_r <= in_data_r;
    if (in_data && cur_data == '0) begin
      sym_phase_r <= phase_r;
      sym_freq_r  <= i_cfg.nco_freq;
    end
  end

  // reads take the port first, a blocked write waits one cycle
  assign ram_write = wr_pend_r && !i_rd_en;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) wr_pend_r <= 1'b0;
    else if (word_ready) wr_pend_r <= 1'b1;
    else if (ram_write) wr_pend_r <= 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (word_ready) begin
      wr_addr_r <= wr_ptr_r[WORD_ADDR_W:1];
      wr_data_r <= {in_data_r, pair_r};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rd_ptr_r <= '0;
    else if (i_rd_en) rd_ptr_r <= rd_ptr_r + PTR_W'(2);
  end

  mh_ram_sp #(
      .WIDTH(WORD_W),
      .DEPTH(RING_SAMPLES / 2)
  ) u_ring (
      .i_clk  (i_clk),
      .i_en   (i_rd_en || wr_pend_r),
      .i_we   (ram_write),
      .i_addr (i_rd_en ? i_rd_addr : wr_addr_r),
      .i_wdata(wr_data_r),
      .o_rdata(o_rd_data)
  );

  // complete symbols
  always_comb begin
    entry.subframe = cur_sf;
    entry.symbol = cur_sym;
    entry.bad = cur_bad;
    entry.slot = sym_start_r[PTR_W-2];
    entry.phase = sym_phase_r;
    entry.freq = sym_freq_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_head_r  <= 1'b0;
      queue_count_r <= '0;
    end else begin
      if (i_sym_pop) queue_head_r <= !queue_head_r;
      case ({
        commit, i_sym_pop
      })
        2'b10:   queue_count_r <= queue_count_r + 1'b1;
        2'b01:   queue_count_r <= queue_count_r - 1'b1;
        default: ;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (commit) queue_r[queue_head_r^(queue_count_r==2'd1)] <= entry;
  end

  assign o_sym_valid = queue_count_r != '0;
  assign o_sym = queue_r[queue_head_r];

  // underrun gap
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !enable || in_valid_r) begin
      gap_count_r <= '0;
      gap_hit_r   <= 1'b0;
    end else if (gap_error) begin
      gap_hit_r <= 1'b1;
    end else if (!gap_hit_r) begin
      gap_count_r <= gap_count_r + 1'b1;
    end
  end

  // error pulses and bad subframe event
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      overrun_r  <= 1'b0;
      underrun_r <= 1'b0;
      sym_done_r <= 1'b0;
      bad_pend_r <= 1'b0;
      bad_sf_r   <= '0;
    end else begin
      overrun_r  <= long_subframe || ring_error;
      underrun_r <= early_marker || gap_error;
      sym_done_r <= commit;
      if (old_window_bad && !win_bad_r) begin
        bad_pend_r <= 1'b1;
        bad_sf_r   <= old_sf;
      end else if (new_window_bad) begin
        bad_pend_r <= 1'b1;
        bad_sf_r   <= cur_sf;
      end else if (i_bad_ready) begin
        bad_pend_r <= 1'b0;
      end
    end
  end

  assign o_sym_done = sym_done_r;
  assign o_overrun = overrun_r;
  assign o_underrun = underrun_r;
  assign o_bad_valid = bad_pend_r;
  assign o_bad_subframe = bad_sf_r;
  assign o_subframe = car_sf_r;
  assign o_subframe_valid = car_sf_valid_r;

`ifndef SYNTHESIS
  a_queue_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit |-> queue_count_r != 2'd2 || i_sym_pop);
  a_pop_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sym_pop |-> o_sym_valid);
  a_ring_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (wr_ptr_r - rd_ptr_r) <= RING_FULL);
  a_read_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_en |-> i_rd_addr == rd_ptr_r[WORD_ADDR_W:1]);
  a_read_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_en |=> !i_rd_en);
  a_write_not_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) word_ready |-> !wr_pend_r || ram_write);
  a_aligned_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write_sample |-> wr_ptr_r[DATA_OFFSET_W-1:0] == cur_data);
  a_one_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !((old_window_bad && !win_bad_r) && new_window_bad));
  a_event_not_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((old_window_bad && !win_bad_r) || new_window_bad) |-> !bad_pend_r || i_bad_ready);
`endif

endmodule
