module tb_bus_hold #(
    parameter int PAYLOAD_W = 8,
    parameter string CHANNEL = "ar"
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 i_valid,
    input logic                 i_ready,
    input logic [PAYLOAD_W-1:0] i_payload
);

  localparam int REPORT_LIMIT = 10;

  int errors = 0;
  int stalls = 0;
  logic held = 1'b0;
  logic [PAYLOAD_W-1:0] held_payload;

  // valid and payload stay put from the first offer until ready
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      held = 1'b0;
    end else begin
      if (held && (!i_valid || i_payload !== held_payload)) begin
        errors++;
        if (errors <= REPORT_LIMIT)
          $display(
              "TEST FAILED: %s valid %0b payload %h, held %h not yet taken",
              CHANNEL,
              i_valid,
              i_payload,
              held_payload
          );
      end
      held = i_valid && !i_ready;
      held_payload = i_payload;
      if (held) stalls++;
    end
  end

endmodule
