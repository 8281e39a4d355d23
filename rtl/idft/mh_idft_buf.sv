module mh_idft_buf
  import mh_idft_pkg::*;
  import mh_idft_table_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_wr_valid,
    output logic                         o_wr_ready,
    input  idft_wr_t                     i_wr,
    output logic                         o_rd_avail,
    output idft_plan_t                   o_rd_plan,
    output logic       [            6:0] o_rd_num_rb,
    input  logic                         i_rd_adv,
    input  logic                         i_rd_en,
    input  logic       [IDFT_ADDR_W-1:0] i_rd_addr,
    input  logic                         i_rd_last,
    output idft_cplx_t                   o_rd_data
);

  localparam int A_W = IDFT_ADDR_W;
  localparam int WORD_W = $bits(idft_cplx_t);
  localparam int WORDS = IDFT_BANK_WORDS;
  localparam int T_W = IDFT_TIME_W;
  localparam int Q_DEPTH = IDFT_QUEUE_DEPTH;
  localparam int Q_CNT_W = $clog2(Q_DEPTH + 1);
  localparam int D_DEPTH = IDFT_DESC_DEPTH;
  localparam int D_CNT_W = $clog2(D_DEPTH + 1);
  localparam int S_DEPTH = IDFT_STAMP_DEPTH;
  localparam int S_CNT_W = $clog2(S_DEPTH + 1);
  localparam int END_W = $clog2(D_DEPTH + 3) + 1;

  typedef struct packed {
    logic marker;
    logic sym_end;
    logic [A_W-1:0] word;
    idft_cplx_t data;
  } queue_t;

  function automatic logic bank_of(input logic [A_W-1:0] addr);
    return ^(addr & IDFT_BANK_MASK);
  endfunction

  function automatic logic [A_W-1:0] ring_add(input logic [A_W-1:0] base,
                                              input logic [A_W-1:0] offset);
    logic [A_W:0] sum;
    sum = {1'b0, base} + {1'b0, offset};
    if (sum >= (A_W + 1)'(WORDS)) sum = sum - (A_W + 1)'(WORDS);
    return sum[A_W-1:0];
  endfunction

  // words per bank of a symbol, 6 per resource block
  function automatic logic [A_W-1:0] half_size(input logic [6:0] num_rb);
    return A_W'({num_rb, 2'b00}) + A_W'({num_rb, 1'b0});
  endfunction

  // writer: a symbol takes its words at the ring position after the previous one
  logic wr_open_r;
  logic [A_W-1:0] wr_next_base_r;
  logic [A_W-1:0] wr_sym_base_r;
  logic [A_W:0] used_r;
  logic wr_first;
  logic wr_fire;
  logic [A_W-1:0] wr_half;
  logic [A_W-1:0] wr_base;
  logic wr_bank;
  logic room;
  logic release_fire;
  logic [A_W-1:0] release_half;
  logic desc_ready;
  logic [1:0] q_ready;
  logic [1:0] q_push;
  queue_t q_in[2];

  assign wr_first = !wr_open_r;
  assign wr_half = half_size(i_wr.num_rb);
  assign wr_base = wr_first ? wr_next_base_r : wr_sym_base_r;
  assign wr_bank = bank_of(i_wr.addr);
  assign room = (used_r + (A_W + 1)'(wr_half)) <= (A_W + 1)'(WORDS);
  assign o_wr_ready = (&q_ready) && (wr_open_r || (room && desc_ready));
  assign wr_fire = i_wr_valid && o_wr_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_open_r <= 1'b0;
      wr_next_base_r <= '0;
      wr_sym_base_r <= '0;
      used_r <= '0;
    end else begin
      if (wr_fire) begin
        wr_open_r <= !i_wr.sym_last;
        if (wr_first) begin
          wr_sym_base_r  <= wr_next_base_r;
          wr_next_base_r <= ring_add(wr_next_base_r, wr_half);
        end
      end
      used_r <= used_r + ((wr_fire && wr_first) ? (A_W + 1)'(wr_half) : '0) -
          (release_fire ? (A_W + 1)'(release_half) : '0);
    end
  end

  // write queues, one per bank
  // The last word of a symbol in each bank carries the end flag. An end marker, which takes a
  // queue slot but no bank cycle, is queued only for the bank that a killed input symbol left
  // short, because a marker in every symbol would take free bank cycles at full rate and let
  // the queue grow by one per symbol.
  logic [A_W-1:0] wr_bank_count_r[2];
  logic [1:0] wr_bank_end;
  logic [1:0] bank_done;

  for (genvar b = 0; b < 2; b++) begin : g_queue_in
    assign wr_bank_end[b] = (wr_bank_count_r[b] + 1'b1 == wr_half);
    assign bank_done[b] = (wr_bank_count_r[b] == wr_half);
    assign q_push[b] = wr_fire && ((wr_bank == 1'(b)) || (i_wr.sym_last && !bank_done[b]));
    assign q_in[b].marker = (wr_bank != 1'(b));
    assign q_in[b].sym_end = i_wr.sym_last || wr_bank_end[b];
    assign q_in[b].word = ring_add(wr_base, i_wr.addr >> 1);
    assign q_in[b].data = i_wr.data;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_bank_count_r[0] <= '0;
      wr_bank_count_r[1] <= '0;
    end else if (wr_fire) begin
      for (int b = 0; b < 2; b++) begin
        if (i_wr.sym_last) wr_bank_count_r[b] <= '0;
        else if (wr_bank == 1'(b)) wr_bank_count_r[b] <= wr_bank_count_r[b] + 1'b1;
      end
    end
  end

  // symbol sizes
  logic size_ready;
  logic size_valid;
  logic size_pop;
  logic [6:0] size_head;
  logic [D_CNT_W-1:0] size_count;

  mh_fifo #(
      .WIDTH(7),
      .DEPTH(D_DEPTH)
  ) u_size (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(wr_fire && wr_first),
      .o_ready(size_ready),
      .i_data (i_wr.num_rb),
      .o_valid(size_valid),
      .i_ready(size_pop),
      .o_data (size_head),
      .o_count(size_count)
  );

  // arrival times of the symbols not yet due
  // A symbol is due IDFT_DELAY cycles after its first element, so a one-bit delay line of that
  // length marks the cycle in which it falls due, and a count of the symbols in the line stands
  // for a queue of IDFT_STAMP_DEPTH arrival times. The line has no reset. Its output is ignored
  // until it has shifted for IDFT_DELAY cycles since reset.
  logic [IDFT_DELAY-1:0] arrival_r;
  logic [T_W-1:0] warm_count_r;
  logic warm;
  logic [S_CNT_W-1:0] stamp_count_r;
  logic stamp_ready;
  logic stamp_push;
  logic stamp_pop;
  logic [END_W-1:0] due_r;

  assign warm = (warm_count_r == T_W'(IDFT_DELAY));
  assign stamp_ready = (stamp_count_r != S_CNT_W'(S_DEPTH));
  assign stamp_push = wr_fire && wr_first;
  assign stamp_pop = warm && arrival_r[IDFT_DELAY-1];
  assign desc_ready = size_ready && stamp_ready;

  always_ff @(posedge i_clk) begin
    arrival_r <= {arrival_r[IDFT_DELAY-2:0], stamp_push};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      warm_count_r  <= '0;
      stamp_count_r <= '0;
    end else begin
      if (!warm) warm_count_r <= warm_count_r + 1'b1;
      stamp_count_r <= stamp_count_r + S_CNT_W'(stamp_push) - S_CNT_W'(stamp_pop);
    end
  end

  // read address stage
  logic rd_a_valid_r;
  logic [A_W-1:0] rd_a_word_r;
  logic rd_a_bank_r;
  logic rd_a_last_r;
  logic [A_W-1:0] rd_a_half_r;
  logic [A_W-1:0] rd_base_r;
  logic rd_fire;
  logic rd_pop;

  assign rd_pop = i_rd_en && i_rd_last;
  assign rd_fire = rd_a_valid_r && i_rd_adv;
  assign release_fire = rd_fire && rd_a_last_r;
  assign release_half = rd_a_half_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_a_valid_r <= 1'b0;
      rd_base_r <= '0;
    end else begin
      if (i_rd_adv) rd_a_valid_r <= i_rd_en;
      if (rd_pop) rd_base_r <= ring_add(rd_base_r, half_size(o_rd_num_rb));
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_adv && i_rd_en) begin
      rd_a_word_r <= ring_add(rd_base_r, i_rd_addr >> 1);
      rd_a_bank_r <= bank_of(i_rd_addr);
      rd_a_last_r <= i_rd_last;
      rd_a_half_r <= half_size(o_rd_num_rb);
    end
  end

  // queue drain, into a bank the reader leaves free
  // A read held by a downstream stall leaves its bank free, so that the queues drain while the
  // stage waits.
  logic [1:0] q_valid;
  logic [1:0] q_pop;
  logic [1:0] bank_we;
  logic [1:0] bank_re;
  logic [1:0] end_seen;
  queue_t q_head[2];
  logic [Q_CNT_W-1:0] q_count[2];

  for (genvar b = 0; b < 2; b++) begin : g_queue
    mh_fifo #(
        .WIDTH($bits(queue_t)),
        .DEPTH(Q_DEPTH)
    ) u_queue (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(q_push[b]),
        .o_ready(q_ready[b]),
        .i_data (q_in[b]),
        .o_valid(q_valid[b]),
        .i_ready(q_pop[b]),
        .o_data (q_head[b]),
        .o_count(q_count[b])
    );

    assign q_pop[b] = q_valid[b] && (q_head[b].marker || !bank_re[b]);
    assign bank_we[b] = q_pop[b] && !q_head[b].marker;
    assign bank_re[b] = rd_fire && (rd_a_bank_r == 1'(b));
    assign end_seen[b] = q_pop[b] && q_head[b].sym_end;
  end

  // symbols whose every element is in the banks, counted per queue
  logic [END_W-1:0] ends_r[2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ends_r[0] <= '0;
      ends_r[1] <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        ends_r[b] <= ends_r[b] + END_W'(end_seen[b]) - END_W'(rd_pop);
      end
    end
  end

  // due symbols, counted in arrival order, so the oldest held symbol is due when any is
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) due_r <= '0;
    else due_r <= due_r + END_W'(stamp_pop) - END_W'(rd_pop);
  end

  // head and next symbol
  logic head_valid_r;
  logic [6:0] head_num_rb_r;
  idft_plan_t head_plan_r;
  logic next_valid_r;
  logic [6:0] next_num_rb_r;
  logic head_take;

  assign head_take = rd_pop || !head_valid_r;
  assign size_pop  = size_valid && (!next_valid_r || head_take);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= 1'b0;
      next_valid_r <= 1'b0;
    end else begin
      if (head_take) head_valid_r <= next_valid_r;
      if (size_pop) next_valid_r <= 1'b1;
      else if (head_take) next_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (head_take && next_valid_r) begin
      head_num_rb_r <= next_num_rb_r;
      head_plan_r   <= idft_plan(next_num_rb_r);
    end
    if (size_pop) next_num_rb_r <= size_head;
  end

  assign o_rd_avail  = head_valid_r && (due_r != '0) && (ends_r[0] != '0) && (ends_r[1] != '0);
  assign o_rd_plan   = head_plan_r;
  assign o_rd_num_rb = head_num_rb_r;

  // banks
  logic [1:0] bank_en;
  logic [A_W-1:0] bank_addr[2];
  logic [WORD_W-1:0] bank_rdata[2];
  logic data_bank_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) data_bank_r <= 1'b0;
    else if (rd_fire) data_bank_r <= rd_a_bank_r;
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank
    assign bank_en[b]   = bank_we[b] || bank_re[b];
    assign bank_addr[b] = bank_we[b] ? q_head[b].word : rd_a_word_r;

    mh_ram_sp #(
        .WIDTH(WORD_W),
        .DEPTH(WORDS)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (bank_en[b]),
        .i_we   (bank_we[b]),
        .i_addr (bank_addr[b]),
        .i_wdata(q_head[b].data),
        .o_rdata(bank_rdata[b])
    );
  end

  assign o_rd_data = bank_rdata[data_bank_r];

`ifndef SYNTHESIS
  a_read_avail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_en |-> o_rd_avail && i_rd_adv);
  a_bank_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(|(bank_we & bank_re)));
  a_used_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) used_r <= (A_W + 1)'(WORDS));
  a_write_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_fire |-> i_wr.addr < A_W'(12 * int'(i_wr.num_rb)));
  a_read_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_en |-> i_rd_addr < o_rd_plan.size);
  a_ends_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(ends_r[0]) <= D_DEPTH + 2 && int'(ends_r[1]) <= D_DEPTH + 2);
  a_bank_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_fire |-> !bank_done[wr_bank]);
  a_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(q_count[0]) <= IDFT_QUEUE_BOUND && int'(q_count[1]) <= IDFT_QUEUE_BOUND);
  a_ends_follow_reads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_pop |-> ends_r[0] != '0 && ends_r[1] != '0);
  a_stamp_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stamp_pop |-> stamp_count_r != '0);
  a_stamp_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(stamp_count_r) <= S_DEPTH);
  a_due_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(due_r) <= int'(size_count) + int'(next_valid_r) + int'(head_valid_r));

  // The time queue can only be full while a symbol cut short by a kill is less than
  // IDFT_DELAY cycles old, because full-length symbols arrive at least 12 cycles apart.
  int sym_writes;
  int short_wait;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sym_writes <= 0;
      short_wait <= 0;
    end else begin
      if (short_wait > 0) short_wait <= short_wait - 1;
      if (wr_fire) begin
        sym_writes <= i_wr.sym_last ? 0 : sym_writes + 1;
        if (i_wr.sym_last && sym_writes + 1 < 12 * int'(i_wr.num_rb)) short_wait <= IDFT_DELAY;
      end
    end
  end

  a_stamp_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_valid && wr_first && !stamp_ready |-> short_wait != 0);
`endif

endmodule
