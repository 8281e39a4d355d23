module mh_tdec_input_formal
  import mh_pkg::*;
  import mh_tdec_pkg::*;
#(
    parameter  int N_LANES   = 16,
    parameter  int IN_DEPTH  = 96,
    localparam int IN_ADDR_W = $clog2(IN_DEPTH)
) (
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic                        i_dec_valid,
    input cb_hdr_t                     i_dec_hdr,
    input dec_beat_t                   i_dec,
    input logic                        i_dec_restart,
    input logic                        i_inject,
    input logic                        i_kill_valid,
    input logic      [     SLOT_W-1:0] i_kill_slot,
    input logic      [N_JOB_SLOTS-1:0] i_killed,
    input logic                        i_release,
    input logic                        i_rd_en,
    input logic      [     LANE_W-1:0] i_rd_mask,
    input logic      [  IN_ADDR_W-1:0] i_rd_addr
);

  /* verilator lint_off UNUSEDSIGNAL */
  // only the load side is under proof
  logic                                               o_dec_ready;
  logic                                               o_injected;
  logic    [            1:0]                          o_full;
  cb_hdr_t [            1:0]                          o_hdr;
  logic    [            1:0]                          o_nonzero;
  logic    [            1:0]                          o_killed;
  llr_t    [            1:0][STEPS_PER_BEAT-1:0][2:0] o_tail;
  logic                                               o_dec_buf;
  logic    [    N_LANES-1:0][            IN_W:0]      o_word;
  logic    [N_JOB_SLOTS-1:0]                          o_busy;
  logic    [            1:0]                          o_used;
  /* verilator lint_on UNUSEDSIGNAL */

  mh_tdec_input #(
      .N_LANES (N_LANES),
      .IN_DEPTH(IN_DEPTH)
  ) dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_dec_valid  (i_dec_valid),
      .o_dec_ready  (o_dec_ready),
      .i_dec_hdr    (i_dec_hdr),
      .i_dec        (i_dec),
      .i_dec_restart(i_dec_restart),
      .i_inject     (i_inject),
      .i_inject_clear(1'b0),
      .o_injected   (o_injected),
      .i_kill_valid (i_kill_valid),
      .i_kill_slot  (i_kill_slot),
      .i_killed     (i_killed),
      .o_full       (o_full),
      .o_hdr        (o_hdr),
      .o_nonzero    (o_nonzero),
      .o_killed     (o_killed),
      .o_tail       (o_tail),
      .o_dec_buf    (o_dec_buf),
      .i_release    (i_release),
      .i_rd_en      (i_rd_en),
      .i_rd_mask    (i_rd_mask),
      .i_rd_addr    (i_rd_addr),
      .o_word       (o_word),
      .o_busy       (o_busy),
      .o_used       (o_used)
  );

  // Away from a bank end a beat adds four steps to the word being collected, so the collected
  // steps always fill a word and the arm that keeps a partial word is never taken. The inputs
  // are left free, so the property holds in every state, reachable or not.
  logic p_word_filled;

  assign p_word_filled = dut.bank_end || dut.total >= 4'(STEPS_PER_BEAT);

`ifdef FORMAL
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  always_comb begin
    assert (p_word_filled);
  end

  // both arms that are taken, a bank end that defers part of a word among them
  always_comb begin
    if (started_r && i_rst_n) begin
      cover (dut.data_beat && !dut.bank_end && dut.fill_base != '0);
      cover (dut.data_beat && dut.def_set);
    end
  end
`else
  a_word_filled :
  assert property (@(posedge i_clk) p_word_filled);
`endif

endmodule
