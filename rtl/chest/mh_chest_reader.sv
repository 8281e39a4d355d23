module mh_chest_reader
  import mh_pkg::*;
  import mh_chest_pkg::*;
#(
    parameter bit REFERENCE = 1'b0
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_start,
    input  logic     [        CAR_W-1:0] i_carrier,
    input  logic     [         SF_W-1:0] i_subframe,
    input  logic     [         RB_W-1:0] i_rb_start,
    input  logic     [         RB_W-1:0] i_num_rb,
    input  logic                         i_abort,
    output logic                         o_rd_valid,
    output logic     [        CAR_W-1:0] o_rd_carrier,
    output logic     [ STORE_ADDR_W-1:0] o_rd_addr,
    output logic     [SYMBOL_SLOT_W-1:0] o_rd_slot,
    output logic     [         SF_W-1:0] o_rd_subframe,
    input  logic                         i_rd_grant,
    input  logic                         i_rd_data_valid,
    input  logic     [       WORD_W-1:0] i_rd_data,
    input  logic                         i_rd_tag_ok,
    output logic                         o_y_valid,
    input  logic                         i_y_ready,
    output chest_y_t                     o_y,
    output logic                         o_late,
    output logic                         o_active
);

  localparam int N_SYM = REFERENCE ? 2 : 12;
  localparam int FIFO_DEPTH = 4;
  localparam int CNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int LANE_IDX_W = 2;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_SETUP,
    ST_RUN
  } state_e;

  typedef struct packed {
    logic [SYM_W-1:0] ordinal;
    logic [WORD_IDX_W-1:0] word;
    logic last_word;
    logic last_job;
  } word_tag_t;

  typedef struct packed {
    word_tag_t tag;
    logic [WORD_W-1:0] data;
  } word_entry_t;

  state_e state_r;
  logic [CAR_W-1:0] carrier_r;
  logic [SF_W-1:0] subframe_r;
  logic [WORD_IDX_W-1:0] first_word_r;
  logic [WORD_IDX_W-1:0] words_r;
  logic [SYM_W-1:0] ordinal_r;
  logic [WORD_IDX_W-1:0] word_r;
  logic [STORE_ADDR_W-1:0] addr_r;
  logic [STORE_ADDR_W-1:0] next_addr_r;
  logic [SYMBOL_SLOT_W-1:0] slot_r;
  logic [SYMBOL_SLOT_W-1:0] next_slot_r;
  logic [SYMBOL_SLOT_W-1:0] half_base;
  logic [SYMBOL_SLOT_W-1:0] next_slot;

  logic [1:0] pending_r;
  word_tag_t pending_tag_r[2];
  logic late_now;
  logic flush;
  logic push;
  word_entry_t push_entry;
  logic fifo_ready;
  logic fifo_valid;
  logic fifo_pop;
  word_entry_t fifo_head;
  logic [CNT_W-1:0] fifo_count;
  logic [LANE_IDX_W-1:0] lane_r;
  logic [CNT_W-1:0] outstanding;
  logic last_request;
  logic y_fire;

  assign half_base = subframe_r[0] ? SYMBOL_SLOT_W'(N_SYMBOLS) : '0;
  assign next_slot = half_base + SYMBOL_SLOT_W'(air_symbol(ordinal_r + 1'b1, REFERENCE));
  assign last_request = (word_r == words_r - 1'b1) && (ordinal_r == SYM_W'(N_SYM - 1));

  // requests, limited by the space left in the word fifo
  assign outstanding = fifo_count + CNT_W'(pending_r[0]) + CNT_W'(pending_r[1]);
  assign o_rd_valid = (state_r == ST_RUN) && (outstanding < CNT_W'(FIFO_DEPTH)) && !i_abort;
  assign o_rd_carrier = carrier_r;
  assign o_rd_addr = addr_r;
  assign o_rd_slot = slot_r;
  assign o_rd_subframe = subframe_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
    end else if (i_abort || late_now) begin
      state_r <= ST_IDLE;
    end else begin
      case (state_r)
        ST_IDLE:  if (i_start) state_r <= ST_SETUP;
        ST_SETUP: state_r <= ST_RUN;
        ST_RUN:   if (i_rd_grant && last_request) state_r <= ST_IDLE;
        default:  state_r <= ST_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_IDLE && i_start) begin
      carrier_r <= i_carrier;
      subframe_r <= i_subframe;
      first_word_r <= WORD_IDX_W'(i_rb_start) + WORD_IDX_W'({i_rb_start, 1'b0});
      words_r <= WORD_IDX_W'(i_num_rb) + WORD_IDX_W'({i_num_rb, 1'b0});
      ordinal_r <= '0;
      word_r <= '0;
    end else if (state_r == ST_SETUP) begin
      slot_r <= half_base + SYMBOL_SLOT_W'(air_symbol('0, REFERENCE));
      addr_r <= slot_base(
          half_base + SYMBOL_SLOT_W'(air_symbol('0, REFERENCE))
      ) + STORE_ADDR_W'(first_word_r);
    end else if (o_rd_valid && i_rd_grant) begin
      if (word_r == words_r - 1'b1) begin
        word_r <= '0;
        ordinal_r <= ordinal_r + 1'b1;
        addr_r <= next_addr_r;
        slot_r <= next_slot_r;
      end else begin
        word_r <= word_r + 1'b1;
        addr_r <= addr_r + 1'b1;
      end
    end
    // at least three words per symbol, so this is ready before the symbol ends
    next_slot_r <= next_slot;
    next_addr_r <= slot_base(next_slot_r) + STORE_ADDR_W'(first_word_r);
  end

  // read return; a failed tag check on the last word of a symbol ends the job
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
    end else if (i_abort || late_now) begin
      pending_r <= '0;
    end else begin
      pending_r <= {pending_r[0], o_rd_valid && i_rd_grant};
    end
  end

  always_ff @(posedge i_clk) begin
    pending_tag_r[0].ordinal <= ordinal_r;
    pending_tag_r[0].word <= word_r;
    pending_tag_r[0].last_word <= (word_r == words_r - 1'b1);
    pending_tag_r[0].last_job <= last_request;
    pending_tag_r[1] <= pending_tag_r[0];
  end

  assign late_now = pending_r[1] && i_rd_data_valid && pending_tag_r[1].last_word && !i_rd_tag_ok;
  assign o_late = late_now && !i_abort;
  assign flush = i_abort || late_now;
  assign push = pending_r[1] && i_rd_data_valid && !flush;
  assign push_entry = '{tag: pending_tag_r[1], data: i_rd_data};

  mh_fifo #(
      .WIDTH($bits(word_entry_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_words (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n && !flush),
      .i_valid(push),
      .o_ready(fifo_ready),
      .i_data (push_entry),
      .o_valid(fifo_valid),
      .i_ready(fifo_pop),
      .o_data (fifo_head),
      .o_count(fifo_count)
  );

  // unpack four elements per word
  assign o_y_valid = fifo_valid && !flush;
  assign y_fire = o_y_valid && i_y_ready;
  assign fifo_pop = y_fire && (lane_r == LANE_IDX_W'(RE_PER_WORD - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) lane_r <= '0;
    else if (y_fire) lane_r <= lane_r + 1'b1;
  end

  always_comb begin
    o_y.ordinal = fifo_head.tag.ordinal;
    o_y.index = SC_W'({fifo_head.tag.word, lane_r});
    o_y.first = (fifo_head.tag.word == '0) && (lane_r == '0);
    o_y.last = fifo_head.tag.last_word && (lane_r == LANE_IDX_W'(RE_PER_WORD - 1));
    o_y.last_job = fifo_head.tag.last_job && (lane_r == LANE_IDX_W'(RE_PER_WORD - 1));
    {o_y.y_re, o_y.y_im} = fifo_head.data[LANE_W*lane_r+:LANE_W];
  end

  assign o_active = (state_r != ST_IDLE) || (pending_r != '0) || fifo_valid;

`ifndef SYNTHESIS
  a_fifo_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> fifo_ready);
  a_no_start_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_active);
  a_request_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_valid && !i_rd_grant |=> (o_rd_valid && $stable(
      o_rd_addr
  )) || i_abort || late_now);
`endif

endmodule
