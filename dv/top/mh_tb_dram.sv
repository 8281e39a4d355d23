module mh_tb_dram
  import mh_pkg::*;
  import mh_tb_pkg::*;
(
    input logic i_clk,
    input logic i_flush,

    input  logic [  AXI_ID_W-1:0] i_awid,
    input  logic [AXI_ADDR_W-1:0] i_awaddr,
    input  logic [           7:0] i_awlen,
    input  logic                  i_awvalid,
    output logic                  o_awready,
    input  logic [AXI_DATA_W-1:0] i_wdata,
    input  logic [AXI_STRB_W-1:0] i_wstrb,
    input  logic                  i_wlast,
    input  logic                  i_wvalid,
    output logic                  o_wready,
    output logic [  AXI_ID_W-1:0] o_bid,
    output logic [           1:0] o_bresp,
    output logic                  o_bvalid,
    input  logic                  i_bready,
    input  logic [  AXI_ID_W-1:0] i_arid,
    input  logic [AXI_ADDR_W-1:0] i_araddr,
    input  logic [           7:0] i_arlen,
    input  logic                  i_arvalid,
    output logic                  o_arready,
    output logic [  AXI_ID_W-1:0] o_rid,
    output logic [AXI_DATA_W-1:0] o_rdata,
    output logic [           1:0] o_rresp,
    output logic                  o_rlast,
    output logic                  o_rvalid,
    input  logic                  i_rready
);

  localparam int BEAT_BYTES = AXI_DATA_W / 8;
  localparam int INDEX_W = AXI_ADDR_W - 5;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  typedef struct {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    int                    len;
    longint                due;
    bit                    err;
    longint                taken;
  } burst_t;

  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } wbeat_t;

  // settings, written by the testbench before traffic
  int latency = 120;
  int latency_max = 0;
  int backpressure = 0;
  logic [AXI_ADDR_W-1:0] err_read_addr[$];
  int err_read_left[$];
  logic [AXI_ADDR_W-1:0] err_write_addr[$];
  int err_write_left[$];

  // memory, beats never written read back a pattern of their address
  logic [AXI_DATA_W-1:0] mem[logic [INDEX_W-1:0]];

  // traffic state
  burst_t read_queue[$];
  int read_beat = 0;
  burst_t write_queue[$];
  wbeat_t write_beats[$];
  wbeat_t staged[$];
  burst_t resp_queue[$];
  longint cycle = 0;
  longint first_request_cycle = -1;

  // statistics
  longint stat_read_bursts[N_REQUESTERS];
  longint stat_read_beats[N_REQUESTERS];
  longint stat_write_bursts[N_REQUESTERS];
  longint stat_write_beats[N_REQUESTERS];
  int stat_read_errors = 0;
  int stat_write_errors = 0;
  int stat_flushed = 0;
  int stat_max_reads = 0;

  // timing record for recovery figures
  longint write_cycle[logic [INDEX_W-1:0]];
  longint request_cycles[logic [INDEX_W-1:0]][$];
  longint error_cycles[$];
  longint write_error_cycles[logic [INDEX_W-1:0]][$];
  typedef struct {
    logic [AXI_ADDR_W-1:0] addr;
    int len;
    longint cycle;
  } error_t;
  error_t error_bursts[$];
  typedef struct {
    logic [AXI_ADDR_W-1:0] addr;
    int len;
    bit is_write;
    longint cycle;
  } request_t;
  request_t requests[$];

  // read bursts in the order their last beat was handed over, with that cycle
  typedef struct {
    logic [AXI_ADDR_W-1:0] addr;
    int len;
    longint taken;
    longint cycle;
  } return_t;
  return_t read_returns[$];

  // strobed bytes of every write burst and every write response, error or not
  typedef struct {
    logic [AXI_ID_W-1:0] id;
    logic [AXI_ADDR_W-1:0] low;
    logic [AXI_ADDR_W-1:0] high;
    longint cycle;
  } span_t;
  span_t write_spans[$];
  typedef struct {
    logic [AXI_ID_W-1:0] id;
    logic [AXI_ADDR_W-1:0] addr;
    int len;
    longint cycle;
  } response_t;
  response_t write_responses[$];

  initial begin
    o_arready = 1'b0;
    o_awready = 1'b0;
    o_wready  = 1'b0;
    o_rvalid  = 1'b0;
    o_bvalid  = 1'b0;
    for (int r = 0; r < N_REQUESTERS; r++) begin
      stat_read_bursts[r]  = 0;
      stat_read_beats[r]   = 0;
      stat_write_bursts[r] = 0;
      stat_write_beats[r]  = 0;
    end
  end

  // backdoor
  function automatic logic [AXI_DATA_W-1:0] fill(input logic [INDEX_W-1:0] index);
    logic [AXI_DATA_W-1:0] beat;
    for (int w = 0; w < 8; w++)
    beat[32*w+:32] = 32'(index) * 32'h9E3779B1 ^ (32'hA5C30000 + 32'(w));
    return beat;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] peek_beat(input logic [AXI_ADDR_W-1:0] addr);
    logic [INDEX_W-1:0] index;
    index = addr[AXI_ADDR_W-1:5];
    return mem.exists(index) ? mem[index] : fill(index);
  endfunction

  function automatic void poke_beat(input logic [AXI_ADDR_W-1:0] addr,
                                    input logic [AXI_DATA_W-1:0] data,
                                    input logic [AXI_STRB_W-1:0] strb = '1);
    logic [INDEX_W-1:0] index;
    logic [AXI_DATA_W-1:0] beat;
    index = addr[AXI_ADDR_W-1:5];
    beat  = peek_beat(addr);
    for (int b = 0; b < BEAT_BYTES; b++) if (strb[b]) beat[8*b+:8] = data[8*b+:8];
    mem[index] = beat;
  endfunction

  function automatic logic [7:0] peek_byte(input logic [AXI_ADDR_W-1:0] addr);
    logic [AXI_DATA_W-1:0] beat;
    beat = peek_beat(addr);
    return beat[8*addr[4:0]+:8];
  endfunction

  function automatic int load(input string path);
    int fd;
    int lines;
    string line;
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_DATA_W-1:0] data;
    fd = $fopen(path, "r");
    if (fd == 0) return -1;
    lines = 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.len() < 2 || line[0] == "#") continue;
      if ($sscanf(line, "%h %h", addr, data) != 2 || addr[4:0] != 0) begin
        fail($sformatf("%s: unparsed line '%s'", path, line));
        continue;
      end
      poke_beat(addr, data);
      lines++;
    end
    $fclose(fd);
    return lines;
  endfunction

  function automatic bit idle();
    return read_queue.size() == 0 && write_queue.size() == 0 && write_beats.size() == 0 &&
        resp_queue.size() == 0 && !o_rvalid && !o_bvalid;
  endfunction

  // cycle of the last completed write of the beat, -1 if none
  function automatic longint last_write_cycle(input logic [AXI_ADDR_W-1:0] addr);
    logic [INDEX_W-1:0] index;
    index = addr[AXI_ADDR_W-1:5];
    return write_cycle.exists(index) ? write_cycle[index] : -1;
  endfunction

  // first read or write burst starting at the address on or after a cycle, -1 if none
  function automatic longint first_request(input logic [AXI_ADDR_W-1:0] addr,
                                           input longint after);
    logic [INDEX_W-1:0] index;
    index = addr[AXI_ADDR_W-1:5];
    if (request_cycles.exists(index))
      foreach (request_cycles[index][i]) if (request_cycles[index][i] >= after) return request_cycles[index][i];
    return -1;
  endfunction

  // last error response handed over on or before a cycle, -1 if none
  function automatic longint last_error(input longint limit);
    longint found;
    found = -1;
    foreach (error_cycles[i]) if (error_cycles[i] <= limit) found = error_cycles[i];
    return found;
  endfunction

  // last error response to a burst that touches an address range inside a window, -1 if none
  function automatic longint last_error_in(input logic [AXI_ADDR_W-1:0] low,
                                           input logic [AXI_ADDR_W-1:0] high,
                                           input longint after, input longint limit);
    longint found;
    found = -1;
    foreach (error_bursts[i])
    if (error_bursts[i].cycle > after && error_bursts[i].cycle <= limit &&
        error_bursts[i].addr < high &&
        error_bursts[i].addr + AXI_ADDR_W'((error_bursts[i].len + 1) * BEAT_BYTES) > low)
      found = error_bursts[i].cycle;
    return found;
  endfunction

  // write error responses to the burst starting at the address inside a window
  function automatic int write_errors(input logic [AXI_ADDR_W-1:0] addr, input longint after,
                                      input longint upto);
    logic [INDEX_W-1:0] index;
    int count;
    index = addr[AXI_ADDR_W-1:5];
    count = 0;
    if (write_error_cycles.exists(index))
      foreach (write_error_cycles[index][i])
      if (write_error_cycles[index][i] > after && write_error_cycles[index][i] <= upto) count++;
    return count;
  endfunction

  // first burst of a direction that touches an address range inside a window, -1 if none
  function automatic longint first_burst(input logic [AXI_ADDR_W-1:0] low,
                                         input logic [AXI_ADDR_W-1:0] high, input bit is_write,
                                         input longint after, input longint upto);
    foreach (requests[i])
    if (requests[i].is_write == is_write && requests[i].cycle > after &&
        requests[i].cycle <= upto && requests[i].addr < high &&
        requests[i].addr + AXI_ADDR_W'((requests[i].len + 1) * BEAT_BYTES) > low)
      return requests[i].cycle;
    return -1;
  endfunction

  // last beat of the first read burst taken after a cycle that touches an address range, -1 if
  // it has not returned
  function automatic longint read_return(input logic [AXI_ADDR_W-1:0] low,
                                         input logic [AXI_ADDR_W-1:0] high, input longint after);
    foreach (read_returns[i])
    if (read_returns[i].taken > after && read_returns[i].addr < high &&
        read_returns[i].addr + AXI_ADDR_W'((read_returns[i].len + 1) * BEAT_BYTES) > low)
      return read_returns[i].cycle;
    return -1;
  endfunction

  // latency of one burst, drawn between the two settings when a range is given
  function automatic longint burst_latency();
    if (latency_max > latency) return longint'(latency + int'($urandom_range(latency_max - latency)));
    return longint'(latency);
  endfunction

  function automatic int outstanding();
    return read_queue.size() + write_queue.size() + resp_queue.size();
  endfunction

  function automatic bit stall();
    return backpressure > 0 && $urandom_range(99) < backpressure;
  endfunction

  function automatic bit hits(input logic [AXI_ADDR_W-1:0] start, input int len,
                              input logic [AXI_ADDR_W-1:0] target);
    return target >= start && target < start + AXI_ADDR_W'((len + 1) * BEAT_BYTES);
  endfunction

  // an injected error answers the first burst that covers the address, count times
  function automatic bit take_error(input bit is_write, input logic [AXI_ADDR_W-1:0] start,
                                    input int len);
    if (is_write) begin
      foreach (err_write_addr[i])
      if (err_write_left[i] > 0 && hits(start, len, err_write_addr[i])) begin
        err_write_left[i]--;
        return 1'b1;
      end
    end else begin
      foreach (err_read_addr[i])
      if (err_read_left[i] > 0 && hits(start, len, err_read_addr[i])) begin
        err_read_left[i]--;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // lowest and highest strobed byte of the staged burst, before the memory decides on an error
  function automatic void record_span(input burst_t burst);
    logic [AXI_ADDR_W-1:0] address;
    span_t span;
    bit found;
    found = 1'b0;
    foreach (staged[b])
    for (int lane = 0; lane < BEAT_BYTES; lane++)
    if (staged[b].strb[lane]) begin
      address = burst.addr + AXI_ADDR_W'(b * BEAT_BYTES + lane);
      if (!found || address < span.low) span.low = address;
      if (!found || address >= span.high) span.high = address + 1;
      found = 1'b1;
    end
    if (!found) return;
    span.id = burst.id;
    span.cycle = cycle;
    write_spans.push_back(span);
  endfunction

  always @(posedge i_clk) begin
    burst_t burst;
    wbeat_t beat;
    cycle++;

    if (i_flush) begin
      stat_flushed += outstanding();
      read_queue.delete();
      write_queue.delete();
      write_beats.delete();
      staged.delete();
      resp_queue.delete();
      read_beat = 0;
      first_request_cycle = -1;
      o_arready <= 1'b0;
      o_awready <= 1'b0;
      o_wready  <= 1'b0;
      o_rvalid  <= 1'b0;
      o_bvalid  <= 1'b0;
    end else begin
      if (first_request_cycle < 0 && (i_arvalid || i_awvalid)) first_request_cycle = cycle;

      // requests
      if (i_arvalid && o_arready) begin
        burst.id   = i_arid;
        burst.addr = i_araddr;
        burst.len  = int'(i_arlen);
        burst.due  = cycle + burst_latency();
        burst.err  = take_error(1'b0, i_araddr, int'(i_arlen));
        burst.taken = cycle;
        read_queue.push_back(burst);
        request_cycles[i_araddr[AXI_ADDR_W-1:5]].push_back(cycle);
        requests.push_back('{addr: i_araddr, len: int'(i_arlen), is_write: 1'b0, cycle: cycle});
        stat_read_bursts[i_arid[AXI_ID_W-1-:2]]++;
        if (read_queue.size() > stat_max_reads) stat_max_reads = read_queue.size();
      end
      if (i_awvalid && o_awready) begin
        burst.id   = i_awid;
        burst.addr = i_awaddr;
        burst.len  = int'(i_awlen);
        burst.due  = 0;
        burst.err  = take_error(1'b1, i_awaddr, int'(i_awlen));
        burst.taken = cycle;
        write_queue.push_back(burst);
        request_cycles[i_awaddr[AXI_ADDR_W-1:5]].push_back(cycle);
        requests.push_back('{addr: i_awaddr, len: int'(i_awlen), is_write: 1'b1, cycle: cycle});
        stat_write_bursts[i_awid[AXI_ID_W-1-:2]]++;
      end
      if (i_wvalid && o_wready) begin
        beat.data = i_wdata;
        beat.strb = i_wstrb;
        beat.last = i_wlast;
        write_beats.push_back(beat);
      end

      // write data joins its burst in aw order, memory changes when the burst is complete
      while (write_queue.size() > 0 && write_beats.size() > 0) begin
        staged.push_back(write_beats.pop_front());
        if (staged.size() == write_queue[0].len + 1) begin
          burst = write_queue.pop_front();
          stat_write_beats[burst.id[AXI_ID_W-1-:2]] += staged.size();
          record_span(burst);
          if (burst.err) stat_write_errors++;
          else
            foreach (staged[b]) begin
              poke_beat(burst.addr + AXI_ADDR_W'(b * BEAT_BYTES), staged[b].data, staged[b].strb);
              write_cycle[burst.addr[AXI_ADDR_W-1:5]+INDEX_W'(b)] = cycle;
            end
          staged.delete();
          burst.due = cycle + burst_latency();
          resp_queue.push_back(burst);
        end
      end

      // read data, in request order
      if (o_rvalid && i_rready) begin
        stat_read_beats[read_queue[0].id[AXI_ID_W-1-:2]]++;
        if (o_rresp != RESP_OKAY) begin
          error_cycles.push_back(cycle);
          error_bursts.push_back('{addr: read_queue[0].addr, len: read_queue[0].len, cycle: cycle});
        end
        if (read_beat == read_queue[0].len) begin
          if (read_queue[0].err) stat_read_errors++;
          read_returns.push_back('{addr: read_queue[0].addr, len: read_queue[0].len,
                                   taken: read_queue[0].taken, cycle: cycle});
          void'(read_queue.pop_front());
          read_beat = 0;
        end else read_beat++;
      end
      if (!(o_rvalid && !i_rready)) begin
        if (read_queue.size() > 0 && read_queue[0].due <= cycle && !stall()) begin
          burst = read_queue[0];
          o_rvalid <= 1'b1;
          o_rid <= burst.id;
          o_rlast <= read_beat == burst.len;
          o_rresp <= burst.err ? RESP_SLVERR : RESP_OKAY;
          o_rdata <= burst.err ? ~peek_beat(
              burst.addr + AXI_ADDR_W'(read_beat * BEAT_BYTES)
          ) : peek_beat(
              burst.addr + AXI_ADDR_W'(read_beat * BEAT_BYTES)
          );
        end else o_rvalid <= 1'b0;
      end

      // write responses
      if (o_bvalid && i_bready) begin
        write_responses.push_back('{id: resp_queue[0].id, addr: resp_queue[0].addr,
                                    len: resp_queue[0].len, cycle: cycle});
        if (o_bresp != RESP_OKAY) begin
          error_cycles.push_back(cycle);
          error_bursts.push_back('{addr: resp_queue[0].addr, len: resp_queue[0].len, cycle: cycle});
          write_error_cycles[resp_queue[0].addr[AXI_ADDR_W-1:5]].push_back(cycle);
        end
        void'(resp_queue.pop_front());
      end
      if (!(o_bvalid && !i_bready)) begin
        if (resp_queue.size() > 0 && resp_queue[0].due <= cycle && !stall()) begin
          o_bvalid <= 1'b1;
          o_bid <= resp_queue[0].id;
          o_bresp <= resp_queue[0].err ? RESP_SLVERR : RESP_OKAY;
        end else o_bvalid <= 1'b0;
      end

      o_arready <= !stall();
      o_awready <= !stall();
      o_wready  <= !stall();
    end
  end

endmodule
