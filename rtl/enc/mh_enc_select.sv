module mh_enc_select
  import mh_pkg::*;
  import mh_enc_pkg::*;
(
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic     [N_JOB_SLOTS-1:0]            i_dead,
    input  logic     [     N_COLS-1:0][COL_W-1:0] i_colperm,
    input  logic                                  i_row_we,
    input  logic     [      ROW_W-1:0]            i_row_index,
    input  logic     [   ROW_BITS-1:0]            i_row_data,
    input  logic                                  i_blk_valid,
    input  enc_blk_t                              i_blk,
    output logic                                  o_mat_ready,
    input  logic                                  i_room,
    output logic                                  o_bits_valid,
    output logic     [ GROUP_BITS-1:0]            o_bits,
    output logic     [GROUP_CNT_W-1:0]            o_bits_count,
    output logic     [     SLOT_W-1:0]            o_bits_slot,
    output logic                                  o_job_start,
    output logic     [ AXI_ADDR_W-1:0]            o_out_addr,
    output logic                                  o_job_end,
    output logic     [N_JOB_SLOTS-1:0]            o_busy
);

  localparam int N_BUFS = 2;
  localparam int SKIP_W = $clog2(GROUP_BITS);
  localparam int ROWS_IN_W = $clog2(ROW_BANKS + 1);

  typedef enum logic [1:0] {
    S_IDLE,
    S_SETUP,
    S_RUN
  } state_e;

  // matrix buffer queue
  logic     [     N_BUFS-1:0] full_r;
  enc_blk_t                   hdr_r        [   N_BUFS];
  logic                       wr_sel_r;
  logic                       rd_sel_r;
  logic                       release_head;

  state_e                     state_r;
  // the block header travels whole, selection does not need the block size
  /* verilator lint_off UNUSEDSIGNAL */
  enc_blk_t                   cur_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       dead;
  logic                       blk_done;
  logic     [        G_W-1:0] remaining_r;
  logic     [    GROUP_W-1:0] g_last_r;
  logic     [  ROWS_IN_W-1:0] last_rows_r;
  logic                       job_start_r;

  // stage a, one group of eight rows of one column per cycle
  logic                       a_parity_r;
  logic     [      COL_W-1:0] a_col_r;
  logic     [      COL_W-1:0] a_perm_r;
  logic     [    GROUP_W-1:0] a_g_r;
  logic                       a_first_r;
  logic     [     SKIP_W-1:0] a_skip_r;
  logic                       issue;
  logic     [  ROWS_IN_W-1:0] rows_in;
  logic     [GROUP_CNT_W-1:0] positions;
  logic     [     SKIP_W-1:0] null_lead;
  logic     [     SKIP_W-1:0] lead;
  logic                       trail;
  logic     [      COL_W-1:0] next_col;

  // stage b, column select
  logic                       b_valid_r;
  logic                       b_parity_r;
  logic     [      COL_W-1:0] b_perm_r;
  logic     [     SKIP_W-1:0] b_lead_r;
  logic     [GROUP_CNT_W-1:0] b_end_r;
  logic     [   ROW_BITS-1:0] rdata        [ROW_BANKS];
  logic     [ GROUP_BITS-1:0] group_bits;

  // stage c, compaction and count
  logic                       c_valid_r;
  logic     [ GROUP_BITS-1:0] c_bits_r;
  logic     [     SKIP_W-1:0] c_lead_r;
  logic     [GROUP_CNT_W-1:0] c_end_r;
  logic     [GROUP_CNT_W-1:0] avail;
  logic     [GROUP_CNT_W-1:0] take;
  logic                       last_take;
  logic                       out_valid;
  logic     [ GROUP_BITS-1:0] out_bits;

  assign dead = (state_r != S_IDLE) && i_dead[cur_r.slot];

  // buffer queue, as in the encoder
  assign o_mat_ready = !full_r[wr_sel_r];
  assign release_head = dead || blk_done;
  mh_enc_queue u_queue (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_dead(i_dead),
      .i_blk_valid(i_blk_valid),
      .i_blk(i_blk),
      .i_release(release_head),
      .o_full(full_r),
      .o_hdr(hdr_r),
      .o_wr_sel(wr_sel_r),
      .o_rd_sel(rd_sel_r)
  );

  // matrix rams, bank b holds rows 8g + b of both buffers
  for (genvar b = 0; b < ROW_BANKS; b++) begin : g_bank
    mh_ram_1r1w #(
        .WIDTH(ROW_BITS),
        .DEPTH(MAT_DEPTH)
    ) u_rows (
        .i_clk  (i_clk),
        .i_we   (i_row_we && (i_row_index[BANK_SEL_W-1:0] == BANK_SEL_W'(b))),
        .i_waddr(MAT_ADDR_W'(wr_sel_r ? GROUPS_MAX : 0) +
                 MAT_ADDR_W'(i_row_index >> BANK_SEL_W)),
        .i_wdata(i_row_data),
        .i_re   (issue),
        .i_raddr(MAT_ADDR_W'(rd_sel_r ? GROUPS_MAX : 0) + MAT_ADDR_W'(a_g_r)),
        .o_rdata(rdata[b])
    );
  end

  // block sequencing
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= S_IDLE;
      cur_r <= '0;
      job_start_r <= 1'b0;
    end else if (dead || blk_done) begin
      state_r <= S_IDLE;
    end else begin
      case (state_r)
        S_IDLE: begin
          if (full_r[rd_sel_r]) begin
            state_r <= S_SETUP;
            cur_r   <= hdr_r[rd_sel_r];
          end
        end
        S_SETUP: begin
          state_r <= S_RUN;
          job_start_r <= cur_r.first_cb;
        end
        S_RUN:   if (out_valid) job_start_r <= 1'b0;
        default: state_r <= S_IDLE;
      endcase
    end
  end

  // start position k0 = rows * start column; an odd parity column starts halfway down
  // its interleaver column, at a d2 bit when the row count is odd
  always_ff @(posedge i_clk) begin
    if (state_r == S_SETUP) begin
      logic [ROW_W-1:0] rows_less;
      logic [6:0] parity_col;
      logic [ROW_W-1:0] half_row;
      rows_less  = cur_r.rows - 1'b1;
      parity_col = cur_r.start_col - 7'(N_COLS);
      half_row   = cur_r.rows >> 1;
      g_last_r <= GROUP_W'(rows_less >> BANK_SEL_W);
      last_rows_r <= ROWS_IN_W'(rows_less[BANK_SEL_W-1:0]) + 1'b1;
      remaining_r <= cur_r.e;
      a_first_r <= 1'b1;
      if (cur_r.start_col < 7'(N_COLS)) begin
        a_parity_r <= 1'b0;
        a_col_r <= COL_W'(cur_r.start_col);
        a_perm_r <= i_colperm[COL_W'(cur_r.start_col)];
        a_g_r <= '0;
        a_skip_r <= '0;
      end else begin
        a_parity_r <= 1'b1;
        a_col_r <= COL_W'(parity_col >> 1);
        a_perm_r <= i_colperm[COL_W'(parity_col>>1)];
        if (parity_col[0]) begin
          a_g_r <= GROUP_W'(half_row >> BANK_SEL_W);
          a_skip_r <= {half_row[BANK_SEL_W-1:0], cur_r.rows[0]};
        end else begin
          a_g_r <= '0;
          a_skip_r <= '0;
        end
      end
    end else if (issue) begin
      a_first_r <= 1'b0;
      if (a_g_r == g_last_r) begin
        a_g_r <= '0;
        a_col_r <= next_col;
        a_perm_r <= i_colperm[next_col];
        if (a_col_r == COL_W'(N_COLS - 1)) a_parity_r <= !a_parity_r;
      end else begin
        a_g_r <= a_g_r + 1'b1;
      end
    end
    if (state_r == S_RUN && c_valid_r && !dead) remaining_r <= remaining_r - G_W'(take);
  end

  assign next_col = a_col_r + 1'b1;

  // positions of the group; nulls sit in row 0 and, for d2, at the very last position, which
  // wraps to the first null because K + 4 is never a multiple of 32
  assign issue = (state_r == S_RUN) && i_room && !dead && !blk_done;
  assign rows_in = (a_g_r == g_last_r) ? last_rows_r : ROWS_IN_W'(ROW_BANKS);
  assign positions = a_parity_r ? GROUP_CNT_W'({rows_in, 1'b0}) : GROUP_CNT_W'(rows_in);
  assign trail = a_parity_r && (a_g_r == g_last_r) && (a_perm_r == '1);

  always_comb begin
    null_lead = '0;
    if (a_g_r == '0) begin
      null_lead = SKIP_W'(a_perm_r < cur_r.nulls);
      if (a_parity_r)
        null_lead = null_lead + SKIP_W'(({1'b0, a_perm_r} + 1'b1) < {1'b0, cur_r.nulls});
    end
    lead = (a_first_r && a_skip_r != '0) ? a_skip_r : null_lead;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
      c_valid_r <= 1'b0;
    end else begin
      b_valid_r <= issue;
      c_valid_r <= b_valid_r && !dead && !blk_done;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      b_parity_r <= a_parity_r;
      b_perm_r <= a_perm_r;
      b_lead_r <= lead;
      b_end_r <= positions - GROUP_CNT_W'(trail);
    end
  end

  // stage b
  always_comb begin
    group_bits = '0;
    for (int k = 0; k < ROW_BANKS; k++) begin
      if (b_parity_r) begin
        group_bits[2*k]   = rdata[k][{2'd1, b_perm_r}];
        group_bits[2*k+1] = rdata[k][{2'd2, b_perm_r}];
      end else begin
        group_bits[k] = rdata[k][{2'd0, b_perm_r}];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_valid_r) begin
      c_bits_r <= group_bits;
      c_lead_r <= b_lead_r;
      c_end_r  <= b_end_r;
    end
  end

  // stage c
  assign avail = c_end_r - GROUP_CNT_W'(c_lead_r);
  assign last_take = (remaining_r <= G_W'(avail));
  assign take = last_take ? GROUP_CNT_W'(remaining_r) : avail;
  assign blk_done = (state_r == S_RUN) && c_valid_r && last_take && !dead;

  always_comb begin
    logic [GROUP_BITS-1:0] shifted;
    shifted = c_bits_r >> c_lead_r;
    for (int n = 0; n < GROUP_BITS; n++) out_bits[n] = shifted[n] && (GROUP_CNT_W'(n) < take);
  end

  assign out_valid = (state_r == S_RUN) && c_valid_r && !dead;

  // output register, the packer's shifter follows
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_bits_valid <= 1'b0;
      o_job_end <= 1'b0;
    end else begin
      o_bits_valid <= out_valid;
      o_job_end <= blk_done && cur_r.last_cb;
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_valid) begin
      o_bits <= out_bits;
      o_bits_count <= take;
      o_bits_slot <= cur_r.slot;
      o_job_start <= job_start_r;
      o_out_addr <= cur_r.out_addr;
    end
  end

  always_comb begin
    o_busy = '0;
    if (state_r != S_IDLE) o_busy[cur_r.slot] = 1'b1;
    for (int b = 0; b < N_BUFS; b++) if (full_r[b]) o_busy[hdr_r[b].slot] = 1'b1;
  end

`ifndef SYNTHESIS
  a_group_positions :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      c_valid_r |-> c_end_r > GROUP_CNT_W'(c_lead_r));
  a_start_column :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == S_SETUP |-> cur_r.start_col < 7'(N_CB_COLS));
`endif

endmodule
