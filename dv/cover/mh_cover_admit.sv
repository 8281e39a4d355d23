module mh_cover_admit
  import mh_pkg::*;
  import mh_ctl_pkg::*;
#(
    parameter bit ENABLE_256QAM = 1'b1,
    parameter bit ENABLE_ENC = 1'b1
) (
    input logic                           i_clk,
    input logic                           i_rst_n,
    input logic                           i_desc_valid,
    input logic                           o_desc_ready,
    input desc_entry_t                    i_desc,
    input logic [       N_CARRIERS-1:0]   i_car_enable,
    input logic [    HARQ_STRIDE_W-1:0]   i_harq_stride,
    input logic [      HARQ_SIZE_W-1:0]   i_harq_size,
    input logic                           i_seg_rsp_valid,
    input logic                           i_seg_legal,
    input seg_t                           i_seg,
    input logic                           i_acq_rsp_valid,
    input harq_acq_rsp_t                  i_acq_rsp,
    input logic                           o_rej_valid,
    input logic                           i_rej_ready,
    input cpl_t                           o_rej_cpl
);

  typedef enum int {
    K_OPCODE,
    K_MODULATION,
    K_CARRIER,
    K_ALLOCATION,
    K_REFERENCE,
    K_TB_SIZE,
    K_RATE,
    K_ADDRESS,
    K_HARQ_REGION,
    K_PROCESS,
    N_KINDS
  } kind_e;

  // M = 2^a 3^b 5^c from 1 to 100
  function automatic logic legal_m(input int m);
    int rest;
    if (m < 1 || m > 100) return 1'b0;
    rest = m;
    while (rest % 2 == 0) rest = rest / 2;
    while (rest % 3 == 0) rest = rest / 3;
    while (rest % 5 == 0) rest = rest / 5;
    return rest == 1;
  endfunction

  // largest prime below 12 M
  function automatic int zc_length(input int m);
    for (int n = 12 * m - 1; n > 1; n--) begin
      logic prime;
      prime = 1'b1;
      for (int d = 2; d * d <= n; d++) if (n % d == 0) prime = 1'b0;
      if (prime) return n;
    end
    return 0;
  endfunction

  function automatic logic e_over(input logic [G_W-1:0] e, input logic [K_W-1:0] k);
    return int'(e) > 96 * (int'(k) + 4);
  endfunction

  desc_t desc_r;
  logic seg_seen_r;
  logic seg_legal_r;
  seg_t seg_r;
  logic acq_illegal_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      desc_r <= '0;
      seg_seen_r <= 1'b0;
      seg_legal_r <= 1'b0;
      seg_r <= '0;
      acq_illegal_r <= 1'b0;
    end else begin
      if (i_desc_valid && o_desc_ready) begin
        desc_r <= i_desc.desc;
        seg_seen_r <= 1'b0;
        acq_illegal_r <= 1'b0;
      end
      if (i_seg_rsp_valid) begin
        seg_seen_r <= 1'b1;
        seg_legal_r <= i_seg_legal;
        seg_r <= i_seg;
      end
      if (i_acq_rsp_valid) acq_illegal_r <= i_acq_rsp.result == ACQ_ILLEGAL;
    end
  end

  // faults of the descriptor in hand, one flag per rule of the descriptor checks
  logic [N_KINDS-1:0] kind;
  logic encode;
  logic rejected;

  assign encode = desc_r.opcode == 4'd2;
  assign rejected = o_rej_valid && i_rej_ready && (o_rej_cpl.status == 4'(ST_ILLEGAL));

  always_comb begin
    logic group_minus_small;
    logic group_plus_small;
    logic group_minus_large;
    logic group_plus_large;
    longint window;
    kind = '0;
    kind[K_OPCODE] = !((desc_r.opcode == 4'd1) || (ENABLE_ENC && encode));
    kind[K_MODULATION] = !ENABLE_256QAM && (desc_r.modulation == 2'd3);
    kind[K_CARRIER] = !i_car_enable[desc_r.carrier];
    kind[K_ALLOCATION] = !legal_m(int'(desc_r.num_rb))
        || (!encode && (int'(desc_r.rb_start) + int'(desc_r.num_rb) > 100));
    kind[K_REFERENCE] = !encode && ((desc_r.zc_root == '0)
        || (int'(desc_r.zc_root) >= zc_length(int'(desc_r.num_rb))) || (desc_r.n_cs > 4'd11));
    kind[K_TB_SIZE] = (desc_r.tb_size < 8) || (desc_r.tb_size % 8 != 0)
        || (seg_seen_r && (!seg_legal_r || (seg_r.c == '0) || (seg_r.c > 32)));
    group_minus_small = (seg_r.n_small != '0) && (seg_r.c_minus != '0);
    group_plus_small = seg_r.n_small > seg_r.c_minus;
    group_minus_large = seg_r.c_minus > seg_r.n_small;
    group_plus_large = seg_r.c > seg_r.n_small;
    kind[K_RATE] = seg_seen_r && seg_legal_r
        && ((group_minus_small && e_over(seg_r.e_small, seg_r.k_minus))
        || (group_plus_small && e_over(seg_r.e_small, seg_r.k_plus))
        || (group_minus_large && e_over(seg_r.e_large, seg_r.k_minus))
        || (group_plus_large && e_over(seg_r.e_large, seg_r.k_plus)));
    kind[K_ADDRESS] = (desc_r.out_addr_lo[4:0] != '0) || (encode && (desc_r.in_addr_lo[4:0] != '0));
    window = (longint'(desc_r.harq_proc) + 1) * longint'(i_harq_stride);
    kind[K_HARQ_REGION] = seg_seen_r && !encode
        && ((longint'(seg_r.c) * 14336 > longint'(i_harq_stride)) || (window > longint'(i_harq_size)));
    kind[K_PROCESS] = acq_illegal_r;
  end

  // each rule alone rejects a descriptor
  c_illegal_opcode :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) rejected && (kind == N_KINDS'(1 << K_OPCODE)));
  c_illegal_modulation :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) rejected && (kind == N_KINDS'(1 << K_MODULATION)));
  c_illegal_carrier :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) rejected && (kind == N_KINDS'(1 << K_CARRIER)));
  c_illegal_allocation :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) rejected && (kind == N_KINDS'(1 << K_ALLOCATION)));
  c_illegal_reference :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) rejected && (kind == N_KINDS'(1 << K_REFERENCE)));
  c_illegal_tb_size :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) rejected && (kind == N_KINDS'(1 << K_TB_SIZE)));
  c_illegal_rate :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) rejected && (kind == N_KINDS'(1 << K_RATE)));
  c_illegal_address :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) rejected && (kind == N_KINDS'(1 << K_ADDRESS)));
  c_illegal_harq_region :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) rejected && (kind == N_KINDS'(1 << K_HARQ_REGION)));
  c_illegal_process :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) rejected && (kind == N_KINDS'(1 << K_PROCESS)));

endmodule

bind mh_ctl_admit mh_cover_admit #(
    .ENABLE_256QAM(ENABLE_256QAM),
    .ENABLE_ENC(ENABLE_ENC)
) u_cover_admit (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_desc_valid(i_desc_valid),
    .o_desc_ready(o_desc_ready),
    .i_desc(i_desc),
    .i_car_enable(i_car_enable),
    .i_harq_stride(i_harq_stride),
    .i_harq_size(i_harq_size),
    .i_seg_rsp_valid(i_seg_rsp_valid),
    .i_seg_legal(i_seg_legal),
    .i_seg(i_seg),
    .i_acq_rsp_valid(i_acq_rsp_valid),
    .i_acq_rsp(i_acq_rsp),
    .o_rej_valid(o_rej_valid),
    .i_rej_ready(i_rej_ready),
    .o_rej_cpl(o_rej_cpl)
);
