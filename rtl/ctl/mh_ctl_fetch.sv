module mh_ctl_fetch
  import mh_pkg::*;
  import mh_ctl_pkg::*;
#(
    parameter int DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // fetch permission and slot credit
    input  logic i_run,
    input  logic i_credit,
    output logic o_take,

    // descriptor ring
    input  logic [ AXI_ADDR_W-1:0] i_desc_base,
    input  logic [RING_SIZE_W-1:0] i_desc_size,
    input  logic [ RING_IDX_W-1:0] i_desc_prod,
    output logic [ RING_IDX_W-1:0] o_desc_cons,

    // read half of the bus requester port
    output logic                  o_ar_valid,
    input  logic                  i_ar_ready,
    output logic [AXI_ADDR_W-1:0] o_ar_addr,
    output logic [           7:0] o_ar_len,
    output logic [  REQ_ID_W-1:0] o_ar_id,
    input  logic                  i_r_valid,
    input  logic [AXI_DATA_W-1:0] i_r_data,
    input  logic [           1:0] i_r_resp,

    // fetched descriptors in ring order
    output logic        o_desc_valid,
    input  logic        i_desc_ready,
    output desc_entry_t o_desc
);

  localparam int CNT_W = $clog2(DEPTH + 1);

  logic        [RING_IDX_W-1:0] fetch_idx_r;
  logic        [RING_IDX_W-1:0] cons_r;
  logic                         ar_valid_r;
  logic        [AXI_ADDR_W-1:0] ar_addr_r;
  logic        [     CNT_W-1:0] pending_r;
  logic        [     CNT_W-1:0] fifo_count;
  logic                         issue;
  logic                         fifo_ready;
  desc_entry_t                  entry;

  // a read is issued only when its data has a place in the buffer, so R is never stalled
  assign issue = i_run && i_credit && !ar_valid_r && (fetch_idx_r != i_desc_prod)
      && (32'(pending_r) + 32'(fifo_count) < DEPTH);
  assign o_take = issue;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_idx_r <= '0;
      cons_r <= '0;
      ar_valid_r <= 1'b0;
      ar_addr_r <= '0;
      pending_r <= '0;
    end else begin
      if (issue) begin
        ar_valid_r  <= 1'b1;
        ar_addr_r   <= ring_addr(i_desc_base, fetch_idx_r, i_desc_size);
        fetch_idx_r <= ring_next(fetch_idx_r, i_desc_size);
      end else if (i_ar_ready) begin
        ar_valid_r <= 1'b0;
      end
      case ({
        issue, i_r_valid
      })
        2'b10:   pending_r <= pending_r + 1'b1;
        2'b01:   pending_r <= pending_r - 1'b1;
        default: ;
      endcase
      if (i_r_valid) cons_r <= ring_next(cons_r, i_desc_size);
    end
  end

  assign o_ar_valid = ar_valid_r;
  assign o_ar_addr = ar_addr_r;
  assign o_ar_len = 8'd0;
  assign o_ar_id = '0;
  assign o_desc_cons = cons_r;

  always_comb begin
    entry.desc  = desc_t'(i_r_data);
    entry.index = cons_r;
    entry.error = (i_r_resp != RESP_OKAY);
  end

  mh_fifo #(
      .WIDTH($bits(desc_entry_t)),
      .DEPTH(DEPTH)
  ) u_desc_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_r_valid),
      .o_ready(fifo_ready),
      .i_data (entry),
      .o_valid(o_desc_valid),
      .i_ready(i_desc_ready),
      .o_data (o_desc),
      .o_count(fifo_count)
  );

`ifndef SYNTHESIS
  a_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ar_valid && !i_ar_ready |=> o_ar_valid && $stable(
      o_ar_addr
  ));
  a_r_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_r_valid |-> fifo_ready);
  a_r_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_r_valid |-> pending_r != '0);
  a_depth :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(pending_r) + 32'(fifo_count) <= DEPTH);
`endif

endmodule
