module check_1r1w #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 1024,
    parameter bit MASK  = 1'b0
) (
    input  logic i_clk,
    output int   o_checks,
    output int   o_errors
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int CHUNKS = (WIDTH + 31) / 32;

  logic re = 1'b0;
  logic we = 1'b0;
  logic [ADDR_W-1:0] raddr = '0;
  logic [ADDR_W-1:0] waddr = '0;
  logic [WIDTH-1:0] wdata = '0;
  logic [WIDTH-1:0] wmask = '1;
  logic [WIDTH-1:0] rdata;
  logic [WIDTH-1:0] model[DEPTH];
  bit [DEPTH-1:0][WIDTH-1:0] written;
  logic [WIDTH-1:0] expected;
  logic [WIDTH-1:0] expected_bits;
  bit expected_valid = 1'b0;

  mh_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .MASK (MASK)
  ) u_view (
      .i_clk  (i_clk),
      .i_we   (we),
      .i_waddr(waddr),
      .i_wdata(wdata),
      .i_wmask(wmask),
      .i_re   (re),
      .i_raddr(raddr),
      .o_rdata(rdata)
  );

  // A read of the word written in the same cycle is left out. The platform does not say what a
  // register file returns there.
  always @(posedge i_clk) begin
    logic [CHUNKS*32-1:0] random;
    if (expected_valid) begin
      o_checks++;
      if ((rdata & expected_bits) != (expected & expected_bits)) begin
        o_errors++;
        if (o_errors < 5) begin
          $display("1r1w %0dx%0d: read %h, expected %h", DEPTH, WIDTH, rdata, expected);
        end
      end
    end
    if (re) begin
      expected = model[raddr];
      expected_bits = written[raddr];
      expected_valid = written[raddr] != '0 && !(we && waddr == raddr);
    end
    if (we) begin
      model[waddr]   = (model[waddr] & ~wmask) | (wdata & wmask);
      written[waddr] = written[waddr] | wmask;
    end
    for (int i = 0; i < CHUNKS; i++) random[i*32+:32] = $urandom();
    wmask <= MASK ? random[WIDTH-1:0] : '1;
    for (int i = 0; i < CHUNKS; i++) random[i*32+:32] = $urandom();
    re <= $urandom_range(0, 3) != 0;
    we <= $urandom_range(0, 1) != 0;
    raddr <= ADDR_W'($urandom_range(0, DEPTH - 1));
    waddr <= ADDR_W'($urandom_range(0, DEPTH - 1));
    wdata <= random[WIDTH-1:0];
  end

endmodule
