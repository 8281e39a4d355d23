module mh_ctl_admit
  import mh_pkg::*;
  import mh_ctl_pkg::*;
#(
    parameter bit ENABLE_256QAM = 1'b1,
    parameter bit ENABLE_ENC = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // fetched descriptors
    input  logic        i_desc_valid,
    output logic        o_desc_ready,
    input  desc_entry_t i_desc,

    // settings
    input logic [   N_CARRIERS-1:0]             i_car_enable,
    input logic [HARQ_STRIDE_W-1:0]             i_harq_stride,
    input logic [  HARQ_SIZE_W-1:0]             i_harq_size,
    input logic [      N_SEEDS-1:0][SEED_W-1:0] i_seed,

    // segmentation service
    output logic            o_seg_valid,
    input  logic            i_seg_ready,
    output logic [TB_W-1:0] o_seg_tb_size,
    output mod_e            o_seg_modulation,
    output logic [RB_W-1:0] o_seg_num_rb,
    input  logic            i_seg_rsp_valid,
    input  logic            i_seg_legal,
    input  seg_t            i_seg,

    // harq acquire
    output logic          o_acq_valid,
    input  logic          i_acq_ready,
    output harq_acq_t     o_acq,
    input  logic          i_acq_rsp_valid,
    input  harq_acq_rsp_t i_acq_rsp,

    // free slot from the job table, admission to it
    input  logic                  i_free_valid,
    input  logic     [SLOT_W-1:0] i_free_slot,
    input  logic                  i_admit_hold,
    output logic                  o_admit_valid,
    output logic     [SLOT_W-1:0] o_admit_slot,
    output job_rec_t              o_admit_rec,
    output logic     [TIME_W-1:0] o_admit_deadline,

    // completion of a rejected descriptor, slot credit back
    output logic o_rej_valid,
    input  logic i_rej_ready,
    output cpl_t o_rej_cpl,
    output logic o_credit_return,
    output logic o_desc_error
);

  typedef enum logic [3:0] {
    S_IDLE,
    S_CHECK,
    S_SEG,
    S_SEG_WAIT,
    S_GEOM,
    S_GEOM_CHECK,
    S_ACQ,
    S_ACQ_WAIT,
    S_ADMIT,
    S_REJECT
  } state_e;

  localparam int E_LIMIT_W = 20;
  localparam int AREA_W = 20;
  localparam int WINDOW_W = PROC_W + 1 + HARQ_STRIDE_W;

  state_e                     state_r;
  desc_entry_t                entry_r;
  desc_t                      desc;
  status_e                    reject_status_r;
  logic                       fields_ok;
  seg_t                       seg_r;
  logic                       seg_legal_r;
  logic                       e_ok_r;
  logic        [  AREA_W-1:0] area_r;
  logic        [WINDOW_W-1:0] window_r;
  logic        [  SLOT_W-1:0] slot_r;
  harq_mode_e                 mode_r;
  logic                       no_stored_data_r;
  logic                       encode;

  assign desc   = entry_r.desc;

  // field checks of the descriptor; an encode job has no allocation, reference signal or process
  assign encode = (desc.opcode == OP_ENCODE);

  always_comb begin
    logic op_ok;
    logic mod_ok;
    logic rb_ok;
    logic zc_ok;
    logic tb_ok;
    logic addr_ok;
    op_ok = (desc.opcode == OP_DECODE) || (ENABLE_ENC && encode);
    mod_ok = ENABLE_256QAM || (desc.modulation != MOD_256QAM);
    rb_ok = legal_num_rb(desc.num_rb) &&
        (encode || (8'(desc.rb_start) + 8'(desc.num_rb) <= 8'(N_RB)));
    zc_ok = encode || ((desc.zc_root != '0) && (desc.zc_root < n_zc_of(desc.num_rb)) &&
                       (desc.n_cs <= NCS_W'(N_CS_MAX)));
    tb_ok = (desc.tb_size >= TB_W'(TB_MIN)) && (desc.tb_size[2:0] == 3'd0);
    addr_ok = (desc.out_addr_lo[4:0] == 5'd0) && (!encode || (desc.in_addr_lo[4:0] == 5'd0));
    fields_ok = op_ok && mod_ok && i_car_enable[desc.carrier] && rb_ok && zc_ok && tb_ok && addr_ok;
  end

  // rate checks per code block group: E_r <= 96 (K_r + 4)
  function automatic logic e_fits(input logic [G_W-1:0] e, input logic [K_W-1:0] k);
    logic [E_LIMIT_W-1:0] limit;
    limit = (E_LIMIT_W'(k) + E_LIMIT_W'(4)) * E_LIMIT_W'(96);
    return E_LIMIT_W'(e) <= limit;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= S_IDLE;
      entry_r <= '0;
      reject_status_r <= ST_ILLEGAL;
      seg_r <= '0;
      seg_legal_r <= 1'b0;
      e_ok_r <= 1'b0;
      area_r <= '0;
      window_r <= '0;
      slot_r <= '0;
      mode_r <= HM_NEW;
      no_stored_data_r <= 1'b0;
    end else begin
      case (state_r)
        S_IDLE: begin
          if (i_desc_valid) begin
            entry_r <= i_desc;
            if (i_desc.error) begin
              reject_status_r <= ST_DESC_ERROR;
              state_r <= S_REJECT;
            end else begin
              state_r <= S_CHECK;
            end
          end
        end
        S_CHECK: begin
          if (fields_ok) begin
            state_r <= S_SEG;
          end else begin
            reject_status_r <= ST_ILLEGAL;
            state_r <= S_REJECT;
          end
        end
        S_SEG: if (i_seg_ready) state_r <= S_SEG_WAIT;
        S_SEG_WAIT: begin
          if (i_seg_rsp_valid) begin
            seg_r <= i_seg;
            seg_legal_r <= i_seg_legal;
            state_r <= S_GEOM;
          end
        end
        S_GEOM: begin
          logic small_has_minus;
          logic small_has_plus;
          logic large_has_minus;
          logic large_has_plus;
          small_has_minus = (seg_r.n_small != '0) && (seg_r.c_minus != '0);
          small_has_plus  = (seg_r.n_small > seg_r.c_minus);
          large_has_minus = (seg_r.c_minus > seg_r.n_small);
          large_has_plus  = (seg_r.c > seg_r.n_small);
          e_ok_r <= !(small_has_minus && !e_fits(
              seg_r.e_small, seg_r.k_minus
          )) && !(small_has_plus && !e_fits(
              seg_r.e_small, seg_r.k_plus
          )) && !(large_has_minus && !e_fits(
              seg_r.e_large, seg_r.k_minus
          )) && !(large_has_plus && !e_fits(
              seg_r.e_large, seg_r.k_plus
          ));
          // C * 14336 as C * 16384 - C * 2048
          area_r <= (AREA_W'(seg_r.c) << 14) - (AREA_W'(seg_r.c) << 11);
          window_r <= WINDOW_W'(WINDOW_W'(desc.harq_proc) + 1'b1) * WINDOW_W'(i_harq_stride);
          state_r <= S_GEOM_CHECK;
        end
        S_GEOM_CHECK: begin
          if (seg_legal_r && (seg_r.c != '0) && (seg_r.c <= C_W'(C_MAX)) && e_ok_r
              && (encode || ((24'(area_r) <= i_harq_stride)
              && (window_r <= WINDOW_W'(i_harq_size))))) begin
            // the credit taken at fetch guarantees a free slot, and only this unit allocates
            if (i_free_valid) begin
              state_r <= encode ? S_ADMIT : S_ACQ;
              slot_r <= i_free_slot;
              mode_r <= HM_NEW;
              no_stored_data_r <= 1'b0;
            end
          end else begin
            reject_status_r <= ST_ILLEGAL;
            state_r <= S_REJECT;
          end
        end
        S_ACQ: if (i_acq_ready) state_r <= S_ACQ_WAIT;
        S_ACQ_WAIT: begin
          if (i_acq_rsp_valid) begin
            mode_r <= i_acq_rsp.mode;
            no_stored_data_r <= i_acq_rsp.no_stored_data;
            case (i_acq_rsp.result)
              ACQ_GRANTED: state_r <= S_ADMIT;
              ACQ_BUSY: begin
                reject_status_r <= ST_PROCESS_BUSY;
                state_r <= S_REJECT;
              end
              default: begin
                reject_status_r <= ST_ILLEGAL;
                state_r <= S_REJECT;
              end
            endcase
          end
        end
        S_ADMIT: if (!i_admit_hold) state_r <= S_IDLE;
        S_REJECT: if (i_rej_ready) state_r <= S_IDLE;
        default: state_r <= S_IDLE;
      endcase
    end
  end

  assign o_desc_ready = (state_r == S_IDLE);

  assign o_seg_valid = (state_r == S_SEG);
  assign o_seg_tb_size = desc.tb_size;
  assign o_seg_modulation = mod_e'(desc.modulation);
  assign o_seg_num_rb = desc.num_rb;

  assign o_acq_valid = (state_r == S_ACQ);
  always_comb begin
    o_acq.slot = slot_r;
    o_acq.harq_proc = desc.harq_proc;
    o_acq.ndi = desc.ndi;
    o_acq.tb_size = desc.tb_size;
  end

  // admitted job
  assign o_admit_valid = (state_r == S_ADMIT) && !i_admit_hold;
  assign o_admit_slot = slot_r;
  assign o_admit_deadline = desc.deadline;
  always_comb begin
    o_admit_rec = '0;
    o_admit_rec.job.slot = slot_r;
    o_admit_rec.job.carrier = desc.carrier;
    o_admit_rec.job.subframe = desc.subframe;
    o_admit_rec.job.modulation = mod_e'(desc.modulation);
    o_admit_rec.job.rb_start = desc.rb_start;
    o_admit_rec.job.num_rb = desc.num_rb;
    o_admit_rec.job.zc_root = desc.zc_root;
    o_admit_rec.job.n_cs = desc.n_cs;
    o_admit_rec.job.c_init = i_seed[desc.seed_idx] ^ (SEED_W'(desc.subframe) << 9);
    o_admit_rec.job.rv = desc.rv;
    o_admit_rec.job.harq_proc = desc.harq_proc;
    o_admit_rec.job.harq_mode = mode_r;
    o_admit_rec.job.tb_size = desc.tb_size;
    o_admit_rec.job.seg = seg_r;
    o_admit_rec.job.out_addr = {desc.out_addr_hi, desc.out_addr_lo};
    o_admit_rec.desc_index = DESC_INDEX_W'(entry_r.index);
    o_admit_rec.no_stored_data = no_stored_data_r;
    o_admit_rec.encode = encode;
    o_admit_rec.in_addr = {desc.in_addr_hi, desc.in_addr_lo};
  end

  // rejection completes at once; a failed read carries no usable fields
  assign o_rej_valid = (state_r == S_REJECT);
  always_comb begin
    o_rej_cpl = '0;
    o_rej_cpl.status = reject_status_r;
    o_rej_cpl.desc_index = DESC_INDEX_W'(entry_r.index);
    if (reject_status_r != ST_DESC_ERROR) begin
      o_rej_cpl.harq_proc = desc.harq_proc;
      o_rej_cpl.subframe  = desc.subframe;
    end
  end
  assign o_credit_return = (state_r == S_REJECT) && i_rej_ready;
  assign o_desc_error = (state_r == S_IDLE) && i_desc_valid && i_desc.error;

  logic unused_fields;
  assign unused_fields = ^{entry_r.error, desc.reserved0, desc.reserved1a, desc.reserved1b,
                           desc.reserved2, desc.reserved2a, desc.reserved2b, desc.reserved3,
                           desc.reserved6, desc.tag};

`ifndef SYNTHESIS
  a_seg_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_seg_valid && !i_seg_ready |=> o_seg_valid && $stable(
      o_seg_tb_size
  ));
  a_acq_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_acq_valid && !i_acq_ready |=> o_acq_valid && $stable(
      o_acq
  ));
  a_rej_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rej_valid && !i_rej_ready |=> o_rej_valid && $stable(
      o_rej_cpl
  ));
  a_acq_rsp_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_acq_rsp_valid |-> (state_r == S_ACQ_WAIT) && (i_acq_rsp.slot == slot_r));
  a_encode_no_acquire :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_acq_valid |-> !encode);
  a_seg_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_seg_rsp_valid |-> state_r == S_SEG_WAIT);
  if (!ENABLE_ENC) begin : g_no_encoder
    a_no_encode_admitted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_admit_valid |-> !o_admit_rec.encode);
  end
`endif

endmodule
