  // sequencer-to-core order of the decoder, as mh_tdec asserts it on mh_tdec_seq
  localparam int LANES = $bits(i_in) / (mh_tdec_pkg::IN_W + 1);

  mh_tdec_pkg::rd_ctl_t rd;
  mh_tdec_pkg::fw_ctl_t fw;
  mh_tdec_pkg::bw_ctl_t bw;
  mh_tdec_pkg::fw_ctl_t fw_q;
  logic                 flushed_r;
  logic                 known_r;
  logic                 prologue_r;
  logic [127:0]         written_r;
  logic [1:0]           handoff_r;
  logic                 clean_step;

  assign rd = i_rd;
  assign fw = i_fw;
  assign bw = i_bw;
  assign clean_step = fw_q.valid && (known_r || fw_q.first) &&
      (i_mask == '0 || prologue_r || fw_q.pro_first);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) fw_q.valid <= 1'b0;
    else fw_q <= fw;
  end

  always_ff @(posedge i_clk) begin
    flushed_r <= !i_rst_n || i_flush;
    if (!i_rst_n || i_flush) begin
      known_r <= 1'b0;
      prologue_r <= 1'b0;
      written_r <= '0;
      handoff_r <= '0;
    end else begin
      if (fw_q.valid && fw_q.first) known_r <= 1'b1;
      if (fw_q.valid && fw_q.pro_first) prologue_r <= 1'b1;
      if (clean_step) written_r[{fw_q.slot, fw_q.pos}] <= 1'b1;
      if (clean_step && fw_q.handoff) handoff_r[fw_q.interleaved] <= 1'b1;
    end
  end

  // three window slots; a backward step reads only what a clean forward step wrote since the
  // last flush, and a prologue past the first iteration starts from a hand-off captured since
  always_comb begin
    if (rd.valid) assume (rd.slot < 2'd3);
    if (fw.valid) assume (fw.slot < 2'd3);
    if (bw.valid) assume (bw.slot < 2'd3);
    assume (bw.trained_slot < 2'd3);
    if (started && bw.valid) assume (written_r[{bw.slot, bw.pos}]);
    if (fw_q.valid && fw_q.pro_first && !fw_q.first_iter && i_mask != '0) begin
      assume (handoff_r[fw_q.interleaved]);
    end
  end

  // the registered backward step of the first cycle, taken from a step of this range
  always_comb assume (gold.b1_r.trained_slot < 2'd3);

  // every engine of a build of more than one runs
  if (LANES > 1) begin : g_all_lanes
    always_comb assume (i_mask == mh_tdec_pkg::LANE_W'(LANES - 1));
  end

  // The faulty copy repeats its last forward step in the cycle after a flush, so its forward
  // state, stored forward metrics and hand-off captures match only once rewritten.
  always_comb if (reset_seen) begin
    if (written_r != '0 || handoff_r != '0) begin
      assert (known_r);
      if (LANES > 1) assert (prologue_r);
    end
    assert (gold.f1_r.slot == gate.f1_r.slot && gold.f1_r.pos == gate.f1_r.pos &&
        gold.f1_r.first == gate.f1_r.first && gold.f1_r.pro_first == gate.f1_r.pro_first &&
        gold.f1_r.handoff == gate.f1_r.handoff && gold.f1_r.interleaved == gate.f1_r.interleaved &&
        gold.f1_r.first_iter == gate.f1_r.first_iter);
    if (!flushed_r) assert (gold.f1_r.valid == gate.f1_r.valid && gold.f1_r.valid == fw_q.valid);
    assert (gold.u_steps.mem_r == gate.u_steps.mem_r && gold.u_bnd.mem_r == gate.u_bnd.mem_r &&
        gold.u_ext.mem_r == gate.u_ext.mem_r);
    for (int a = 0; a < 96; a++) begin
      if (written_r[a]) assert (gold.u_alpha.mem_r[a] == gate.u_alpha.mem_r[a]);
    end
    for (int x = 0; x < 2; x++) begin
      if (handoff_r[x]) assert (gold.fwd_hand_r[x] == gate.fwd_hand_r[x]);
    end
  end

  // engine 0 starts from the known state, the others from the prologue
  for (genvar j = 0; j < LANES; j++) begin : g_lane_check
    always_comb if (reset_seen && (j == 0 ? known_r : prologue_r)) begin
      assert (gold.g_lane[j].u_lane.alpha_r == gate.g_lane[j].u_lane.alpha_r);
    end
  end
