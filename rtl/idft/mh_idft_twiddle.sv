module mh_idft_twiddle
  import mh_idft_pkg::*;
  import mh_idft_table_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_en,
    // phase bits below 2^-24 of a turn are dropped, they are under the table's own error
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [IDFT_PHASE_W-1:0] i_phase,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic signed [ IDFT_COEF_W-1:0] o_re,
    output logic signed [ IDFT_COEF_W-1:0] o_im
);

  // 2*pi*2^12, turns the phase remainder into radians at 2^-24
  localparam logic [14:0] TWO_PI_Q12 = 15'd25736;

  logic [1:0] quad1_r;
  logic [8:0] index1_r;
  logic signed [13:0] frac1_r;
  logic upper;
  logic [7:0] octant_index;
  logic [15:0] octant_sin;
  logic [15:0] octant_cos;
  logic [1:0] quad2_r;
  logic [15:0] sin2_r;
  logic [15:0] cos2_r;
  logic signed [17:0] delta2_r;
  logic [1:0] quad3_r;
  logic signed [17:0] sin3_r;
  logic signed [17:0] cos3_r;
  logic signed [17:0] sin_delta3_r;
  logic signed [17:0] cos_delta3_r;
  logic signed [17:0] re4;
  logic signed [17:0] im4;
  logic signed [17:0] rot_re;
  logic signed [17:0] rot_im;
  logic signed [31:0] delta_wide;
  logic signed [35:0] sin_delta_wide;
  logic signed [35:0] cos_delta_wide;

  // split the phase at the nearest of 1,024 points
  always_ff @(posedge i_clk) begin
    if (i_en) begin
      quad1_r  <= i_phase[31:30];
      index1_r <= {1'b0, i_phase[29:22]} + {8'd0, i_phase[21]};
      frac1_r  <= $signed(i_phase[21:8]);
    end
  end

  // table and residual angle
  assign delta_wide = 32'(frac1_r) * $signed({17'd0, TWO_PI_Q12});

  // Points past the octant read the two tables the other way round, as sin(x) = cos(pi/2 - x).
  assign upper = (index1_r > 9'd128);
  assign octant_index = upper ? 8'(9'd256 - index1_r) : index1_r[7:0];
  assign octant_sin = octant_sine(octant_index);
  assign octant_cos = octant_cosine(octant_index);

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      quad2_r  <= quad1_r;
      sin2_r   <= upper ? octant_cos : octant_sin;
      cos2_r   <= upper ? octant_sin : octant_cos;
      delta2_r <= 18'(delta_wide >>> 12);
    end
  end

  // first-order correction
  assign sin_delta_wide = 36'($signed({2'b00, sin2_r})) * 36'(delta2_r);
  assign cos_delta_wide = 36'($signed({2'b00, cos2_r})) * 36'(delta2_r);

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      quad3_r <= quad2_r;
      sin3_r <= $signed({2'b00, sin2_r});
      cos3_r <= $signed({2'b00, cos2_r});
      sin_delta3_r <= 18'((sin_delta_wide + 36'sd8388608) >>> 24);
      cos_delta3_r <= 18'((cos_delta_wide + 36'sd8388608) >>> 24);
    end
  end

  // rotate by the quadrant and round to the coefficient format
  assign re4 = cos3_r - sin_delta3_r;
  assign im4 = sin3_r + cos_delta3_r;

  always_comb begin
    case (quad3_r)
      2'd0: begin
        rot_re = re4;
        rot_im = im4;
      end
      2'd1: begin
        rot_re = -im4;
        rot_im = re4;
      end
      2'd2: begin
        rot_re = -re4;
        rot_im = -im4;
      end
      default: begin
        rot_re = im4;
        rot_im = -re4;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      o_re <= IDFT_COEF_W'((rot_re + 18'sd1) >>> 1);
      o_im <= IDFT_COEF_W'((rot_im + 18'sd1) >>> 1);
    end
  end

endmodule
