module tb_mh_harq_table_formal;
  import mh_pkg::*;

  localparam int CYCLES = 60000;
  localparam int N_USED_SLOTS = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  logic acq_valid;
  harq_acq_t acq;
  logic rel_valid;
  harq_rel_t rel;
  logic [N_JOB_SLOTS-1:0] fetch_error;
  logic [N_JOB_SLOTS-1:0] write_error;
  logic mark_valid;
  logic [PROC_W-1:0] mark_proc;
  logic cmd_valid;
  logic [PROC_W-1:0] cmd_proc;
  proc_cmd_e cmd_op;
  logic [PROC_W-1:0] track_proc;

  mh_harq_table_formal u_formal (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_acq_valid(acq_valid),
      .i_acq(acq),
      .i_rel_valid(rel_valid),
      .i_rel(rel),
      .i_fetch_error(fetch_error),
      .i_write_error(write_error),
      .i_mark_valid(mark_valid),
      .i_mark_proc(mark_proc),
      .i_cmd_valid(cmd_valid),
      .i_cmd_proc(cmd_proc),
      .i_cmd_op(cmd_op),
      .i_track_proc(track_proc)
  );

  // two processes share the traffic, so acquires collide
  function automatic logic [PROC_W-1:0] pick_proc();
    return $urandom_range(0, 1) == 0 ? track_proc : track_proc ^ PROC_W'(1);
  endfunction

  // slot state: free, waiting for its answer, or holding a process
  logic [N_USED_SLOTS-1:0] slot_used;
  logic [N_USED_SLOTS-1:0] slot_held;
  logic [PROC_W-1:0] slot_proc[N_USED_SLOTS];
  int granted;
  int refused;
  int released;
  int cycle;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acq_valid  <= 1'b0;
      rel_valid  <= 1'b0;
      mark_valid <= 1'b0;
      cmd_valid  <= 1'b0;
      slot_used  <= '0;
      slot_held  <= '0;
    end else begin
      logic [N_USED_SLOTS-1:0] used;
      logic [N_USED_SLOTS-1:0] held;
      used = slot_used;
      held = slot_held;

      // answers
      if (u_formal.o_acq_rsp_valid) begin
        if (u_formal.o_acq_rsp.result == ACQ_GRANTED) held[u_formal.o_acq_rsp.slot] = 1'b1;
        else used[u_formal.o_acq_rsp.slot] = 1'b0;
      end

      // acquire
      if (acq_valid && u_formal.o_acq_ready) begin
        used[acq.slot] = 1'b1;
        slot_proc[acq.slot] <= acq.harq_proc;
      end
      if (!acq_valid || u_formal.o_acq_ready) begin
        int slot;
        slot = $urandom_range(0, N_USED_SLOTS - 1);
        acq_valid <= !used[slot] && $urandom_range(0, 2) == 0;
        acq.slot <= SLOT_W'(slot);
        acq.harq_proc <= pick_proc();
        acq.ndi <= 1'($urandom);
        acq.tb_size <= $urandom_range(0, 1) == 0 ? TB_W'(1000) : TB_W'(2000);
      end

      // release by the holder; the table asserts that no other job releases
      if (rel_valid && u_formal.o_rel_ready) begin
        used[rel.slot] = 1'b0;
        held[rel.slot] = 1'b0;
      end
      if (!rel_valid || u_formal.o_rel_ready) begin
        int slot;
        slot = $urandom_range(0, N_USED_SLOTS - 1);
        rel_valid <= held[slot] && $urandom_range(0, 3) == 0;
        rel.slot <= SLOT_W'(slot);
        rel.harq_proc <= slot_proc[slot];
        rel.invalidate <= $urandom_range(0, 7) == 0;
      end

      slot_used <= used;
      slot_held <= held;

      // error marks and host commands, only when there is room
      mark_valid <= u_formal.dut.mark_count < 3'd3 && $urandom_range(0, 15) == 0;
      mark_proc <= pick_proc();
      cmd_valid <= u_formal.o_init_done && !u_formal.dut.cmd_pending_r && !cmd_valid &&
          $urandom_range(
          0, 15
      ) == 0;
      cmd_proc <= pick_proc();
      cmd_op <= proc_cmd_e'($urandom_range(0, 3));
    end
  end

  always_ff @(posedge clk) begin
    fetch_error <= {$urandom, $urandom} & {$urandom, $urandom} & {$urandom, $urandom};
    write_error <= {$urandom, $urandom} & {$urandom, $urandom} & {$urandom, $urandom};
  end

  always_ff @(posedge clk) begin
    if (rst_n && u_formal.granted) granted <= granted + 1;
    if (rst_n && u_formal.busy) refused <= refused + 1;
    if (rst_n && u_formal.owner_release) released <= released + 1;
  end

  initial begin
    granted = 0;
    refused = 0;
    released = 0;
    track_proc = PROC_W'($urandom);
    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      // reset at the start and once under traffic
      rst_n = !(cycle < 4 || (cycle >= 30000 && cycle < 30002));
    end
    if (granted < 200 || refused < 200 || released < 200) begin
      $display(
          "TEST FAILED: too little traffic on process %0d (%0d granted, %0d busy, %0d released)",
          track_proc, granted, refused, released);
    end else begin
      $display("process %0d: %0d granted, %0d busy, %0d released", track_proc, granted, refused,
               released);
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
