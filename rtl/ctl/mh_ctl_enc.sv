module mh_ctl_enc
  import mh_pkg::*;
  import mh_ctl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // admitted encode jobs not yet handed over, and their admission order
    input logic [N_JOB_SLOTS-1:0]                  i_waiting,
    input logic [N_JOB_SLOTS-1:0][N_JOB_SLOTS-1:0] i_older,

    // kill picked in this cycle, sent to the units in the next
    input logic              i_kill_valid,
    input logic [SLOT_W-1:0] i_kill_slot,

    // job record read, shared with dispatch and the completion builder
    output logic                  o_rec_read,
    output logic     [SLOT_W-1:0] o_rec_slot,
    input  logic                  i_rec_grant,
    input  job_rec_t              i_rec,

    // encoder
    output logic     o_job_valid,
    input  logic     i_job_ready,
    output enc_job_t o_job,

    // handed over in this cycle, and the slots handed over in the two cycles before
    output logic                   o_taken,
    output logic [     SLOT_W-1:0] o_taken_slot,
    output logic [N_JOB_SLOTS-1:0] o_guard
);

  localparam int N = N_JOB_SLOTS;

  typedef enum logic [1:0] {
    E_IDLE,
    E_READ,
    E_DATA,
    E_SEND
  } state_e;

  state_e                            state_r;
  logic     [SLOT_W-1:0]             slot_r;
  job_rec_t                          rec_r;
  logic     [     N-1:0]             oldest;
  logic     [SLOT_W-1:0]             pick;
  logic                              withdraw;
  logic     [       1:0]             guard_valid_r;
  logic     [       1:0][SLOT_W-1:0] guard_slot_r;

  // oldest waiting job, through the admission age matrix
  always_comb begin
    for (int s = 0; s < N; s++) oldest[s] = i_waiting[s] && !(|(i_waiting & i_older[s]));
    pick = index_of(oldest);
  end

  // a job killed before the encoder took it is withdrawn, so its kill never waits on the
  // encoder and the encoder never sees a job after its kill
  assign o_taken = (state_r == E_SEND) && i_job_ready;
  assign o_taken_slot = slot_r;
  assign withdraw = (state_r != E_IDLE) && i_kill_valid && (i_kill_slot == slot_r) && !o_taken;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= E_IDLE;
      slot_r  <= '0;
    end else if (withdraw) begin
      state_r <= E_IDLE;
    end else begin
      case (state_r)
        E_IDLE: begin
          if (|i_waiting) begin
            slot_r  <= pick;
            state_r <= E_READ;
          end
        end
        E_READ:  if (i_rec_grant) state_r <= E_DATA;
        E_DATA:  state_r <= E_SEND;
        E_SEND:  if (i_job_ready) state_r <= E_IDLE;
        default: state_r <= E_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == E_DATA) rec_r <= i_rec;
  end

  assign o_rec_read  = (state_r == E_READ);
  assign o_rec_slot  = slot_r;

  assign o_job_valid = (state_r == E_SEND);
  always_comb begin
    o_job.slot = slot_r;
    o_job.carrier = rec_r.job.carrier;
    o_job.modulation = rec_r.job.modulation;
    o_job.num_rb = rec_r.job.num_rb;
    o_job.rv = rec_r.job.rv;
    o_job.tb_size = rec_r.job.tb_size;
    o_job.seg = rec_r.job.seg;
    o_job.in_addr = rec_r.in_addr;
    o_job.out_addr = rec_r.job.out_addr;
  end

  // the encoder raises its busy bit for a job some cycles after taking it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      guard_valid_r <= '0;
      guard_slot_r  <= '0;
    end else begin
      guard_valid_r <= {guard_valid_r[0], o_taken};
      guard_slot_r  <= {guard_slot_r[0], slot_r};
    end
  end

  always_comb begin
    o_guard = '0;
    for (int g = 0; g < 2; g++) if (guard_valid_r[g]) o_guard[guard_slot_r[g]] = 1'b1;
  end

  logic unused_rec;
  assign unused_rec = ^{rec_r.desc_index, rec_r.no_stored_data};

`ifndef SYNTHESIS
  a_job_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_job_valid && !i_job_ready && !withdraw |=> o_job_valid && $stable(
      o_job
  ));
  a_pick_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == E_IDLE) && (|i_waiting) |-> $onehot(
      oldest
  ));
  a_record_is_encode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_job_valid |-> rec_r.encode);
`endif

endmodule
