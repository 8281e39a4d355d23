module mh_ram_1r1w #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 1024,
    parameter  bit MASK   = 1'b0,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic [ WIDTH-1:0] i_wmask = '1,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata
);

  localparam int FLOP_MAX_BITS = 4096;
  localparam int MACRO_DEPTH = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 : 128;
  localparam int MACRO_WIDTH = (DEPTH <= 32) ? 46 : 64;
  localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int WIDE_W = COLUMNS * MACRO_WIDTH;

  if (WIDTH * DEPTH <= FLOP_MAX_BITS) begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];

    if (MASK) begin : g_masked
      always_ff @(posedge i_clk) begin
        if (i_we) mem_r[i_waddr] <= (mem_r[i_waddr] & ~i_wmask) | (i_wdata & i_wmask);
      end
    end else begin : g_whole
      always_ff @(posedge i_clk) begin
        if (i_we) mem_r[i_waddr] <= i_wdata;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_re) o_rdata <= mem_r[i_raddr];
    end

  end else begin : g_macro
    logic [ADDR_W+MACRO_ADDR_W-1:0] waddr_pad;
    logic [ADDR_W+MACRO_ADDR_W-1:0] raddr_pad;
    logic [ROW_W-1:0] write_row;
    logic [ROW_W-1:0] read_row;
    logic [ROW_W-1:0] read_row_r;
    logic [WIDE_W-1:0] wdata_wide;
    logic [WIDE_W-1:0] wmask_wide;
    logic [ROWS-1:0][WIDE_W-1:0] rdata_row;

    // address split
    assign waddr_pad  = {{MACRO_ADDR_W{1'b0}}, i_waddr};
    assign raddr_pad  = {{MACRO_ADDR_W{1'b0}}, i_raddr};
    assign write_row  = (ROWS > 1) ? waddr_pad[MACRO_ADDR_W+:ROW_W] : '0;
    assign read_row   = (ROWS > 1) ? raddr_pad[MACRO_ADDR_W+:ROW_W] : '0;
    assign wdata_wide = WIDE_W'(i_wdata);
    assign wmask_wide = MASK ? WIDE_W'(i_wmask) : '1;

    // the macro is taken to hold its read data while not enabled, as a compiled register file
    // does, so only the row select is registered here
    always_ff @(posedge i_clk) begin
      if (i_re) read_row_r <= read_row;
    end

    assign o_rdata = rdata_row[read_row_r][WIDTH-1:0];

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic write_enable;
      logic read_enable;

      assign write_enable = i_we && (write_row == ROW_W'(r));
      assign read_enable  = i_re && (read_row == ROW_W'(r));

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        if (MACRO_DEPTH == 128) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .wclk     (i_clk),
              .rclk     (i_clk),
              .wen_in   (write_enable),
              .ren_in   (read_enable),
              .waddr_in (waddr_pad[MACRO_ADDR_W-1:0]),
              .raddr_in (raddr_pad[MACRO_ADDR_W-1:0]),
              .wdata_in (wdata_wide[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in (wmask_wide[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rdata_out(rdata_row[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO_DEPTH == 64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .wclk     (i_clk),
              .rclk     (i_clk),
              .wen_in   (write_enable),
              .ren_in   (read_enable),
              .waddr_in (waddr_pad[MACRO_ADDR_W-1:0]),
              .raddr_in (raddr_pad[MACRO_ADDR_W-1:0]),
              .wdata_in (wdata_wide[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in (wmask_wide[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rdata_out(rdata_row[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .wclk     (i_clk),
              .rclk     (i_clk),
              .wen_in   (write_enable),
              .ren_in   (read_enable),
              .waddr_in (waddr_pad[MACRO_ADDR_W-1:0]),
              .raddr_in (raddr_pad[MACRO_ADDR_W-1:0]),
              .wdata_in (wdata_wide[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in (wmask_wide[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rdata_out(rdata_row[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end
  end

endmodule
