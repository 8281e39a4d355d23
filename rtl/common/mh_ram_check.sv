module mh_ram_check #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 1024,
    parameter  bit MASK   = 1'b0,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    // the write mask counts only when MASK is set
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ WIDTH-1:0] i_wmask = '1,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic              o_known,
    output logic [ WIDTH-1:0] o_unknown
);

`ifndef SYNTHESIS
  localparam int CHUNKS = (WIDTH + 31) / 32;

  bit   [DEPTH-1:0] written;
  int               check_from;
  int               edges;
  logic             checking;

  // words written since power-up
  if (MASK) begin : g_bits
    // A masked word counts as written once every bit of it has been written.
    bit [WIDTH-1:0] written_bits[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_we) begin
        written_bits[i_waddr] <= written_bits[i_waddr] | i_wmask;
        written[i_waddr] <= &(written_bits[i_waddr] | i_wmask);
      end
    end
  end else begin : g_words
    always_ff @(posedge i_clk) begin
      if (i_we) written[i_waddr] <= 1'b1;
    end
  end

  assign o_known = written[i_raddr];

  // a fresh value after every read of a word never written
`ifdef VERILATOR
  // random data is drawn 32 bits at a time, and the bits above WIDTH are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CHUNKS*32-1:0] unknown_r;
  /* verilator lint_on UNUSEDSIGNAL */

  initial begin
    for (int i = 0; i < CHUNKS; i++) unknown_r[i*32+:32] = $urandom();
  end

  always @(posedge i_clk) begin
    if (i_re && !o_known) begin
      for (int i = 0; i < CHUNKS; i++) unknown_r[i*32+:32] <= $urandom();
    end
  end

  assign o_unknown = unknown_r[WIDTH-1:0];
`else
  assign o_unknown = 'x;
`endif

  // The contents at power-up are unknown, so a word never written reads as X, or as random data
  // in a two-state simulator. +ram_check_init=<n> makes such a read an assertion failure from
  // clock edge n on, which leaves out the cycles before the reset of the unit.
  initial begin
    if (!$value$plusargs("ram_check_init=%d", check_from)) check_from = -1;
  end

  always @(posedge i_clk) edges <= edges + 1;

  assign checking = check_from >= 0 && edges >= check_from;

  a_read_written :
  assert property (@(posedge i_clk) i_re && checking |-> written[i_raddr]);
`else
  assign o_known   = 1'b1;
  assign o_unknown = '0;
`endif

endmodule
