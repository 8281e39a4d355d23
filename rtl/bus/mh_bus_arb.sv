module mh_bus_arb #(
    parameter int N = 4,
    localparam int IDX_W = $clog2(N)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [    N-1:0] i_request,
    input  logic             i_advance,
    output logic [    N-1:0] o_grant,
    output logic [IDX_W-1:0] o_grant_idx,
    output logic             o_any
);

  logic [IDX_W-1:0] last_r;

  // round robin, starting after the last winner
  always_comb begin
    o_grant = '0;
    o_grant_idx = '0;
    o_any = 1'b0;
    for (int step = 1; step <= N; step++) begin
      logic [IDX_W-1:0] candidate;
      candidate = last_r + IDX_W'(step);
      if (!o_any && i_request[candidate]) begin
        o_any = 1'b1;
        o_grant_idx = candidate;
        o_grant[candidate] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) last_r <= IDX_W'(N - 1);
    else if (i_advance && o_any) last_r <= o_grant_idx;
  end

  // index arithmetic wraps, so the requester count is a power of two
  if (N != (1 << IDX_W)) begin : g_bad_count
    $error("mh_bus_arb needs a power-of-two requester count");
  end

`ifndef SYNTHESIS
  a_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant));
  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_request) == '0);
`endif

endmodule
