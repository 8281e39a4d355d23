module tb_tdec
  import mh_pkg::*;
  import mh_crc_pkg::*;
#(
    parameter int ENGINES = N_ENGINES
);

  localparam int MAX_BLOCKS = 192;
  localparam int MAX_STEPS = K_MAX + 4;
  localparam int CYCLE_LIMIT = 2000000;
  localparam int READY_PERCENT = 85;
  localparam int VALID_PERCENT = 90;
  localparam int EV_PARITY_INPUT = 1;
  localparam int EV_PARITY_EXT = 2;
  localparam int EV_KILL = 4;
  localparam int EV_KILL_LOAD = 5;
  localparam int EV_KILL_WAIT = 6;
  localparam int EV_RESTART = 7;
  localparam int EV_PARITY_SYS = 8;
  localparam int EV_KILL_LAST = 9;
  localparam int EV_SLOW_OUT = 10;
  localparam int EV_KILL_TAIL = 11;
  localparam int EV_WITHDRAW_INPUT = 12;
  localparam int EV_REARM_INPUT = 13;
  localparam int EV_WITHDRAW_EXT = 14;
  localparam int EV_REARM_EXT = 15;
  localparam int EV_STORE_INPUT = 16;
  localparam int EV_TIMED_INPUT = 17;
  localparam int EV_TIMED_REARM_INPUT = 18;
  localparam int EV_STORE_EXT = 19;
  localparam int EV_TIMED_EXT = 20;
  localparam int EV_TIMED_REARM_EXT = 21;
  localparam int EV_TIMED_NEXT_INPUT = 22;
  // memories named by a register write of the withdrawal cases
  localparam int MEM_NONE = 0;
  localparam int MEM_INPUT = 1;
  localparam int MEM_EXT = 2;
  // the armed write of a timed block: the first beat for the input memory, and the first
  // extrinsic write, found from the last beat, for the extrinsic memory
  localparam int TIMED_START = 12;
  localparam int TIMED_ARM_LEAD = 6;
  localparam int TIMED_GAP = 24;
  // output ready while a slow_out block leaves
  localparam int SLOW_READY_PERCENT = 4;
  // cycles into the second half-iteration before the systematic copy is corrupted, after the
  // last copy write of the first one
  localparam int SYS_FLIP_DELAY = 4;
  localparam int SYS_DEPTH = K_MAX / ENGINES;
  localparam int KILL_WAIT_DELAY = 8;
  // mh_ctl answers a decoder error with a kill of the job a few cycles later
  localparam int ERROR_KILL_DELAY = 4;
  // code of the decoder's S_END state, because Verilator can fail on a reference to the
  // enumeration constant through the instance of the four-engine build
  localparam logic [1:0] DEC_STATE_END = 2'd3;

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
  logic                           inject_clear;
  logic                           dut_inject_input;
  logic                           dut_inject_ext;
  logic                           dut_inject_clear;
  logic                           kill_valid;
  logic         [     SLOT_W-1:0] kill_slot;
  logic         [N_JOB_SLOTS-1:0] killed;
  logic                           admit;
  logic         [     SLOT_W-1:0] admit_slot;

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
  int                             blk_f1          [MAX_BLOCKS];
  int                             blk_f2          [MAX_BLOCKS];
  int                             blk_barrier     [MAX_BLOCKS];
  int                             blk_full_rate   [MAX_BLOCKS];
  int                             blk_kill_delay  [MAX_BLOCKS];
  int                             restart_beat    [MAX_BLOCKS];
  int                             restart_taken   [MAX_BLOCKS];
  int                             blk_slot        [MAX_BLOCKS];
  int                             blk_timing      [MAX_BLOCKS];
  logic         [      LLR_W-1:0] llr             [MAX_BLOCKS] [MAX_STEPS][3];
  logic         [      LLR_W-1:0] first_llr       [MAX_BLOCKS] [MAX_STEPS][3];
  qpp_t                           qpp_table       [ N_K_SIZES];

  // progress
  int                             cycle;
  int                             errors;
  int                             resolved        [MAX_BLOCKS];
  int                             load_done       [MAX_BLOCKS];
  int                             slot_block      [N_JOB_SLOTS];
  int                             out_beat        [MAX_BLOCKS];
  string                          out_words       [MAX_BLOCKS];
  int                             kill_queue      [$];
  int                             kill_due        [$];
  int                             accepted;
  logic                           full_rate;
  int                             fd_out;
  int                             slow_block;
  int                             kill_last_hits;
  int                             end_held_cycles;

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
      .N_ENGINES(ENGINES)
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
      .i_inject_input  (dut_inject_input),
      .i_inject_ext    (dut_inject_ext),
      .i_inject_clear  (dut_inject_clear),
      .o_injected_input(injected_input),
      .o_injected_ext  (injected_ext),
      .i_kill_valid    (kill_valid),
      .i_kill_slot     (kill_slot),
      .i_killed        (killed),
      .o_busy          (busy)
  );

  // register file stand-in, written only while no block of that size is in flight
  assign qpp = qpp_table[qpp_idx];

  initial i_clk = 1'b0;
  always #1 i_clk = ~i_clk;

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) begin
      $display("TEST FAILED: cycle watchdog at %0d", cycle);
      $fclose(fd_out);
      $finish;
    end
  end

  task automatic read_vectors();
    int fd;
    int v0;
    int v1;
    int v2;
    int steps;
    fd = $fopen("qpp.txt", "r");
    if (fd == 0) $fatal(1, "TEST FAILED: no qpp.txt");
    for (int i = 0; i < N_K_SIZES; i++) begin
      if ($fscanf(fd, "%d %d", v0, v1) != 2) $fatal(1, "TEST FAILED: qpp.txt line %0d", i);
      qpp_table[i] = '{f1: K_W'(v0), f2: K_W'(v1)};
    end
    $fclose(fd);
    fd = $fopen("tdec_blocks.txt", "r");
    if (fd == 0) $fatal(1, "TEST FAILED: no tdec_blocks.txt");
    if ($fscanf(fd, "%d", n_blocks) != 1 || n_blocks > MAX_BLOCKS)
      $fatal(1, "TEST FAILED: block count");
    for (int b = 0; b < n_blocks; b++) begin
      if ($fscanf(
              fd,
              "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
              blk_k[b],
              blk_k_idx[b],
              blk_c[b],
              blk_cb[b],
              blk_filler[b],
              blk_early[b],
              blk_cap[b],
              blk_scale[b],
              blk_watchdog[b],
              blk_event[b],
              blk_f1[b],
              blk_f2[b],
              blk_barrier[b],
              blk_full_rate[b],
              blk_kill_delay[b],
              restart_beat[b],
              restart_taken[b],
              blk_slot[b],
              blk_timing[b]
          ) != 19)
        $fatal(1, "TEST FAILED: header of block %0d", b);
      for (int s = 0; s < blk_k[b] + 4; s++) begin
        if ($fscanf(fd, "%d %d %d", v0, v1, v2) != 3)
          $fatal(1, "TEST FAILED: block %0d step %0d", b, s);
        llr[b][s][0] = LLR_W'(v0);
        llr[b][s][1] = LLR_W'(v1);
        llr[b][s][2] = LLR_W'(v2);
      end
      if (blk_event[b] == EV_RESTART) begin
        steps = STEPS_PER_BEAT * (restart_beat[b] + 1);
        for (int s = 0; s < steps; s++) begin
          if ($fscanf(fd, "%d %d %d", v0, v1, v2) != 3)
            $fatal(1, "TEST FAILED: first pass of block %0d", b);
          first_llr[b][s][0] = LLR_W'(v0);
          first_llr[b][s][1] = LLR_W'(v1);
          first_llr[b][s][2] = LLR_W'(v2);
        end
      end
    end
    $fclose(fd);
  endtask

  function automatic cb_hdr_t header_of(input int b);
    return
    '{
        slot: SLOT_W'(blk_slot[b]),
        cb: C_W'(blk_cb[b]),
        c: C_W'(blk_c[b]),
        k: K_W'(blk_k[b]),
        k_idx: K_IDX_W'(blk_k_idx[b]),
        filler: K_W'(blk_filler[b]),
        harq_proc: PROC_W'(b),
        harq_mode: HM_NEW,
        tb_size: TB_W'(blk_k[b]),
        out_addr: AXI_ADDR_W'(b),
        last_cb: blk_cb[b] == blk_c[b] - 1
    }
    ;
  endfunction

  function automatic int all_resolved(input int upto);
    for (int b = 0; b < upto; b++) if (resolved[b] == 0) return 0;
    return 1;
  endfunction

  // Register writes that the withdrawal cases place at a given cycle. Each withdraws the
  // injection held, and arms one in the memory named, as mh_regs presents a PARITY_INJECT write.
  int                             timed_write_at  [2] = '{-1, -1};
  int                             timed_write_mem [2] = '{MEM_NONE, MEM_NONE};
  int                             store_latency   [3] = '{-1, -1, -1};
  int                             accept_cycle;
  int                             input_reports   [$];
  int                             ext_reports     [$];

  function automatic logic timed_arm(input int mem);
    for (int w = 0; w < 2; w++)
    if (cycle == timed_write_at[w] && timed_write_mem[w] == mem) return 1'b1;
    return 1'b0;
  endfunction

  assign dut_inject_clear = inject_clear || cycle == timed_write_at[0] || cycle == timed_write_at[1];
  assign dut_inject_input = inject_input || timed_arm(MEM_INPUT);
  assign dut_inject_ext = inject_ext || timed_arm(MEM_EXT);

  always @(posedge i_clk) begin
    if (i_rst_n && injected_input) input_reports.push_back(cycle);
    if (i_rst_n && injected_ext) ext_reports.push_back(cycle);
  end

  task automatic register_write(input int mem);
    inject_clear = 1'b1;
    inject_input = mem == MEM_INPUT;
    inject_ext = mem == MEM_EXT;
    @(negedge i_clk);
    inject_clear = 1'b0;
    inject_input = 1'b0;
    inject_ext = 1'b0;
  endtask

  // the feed drives on the falling edge with blocking assignments, so the rising edge sees
  // stable values; nonblocking writes from this process were lost under Verilator's timing
  task automatic drain(input int b);
    while (!(all_resolved(b) && busy == '0)) @(negedge i_clk);
  endtask

  function automatic int kill_queued(input int slot);
    foreach (kill_queue[n]) if (kill_queue[n] == slot) return 1;
    return 0;
  endfunction

  // mh_ctl admits a job into a killed slot once the kill has gone out and no unit holds the
  // slot, and the admission ends the killed state
  task automatic admit_job(input int b);
    while (kill_queued(blk_slot[b]) || (killed[blk_slot[b]] && busy[blk_slot[b]])) begin
      @(negedge i_clk);
    end
    if (killed[blk_slot[b]]) begin
      admit = 1'b1;
      admit_slot = SLOT_W'(blk_slot[b]);
      @(negedge i_clk);
      admit = 1'b0;
    end
  endtask

  // one beat of four steps, offered until taken
  task automatic offer(input int b, input int beat, input logic first);
    int n_beats;
    int target;
    n_beats = (blk_k[b] + 4) / STEPS_PER_BEAT;
    while (!full_rate && $urandom_range(99) >= VALID_PERCENT) begin
      dec_valid = 1'b0;
      @(negedge i_clk);
    end
    target = accepted + 1;
    dec_valid = 1'b1;
    dec_hdr = header_of(b);
    for (int j = 0; j < STEPS_PER_BEAT; j++) begin
      for (int d = 0; d < 3; d++) begin
        dec_beat.llr[j][d] = first ? first_llr[b][STEPS_PER_BEAT*beat+j][d] :
            llr[b][STEPS_PER_BEAT*beat+j][d];
      end
    end
    dec_beat.last = !first && (beat == n_beats - 1);
    @(negedge i_clk);
    while (accepted != target) @(negedge i_clk);
    dec_valid = 1'b0;
  endtask

  // A timed block is loaded at full rate with the decoder idle, so its writes keep their cycle
  // from one block to the next. The store block of a memory finds its injected store from the
  // report of the write. The other blocks place a withdrawal, or a write that re-arms, at
  // blk_timing cycles from that store.
  task automatic timed_feed(input int b);
    int mem;
    int n_beats;
    int first;
    int anchor;
    int expected_at;
    int latency;
    int gap;
    int want[$];
    int reports[$];
    int others[$];
    bit calibrate;
    bit rearm;
    bit same;
    string seen;
    mem = blk_event[b] inside {EV_STORE_INPUT, EV_TIMED_INPUT, EV_TIMED_REARM_INPUT,
                               EV_TIMED_NEXT_INPUT} ? MEM_INPUT : MEM_EXT;
    calibrate = blk_event[b] inside {EV_STORE_INPUT, EV_STORE_EXT};
    rearm = blk_event[b] inside {EV_TIMED_REARM_INPUT, EV_TIMED_REARM_EXT, EV_TIMED_NEXT_INPUT};
    gap = blk_event[b] == EV_TIMED_NEXT_INPUT ? 1 : TIMED_GAP;
    n_beats = (blk_k[b] + 4) / STEPS_PER_BEAT;
    latency = store_latency[mem];
    if (!calibrate && latency < 0) begin
      $display("ERROR: block %0d: no injected store found to time the withdrawal from", b);
      errors++;
    end
    input_reports.delete();
    ext_reports.delete();
    full_rate = 1'b1;
    first = cycle + TIMED_START;
    anchor = mem == MEM_INPUT ? first : first + n_beats - 1;
    timed_write_at[0] = first - TIMED_ARM_LEAD;
    timed_write_mem[0] = mem;
    timed_write_at[1] = calibrate || latency < 0 ? -1 : anchor + latency + blk_timing[b];
    timed_write_mem[1] = rearm ? mem : MEM_NONE;
    while (cycle != first) @(negedge i_clk);

    // the input memory takes its first beat alone, gap cycles ahead of the second
    for (int n = 0; n < n_beats; n++) begin
      if (mem == MEM_INPUT && n == 1) while (cycle != first + gap) @(negedge i_clk);
      expected_at = mem == MEM_EXT || n == 0 ? first + n : first + gap + n - 1;
      offer(b, n, 1'b0);
      if (accept_cycle != expected_at) begin
        $display("ERROR: block %0d beat %0d offered for cycle %0d, taken at %0d", b, n,
                 expected_at, accept_cycle);
        errors++;
      end
    end
    full_rate = blk_full_rate[b] != 0;
    load_done[b] = cycle;
    while (resolved[b] == 0) @(negedge i_clk);
    repeat (4) @(negedge i_clk);
    timed_write_at[0] = -1;
    timed_write_at[1] = -1;

    reports = mem == MEM_INPUT ? input_reports : ext_reports;
    others = mem == MEM_INPUT ? ext_reports : input_reports;
    seen = "";
    foreach (reports[i]) seen = {seen, $sformatf(" %0d", reports[i] - anchor)};
    if (others.size() != 0) begin
      $display("ERROR: block %0d: injected write reported in the other memory", b);
      errors++;
    end
    if (calibrate) begin
      if (reports.size() == 1) store_latency[mem] = reports[0] - anchor;
      $display("timed %s: injected store %0d cycles after the %s beat was taken",
               mem == MEM_INPUT ? "input" : "ext", store_latency[mem],
               mem == MEM_INPUT ? "first" : "last");
      if (reports.size() != 1 || store_latency[mem] < 0 ||
          (mem == MEM_INPUT && store_latency[mem] + 2 >= TIMED_GAP)) begin
        $display("ERROR: block %0d: injected writes reported at%s, one needed to time the others",
                 b, seen);
        errors++;
        store_latency[mem] = -1;
      end
      return;
    end

    // A withdrawal before the store leaves it clean, and one in the store cycle or after it
    // leaves it flipped. A write that re-arms before the store leaves the store flipped, and
    // one in the store cycle arms the next write as well: the next beat of the input memory,
    // and the extrinsic write of the next step, one cycle later.
    want.delete();
    if (rearm || blk_timing[b] >= 0) want.push_back(latency);
    if (rearm && blk_timing[b] == 0) want.push_back(mem == MEM_INPUT ? gap + latency : latency + 1);
    same = reports.size() == want.size();
    foreach (want[i]) if (same && reports[i] - anchor != want[i]) same = 0;
    $display("timed %s block %0d, %s at store %0d, next write %0d later: injected writes reported at%s",
             mem == MEM_INPUT ? "input" : "ext", b, rearm ? "re-arm" : "withdrawal",
             blk_timing[b], mem == MEM_INPUT ? gap : 1, reports.size() != 0 ? seen : " none");
    if (!same) begin
      string expected;
      expected = "";
      foreach (want[i]) expected = {expected, $sformatf(" %0d", want[i])};
      $display("ERROR: block %0d: injected writes reported at%s, expected at%s", b,
               reports.size() != 0 ? seen : " none", want.size() != 0 ? expected : " none");
      errors++;
    end
  endtask

  task automatic feed(input int b);
    int n_beats;
    int taken;
    n_beats = (blk_k[b] + 4) / STEPS_PER_BEAT;
    if (blk_barrier[b] != 0) drain(b);
    full_rate = blk_full_rate[b] != 0;
    qpp_table[blk_k_idx[b]] = '{f1: K_W'(blk_f1[b]), f2: K_W'(blk_f2[b])};
    dec_cfg = '{
        iter_cap: 4'(blk_cap[b]),
        ext_scale: 4'(blk_scale[b]),
        early_stop: blk_early[b][0],
        watchdog: 20'(blk_watchdog[b])
    };
    admit_job(b);
    slot_block[blk_slot[b]] = b;
    @(negedge i_clk);
    if ($test$plusargs("verbose"))
      $display("block %0d fed from cycle %0d, busy %h", b, cycle, busy);

    // flipped parity on the first write of this block
    if (blk_event[b] == EV_PARITY_INPUT) begin
      inject_input = 1'b1;
      @(negedge i_clk);
      inject_input = 1'b0;
    end
    if (blk_event[b] == EV_PARITY_EXT) begin
      inject_ext = 1'b1;
      @(negedge i_clk);
      inject_ext = 1'b0;
    end

    // armed and withdrawn before the first write of the block, then armed again or not
    if (blk_event[b] inside {EV_WITHDRAW_INPUT, EV_REARM_INPUT, EV_WITHDRAW_EXT, EV_REARM_EXT})
    begin
      register_write(blk_event[b] inside {EV_WITHDRAW_INPUT, EV_REARM_INPUT} ? MEM_INPUT : MEM_EXT);
      repeat (3) @(negedge i_clk);
      register_write(MEM_NONE);
      repeat (3) @(negedge i_clk);
      if (blk_event[b] == EV_REARM_INPUT) register_write(MEM_INPUT);
      if (blk_event[b] == EV_REARM_EXT) register_write(MEM_EXT);
    end

    if (blk_event[b] inside {EV_STORE_INPUT, EV_TIMED_INPUT, EV_TIMED_REARM_INPUT,
                             EV_TIMED_NEXT_INPUT, EV_STORE_EXT, EV_TIMED_EXT, EV_TIMED_REARM_EXT})
    begin
      timed_feed(b);
      return;
    end

    // a discarded first pass from another codeword
    if (blk_event[b] == EV_RESTART) begin
      for (int n = 0; n < restart_beat[b]; n++) offer(b, n, 1'b1);
      if (blk_event[b-1] != EV_RESTART && !busy[blk_slot[b-1]]) begin
        $display("ERROR: block %0d restarted after its predecessor left the decoder", b);
        errors++;
      end
      taken = accepted;
      dec_restart = 1'b1;
      dec_valid = restart_taken[b] != 0;
      dec_hdr = header_of(b);
      for (int j = 0; j < STEPS_PER_BEAT; j++) begin
        for (int d = 0; d < 3; d++) begin
          dec_beat.llr[j][d] = first_llr[b][STEPS_PER_BEAT*restart_beat[b]+j][d];
        end
      end
      dec_beat.last = 1'b0;
      @(negedge i_clk);
      if ((accepted - taken) != restart_taken[b]) begin
        $display("ERROR: block %0d beats taken in the restart cycle %0d, planned %0d", b,
                 accepted - taken, restart_taken[b]);
        errors++;
      end
      dec_restart = 1'b0;
      dec_valid   = 1'b0;
    end

    if (blk_event[b] == EV_SLOW_OUT) slow_block = b;

    for (int n = 0; n < n_beats; n++) begin
      // the kill goes out in the cycle the last beat is offered
      if (blk_event[b] == EV_KILL_LAST && n == n_beats - 1) begin
        kill_queue.push_back(blk_slot[b]);
        kill_due.push_back(cycle);
        resolved[b] = 1;
        @(negedge i_clk);
        full_rate = 1'b1;
        offer(b, n, 1'b0);
        full_rate = blk_full_rate[b] != 0;
        return;
      end
      offer(b, n, 1'b0);
      // the rest of a block killed in its load never arrives
      if (blk_event[b] == EV_KILL_LOAD && n == n_beats / 2) begin
        kill_queue.push_back(blk_slot[b]);
        kill_due.push_back(cycle);
        resolved[b] = 1;
        return;
      end
      // the rest of the block is offered after its kill and must be discarded
      if (blk_event[b] == EV_KILL_TAIL && n == n_beats / 2) begin
        kill_queue.push_back(blk_slot[b]);
        kill_due.push_back(cycle);
        resolved[b] = 1;
        while (!killed[blk_slot[b]]) @(negedge i_clk);
        for (int rest = n + 1; rest < n_beats; rest++) offer(b, rest, 1'b0);
        return;
      end
    end
    load_done[b] = cycle;
    if ($test$plusargs("verbose"))
      $display("block %0d loaded at cycle %0d, busy %h", b, cycle, busy);
  endtask

  always @(posedge i_clk) begin
    if (!i_rst_n) accepted <= 0;
    else if (dec_valid && dec_ready) accepted <= accepted + 1;
    if (i_rst_n && dec_valid && dec_ready) accept_cycle <= cycle;
  end

  initial begin
    dec_valid = 1'b0;
    admit = 1'b0;
    admit_slot = '0;
    dec_restart = 1'b0;
    dec_beat = '0;
    dec_hdr = '0;
    dec_cfg = '0;
    inject_input = 1'b0;
    inject_ext = 1'b0;
    inject_clear = 1'b0;
    full_rate = 1'b0;
    slow_block = -1;
    kill_last_hits = 0;
    end_held_cycles = 0;
    errors = 0;
    cycle = 0;
    for (int b = 0; b < MAX_BLOCKS; b++) begin
      resolved[b] = 0;
      load_done[b] = 0;
      out_beat[b] = 0;
      out_words[b] = "";
    end
    read_vectors();
    fd_out  = $fopen("tdec_out.txt", "w");
`ifndef MH_TB_INTERNAL
    $display("netlist build: the systematic copy is not flipped, and the held end and input word");
    $display("checks are left out");
    for (int b = 0; b < n_blocks; b++)
    if (blk_event[b] == EV_PARITY_SYS) $fwrite(fd_out, "NOINJECT sys %0d\n", b);
`endif
    i_rst_n = 1'b0;
    repeat (5) @(posedge i_clk);
    i_rst_n <= 1'b1;
    while (!mats_valid) @(negedge i_clk);
    for (int b = 0; b < n_blocks; b++) feed(b);
    drain(n_blocks);
    repeat (20) @(negedge i_clk);
    if (busy != '0) begin
      $display("ERROR: busy %h after the last block", busy);
      errors++;
    end
    for (int b = 0; b < n_blocks; b++) begin
      if (blk_event[b] == EV_KILL_LAST && kill_last_hits == 0) begin
        $display("ERROR: no kill met the last beat of its block");
        errors++;
      end
`ifdef MH_TB_INTERNAL
      if (blk_event[b] == EV_SLOW_OUT && end_held_cycles == 0) begin
        $display("ERROR: no decoded block waited behind the slow output");
        errors++;
      end
`endif
    end
`ifdef MH_TB_INTERNAL
    $display("kill with the last beat %0d, decoded block held behind the output %0d cycles",
             kill_last_hits, end_held_cycles);
`else
    $display("kill with the last beat %0d", kill_last_hits);
`endif
    $fclose(fd_out);
    $display("%0d blocks in %0d cycles, %0d testbench errors", n_blocks, cycle, errors);
    if (errors == 0 && n_blocks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  // kills timed from the end of a block's load
  always @(posedge i_clk) begin
    for (int b = 0; b < n_blocks; b++) begin
      if (load_done[b] != 0 && resolved[b] == 0) begin
        if (blk_event[b] == EV_KILL && cycle == load_done[b] + blk_kill_delay[b]) begin
          kill_queue.push_back(blk_slot[b]);
          kill_due.push_back(cycle);
          resolved[b] = 1;
        end
        if (blk_event[b] == EV_KILL_WAIT && cycle == load_done[b] + KILL_WAIT_DELAY) begin
          if (b == 0 || !busy[blk_slot[b-1]]) begin
            $display("ERROR: block %0d loaded after its predecessor left the decoder", b);
            errors++;
          end
          kill_queue.push_back(blk_slot[b]);
          kill_due.push_back(cycle);
          resolved[b] = 1;
        end
      end
    end
  end

  // the killed state of mh_ctl rises with the kill and falls when a new job is admitted
  always @(posedge i_clk) begin
    int slot;
    if (!i_rst_n) begin
      kill_valid <= 1'b0;
      killed <= '0;
    end else begin
      if (admit) killed[admit_slot] <= 1'b0;
      if (kill_queue.size() > 0 && cycle >= kill_due[0]) begin
        slot = kill_queue.pop_front();
        void'(kill_due.pop_front());
        kill_valid <= 1'b1;
        kill_slot <= SLOT_W'(slot);
        killed[slot] <= 1'b1;
      end else begin
        kill_valid <= 1'b0;
      end
    end
  end

  // decoder errors
  always @(posedge i_clk) begin
    int b;
    if (i_rst_n && err_valid) begin
      b = slot_block[err_slot];
      $fwrite(fd_out, "%0d ERR %0d %0d\n", b, err_reason, cycle);
      if (resolved[b] != 0) begin
        $display("ERROR: decoder error for block %0d that has ended", b);
        errors++;
      end
      resolved[b] = 1;
      kill_queue.push_back(err_slot);
      kill_due.push_back(cycle + ERROR_KILL_DELAY);
    end
    if (i_rst_n && injected_input) $fwrite(fd_out, "INJECT input %0d\n", cycle);
    if (i_rst_n && injected_ext) $fwrite(fd_out, "INJECT ext %0d\n", cycle);
  end

`ifdef MH_TB_INTERNAL
  // A soft error in the systematic copy: once the block's second half-iteration reads, the
  // stored parity bit of lane 0 is flipped in every word, so its first read must fail.
  int sys_flip_count;
  bit sys_flipped[MAX_BLOCKS];

  initial sys_flip_count = 0;

  always @(negedge i_clk) begin
    int b;
    if (i_rst_n && u_dut.u_seq.rd_active_r && u_dut.u_seq.rd_half_r == 2) begin
      b = slot_block[u_dut.hdr_r.slot];
      if (blk_event[b] == EV_PARITY_SYS && !sys_flipped[b]) begin
        sys_flip_count++;
        if (sys_flip_count == SYS_FLIP_DELAY) begin
          for (int o = 0; o < SYS_DEPTH; o++) begin
            u_dut.u_core.u_sys.mem_r[o][LLR_W] = ~u_dut.u_core.u_sys.mem_r[o][LLR_W];
          end
          sys_flipped[b] = 1'b1;
          sys_flip_count = 0;
          $fwrite(fd_out, "INJECT sys %0d\n", cycle);
        end
      end
    end
  end
`endif

  // output collection
  always @(posedge i_clk) begin
    bits_ready <= full_rate ||
        ($urandom_range(99) < (slow_block >= 0 ? SLOW_READY_PERCENT : READY_PERCENT));
  end

`ifdef MH_TB_INTERNAL
  // concurrent form of the decoder input property of the formal proof (tdec_input)
  a_input_word_filled :
  assert property (@(posedge i_clk) u_dut.u_input.bank_end || u_dut.u_input.total >= 4'(STEPS_PER_BEAT));
`endif

  // reach of the kill_last and slow_out cases; the decoder's registers are read at the falling
  // edge, where they are stable
  always @(posedge i_clk) begin
    if (i_rst_n && kill_valid && dec_valid && dec_ready && dec_beat.last &&
        kill_slot == dec_hdr.slot)
      kill_last_hits++;
  end

`ifdef MH_TB_INTERNAL
  always @(negedge i_clk) begin
    if (i_rst_n && u_dut.state_r == DEC_STATE_END && u_dut.out_active_r) end_held_cycles++;
  end
`endif

  always @(posedge i_clk) begin
    int b;
    cb_hdr_t expected;
    if (i_rst_n && bits_valid && bits_ready) begin
      b = slot_block[bits_hdr.slot];
      expected = header_of(b);
      if (bits_hdr != expected) begin
        $display("ERROR: block %0d header %p, expected %p", b, bits_hdr, expected);
        errors++;
      end
      if (resolved[b] != 0 && out_beat[b] == 0) begin
        $display("ERROR: output for block %0d that has ended", b);
        errors++;
      end
      out_words[b] = {out_words[b], $sformatf("%04x", bits.bits)};
      out_beat[b]++;
      if (bits.last != (out_beat[b] == (blk_k[b] + 15) / 16)) begin
        $display("ERROR: block %0d last flag at beat %0d", b, out_beat[b]);
        errors++;
      end
      if (bits.last) begin
        if (b == slow_block) slow_block = -1;
        $fwrite(fd_out, "%0d OUT %0d %0d %0d %0d %0d %s\n", b, result.crc_ok, result.all_zero,
                result.iterations, cycle, out_beat[b], out_words[b]);
        resolved[b] = 1;
      end
    end
  end

endmodule
