  // mh_ctl marks a slot killed in the cycle its kill goes out, and holds the mark until it admits
  // a new job into the slot, which it does only when no unit shows the slot busy
  localparam int SLOTS = mh_pkg::N_JOB_SLOTS;

  logic [SLOTS-1:0] killed_busy_r;

  always_ff @(posedge i_clk) killed_busy_r <= i_rst_n ? (i_killed & gold_o_busy) : '0;

  always_comb begin
    if (i_kill_valid) assume (i_killed[i_kill_slot]);
    assume ((killed_busy_r & ~i_killed) == '0);
  end

  // a write response answers an issued burst
  always_comb if (i_b_valid) assume (gold.track_valid_r[gold.track_head_r]);

  // the buffers lie outside the fault's cone, so they start equal and are proved equal
  logic buffers_equal;

  always_comb begin
    buffers_equal = 1'b1;
    for (int k = 0; k < 32; k++) buffers_equal &= (gold.u_buf.mem_r[k] == gate.u_buf.mem_r[k]);
    for (int k = 0; k < 4; k++) buffers_equal &= (gold.u_wq.mem_r[k] == gate.u_wq.mem_r[k]);
    for (int k = 0; k < 2; k++) buffers_equal &= (gold.u_wout.mem_r[k] == gate.u_wout.mem_r[k]);
    if (!started) assume (buffers_equal);
    else assert (buffers_equal);
  end

  // the kill mark of a queued track differs only while its slot is killed
  always_comb if (reset_seen) begin
    for (int n = 0; n < 8; n++) begin
      assert (gold.track_r[n].slot == gate.track_r[n].slot);
      assert (gold.track_r[n].job_last == gate.track_r[n].job_last);
      assert (gold.track_r[n].tb_crc_ok == gate.track_r[n].tb_crc_ok);
      assert (gold.track_r[n].cb_crc_ok == gate.track_r[n].cb_crc_ok);
      assert (gold.track_r[n].max_iterations == gate.track_r[n].max_iterations);
      assert (gold.track_r[n].all_zero == gate.track_r[n].all_zero);
      if (gold.track_valid_r[n] && gold.track_r[n].killed != gate.track_r[n].killed) begin
        assert (i_killed[gold.track_r[n].slot]);
      end
    end
  end
