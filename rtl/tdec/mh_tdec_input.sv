module mh_tdec_input
  import mh_pkg::*;
  import mh_tdec_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_dec_valid,
    output logic                        o_dec_ready,
    input  cb_hdr_t                     i_dec_hdr,
    input  dec_beat_t                   i_dec,
    input  logic                        i_dec_restart,
    input  logic                        i_inject,
    output logic                        o_injected,
    input  logic                        i_kill_valid,
    input  logic      [     SLOT_W-1:0] i_kill_slot,
    output logic                        o_blk_valid,
    output cb_hdr_t                     o_blk_hdr,
    output logic                        o_blk_nonzero,
    output logic                        o_blk_killed,
    input  logic                        i_blk_release,
    input  logic                        i_rd_en,
    input  logic      [  IN_ADDR_W-1:0] i_sys_addr,
    input  logic      [  IN_ADDR_W-1:0] i_par_addr,
    output logic      [      SYS_W-1:0] o_sys,
    output logic      [      PAR_W-1:0] o_par,
    output logic                        o_sys_bad,
    output logic                        o_par_bad,
    output logic      [N_JOB_SLOTS-1:0] o_busy
);

  localparam int N_BUFS = 2;

  logic                    load_buf_r;
  logic                    dec_buf_r;
  logic    [   N_BUFS-1:0] full_r;
  logic    [   N_BUFS-1:0] killed_r;
  logic    [   N_BUFS-1:0] nonzero_r;
  cb_hdr_t [   N_BUFS-1:0] hdr_r;
  logic    [IN_ADDR_W-1:0] beat_r;
  logic                    loading_nonzero_r;
  logic                    drop_r;
  logic    [   SLOT_W-1:0] drop_slot_r;
  logic                    inject_r;
  logic    [   SLOT_W-1:0] loading_slot_r;
  logic                    dropping;
  logic                    kill_load;
  logic    [IN_ADDR_W-1:0] beat_base;
  logic                    nonzero_base;
  logic                    accept;
  logic                    store;

  // Beats of a killed block are dropped until its last beat or another slot. A kill restarts
  // the load at once, even when the next block's first beat is taken in that cycle.
  assign kill_load = i_kill_valid && (beat_r != '0) && (loading_slot_r == i_kill_slot);
  assign beat_base = kill_load ? '0 : beat_r;
  assign nonzero_base = !kill_load && loading_nonzero_r;
  assign dropping = (drop_r && (i_dec_hdr.slot == drop_slot_r)) ||
      (i_kill_valid && (i_dec_hdr.slot == i_kill_slot));
  assign o_dec_ready = dropping || !full_r[load_buf_r];
  assign accept = i_dec_valid && o_dec_ready;
  assign store = accept && !dropping && !i_dec_restart;

  // filler steps of code block 0 and the all-zero check
  llr_t [STEPS_PER_BEAT-1:0][2:0] llr;
  logic [STEPS_PER_BEAT-1:0]      filler;
  logic                           beat_nonzero;

  always_comb begin
    beat_nonzero = 1'b0;
    for (int j = 0; j < STEPS_PER_BEAT; j++) begin
      logic [K_W-1:0] step;
      step = K_W'({beat_base, 2'b00}) + K_W'(j);
      filler[j] = (i_dec_hdr.cb == '0) && (step < i_dec_hdr.filler);
      for (int d = 0; d < 3; d++) llr[j][d] = i_dec.llr[j][d];
      if (filler[j]) begin
        llr[j][0] = LLR_STRONG_ZERO;
        llr[j][1] = '0;
      end
      if (!filler[j] && (i_dec.llr[j][0] != '0 || i_dec.llr[j][1] != '0)) beat_nonzero = 1'b1;
      if (i_dec.llr[j][2] != '0) beat_nonzero = 1'b1;
    end
  end

  logic [SYS_W:0] sys_wdata;
  logic [PAR_W:0] par_wdata;

  always_comb begin
    logic [SYS_W-1:0] sys_bits;
    logic [PAR_W-1:0] par_bits;
    for (int j = 0; j < STEPS_PER_BEAT; j++) begin
      sys_bits[j*LLR_W+:LLR_W] = llr[j][0];
      par_bits[2*j*LLR_W+:LLR_W] = llr[j][1];
      par_bits[(2*j+1)*LLR_W+:LLR_W] = llr[j][2];
    end
    sys_wdata = {(^sys_bits) ^ inject_r, sys_bits};
    par_wdata = {^par_bits, par_bits};
  end

  // the header may already show the next block when a kill arrives
  always_ff @(posedge i_clk) begin
    if (store) loading_slot_r <= i_dec_hdr.slot;
  end

  // load side
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_buf_r <= 1'b0;
      dec_buf_r <= 1'b0;
      full_r <= '0;
      killed_r <= '0;
      beat_r <= '0;
      loading_nonzero_r <= 1'b0;
      drop_r <= 1'b0;
      inject_r <= 1'b0;
    end else begin
      if (i_inject) inject_r <= 1'b1;
      else if (store) inject_r <= 1'b0;

      if (store) begin
        if (i_dec.last) begin
          full_r[load_buf_r] <= 1'b1;
          killed_r[load_buf_r] <= 1'b0;
          nonzero_r[load_buf_r] <= nonzero_base || beat_nonzero;
          hdr_r[load_buf_r] <= i_dec_hdr;
          load_buf_r <= ~load_buf_r;
          beat_r <= '0;
          loading_nonzero_r <= 1'b0;
        end else begin
          beat_r <= beat_base + 1'b1;
          loading_nonzero_r <= nonzero_base || beat_nonzero;
        end
      end
      if (accept && dropping && i_dec.last) drop_r <= 1'b0;
      else if (i_dec_valid && drop_r && !dropping) drop_r <= 1'b0;

      // a rerun of the block starts again from its first beat
      if (i_dec_restart) begin
        beat_r <= '0;
        loading_nonzero_r <= 1'b0;
      end

      if (i_blk_release) begin
        full_r[dec_buf_r] <= 1'b0;
        dec_buf_r <= ~dec_buf_r;
      end

      // kill
      if (i_kill_valid) begin
        for (int b = 0; b < N_BUFS; b++) begin
          if (full_r[b] && hdr_r[b].slot == i_kill_slot) killed_r[b] <= 1'b1;
        end
        if (kill_load && !store) begin
          beat_r <= '0;
          loading_nonzero_r <= 1'b0;
        end
        if (kill_load || (i_dec_valid && i_dec_hdr.slot == i_kill_slot && !(accept && i_dec.last))) begin
          drop_r <= 1'b1;
          drop_slot_r <= i_kill_slot;
        end
      end
    end
  end

  assign o_injected = store && inject_r;
  assign o_blk_valid = full_r[dec_buf_r];
  assign o_blk_hdr = hdr_r[dec_buf_r];
  assign o_blk_nonzero = nonzero_r[dec_buf_r];
  assign o_blk_killed = killed_r[dec_buf_r];

  // two buffers of two planes, written by the load side and read by the decoder
  logic [N_BUFS-1:0][SYS_W:0] sys_rdata;
  logic [N_BUFS-1:0][PAR_W:0] par_rdata;
  logic                       rd_buf_r;

  for (genvar b = 0; b < N_BUFS; b++) begin : g_buf
    logic writing;
    assign writing = store && (load_buf_r == 1'(b));

    mh_ram_sp #(
        .WIDTH(SYS_W + 1),
        .DEPTH(IN_WORDS)
    ) u_sys (
        .i_clk  (i_clk),
        .i_en   (writing || (i_rd_en && dec_buf_r == 1'(b))),
        .i_we   (writing),
        .i_addr (writing ? beat_base : i_sys_addr),
        .i_wdata(sys_wdata),
        .o_rdata(sys_rdata[b])
    );

    mh_ram_sp #(
        .WIDTH(PAR_W + 1),
        .DEPTH(IN_WORDS)
    ) u_par (
        .i_clk  (i_clk),
        .i_en   (writing || (i_rd_en && dec_buf_r == 1'(b))),
        .i_we   (writing),
        .i_addr (writing ? beat_base : i_par_addr),
        .i_wdata(par_wdata),
        .o_rdata(par_rdata[b])
    );
  end

  always_ff @(posedge i_clk) begin
    rd_buf_r <= dec_buf_r;
  end

  assign o_sys = sys_rdata[rd_buf_r][SYS_W-1:0];
  assign o_par = par_rdata[rd_buf_r][PAR_W-1:0];
  assign o_sys_bad = ^sys_rdata[rd_buf_r];
  assign o_par_bad = ^par_rdata[rd_buf_r];

  // slots held
  always_comb begin
    o_busy = '0;
    for (int b = 0; b < N_BUFS; b++) if (full_r[b]) o_busy[hdr_r[b].slot] = 1'b1;
    if (beat_r != '0) o_busy[loading_slot_r] = 1'b1;
  end

`ifndef SYNTHESIS
  a_dec_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_kill_valid)
      i_dec_valid && !o_dec_ready && !i_dec_restart |=> i_dec_valid && $stable(
      i_dec
  ) && $stable(
      i_dec_hdr
  ));
  a_no_load_collision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      store |-> !(i_rd_en && load_buf_r == dec_buf_r && full_r[dec_buf_r]));
  a_release_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_blk_release |-> full_r[dec_buf_r]);
  a_restart_loading_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dec_restart && beat_r != '0 |-> i_dec_hdr.slot == loading_slot_r);
  a_beats_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_r < IN_ADDR_W'(IN_WORDS));
`endif

endmodule
