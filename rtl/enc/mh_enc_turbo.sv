module mh_enc_turbo
  import mh_pkg::*;
  import mh_enc_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic     [N_JOB_SLOTS-1:0] i_dead,
    input  logic                       i_wr_en,
    input  logic     [  CB_ADDR_W-1:0] i_wr_addr,
    input  logic     [  CB_WORD_W-1:0] i_wr_data,
    input  logic                       i_blk_valid,
    input  enc_blk_t                   i_blk,
    output logic                       o_buf_ready,
    output logic     [    K_IDX_W-1:0] o_qpp_idx,
    input  qpp_t                       i_qpp,
    input  logic                       i_mat_ready,
    output logic                       o_row_we,
    output logic     [      ROW_W-1:0] o_row_index,
    output logic     [   ROW_BITS-1:0] o_row_data,
    output logic                       o_blk_valid,
    output enc_blk_t                   o_blk,
    output logic     [N_JOB_SLOTS-1:0] o_busy
);

  localparam int N_BUFS = 2;
  localparam int BANK_W = CB_WORD_W / 2;
  localparam int BIT_SEL_W = $clog2(BANK_W);
  localparam int LOOKUP_CYCLES = 3;
  localparam int LOOKUP_W = $clog2(LOOKUP_CYCLES);
  localparam int SETUP_STEPS = 4;
  localparam int RING = 2 * N_COLS;
  localparam int RING_W = $clog2(RING);
  localparam int STATE_W = 3;

  typedef enum logic [2:0] {
    E_IDLE,
    E_SETUP,
    E_RUN,
    E_FLUSH,
    E_DONE
  } state_e;

  typedef enum logic [1:0] {
    P_IDLE,
    P_LOOKUP,
    P_REDUCE,
    P_READY
  } prep_e;

  typedef enum logic [1:0] {
    T_DATA,
    T_TAIL0,
    T_TAIL1
  } token_e;

  // code block buffers
  logic     [   N_BUFS-1:0] full_r;
  enc_blk_t                 hdr_r        [N_BUFS];
  logic                     wr_sel_r;
  logic                     rd_sel_r;
  logic                     release_head;

  // control
  state_e                   state_r;
  enc_blk_t                 cur_r;
  logic     [          1:0] count_r;
  logic                     dead;
  logic     [      K_W-1:0] pairs_r;
  logic     [      K_W-1:0] pair_r;
  logic                     take;

  // entry preparation for the next block
  prep_e                    prep_state_r;
  logic                     prep_sel_r;
  logic     [ LOOKUP_W-1:0] prep_count_r;
  logic     [      K_W-1:0] prep_k_r;
  logic     [      K_W-1:0] prep_f1_r;
  logic     [      K_W-1:0] prep_f2_r;
  qpp_t                     qpp_q_r;
  logic                     prep_target;
  logic                     prep_start;
  logic                     prep_drop;
  logic                     prep_ready;

  // interleaver
  logic     [      K_W-1:0] f1_r;
  logic     [      K_W-1:0] f2_r;
  logic     [      K_W-1:0] f1x2_r;
  logic     [      K_W-1:0] f2x2_r;
  logic     [      K_W-1:0] f2x4_r;
  logic     [      K_W-1:0] step_r;
  logic     [      K_W-1:0] pi_even_r;
  logic     [      K_W-1:0] pi_odd_r;
  logic     [      K_W-1:0] g_even_r;
  logic     [      K_W-1:0] g_odd_r;

  // stage a, reads
  logic                     issue;
  token_e                   token;
  logic                     nat_read;

  // stage b, encoders
  logic                     b_valid_r;
  token_e                   b_token_r;
  logic     [BIT_SEL_W-1:0] b_sel_even_r;
  logic     [BIT_SEL_W-1:0] b_sel_odd_r;
  logic     [          2:0] b_pos_r;
  logic     [CB_WORD_W-1:0] nat_q;
  logic     [CB_WORD_W-1:0] nat_hold_r;
  logic     [CB_WORD_W-1:0] nat_word;
  logic     [   BANK_W-1:0] even_q;
  logic     [   BANK_W-1:0] odd_q;
  logic     [  STATE_W-1:0] state1_r;
  logic     [  STATE_W-1:0] state2_r;
  logic     [  STATE_W-1:0] state1_nxt;
  logic     [  STATE_W-1:0] state2_nxt;
  logic     [          1:0] u1;
  logic     [          1:0] u2;
  logic     [          1:0] z1;
  logic     [          1:0] z2;
  logic     [          2:0] tail1_x;
  logic     [          2:0] tail1_z;
  logic     [          2:0] tail2_x;
  logic     [          2:0] tail2_z;

  // stage c, matrix rows
  logic                     c_valid_r;
  logic                     c_final_r;
  logic     [          1:0] c_d0_r;
  logic     [          1:0] c_d1_r;
  logic     [          1:0] c_d2_r;
  logic     [      K_W-1:0] y_r;
  logic     [     RING-1:0] ring_d0_r;
  logic     [     RING-1:0] ring_d1_r;
  logic     [     RING-1:0] ring_d2_r;
  logic                     row_we_r;
  logic                     row_final_r;
  logic     [    ROW_W-1:0] row_r;

  assign dead = (state_r != E_IDLE) && i_dead[cur_r.slot];

  // buffer queue
  assign o_buf_ready = !full_r[wr_sel_r];
  assign release_head = dead || (state_r == E_DONE);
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

  // buffer rams, natural words and the even and odd bit banks
  for (genvar b = 0; b < N_BUFS; b++) begin : g_buf
    logic                 wr;
    logic                 rd;
    logic                 rd_nat;
    logic [CB_ADDR_W-1:0] nat_addr;
    logic [CB_ADDR_W-1:0] even_addr;
    logic [CB_ADDR_W-1:0] odd_addr;
    logic [   BANK_W-1:0] even_wdata;
    logic [   BANK_W-1:0] odd_wdata;
    logic [CB_WORD_W-1:0] nat_rdata;
    logic [   BANK_W-1:0] even_rdata;
    logic [   BANK_W-1:0] odd_rdata;

    assign wr = i_wr_en && (wr_sel_r == 1'(b));
    assign rd = issue && (rd_sel_r == 1'(b));
    assign rd_nat = rd && nat_read;
    assign nat_addr = wr ? i_wr_addr : CB_ADDR_W'(pair_r >> 3);
    assign even_addr = wr ? i_wr_addr : CB_ADDR_W'(pi_even_r >> 4);
    assign odd_addr = wr ? i_wr_addr : CB_ADDR_W'(pi_odd_r >> 4);

    always_comb begin
      for (int n = 0; n < BANK_W; n++) begin
        even_wdata[n] = i_wr_data[2*n];
        odd_wdata[n]  = i_wr_data[2*n+1];
      end
    end

    mh_ram_sp #(
        .WIDTH(CB_WORD_W),
        .DEPTH(CB_WORDS)
    ) u_nat (
        .i_clk  (i_clk),
        .i_en   (wr || rd_nat),
        .i_we   (wr),
        .i_addr (nat_addr),
        .i_wdata(i_wr_data),
        .o_rdata(nat_rdata)
    );

    mh_ram_sp #(
        .WIDTH(BANK_W),
        .DEPTH(CB_WORDS)
    ) u_even (
        .i_clk  (i_clk),
        .i_en   (wr || rd),
        .i_we   (wr),
        .i_addr (even_addr),
        .i_wdata(even_wdata),
        .o_rdata(even_rdata)
    );

    mh_ram_sp #(
        .WIDTH(BANK_W),
        .DEPTH(CB_WORDS)
    ) u_odd (
        .i_clk  (i_clk),
        .i_en   (wr || rd),
        .i_we   (wr),
        .i_addr (odd_addr),
        .i_wdata(odd_wdata),
        .o_rdata(odd_rdata)
    );

`ifndef SYNTHESIS
    a_one_user :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(wr && rd));
`endif
  end

  logic rd_sel_b_r;

  assign nat_q = rd_sel_b_r ? g_buf[1].nat_rdata : g_buf[0].nat_rdata;
  assign even_q = rd_sel_b_r ? g_buf[1].even_rdata : g_buf[0].even_rdata;
  assign odd_q = rd_sel_b_r ? g_buf[1].odd_rdata : g_buf[0].odd_rdata;

  // sequencing
  assign issue = (state_r == E_RUN) && !dead;
  assign token = (pair_r < pairs_r) ? T_DATA : ((pair_r == pairs_r) ? T_TAIL0 : T_TAIL1);
  assign nat_read = (pair_r[2:0] == 3'd0) && (token == T_DATA);

  // a dropped block is taken without a matrix buffer or a prepared entry and released at once
  assign take = (state_r == E_IDLE) && full_r[rd_sel_r] &&
      ((prep_ready && i_mat_ready) || i_dead[hdr_r[rd_sel_r].slot]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= E_IDLE;
      cur_r   <= '0;
      count_r <= '0;
      pairs_r <= '0;
      pair_r  <= '0;
    end else if (dead) begin
      state_r <= E_IDLE;
    end else begin
      case (state_r)
        E_IDLE: begin
          if (take) begin
            state_r <= E_SETUP;
            cur_r   <= hdr_r[rd_sel_r];
            count_r <= '0;
          end
        end
        E_SETUP: begin
          count_r <= count_r + 1'b1;
          if (count_r == 2'(SETUP_STEPS - 1)) begin
            state_r <= E_RUN;
            pair_r  <= '0;
            pairs_r <= cur_r.k >> 1;
          end
        end
        E_RUN: begin
          pair_r <= pair_r + 1'b1;
          if (token == T_TAIL1) state_r <= E_FLUSH;
        end
        E_FLUSH: begin
          if (row_we_r && row_final_r) state_r <= E_DONE;
        end
        E_DONE:  state_r <= E_IDLE;
        default: state_r <= E_IDLE;
      endcase
    end
  end

  // entry of the next block to start, looked up and reduced while the current block runs
  logic [QPP_MULT_W-1:0] prep_multiple_r;

  assign o_qpp_idx   = hdr_r[prep_sel_r].k_idx;
  assign prep_target = (state_r == E_IDLE) ? rd_sel_r : !rd_sel_r;
  assign prep_start  = full_r[prep_target] && !i_dead[hdr_r[prep_target].slot];

  // a block pushed behind a dropped one lands in its buffer, so a result is dropped as soon as
  // its buffer empties or its slot dies
  assign prep_drop   = !full_r[prep_sel_r] || i_dead[hdr_r[prep_sel_r].slot];
  assign prep_ready  = (prep_state_r == P_READY) && (prep_sel_r == rd_sel_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prep_state_r <= P_IDLE;
      prep_sel_r   <= 1'b0;
      prep_count_r <= '0;
    end else if (prep_state_r != P_IDLE && (prep_drop || take)) begin
      prep_state_r <= P_IDLE;
    end else begin
      case (prep_state_r)
        P_IDLE: begin
          if (prep_start) begin
            prep_state_r <= P_LOOKUP;
            prep_sel_r   <= prep_target;
            prep_count_r <= '0;
          end
        end
        P_LOOKUP: begin
          prep_count_r <= prep_count_r + 1'b1;
          if (prep_count_r == LOOKUP_W'(LOOKUP_CYCLES - 1)) prep_state_r <= P_REDUCE;
        end
        P_REDUCE: begin
          if (prep_multiple_r == QPP_MULT_W'(prep_k_r)) prep_state_r <= P_READY;
        end
        P_READY: ;
      endcase
    end
  end

  // the entry is registered at the port, because the table's path arrives late in the cycle
  always_ff @(posedge i_clk) qpp_q_r <= i_qpp;

  // restoring reduction, multiple K << 7 down to K
  always_ff @(posedge i_clk) begin
    case (prep_state_r)
      P_IDLE:  prep_k_r <= hdr_r[prep_target].k;
      P_LOOKUP: begin
        prep_f1_r <= qpp_q_r.f1;
        prep_f2_r <= qpp_q_r.f2;
        prep_multiple_r <= QPP_MULT_W'(prep_k_r) << (QPP_REDUCE_STEPS - 1);
      end
      P_REDUCE: begin
        prep_f1_r <= qpp_reduce_step(prep_f1_r, prep_multiple_r);
        prep_f2_r <= qpp_reduce_step(prep_f2_r, prep_multiple_r);
        prep_multiple_r <= prep_multiple_r >> 1;
      end
      P_READY: ;
    endcase
  end

  // interleaver setup and recursion, pi(i + 2) = pi(i) + g(i), g(i + 2) = g(i) + 8*f2
  always_ff @(posedge i_clk) begin
    case (state_r)
      E_IDLE: begin
        f1_r <= prep_f1_r;
        f2_r <= prep_f2_r;
      end
      E_SETUP: begin
        case (count_r)
          2'd0: begin
            pi_odd_r <= mod_add(f1_r, f2_r, cur_r.k);
            f1x2_r   <= mod_add(f1_r, f1_r, cur_r.k);
            f2x2_r   <= mod_add(f2_r, f2_r, cur_r.k);
          end
          2'd1: f2x4_r <= mod_add(f2x2_r, f2x2_r, cur_r.k);
          2'd2: begin
            step_r   <= mod_add(f2x4_r, f2x4_r, cur_r.k);
            g_even_r <= mod_add(f1x2_r, f2x4_r, cur_r.k);
          end
          default: begin
            g_odd_r   <= mod_add(f1x2_r, step_r, cur_r.k);
            pi_even_r <= '0;
          end
        endcase
      end
      E_RUN: begin
        pi_even_r <= mod_add(pi_even_r, g_even_r, cur_r.k);
        pi_odd_r  <= mod_add(pi_odd_r, g_odd_r, cur_r.k);
        g_even_r  <= mod_add(g_even_r, step_r, cur_r.k);
        g_odd_r   <= mod_add(g_odd_r, step_r, cur_r.k);
      end
      default: ;
    endcase
  end

  // stage b
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
    end else begin
      b_valid_r <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      b_token_r <= token;
      b_sel_even_r <= pi_even_r[BIT_SEL_W:1];
      b_sel_odd_r <= pi_odd_r[BIT_SEL_W:1];
      b_pos_r <= pair_r[2:0];
      rd_sel_b_r <= rd_sel_r;
    end
    if (b_valid_r && b_pos_r == 3'd0 && b_token_r == T_DATA) nat_hold_r <= nat_q;
  end

  assign nat_word = (b_pos_r == 3'd0) ? nat_q : nat_hold_r;
  assign u1 = {nat_word[{b_pos_r, 1'b1}], nat_word[{b_pos_r, 1'b0}]};
  assign u2 = {odd_q[b_sel_odd_r], even_q[b_sel_even_r]};

  // rsc, state {s1, s2, s3} with s1 the newest, feedback 1+D^2+D^3, feedforward 1+D+D^3
  function automatic logic [STATE_W:0] rsc_step(input logic [STATE_W-1:0] state, input logic u);
    logic a;
    a = u ^ state[1] ^ state[0];
    return {a, state[2], state[1], a ^ state[2] ^ state[0]};
  endfunction

  always_comb begin
    logic [STATE_W:0] step;
    step = rsc_step(state1_r, u1[0]);
    z1[0] = step[0];
    step = rsc_step(step[STATE_W:1], u1[1]);
    z1[1] = step[0];
    state1_nxt = step[STATE_W:1];
    step = rsc_step(state2_r, u2[0]);
    z2[0] = step[0];
    step = rsc_step(step[STATE_W:1], u2[1]);
    z2[1] = step[0];
    state2_nxt = step[STATE_W:1];
  end

  // termination, three steps with the feedback bit cancelled
  function automatic logic [5:0] rsc_tail(input logic [STATE_W-1:0] state);
    logic [2:0] x;
    logic [2:0] z;
    x[0] = state[1] ^ state[0];
    z[0] = state[2] ^ state[0];
    x[1] = state[2] ^ state[1];
    z[1] = state[1];
    x[2] = state[2];
    z[2] = state[2];
    return {z, x};
  endfunction

  assign {tail1_z, tail1_x} = rsc_tail(state1_r);
  assign {tail2_z, tail2_x} = rsc_tail(state2_r);

  always_ff @(posedge i_clk) begin
    if (state_r == E_SETUP) begin
      state1_r <= '0;
      state2_r <= '0;
    end else if (b_valid_r && b_token_r == T_DATA) begin
      state1_r <= state1_nxt;
      state2_r <= state2_nxt;
    end
  end

  // stage c, tail steps k to k+3 spread over the three streams
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c_valid_r <= 1'b0;
      c_final_r <= 1'b0;
    end else begin
      c_valid_r <= b_valid_r && !dead;
      c_final_r <= b_valid_r && !dead && (b_token_r == T_TAIL1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_valid_r) begin
      case (b_token_r)
        T_DATA: begin
          c_d0_r <= u1;
          c_d1_r <= z1;
          c_d2_r <= z2;
        end
        T_TAIL0: begin
          c_d0_r <= {tail1_z[1], tail1_x[0]};
          c_d1_r <= {tail1_x[2], tail1_z[0]};
          c_d2_r <= {tail1_z[2], tail1_x[1]};
        end
        default: begin
          c_d0_r <= {tail2_z[1], tail2_x[0]};
          c_d1_r <= {tail2_x[2], tail2_z[0]};
          c_d2_r <= {tail2_z[2], tail2_x[1]};
        end
      endcase
    end
  end

  // matrix rows; d0 and d1 of step s sit at y = s + nulls and d2 of step s at y - 1, because
  // the d2 interleaver is offset by one position
  logic [K_W-1:0] y_d2_even;
  logic           close_even;
  logic           close_odd;

  assign y_d2_even  = y_r - 1'b1;
  assign close_even = c_valid_r && (y_d2_even[COL_W-1:0] == '1);
  assign close_odd  = c_valid_r && (y_r[COL_W-1:0] == '1);

  always_ff @(posedge i_clk) begin
    if (state_r == E_SETUP) begin
      y_r <= K_W'(cur_r.nulls);
    end else if (c_valid_r) begin
      y_r <= y_r + K_W'(2);
      ring_d0_r[RING_W'(y_r)] <= c_d0_r[0];
      ring_d0_r[RING_W'(y_r+1'b1)] <= c_d0_r[1];
      ring_d1_r[RING_W'(y_r)] <= c_d1_r[0];
      ring_d1_r[RING_W'(y_r+1'b1)] <= c_d1_r[1];
      ring_d2_r[RING_W'(y_d2_even)] <= c_d2_r[0];
      ring_d2_r[RING_W'(y_r)] <= c_d2_r[1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_we_r <= 1'b0;
      row_final_r <= 1'b0;
      row_r <= '0;
    end else begin
      row_we_r <= !dead && (close_even || close_odd || (c_valid_r && c_final_r));
      row_final_r <= c_valid_r && c_final_r;
      if (close_even) row_r <= ROW_W'(y_d2_even >> COL_W);
      else if (close_odd) row_r <= ROW_W'(y_r >> COL_W);
      else row_r <= cur_r.rows - 1'b1;
    end
  end

  always_comb begin
    logic half;
    half = row_r[0];
    o_row_data[0+:N_COLS] = ring_d0_r[{half, COL_W'(0)}+:N_COLS];
    o_row_data[N_COLS+:N_COLS] = ring_d1_r[{half, COL_W'(0)}+:N_COLS];
    o_row_data[2*N_COLS+:N_COLS] = ring_d2_r[{half, COL_W'(0)}+:N_COLS];
  end

  assign o_row_we = row_we_r && !dead;
  assign o_row_index = row_r;
  assign o_blk_valid = (state_r == E_DONE) && !dead;
  assign o_blk = cur_r;

  always_comb begin
    o_busy = '0;
    if (state_r != E_IDLE) o_busy[cur_r.slot] = 1'b1;
    for (int b = 0; b < N_BUFS; b++) if (full_r[b]) o_busy[hdr_r[b].slot] = 1'b1;
  end

`ifndef SYNTHESIS
  // pushes per buffer and the raw entry, to check a take against the preparation it uses
  logic [7:0] push_count_r[N_BUFS];
  logic [7:0] prep_push_r;
  logic [K_W-1:0] entry_f1_r;
  logic [K_W-1:0] entry_f2_r;
  logic [K_IDX_W-1:0] idx_prev_r[2];
  logic [K_IDX_W-1:0] idx_read_r[2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) push_count_r <= '{default: '0};
    else if (i_blk_valid && !full_r[wr_sel_r])
      push_count_r[wr_sel_r] <= push_count_r[wr_sel_r] + 1'b1;
    if (prep_state_r == P_IDLE && prep_start) prep_push_r <= push_count_r[prep_target];
    idx_prev_r <= '{idx_prev_r[1], o_qpp_idx};
    if (prep_state_r == P_LOOKUP) begin
      idx_read_r <= idx_prev_r;
      entry_f1_r <= qpp_q_r.f1;
      entry_f2_r <= qpp_q_r.f2;
    end
  end

  a_prep_reduced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      prep_state_r == P_READY |-> prep_f1_r == K_W'(entry_f1_r % prep_k_r)
      && prep_f2_r == K_W'(entry_f2_r % prep_k_r));
  a_take_prepared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take && !i_dead[hdr_r[rd_sel_r].slot] |-> prep_push_r == push_count_r[rd_sel_r]
      && prep_k_r == hdr_r[rd_sel_r].k);
  // the index is held over the two cycles before the capture, so the table may have a register stage
  a_lookup_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take && !i_dead[hdr_r[rd_sel_r].slot] |-> idx_read_r[0] == hdr_r[rd_sel_r].k_idx
      && idx_read_r[1] == hdr_r[rd_sel_r].k_idx);
  a_qpp_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == E_SETUP && !dead |-> f1_r < cur_r.k && f2_r < cur_r.k);
  a_pi_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue && token == T_DATA |-> pi_even_r < cur_r.k && pi_odd_r < cur_r.k
      && !pi_even_r[0] && pi_odd_r[0]);
  a_nulls :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == E_SETUP |-> cur_r.nulls != '0);
  a_one_close :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(close_even && close_odd));
  a_mat_claimed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_row_we |-> i_mat_ready);
  a_dropped_released :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == E_SETUP && !i_mat_ready |-> dead);
`endif

endmodule
