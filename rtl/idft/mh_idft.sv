module mh_idft
  import mh_pkg::*;
  import mh_idft_pkg::*;
#(
    // Fewer stages than IDFT_STAGES give a reduced build for layout only, which no longer
    // computes the transform.
    parameter int STAGES = IDFT_STAGES
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_eq_valid,
    output logic                        o_eq_ready,
    input  eq_re_t                      i_eq,
    output logic                        o_td_valid,
    input  logic                        i_td_ready,
    output idft_smp_t                   o_td,
    input  logic                        i_kill_valid,
    input  logic      [     SLOT_W-1:0] i_kill_slot,
    output logic      [N_JOB_SLOTS-1:0] o_busy
);

  // symbols in flight: every stage buffer holds up to IDFT_DESC_DEPTH + 2 of them
  localparam int META_DEPTH = 1024;
  localparam int META_PTR_W = $clog2(META_DEPTH);
  localparam int NEAR_DEPTH = 4;
  // A kill advances the epoch of a slot only when a live symbol of the slot was queued since
  // the last advance. Symbols queued after a symbol leave after it, so at most
  // META_DEPTH + NEAR_DEPTH advances pass while one symbol is queued, and its epoch value
  // cannot come back before it leaves.
  localparam int EPOCH_W = META_PTR_W + 1;
  localparam int LIVE_W = META_PTR_W + 1;
  localparam int OUT_DEPTH = 4;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    mod_e modulation;
    logic [30:0] c_init;
    logic [SYM_W-1:0] symbol;
    logic last_job;
    logic [MU_W-1:0] mu;
  } meta_t;

  typedef struct packed {
    logic signed [EQ_W-1:0] re;
    logic signed [EQ_W-1:0] im;
    logic first;
    logic last;
  } out_t;

  // input register
  // Elements wait in a two-entry buffer, so that the room check of stage 0 and the slot epochs
  // start from flip-flops. A kill drops the buffered elements of its slot, as it would have
  // found them already taken into the stage buffer.
  logic [1:0] skid_valid_r;
  eq_re_t skid_data_r[2];
  logic skid_ready_r;
  logic port_keep;
  logic [1:0] skid_keep;
  logic [1:0] skid_valid_nxt;
  eq_re_t skid_data_nxt[2];
  logic in_head_valid;
  eq_re_t in_head;

  // input side, written in natural order into the first stage buffer
  logic in_ready;
  logic in_take;
  logic in_fire;
  logic [IDFT_ADDR_W-1:0] in_index_r;
  logic [SLOT_W-1:0] in_slot_r;
  logic [RB_W-1:0] in_num_rb_r;
  logic in_killed_r;
  logic in_abort_r;
  logic abort_fire;
  logic kill_in;
  logic in_partial;
  logic meta_full;
  idft_wr_t in_wr;

  assign o_eq_ready = skid_ready_r;
  assign port_keep = i_eq_valid && skid_ready_r && !(i_kill_valid && (i_kill_slot == i_eq.slot));
  assign in_head_valid = skid_valid_r[0];
  assign in_head = skid_data_r[0];

  for (genvar e = 0; e < 2; e++) begin : g_skid_keep
    assign skid_keep[e] = skid_valid_r[e] && !(e == 0 && in_fire) &&
        !(i_kill_valid && (i_kill_slot == skid_data_r[e].slot));
  end

  // kept entries move to the front, in arrival order
  always_comb begin
    skid_valid_nxt   = '0;
    skid_data_nxt[0] = skid_data_r[0];
    skid_data_nxt[1] = skid_data_r[1];
    if (skid_keep[0]) begin
      skid_valid_nxt[0] = 1'b1;
      if (skid_keep[1]) begin
        skid_valid_nxt[1] = 1'b1;
      end else if (port_keep) begin
        skid_valid_nxt[1] = 1'b1;
        skid_data_nxt[1]  = i_eq;
      end
    end else if (skid_keep[1]) begin
      skid_valid_nxt[0] = 1'b1;
      skid_data_nxt[0]  = skid_data_r[1];
      if (port_keep) begin
        skid_valid_nxt[1] = 1'b1;
        skid_data_nxt[1]  = i_eq;
      end
    end else if (port_keep) begin
      skid_valid_nxt[0] = 1'b1;
      skid_data_nxt[0]  = i_eq;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      skid_valid_r <= '0;
      skid_ready_r <= 1'b0;
    end else begin
      skid_valid_r <= skid_valid_nxt;
      skid_ready_r <= !skid_valid_nxt[1];
    end
  end

  always_ff @(posedge i_clk) begin
    skid_data_r[0] <= skid_data_nxt[0];
    skid_data_r[1] <= skid_data_nxt[1];
  end

  assign in_take = in_ready && !meta_full && !in_abort_r;
  assign in_fire = in_head_valid && in_take;
  assign abort_fire = in_abort_r && in_ready && !meta_full;
  assign kill_in = i_kill_valid &&
      (i_kill_slot == ((in_fire && in_head.first) ? in_head.slot : in_slot_r));
  assign in_partial = in_fire ? !in_head.last : (in_index_r != '0);

  // a symbol cut short by a kill is closed with one write to its last address, so that the
  // stage buffers keep their framing, and it leaves the unit as a killed symbol
  always_comb begin
    if (in_abort_r) begin
      in_wr.addr = IDFT_ADDR_W'(12 * int'(in_num_rb_r) - 1);
      in_wr.num_rb = in_num_rb_r;
      in_wr.sym_last = 1'b1;
      in_wr.data = '0;
    end else begin
      in_wr.addr = in_index_r;
      in_wr.num_rb = in_head.num_rb;
      in_wr.sym_last = in_head.last;
      in_wr.data.re = IDFT_DATA_W'(in_head.re) <<< IDFT_GUARD;
      in_wr.data.im = IDFT_DATA_W'(in_head.im) <<< IDFT_GUARD;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_index_r  <= '0;
      in_slot_r   <= '0;
      in_num_rb_r <= '0;
      in_killed_r <= 1'b0;
      in_abort_r  <= 1'b0;
    end else begin
      if (in_fire) begin
        in_index_r <= in_head.last ? '0 : in_index_r + 1'b1;
        if (in_head.first) begin
          in_slot_r   <= in_head.slot;
          in_num_rb_r <= in_head.num_rb;
        end
      end
      if (abort_fire) in_index_r <= '0;

      if (in_fire && in_head.first) in_killed_r <= kill_in;
      else if (kill_in) in_killed_r <= 1'b1;

      if (abort_fire) in_abort_r <= 1'b0;
      else if (kill_in && in_partial) in_abort_r <= 1'b1;
    end
  end

  // stage cascade
  logic [STAGES:0] chain_valid;
  logic [STAGES:0] chain_ready;
  idft_wr_t chain_wr[STAGES+1];

  assign chain_valid[0] = (in_head_valid && !in_abort_r && !meta_full) || abort_fire;
  assign chain_wr[0] = in_wr;
  assign in_ready = chain_ready[0];

  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    mh_idft_stage #(
        .STAGE(s)
    ) u_stage (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_wr_valid(chain_valid[s]),
        .o_wr_ready(chain_ready[s]),
        .i_wr      (chain_wr[s]),
        .o_wr_valid(chain_valid[s+1]),
        .i_wr_ready(chain_ready[s+1]),
        .o_wr      (chain_wr[s+1])
    );
  end

  // natural-order read and size gain
  logic reorder_valid;
  logic reorder_ready;
  out_t reorder_out;

  mh_idft_out u_out (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(chain_valid[STAGES]),
      .o_wr_ready(chain_ready[STAGES]),
      .i_wr      (chain_wr[STAGES]),
      .o_valid   (reorder_valid),
      .i_ready   (reorder_ready),
      .o_re      (reorder_out.re),
      .o_im      (reorder_out.im),
      .o_first   (reorder_out.first),
      .o_last    (reorder_out.last)
  );

  logic out_valid;
  logic out_pop;
  out_t out_head;
  logic [$clog2(OUT_DEPTH+1)-1:0] out_count;

  mh_fifo #(
      .WIDTH($bits(out_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(reorder_valid),
      .o_ready(reorder_ready),
      .i_data (reorder_out),
      .o_valid(out_valid),
      .i_ready(out_pop),
      .o_data (out_head),
      .o_count(out_count)
  );

  // symbol settings, queued at the last input element and released with the last output;
  // a kill advances the slot's epoch, so that queued symbols of the slot are dropped at the
  // output without a search of the queue
  typedef struct packed {
    meta_t meta;
    logic [EPOCH_W-1:0] epoch;
    logic dead;
  } meta_entry_t;

  logic meta_push;
  logic meta_pop;
  logic push_dead;
  meta_t meta_in;
  meta_entry_t push_entry;
  logic [EPOCH_W-1:0] epoch_r[N_JOB_SLOTS];
  logic [LIVE_W-1:0] live_r[N_JOB_SLOTS];
  logic [META_PTR_W-1:0] meta_wr_ptr_r;
  logic [META_PTR_W-1:0] meta_rd_ptr_r;
  logic [META_PTR_W:0] meta_count_r;
  logic meta_fetch;
  logic meta_fetch_r;
  logic meta_write_r;
  meta_entry_t meta_wdata_r;
  logic [$bits(meta_entry_t)-1:0] meta_rdata;
  logic near_ready;
  logic near_valid;
  logic [$clog2(NEAR_DEPTH+1)-1:0] near_count;
  meta_entry_t head_entry;
  meta_t meta_head;
  logic head_killed;

  assign meta_full = (meta_count_r == (META_PTR_W + 1)'(META_DEPTH));
  assign meta_push = (in_fire && in_head.last) || abort_fire;
  assign push_dead = in_killed_r || kill_in || abort_fire;

  assign meta_in.slot = in_abort_r ? in_slot_r : in_head.slot;
  assign meta_in.modulation = in_head.modulation;
  assign meta_in.c_init = in_head.c_init;
  assign meta_in.symbol = in_head.symbol;
  assign meta_in.last_job = in_head.last_job;
  assign meta_in.mu = in_head.mu;

  assign push_entry.meta = meta_in;
  assign push_entry.epoch = epoch_r[meta_in.slot];
  assign push_entry.dead = push_dead;

  // The queue ram is written one cycle after the push, because the push follows the input
  // handshake and the address pins of the ram tiles leave no time for it in the same cycle.
  // The count includes the pending write, and a read ahead into the short queue waits for a
  // cycle without a write, so every entry it reads is written.
  assign meta_fetch = !meta_write_r && (meta_count_r != '0) &&
      (int'(near_count) + int'(meta_fetch_r) < NEAR_DEPTH - 1);

  always_ff @(posedge i_clk) begin
    if (meta_push) meta_wdata_r <= push_entry;
  end

  mh_ram_sp #(
      .WIDTH($bits(meta_entry_t)),
      .DEPTH(META_DEPTH)
  ) u_meta_ram (
      .i_clk  (i_clk),
      .i_en   (meta_write_r || meta_fetch),
      .i_we   (meta_write_r),
      .i_addr (meta_write_r ? meta_wr_ptr_r : meta_rd_ptr_r),
      .i_wdata(meta_wdata_r),
      .o_rdata(meta_rdata)
  );

  mh_fifo #(
      .WIDTH($bits(meta_entry_t)),
      .DEPTH(NEAR_DEPTH)
  ) u_meta_near (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(meta_fetch_r),
      .o_ready(near_ready),
      .i_data (meta_rdata),
      .o_valid(near_valid),
      .i_ready(meta_pop),
      .o_data (head_entry),
      .o_count(near_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      meta_wr_ptr_r <= '0;
      meta_rd_ptr_r <= '0;
      meta_count_r  <= '0;
      meta_fetch_r  <= 1'b0;
      meta_write_r  <= 1'b0;
    end else begin
      meta_fetch_r <= meta_fetch;
      meta_write_r <= meta_push;
      if (meta_write_r) meta_wr_ptr_r <= meta_wr_ptr_r + 1'b1;
      if (meta_fetch) meta_rd_ptr_r <= meta_rd_ptr_r + 1'b1;
      meta_count_r <= meta_count_r + (META_PTR_W + 1)'(meta_push) - (META_PTR_W + 1)'(meta_fetch);
    end
  end

  // per-slot epoch and count of live queued symbols
  logic [N_JOB_SLOTS-1:0] epoch_step;

  assign meta_head   = head_entry.meta;
  assign head_killed = head_entry.dead || (head_entry.epoch != epoch_r[meta_head.slot]);

  always_comb begin
    for (int i = 0; i < N_JOB_SLOTS; i++) begin
      epoch_step[i] = i_kill_valid && (int'(i_kill_slot) == i) &&
          ((live_r[i] != '0) || (meta_push && !push_dead && (int'(meta_in.slot) == i)));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < N_JOB_SLOTS; i++) begin
        epoch_r[i] <= '0;
        live_r[i]  <= '0;
      end
    end else begin
      for (int i = 0; i < N_JOB_SLOTS; i++) begin
        if (epoch_step[i]) epoch_r[i] <= epoch_r[i] + 1'b1;
        if (i_kill_valid && (int'(i_kill_slot) == i)) begin
          live_r[i] <= '0;
        end else begin
          live_r[i] <= live_r[i] +
              LIVE_W'(meta_push && !push_dead && (int'(meta_in.slot) == i)) -
              LIVE_W'(meta_pop && !head_killed && (int'(meta_head.slot) == i));
        end
      end
    end
  end

  // output, elements of a killed slot are dropped here
  assign meta_pop = out_pop && out_head.last;
  assign out_pop = out_valid && near_valid && (i_td_ready || head_killed);
  assign o_td_valid = out_valid && near_valid && !head_killed;
  assign o_td.slot = meta_head.slot;
  assign o_td.modulation = meta_head.modulation;
  assign o_td.c_init = meta_head.c_init;
  assign o_td.symbol = meta_head.symbol;
  assign o_td.first = out_head.first;
  assign o_td.last = out_head.last;
  assign o_td.last_job = meta_head.last_job && out_head.last;
  assign o_td.re = out_head.re;
  assign o_td.im = out_head.im;
  assign o_td.mu = meta_head.mu;

  // busy
  always_comb begin
    for (int i = 0; i < N_JOB_SLOTS; i++) o_busy[i] = (live_r[i] != '0);
    if ((in_index_r != '0) && !in_killed_r && !in_abort_r) o_busy[in_slot_r] = 1'b1;
    for (int e = 0; e < 2; e++) begin
      if (skid_valid_r[e]) o_busy[skid_data_r[e].slot] = 1'b1;
    end
  end

`ifndef SYNTHESIS
  // queued live symbols per slot and epoch
  int held[N_JOB_SLOTS][2**EPOCH_W];
  logic epoch_clash;
  logic held_push;
  logic held_pop;

  assign held_push = meta_push && !push_dead;
  assign held_pop  = meta_pop && !head_entry.dead;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < N_JOB_SLOTS; i++) begin
        for (int e = 0; e < 2 ** EPOCH_W; e++) held[i][e] <= 0;
      end
    end else if (!(held_push && held_pop && meta_in.slot == meta_head.slot &&
                   push_entry.epoch == head_entry.epoch)) begin
      if (held_push)
        held[meta_in.slot][push_entry.epoch] <= held[meta_in.slot][push_entry.epoch] + 1;
      if (held_pop)
        held[meta_head.slot][head_entry.epoch] <= held[meta_head.slot][head_entry.epoch] - 1;
    end
  end

  always_comb begin
    epoch_clash = 1'b0;
    for (int i = 0; i < N_JOB_SLOTS; i++) begin
      if (epoch_step[i] && held[i][EPOCH_W'(epoch_r[i]+1'b1)] != 0) epoch_clash = 1'b1;
    end
  end

  if (2 ** EPOCH_W <= META_DEPTH + NEAR_DEPTH) begin : g_epoch_width
    $error("EPOCH_W too small for the symbol queue");
  end

  a_epoch_unheld :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !epoch_clash);
  a_in_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_fire |-> in_head.first == (in_index_r == '0));
  a_in_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_fire |-> in_head.last == (in_index_r == IDFT_ADDR_W'(12 * int'(in_head.num_rb) - 1)));
  a_in_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_eq_valid && !o_eq_ready && !i_kill_valid |=> i_eq_valid);
  a_skid_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(skid_keep[0] && skid_keep[1] && port_keep));
  a_meta_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) meta_push |-> !meta_full);
  a_meta_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_valid |-> near_valid);
  a_near_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) meta_fetch_r |-> near_ready);
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_td_valid && !i_td_ready && !(i_kill_valid && i_kill_slot == o_td.slot)
      |=> o_td_valid && $stable(
      o_td
  ));
  a_out_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(out_count) <= OUT_DEPTH);
`endif

endmodule
