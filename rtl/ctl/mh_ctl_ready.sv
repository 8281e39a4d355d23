module mh_ctl_ready
  import mh_pkg::*;
  import mh_ctl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // subframe events
    input  logic                    i_sf_valid,
    input  sf_event_t               i_sf,
    output logic      [READY_W-1:0] o_sf_entry,
    input  logic                    i_bad_valid,
    input  logic      [  CAR_W-1:0] i_bad_carrier,
    input  logic      [   SF_W-1:0] i_bad_subframe,

    // state of one subframe at admission
    input  logic [  CAR_W-1:0] i_lookup_carrier,
    input  logic [   SF_W-1:0] i_lookup_subframe,
    output logic               o_lookup_ready,
    output logic [READY_W-1:0] o_lookup_entry,
    output logic               o_lookup_bad,

    // oldest entry that has a waiting job
    input  logic [N_READY-1:0] i_waiting,
    output logic               o_pick_valid,
    output logic [READY_W-1:0] o_pick
);

  localparam int N_ENTRY = 2;

  logic [   N_READY-1:0]              valid_r;
  logic [   N_READY-1:0]              bad_r;
  logic [   N_READY-1:0][   SF_W-1:0] sf_r;
  // older_r[i][j]: entry i became ready before entry j
  logic [   N_READY-1:0][N_READY-1:0] older_r;
  logic [N_CARRIERS-1:0]              wptr_r;
  logic [   N_READY-1:0]              bad_valid_r;
  logic [   N_READY-1:0][   SF_W-1:0] bad_sf_r;
  logic [N_CARRIERS-1:0]              bad_wptr_r;
  logic [   N_READY-1:0]              oldest;
  logic [   READY_W-1:0]              bad_entry;

  // the new entry replaces the carrier's older one
  assign o_sf_entry = {i_sf.carrier, wptr_r[i_sf.carrier]};
  assign bad_entry  = {i_bad_carrier, bad_wptr_r[i_bad_carrier]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      bad_r <= '0;
      sf_r <= '0;
      older_r <= '0;
      wptr_r <= '0;
      bad_valid_r <= '0;
      bad_sf_r <= '0;
      bad_wptr_r <= '0;
    end else begin
      if (i_sf_valid) begin
        valid_r[o_sf_entry] <= 1'b1;
        bad_r[o_sf_entry] <= i_sf.bad;
        sf_r[o_sf_entry] <= i_sf.subframe;
        wptr_r[i_sf.carrier] <= !wptr_r[i_sf.carrier];
        for (int i = 0; i < N_READY; i++) begin
          older_r[i][o_sf_entry] <= (i != int'(o_sf_entry));
          older_r[o_sf_entry][i] <= 1'b0;
        end
      end
      if (i_bad_valid) begin
        bad_valid_r[bad_entry] <= 1'b1;
        bad_sf_r[bad_entry] <= i_bad_subframe;
        bad_wptr_r[i_bad_carrier] <= !bad_wptr_r[i_bad_carrier];
      end
    end
  end

  always_comb begin
    o_lookup_ready = 1'b0;
    o_lookup_entry = '0;
    o_lookup_bad   = 1'b0;
    for (int k = 0; k < N_ENTRY; k++) begin
      logic [READY_W-1:0] e;
      e = {i_lookup_carrier, 1'(k)};
      if (valid_r[e] && (sf_r[e] == i_lookup_subframe)) begin
        if (bad_r[e]) o_lookup_bad = 1'b1;
        else begin
          o_lookup_ready = 1'b1;
          o_lookup_entry = e;
        end
      end
      if (bad_valid_r[e] && (bad_sf_r[e] == i_lookup_subframe)) o_lookup_bad = 1'b1;
    end
  end

  function automatic logic [N_READY-1:0] older_than(input int e);
    for (int i = 0; i < N_READY; i++) older_than[i] = older_r[i][e] && (i != e);
  endfunction

  always_comb begin
    o_pick = '0;
    for (int e = 0; e < N_READY; e++) begin
      oldest[e] = i_waiting[e] && !(|(i_waiting & older_than(e)));
      if (oldest[e]) o_pick = o_pick | READY_W'(e);
    end
    o_pick_valid = |i_waiting;
  end

`ifndef SYNTHESIS
  a_oldest_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pick_valid |-> $onehot(oldest));
  a_waiting_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_waiting & ~valid_r) == '0);
`endif

endmodule
