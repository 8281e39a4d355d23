package mh_trig_pkg;

  localparam int TRIG_W = 16;

  typedef struct packed {
    logic signed [TRIG_W-1:0] cos;
    logic signed [TRIG_W-1:0] sin;
  } cos_sin_t;

  // cos and sin of an angle from a quarter-wave cosine table: near is the entry at the offset
  // into the quadrant, far the entry at a quarter minus that offset
  function automatic cos_sin_t quadrant_map(input logic [1:0] quadrant,
                                            input logic signed [TRIG_W-1:0] near,
                                            input logic signed [TRIG_W-1:0] far);
    cos_sin_t result;
    unique case (quadrant)
      2'd0: begin
        result.cos = near;
        result.sin = far;
      end
      2'd1: begin
        result.cos = -far;
        result.sin = near;
      end
      2'd2: begin
        result.cos = -near;
        result.sin = -far;
      end
      default: begin
        result.cos = far;
        result.sin = -near;
      end
    endcase
    return result;
  endfunction

endpackage
