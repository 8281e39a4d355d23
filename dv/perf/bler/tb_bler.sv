module tb_bler;

  import mh_pkg::*;
  import mh_crc_pkg::*;

  localparam int MAX_BLOCKS = 1000;
  localparam int MAX_STEPS = K_MAX + 4;
  localparam int WATCHDOG = 20'hFFFFF;
  // eight full iterations take about 100,000 cycles, so this only catches a hang
  localparam int BLOCK_CYCLES_MAX = 2000000;

  logic                           i_clk;
  logic                           i_rst_n;

  // dut ports
  logic                           dec_valid;
  logic                           dec_ready;
  cb_hdr_t                        dec_hdr;
  dec_beat_t                      dec_beat;
  logic         [    K_IDX_W-1:0] qpp_idx;
  qpp_t                           qpp;
  dec_cfg_t                       dec_cfg;
  crc_mats_t                      mats_a;
  crc_mats_t                      mats_b;
  logic                           mats_valid;
  logic                           bits_valid;
  cb_hdr_t                        bits_hdr;
  dec_bits_t                      bits;
  cb_result_t                     result;
  logic                           err_valid;
  logic         [     SLOT_W-1:0] err_slot;
  kill_reason_e                   err_reason;
  logic                           injected_input;
  logic                           injected_ext;
  logic         [N_JOB_SLOTS-1:0] busy;

  // vectors
  int                             n_blocks;
  int                             blk_k;
  int                             blk_k_idx;
  int                             iter_cap;
  int                             scale;
  logic         [      LLR_W-1:0] llr             [MAX_BLOCKS][MAX_STEPS][3];
  qpp_t                           qpp_table       [ N_K_SIZES];

  int                             cycle;
  int                             errors;
  int                             feed_block;
  int                             feed_beat;
  int                             decode_block;
  int                             out_beat;
  int                             block_start;
  int                             fd_out;

  mh_crc_matrix u_matrix (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_poly_a(24'h864CFB),
      .i_poly_b(24'h800063),
      .i_init_a(24'hFFFFFF),
      .i_init_b(24'hFFFFFF),
      .o_mats_a(mats_a),
      .o_mats_b(mats_b),
      .o_valid (mats_valid)
  );

  mh_tdec #(
      .N_ENGINES(N_ENGINES)
  ) u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_dec_valid     (dec_valid),
      .o_dec_ready     (dec_ready),
      .i_dec_hdr       (dec_hdr),
      .i_dec           (dec_beat),
      .i_dec_restart   (1'b0),
      .o_qpp_idx       (qpp_idx),
      .i_qpp           (qpp),
      .i_dec_cfg       (dec_cfg),
      .i_mats_a        (mats_a),
      .i_mats_b        (mats_b),
      .o_bits_valid    (bits_valid),
      .i_bits_ready    (1'b1),
      .o_bits_hdr      (bits_hdr),
      .o_bits          (bits),
      .o_result        (result),
      .o_err_valid     (err_valid),
      .o_err_slot      (err_slot),
      .o_err_reason    (err_reason),
      .i_inject_input  (1'b0),
      .i_inject_ext    (1'b0),
      .i_inject_clear  (1'b0),
      .o_injected_input(injected_input),
      .o_injected_ext  (injected_ext),
      .i_kill_valid    (1'b0),
      .i_kill_slot     ('0),
      .i_killed        ('0),
      .o_busy          (busy)
  );

  // register file stand-ins
  assign qpp = qpp_table[qpp_idx];
  assign dec_cfg = '{
          iter_cap: 4'(iter_cap),
          ext_scale: 4'(scale),
          early_stop: 1'b1,
          watchdog: 20'(WATCHDOG)
      };

  initial i_clk = 1'b0;
  always #1 i_clk = ~i_clk;

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (i_rst_n && cycle - block_start > BLOCK_CYCLES_MAX) begin
      $display("TEST FAILED: no output for block %0d within %0d cycles", decode_block,
               BLOCK_CYCLES_MAX);
      $finish;
    end
  end

  task automatic read_vectors();
    int fd;
    int v0;
    int v1;
    int v2;
    fd = $fopen("qpp.txt", "r");
    if (fd == 0) $fatal(1, "TEST FAILED: no qpp.txt");
    for (int i = 0; i < N_K_SIZES; i++) begin
      if ($fscanf(fd, "%d %d", v0, v1) != 2) $fatal(1, "TEST FAILED: qpp.txt short");
      qpp_table[i] = '{f1: K_W'(v0), f2: K_W'(v1)};
    end
    $fclose(fd);
    fd = $fopen("bler_blocks.txt", "r");
    if (fd == 0) $fatal(1, "TEST FAILED: no bler_blocks.txt");
    if ($fscanf(fd, "%d %d %d %d %d", n_blocks, blk_k, blk_k_idx, iter_cap, scale) != 5)
      $fatal(1, "TEST FAILED: bad bler_blocks.txt header");
    if (n_blocks < 1 || n_blocks > MAX_BLOCKS || blk_k > K_MAX || blk_k % 16 != 0)
      $fatal(1, "TEST FAILED: %0d blocks of K %0d not supported", n_blocks, blk_k);
    for (int b = 0; b < n_blocks; b++) begin
      for (int s = 0; s < blk_k + 4; s++) begin
        if ($fscanf(fd, "%d %d %d", v0, v1, v2) != 3)
          $fatal(1, "TEST FAILED: bler_blocks.txt ends in block %0d", b);
        llr[b][s][0] = LLR_W'(v0);
        llr[b][s][1] = LLR_W'(v1);
        llr[b][s][2] = LLR_W'(v2);
      end
    end
    $fclose(fd);
  endtask

  function automatic cb_hdr_t header_of(input int b);
    return
    '{
        slot: SLOT_W'(b % N_JOB_SLOTS),
        cb: '0,
        c: C_W'(1),
        k: K_W'(blk_k),
        k_idx: K_IDX_W'(blk_k_idx),
        filler: '0,
        harq_proc: '0,
        harq_mode: HM_NEW,
        tb_size: '0,
        out_addr: '0,
        last_cb: 1'b1
    }
    ;
  endfunction

  // input feed, back to back
  always @(posedge i_clk) begin
    int b;
    int n;
    if (!i_rst_n || !mats_valid) begin
      dec_valid  <= 1'b0;
      feed_block <= 0;
      feed_beat  <= 0;
    end else begin
      b = feed_block;
      n = feed_beat;
      if (dec_valid && dec_ready) begin
        if (dec_beat.last) begin
          b++;
          n = 0;
        end else begin
          n++;
        end
      end
      feed_block <= b;
      feed_beat  <= n;
      dec_valid  <= b < n_blocks;
      if (b < n_blocks) begin
        dec_hdr <= header_of(b);
        for (int j = 0; j < STEPS_PER_BEAT; j++) begin
          for (int d = 0; d < 3; d++) dec_beat.llr[j][d] <= llr[b][STEPS_PER_BEAT*n+j][d];
        end
        dec_beat.last <= (n == (blk_k + 4) / STEPS_PER_BEAT - 1);
      end
    end
  end

  // output collection
  always @(posedge i_clk) begin
    if (i_rst_n && err_valid) begin
      $display("ERROR: block %0d killed, slot %0d reason %0d", decode_block, err_slot, err_reason);
      errors++;
      $fwrite(fd_out, "%0d ERR %0d\n", decode_block, err_reason);
      decode_block <= decode_block + 1;
      block_start  <= cycle;
    end
    if (i_rst_n && bits_valid) begin
      if (decode_block >= n_blocks) begin
        $display("ERROR: output beyond the last block");
        errors++;
      end else begin
        if (bits_hdr.slot != SLOT_W'(decode_block % N_JOB_SLOTS) || bits_hdr.k != K_W'(blk_k)) begin
          $display("ERROR: block %0d header slot %0d k %0d", decode_block, bits_hdr.slot,
                   bits_hdr.k);
          errors++;
        end
        if (out_beat == 0) $fwrite(fd_out, "%0d ", decode_block);
        $fwrite(fd_out, "%04x", bits.bits);
        if (bits.last != (out_beat == blk_k / 16 - 1)) begin
          $display("ERROR: block %0d last flag at beat %0d", decode_block, out_beat);
          errors++;
        end
        out_beat++;
        if (bits.last) begin
          $fwrite(fd_out, " %0d %0d %0d %0d\n", result.crc_ok, result.all_zero, result.iterations,
                  cycle - block_start);
          if ((decode_block + 1) % 50 == 0)
            $display("%0d blocks out at cycle %0d", decode_block + 1, cycle);
          decode_block <= decode_block + 1;
          block_start <= cycle;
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
    block_start = 0;
    n_blocks = 0;
    read_vectors();
    fd_out  = $fopen("bler_out.txt", "w");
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
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
