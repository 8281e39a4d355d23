package mh_demap_pkg;

  localparam int SEED_W = 6;
  localparam int XHAT_W = 24;
  localparam int SLOPE_W = 16;
  localparam int OFFSET_W = 32;
  localparam int METRIC_W = 30;
  localparam int SINR_W = 17;

  typedef struct packed {
    logic signed [SLOPE_W-1:0]  slope;
    logic signed [OFFSET_W-1:0] offset;
  } region_coef_t;

endpackage
