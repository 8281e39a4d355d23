module check_sp #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 1024
) (
    input  logic i_clk,
    output int   o_checks,
    output int   o_errors
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int CHUNKS = (WIDTH + 31) / 32;

  logic en = 1'b0;
  logic we = 1'b0;
  logic [ADDR_W-1:0] addr = '0;
  logic [WIDTH-1:0] wdata = '0;
  logic [WIDTH-1:0] rdata;
  logic [WIDTH-1:0] model[DEPTH];
  bit [DEPTH-1:0] written;
  logic [WIDTH-1:0] expected;
  bit expected_valid = 1'b0;

  mh_ram_sp #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_view (
      .i_clk  (i_clk),
      .i_en   (en),
      .i_we   (we),
      .i_addr (addr),
      .i_wdata(wdata),
      .o_rdata(rdata)
  );

  // the output must show the last read in every cycle, also after writes and idle cycles
  always @(posedge i_clk) begin
    logic [CHUNKS*32-1:0] random;
    if (expected_valid) begin
      o_checks++;
      if (rdata != expected) begin
        o_errors++;
        if (o_errors < 5)
          $display("sp %0dx%0d: read %h, expected %h", DEPTH, WIDTH, rdata, expected);
      end
    end
    if (en && we) begin
      model[addr]   = wdata;
      written[addr] = 1'b1;
    end else if (en) begin
      expected = model[addr];
      expected_valid = written[addr];
    end
    for (int i = 0; i < CHUNKS; i++) random[i*32+:32] = $urandom();
    en <= $urandom_range(0, 3) != 0;
    we <= $urandom_range(0, 1) != 0;
    addr <= ADDR_W'($urandom_range(0, DEPTH - 1));
    wdata <= random[WIDTH-1:0];
  end

endmodule
