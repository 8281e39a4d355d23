module mh_tdec_input
  import mh_pkg::*;
  import mh_tdec_pkg::*;
#(
    parameter  int N_LANES   = 16,
    parameter  int IN_DEPTH  = 96,
    localparam int IN_ADDR_W = $clog2(IN_DEPTH)
) (
    input  logic                                                 i_clk,
    input  logic                                                 i_rst_n,
    input  logic                                                 i_dec_valid,
    output logic                                                 o_dec_ready,
    input  cb_hdr_t                                              i_dec_hdr,
    input  dec_beat_t                                            i_dec,
    input  logic                                                 i_dec_restart,
    input  logic                                                 i_inject,
    input  logic                                                 i_inject_clear = 1'b0,
    output logic                                                 o_injected,
    input  logic                                                 i_kill_valid,
    input  logic      [     SLOT_W-1:0]                          i_kill_slot,
    input  logic      [N_JOB_SLOTS-1:0]                          i_killed,
    output logic      [            1:0]                          o_full,
    output cb_hdr_t   [            1:0]                          o_hdr,
    output logic      [            1:0]                          o_nonzero,
    output logic      [            1:0]                          o_killed,
    output llr_t      [            1:0][STEPS_PER_BEAT-1:0][2:0] o_tail,
    output logic                                                 o_dec_buf,
    input  logic                                                 i_release,
    input  logic                                                 i_rd_en,
    input  logic      [     LANE_W-1:0]                          i_rd_mask,
    input  logic      [  IN_ADDR_W-1:0]                          i_rd_addr,
    output logic      [    N_LANES-1:0][            IN_W:0]      o_word,
    output logic      [N_JOB_SLOTS-1:0]                          o_busy,
    output logic      [            1:0]                          o_used
);

  localparam int N_BUFS = 2;

  logic                                          load_buf_r;
  logic                                          dec_buf_r;
  logic    [N_BUFS-1:0]                          full_r;
  logic    [N_BUFS-1:0]                          killed_r;
  logic    [N_BUFS-1:0]                          nonzero_r;
  cb_hdr_t [N_BUFS-1:0]                          hdr_r;
  llr_t    [N_BUFS-1:0][STEPS_PER_BEAT-1:0][2:0] tail_r;
  logic                                          loading_r;
  logic                                          loading_nonzero_r;
  logic                                          inject_r;
  logic    [SLOT_W-1:0]                          loading_slot_r;
  logic                                          dropping;
  logic                                          kill_load;
  logic                                          fresh;
  logic                                          accept;
  logic                                          store;

  // Beats of a slot are dropped while mh_ctl shows it killed, which lasts from the kill until
  // a new job is admitted into the slot. A kill restarts the load at once, even when the next
  // block's first beat is taken in that cycle.
  assign kill_load = i_kill_valid && loading_r && (loading_slot_r == i_kill_slot);
  assign fresh = kill_load || !loading_r;
  assign dropping = i_killed[i_dec_hdr.slot];
  assign o_dec_ready = dropping || !full_r[load_buf_r];
  assign accept = i_dec_valid && o_dec_ready;
  assign store = accept && !dropping && !i_dec_restart;

  // fillers of code block 0 and the all-zero check
  logic [K_W-1:0] step_base;
  logic [K_W-1:0] step_r;
  logic [K_W-1:0] filler_r;
  logic [OFF_W-1:0] m_load_r;
  llr_t [STEPS_PER_BEAT-1:0][2:0] llr;
  logic beat_nonzero;

  assign step_base = fresh ? '0 : step_r;

  always_comb begin
    beat_nonzero = 1'b0;
    for (int j = 0; j < STEPS_PER_BEAT; j++) begin
      logic filler;
      if (fresh) filler = (i_dec_hdr.cb == '0) && (K_W'(j) < i_dec_hdr.filler);
      else filler = (step_r + K_W'(j)) < filler_r;
      for (int d = 0; d < 3; d++) llr[j][d] = i_dec.llr[j][d];
      if (filler) begin
        llr[j][0] = LLR_STRONG_ZERO;
        llr[j][1] = '0;
      end
      if (!filler && (i_dec.llr[j][0] != '0 || i_dec.llr[j][1] != '0)) beat_nonzero = 1'b1;
      if (i_dec.llr[j][2] != '0) beat_nonzero = 1'b1;
    end
  end

  // bank geometry of the block being loaded
  logic [       2:0] lanes_lg;
  logic [ OFF_W-1:0] m_size;
  logic [LANE_W-1:0] bank_r;
  logic [ OFF_W-1:0] off_r;
  logic [LANE_W-1:0] bank_base;
  logic [ OFF_W-1:0] off_base;

  // the first beat of a block never ends a bank, so the segment length is taken from a register
  assign lanes_lg = lanes_log2(i_dec_hdr.k, N_LANES);
  assign m_size   = fresh ? OFF_W'(i_dec_hdr.k >> lanes_lg) : m_load_r;

  always_ff @(posedge i_clk) begin
    if (store && fresh) begin
      m_load_r <= OFF_W'(i_dec_hdr.k >> lanes_lg);
      filler_r <= (i_dec_hdr.cb == '0) ? i_dec_hdr.filler : '0;
    end
  end
  assign bank_base = fresh ? '0 : bank_r;
  assign off_base  = fresh ? '0 : off_r;

  // Steps are collected into words aligned to each bank's first step. A group of four that
  // ends one bank and starts the next writes the first bank now; a bank's last partial word
  // that would need a second write in one cycle is held one cycle in the deferred register.
  in_word_t acc_r;
  logic [1:0] fill_r;
  logic [1:0] fill_base;
  in_word_t [2*STEPS_PER_BEAT-1:0] lanes;
  logic [OFF_W-1:0] remaining;
  logic [2:0] n_cur;
  logic bank_end;
  logic [3:0] total;
  in_word_t now_word;
  in_word_t next_acc;
  logic [1:0] next_fill;
  logic now_we;
  logic def_set;
  in_word_t def_word;

  assign fill_base = fresh ? '0 : fill_r;
  assign remaining = m_load_r - off_base;
  assign bank_end  = !fresh && (remaining <= OFF_W'(STEPS_PER_BEAT));
  assign n_cur     = bank_end ? 3'(remaining) : 3'(STEPS_PER_BEAT);
  assign total     = 4'(fill_base) + 4'(n_cur);

  // in_word_t is used lane by lane below, lanes[l].sys[0] and lanes[l].par[0] carry lane l
  always_comb begin
    for (int l = 0; l < 2 * STEPS_PER_BEAT; l++) lanes[l] = '0;
    for (int l = 0; l < STEPS_PER_BEAT; l++) begin
      if (2'(l) < fill_base) begin
        lanes[l].sys[0] = acc_r.sys[l];
        lanes[l].par[0] = acc_r.par[l];
      end
    end
    for (int j = 0; j < STEPS_PER_BEAT; j++) begin
      if (3'(j) < n_cur) begin
        lanes[32'(fill_base)+j].sys[0] = llr[j][0];
        lanes[32'(fill_base)+j].par[0] = {llr[j][2], llr[j][1]};
      end
    end
    now_word = '0;
    def_word = '0;
    for (int l = 0; l < STEPS_PER_BEAT; l++) begin
      now_word.sys[l] = lanes[l].sys[0];
      now_word.par[l] = lanes[l].par[0];
      def_word.sys[l] = lanes[STEPS_PER_BEAT+l].sys[0];
      def_word.par[l] = lanes[STEPS_PER_BEAT+l].par[0];
    end
    now_we = (total >= 4'(STEPS_PER_BEAT)) || bank_end;
    def_set = bank_end && (total > 4'(STEPS_PER_BEAT));
    next_acc = '0;
    next_fill = '0;
    if (bank_end) begin
      for (int j = 0; j < STEPS_PER_BEAT; j++) begin
        if (3'(j) >= n_cur) begin
          next_acc.sys[j-32'(n_cur)] = llr[j][0];
          next_acc.par[j-32'(n_cur)] = {llr[j][2], llr[j][1]};
        end
      end
      next_fill = 2'(3'(STEPS_PER_BEAT) - n_cur);
    end else if (total >= 4'(STEPS_PER_BEAT)) begin
      next_acc  = def_word;
      next_fill = 2'(total - 4'(STEPS_PER_BEAT));
    end else begin
      next_acc  = now_word;
      next_fill = 2'(total);
    end
  end

  // the header may already show the next block when a kill arrives
  always_ff @(posedge i_clk) begin
    if (store) loading_slot_r <= i_dec_hdr.slot;
  end

  logic                     def_valid_r;
  logic                     def_buf_r;
  logic     [   LANE_W-1:0] def_bank_r;
  logic     [IN_ADDR_W-1:0] def_addr_r;
  in_word_t                 def_word_r;
  logic                     data_beat;

  assign data_beat = store && !i_dec.last;

  always_ff @(posedge i_clk) begin
    if (data_beat) begin
      acc_r  <= next_acc;
      fill_r <= next_fill;
      bank_r <= bank_end ? bank_base + 1'b1 : bank_base;
      off_r  <= bank_end ? OFF_W'(3'(STEPS_PER_BEAT) - n_cur) : off_base + OFF_W'(STEPS_PER_BEAT);
      step_r <= step_base + K_W'(STEPS_PER_BEAT);
    end
    def_buf_r  <= load_buf_r;
    def_bank_r <= bank_base;
    def_addr_r <= IN_ADDR_W'(off_base >> 2) + 1'b1;
    def_word_r <= def_word;
  end

  // load side
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_buf_r <= 1'b0;
      dec_buf_r <= 1'b0;
      full_r <= '0;
      killed_r <= '0;
      nonzero_r <= '0;
      loading_r <= 1'b0;
      loading_nonzero_r <= 1'b0;
      inject_r <= 1'b0;
      def_valid_r <= 1'b0;
    end else begin
      def_valid_r <= data_beat && def_set;
      if (i_inject) inject_r <= 1'b1;
      else if (i_inject_clear || o_injected) inject_r <= 1'b0;

      if (store) begin
        if (i_dec.last) begin
          full_r[load_buf_r] <= 1'b1;
          killed_r[load_buf_r] <= 1'b0;
          nonzero_r[load_buf_r] <= (!fresh && loading_nonzero_r) || beat_nonzero;
          hdr_r[load_buf_r] <= i_dec_hdr;
          tail_r[load_buf_r] <= llr;
          load_buf_r <= ~load_buf_r;
          loading_r <= 1'b0;
          loading_nonzero_r <= 1'b0;
        end else begin
          loading_r <= 1'b1;
          loading_nonzero_r <= (!fresh && loading_nonzero_r) || beat_nonzero;
        end
      end

      // a rerun of the block starts again from its first beat
      if (i_dec_restart) begin
        loading_r <= 1'b0;
        loading_nonzero_r <= 1'b0;
      end

      if (i_release) begin
        full_r[dec_buf_r] <= 1'b0;
        dec_buf_r <= ~dec_buf_r;
      end

      // kill
      if (i_kill_valid) begin
        for (int b = 0; b < N_BUFS; b++) begin
          if (full_r[b] && hdr_r[b].slot == i_kill_slot) killed_r[b] <= 1'b1;
        end
        if (kill_load && !store) begin
          loading_r <= 1'b0;
          loading_nonzero_r <= 1'b0;
        end
      end
    end
  end

  assign o_full    = full_r;
  assign o_hdr     = hdr_r;
  assign o_nonzero = nonzero_r;
  assign o_killed  = killed_r;
  assign o_tail    = tail_r;
  assign o_dec_buf = dec_buf_r;

  // One single-port memory per bank and buffer holds four steps of all three planes. The
  // decoder reads the buffer it decodes at one offset in every bank, and the load writes the
  // other one.
  logic [ N_BUFS-1:0][N_LANES-1:0][IN_W:0] rdata;
  logic [ N_BUFS-1:0][N_LANES-1:0]         clash;
  logic                                    rd_buf_r;
  logic                                    write;
  logic                                    now_parity;
  logic                                    def_parity;
  logic [N_LANES-1:0]                      bank_on;

  assign write = (data_beat && now_we) || def_valid_r;
  assign o_injected = write && inject_r;

  // parity ahead of the bank select, which waits for the kill compare
  assign now_parity = (^now_word) ^ inject_r;
  assign def_parity = (^def_word_r) ^ inject_r;

  always_comb begin
    for (int n = 0; n < N_LANES; n++) bank_on[n] = (LANE_W + 1)'(n) <= (LANE_W + 1)'(i_rd_mask);
  end

  for (genvar b = 0; b < N_BUFS; b++) begin : g_buf
    for (genvar n = 0; n < N_LANES; n++) begin : g_bank
      logic                 now_hit;
      logic                 def_hit;
      logic                 reading;
      logic [IN_ADDR_W-1:0] waddr;
      logic [       IN_W:0] wdata;

      assign now_hit = data_beat && now_we && (load_buf_r == 1'(b)) && (bank_base == LANE_W'(n));
      assign def_hit = def_valid_r && (def_buf_r == 1'(b)) && (def_bank_r == LANE_W'(n));
      assign reading = i_rd_en && (dec_buf_r == 1'(b)) && bank_on[n];
      assign waddr = now_hit ? IN_ADDR_W'(off_base >> 2) : def_addr_r;
      assign wdata = now_hit ? {now_parity, now_word} : {def_parity, def_word_r};
      assign clash[b][n] = reading && (now_hit || def_hit);

      mh_ram_sp #(
          .WIDTH(IN_W + 1),
          .DEPTH(IN_DEPTH)
      ) u_mem (
          .i_clk  (i_clk),
          .i_en   (now_hit || def_hit || reading),
          .i_we   (now_hit || def_hit),
          .i_addr ((now_hit || def_hit) ? waddr : i_rd_addr),
          .i_wdata(wdata),
          .o_rdata(rdata[b][n])
      );
    end
  end

  always_ff @(posedge i_clk) begin
    rd_buf_r <= dec_buf_r;
  end

  assign o_word = rdata[rd_buf_r];

  // slots held and buffers in use
  always_comb begin
    o_busy = '0;
    for (int b = 0; b < N_BUFS; b++) if (full_r[b]) o_busy[hdr_r[b].slot] = 1'b1;
    if (loading_r) o_busy[loading_slot_r] = 1'b1;
  end

  assign o_used = 2'(full_r[0]) + 2'(full_r[1]) + 2'(loading_r);

`ifndef SYNTHESIS

  a_dec_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_kill_valid)
      i_dec_valid && !o_dec_ready && !i_dec_restart |=> i_dec_valid && $stable(
      i_dec
  ) && $stable(
      i_dec_hdr
  ));
  a_no_write_on_decode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (data_beat && now_we) |-> !(i_rd_en && load_buf_r == dec_buf_r && full_r[dec_buf_r]));
  a_release_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_release |-> full_r[dec_buf_r]);
  a_restart_loading_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dec_restart && loading_r |-> i_dec_hdr.slot == loading_slot_r);
  a_one_write_per_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      data_beat && now_we && def_valid_r |-> def_bank_r != bank_base || def_buf_r != load_buf_r);
  a_bank_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      data_beat |-> 32'(bank_base) < N_LANES && off_base < m_size);
  a_read_write_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) clash == '0);
  a_word_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      data_beat |-> 32'(off_base >> 2) < IN_DEPTH);

  // the killed state of mh_ctl rises only with the kill and holds while the slot is held here
  a_kill_shows_killed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_kill_valid |-> i_killed[i_kill_slot]);
  for (genvar s = 0; s < N_JOB_SLOTS; s++) begin : g_killed
    a_killed_from_kill :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_killed[s] ##1 i_killed[s] |-> i_kill_valid && i_kill_slot == SLOT_W'(s));
    a_killed_held_while_busy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_killed[s] && o_busy[s] |=> i_killed[s]);
  end
`endif

endmodule
