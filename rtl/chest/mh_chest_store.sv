module mh_chest_store
  import mh_pkg::*;
  import mh_chest_pkg::*;
(
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    input  logic                                          i_bin_valid,
    input  bin_t                                          i_bin,
    output logic                                          o_sf_valid,
    output sf_event_t                                     o_sf,
    output logic      [N_CARRIERS-1:0][         SF_W-1:0] o_newest_sf,
    output logic      [N_CARRIERS-1:0]                    o_newest_sf_valid,
    input  logic      [ N_READERS-1:0]                    i_rd_valid,
    input  logic      [ N_READERS-1:0][        CAR_W-1:0] i_rd_carrier,
    input  logic      [ N_READERS-1:0][ STORE_ADDR_W-1:0] i_rd_addr,
    input  logic      [ N_READERS-1:0][SYMBOL_SLOT_W-1:0] i_rd_slot,
    input  logic      [ N_READERS-1:0][         SF_W-1:0] i_rd_subframe,
    output logic      [ N_READERS-1:0]                    o_rd_grant,
    output logic      [ N_READERS-1:0]                    o_rd_data_valid,
    output logic      [ N_READERS-1:0][       WORD_W-1:0] o_rd_data,
    output logic      [ N_READERS-1:0]                    o_rd_tag_ok
);

  localparam int N_HALVES = 2;
  localparam int COUNT_W = 4;
  localparam int EVENT_DELAY = 2;

  // slot tags: subframe number and a valid bit
  logic [N_CARRIERS-1:0][SYMBOL_SLOTS-1:0][SF_W-1:0] tag_sf_r;
  logic [N_CARRIERS-1:0][SYMBOL_SLOTS-1:0] tag_valid_r;

  // subframe completion per carrier and half
  logic [N_CARRIERS-1:0][N_HALVES-1:0][SF_W-1:0] half_sf_r;
  logic [N_CARRIERS-1:0][N_HALVES-1:0] half_valid_r;
  logic [N_CARRIERS-1:0][N_HALVES-1:0][COUNT_W-1:0] half_count_r;
  logic [N_CARRIERS-1:0][N_HALVES-1:0] half_bad_r;
  logic [EVENT_DELAY-1:0] event_valid_r;
  sf_event_t event_r[EVENT_DELAY];

  // write combining
  logic [SYMBOL_SLOT_W-1:0] bin_slot;
  logic [STORE_ADDR_W-1:0] symbol_base_r;
  logic [RE_PER_WORD-2:0][LANE_W-1:0] lanes_r;
  logic write_valid_r;
  logic [CAR_W-1:0] write_carrier_r;
  logic [STORE_ADDR_W-1:0] write_addr_r;
  logic [WORD_W-1:0] write_data_r;

  logic [N_CARRIERS-1:0] ram_en;
  logic [N_CARRIERS-1:0] ram_we;
  logic [N_CARRIERS-1:0][STORE_ADDR_W-1:0] ram_addr;
  logic [N_CARRIERS-1:0][WORD_W-1:0] ram_rdata;

  logic [N_READERS-1:0] grant_r;
  logic [N_READERS-1:0][CAR_W-1:0] grant_carrier_r;
  logic [N_READERS-1:0][CAR_W-1:0] check_carrier_r;
  logic [N_READERS-1:0][SYMBOL_SLOT_W-1:0] check_slot_r;
  logic [N_READERS-1:0][SF_W-1:0] check_sf_r;

  assign bin_slot = i_bin.subframe[0] ? SYMBOL_SLOT_W'(N_SYMBOLS) + SYMBOL_SLOT_W'(i_bin.symbol) :
      SYMBOL_SLOT_W'(i_bin.symbol);

  // tags change with the first bin, at least three cycles before the first write of the slot
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_valid_r <= '0;
      o_newest_sf_valid <= '0;
    end else if (i_bin_valid && i_bin.first) begin
      tag_valid_r[i_bin.carrier][bin_slot] <= 1'b1;
      o_newest_sf_valid[i_bin.carrier] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_bin_valid && i_bin.first) begin
      tag_sf_r[i_bin.carrier][bin_slot] <= i_bin.subframe;
      o_newest_sf[i_bin.carrier] <= i_bin.subframe;
      symbol_base_r <= slot_base(bin_slot);
    end
  end

  // word assembly
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_valid_r <= 1'b0;
    end else begin
      write_valid_r <= i_bin_valid && (i_bin.sc[1:0] == 2'd3);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_bin_valid) begin
      if (i_bin.sc[1:0] != 2'd3) lanes_r[i_bin.sc[1:0]] <= {i_bin.re, i_bin.im};
      else begin
        write_data_r <= {i_bin.re, i_bin.im, lanes_r[2], lanes_r[1], lanes_r[0]};
        write_carrier_r <= i_bin.carrier;
        write_addr_r <= (i_bin.first ? slot_base(
            bin_slot
        ) : symbol_base_r) + STORE_ADDR_W'(i_bin.sc[SC_W-1:2]);
      end
    end
  end

  // subframe complete
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      half_valid_r <= '0;
      half_count_r <= '0;
      half_bad_r <= '0;
      event_valid_r <= '0;
    end else begin
      event_valid_r <= {event_valid_r[EVENT_DELAY-2:0], 1'b0};
      if (i_bin_valid) begin
        if (i_bin.first && !(half_valid_r[i_bin.carrier][i_bin.subframe[0]] &&
                             half_sf_r[i_bin.carrier][i_bin.subframe[0]] == i_bin.subframe)) begin
          half_valid_r[i_bin.carrier][i_bin.subframe[0]] <= 1'b1;
          half_count_r[i_bin.carrier][i_bin.subframe[0]] <= '0;
          half_bad_r[i_bin.carrier][i_bin.subframe[0]]   <= i_bin.bad;
        end else begin
          if (i_bin.bad) half_bad_r[i_bin.carrier][i_bin.subframe[0]] <= 1'b1;
          if (i_bin.last) begin
            half_count_r[i_bin.carrier][i_bin.subframe[0]] <=
                half_count_r[i_bin.carrier][i_bin.subframe[0]] + 1'b1;
            event_valid_r[0] <= (half_count_r[i_bin.carrier][i_bin.subframe[0]] ==
                                 COUNT_W'(N_SYMBOLS - 1));
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_bin_valid && i_bin.first) half_sf_r[i_bin.carrier][i_bin.subframe[0]] <= i_bin.subframe;
    event_r[0].carrier <= i_bin.carrier;
    event_r[0].subframe <= i_bin.subframe;
    event_r[0].bad <= half_bad_r[i_bin.carrier][i_bin.subframe[0]] || i_bin.bad;
    for (int d = 1; d < EVENT_DELAY; d++) event_r[d] <= event_r[d-1];
  end

  // the event follows the write of the last word
  assign o_sf_valid = event_valid_r[EVENT_DELAY-1];
  assign o_sf = event_r[EVENT_DELAY-1];

  // one ram per carrier; the write wins, then the data reader, then the estimation reader
  always_comb begin
    o_rd_grant = '0;
    for (int c = 0; c < N_CARRIERS; c++) begin
      ram_we[c]   = write_valid_r && (write_carrier_r == CAR_W'(c));
      ram_en[c]   = ram_we[c];
      ram_addr[c] = write_addr_r;
      if (!ram_we[c]) begin
        for (int r = N_READERS - 1; r >= 0; r--) begin
          if (!ram_en[c] && i_rd_valid[r] && i_rd_carrier[r] == CAR_W'(c)) begin
            ram_en[c] = 1'b1;
            ram_addr[c] = i_rd_addr[r];
            o_rd_grant[r] = 1'b1;
          end
        end
      end
    end
  end

  for (genvar c = 0; c < N_CARRIERS; c++) begin : g_ram
    mh_ram_sp #(
        .WIDTH(WORD_W),
        .DEPTH(STORE_DEPTH)
    ) u_ram (
        .i_clk(i_clk),
        .i_en(ram_en[c]),
        .i_we(ram_we[c]),
        .i_addr(ram_addr[c]),
        .i_wdata(write_data_r),
        .o_rdata(ram_rdata[c])
    );
  end

  // read return and tag check, both two cycles after the grant
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grant_r <= '0;
      o_rd_data_valid <= '0;
    end else begin
      grant_r <= o_rd_grant;
      o_rd_data_valid <= grant_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int r = 0; r < N_READERS; r++) begin
      grant_carrier_r[r] <= i_rd_carrier[r];
      check_carrier_r[r] <= i_rd_carrier[r];
      check_slot_r[r] <= i_rd_slot[r];
      check_sf_r[r] <= i_rd_subframe[r];
      o_rd_data[r] <= ram_rdata[grant_carrier_r[r]];
      o_rd_tag_ok[r] <= tag_valid_r[check_carrier_r[r]][check_slot_r[r]] &&
          (tag_sf_r[check_carrier_r[r]][check_slot_r[r]] == check_sf_r[r]);
    end
  end

`ifndef SYNTHESIS
  a_bins_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_bin_valid && !i_bin.last |=> !i_bin_valid || i_bin.sc == $past(
      i_bin.sc
  ) + 1'b1);
  a_first_at_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_bin_valid && i_bin.first |-> i_bin.sc == '0);
  a_symbol_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_bin_valid |-> i_bin.symbol < SYM_W'(N_SYMBOLS) && i_bin.sc < SC_W'(N_USED));
  a_one_grant_per_ram :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(o_rd_grant[READ_EST] && o_rd_grant[READ_DATA] &&
        i_rd_carrier[READ_EST] == i_rd_carrier[READ_DATA]));
`endif

endmodule
