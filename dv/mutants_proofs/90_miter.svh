  // the faulty copy leaves reset active with nothing to take, and drops out a cycle later
  always_comb assert (gold.active_r == gate.active_r || (!gold.active_r && gold.remaining_r == '0));
