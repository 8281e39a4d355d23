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

  localparam int FLOP_MAX_BITS = 4096;
  localparam int MACRO_DEPTH = (DEPTH > 256) ? 2048 : 256;
  localparam int MACRO_WIDTH = (DEPTH > 256) ? 39 : 32;
  localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int WIDE_W = COLUMNS * MACRO_WIDTH;

  if (WIDTH * DEPTH <= FLOP_MAX_BITS) begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) mem_r[i_addr] <= i_wdata;
        else o_rdata <= mem_r[i_addr];
      end
    end

  end else begin : g_macro
    logic [ADDR_W+MACRO_ADDR_W-1:0] addr_pad;
    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [ROW_W-1:0] row;
    logic [ROW_W-1:0] row_r;
    logic [WIDE_W-1:0] wdata_wide;
    logic [ROWS-1:0][WIDE_W-1:0] rdata_row;

    // address split
    assign addr_pad = {{MACRO_ADDR_W{1'b0}}, i_addr};
    assign macro_addr = addr_pad[MACRO_ADDR_W-1:0];
    assign row = (ROWS > 1) ? addr_pad[MACRO_ADDR_W+:ROW_W] : '0;
    assign wdata_wide = WIDE_W'(i_wdata);

    // the macro is taken to hold its read data while not enabled, as a compiled SRAM does,
    // so only the row select is registered here
    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) row_r <= row;
    end

    assign o_rdata = rdata_row[row_r][WIDTH-1:0];

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic enable;

      assign enable = i_en && (row == ROW_W'(r));

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        if (MACRO_DEPTH == 2048) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (i_clk),
              .ce_in  (enable),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata_wide[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (rdata_row[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (i_clk),
              .ce_in  (enable),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata_wide[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (rdata_row[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end
  end

endmodule
