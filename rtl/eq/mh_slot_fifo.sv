module mh_slot_fifo
  import mh_pkg::*;
#(
    parameter  int WIDTH = 32,
    parameter  int DEPTH = 4,
    localparam int CNT_W = $clog2(DEPTH + 1)
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_valid,
    output logic                   o_ready,
    input  logic [      WIDTH-1:0] i_data,
    input  logic [     SLOT_W-1:0] i_slot,
    output logic                   o_valid,
    input  logic                   i_ready,
    output logic [      WIDTH-1:0] o_data,
    output logic [      CNT_W-1:0] o_count,
    input  logic                   i_kill_valid,
    input  logic [     SLOT_W-1:0] i_kill_slot,
    output logic [N_JOB_SLOTS-1:0] o_busy
);

  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [SLOT_W-1:0] slot_r[DEPTH];
  logic [DEPTH-1:0] live_r;
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [CNT_W-1:0] count_r;
  logic head_kill;
  logic push;
  logic pop;

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // a head entry that is dead, or killed in this cycle, is dropped without a transfer
  assign head_kill = i_kill_valid && (slot_r[rd_ptr_r] == i_kill_slot);
  assign o_ready = (count_r != CNT_W'(DEPTH));
  assign o_valid = (count_r != '0) && live_r[rd_ptr_r] && !head_kill;
  assign o_data = mem_r[rd_ptr_r];
  assign o_count = count_r;
  assign push = i_valid && o_ready;
  assign pop = (count_r != '0) && (!live_r[rd_ptr_r] || (o_valid && i_ready));

  always_ff @(posedge i_clk) begin
    if (push) begin
      mem_r[wr_ptr_r]  <= i_data;
      slot_r[wr_ptr_r] <= i_slot;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
      live_r   <= '0;
    end else begin
      if (push) wr_ptr_r <= next_ptr(wr_ptr_r);
      if (pop) rd_ptr_r <= next_ptr(rd_ptr_r);
      case ({
        push, pop
      })
        2'b10:   count_r <= count_r + 1'b1;
        2'b01:   count_r <= count_r - 1'b1;
        default: ;
      endcase
      for (int i = 0; i < DEPTH; i++) begin
        if (i_kill_valid && slot_r[i] == i_kill_slot) live_r[i] <= 1'b0;
      end
      if (pop) live_r[rd_ptr_r] <= 1'b0;
      if (push) live_r[wr_ptr_r] <= !(i_kill_valid && i_slot == i_kill_slot);
    end
  end

  // slots held
  always_comb begin
    o_busy = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (live_r[i]) o_busy[slot_r[i]] = 1'b1;
    end
  end

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= CNT_W'(DEPTH));
  a_no_push_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> o_ready);
  a_data_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready |=> (o_valid && $stable(
      o_data
  )) || i_kill_valid);
`endif

endmodule
