module mh_ingress_stream
  import mh_pkg::*;
  import mh_ingress_pkg::*;
#(
    parameter int CREDITS = 16
) (
    input  logic                                              i_clk,
    input  logic                                              i_rst_n,
    input  logic                                              i_order_valid,
    input  logic      [            CAR_W-1:0]                 i_order_carrier,
    output logic                                              o_order_pop,
    input  logic      [       N_CARRIERS-1:0]                 i_sym_valid,
    input  ring_sym_t [       N_CARRIERS-1:0]                 i_sym,
    output logic      [       N_CARRIERS-1:0]                 o_sym_pop,
    output logic      [       N_CARRIERS-1:0]                 o_rd_en,
    output logic      [      WORD_ADDR_W-1:0]                 o_rd_addr,
    input  logic      [       N_CARRIERS-1:0][4*SAMPLE_W-1:0] i_rd_data,
    input  logic      [$clog2(CREDITS+1)-1:0]                 i_space,
    input  logic                                              i_space_used,
    output logic                                              o_valid,
    output raw_smp_t                                          o_smp
);

  localparam int CREDIT_W = $clog2(CREDITS + 1);
  localparam logic [WORD_IDX_W-1:0] LAST_WORD = WORD_IDX_W'(WORDS_PER_SYMBOL - 1);

  // symbol being read
  logic busy_r;
  logic [CAR_W-1:0] carrier_r;
  logic slot_r;
  logic [SF_W-1:0] subframe_r;
  logic [SYM_W-1:0] symbol_r;
  logic bad_r;
  logic [PHASE_W-1:0] freq_r;
  logic [WORD_IDX_W-1:0] word_r;
  logic [PHASE_W-1:0] phase_r;
  logic [PHASE_W-1:0] freq2_r;
  logic rd_gap_r;
  logic [CREDIT_W-1:0] inflight_r;
  logic start;
  logic issue;

  // word returned by the ring
  logic data_valid_r;
  logic [CAR_W-1:0] data_carrier_r;
  logic [SF_W-1:0] data_subframe_r;
  logic [SYM_W-1:0] data_symbol_r;
  logic data_bad_r;
  logic [PHASE_W-1:0] data_freq_r;
  logic data_first_r;
  logic data_last_r;
  logic [PHASE_W-1:0] data_phase_r;
  logic [4*SAMPLE_W-1:0] word;

  // odd sample of the word
  logic hold_valid_r;
  raw_smp_t hold_r;
  raw_smp_t even;

  logic out_valid_r;
  raw_smp_t out_r;

  // take the oldest complete symbol
  assign start = !busy_r && i_order_valid;
  assign o_order_pop = start;

  // two samples per read, at most one read every other cycle
  assign issue = busy_r && !rd_gap_r && 32'(inflight_r) + 2 <= 32'(i_space);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r   <= 1'b0;
      rd_gap_r <= 1'b0;
      word_r   <= '0;
    end else begin
      rd_gap_r <= issue;
      if (start) begin
        busy_r <= 1'b1;
        word_r <= '0;
      end else if (issue) begin
        word_r <= word_r + 1'b1;
        if (word_r == LAST_WORD) busy_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      carrier_r <= i_order_carrier;
      slot_r <= i_sym[i_order_carrier].slot;
      subframe_r <= i_sym[i_order_carrier].subframe;
      symbol_r <= i_sym[i_order_carrier].symbol;
      bad_r <= i_sym[i_order_carrier].bad;
      freq_r <= i_sym[i_order_carrier].freq;
      phase_r <= i_sym[i_order_carrier].phase;
      freq2_r <= i_sym[i_order_carrier].freq << 1;
    end else if (issue) begin
      phase_r <= phase_r + freq2_r;
    end
  end

  always_comb begin
    o_rd_en   = '0;
    o_sym_pop = '0;
    if (issue) begin
      o_rd_en[carrier_r] = 1'b1;
      if (word_r == LAST_WORD) o_sym_pop[carrier_r] = 1'b1;
    end
  end

  assign o_rd_addr = {slot_r, word_r};

  // samples issued and not yet in the output buffer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) inflight_r <= '0;
    else
      inflight_r <= inflight_r + (issue ? CREDIT_W'(2) : '0) - (i_space_used ? CREDIT_W'(1) : '0);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) data_valid_r <= 1'b0;
    else data_valid_r <= issue;
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      data_carrier_r <= carrier_r;
      data_subframe_r <= subframe_r;
      data_symbol_r <= symbol_r;
      data_bad_r <= bad_r;
      data_freq_r <= freq_r;
      data_first_r <= word_r == '0;
      data_last_r <= word_r == LAST_WORD;
      data_phase_r <= phase_r;
    end
  end

  // unpack, even sample first
  assign word = i_rd_data[data_carrier_r];

  always_comb begin
    even.carrier = data_carrier_r;
    even.subframe = data_subframe_r;
    even.symbol = data_symbol_r;
    even.bad = data_bad_r;
    even.first = data_first_r;
    even.last = 1'b0;
    even.phase = data_phase_r;
    even.data = word[2*SAMPLE_W-1:0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_valid_r <= 1'b0;
      out_valid_r  <= 1'b0;
    end else begin
      hold_valid_r <= data_valid_r;
      out_valid_r  <= data_valid_r || hold_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (data_valid_r) begin
      hold_r <= even;
      hold_r.first <= 1'b0;
      hold_r.last <= data_last_r;
      hold_r.phase <= data_phase_r + data_freq_r;
      hold_r.data <= word[4*SAMPLE_W-1:2*SAMPLE_W];
    end
    out_r <= data_valid_r ? even : hold_r;
  end

  assign o_valid = out_valid_r;
  assign o_smp   = out_r;

`ifndef SYNTHESIS
  a_symbol_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> i_sym_valid[i_order_carrier]);
  a_no_overlap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(data_valid_r && hold_valid_r));
  a_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(inflight_r) <= CREDITS);
`endif

endmodule
