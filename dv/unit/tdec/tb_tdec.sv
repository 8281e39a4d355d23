module tb_tdec;

  import mh_pkg::*;
  import mh_crc_pkg::*;

  localparam int MAX_BLOCKS = 64;
  localparam int MAX_STEPS = K_MAX + 4;
  localparam int WATCHDOG_CYCLES = 3000000;
  localparam int READY_PERCENT = 85;
  localparam int VALID_PERCENT = 90;
  localparam int EV_PARITY_INPUT = 1;
  localparam int EV_PARITY_EXT = 2;
  localparam int EV_KILL = 4;
  localparam int EV_KILL_LOAD = 5;
  localparam int EV_KILL_WAIT = 6;
  localparam int EV_RESTART = 7;
  localparam int KILL_AFTER = 300;

  logic                           i_clk;
  logic                           i_rst_n;

  // dut ports
  logic                           dec_valid;
  logic                           dec_ready;
  logic                           dec_restart;
  cb_hdr_t                        dec_hdr;
  dec_beat_t                      dec_beat;
  logic         [    K_IDX_W-1:0] qpp_idx;
  qpp_t                           qpp;
  dec_cfg_t                       dec_cfg;
  crc_mats_t                      mats_a;
  crc_mats_t                      mats_b;
  logic                           mats_valid;
  logic                           bits_valid;
  logic                           bits_ready;
  cb_hdr_t                        bits_hdr;
  dec_bits_t                      bits;
  cb_result_t                     result;
  logic                           err_valid;
  logic         [     SLOT_W-1:0] err_slot;
  kill_reason_e                   err_reason;
  logic                           injected_input;
  logic                           injected_ext;
  logic         [N_JOB_SLOTS-1:0] busy;
  logic                           inject_input;
  logic                           inject_ext;
  logic                           kill_valid;
  logic         [     SLOT_W-1:0] kill_slot;
  logic                           ext_armed;
  logic                           load_kill_valid;
  logic         [     SLOT_W-1:0] load_kill_slot;
  int                             skip            [MAX_BLOCKS];

  // vectors
  int                             n_blocks;
  int                             blk_k           [MAX_BLOCKS];
  int                             blk_k_idx       [MAX_BLOCKS];
  int                             blk_c           [MAX_BLOCKS];
  int                             blk_cb          [MAX_BLOCKS];
  int                             blk_filler      [MAX_BLOCKS];
  int                             blk_early       [MAX_BLOCKS];
  int                             blk_cap         [MAX_BLOCKS];
  int                             blk_scale       [MAX_BLOCKS];
  int                             blk_watchdog    [MAX_BLOCKS];
  int                             blk_event       [MAX_BLOCKS];
  logic         [      LLR_W-1:0] llr             [MAX_BLOCKS] [MAX_STEPS][3];
  int                             restart_beat    [MAX_BLOCKS];
  int                             restart_taken   [MAX_BLOCKS];
  logic         [      LLR_W-1:0] first_llr       [MAX_BLOCKS] [MAX_STEPS][3];
  qpp_t                           qpp_table       [ N_K_SIZES];

  int                             cycle;
  int                             errors;
  int                             decode_block;
  int                             out_beat;
  int                             load_done       [MAX_BLOCKS];
  int                             out_done        [MAX_BLOCKS];
  int                             run_cycles      [MAX_BLOCKS];
  int                             halves          [MAX_BLOCKS];
  int                             fd_out;

  mh_crc_matrix u_matrix (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_poly_a(24'h864CFB),
      .i_poly_b(24'h800063),
      .o_mats_a(mats_a),
      .o_mats_b(mats_b),
      .o_valid (mats_valid)
  );

  mh_tdec #(
      .N_ENGINES(1)
  ) u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_dec_valid     (dec_valid),
      .o_dec_ready     (dec_ready),
      .i_dec_hdr       (dec_hdr),
      .i_dec           (dec_beat),
      .i_dec_restart   (dec_restart),
      .o_qpp_idx       (qpp_idx),
      .i_qpp           (qpp),
      .i_dec_cfg       (dec_cfg),
      .i_mats_a        (mats_a),
      .i_mats_b        (mats_b),
      .o_bits_valid    (bits_valid),
      .i_bits_ready    (bits_ready),
      .o_bits_hdr      (bits_hdr),
      .o_bits          (bits),
      .o_result        (result),
      .o_err_valid     (err_valid),
      .o_err_slot      (err_slot),
      .o_err_reason    (err_reason),
      .i_inject_input  (inject_input),
      .i_inject_ext    (inject_ext),
      .o_injected_input(injected_input),
      .o_injected_ext  (injected_ext),
      .i_kill_valid    (kill_valid || load_kill_valid),
      .i_kill_slot     (load_kill_valid ? load_kill_slot : kill_slot),
      .o_busy          (busy)
  );

  // register file stand-ins
  assign qpp = qpp_table[qpp_idx];

  always_comb begin
    int n;
    n = (decode_block < n_blocks) ? decode_block : 0;
    dec_cfg = '{
        iter_cap: 4'(blk_cap[n]),
        ext_scale: 4'(blk_scale[n]),
        early_stop: blk_early[n][0],
        watchdog: 20'(blk_watchdog[n])
    };
  end

  initial i_clk = 1'b0;
  always #1 i_clk = ~i_clk;

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: cycle watchdog, %0d blocks out", decode_block);
      $finish;
    end
  end

  task automatic read_vectors();
    int fd;
    int v0;
    int v1;
    int v2;
    int count;
    int index;
    fd = $fopen("qpp.txt", "r");
    if (fd == 0) $fatal(1, "TEST FAILED: no qpp.txt");
    for (int i = 0; i < N_K_SIZES; i++) begin
      void'($fscanf(fd, "%d %d", v0, v1));
      qpp_table[i] = '{f1: K_W'(v0), f2: K_W'(v1)};
    end
    $fclose(fd);
    fd = $fopen("tdec_blocks.txt", "r");
    if (fd == 0) $fatal(1, "TEST FAILED: no tdec_blocks.txt");
    void'($fscanf(fd, "%d", n_blocks));
    for (int b = 0; b < n_blocks; b++) begin
      void'($fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d %d",
          blk_k[b],
          blk_k_idx[b],
          blk_c[b],
          blk_cb[b],
          blk_filler[b],
          blk_early[b],
          blk_cap[b],
          blk_scale[b],
          blk_watchdog[b],
          blk_event[b]
      ));
      for (int s = 0; s < blk_k[b] + 4; s++) begin
        void'($fscanf(fd, "%d %d %d", v0, v1, v2));
        llr[b][s][0] = LLR_W'(v0);
        llr[b][s][1] = LLR_W'(v1);
        llr[b][s][2] = LLR_W'(v2);
      end
    end
    $fclose(fd);
    fd = $fopen("tdec_first.txt", "r");
    if (fd == 0) $fatal(1, "TEST FAILED: no tdec_first.txt");
    void'($fscanf(fd, "%d", count));
    for (int i = 0; i < count; i++) begin
      void'($fscanf(fd, "%d %d %d", index, v0, v1));
      if (blk_event[index] != EV_RESTART) $fatal(1, "TEST FAILED: block %0d has no restart", index);
      restart_beat[index]  = v0;
      restart_taken[index] = v1;
      for (int s = 0; s < STEPS_PER_BEAT * (restart_beat[index] + 1); s++) begin
        void'($fscanf(fd, "%d %d %d", v0, v1, v2));
        first_llr[index][s][0] = LLR_W'(v0);
        first_llr[index][s][1] = LLR_W'(v1);
        first_llr[index][s][2] = LLR_W'(v2);
      end
    end
    $fclose(fd);
  endtask

  // next block that reaches the decoder
  function automatic int after(input int b);
    int next;
    next = b + 1;
    while (next < n_blocks && skip[next] != 0) next++;
    return next;
  endfunction

  // input feed with gaps, valid held until taken
  int   feed_block;
  int   feed_beat;
  logic feed_first;

  function automatic cb_hdr_t header_of(input int b);
    return
    '{
        slot: SLOT_W'(b),
        cb: C_W'(blk_cb[b]),
        c: C_W'(blk_c[b]),
        k: K_W'(blk_k[b]),
        k_idx: K_IDX_W'(blk_k_idx[b]),
        filler: K_W'(blk_filler[b]),
        harq_proc: '0,
        harq_mode: HM_NEW,
        tb_size: '0,
        out_addr: '0,
        last_cb: blk_cb[b] == blk_c[b] - 1
    }
    ;
  endfunction

  // a restarted block is first fed from another codeword up to its restart beat
  always @(posedge i_clk) begin
    int   b;
    int   n;
    logic first;
    if (!i_rst_n || !mats_valid) begin
      dec_valid <= 1'b0;
      dec_restart <= 1'b0;
      feed_block <= 0;
      feed_beat <= 0;
      feed_first <= (n_blocks > 0) && (blk_event[0] == EV_RESTART);
      inject_input <= 1'b0;
      load_kill_valid <= 1'b0;
    end else begin
      b = feed_block;
      n = feed_beat;
      first = feed_first;
      inject_input <= 1'b0;
      load_kill_valid <= 1'b0;
      dec_restart <= 1'b0;
      if (dec_restart) begin
        if ((dec_valid && dec_ready) != (restart_taken[b] != 0)) begin
          $display("ERROR: block %0d restart cycle beat taken %0d, planned %0d", b,
                   dec_valid && dec_ready, restart_taken[b]);
          errors++;
        end
        if (u_dut.state_r == u_dut.S_IDLE || decode_block == b) begin
          $display("ERROR: block %0d restarted while the decoder is not on another block", b);
          errors++;
        end
        $display("block %0d restarted after %0d beats, beat taken %0d, decoding block %0d", b, n,
                 dec_valid && dec_ready, decode_block);
        first = 1'b0;
        n = 0;
      end else if (dec_valid && dec_ready && blk_event[b] == EV_KILL_LOAD &&
                   n == (blk_k[b] + 4) / STEPS_PER_BEAT / 2) begin
        // the rest of a killed block never arrives
        load_kill_valid <= 1'b1;
        load_kill_slot  <= SLOT_W'(b);
        skip[b] = 1;
        $fwrite(fd_out, "%0d KILL\n", b);
        b++;
        n = 0;
        first = (b < n_blocks) && (blk_event[b] == EV_RESTART);
      end else if (dec_valid && dec_ready) begin
        if (dec_beat.last) begin
          load_done[b] = cycle;
          // arm the flip for the first write of the next block
          if (b + 1 < n_blocks && blk_event[b+1] == EV_PARITY_INPUT) inject_input <= 1'b1;
          b++;
          n = 0;
          first = (b < n_blocks) && (blk_event[b] == EV_RESTART);
        end else begin
          n++;
        end
      end
      feed_block <= b;
      feed_beat  <= n;
      feed_first <= first;
      if (b < n_blocks && first && n == restart_beat[b]) begin
        dec_restart <= 1'b1;
        dec_valid   <= (restart_taken[b] != 0);
        dec_hdr     <= header_of(b);
        for (int j = 0; j < STEPS_PER_BEAT; j++) begin
          for (int d = 0; d < 3; d++) dec_beat.llr[j][d] <= first_llr[b][STEPS_PER_BEAT*n+j][d];
        end
        dec_beat.last <= 1'b0;
      end else if (b < n_blocks && (dec_valid && !dec_ready || $urandom_range(
              99
          ) < VALID_PERCENT)) begin
        dec_valid <= 1'b1;
        dec_hdr   <= header_of(b);
        for (int j = 0; j < STEPS_PER_BEAT; j++) begin
          for (int d = 0; d < 3; d++) begin
            dec_beat.llr[j][d] <= first ? first_llr[b][STEPS_PER_BEAT*n+j][d] :
                llr[b][STEPS_PER_BEAT*n+j][d];
          end
        end
        dec_beat.last <= (n == (blk_k[b] + 4) / STEPS_PER_BEAT - 1);
      end else begin
        dec_valid <= 1'b0;
      end
    end
  end

  // error events
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      inject_ext <= 1'b0;
      kill_valid <= 1'b0;
      ext_armed  <= 1'b0;
    end else begin
      inject_ext <= 1'b0;
      kill_valid <= 1'b0;
      if (decode_block < n_blocks && u_dut.state_r == u_dut.S_QPP &&
          blk_event[decode_block] == EV_PARITY_EXT && !ext_armed) begin
        inject_ext <= 1'b1;
        ext_armed  <= 1'b1;
      end
      if (decode_block < n_blocks && u_dut.state_r == u_dut.S_RUN &&
          blk_event[decode_block] == EV_KILL && run_cycles[decode_block] == KILL_AFTER) begin
        kill_valid <= 1'b1;
        kill_slot  <= SLOT_W'(decode_block);
        $fwrite(fd_out, "%0d KILL\n", decode_block);
        out_done[decode_block] = cycle;
        decode_block <= after(decode_block);
      end
      if (after(
              decode_block
          ) < n_blocks && blk_event[after(
              decode_block
          )] == EV_KILL_WAIT && load_done[after(
              decode_block
          )] != 0 && u_dut.state_r == u_dut.S_RUN) begin
        kill_valid <= 1'b1;
        kill_slot  <= SLOT_W'(after(decode_block));
        $fwrite(fd_out, "%0d KILL\n", after(decode_block));
        skip[after(decode_block)] = 1;
      end
      if (err_valid) begin
        if (decode_block >= n_blocks || err_slot != SLOT_W'(decode_block)) begin
          $display("ERROR: decoder error for slot %0d", err_slot);
          errors++;
        end
        $fwrite(fd_out, "%0d ERR %0d\n", decode_block, err_reason);
        if (decode_block < n_blocks) out_done[decode_block] = cycle;
        decode_block <= after(decode_block);
      end
    end
  end

  // output collection
  always @(posedge i_clk) begin
    bits_ready <= ($urandom_range(99) < READY_PERCENT);
  end

  always @(posedge i_clk) begin
    if (i_rst_n && u_dut.half_start && decode_block < n_blocks) halves[decode_block]++;
    if (i_rst_n && u_dut.state_r == u_dut.S_RUN && decode_block < n_blocks)
      run_cycles[decode_block]++;
    if (i_rst_n && bits_valid && bits_ready) begin
      if (decode_block >= n_blocks) begin
        $display("ERROR: output beyond the last block");
        errors++;
      end else begin
        if (bits_hdr.slot != SLOT_W'(decode_block) || bits_hdr.k != K_W'(blk_k[decode_block])) begin
          $display("ERROR: block %0d header slot %0d k %0d", decode_block, bits_hdr.slot,
                   bits_hdr.k);
          errors++;
        end
        if (out_beat == 0) $fwrite(fd_out, "%0d ", decode_block);
        $fwrite(fd_out, "%04x", bits.bits);
        if (bits.last != (out_beat == (blk_k[decode_block] + 15) / 16 - 1)) begin
          $display("ERROR: block %0d last flag at beat %0d", decode_block, out_beat);
          errors++;
        end
        out_beat++;
        if (bits.last) begin
          out_done[decode_block] = cycle;
          $fwrite(
              fd_out, " %0d %0d %0d %0d %0d %0d %0d\n", result.crc_ok, result.all_zero,
              result.iterations,
              out_done[decode_block] - ((decode_block == 0 || load_done[decode_block] > out_done[decode_block-1]) ? load_done[decode_block] : out_done[decode_block-1]),
              run_cycles[decode_block], halves[decode_block], out_beat);
          decode_block <= after(decode_block);
          out_beat = 0;
        end
      end
    end
  end

  initial begin
    errors = 0;
    cycle = 0;
    decode_block = 0;
    out_beat = 0;
    n_blocks = 0;
    for (int b = 0; b < MAX_BLOCKS; b++) begin
      halves[b] = 0;
      run_cycles[b] = 0;
      skip[b] = 0;
      load_done[b] = 0;
      restart_beat[b] = 0;
      restart_taken[b] = 0;
    end
    read_vectors();
    fd_out  = $fopen("tdec_out.txt", "w");
    i_rst_n = 1'b0;
    repeat (5) @(posedge i_clk);
    i_rst_n <= 1'b1;
    wait (decode_block == n_blocks);
    repeat (20) @(posedge i_clk);
    $fclose(fd_out);
    if (busy != '0) begin
      $display("ERROR: busy %h after the last block", busy);
      errors++;
    end
    $display("%0d blocks decoded in %0d cycles, %0d errors", decode_block, cycle, errors);
    if (errors == 0 && n_blocks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
