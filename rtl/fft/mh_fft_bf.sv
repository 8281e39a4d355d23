module mh_fft_bf
  import mh_fft_pkg::*;
#(
    parameter int DELAY  = 1024,
    parameter bit ROTATE = 1'b0
) (
    input  logic  i_clk,
    input  logic  i_rst_n,
    input  logic  i_valid,
    input  cplx_t i_data,
    output logic  o_valid,
    output cplx_t o_data
);

  localparam int SLOT_W = $clog2(DELAY);
  localparam int POS_W = SLOT_W + (ROTATE ? 2 : 1);
  localparam logic [SLOT_W-1:0] LAST_SLOT = SLOT_W'(DELAY - 1);
  localparam int SAMPLE_W = 2 * DATA_W;
  // deeper lines sit on one-port RAM, even and odd slots in separate banks
  localparam bit BANKED = DELAY > 256;

  typedef enum logic [1:0] {
    OP_IDLE,
    OP_EMIT,
    OP_BUTTERFLY
  } op_e;

  logic [POS_W-1:0] pos_r;
  logic [SLOT_W-1:0] flush_r;
  logic [SLOT_W-1:0] flush_nxt;
  logic pending_r;
  logic pending_nxt;

  logic [SLOT_W-1:0] slot;
  logic second_half;
  logic rotate_now;
  cplx_t operand;

  op_e op;
  logic store;
  logic rd_en;
  logic [SLOT_W-1:0] rd_addr;

  op_e op_b_r;
  logic store_b_r;
  logic [SLOT_W-1:0] slot_b_r;
  cplx_t operand_b_r;
  cplx_t stored;

  logic signed [DATA_W+1:0] sum_re;
  logic signed [DATA_W+1:0] sum_im;
  logic signed [DATA_W+1:0] diff_re;
  logic signed [DATA_W+1:0] diff_im;
  cplx_t sum;
  cplx_t diff;

  logic wr_en;
  cplx_t wr_data;
  logic emit_blocked;

  logic out_valid_r;
  cplx_t out_r;

  // input position
  assign slot = pos_r[SLOT_W-1:0];
  assign second_half = pos_r[SLOT_W];

  // multiply by -j in the last quarter of the rotating window
  if (ROTATE) begin : g_rotate
    assign rotate_now = pos_r[SLOT_W+1] && second_half;
  end else begin : g_no_rotate
    assign rotate_now = 1'b0;
  end

  always_comb begin
    operand = i_data;
    if (rotate_now) begin
      operand.re = i_data.im;
      operand.im = neg_sat(i_data.re);
    end
  end

  // operation of this cycle
  always_comb begin
    op = OP_IDLE;
    store = 1'b0;
    rd_en = 1'b0;
    rd_addr = flush_r;
    if (i_valid && second_half) begin
      op = OP_BUTTERFLY;
      rd_en = 1'b1;
      rd_addr = slot;
    end else if (i_valid) begin
      store = 1'b1;
      if (pending_r && flush_r == slot) begin
        op = OP_EMIT;
        rd_en = 1'b1;
      end
    end else if (pending_r && !emit_blocked) begin
      op = OP_EMIT;
      rd_en = 1'b1;
    end
  end

  // pending differences of the previous block
  always_comb begin
    flush_nxt   = flush_r;
    pending_nxt = pending_r;
    if (op == OP_EMIT) begin
      flush_nxt = flush_r + 1'b1;
      if (flush_r == LAST_SLOT) pending_nxt = 1'b0;
    end
    if (i_valid && second_half && slot == LAST_SLOT) begin
      flush_nxt   = '0;
      pending_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pos_r <= '0;
      flush_r <= '0;
      pending_r <= 1'b0;
      op_b_r <= OP_IDLE;
      store_b_r <= 1'b0;
    end else begin
      if (i_valid) pos_r <= pos_r + 1'b1;
      flush_r <= flush_nxt;
      pending_r <= pending_nxt;
      op_b_r <= op;
      store_b_r <= store;
    end
  end

  always_ff @(posedge i_clk) begin
    slot_b_r <= slot;
    operand_b_r <= operand;
  end

  // delay line
  if (BANKED) begin : g_banked
    localparam int BANK_W = SLOT_W - 1;

    logic [1:0] bank_en;
    logic [1:0] bank_we;
    logic [BANK_W-1:0] bank_addr[2];
    logic [SAMPLE_W-1:0] bank_rdata[2];
    logic rd_bank_r;

    // A write always goes to the slot before the one read in the same cycle, except behind a
    // gap, where an idle flush read may fall into the bank being written. That read waits a
    // cycle, which the flush pointer allows because it only has to stay at or ahead of slot.
    assign emit_blocked = wr_en && (flush_r[0] == slot_b_r[0]);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) rd_bank_r <= 1'b0;
      else if (rd_en) rd_bank_r <= rd_addr[0];
    end

    for (genvar b = 0; b < 2; b++) begin : g_bank
      assign bank_we[b]   = wr_en && (slot_b_r[0] == 1'(b));
      assign bank_en[b]   = bank_we[b] || (rd_en && (rd_addr[0] == 1'(b)));
      assign bank_addr[b] = bank_we[b] ? slot_b_r[SLOT_W-1:1] : rd_addr[SLOT_W-1:1];

      mh_ram_sp #(
          .WIDTH(SAMPLE_W),
          .DEPTH(DELAY / 2)
      ) u_ram (
          .i_clk  (i_clk),
          .i_en   (bank_en[b]),
          .i_we   (bank_we[b]),
          .i_addr (bank_addr[b]),
          .i_wdata(wr_data),
          .o_rdata(bank_rdata[b])
      );
    end

    assign stored = bank_rdata[rd_bank_r];
  end else begin : g_two_port
    assign emit_blocked = 1'b0;

    mh_ram_1r1w #(
        .WIDTH(SAMPLE_W),
        .DEPTH(DELAY)
    ) u_delay (
        .i_clk  (i_clk),
        .i_we   (wr_en),
        .i_waddr(slot_b_r),
        .i_wdata(wr_data),
        .i_re   (rd_en),
        .i_raddr(rd_addr),
        .o_rdata(stored)
    );
  end

  // butterfly
  assign sum_re  = (DATA_W + 2)'(stored.re) + (DATA_W + 2)'(operand_b_r.re);
  assign sum_im  = (DATA_W + 2)'(stored.im) + (DATA_W + 2)'(operand_b_r.im);
  assign diff_re = (DATA_W + 2)'(stored.re) - (DATA_W + 2)'(operand_b_r.re);
  assign diff_im = (DATA_W + 2)'(stored.im) - (DATA_W + 2)'(operand_b_r.im);
  assign sum.re  = half_sat(sum_re);
  assign sum.im  = half_sat(sum_im);
  assign diff.re = half_sat(diff_re);
  assign diff.im = half_sat(diff_im);

  assign wr_en   = store_b_r || op_b_r == OP_BUTTERFLY;
  assign wr_data = store_b_r ? operand_b_r : diff;

  // output register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) out_valid_r <= 1'b0;
    else out_valid_r <= op_b_r != OP_IDLE;
  end

  always_ff @(posedge i_clk) begin
    out_r <= (op_b_r == OP_EMIT) ? stored : sum;
  end

  assign o_valid = out_valid_r;
  assign o_data  = out_r;

`ifndef SYNTHESIS
  // a first-half sample never overtakes the flush pointer
  a_flush_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && !second_half && pending_r |-> flush_r >= slot);
  a_no_pending_in_second_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && second_half |-> !pending_r);
  a_one_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(store_b_r && op_b_r == OP_BUTTERFLY));
  if (BANKED) begin : g_bank_check
    a_banks_apart :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        rd_en && wr_en |-> rd_addr[0] != slot_b_r[0]);
  end
`endif

endmodule
