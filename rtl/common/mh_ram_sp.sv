module mh_ram_sp #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 1024,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  logic [WIDTH-1:0] mem_r[DEPTH];

`ifndef SYNTHESIS
  localparam int CHUNKS = (WIDTH + 31) / 32;

  // The contents at power-up are unknown, so a word never written reads as X, or as random data
  // in a two-state simulator. +ram_check_init=<n> makes such a read an assertion failure from
  // clock edge n on, which leaves out the cycles before the reset of the unit.
  bit [DEPTH-1:0] written;
  int check_from;
  int edges;
  logic checking;

  initial begin
    if (!$value$plusargs("ram_check_init=%d", check_from)) check_from = -1;
  end

  always @(posedge i_clk) edges <= edges + 1;

  assign checking = check_from >= 0 && edges >= check_from;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [WIDTH-1:0] unknown_word();
    logic [CHUNKS*32-1:0] word;
`ifdef VERILATOR
    for (int i = 0; i < CHUNKS; i++) word[i*32+:32] = $urandom();
`else
    word = 'x;
`endif
    return word[WIDTH-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */
`endif

  // read data appears one cycle after the enable and is held until the next read
`ifndef SYNTHESIS
  always_ff @(posedge i_clk) begin
    if (i_en) begin
      if (i_we) begin
        mem_r[i_addr]   <= i_wdata;
        written[i_addr] <= 1'b1;
      end else begin
        o_rdata <= written[i_addr] ? mem_r[i_addr] : unknown_word();
      end
    end
  end
`else
  always_ff @(posedge i_clk) begin
    if (i_en) begin
      if (i_we) mem_r[i_addr] <= i_wdata;
      else o_rdata <= mem_r[i_addr];
    end
  end
`endif

`ifndef SYNTHESIS
  a_read_written :
  assert property (@(posedge i_clk) i_en && !i_we && checking |-> written[i_addr]);
`endif

endmodule
