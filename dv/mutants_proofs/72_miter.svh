  // groups are compared where they are taken or queued
  always_comb if (reset_seen) begin
    assert (!gold_o_llr_valid || gold_o_llr == gate_o_llr);
    assert (!gold.ctl_r[13].valid || gold.grp14_r == gate.grp14_r);
    for (int i = 0; i < 4; i++) assert (!gold.queue_valid_r[i] || gold.queue_r[i] == gate.queue_r[i]);
  end
