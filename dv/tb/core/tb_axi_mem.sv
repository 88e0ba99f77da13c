// AXI4 memory slave with latency, backpressure and protocol checks

/* verilator lint_off BLKSEQ */  // Queues and counters are updated at once inside the clocked processes
/* verilator lint_off PROCASSINIT */  // Settings and counters start from their declared values
/* verilator lint_off MULTIDRIVENPROC */  // The read and write channel processes share the error and stall counters

module tb_axi_mem #(
    parameter integer ID_W   = 4,
    parameter integer ADDR_W = 64
) (
    input logic clk,
    input logic rst_n,

    input  logic [  ID_W-1:0] awid,
    input  logic [ADDR_W-1:0] awaddr,
    input  logic [       7:0] awlen,
    input  logic [       2:0] awsize,
    input  logic [       1:0] awburst,
    input  logic              awlock,
    input  logic [       3:0] awcache,
    input  logic [       2:0] awprot,
    input  logic              awvalid,
    output logic              awready,

    input  logic [63:0] wdata,
    input  logic [ 7:0] wstrb,
    input  logic        wlast,
    input  logic        wvalid,
    output logic        wready,

    output logic [ID_W-1:0] bid,
    output logic [     1:0] bresp,
    output logic            bvalid,
    input  logic            bready,

    input  logic [  ID_W-1:0] arid,
    input  logic [ADDR_W-1:0] araddr,
    input  logic [       7:0] arlen,
    input  logic [       2:0] arsize,
    input  logic [       1:0] arburst,
    input  logic              arlock,
    input  logic [       3:0] arcache,
    input  logic [       2:0] arprot,
    input  logic              arvalid,
    output logic              arready,

    output logic [ID_W-1:0] rid,
    output logic [    63:0] rdata,
    output logic [     1:0] rresp,
    output logic            rlast,
    output logic            rvalid,
    input  logic            rready
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam int BEAT_BYTES = 8;
  localparam int PAGE_BYTES = 4096;

  typedef struct {
    logic [ID_W-1:0] id;
    longint unsigned address;
    int beats;
    int done;
    realtime ready_time;
    logic [1:0] resp;
  } burst_t;

  typedef struct {
    longint unsigned low;
    longint unsigned high;
    logic [1:0] resp;
  } range_t;

  // Knobs
  real latency_ns = 300.0;
  int ready_percent = 100;
  int valid_percent = 100;
  int max_reads = 4;
  int max_writes = 4;
  int max_beats = 32;
  bit check_attributes = 1'b1;
  bit guard_writes = 1'b0;
  bit count_only = 1'b0;
  bit hold_writes = 1'b0;
  bit hold_responses = 1'b0;
  range_t error_ranges[$];
  range_t writable[$];

  // Storage, unwritten bytes read as a function of their address
  byte unsigned storage[longint unsigned];

  // Observations
  int errors = 0;
  int read_bursts = 0;
  int write_bursts = 0;
  int read_beats = 0;
  int write_beats = 0;
  int error_responses = 0;
  int peak_reads = 0;
  int peak_writes = 0;
  int stalls = 0;

  function automatic void fail(input string message);
    errors++;
    if (count_only)
      $display("[%0.3f us] axi memory: expected violation: %s", $realtime / 1.0e6, message);
    else $error("axi memory: %s", message);
  endfunction

  //---------------------------------------------------------------------------
  // Backdoor access
  function automatic byte unsigned background(input longint unsigned address);
    return 8'(address ^ (address >> 8) ^ 8'hA5);
  endfunction

  function automatic byte unsigned peek(input longint unsigned address);
    if (storage.exists(address)) return storage[address];
    return background(address);
  endfunction

  function automatic void poke(input longint unsigned address, input byte unsigned value);
    storage[address] = value;
  endfunction

  function automatic void poke32(input longint unsigned address, input logic [31:0] value);
    for (int i = 0; i < 4; i++) storage[address+longint'(i)] = value[i*8+:8];
  endfunction

  function automatic logic [31:0] peek32(input longint unsigned address);
    logic [31:0] value;
    for (int i = 0; i < 4; i++) value[i*8+:8] = peek(address + longint'(i));
    return value;
  endfunction

  function automatic void add_error_range(input longint unsigned low, input longint unsigned high,
                                          input logic [1:0] resp = RESP_SLVERR);
    range_t range;
    range.low  = low;
    range.high = high;
    range.resp = resp;
    error_ranges.push_back(range);
  endfunction

  function automatic void allow_writes(input longint unsigned low, input longint unsigned high);
    range_t range;

    // Skip a range that is already allowed, because long tests reuse their rings and buffers
    foreach (writable[i]) if (low >= writable[i].low && high <= writable[i].high) return;
    range.low  = low;
    range.high = high;
    range.resp = RESP_OKAY;
    writable.push_back(range);
  endfunction

  function automatic logic [1:0] response_for(input longint unsigned address, input int beats);
    longint unsigned first = address & ~64'(BEAT_BYTES - 1);
    longint unsigned last = first + longint'(beats * BEAT_BYTES) - 1;
    foreach (error_ranges[i])
    if (first <= error_ranges[i].high && last >= error_ranges[i].low) return error_ranges[i].resp;
    return RESP_OKAY;
  endfunction

  function automatic bit may_write(input longint unsigned address);
    if (!guard_writes) return 1'b1;
    foreach (writable[i])
    if (address >= writable[i].low && address <= writable[i].high) return 1'b1;
    return 1'b0;
  endfunction

  // Checks common to both address channels
  function automatic void check_address(
      input string channel, input logic [ID_W-1:0] id, input longint unsigned address,
      input int beats, input logic [2:0] size, input logic [1:0] burst, input logic lock,
      input logic [3:0] cache, input logic [2:0] prot);
    longint unsigned first = address & ~64'(BEAT_BYTES - 1);
    longint unsigned last = first + longint'(beats * BEAT_BYTES) - 1;
    if (size != 3'd3) fail($sformatf("%s size %0d, expected 3", channel, size));
    if (burst != BURST_INCR) fail($sformatf("%s burst type %0d, expected INCR", channel, burst));
    if (beats > max_beats)
      fail($sformatf("%s burst of %0d beats at 0x%0h", channel, beats, address));
    if (first / longint'(PAGE_BYTES) != last / longint'(PAGE_BYTES))
      fail($sformatf("%s burst 0x%0h of %0d beats crosses a 4 KB boundary", channel, address, beats
           ));
    if (check_attributes) begin
      if (id != '0) fail($sformatf("%s ID %0d, expected 0", channel, id));
      if (lock != 1'b0) fail($sformatf("%s lock set", channel));
      if (cache != 4'b0011) fail($sformatf("%s cache 0x%0h, expected 0x3", channel, cache));
      if (prot != 3'b000) fail($sformatf("%s prot %0d, expected 0", channel, prot));
    end
  endfunction

  function automatic bit chance(input int percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  //---------------------------------------------------------------------------
  // Master handshake rules: valid held until ready, payload stable
  logic aw_wait_q = 1'b0;
  logic w_wait_q = 1'b0;
  logic ar_wait_q = 1'b0;
  logic [ADDR_W+8+ID_W-1:0] aw_hold_q;
  logic [ADDR_W+8+ID_W-1:0] ar_hold_q;
  logic [72:0] w_hold_q;

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      aw_wait_q <= 1'b0;
      w_wait_q  <= 1'b0;
      ar_wait_q <= 1'b0;
    end else begin
      if (aw_wait_q && awvalid !== 1'b1) fail("AWVALID dropped before AWREADY");
      if (aw_wait_q && awvalid === 1'b1 && {awaddr, awlen, awid} !== aw_hold_q)
        fail("AW payload changed while waiting for AWREADY");
      if (w_wait_q && wvalid !== 1'b1) fail("WVALID dropped before WREADY");
      if (w_wait_q && wvalid === 1'b1 && {wdata, wstrb, wlast} !== w_hold_q)
        fail("W payload changed while waiting for WREADY");
      if (ar_wait_q && arvalid !== 1'b1) fail("ARVALID dropped before ARREADY");
      if (ar_wait_q && arvalid === 1'b1 && {araddr, arlen, arid} !== ar_hold_q)
        fail("AR payload changed while waiting for ARREADY");
      aw_wait_q <= awvalid === 1'b1 && !awready;
      w_wait_q  <= wvalid === 1'b1 && !wready;
      ar_wait_q <= arvalid === 1'b1 && !arready;
      aw_hold_q <= {awaddr, awlen, awid};
      w_hold_q  <= {wdata, wstrb, wlast};
      ar_hold_q <= {araddr, arlen, arid};
    end
  end

  //---------------------------------------------------------------------------
  // Write channels
  burst_t write_addresses[$];
  burst_t write_responses[$];
  int writes_open = 0;

  initial begin
    awready = 1'b0;
    wready = 1'b0;
    bvalid = 1'b0;
    bid = '0;
    bresp = RESP_OKAY;
  end

  always @(posedge clk) begin
    burst_t burst;
    longint unsigned beat_base;
    bit present;
    if (rst_n !== 1'b1) begin
      write_addresses.delete();
      write_responses.delete();
      writes_open = 0;
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
    end else begin
      // Write address
      if (awvalid === 1'b1 && awready) begin
        burst.id = awid;
        burst.address = awaddr;
        burst.beats = int'(awlen) + 1;
        burst.done = 0;
        burst.ready_time = 0.0;
        burst.resp = response_for(awaddr, burst.beats);
        check_address("AW", awid, awaddr, burst.beats, awsize, awburst, awlock, awcache, awprot);
        write_addresses.push_back(burst);
        writes_open++;
        write_bursts++;
        if (writes_open > peak_writes) peak_writes = writes_open;
        if (writes_open > max_writes)
          fail($sformatf("%0d write bursts outstanding, limit %0d", writes_open, max_writes));
      end

      // Write data, never ahead of its address
      if (wvalid === 1'b1 && write_addresses.size() == 0 && awvalid !== 1'b1)
        fail("WVALID before the address of its burst");
      if (wvalid === 1'b1 && wready) begin
        if (write_addresses.size() == 0) begin
          fail("write beat without an address");
        end else begin
          beat_base = (write_addresses[0].address & ~64'(BEAT_BYTES - 1)) +
              longint'(write_addresses[0].done * BEAT_BYTES);
          for (int i = 0; i < BEAT_BYTES; i++) begin
            if (!wstrb[i]) continue;
            if (write_addresses[0].done == 0 && i < int'(write_addresses[0].address % longint'(BEAT_BYTES)))
              fail($sformatf("strobe below the start address 0x%0h", write_addresses[0].address));
            if (!may_write(beat_base + longint'(i)))
              fail($sformatf("write to 0x%0h outside every buffer", beat_base + longint'(i)));
            if (write_addresses[0].resp == RESP_OKAY)
              storage[beat_base+longint'(i)] = wdata[i*8+:8];
          end
          write_addresses[0].done++;
          write_beats++;
          if (wlast !== (write_addresses[0].done == write_addresses[0].beats))
            fail($sformatf(
                 "WLAST %0d on beat %0d of %0d",
                 wlast,
                 write_addresses[0].done,
                 write_addresses[0].beats
                 ));
          if (write_addresses[0].done == write_addresses[0].beats) begin
            burst = write_addresses.pop_front();
            burst.ready_time = $realtime + latency_ns * 1000.0;
            write_responses.push_back(burst);
          end
        end
      end

      // Write response, in order after the latency
      present = 1'b0;
      if (bvalid && bready === 1'b1) begin
        if (write_responses[0].resp != RESP_OKAY) error_responses++;
        void'(write_responses.pop_front());
        writes_open--;
      end else if (bvalid) begin
        stalls++;
        present = 1'b1;
      end
      if (!present && !hold_responses && write_responses.size() > 0 &&
          write_responses[0].ready_time <= $realtime &&
          chance(
              valid_percent
          )) begin
        present = 1'b1;
      end
      if (present) begin
        bvalid <= 1'b1;
        bid <= write_responses[0].id;
        bresp <= write_responses[0].resp;
      end else begin
        bvalid <= 1'b0;
      end

      awready <= chance(ready_percent) && !hold_writes;
      wready  <= chance(ready_percent) && write_addresses.size() > 0 && !hold_writes;
    end
  end

  //---------------------------------------------------------------------------
  // Read channels
  burst_t read_bursts_q[$];
  int reads_open = 0;

  initial begin
    arready = 1'b0;
    rvalid = 1'b0;
    rid = '0;
    rdata = '0;
    rresp = RESP_OKAY;
    rlast = 1'b0;
  end

  function automatic logic [63:0] read_beat(input burst_t burst);
    logic [63:0] value;
    longint unsigned base = (burst.address & ~64'(BEAT_BYTES - 1)) +
        longint'(burst.done * BEAT_BYTES);
    for (int i = 0; i < BEAT_BYTES; i++) value[i*8+:8] = peek(base + longint'(i));
    return value;
  endfunction

  always @(posedge clk) begin
    burst_t burst;
    bit present;
    if (rst_n !== 1'b1) begin
      read_bursts_q.delete();
      reads_open = 0;
      arready <= 1'b0;
      rvalid  <= 1'b0;
    end else begin
      // Read address
      if (arvalid === 1'b1 && arready) begin
        burst.id = arid;
        burst.address = araddr;
        burst.beats = int'(arlen) + 1;
        burst.done = 0;
        burst.ready_time = $realtime + latency_ns * 1000.0;
        burst.resp = response_for(araddr, burst.beats);
        check_address("AR", arid, araddr, burst.beats, arsize, arburst, arlock, arcache, arprot);
        read_bursts_q.push_back(burst);
        reads_open++;
        read_bursts++;
        if (reads_open > peak_reads) peak_reads = reads_open;
        if (reads_open > max_reads)
          fail($sformatf("%0d read bursts outstanding, limit %0d", reads_open, max_reads));
      end

      // Read data, one beat at a time in order
      present = 1'b0;
      if (rvalid && rready === 1'b1) begin
        read_beats++;
        read_bursts_q[0].done++;
        if (read_bursts_q[0].done == read_bursts_q[0].beats) begin
          if (read_bursts_q[0].resp != RESP_OKAY) error_responses++;
          void'(read_bursts_q.pop_front());
          reads_open--;
        end
      end else if (rvalid) begin
        stalls++;
        present = 1'b1;
      end
      if (!present && read_bursts_q.size() > 0 && read_bursts_q[0].ready_time <= $realtime &&
          chance(
              valid_percent
          )) begin
        present = 1'b1;
      end
      if (present) begin
        rvalid <= 1'b1;
        rid <= read_bursts_q[0].id;
        rdata <= read_beat(read_bursts_q[0]);
        rresp <= read_bursts_q[0].resp;
        rlast <= read_bursts_q[0].done == read_bursts_q[0].beats - 1;
      end else begin
        rvalid <= 1'b0;
        rlast  <= 1'b0;
      end

      arready <= chance(ready_percent);
    end
  end

endmodule

/* verilator lint_on MULTIDRIVENPROC */
/* verilator lint_on PROCASSINIT */
/* verilator lint_on BLKSEQ */
