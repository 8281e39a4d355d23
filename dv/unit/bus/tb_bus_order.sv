module tb_bus_order #(
    parameter int N = 4,
    parameter int PAYLOAD_W = 8,
    parameter string CHANNEL = "ar"
) (
    input logic                                i_clk,
    input logic                                i_rst_n,
    input logic [        N-1:0]                i_request,
    input logic [        N-1:0]                i_grant,
    input logic [        N-1:0][PAYLOAD_W-1:0] i_request_payload,
    input logic                                i_slot_free,
    input logic                                i_master_valid,
    input logic                                i_master_ready,
    input logic [PAYLOAD_W-1:0]                i_master_payload
);

  localparam int REPORT_LIMIT = 10;

  int errors = 0;
  int grants[N];
  int longest_wait[N];
  int waits[N];
  int last_winner = N - 1;
  logic [PAYLOAD_W-1:0] granted[$];

  initial begin
    for (int q = 0; q < N; q++) begin
      grants[q] = 0;
      longest_wait[q] = 0;
      waits[q] = 0;
    end
  end

  function automatic int round_robin(input logic [N-1:0] request, input int after);
    for (int step = 1; step <= N; step++) begin
      if (request[(after+step)%N]) return (after + step) % N;
    end
    return -1;
  endfunction

  function automatic int index_of(input logic [N-1:0] onehot);
    for (int q = 0; q < N; q++) if (onehot[q]) return q;
    return -1;
  endfunction

  function automatic void fail(input string text);
    errors++;
    if (errors <= REPORT_LIMIT) $display("TEST FAILED: %s %s", CHANNEL, text);
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_winner = N - 1;
      granted.delete();
      for (int q = 0; q < N; q++) waits[q] = 0;
    end else begin

      // a request taken in one cycle is offered on the master port from the next
      if (granted.size() != (i_master_valid ? 1 : 0))
        fail($sformatf(
             "master valid %0b with %0d granted requests not yet taken",
             i_master_valid,
             granted.size()
             ));
      if (i_master_valid && i_master_ready && granted.size() > 0) begin
        logic [PAYLOAD_W-1:0] expected;
        expected = granted.pop_front();
        if (i_master_payload !== expected)
          fail($sformatf("master payload %h, granted request %h", i_master_payload, expected));
      end

      // one grant, to a requester that asks, exactly when the channel can take it
      if (!$onehot0(i_grant) || (i_grant & ~i_request) != '0)
        fail($sformatf("grant %b with requests %b", i_grant, i_request));
      else if (i_slot_free && i_request != '0 && i_grant == '0)
        fail($sformatf("no grant with requests %b and the channel free", i_request));
      else if (!i_slot_free && i_grant != '0)
        fail($sformatf("grant %b while the channel is not free", i_grant));

      // round robin from the last winner
      if ($onehot(i_grant)) begin
        int winner;
        int expected;
        winner   = index_of(i_grant);
        expected = round_robin(i_request, last_winner);
        if (winner != expected)
          fail($sformatf(
               "grant to %0d with requests %b after %0d, round robin gives %0d",
               winner,
               i_request,
               last_winner,
               expected
               ));
        last_winner = winner;
        grants[winner]++;
        granted.push_back(i_request_payload[winner]);
      end

      // wait of a held request, counted in grants to others
      for (int q = 0; q < N; q++) begin
        if (i_request[q] && !i_grant[q]) begin
          if (i_grant != '0) waits[q]++;
          if (waits[q] > longest_wait[q]) longest_wait[q] = waits[q];
          if (waits[q] == N)
            fail($sformatf("requester %0d passed by %0d grants to others", q, waits[q]));
        end else begin
          waits[q] = 0;
        end
      end
    end
  end

endmodule
