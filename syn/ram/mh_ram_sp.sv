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
  localparam int MAX_ROWS = 4;
  localparam longint HALO = 200;

  // one-port macros of the platform: words, bits, outline in units of 10 nm
  localparam int N_KINDS = 9;
  localparam int KIND_DEPTH[N_KINDS] = '{2048, 256, 256, 256, 128, 64, 64, 64, 64};
  localparam int KIND_WIDTH[N_KINDS] = '{39, 32, 34, 256, 64, 256, 21, 25, 28};
  localparam int KIND_X[N_KINDS] = '{2033, 836, 893, 3325, 1672, 3325, 551, 1311, 1463};
  localparam int KIND_Y[N_KINDS] = '{16660, 4200, 4200, 8400, 2160, 4680, 1120, 600, 600};

  // Every kind whose columns stay at most four macros deep is a candidate, and the one with the
  // smallest footprint wins, counted with the 2 um placement halo on each side. The deepest kind
  // is taken past four rows.
  function automatic int pick_kind();
    int best;
    longint best_area;
    best = 0;
    best_area = 0;
    for (int k = 0; k < N_KINDS; k++) begin
      int rows;
      int columns;
      longint area;
      rows = (DEPTH + KIND_DEPTH[k] - 1) / KIND_DEPTH[k];
      columns = (WIDTH + KIND_WIDTH[k] - 1) / KIND_WIDTH[k];
      area = longint'(rows * columns) * (longint'(KIND_X[k]) + 2 * HALO) *
          (longint'(KIND_Y[k]) + 2 * HALO);
      if ((rows <= MAX_ROWS || k == 0) && (best_area == 0 || area < best_area)) begin
        best = k;
        best_area = area;
      end
    end
    return best;
  endfunction

  localparam int KIND = pick_kind();
  localparam int MACRO_DEPTH = KIND_DEPTH[KIND];
  localparam int MACRO_WIDTH = KIND_WIDTH[KIND];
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

    // the macro is taken to hold its read data while not enabled or writing, as a compiled SRAM
    // does, so only the row select is registered here
    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) row_r <= row;
    end

    assign o_rdata = rdata_row[row_r][WIDTH-1:0];

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic enable;

      assign enable = i_en && (row == ROW_W'(r));

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        logic [MACRO_WIDTH-1:0] wdata;
        logic [MACRO_WIDTH-1:0] rdata;

        assign wdata = wdata_wide[c*MACRO_WIDTH+:MACRO_WIDTH];
        assign rdata_row[r][c*MACRO_WIDTH+:MACRO_WIDTH] = rdata;

        case (KIND)
          0: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (i_clk),
                .ce_in  (enable),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
          1: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (i_clk),
                .ce_in  (enable),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
          2: begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk    (i_clk),
                .ce_in  (enable),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
          3: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (i_clk),
                .ce_in  (enable),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
          4: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (i_clk),
                .ce_in  (enable),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
          5: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (i_clk),
                .ce_in  (enable),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
          6: begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk    (i_clk),
                .ce_in  (enable),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
          7: begin : g_64x25
            fakeram7_64x25 u_macro (
                .clk    (i_clk),
                .ce_in  (enable),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
          8: begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk    (i_clk),
                .ce_in  (enable),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
        endcase
      end
    end
  end

endmodule
