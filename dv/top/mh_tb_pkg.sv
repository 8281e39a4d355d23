package mh_tb_pkg;

  // register header through dpi
  import "DPI-C" function int mh_reg_addr(
    input string name,
    input int index
  );
  import "DPI-C" function int mh_reg_count(input string name);
  import "DPI-C" function int mh_reg_rw_mask(input string name);
  import "DPI-C" function int mh_reg_reset(
    input string name,
    output int value
  );
  import "DPI-C" function int mh_reg_expect(
    input string name,
    input int written
  );
  import "DPI-C" function int mh_field_get(
    input string name,
    input int value
  );
  import "DPI-C" function int mh_field_put(
    input string name,
    input int value
  );
  import "DPI-C" function int mh_field_mask(input string name);
  import "DPI-C" function int mh_field_word(input string name);
  import "DPI-C" function int mh_const(input string name);
  import "DPI-C" function int mh_ring_index_mask(input int log2_size);
  import "DPI-C" function int mh_ring_slot(
    input int index,
    input int log2_size
  );
  import "DPI-C" function int mh_ring_empty(
    input int prod,
    input int cons,
    input int log2_size
  );
  import "DPI-C" function int mh_ring_full(
    input int prod,
    input int cons,
    input int log2_size
  );
  import "DPI-C" function int mh_dpi_errors();

  // failure log
  int fail_count = 0;
  string fail_reasons[$];
  int fail_repeats[string];
  longint tb_cycle = 0;

  // an assertion can fire every cycle, so repeats are counted rather than printed
  function automatic void fail(input string reason);
    fail_count++;
    if (fail_repeats.exists(reason)) begin
      fail_repeats[reason]++;
      return;
    end
    fail_repeats[reason] = 1;
    $display("[%0d] FAIL: %s", tb_cycle, reason);
    if (fail_reasons.size() < 20) fail_reasons.push_back(reason);
  endfunction

  function automatic void note(input string text);
    $display("[%0d] %s", tb_cycle, text);
  endfunction

  // register address that must exist in the header
  function automatic logic [15:0] reg_addr(input string name, input int index = 0);
    int addr;
    addr = mh_reg_addr(name, index);
    if (addr < 0) begin
      fail($sformatf("register %s[%0d] unknown to the register header", name, index));
      return 16'hFFFC;
    end
    return addr[15:0];
  endfunction

  // field of a descriptor or completion beat
  function automatic logic [31:0] beat_field(input logic [255:0] beat, input string name);
    int word;
    word = mh_field_word(name);
    return 32'(mh_field_get(name, beat[32*word+:32]));
  endfunction

  function automatic logic [255:0] beat_field_set(input logic [255:0] beat, input string name,
                                                  input logic [31:0] value);
    int word;
    logic [31:0] mask;
    word = mh_field_word(name);
    mask = 32'(mh_field_mask(name));
    beat[32*word+:32] = (beat[32*word+:32] & ~mask) | 32'(mh_field_put(name, value));
    return beat;
  endfunction

endpackage
