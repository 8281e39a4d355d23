package mh_formal_ring_pkg;
  import mh_pkg::*;
  import mh_ctl_pkg::*;

  // ring arithmetic written from the specification
  function automatic logic [AXI_ADDR_W-1:0] entry_addr(input logic [AXI_ADDR_W-1:0] base,
                                                       input logic [RING_IDX_W-1:0] idx,
                                                       input logic [RING_SIZE_W-1:0] n);
    logic [RING_IDX_W-1:0] entry;
    entry = idx % RING_IDX_W'(32'd1 << n);
    return base + AXI_ADDR_W'(entry) * AXI_ADDR_W'(32);
  endfunction

  function automatic logic [RING_IDX_W-1:0] distance(input logic [RING_IDX_W-1:0] to,
                                                     input logic [RING_IDX_W-1:0] from,
                                                     input logic [RING_IDX_W-1:0] mask);
    return (to - from) & mask;
  endfunction

endpackage
