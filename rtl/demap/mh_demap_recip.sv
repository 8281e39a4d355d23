module mh_demap_recip
  import mh_demap_pkg::*;
  import mh_demap_table_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_en,
    input  logic [15:0] i_value,
    output logic [15:0] o_norm,
    output logic [ 3:0] o_shift,
    output logic [15:0] o_recip
);

  // stage 1: leading-zero normalisation, value = norm * 2^-shift
  logic [ 3:0] lead;
  logic [15:0] norm1_r;
  logic [ 3:0] shift1_r;

  always_comb begin
    lead = 4'd15;
    for (int i = 0; i < 16; i++) begin
      if (i_value[i]) lead = 4'(15 - i);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      norm1_r  <= i_value << lead;
      shift1_r <= lead;
    end
  end

  // stage 2: seed
  logic [15:0] norm2_r;
  logic [ 3:0] shift2_r;
  logic [15:0] seed2_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      norm2_r  <= norm1_r;
      shift2_r <= shift1_r;
      seed2_r  <= recip_seed(norm1_r[14-:SEED_W]);
    end
  end

  // stage 3 and 4: one Newton-Raphson step, r * (2 - m*r)
  logic [15:0] norm3_r;
  logic [ 3:0] shift3_r;
  logic [15:0] seed3_r;
  logic [31:0] error3_r;
  logic [31:0] correction;
  logic [17:0] correction_hi;
  logic [33:0] refined;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      norm3_r  <= norm2_r;
      shift3_r <= shift2_r;
      seed3_r  <= seed2_r;
      error3_r <= norm2_r * seed2_r;
    end
  end

  assign correction = 32'h8000_0000 - error3_r;
  assign correction_hi = 18'(correction >> 14);
  assign refined = 34'(seed3_r) * 34'(correction_hi);

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      o_norm  <= norm3_r;
      o_shift <= shift3_r;
      o_recip <= 16'((refined + 34'h8000) >> 16);
    end
  end

endmodule
