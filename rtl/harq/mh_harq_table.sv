module mh_harq_table
  import mh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // acquire at admission
    input  logic          i_acq_valid,
    output logic          o_acq_ready,
    input  harq_acq_t     i_acq,
    output logic          o_acq_rsp_valid,
    output harq_acq_rsp_t o_acq_rsp,

    // release at job end
    input  logic      i_rel_valid,
    output logic      o_rel_ready,
    input  harq_rel_t i_rel,

    // job outcome kept per slot by the data path
    input logic [N_JOB_SLOTS-1:0] i_fetch_error,
    input logic [N_JOB_SLOTS-1:0] i_write_error,

    // error mark of a process whose fetch failed
    input logic              i_mark_valid,
    input logic [PROC_W-1:0] i_mark_proc,

    // host command
    input  logic                     i_cmd_valid,
    input  logic        [PROC_W-1:0] i_cmd_proc,
    input  proc_cmd_e                i_cmd_op,
    output logic                     o_cmd_done,
    output proc_entry_t              o_cmd_entry,

    output logic o_init_done
);

  typedef enum logic [1:0] {
    OP_ACQUIRE,
    OP_RELEASE,
    OP_COMMAND,
    OP_MARK
  } op_e;

  typedef struct packed {
    op_e op;
    logic [PROC_W-1:0] proc;
    logic [SLOT_W-1:0] slot;
    logic ndi;
    logic [TB_W-1:0] tb_size;
    logic invalidate;
    proc_cmd_e cmd;
  } op_t;

  localparam int ENTRY_W = $bits(proc_entry_t);

  // per-slot job mode
  harq_mode_e mode_r[N_JOB_SLOTS];

  // init sweep
  logic init_done_r;
  logic [PROC_W-1:0] init_addr_r;

  // error marks wait here for a free pipeline cycle
  logic mark_valid;
  logic mark_pop;
  logic mark_push_ready;
  logic [PROC_W-1:0] mark_proc;
  logic [2:0] mark_count;

  // command holding register
  logic cmd_pending_r;
  logic [PROC_W-1:0] cmd_proc_r;
  proc_cmd_e cmd_op_r;

  // pipeline
  logic issue;
  op_t issue_op;
  logic s1_valid_r;
  op_t s1_op_r;
  logic s2_valid_r;
  logic [PROC_W-1:0] s2_proc_r;
  proc_entry_t s2_entry_r;
  proc_entry_t old_entry;
  proc_entry_t new_entry;
  proc_entry_t ram_rdata;
  logic ram_en;
  logic ram_we;
  logic [PROC_W-1:0] ram_addr;
  proc_entry_t ram_wdata;
  harq_acq_rsp_t acq_rsp;
  logic rel_ok;
  logic job_fetch_error;
  logic job_write_error;

  // one request per free cycle; a write in flight blocks the port
  assign issue = init_done_r && !s2_valid_r &&
      (mark_valid || i_rel_valid || i_acq_valid || cmd_pending_r);
  assign o_rel_ready = init_done_r && !s2_valid_r && !mark_valid;
  assign o_acq_ready = init_done_r && !s2_valid_r && !mark_valid && !i_rel_valid;
  assign mark_pop = issue && mark_valid;

  mh_fifo #(
      .WIDTH(PROC_W),
      .DEPTH(4)
  ) u_marks (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_mark_valid),
      .o_ready(mark_push_ready),
      .i_data (i_mark_proc),
      .o_valid(mark_valid),
      .i_ready(mark_pop),
      .o_data (mark_proc),
      .o_count(mark_count)
  );

  always_comb begin
    issue_op = '0;
    if (mark_valid) begin
      issue_op.op   = OP_MARK;
      issue_op.proc = mark_proc;
    end else if (i_rel_valid) begin
      issue_op.op = OP_RELEASE;
      issue_op.proc = i_rel.harq_proc;
      issue_op.slot = i_rel.slot;
      issue_op.invalidate = i_rel.invalidate;
    end else if (i_acq_valid) begin
      issue_op.op = OP_ACQUIRE;
      issue_op.proc = i_acq.harq_proc;
      issue_op.slot = i_acq.slot;
      issue_op.ndi = i_acq.ndi;
      issue_op.tb_size = i_acq.tb_size;
    end else begin
      issue_op.op   = OP_COMMAND;
      issue_op.proc = cmd_proc_r;
      issue_op.cmd  = cmd_op_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_pending_r <= 1'b0;
    end else begin
      if (i_cmd_valid && init_done_r && !cmd_pending_r) cmd_pending_r <= 1'b1;
      else if (issue && !mark_valid && !i_rel_valid && !i_acq_valid) cmd_pending_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_cmd_valid && !cmd_pending_r) begin
      cmd_proc_r <= i_cmd_proc;
      cmd_op_r   <= i_cmd_op;
    end
  end

  // single-port table
  always_comb begin
    ram_en = 1'b0;
    ram_we = 1'b0;
    ram_addr = issue_op.proc;
    ram_wdata = s2_entry_r;
    if (!init_done_r) begin
      ram_en = 1'b1;
      ram_we = 1'b1;
      ram_addr = init_addr_r;
      ram_wdata = '0;
    end else if (s2_valid_r) begin
      ram_en   = 1'b1;
      ram_we   = 1'b1;
      ram_addr = s2_proc_r;
    end else if (issue) begin
      ram_en = 1'b1;
    end
  end

  mh_ram_sp #(
      .WIDTH(ENTRY_W),
      .DEPTH(N_PROCESSES)
  ) u_table (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r <= 1'b0;
      init_addr_r <= '0;
    end else if (!init_done_r) begin
      init_addr_r <= init_addr_r + 1'b1;
      if (init_addr_r == PROC_W'(N_PROCESSES - 1)) init_done_r <= 1'b1;
    end
  end

  // read stage with bypass from the write stage
  assign old_entry = (s2_valid_r && s2_proc_r == s1_op_r.proc) ? s2_entry_r : ram_rdata;
  assign job_fetch_error = i_fetch_error[s1_op_r.slot];
  assign job_write_error = i_write_error[s1_op_r.slot];
  assign rel_ok = old_entry.owned && old_entry.owner == s1_op_r.slot;

  always_comb begin
    new_entry = old_entry;
    acq_rsp = '0;
    acq_rsp.slot = s1_op_r.slot;
    case (s1_op_r.op)
      OP_ACQUIRE: begin
        if (old_entry.owned) begin
          acq_rsp.result = ACQ_BUSY;
        end else if (old_entry.disabled) begin
          acq_rsp.result = ACQ_GRANTED;
          acq_rsp.mode = HM_DISABLED;
          new_entry.owned = 1'b1;
          new_entry.owner = s1_op_r.slot;
          new_entry.invalidate_at_release = 1'b0;
        end else if (old_entry.valid && old_entry.ndi == s1_op_r.ndi) begin
          if (old_entry.tb_size == s1_op_r.tb_size) begin
            acq_rsp.result = ACQ_GRANTED;
            acq_rsp.mode = HM_RETX;
            new_entry.owned = 1'b1;
            new_entry.owner = s1_op_r.slot;
            new_entry.invalidate_at_release = 1'b0;
          end else begin
            acq_rsp.result = ACQ_ILLEGAL;
          end
        end else begin
          acq_rsp.result = ACQ_GRANTED;
          acq_rsp.mode = HM_NEW;
          acq_rsp.no_stored_data = !old_entry.valid && old_entry.ndi == s1_op_r.ndi;
          new_entry.valid = 1'b0;
          new_entry.owned = 1'b1;
          new_entry.owner = s1_op_r.slot;
          new_entry.ndi = s1_op_r.ndi;
          new_entry.tb_size = s1_op_r.tb_size;
          new_entry.error_mark = 1'b0;
          new_entry.invalidate_at_release = 1'b0;
        end
      end
      OP_RELEASE: begin
        if (rel_ok) begin
          new_entry.owned = 1'b0;
          new_entry.owner = '0;
          new_entry.invalidate_at_release = 1'b0;
          new_entry.valid = !(s1_op_r.invalidate || job_write_error ||
                              old_entry.invalidate_at_release ||
                              mode_r[s1_op_r.slot] == HM_DISABLED);
          if (job_fetch_error) new_entry.error_mark = 1'b1;
        end
      end
      OP_MARK: new_entry.error_mark = 1'b1;
      default: begin
        case (s1_op_r.cmd)
          PC_FLUSH: begin
            if (old_entry.owned) new_entry.invalidate_at_release = 1'b1;
            else new_entry.valid = 1'b0;
          end
          PC_DISABLE: begin
            new_entry.disabled = 1'b1;
            if (old_entry.owned) new_entry.invalidate_at_release = 1'b1;
            else new_entry.valid = 1'b0;
          end
          PC_ENABLE: new_entry.disabled = 1'b0;
          default:   ;
        endcase
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= issue;
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) s1_op_r <= issue_op;
    if (s1_valid_r) begin
      s2_proc_r  <= s1_op_r.proc;
      s2_entry_r <= new_entry;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r && s1_op_r.op == OP_ACQUIRE && acq_rsp.result == ACQ_GRANTED)
      mode_r[s1_op_r.slot] <= acq_rsp.mode;
  end

  // responses
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_acq_rsp_valid <= 1'b0;
      o_cmd_done <= 1'b0;
    end else begin
      o_acq_rsp_valid <= s1_valid_r && s1_op_r.op == OP_ACQUIRE;
      o_cmd_done <= s1_valid_r && s1_op_r.op == OP_COMMAND;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      o_acq_rsp   <= acq_rsp;
      o_cmd_entry <= (s1_op_r.cmd == PC_READ) ? old_entry : new_entry;
    end
  end

  assign o_init_done = init_done_r;

`ifndef SYNTHESIS
  a_acq_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_acq_valid && !o_acq_ready |=> i_acq_valid && $stable(
      i_acq
  ));
  a_rel_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rel_valid && !o_rel_ready |=> i_rel_valid && $stable(
      i_rel
  ));
  a_release_by_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_valid_r && s1_op_r.op == OP_RELEASE |-> rel_ok);
  a_no_command_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd_valid |-> !cmd_pending_r);
  a_mark_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mark_valid |-> mark_push_ready && mark_count < 3'd4);
  a_port_shared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(issue && s2_valid_r));
  a_release_unlocks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_valid_r && (s1_op_r.op == OP_RELEASE) && rel_ok |=> s2_valid_r && !s2_entry_r.owned);
  a_owner_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_valid_r && s1_op_r.op == OP_ACQUIRE && acq_rsp.result == ACQ_GRANTED |->
      !old_entry.owned);
`endif

endmodule
