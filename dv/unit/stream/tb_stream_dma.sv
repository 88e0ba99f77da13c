// Stream context unit testbench

`timescale 1ns / 1ps

module tb_stream_dma;

  localparam int IN_EPS = 3;
  localparam int OUT_EPS = 3;
  localparam int AXI_ID_W = 4;
  localparam int AXI_ADDR_W = 64;
  localparam longint HIGH = 64'h0000_0001_0000_0000;
  localparam int MEM_BYTES = 1 << 20;
  localparam real LATENCY_NS = 300.0;
  localparam int MAX_PACKET = 512;
  localparam int IN_SLOTS = 4;
  // Slots per IN endpoint, more for the tests that fill five packets
  int in_slots = IN_SLOTS;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #0.87 clk = ~clk;
  initial #0.2 rst_n = 1'b0;

  // ---------------------------------------------------------------------
  // Register and protocol side, driven by the test
  // ---------------------------------------------------------------------

  logic [32*(IN_EPS+1)-1:0] in_cfg = 0, in_ring_size = 0;
  logic [32*(OUT_EPS+1)-1:0] out_cfg = 0, out_ring_size = 0;
  logic [ 64*(IN_EPS+1)-1:0] in_ring_base = 0;
  logic [64*(OUT_EPS+1)-1:0] out_ring_base = 0;
  logic doorbell_valid = 0, doorbell_in = 0;
  logic [ 3:0] doorbell_ep = 0;
  logic [31:0] doorbell_value = 0;
  logic cmd_valid = 0, cmd_in = 0;
  logic [3:0] cmd_ep = 0;
  logic [4:0] cmd_bits = 0;
  logic [7:0] cmd_stream = 0;
  logic [IN_EPS:0] str_in_load = 0;
  logic [5*(IN_EPS+1)-1:0] str_in_stream = 0;
  logic [OUT_EPS:0] str_out_load = 0;
  logic [5*(OUT_EPS+1)-1:0] str_out_stream = 0;
  logic [IN_EPS:0] str_in_rewind = 0;
  logic prot_ack_valid = 0;
  logic [3:0] prot_ack_ep = 0;
  logic [4:0] prot_ack_release = 0;
  wire [IN_EPS:0] in_rewind_ok;

  wire [16*(IN_EPS+1)-1:0] in_consumer;
  wire [16*(OUT_EPS+1)-1:0] out_consumer;
  wire [4*(IN_EPS+1)-1:0] in_halt;
  wire [4*(OUT_EPS+1)-1:0] out_halt;
  wire [IN_EPS:0] in_done, in_unload, in_empty, in_end;
  wire [OUT_EPS:0] out_done, out_unload, out_empty, out_end, out_transfer_end;
  wire [2:0] err_axi;
  wire err_desc;
  wire [31:0] err_axi_detail, err_desc_detail;

  // Endpoint buffer side
  logic [IN_EPS:0] epb_in_space = 0;
  logic [OUT_EPS:0] epb_out_avail = 0;
  logic [11*(OUT_EPS+1)-1:0] epb_out_len = 0;
  wire dib_valid, dib_commit, dib_eot;
  logic dib_ready = 0;
  wire [3:0] dib_ep;
  wire [6:0] dib_word;
  wire [63:0] dib_data;
  wire [10:0] dib_len;
  wire dob_valid, dob_release;
  logic dob_ready = 0;
  wire [3:0] dob_ep;
  wire [6:0] dob_word;
  logic dob_rdata_valid = 0;
  logic [63:0] dob_rdata = 0;
  logic dob_rdata_err = 0;

  // AXI
  wire [AXI_ID_W-1:0] awid, arid;
  wire [AXI_ADDR_W-1:0] awaddr, araddr;
  wire [7:0] awlen, arlen;
  wire [2:0] awsize, arsize, awprot, arprot;
  wire [1:0] awburst, arburst;
  wire awlock, arlock;
  wire [3:0] awcache, arcache;
  wire awvalid, arvalid, wvalid, wlast, bready, rready;
  logic awready = 0, arready = 0, wready = 0;
  wire [63:0] wdata;
  wire [ 7:0] wstrb;
  logic [AXI_ID_W-1:0] bid = 0, rid = 0;
  logic [1:0] bresp = 0, rresp = 0;
  logic bvalid = 0, rvalid = 0, rlast = 0;
  logic [63:0] rdata = 0;

  az_dma #(
      .IN_EPS(IN_EPS),
      .OUT_EPS(OUT_EPS),
      .STREAMS_EN(1),
      .AXI_ID_W(AXI_ID_W),
      .AXI_ADDR_W(AXI_ADDR_W)
  ) u_dma (
      .clk(clk),
      .rst_n(rst_n),
      .reg_ep_in_cfg(in_cfg),
      .reg_ep_out_cfg(out_cfg),
      .reg_ep_in_ring_size(in_ring_size),
      .reg_ep_out_ring_size(out_ring_size),
      .reg_ep_in_ring_base(in_ring_base),
      .reg_ep_out_ring_base(out_ring_base),
      .reg_doorbell_valid(doorbell_valid),
      .reg_doorbell_in(doorbell_in),
      .reg_doorbell_ep(doorbell_ep),
      .reg_doorbell_value(doorbell_value),
      .reg_ep_cmd_valid(cmd_valid),
      .reg_ep_cmd_in(cmd_in),
      .reg_ep_cmd_ep(cmd_ep),
      .reg_ep_cmd_bits(cmd_bits),
      .reg_ep_cmd_stream(cmd_stream),
      .brg_ev_hot_reset(1'b0),
      .brg_ev_warm_reset(1'b0),
      .brg_ev_link_down(1'b0),
      .dma_ep_in_consumer(in_consumer),
      .dma_ep_out_consumer(out_consumer),
      .dma_ep_in_halt(in_halt),
      .dma_ep_out_halt(out_halt),
      .dma_ep_in_done(in_done),
      .dma_ep_out_done(out_done),
      .dma_err_axi(err_axi),
      .dma_err_axi_detail(err_axi_detail),
      .dma_err_desc(err_desc),
      .dma_err_desc_detail(err_desc_detail),
      .str_in_load(str_in_load),
      .str_in_stream(str_in_stream),
      .str_out_load(str_out_load),
      .str_out_stream(str_out_stream),
      .str_in_rewind(str_in_rewind),
      .prot_in_ack_valid(prot_ack_valid),
      .prot_in_ack_ep(prot_ack_ep),
      .prot_in_ack_release(prot_ack_release),
      .dst_in_rewind_ok(in_rewind_ok),
      .dst_in_unload(in_unload),
      .dst_out_unload(out_unload),
      .dst_in_empty(in_empty),
      .dst_out_empty(out_empty),
      .dst_ep_in_end(in_end),
      .dst_ep_out_end(out_end),
      .dst_out_transfer_end(out_transfer_end),
      .epb_in_space(epb_in_space),
      .dib_valid(dib_valid),
      .dib_ready(dib_ready),
      .dib_commit(dib_commit),
      .dib_ep(dib_ep),
      .dib_word(dib_word),
      .dib_data(dib_data),
      .dib_len(dib_len),
      .dib_eot(dib_eot),
      .epb_iso_done_valid(1'b0),
      .dma_iso_done_ready(),
      .epb_iso_done_ep(4'd0),
      .epb_iso_done_len(11'd0),
      .epb_iso_done_missed(1'b0),
      .dma_iso_flush(),
      .epb_out_avail(epb_out_avail),
      .epb_out_len(epb_out_len),
      .dob_valid(dob_valid),
      .dob_ready(dob_ready),
      .dob_release(dob_release),
      .dob_ep(dob_ep),
      .dob_word(dob_word),
      .dob_rdata_valid(dob_rdata_valid),
      .dob_rdata(dob_rdata),
      .dob_rdata_err(dob_rdata_err),
      .axi_awid(awid),
      .axi_awaddr(awaddr),
      .axi_awlen(awlen),
      .axi_awsize(awsize),
      .axi_awburst(awburst),
      .axi_awlock(awlock),
      .axi_awcache(awcache),
      .axi_awprot(awprot),
      .axi_awvalid(awvalid),
      .axi_awready(awready),
      .axi_wdata(wdata),
      .axi_wstrb(wstrb),
      .axi_wlast(wlast),
      .axi_wvalid(wvalid),
      .axi_wready(wready),
      .axi_bid(bid),
      .axi_bresp(bresp),
      .axi_bvalid(bvalid),
      .axi_bready(bready),
      .axi_arid(arid),
      .axi_araddr(araddr),
      .axi_arlen(arlen),
      .axi_arsize(arsize),
      .axi_arburst(arburst),
      .axi_arlock(arlock),
      .axi_arcache(arcache),
      .axi_arprot(arprot),
      .axi_arvalid(arvalid),
      .axi_arready(arready),
      .axi_rid(rid),
      .axi_rdata(rdata),
      .axi_rresp(rresp),
      .axi_rlast(rlast),
      .axi_rvalid(rvalid),
      .axi_rready(rready)
  );

  // ---------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------

  int errors = 0;
  int checks = 0;
  longint cycle = 0;
  int busy_pct = 30;
  string test;

  task automatic fail(input string what);
    errors++;
    $error("%s", what);
    if (errors > 20) $fatal(1, "FATAL too many errors");
  endtask

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) fail(what);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 2000000) $fatal(1, "FATAL watchdog: test hung at cycle %0d", cycle);
  end

  function automatic bit chance(input int percent);
    return ($urandom % 100) < percent;
  endfunction

  // ---------------------------------------------------------------------
  // AXI memory with latency, back-pressure and an error window
  // ---------------------------------------------------------------------

  logic [7:0] mem[0:MEM_BYTES-1];
  longint err_lo = -1, err_hi = -1;
  int reads_open = 0, writes_open = 0;

  function automatic int mem_index(input longint addr);
    if (addr < HIGH || addr >= HIGH + MEM_BYTES) begin
      $error("access outside memory at 0x%016x", addr);
      errors++;
      return 0;
    end
    return int'(addr - HIGH);
  endfunction

  function automatic bit in_error_range(input longint addr, input int bytes);
    return (err_lo >= 0) && (addr < err_hi) && (addr + bytes > err_lo);
  endfunction

  typedef struct {
    longint addr;
    int beats;
    realtime due;
    bit err;
  } burst_t;

  burst_t read_queue[$];
  burst_t write_queue[$];
  burst_t resp_queue[$];
  int read_beat = 0;
  int write_beat = 0;

  // Every context access, for the checks of address and size
  typedef struct {
    longint addr;
    int beats;
    bit write;
  } access_t;
  access_t context_log[$];
  // Addresses of the descriptor status writes, in the order their data reached memory
  longint status_log[$];
  longint context_lo = HIGH, context_hi = HIGH + 32'h0001_0000;

  always @(posedge clk) begin
    if (!rst_n) begin
      arready <= 0;
      rvalid  <= 0;
    end else begin
      if (arvalid && arready) begin
        burst_t burst;
        if (arsize !== 3'd3 || arburst !== 2'b01) fail("read burst type or size");
        if ({1'b0, araddr[11:0]} + (13'(arlen) + 13'd1) * 13'd8 > 13'h1000)
          fail("read crosses 4 KB");
        burst.addr  = araddr;
        burst.beats = arlen + 1;
        burst.due   = $realtime + LATENCY_NS;
        burst.err   = in_error_range(araddr, burst.beats * 8);
        read_queue.push_back(burst);
        if (araddr >= context_lo && araddr < context_hi)
          context_log.push_back('{araddr, arlen + 1, 0});
        reads_open++;
        if (reads_open > 4) fail("more than four reads outstanding");
      end
      arready <= chance(100 - busy_pct);

      if (rvalid && rready) begin
        read_beat++;
        if (rlast) begin
          void'(read_queue.pop_front());
          read_beat = 0;
          reads_open--;
        end
      end
      if ((!rvalid || rready) && read_queue.size() > 0 && read_queue[0].due <= $realtime && chance(
              100 - busy_pct
          ) && !(rvalid && rready && rlast && read_queue.size() == 0)) begin
        automatic burst_t head = read_queue[0];
        automatic int base = mem_index(head.addr + 8 * read_beat);
        rvalid <= 1;
        for (int b = 0; b < 8; b++) rdata[8*b+:8] <= mem[base+b];
        rresp <= head.err ? 2'b10 : 2'b00;
        rlast <= (read_beat == head.beats - 1);
      end else if (rready) begin
        rvalid <= 0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      awready <= 0;
      wready  <= 0;
      bvalid  <= 0;
    end else begin
      if (awvalid && awready) begin
        burst_t burst;
        if (awsize !== 3'd3 || awburst !== 2'b01) fail("write burst type or size");
        burst.addr  = awaddr;
        burst.beats = awlen + 1;
        burst.due   = 0;
        burst.err   = in_error_range(awaddr, burst.beats * 8);
        write_queue.push_back(burst);
        if (awaddr >= context_lo && awaddr < context_hi)
          context_log.push_back('{awaddr, awlen + 1, 1});
        writes_open++;
        if (writes_open > 4) fail("more than four writes outstanding");
      end
      awready <= chance(100 - busy_pct);

      if (wvalid && wready) begin
        if (write_queue.size() == 0) begin
          fail("write data before its address");
        end else begin
          automatic int base = mem_index(write_queue[0].addr + 8 * write_beat);
          if (write_queue[0].addr >= context_lo && write_queue[0].addr < context_hi &&
              wstrb !== 8'hFC)
            fail($sformatf("context write with strobes %02x", wstrb));
          if (!write_queue[0].err)
            for (int b = 0; b < 8; b++) if (wstrb[b]) mem[base+b] = wdata[8*b+:8];
          if (wstrb === 8'hF0) status_log.push_back(write_queue[0].addr + 8 * write_beat);
          write_beat++;
          if (write_beat == write_queue[0].beats) begin
            automatic burst_t head = write_queue.pop_front();
            head.due = $realtime + LATENCY_NS;
            resp_queue.push_back(head);
            write_beat = 0;
          end
        end
      end
      wready <= chance(100 - busy_pct);

      if (bvalid && bready) begin
        bvalid <= 0;
        writes_open--;
      end else if (!bvalid && resp_queue.size() > 0 && resp_queue[0].due <= $realtime && chance(
              100 - busy_pct
          )) begin
        automatic burst_t head = resp_queue.pop_front();
        bvalid <= 1;
        bresp  <= head.err ? 2'b10 : 2'b00;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Endpoint buffers
  // ---------------------------------------------------------------------

  typedef struct {
    byte data[$];
    bit  eot;
  } packet_t;

  logic [63:0] fill[IN_EPS+1][128];
  packet_t in_packets[IN_EPS+1][$];
  int in_held[IN_EPS+1];
  bit host_takes_in = 1;
  // Acknowledgements the host may still give per endpoint, without limit when negative
  int acks_left[IN_EPS+1] = '{default: -1};
  // Commits that a dropped endpoint's slots swallow until its unload, as stale ones are
  bit in_dropped[IN_EPS+1];
  int dropped_commits = 0;
  bit host_acked;
  // One acknowledgement that the protocol layer reports in a chosen cycle, whatever the slots hold
  longint forced_ack_cycle[IN_EPS+1] = '{default: -1};

  always @(posedge clk) begin
    if (!rst_n) begin
      epb_in_space <= 0;
      dib_ready <= 0;
    end else begin
      if (dib_valid && dib_ready) begin
        if (!dib_commit) begin
          fill[dib_ep][dib_word] = dib_data;
        end else if (in_dropped[dib_ep]) begin
          dropped_commits++;
        end else begin
          packet_t packet;
          packet.data = {};
          if (in_held[dib_ep] >= in_slots)
            fail($sformatf("commit on IN %0d without a free slot", dib_ep));
          for (int n = 0; n < dib_len; n++) packet.data.push_back(fill[dib_ep][n/8][8*(n%8)+:8]);
          packet.eot = dib_eot;
          in_packets[dib_ep].push_back(packet);
          in_held[dib_ep]++;
        end
      end
      // The host acknowledges one packet at a time, and the protocol layer reports it
      prot_ack_valid <= 0;
      host_acked = 0;
      for (int e = 0; e <= IN_EPS; e++) begin
        if (cycle == forced_ack_cycle[e] && !host_acked) begin
          host_acked = 1;
          if (in_held[e] > 0) in_held[e]--;
          prot_ack_valid <= 1;
          prot_ack_ep <= 4'(e);
          prot_ack_release <= 5'd1;
        end else if (host_takes_in && in_held[e] > 0 && acks_left[e] != 0 && !host_acked &&
            chance(10)) begin
          host_acked = 1;
          in_held[e]--;
          if (acks_left[e] > 0) acks_left[e]--;
          prot_ack_valid <= 1;
          prot_ack_ep <= 4'(e);
          prot_ack_release <= 5'd1;
        end
        epb_in_space[e] <= in_held[e] < in_slots;
      end
      dib_ready <= chance(100 - busy_pct / 2);
    end
  end

  byte out_queue[OUT_EPS+1][$][$];
  bit dob_hold = 0;
  int released[OUT_EPS+1];
  typedef struct {
    realtime due;
    logic [63:0] data;
  } read_t;
  read_t dob_pipe[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      epb_out_avail <= 0;
      dob_ready <= 0;
      dob_rdata_valid <= 0;
    end else begin
      dob_rdata_valid <= 0;
      if (dob_pipe.size() > 0 && dob_pipe[0].due <= $realtime) begin
        automatic read_t head = dob_pipe.pop_front();
        dob_rdata_valid <= 1;
        dob_rdata <= head.data;
      end
      if (dob_valid && dob_ready) begin
        if (out_queue[dob_ep].size() == 0) begin
          fail($sformatf("dob access to OUT %0d with no slot", dob_ep));
        end else if (dob_release) begin
          void'(out_queue[dob_ep].pop_front());
          released[dob_ep]++;
        end else begin
          read_t word;
          word.due = $realtime + 3.0;
          for (int b = 0; b < 8; b++) begin
            automatic int n = dob_word * 8 + b;
            word.data[8*b+:8] = (n < out_queue[dob_ep][0].size()) ? out_queue[dob_ep][0][n] : 8'hEE;
          end
          dob_pipe.push_back(word);
        end
      end
      for (int e = 0; e <= OUT_EPS; e++) begin
        epb_out_avail[e] <= out_queue[e].size() > 0;
        epb_out_len[11*e+:11] <= out_queue[e].size() > 0 ? 11'(out_queue[e][0].size()) : 11'd0;
      end
      dob_ready <= !dob_hold && chance(100 - busy_pct / 2);
    end
  end

  // The stream module lets a stream go when the DMA reports its unload
  always @(posedge clk) begin
    for (int e = 0; e <= IN_EPS; e++) begin
      if (in_unload[e]) begin
        str_in_load[e] <= 0;
        str_in_rewind[e] <= 0;
        in_dropped[e] = 0;
      end
    end
    for (int e = 0; e <= OUT_EPS; e++) if (out_unload[e]) str_out_load[e] <= 0;
  end

  // Pulses of the DMA, counted per endpoint
  int unload_count[2][16];
  int parks = 0;
  int transfer_end_count[16];
  int end_count[2][16];
  bit last_empty[2][16];
  int axi_errors = 0;
  logic [31:0] axi_detail = 0;

  always @(posedge clk) begin
    for (int e = 0; e <= IN_EPS; e++) begin
      if (in_unload[e]) begin
        unload_count[0][e]++;
        last_empty[0][e] = in_empty[e];
      end
      if (in_end[e]) end_count[0][e]++;
      if (in_end[e] && !in_unload[e]) fail($sformatf("IN %0d stream end without its unload", e));
    end
    for (int e = 0; e <= OUT_EPS; e++) begin
      if (out_unload[e]) begin
        unload_count[1][e]++;
        last_empty[1][e] = out_empty[e];
      end
      if (out_end[e]) end_count[1][e]++;
      if (out_transfer_end[e]) transfer_end_count[e]++;
      if (out_end[e] && !out_unload[e]) fail($sformatf("OUT %0d stream end without its unload", e));
    end
    if (u_dma.out_release && u_dma.out_parkable) parks++;
    axi_errors += err_axi;
    if (err_axi != 0) axi_detail = err_axi_detail;
  end

  // ---------------------------------------------------------------------
  // Software model: contexts, rings and descriptors
  // ---------------------------------------------------------------------

  typedef struct {
    longint addr;
    int len;
    bit eot;
  } desc_t;

  typedef struct {
    longint ring;
    int log2;
    int producer;
    int consumer;
    desc_t desc[int];
  } stream_t;

  stream_t streams[2][16][33];
  int published[2][16][33];
  longint array_base[2][16];
  longint data_next = HIGH + 32'h0008_0000;
  // Byte offset of every new buffer in its word, random when negative
  int fixed_align = -1;

  function automatic void put16(input longint addr, input int value);
    int base = mem_index(addr);
    mem[base]   = value[7:0];
    mem[base+1] = value[15:8];
  endfunction

  function automatic int get16(input longint addr);
    int base = mem_index(addr);
    return {mem[base+1], mem[base]};
  endfunction

  function automatic logic [31:0] get32(input longint addr);
    int base = mem_index(addr);
    return {mem[base+3], mem[base+2], mem[base+1], mem[base]};
  endfunction

  function automatic longint context_addr(input int out, input int ep, input int id);
    return array_base[out][ep] + 16 * id;
  endfunction

  // Write a stream's context as software does before it enables the endpoint
  function automatic void setup_stream(input int out, input int ep, input int id, input int log2,
                                       input int start);
    longint ctx = context_addr(out, ep, id);
    longint ring = HIGH + 32'h0001_0000 + ((out * 16 + ep) * 33 + id) * 256;
    int base = mem_index(ctx);
    streams[out][ep][id].ring = ring;
    streams[out][ep][id].log2 = log2;
    streams[out][ep][id].producer = start;
    streams[out][ep][id].consumer = start;
    streams[out][ep][id].desc.delete();
    for (int b = 0; b < 8; b++) mem[base+b] = 8'((ring | longint'(log2)) >> (8 * b));
    put16(ctx + 8, start);
    published[out][ep][id] = start;
    put16(ctx + 10, 0);
    put16(ctx + 12, start);
    put16(ctx + 14, 0);
  endfunction

  function automatic void setup_endpoint(input int out, input int ep);
    logic [31:0] cfg = 32'h1 | (32'd2 << 1) | (32'(MAX_PACKET) << 3) | (32'd1 << 18);
    array_base[out][ep] = HIGH + (out ? 32'h8000 : 32'h0) + 32'h1000 * ep;
    if (out) begin
      out_cfg[32*ep+:32] = cfg;
      out_ring_base[64*ep+:64] = array_base[out][ep];
      out_ring_size[32*ep+:32] = 0;
    end else begin
      in_cfg[32*ep+:32] = cfg;
      in_ring_base[64*ep+:64] = array_base[out][ep];
      in_ring_size[32*ep+:32] = 0;
    end
  endfunction

  // Queue one descriptor at the producer index, and fill an IN buffer with a pattern
  function automatic void post(input int out, input int ep, input int id, input int len,
                               input bit eot);
    stream_t st = streams[out][ep][id];
    int index = st.producer & 16'hFFFF;
    longint slot = st.ring + 16 * (index % (1 << st.log2));
    longint addr = data_next + (fixed_align >= 0 ? fixed_align : $urandom % 8);
    int base = mem_index(slot);
    data_next = (addr + len + 64) & ~longint'(7);
    if (data_next >= HIGH + MEM_BYTES - 4096) data_next = HIGH + 32'h0008_0000;
    for (int b = 0; b < 8; b++) mem[base+b] = 8'(addr >> (8 * b));
    for (int b = 0; b < 4; b++) mem[base+8+b] = 8'({6'd0, eot, 1'b0, 24'(len)} >> (8 * b));
    for (int b = 0; b < 4; b++) mem[base+12+b] = 8'h00;
    if (!out) for (int n = 0; n < len; n++) mem[mem_index(addr+n)] = 8'($urandom);
    else for (int n = 0; n < len; n++) mem[mem_index(addr+n)] = 8'hA5;
    streams[out][ep][id].desc[index] = '{addr, len, eot};
    streams[out][ep][id].producer = (st.producer + 1) & 16'hFFFF;
  endfunction

  // Make the producer index visible in the context
  function automatic void publish(input int out, input int ep, input int id);
    put16(context_addr(out, ep, id) + 8, streams[out][ep][id].producer);
    published[out][ep][id] = streams[out][ep][id].producer;
  endfunction

  semaphore register_port = new(1);

  task automatic doorbell(input int out, input int ep, input int id, input int value);
    register_port.get(1);
    @(posedge clk);
    doorbell_valid <= 1;
    doorbell_in <= !out;
    doorbell_ep <= 4'(ep);
    doorbell_value <= {8'(id), 8'd0, 16'(value)};
    @(posedge clk);
    doorbell_valid <= 0;
    register_port.put(1);
  endtask

  task automatic command(input int out, input int ep, input logic [4:0] bits, input int id);
    register_port.get(1);
    @(posedge clk);
    cmd_valid <= 1;
    cmd_in <= !out;
    cmd_ep <= 4'(ep);
    cmd_bits <= bits;
    cmd_stream <= 8'(id);
    @(posedge clk);
    cmd_valid <= 0;
    register_port.put(1);
  endtask

  function automatic int consumer_reg(input int out, input int ep);
    return out ? out_consumer[16*ep+:16] : in_consumer[16*ep+:16];
  endfunction

  function automatic logic [3:0] halt_reg(input int out, input int ep);
    return out ? out_halt[4*ep+:4] : in_halt[4*ep+:4];
  endfunction

  task automatic set_load(input int out, input int ep, input bit load, input int id);
    @(posedge clk);
    if (out) begin
      str_out_load[ep] <= load;
      if (load) str_out_stream[5*ep+:5] <= 5'(id - 1);
    end else begin
      str_in_load[ep] <= load;
      if (load) str_in_stream[5*ep+:5] <= 5'(id - 1);
    end
  endtask

  task automatic wait_unload(input int out, input int ep, input int unloads, input string what);
    for (int n = 0; n < 20000 && unload_count[out][ep] == unloads; n++) @(posedge clk);
    if (unload_count[out][ep] == unloads) fail($sformatf("%s: no unload", what));
    @(posedge clk);
  endtask

  // Check the context and the ring registers after an unload
  task automatic check_unload(input int out, input int ep, input int id, input string what);
    stream_t st = streams[out][ep][id];
    int written = get16(context_addr(out, ep, id) + 12);
    check(written == st.consumer, $sformatf(
          "%s: context CONSUMER %0d, expected %0d", what, written, st.consumer));
    check(get16(context_addr(out, ep, id) + 8) == published[out][ep][id], $sformatf(
          "%s: context PRODUCER overwritten", what));
    check(consumer_reg(out, ep) == st.consumer, $sformatf(
          "%s: CONSUMER register %0d, expected %0d", what, consumer_reg(out, ep), st.consumer));
    check(last_empty[out][ep] == (st.consumer == (st.producer & 16'hFFFF)), $sformatf(
          "%s: empty flag %b", what, last_empty[out][ep]));
    check(unload_count[out][ep] == end_count[out][ep], $sformatf("%s: stream end count", what));
  endtask

  // Check the status that the DMA wrote into a descriptor
  task automatic check_status(input int out, input int ep, input int id, input int index,
                              input int code, input int length, input string what);
    stream_t st = streams[out][ep][id];
    longint slot = st.ring + 16 * ((index & 16'hFFFF) % (1 << st.log2));
    logic [31:0] status = get32(slot + 12);
    check(status[31] && status[27:24] == code && status[23:0] == length, $sformatf(
          "%s: descriptor %0d status %08x, expected code %0d length %0d",
          what,
          index,
          status,
          code,
          length
          ));
  endtask

  // ---------------------------------------------------------------------
  // IN transfers: one transfer per load
  // ---------------------------------------------------------------------

  // Expected packets of the descriptors from the consumer up to the first with EOT
  function automatic int expected_in(input int ep, input int id, output packet_t expect_q[$]);
    stream_t st = streams[0][ep][id];
    byte bytes[$];
    int index = st.consumer;
    int count = 0;
    expect_q = {};
    while (index != st.producer) begin
      desc_t d = st.desc[index];
      for (int n = 0; n < d.len; n++) bytes.push_back(mem[mem_index(d.addr+n)]);
      while (bytes.size() >= MAX_PACKET) begin
        packet_t p;
        p.data = bytes[0:MAX_PACKET-1];
        p.eot  = 0;
        // Pop the bytes one by one, because Verilator returns one element for q[q.size():$]
        repeat (MAX_PACKET) void'(bytes.pop_front());
        expect_q.push_back(p);
      end
      count++;
      index = (index + 1) & 16'hFFFF;
      if (d.eot) begin
        packet_t p;
        p.data = bytes;
        p.eot  = 1;
        expect_q.push_back(p);
        break;
      end
    end
    return count;
  endfunction

  // Time from a load to the first packet, and from the unload request to its end
  real first_packet_ns[$];
  real unload_ns[$];

  task automatic serve_in(input int ep, input int id, input string what);
    packet_t expect_q[$];
    int descs = expected_in(ep, id, expect_q);
    int unloads = unload_count[0][ep];
    int got = 0;
    int first = streams[0][ep][id].consumer;
    realtime load_at, unload_at;
    in_packets[ep].delete();
    set_load(0, ep, 1, id);
    load_at = $realtime;

    // Take packets until the one that ends the transfer
    for (int n = 0; n < 200000 && got < expect_q.size(); n++) begin
      @(posedge clk);
      if (got == 0 && in_packets[ep].size() > 0) begin
        first_packet_ns.push_back($realtime - load_at);
      end
      while (in_packets[ep].size() > 0 && got < expect_q.size()) begin
        packet_t p = in_packets[ep].pop_front();
        check(p.data == expect_q[got].data && p.eot == expect_q[got].eot, $sformatf(
              "%s: packet %0d of stream %0d differs (%0d bytes, eot %b)",
              what,
              got,
              id,
              p.data.size(),
              p.eot
              ));
        got++;
      end
    end
    check(got == expect_q.size(), $sformatf("%s: %0d of %0d packets", what, got, expect_q.size()));

    // The DMA must stop after the transfer, until the stream is loaded again
    repeat (400) @(posedge clk);
    check(in_packets[ep].size() == 0, $sformatf("%s: packets after the end of the transfer", what));
    while (in_held[ep] > 0) @(posedge clk);
    set_load(0, ep, 0, id);
    unload_at = $realtime;
    streams[0][ep][id].consumer = (first + descs) & 16'hFFFF;
    wait_unload(0, ep, unloads, what);
    unload_ns.push_back($realtime - unload_at);
    check_unload(0, ep, id, what);
    for (int i = 0; i < descs; i++) begin
      desc_t d = streams[0][ep][id].desc[(first+i)&16'hFFFF];
      check_status(0, ep, id, (first + i) & 16'hFFFF, 1, d.len, what);
    end
  endtask

  // ---------------------------------------------------------------------
  // OUT transfers: the host sends one transfer per load
  // ---------------------------------------------------------------------

  task automatic serve_out(input int ep, input int id, input int bytes, input string what);
    stream_t st = streams[1][ep][id];
    int unloads = unload_count[1][ep];
    int index = st.consumer;
    int left = bytes;
    int filled = 0;
    byte sent[$];
    set_load(1, ep, 1, id);

    // Packets of the transfer, the last one short
    while (left >= 0) begin
      int len = left >= MAX_PACKET ? MAX_PACKET : left;
      byte packet[$];
      for (int n = 0; n < len; n++) packet.push_back(8'($urandom));
      sent = {sent, packet};
      out_queue[ep].push_back(packet);
      left -= MAX_PACKET;
      if (len < MAX_PACKET) break;
      repeat ($urandom % 50) @(posedge clk);
    end
    for (int n = 0; n < 200000 && out_queue[ep].size() > 0; n++) @(posedge clk);
    check(out_queue[ep].size() == 0, $sformatf("%s: OUT buffer not drained", what));
    set_load(1, ep, 0, id);
    wait_unload(1, ep, unloads, what);

    // The bytes land in the descriptors in order, and the short packet ends the last one
    while (filled < sent.size() || index == st.consumer) begin
      desc_t d = st.desc[index];
      int take = (sent.size() - filled) < d.len ? sent.size() - filled : d.len;
      int code = take < d.len ? 2 : 1;
      for (int n = 0; n < take; n++)
      check(mem[mem_index(d.addr+n)] == sent[filled+n], $sformatf(
            "%s: byte %0d of descriptor %0d", what, n, index));
      check_status(1, ep, id, index, code, take, what);
      filled += take;
      index = (index + 1) & 16'hFFFF;
      if (code == 2) break;
    end
    streams[1][ep][id].consumer = index;
    check_unload(1, ep, id, what);
  endtask

  // ---------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------

  // Context accesses of a load and an unload go to the stream's entry
  task automatic check_context_access(input int out, input int ep, input int id, input string what);
    bit read_seen = 0, write_seen = 0;
    foreach (context_log[n]) begin
      access_t a = context_log[n];
      if (a.write) begin
        check(a.addr == context_addr(out, ep, id) + 8 && a.beats == 1, $sformatf(
              "%s: context write at %x", what, a.addr));
        write_seen = 1;
      end else begin
        check(a.addr == context_addr(out, ep, id) && a.beats == 2, $sformatf(
              "%s: context read at %x of %0d beats", what, a.addr, a.beats));
        read_seen = 1;
      end
    end
    check(read_seen && write_seen, $sformatf(
          "%s: context read %b write %b", what, read_seen, write_seen));
    context_log.delete();
  endtask

  // The host sends whole packets that fill the transfer up to its descriptor with EOT
  task automatic serve_out_exact(input int ep, input int id, input int packets, input string what,
                                 input int gap = 50);
    stream_t st = streams[1][ep][id];
    int unloads = unload_count[1][ep];
    int ends = transfer_end_count[ep];
    int index = st.consumer;
    int filled = 0;
    byte sent[$];
    set_load(1, ep, 1, id);
    for (int p = 0; p < packets; p++) begin
      byte packet[$];
      for (int n = 0; n < MAX_PACKET; n++) packet.push_back(8'($urandom));
      sent = {sent, packet};
      out_queue[ep].push_back(packet);
      repeat ($urandom % gap) @(posedge clk);
    end

    // The DMA reports the end once the descriptor with EOT is full
    for (int n = 0; n < 200000 && transfer_end_count[ep] == ends; n++) @(posedge clk);
    check(transfer_end_count[ep] == ends + 1, $sformatf(
          "%s: %0d transfer ends, expected one", what, transfer_end_count[ep] - ends));
    for (int n = 0; n < 200000 && out_queue[ep].size() > 0; n++) @(posedge clk);
    set_load(1, ep, 0, id);
    wait_unload(1, ep, unloads, what);
    check(transfer_end_count[ep] == ends + 1, $sformatf("%s: transfer end after the unload", what));

    // Every descriptor up to the one with EOT is full
    forever begin
      desc_t d = st.desc[index];
      for (int n = 0; n < d.len; n++)
      check(mem[mem_index(d.addr+n)] == sent[filled+n], $sformatf(
            "%s: byte %0d of descriptor %0d", what, n, index));
      check_status(1, ep, id, index, 1, d.len, what);
      filled += d.len;
      index = (index + 1) & 16'hFFFF;
      if (d.eot) break;
    end
    check(filled == sent.size(), $sformatf("%s: %0d of %0d bytes placed", what, filled, sent.size()));
    streams[1][ep][id].consumer = index;
    check_unload(1, ep, id, what);
  endtask

  // OUT transfers that end at their descriptor with EOT, and the packets of an aborted stream
  task automatic run_out_eot();
    int ep = 1;
    int unloads;
    setup_endpoint(1, ep);
    for (int id = 1; id <= 32; id++) setup_stream(1, ep, id, 3, $urandom % 65536);
    @(posedge clk);

    // Two streams in turns, each transfer a whole number of packets with a next one queued
    for (int round = 0; round < 3; round++) begin
      for (int id = 6; id <= 7; id++) begin
        string what = $sformatf("OUT stream %0d exact transfer %0d", id, round);
        $display("tb_stream_dma: %s", what);
        post(1, ep, id, MAX_PACKET * (1 + round), 0);
        post(1, ep, id, 256, 0);
        post(1, ep, id, MAX_PACKET - 256, 1);
        post(1, ep, id, 700, 0);
        publish(1, ep, id);
        serve_out_exact(ep, id, round + 2, what);
        // Drop the queued descriptor of the next transfer again
        streams[1][ep][id].producer = streams[1][ep][id].consumer;
        publish(1, ep, id);
      end
    end

    // Two endpoints at once, so that the OUT channel parks descriptors between packets
    $display("tb_stream_dma: exact transfers on two OUT endpoints at once");
    setup_endpoint(1, 3);
    for (int id = 1; id <= 32; id++) setup_stream(1, 3, id, 3, $urandom % 65536);
    parks = 0;
    for (int round = 0; round < 8; round++) begin
      // A single descriptor with EOT, so that every park of OUT 1 is one of it
      post(1, ep, 8, 3 * MAX_PACKET, 1);
      publish(1, ep, 8);
      post(1, 3, 21, 6 * MAX_PACKET, 1);
      publish(1, 3, 21);
      fork
        serve_out_exact(ep, 8, 3, $sformatf("OUT 1 stream 8 beside OUT 3, round %0d", round),
                        1500);
        serve_out_exact(3, 21, 6, $sformatf("OUT 3 stream 21 beside OUT 1, round %0d", round),
                        600);
      join
    end
    $display("tb_stream_dma: %0d OUT descriptors parked", parks);
    check(parks > 0, "no OUT descriptor was parked between packets");

    // Short transfers without EOT report no end
    post(1, ep, 9, 2000, 0);
    publish(1, ep, 9);
    begin
      int ends = transfer_end_count[ep];
      serve_out(ep, 9, 700, "OUT stream 9 short transfer");
      check(transfer_end_count[ep] == ends, "a short transfer reported a descriptor end");
    end

    // Abort of a stream whose packets wait in the buffer for descriptors
    $display("tb_stream_dma: abort of an OUT stream with packets in the buffer");
    post(1, ep, 12, MAX_PACKET, 0);
    publish(1, ep, 12);
    unloads = unload_count[1][ep];
    released[ep] = 0;
    set_load(1, ep, 1, 12);
    for (int p = 0; p < 4; p++) begin
      byte packet[$];
      for (int n = 0; n < MAX_PACKET; n++) packet.push_back(8'h5A);
      out_queue[ep].push_back(packet);
    end
    for (int n = 0; n < 20000 && out_queue[ep].size() > 3; n++) @(posedge clk);
    repeat (500) @(posedge clk);
    check(out_queue[ep].size() == 3, $sformatf(
          "%0d packets wait before the abort, expected 3", out_queue[ep].size()));
    command(1, ep, 5'b00001, 12);
    for (int n = 0; n < 2000 && out_queue[ep].size() > 0; n++) @(posedge clk);
    check(out_queue[ep].size() == 0, "packets of the aborted stream stay in the buffer");
    set_load(1, ep, 0, 12);
    wait_unload(1, ep, unloads, "abort of OUT stream 12");
    check(halt_reg(1, ep) == 0, $sformatf("abort with no descriptor left halted %b", halt_reg(1, ep)));
    streams[1][ep][12].consumer = (streams[1][ep][12].consumer + 1) & 16'hFFFF;
    check_unload(1, ep, 12, "abort of OUT stream 12");

    // Abort in the middle of a descriptor, with the buffer port stalled: the ring halts, and
    // nothing of the stream reaches its ring after CMD.CLEAR_HALT
    $display("tb_stream_dma: abort of an OUT stream in the middle of a descriptor");
    post(1, ep, 14, 4 * MAX_PACKET, 0);
    post(1, ep, 14, 4 * MAX_PACKET, 0);
    publish(1, ep, 14);
    unloads = unload_count[1][ep];
    set_load(1, ep, 1, 14);
    begin
      byte packet[$];
      for (int n = 0; n < MAX_PACKET; n++) packet.push_back(8'h11);
      out_queue[ep].push_back(packet);
    end
    for (int n = 0; n < 20000 && out_queue[ep].size() > 0; n++) @(posedge clk);
    repeat (200) @(posedge clk);
    dob_hold = 1;
    for (int p = 0; p < 3; p++) begin
      byte packet[$];
      for (int n = 0; n < MAX_PACKET; n++) packet.push_back(8'h22);
      out_queue[ep].push_back(packet);
    end
    repeat (100) @(posedge clk);
    command(1, ep, 5'b00001, 14);
    repeat (50) @(posedge clk);
    dob_hold = 0;
    for (int n = 0; n < 5000 && !halt_reg(1, ep) [0]; n++) @(posedge clk);
    check(halt_reg(1, ep) == 4'b1001, $sformatf("abort halt %b", halt_reg(1, ep)));
    for (int n = 0; n < 2000 && out_queue[ep].size() > 0; n++) @(posedge clk);
    check(out_queue[ep].size() == 0, "packets of the aborted stream stay in the buffer");
    set_load(1, ep, 0, 14);
    wait_unload(1, ep, unloads, "abort of OUT stream 14");
    command(1, ep, 5'b00010, 0);
    repeat (500) @(posedge clk);
    begin
      desc_t d = streams[1][ep][14].desc[streams[1][ep][14].consumer];
      logic [31:0] status;
      status = get32(streams[1][ep][14].ring + 16 * (streams[1][ep][14].consumer % 8) + 12);
      // The packet whose write was issued before the abort may still complete
      check(status[31] && status[27:24] == 3 &&
            (status[23:0] == MAX_PACKET || status[23:0] == 2 * MAX_PACKET), $sformatf(
            "aborted descriptor status %08x", status));
      for (int n = status[23:0]; n < d.len; n++)
      check(mem[mem_index(d.addr+n)] == 8'hA5, $sformatf(
            "byte %0d of the aborted descriptor written after the abort", n));
      d = streams[1][ep][14].desc[(streams[1][ep][14].consumer + 1) & 16'hFFFF];
      for (int n = 0; n < d.len; n++)
      check(mem[mem_index(d.addr+n)] == 8'hA5, $sformatf(
            "byte %0d of the next descriptor written after the abort", n));
    end
    check(halt_reg(1, ep) == 0, "halt not cleared");

    // The endpoint goes on with another stream
    streams[1][ep][14].consumer = get16(context_addr(1, ep, 14) + 12);
    post(1, ep, 15, 1500, 0);
    publish(1, ep, 15);
    serve_out(ep, 15, 900, "OUT stream 15 after the aborts");
  endtask

  // ---------------------------------------------------------------------
  // OUT descriptors cut by an unload
  // ---------------------------------------------------------------------

  // Load a stream, pass it packets of the given lengths, and unload it once they are drained
  task automatic pass_out(input int ep, input int id, input int lengths[$], ref byte sent[$],
                          input string what);
    int unloads = unload_count[1][ep];
    set_load(1, ep, 1, id);
    foreach (lengths[p]) begin
      byte packet[$];
      for (int n = 0; n < lengths[p]; n++) packet.push_back(8'($urandom));
      sent = {sent, packet};
      out_queue[ep].push_back(packet);
    end
    for (int n = 0; n < 200000 && out_queue[ep].size() > 0; n++) @(posedge clk);
    check(out_queue[ep].size() == 0, $sformatf("%s: OUT buffer not drained", what));
    repeat (200) @(posedge clk);
    set_load(1, ep, 0, id);
    wait_unload(1, ep, unloads, what);
  endtask

  // Check that descriptors from an index hold the bytes in order, with their codes and lengths
  task automatic check_out_descs(input int ep, input int id, input int first, input int codes[$],
                                 input int lengths[$], input byte sent[$], input string what);
    int filled = 0;
    foreach (codes[k]) begin
      int index = (first + k) & 16'hFFFF;
      desc_t d = streams[1][ep][id].desc[index];
      check_status(1, ep, id, index, codes[k], lengths[k], what);
      for (int n = 0; n < lengths[k] && filled + n < sent.size(); n++)
      check(mem[mem_index(d.addr+n)] == sent[filled+n], $sformatf(
            "%s: byte %0d of descriptor %0d", what, n, index));
      for (int n = lengths[k]; n < d.len; n++)
      check(mem[mem_index(d.addr+n)] == 8'hA5, $sformatf(
            "%s: byte %0d of descriptor %0d written past its length", what, n, index));
      filled += lengths[k];
    end
    check(filled == sent.size(), $sformatf("%s: %0d of %0d bytes placed", what, filled, sent.size()));
  endtask

  // Enable an OUT stream endpoint with fresh contexts
  task automatic fresh_out_endpoint(input int ep);
    setup_endpoint(1, ep);
    for (int id = 1; id <= 32; id++) setup_stream(1, ep, id, 3, $urandom % 65536);
    @(posedge clk);
  endtask

  // An unload in the middle of a descriptor completes it with code 8, and the next load goes
  // on with the next descriptor
  task automatic run_out_cut();
    int ep = 2;
    int first;
    byte sent[$];
    fresh_out_endpoint(ep);

    $display("tb_stream_dma: OUT stream 4 unloaded in the middle of a descriptor");
    first = streams[1][ep][4].consumer;
    post(1, ep, 4, 4 * MAX_PACKET, 0);
    post(1, ep, 4, 2 * MAX_PACKET, 0);
    post(1, ep, 4, 2 * MAX_PACKET, 1);
    publish(1, ep, 4);
    pass_out(ep, 4, '{MAX_PACKET, MAX_PACKET}, sent, "OUT stream 4 first load");
    check_out_descs(ep, 4, first, '{8}, '{2 * MAX_PACKET}, sent, "OUT stream 4 first load");
    streams[1][ep][4].consumer = (first + 1) & 16'hFFFF;
    check_unload(1, ep, 4, "OUT stream 4 first load");

    // Another stream in between, then stream 4 again
    $display("tb_stream_dma: OUT stream 5 between two loads of stream 4");
    post(1, ep, 5, 3000, 0);
    publish(1, ep, 5);
    serve_out(ep, 5, 1300, "OUT stream 5 between the loads of stream 4");
    $display("tb_stream_dma: OUT stream 4 loaded again");
    pass_out(ep, 4, '{MAX_PACKET, 100}, sent, "OUT stream 4 second load");
    check_out_descs(ep, 4, first, '{8, 2}, '{2 * MAX_PACKET, MAX_PACKET + 100}, sent,
                    "OUT stream 4 second load");
    streams[1][ep][4].consumer = (first + 2) & 16'hFFFF;
    check_unload(1, ep, 4, "OUT stream 4 second load");
    check(halt_reg(1, ep) == 0, $sformatf("a cut descriptor halted the ring %b", halt_reg(1, ep)));
  endtask

  // Packets accepted before the descriptor with EOT filled go to the start of the next
  // transfer's first descriptor, which the unload completes with code 8
  task automatic run_out_past_eot();
    int ep = 3;
    int first;
    int ends;
    byte sent[$];
    fresh_out_endpoint(ep);

    $display("tb_stream_dma: OUT stream 6 with packets past its descriptor with EOT");
    first = streams[1][ep][6].consumer;
    post(1, ep, 6, MAX_PACKET + 256, 1);
    post(1, ep, 6, 4 * MAX_PACKET, 0);
    post(1, ep, 6, 2000, 0);
    publish(1, ep, 6);
    ends = transfer_end_count[ep];
    pass_out(ep, 6, '{MAX_PACKET, MAX_PACKET, MAX_PACKET}, sent, "OUT stream 6 past EOT");
    check(transfer_end_count[ep] == ends + 1, $sformatf(
          "OUT stream 6 past EOT: %0d transfer ends, expected one", transfer_end_count[ep] - ends));
    check_out_descs(ep, 6, first, '{1, 8}, '{MAX_PACKET + 256, 2 * MAX_PACKET - 256}, sent,
                    "OUT stream 6 past EOT");
    streams[1][ep][6].consumer = (first + 2) & 16'hFFFF;
    check_unload(1, ep, 6, "OUT stream 6 past EOT");

    $display("tb_stream_dma: OUT stream 6 next transfer");
    pass_out(ep, 6, '{300}, sent, "OUT stream 6 next transfer");
    check_out_descs(ep, 6, first, '{1, 8, 2}, '{MAX_PACKET + 256, 2 * MAX_PACKET - 256, 300}, sent,
                    "OUT stream 6 next transfer");
    streams[1][ep][6].consumer = (first + 3) & 16'hFFFF;
    check_unload(1, ep, 6, "OUT stream 6 next transfer");
  endtask


  // Two transfers queued on one stream, each one descriptor with EOT. The engine takes the
  // second before the first completes, and each must end its own transfer.
  task automatic run_out_two_eot();
    int ep = 2;
    fresh_out_endpoint(ep);
    for (int round = 0; round < 3; round++) begin
      string what = $sformatf("OUT stream 2 first of two transfers, round %0d", round);
      $display("tb_stream_dma: %s", what);
      post(1, ep, 2, MAX_PACKET * (2 + round), 1);
      post(1, ep, 2, MAX_PACKET * (3 - round), 1);
      publish(1, ep, 2);
      post(1, ep, 5, MAX_PACKET, 1);
      publish(1, ep, 5);
      serve_out_exact(ep, 2, 2 + round, what);
      serve_out_exact(ep, 5, 1, $sformatf("OUT stream 5 after the first transfer, round %0d",
                                          round));
      serve_out_exact(ep, 2, 3 - round, $sformatf(
                      "OUT stream 2 second of two transfers, round %0d", round));
    end
  endtask

  // ---------------------------------------------------------------------
  // OUT abort placed at every cycle of a packet's write
  // ---------------------------------------------------------------------

  // Write requests of the OUT engine, and how many had gone out when the abort reached it
  int out_requests = 0;
  int requests_at_abort = -1;
  always @(posedge clk) begin
    if (u_dma.out_req_valid && u_dma.out_req_ready) out_requests++;
    if (u_dma.out_abort && requests_at_abort < 0) requests_at_abort = out_requests;
  end

  // Sweep the abort across the write of the second of two packets. A packet whose write has
  // begun is written whole, or up to the end of the first descriptor when it runs past it,
  // and a packet whose write has not begun is released unwritten.
  task automatic sweep_out_abort(input int ep, input int id, input int first_len,
                                 output int cuts);
    int whole = 0, unwritten = 0, between = 0, past = 0;
    cuts = 0;
    for (int offset = -30; offset < 400 && past < 4; offset++) begin
      string what = $sformatf("descriptor of %0d bytes, abort %0d cycles from the second packet",
                              first_len, offset);
      int unloads = unload_count[1][ep];
      int first = streams[1][ep][id].consumer;
      int bursts;
      int total = 0;
      int completed = 0;
      byte sent[$];

      // Load the stream with three descriptors and write one packet
      post(1, ep, id, first_len, 0);
      post(1, ep, id, 4 * MAX_PACKET, 0);
      post(1, ep, id, 4 * MAX_PACKET, 0);
      publish(1, ep, id);
      begin
        longint start = streams[1][ep][id].desc[first].addr + MAX_PACKET;
        bursts = (start % 256 + MAX_PACKET + 255) / 256;
        // A descriptor end inside the packet splits a burst
        if (first_len < 2 * MAX_PACKET && (start + first_len - MAX_PACKET) % 256 != 0) bursts++;
      end
      set_load(1, ep, 1, id);
      for (int p = 0; p < 2; p++) begin
        byte packet[$];
        for (int n = 0; n < MAX_PACKET; n++) packet.push_back(8'($urandom));
        sent = {sent, packet};
        if (p == 0) begin
          out_queue[ep].push_back(packet);
          for (int n = 0; n < 20000 && out_queue[ep].size() > 0; n++) @(posedge clk);
          repeat (100) @(posedge clk);
          out_requests = 0;
          requests_at_abort = -1;
        end else begin
          // Place the abort at an offset from the arrival of the second packet
          fork
            begin
              repeat (offset < 0 ? -offset : 0) @(posedge clk);
              out_queue[ep].push_back(packet);
            end
            begin
              repeat (offset > 0 ? offset : 0) @(posedge clk);
              command(1, ep, 5'b00001, id);
            end
          join
        end
      end

      // Let the abort complete and clear the halt
      for (int n = 0; n < 5000 && !halt_reg(1, ep) [0]; n++) @(posedge clk);
      check(halt_reg(1, ep) == 4'b1001, $sformatf("%s: abort halt %b", what, halt_reg(1, ep)));
      for (int n = 0; n < 5000 && out_queue[ep].size() > 0; n++) @(posedge clk);
      check(out_queue[ep].size() == 0, $sformatf("%s: packet left in the buffer", what));
      set_load(1, ep, 0, id);
      wait_unload(1, ep, unloads, what);
      command(1, ep, 5'b00010, 0);
      repeat (50) @(posedge clk);
      check(requests_at_abort >= 0, $sformatf("%s: the abort never reached the engine", what));

      // Completed descriptors hold the bytes in order: full ones ahead, the aborted one last
      for (int k = 0; k < 3; k++) begin
        int index = (first + k) & 16'hFFFF;
        desc_t d = streams[1][ep][id].desc[index];
        logic [31:0] status = get32(
            streams[1][ep][id].ring + 16 * (index % (1 << streams[1][ep][id].log2)) + 12);
        int length = status[31] ? int'(status[23:0]) : 0;
        if (status[31]) begin
          completed++;
          check(status[27:24] == 3 || (status[27:24] == 1 && length == d.len), $sformatf(
                "%s: descriptor %0d status %08x", what, k, status));
        end
        for (int n = 0; n < length && total + n < sent.size(); n++)
        check(mem[mem_index(d.addr+n)] == sent[total+n], $sformatf(
              "%s: byte %0d of descriptor %0d differs", what, n, k));
        for (int n = length; n < d.len; n++)
        check(mem[mem_index(d.addr+n)] == 8'hA5, $sformatf(
              "%s: byte %0d of descriptor %0d written past its length", what, n, k));
        total += length;
      end

      // The second packet is written whole, not at all, or up to the first descriptor's end
      check(total == MAX_PACKET || total == 2 * MAX_PACKET || total == first_len, $sformatf(
            "%s: %0d bytes written, %0d of %0d write requests out at the abort",
            what,
            total,
            requests_at_abort,
            bursts
            ));
      if (requests_at_abort > 0 && total == MAX_PACKET)
      fail($sformatf(
          "%s: packet with %0d of %0d write requests out not written", what, requests_at_abort,
          bursts));
      streams[1][ep][id].consumer = get16(context_addr(1, ep, id) + 12);
      check(streams[1][ep][id].consumer == ((first + completed) & 16'hFFFF), $sformatf(
            "%s: context CONSUMER %0d after %0d completions", what, streams[1][ep][id].consumer,
            completed));

      // Tally where the abort fell
      if (total == 2 * MAX_PACKET) whole++;
      else if (total == MAX_PACKET) unwritten++;
      else cuts++;
      if (requests_at_abort > 0 && requests_at_abort < bursts) between++;
      if (requests_at_abort >= bursts) past++;
      else past = 0;

      // Drop the untouched descriptors before the next round
      streams[1][ep][id].producer = streams[1][ep][id].consumer;
      publish(1, ep, id);
    end
    $display("tb_stream_dma: descriptor of %0d bytes: %0d packets written whole, %0d unwritten,",
             first_len, whole, unwritten);
    $display("tb_stream_dma: %0d cut at the descriptor end, %0d aborts inside a write", cuts,
             between);
    check(unwritten > 0, "no abort fell ahead of the packet's write");
    check(between > 0, "no abort fell between two write requests of the packet");
    check(past >= 4, "the aborts never passed the end of the packet's write");
  endtask

  // An abort at every cycle of a packet's write, with the packet inside one descriptor and
  // running past its end
  task automatic run_out_abort_write();
    int ep = 1;
    int cuts;
    fresh_out_endpoint(ep);
    sweep_out_abort(ep, 10, 4 * MAX_PACKET, cuts);
    check(cuts == 0, $sformatf("%0d packets cut inside one descriptor", cuts));
    sweep_out_abort(ep, 11, MAX_PACKET + 200, cuts);
  endtask

  // Stream 1 of IN 1 has OFFSET 100 and an empty ring. It is loaded and unloaded with no
  // descriptor taken, after an abort of the endpoint when abort is set. The endpoint is then
  // disabled and made an ordinary bulk ring, whose first descriptor starts at byte 0.
  task automatic run_in_skip_left(input bit abort);
    int ep = 1;
    int unloads;
    longint ring = HIGH + 32'h0004_0000;
    longint addr = HIGH + 32'h0009_0003;
    int base;
    int index;
    byte data[$];
    logic [31:0] status;
    setup_endpoint(0, ep);
    setup_stream(0, ep, 1, 3, 0);
    put16(context_addr(0, ep, 1) + 14, 100);
    @(posedge clk);

    $display("tb_stream_dma: load of stream 1 with OFFSET 100 and an empty ring%s",
             abort ? ", aborted" : "");
    unloads = unload_count[0][ep];
    set_load(0, ep, 1, 1);
    repeat (300) @(posedge clk);
    if (abort) begin
      command(0, ep, 5'b00001, 0);
      repeat (50) @(posedge clk);
    end
    set_load(0, ep, 0, 1);
    wait_unload(0, ep, unloads, "empty load");
    repeat (50) @(posedge clk);
    check(last_empty[0][ep], "empty load: unload not reported empty");

    // Disable, make IN 1 an ordinary bulk ring and enable it, each change a full cycle ahead
    // of the clock edge as from the register file
    $display("tb_stream_dma: IN 1 as an ordinary ring with one 300-byte descriptor");
    in_cfg[32*ep] <= 1'b0;
    repeat (20) @(posedge clk);
    in_ring_base[64*ep+:64] <= ring;
    in_ring_size[32*ep+:32] <= 3;
    in_cfg[32*ep+:32] <= 32'h1 | (32'd2 << 1) | (32'(MAX_PACKET) << 3);
    repeat (20) @(posedge clk);
    if (halt_reg(0, ep) != 4'd0) begin
      command(0, ep, 5'b00010, 0);
      repeat (20) @(posedge clk);
    end
    check(halt_reg(0, ep) == 4'd0, $sformatf("ordinary ring halted, HALT %b", halt_reg(0, ep)));
    index = consumer_reg(0, ep);
    base = mem_index(ring + 16 * (index & 7));
    for (int b = 0; b < 8; b++) mem[base+b] = 8'(addr >> (8 * b));
    for (int b = 0; b < 4; b++) mem[base+8+b] = 8'({6'd0, 1'b1, 1'b0, 24'd300} >> (8 * b));
    for (int b = 0; b < 4; b++) mem[base+12+b] = 8'h00;
    for (int n = 0; n < 300; n++) begin
      mem[mem_index(addr+n)] = 8'($urandom);
      data.push_back(mem[mem_index(addr+n)]);
    end
    in_packets[ep].delete();
    doorbell(0, ep, 0, index + 1);
    for (int n = 0; n < 20000 && consumer_reg(0, ep) != ((index + 1) & 16'hFFFF); n++)
      @(posedge clk);
    repeat (2000) @(posedge clk);
    check(consumer_reg(0, ep) == ((index + 1) & 16'hFFFF), $sformatf(
          "ordinary ring CONSUMER %0d, expected %0d", consumer_reg(0, ep), index + 1));
    status = get32(ring + 16 * (index & 7) + 12);
    check(status[31] && status[27:24] == 1 && status[23:0] == 300, $sformatf(
          "ordinary ring status %08x, expected success with 300 bytes", status));
    check(in_packets[ep].size() == 1, $sformatf(
          "ordinary ring sent %0d packets, expected 1", in_packets[ep].size()));
    if (in_packets[ep].size() > 0) begin
      check(in_packets[ep][0].data.size() == 300 && in_packets[ep][0].eot, $sformatf(
            "ordinary ring packet has %0d bytes eot %0d, expected 300 with EOT",
            in_packets[ep][0].data.size(), in_packets[ep][0].eot));
      foreach (data[n]) begin
        if (n >= in_packets[ep][0].data.size() || in_packets[ep][0].data[n] !== data[n]) begin
          fail($sformatf("ordinary ring packet differs from the buffer at byte %0d", n));
          break;
        end
      end
    end
  endtask

  task automatic run_in();
    int ep = 1;
    int ids[3] = '{1, 17, 32};
    setup_endpoint(0, ep);
    for (int id = 1; id <= 32; id++) setup_stream(0, ep, id, 2 + $urandom % 3, $urandom % 65536);
    @(posedge clk);

    // Streams 1, 17 and 32 with two transfers each, served in turns
    foreach (ids[k]) begin
      int id = ids[k];
      post(0, ep, id, 700, 0);
      post(0, ep, id, 324, 1);
      post(0, ep, id, 1024, 1);
      publish(0, ep, id);
    end
    doorbell(0, ep, 1, streams[0][ep][1].producer);
    for (int round = 0; round < 2; round++) begin
      foreach (ids[k]) begin
        int id = ids[k];
        string what = $sformatf("IN stream %0d transfer %0d", id, round);
        $display("tb_stream_dma: %s", what);
        context_log.delete();
        serve_in(ep, id, what);
        check_context_access(0, ep, id, what);
      end
    end

    // A stream with a transfer across the ring end and a zero-length last packet
    setup_stream(0, ep, 5, 2, 16'hFFFE);
    post(0, ep, 5, 512, 0);
    post(0, ep, 5, 512, 0);
    post(0, ep, 5, 0, 1);
    publish(0, ep, 5);
    $display("tb_stream_dma: IN stream 5 across the index wrap");
    serve_in(ep, 5, "IN stream 5 across the index wrap");

    // A doorbell during the load is newer than the context in memory
    $display("tb_stream_dma: doorbell during the load");
    post(0, ep, 9, 100, 1);
    publish(0, ep, 9);
    post(0, ep, 9, 60, 1);
    fork
      serve_in(ep, 9, "IN stream 9 with a doorbell during its load");
      begin
        repeat (20) @(posedge clk);
        doorbell(0, ep, 9, streams[0][ep][9].producer);
      end
    join
    check(!last_empty[0][ep], "the doorbell during the load was lost");
    publish(0, ep, 9);
    serve_in(ep, 9, "IN stream 9 second transfer");

    // A doorbell for another stream leaves the loaded ring alone
    $display("tb_stream_dma: doorbell for another stream");
    post(0, ep, 12, 300, 1);
    publish(0, ep, 12);
    post(0, ep, 13, 200, 1);
    publish(0, ep, 13);
    fork
      serve_in(ep, 12, "IN stream 12 with a doorbell for stream 13");
      begin
        repeat (100) @(posedge clk);
        doorbell(0, ep, 13, streams[0][ep][13].producer);
      end
    join
    serve_in(ep, 13, "IN stream 13");
  endtask

  // ---------------------------------------------------------------------
  // Rewind of a refused IN stream
  // ---------------------------------------------------------------------

  function automatic int context_offset(input int ep, input int id);
    longint ctx = context_addr(0, ep, id);
    return {mem[mem_index(ctx+10)], 16'(get16(ctx + 14))};
  endfunction

  // Packets of the transfer from the consumer, from a byte on
  function automatic void expected_from(input int ep, input int id, input int skip,
                                        output packet_t expect_q[$]);
    packet_t whole[$];
    byte bytes[$];
    void'(expected_in(ep, id, whole));
    foreach (whole[n]) foreach (whole[n].data[b]) bytes.push_back(whole[n].data[b]);
    repeat (skip) void'(bytes.pop_front());
    expect_q = {};
    while (bytes.size() >= MAX_PACKET) begin
      packet_t p;
      p.data = bytes[0:MAX_PACKET-1];
      p.eot  = 0;
      repeat (MAX_PACKET) void'(bytes.pop_front());
      expect_q.push_back(p);
    end
    begin
      packet_t p;
      p.data = bytes;
      p.eot  = 1;
      expect_q.push_back(p);
    end
  endfunction

  // Load a stream, let the host acknowledge some packets, refuse it and check the context.
  // Returns the bytes the host acknowledged.
  task automatic refuse_in(input int ep, input int id, input int acks, input bit expect_ok,
                           output int acked_bytes, input string what);
    packet_t expect_q[$];
    int unloads = unload_count[0][ep];
    int acked;
    expected_from(ep, id, 0, expect_q);
    in_packets[ep].delete();
    acks_left[ep] = acks;
    set_load(0, ep, 1, id);

    // Wait for the host's acknowledgements and a full buffer, the whole transfer, or no
    // further packet
    for (int n = 0, still = 0, seen = 0; n < 100000 && still < 3000; n++) begin
      @(posedge clk);
      if (acks_left[ep] == 0 && (in_held[ep] == in_slots ||
          in_packets[ep].size() == expect_q.size()))
        break;
      still = (in_packets[ep].size() == seen) ? still + 1 : 0;
      seen = in_packets[ep].size();
    end
    repeat (300) @(posedge clk);
    acked = in_packets[ep].size() - in_held[ep];
    acked_bytes = acked * MAX_PACKET;
    check(acked == acks, $sformatf("%s: %0d packets acknowledged, expected %0d", what, acked, acks));
    for (int n = 0; n < in_packets[ep].size() && n < expect_q.size(); n++)
      check(in_packets[ep][n].data == expect_q[n].data, $sformatf(
            "%s: packet %0d differs before the refusal", what, n));
    check(in_rewind_ok[ep] == expect_ok, $sformatf(
          "%s: rewind allowed %b, expected %b", what, in_rewind_ok[ep], expect_ok));
    if (!expect_ok) begin
      acks_left[ep] = -1;
      return;
    end

    // Refuse: hold the ring, drop the slots two cycles later, then let the stream go
    @(posedge clk);
    str_in_rewind[ep] <= 1;
    repeat (2) @(posedge clk);
    in_dropped[ep] = 1;
    in_held[ep] = 0;
    repeat (acks) void'(in_packets[ep].pop_front());
    in_packets[ep].delete();
    acks_left[ep] = -1;
    @(posedge clk);
    str_in_load[ep] <= 0;
    wait_unload(0, ep, unloads, what);
    check(str_in_rewind[ep] == 0, $sformatf("%s: rewind still requested after the unload", what));
  endtask

  // Load a refused stream again and take the rest of its transfer
  task automatic resume_in(input int ep, input int id, input int skip, input int descs,
                           input string what);
    packet_t expect_q[$];
    int unloads = unload_count[0][ep];
    int got = 0;
    expected_from(ep, id, skip, expect_q);
    in_packets[ep].delete();
    set_load(0, ep, 1, id);
    for (int n = 0; n < 200000 && got < expect_q.size(); n++) begin
      @(posedge clk);
      while (in_packets[ep].size() > 0 && got < expect_q.size()) begin
        packet_t p = in_packets[ep].pop_front();
        check(p.data == expect_q[got].data && p.eot == expect_q[got].eot, $sformatf(
              "%s: packet %0d differs (%0d bytes, eot %b, expected %0d bytes)",
              what, got, p.data.size(), p.eot, expect_q[got].data.size()));
        got++;
      end
    end
    check(got == expect_q.size(), $sformatf("%s: %0d of %0d packets", what, got, expect_q.size()));
    repeat (400) @(posedge clk);
    check(in_packets[ep].size() == 0, $sformatf("%s: packets after the end of the transfer", what));
    while (in_held[ep] > 0) @(posedge clk);
    set_load(0, ep, 0, id);
    streams[0][ep][id].consumer = (streams[0][ep][id].consumer + descs) & 16'hFFFF;
    wait_unload(0, ep, unloads, what);
    check_unload(0, ep, id, what);
    check(context_offset(ep, id) == 0, $sformatf(
          "%s: context OFFSET %0d after a whole transfer", what, context_offset(ep, id)));
  endtask

  task automatic run_in_rewind();
    int ep = 1;
    int acked;
    int first;
    logic [31:0] status;
    setup_endpoint(0, ep);
    for (int id = 1; id <= 32; id++) setup_stream(0, ep, id, 3, $urandom % 65536);
    @(posedge clk);

    // A descriptor refused after three of its packets were acknowledged resumes at
    // the fourth, and its status counts all its bytes
    $display("tb_stream_dma: IN stream 3 refused inside its descriptor");
    first = streams[0][ep][3].consumer;
    post(0, ep, 3, 5000, 1);
    publish(0, ep, 3);
    refuse_in(ep, 3, 3, 1, acked, "IN stream 3 refused");
    check(get16(context_addr(0, ep, 3) + 12) == first, $sformatf(
          "IN stream 3 refused: context CONSUMER %0d, expected %0d",
          get16(context_addr(0, ep, 3) + 12), first));
    check(context_offset(ep, 3) == acked, $sformatf(
          "IN stream 3 refused: context OFFSET %0d, expected %0d", context_offset(ep, 3), acked));
    check(mem[mem_index(context_addr(0, ep, 3) + 11)] == 0, "context byte 11 not written 0");
    status = get32(streams[0][ep][3].ring + 16 * (first % 8) + 12);
    check(!status[31], $sformatf("IN stream 3 refused: descriptor status %08x written", status));
    check(consumer_reg(0, ep) == first, "IN stream 3 refused: CONSUMER register moved");
    resume_in(ep, 3, acked, 1, "IN stream 3 after the refusal");
    check_status(0, ep, 3, first, 1, 5000, "IN stream 3 after the refusal");

    // A refusal after the first descriptor was acknowledged whole resumes in the second
    $display("tb_stream_dma: IN stream 4 refused in its second descriptor");
    first = streams[0][ep][4].consumer;
    post(0, ep, 4, 700, 0);
    post(0, ep, 4, 3000, 1);
    publish(0, ep, 4);
    refuse_in(ep, 4, 2, 1, acked, "IN stream 4 refused");
    check(get16(context_addr(0, ep, 4) + 12) == ((first + 1) & 16'hFFFF), $sformatf(
          "IN stream 4 refused: context CONSUMER %0d, expected %0d",
          get16(context_addr(0, ep, 4) + 12), (first + 1) & 16'hFFFF));
    check(context_offset(ep, 4) == acked - 700, $sformatf(
          "IN stream 4 refused: context OFFSET %0d, expected %0d", context_offset(ep, 4),
          acked - 700));
    check_status(0, ep, 4, first, 1, 700, "IN stream 4 first descriptor");
    streams[0][ep][4].consumer = (first + 1) & 16'hFFFF;
    resume_in(ep, 4, acked - 700, 1, "IN stream 4 after the refusal");
    check_status(0, ep, 4, (first + 1) & 16'hFFFF, 1, 3000, "IN stream 4 second descriptor");

    // A transfer wholly in the buffer holds the completions of its descriptors until the host
    // acknowledges them, so the refusal rewinds to its first descriptor
    $display("tb_stream_dma: IN stream 6 wholly in the buffer");
    first = streams[0][ep][6].consumer;
    post(0, ep, 6, 700, 0);
    post(0, ep, 6, 300, 1);
    publish(0, ep, 6);
    refuse_in(ep, 6, 0, 1, acked, "IN stream 6 refused");
    check(get16(context_addr(0, ep, 6) + 12) == first && context_offset(ep, 6) == 0, $sformatf(
          "IN stream 6 refused: context CONSUMER %0d OFFSET %0d, expected %0d and 0",
          get16(context_addr(0, ep, 6) + 12), context_offset(ep, 6), first));
    for (int i = 0; i < 2; i++) begin
      status = get32(streams[0][ep][6].ring + 16 * ((first + i) % 8) + 12);
      check(!status[31], $sformatf("IN stream 6 refused: descriptor %0d status %08x written", i,
                                   status));
    end
    resume_in(ep, 6, 0, 2, "IN stream 6 after the refusal");
    check_status(0, ep, 6, first, 1, 700, "IN stream 6 first descriptor");
    check_status(0, ep, 6, (first + 1) & 16'hFFFF, 1, 300, "IN stream 6 second descriptor");

    // Six short descriptors end inside the first packet, and a seventh fills it. A refusal
    // before any acknowledgement rewinds the ring to the first of them.
    $display("tb_stream_dma: IN stream 7, six short descriptors in one packet");
    first = streams[0][ep][7].consumer;
    for (int i = 0; i < 6; i++) post(0, ep, 7, 80, 0);
    post(0, ep, 7, 300, 1);
    publish(0, ep, 7);
    refuse_in(ep, 7, 0, 1, acked, "IN stream 7 refused");
    check(get16(context_addr(0, ep, 7) + 12) == first && context_offset(ep, 7) == 0, $sformatf(
          "IN stream 7 refused: context CONSUMER %0d OFFSET %0d, expected %0d and 0",
          get16(context_addr(0, ep, 7) + 12), context_offset(ep, 7), first));
    for (int i = 0; i < 7; i++) begin
      status = get32(streams[0][ep][7].ring + 16 * ((first + i) % 8) + 12);
      check(!status[31], $sformatf("IN stream 7 refused: descriptor %0d status %08x written", i,
                                   status));
    end

    // Another stream of the endpoint moves its data while stream 7 waits
    $display("tb_stream_dma: IN stream 5 after the refusal of stream 7");
    post(0, ep, 5, 1500, 1);
    publish(0, ep, 5);
    serve_in(ep, 5, "IN stream 5 after the refusal of stream 7");

    // The first packet acknowledged releases the six, and the rewind lands in the seventh
    $display("tb_stream_dma: IN stream 7 refused again after one acknowledgement");
    refuse_in(ep, 7, 1, 1, acked, "IN stream 7 refused again");
    check(get16(context_addr(0, ep, 7) + 12) == ((first + 6) & 16'hFFFF) &&
          context_offset(ep, 7) == MAX_PACKET - 480, $sformatf(
          "IN stream 7 refused again: context CONSUMER %0d OFFSET %0d, expected %0d and %0d",
          get16(context_addr(0, ep, 7) + 12), context_offset(ep, 7), (first + 6) & 16'hFFFF,
          MAX_PACKET - 480));
    for (int i = 0; i < 6; i++)
      check_status(0, ep, 7, (first + i) & 16'hFFFF, 1, 80, "IN stream 7 refused again");
    streams[0][ep][7].consumer = (first + 6) & 16'hFFFF;
    resume_in(ep, 7, MAX_PACKET - 480, 1, "IN stream 7 after the refusals");
    check_status(0, ep, 7, (first + 6) & 16'hFFFF, 1, 300, "IN stream 7 after the refusals");
    $display("tb_stream_dma: %0d commits swallowed by dropped slots", dropped_commits);
  endtask

  // ---------------------------------------------------------------------
  // Limit of held completions, and refusals next to the events of a ring
  // ---------------------------------------------------------------------

  // Cycles in which a stream IN ring is at its limit, and packets set aside at it
  int limit_cycles = 0;
  int limit_parks = 0;
  always @(posedge clk) begin
    if (u_dma.u_desc.stream_full_hold != 0) limit_cycles++;
    if (u_dma.u_desc.g_chan[0].u_chan.park_full && u_dma.u_desc.chan_release[0]) limit_parks++;
  end

  // Descriptors wait for the host's acknowledgement, nine at most, and a refusal rewinds
  // the ring to the first that the host has not acknowledged.
  task automatic run_in_held_limit();
    int ep = 1;
    int acked;
    int first;
    logic [31:0] status;
    in_slots = 8;
    setup_endpoint(0, ep);
    for (int id = 1; id <= 32; id++) setup_stream(0, ep, id, 3, $urandom % 65536);
    @(posedge clk);

    $display("tb_stream_dma: IN stream 8, five descriptors refused before any acknowledgement");
    first = streams[0][ep][8].consumer;
    for (int i = 0; i < 4; i++) post(0, ep, 8, MAX_PACKET, 0);
    post(0, ep, 8, 100, 1);
    publish(0, ep, 8);
    refuse_in(ep, 8, 0, 1, acked, "IN stream 8 refused");
    check(get16(context_addr(0, ep, 8) + 12) == first && context_offset(ep, 8) == 0, $sformatf(
          "IN stream 8 refused: context CONSUMER %0d OFFSET %0d, expected %0d and 0",
          get16(context_addr(0, ep, 8) + 12), context_offset(ep, 8), first));
    for (int i = 0; i < 5; i++) begin
      status = get32(streams[0][ep][8].ring + 16 * ((first + i) % 8) + 12);
      check(!status[31], $sformatf("IN stream 8 refused: descriptor %0d status %08x written", i,
                                   status));
    end

    // Another stream of the endpoint moves its data while stream 8 waits
    $display("tb_stream_dma: IN stream 9 after the refusal of stream 8");
    post(0, ep, 9, 1500, 1);
    publish(0, ep, 9);
    serve_in(ep, 9, "IN stream 9 after the refusal of stream 8");

    resume_in(ep, 8, 0, 5, "IN stream 8 after the refusal");
    for (int i = 0; i < 5; i++)
      check_status(0, ep, 8, (first + i) & 16'hFFFF, 1, i < 4 ? MAX_PACKET : 100,
                   "IN stream 8 after the refusal");

    // Two acknowledgements release two descriptors, and the refusal rewinds to the third
    $display("tb_stream_dma: IN stream 10, five descriptors refused after two acknowledgements");
    first = streams[0][ep][10].consumer;
    for (int i = 0; i < 4; i++) post(0, ep, 10, MAX_PACKET, 0);
    post(0, ep, 10, 100, 1);
    publish(0, ep, 10);
    refuse_in(ep, 10, 2, 1, acked, "IN stream 10 refused");
    check(get16(context_addr(0, ep, 10) + 12) == ((first + 2) & 16'hFFFF) &&
          context_offset(ep, 10) == 0, $sformatf(
          "IN stream 10 refused: context CONSUMER %0d OFFSET %0d, expected %0d and 0",
          get16(context_addr(0, ep, 10) + 12), context_offset(ep, 10), (first + 2) & 16'hFFFF));
    for (int i = 0; i < 2; i++)
      check_status(0, ep, 10, (first + i) & 16'hFFFF, 1, MAX_PACKET, "IN stream 10 refused");
    streams[0][ep][10].consumer = (first + 2) & 16'hFFFF;
    resume_in(ep, 10, 0, 3, "IN stream 10 after the refusal");
    for (int i = 2; i < 5; i++)
      check_status(0, ep, 10, (first + i) & 16'hFFFF, 1, i < 4 ? MAX_PACKET : 100,
                   "IN stream 10 after the refusal");

    // Descriptors that each end inside a packet fill eight packets before any acknowledgement.
    // The DMA stops at nine unacknowledged descriptors, so the refusal rewinds to the first.
    $display("tb_stream_dma: IN stream 11, eleven descriptors across packets refused");
    setup_stream(0, ep, 11, 4, $urandom % 65536);
    first = streams[0][ep][11].consumer;
    for (int i = 0; i < 10; i++) post(0, ep, 11, 500, 0);
    post(0, ep, 11, 100, 1);
    publish(0, ep, 11);
    refuse_in(ep, 11, 0, 1, acked, "IN stream 11 refused");
    check(get16(context_addr(0, ep, 11) + 12) == first && context_offset(ep, 11) == 0, $sformatf(
          "IN stream 11 refused: context CONSUMER %0d OFFSET %0d, expected %0d and 0",
          get16(context_addr(0, ep, 11) + 12), context_offset(ep, 11), first));
    for (int i = 0; i < 11; i++) begin
      status = get32(streams[0][ep][11].ring + 16 * ((first + i) % 16) + 12);
      check(!status[31], $sformatf("IN stream 11 refused: descriptor %0d status %08x written", i,
                                   status));
    end
    resume_in(ep, 11, 0, 11, "IN stream 11 after the refusal");
    for (int i = 0; i < 11; i++)
      check_status(0, ep, 11, (first + i) & 16'hFFFF, 1, i < 10 ? 500 : 100,
                   "IN stream 11 after the refusal");

    // With free slots the ring reaches its limit inside a packet. It sets the packet aside,
    // so endpoint 2 moves its data before the host acknowledges anything on endpoint 1.
    $display("tb_stream_dma: IN stream 12 at its limit inside a packet, endpoint 2 served");
    in_slots = 16;
    setup_endpoint(0, 2);
    setup_stream(0, 2, 6, 3, $urandom % 65536);
    setup_stream(0, ep, 12, 4, $urandom % 65536);
    first = streams[0][ep][12].consumer;
    for (int i = 0; i < 12; i++) post(0, ep, 12, 500, 0);
    post(0, ep, 12, 100, 1);
    publish(0, ep, 12);
    post(0, 2, 6, 1500, 1);
    publish(0, 2, 6);
    acks_left[ep] = 0;
    fork
      serve_in(ep, 12, "IN stream 12 held at its limit");
      begin
        // Nine descriptors fill eight packets and part of the ninth
        for (int n = 0, still = 0, seen = -1; n < 100000 && still < 2000; n++) begin
          @(posedge clk);
          still = (in_held[ep] == seen) ? still + 1 : 0;
          seen = in_held[ep];
        end
        check(in_held[ep] == 4500 / MAX_PACKET, $sformatf(
              "IN stream 12: %0d packets filled at the limit, expected %0d", in_held[ep],
              4500 / MAX_PACKET));
        for (int i = 0; i < 13; i++) begin
          status = get32(streams[0][ep][12].ring + 16 * ((first + i) % 16) + 12);
          check(!status[31], $sformatf("IN stream 12 at its limit: descriptor %0d status %08x",
                                       i, status));
        end
        serve_in(2, 6, "IN endpoint 2 while endpoint 1 waits at its limit");
        acks_left[ep] = -1;
      end
    join

    // A refusal while the packet is set aside rewinds to the first descriptor, and the next
    // load sends every packet again from there
    $display("tb_stream_dma: IN stream 14 refused while its packet is set aside");
    setup_stream(0, ep, 14, 4, $urandom % 65536);
    setup_stream(0, 2, 7, 3, $urandom % 65536);
    first = streams[0][ep][14].consumer;
    for (int i = 0; i < 12; i++) post(0, ep, 14, 500, 0);
    post(0, ep, 14, 100, 1);
    publish(0, ep, 14);
    post(0, 2, 7, 1500, 1);
    publish(0, 2, 7);
    begin
      int unloads = unload_count[0][ep];
      int parks_before = limit_parks;
      acks_left[ep] = 0;
      in_packets[ep].delete();
      set_load(0, ep, 1, 14);
      for (int n = 0, still = 0, seen = -1; n < 100000 && still < 2000; n++) begin
        @(posedge clk);
        still = (in_held[ep] == seen) ? still + 1 : 0;
        seen = in_held[ep];
      end
      serve_in(2, 7, "IN endpoint 2 while stream 14 waits at its limit");
      check(limit_parks > parks_before, "IN stream 14: packet not set aside at the limit");
      check(in_rewind_ok[ep], "IN stream 14: rewind not allowed at the limit");
      str_in_rewind[ep] <= 1;
      repeat (2) @(posedge clk);
      in_dropped[ep] = 1;
      in_held[ep] = 0;
      in_packets[ep].delete();
      acks_left[ep] = -1;
      @(posedge clk);
      str_in_load[ep] <= 0;
      wait_unload(0, ep, unloads, "IN stream 14 refused");
    end
    check(get16(context_addr(0, ep, 14) + 12) == first && context_offset(ep, 14) == 0, $sformatf(
          "IN stream 14 refused: context CONSUMER %0d OFFSET %0d, expected %0d and 0",
          get16(context_addr(0, ep, 14) + 12), context_offset(ep, 14), first));
    for (int i = 0; i < 13; i++) begin
      status = get32(streams[0][ep][14].ring + 16 * ((first + i) % 16) + 12);
      check(!status[31], $sformatf("IN stream 14 refused: descriptor %0d status %08x written", i,
                                   status));
    end
    resume_in(ep, 14, 0, 13, "IN stream 14 after the refusal");
    for (int i = 0; i < 13; i++)
      check_status(0, ep, 14, (first + i) & 16'hFFFF, 1, i < 12 ? 500 : 100,
                   "IN stream 14 after the refusal");
    in_slots = 8;

    // A descriptor without EOT shorter than an eighth of a packet is malformed
    $display("tb_stream_dma: IN stream 13 with a descriptor below an eighth of a packet");
    first = streams[0][ep][13].consumer;
    post(0, ep, 13, MAX_PACKET / 8, 0);
    post(0, ep, 13, MAX_PACKET / 8 - 1, 0);
    post(0, ep, 13, 100, 1);
    publish(0, ep, 13);
    in_packets[ep].delete();
    set_load(0, ep, 1, 13);
    for (int n = 0; n < 20000 && !halt_reg(0, ep) [0]; n++) @(posedge clk);
    check(halt_reg(0, ep) == 4'b0101, $sformatf("IN stream 13: halt %b, expected cause 2",
                                               halt_reg(0, ep)));
    repeat (200) @(posedge clk);
    // The first is legal and held, so the error retires it as aborted
    check_status(0, ep, 13, first, 3, 0, "IN stream 13 first descriptor");
    check_status(0, ep, 13, (first + 1) & 16'hFFFF, 6, 0, "IN stream 13 short descriptor");
  endtask

  // Cycles, as the DMA sees them, of the swept endpoint's first acknowledgement, first
  // completion and first held status write, and of the refusal
  int sweep_ep = -1;
  longint event_cycle[3];
  longint refusal_cycle;
  string event_name[3] = '{"acknowledgement", "completion", "status write"};

  always @(posedge clk) begin
    if (sweep_ep >= 0) begin
      if (event_cycle[0] < 0 && prot_ack_valid && prot_ack_ep == 4'(sweep_ep))
        event_cycle[0] = cycle;
      if (event_cycle[1] < 0 && u_dma.u_desc.chan_done_valid[0] && u_dma.u_desc.chan_active[0] &&
          u_dma.u_desc.chan_ep[0] == 4'(sweep_ep))
        event_cycle[1] = cycle;
      if (event_cycle[2] < 0 && u_dma.u_desc.late_take && u_dma.u_desc.late_ep_q == 4'(sweep_ep))
        event_cycle[2] = cycle;
      if (refusal_cycle < 0 && str_in_rewind[sweep_ep]) refusal_cycle = cycle;
    end
  end

  // One transfer of three descriptors (512, 512 and 300 bytes), refused a set number of
  // cycles after a reference: the load for a completion, and otherwise a forced
  // acknowledgement of the first packet. Returns the refusal's offset from the cycle of
  // the event in a run without an early refusal (event_delay after the reference), because
  // a refusal before a completion moves it. The offset is 1000 when the event did not
  // happen in the measuring run.
  longint event_delay = -1;
  longint sweep_reference;

  task automatic sweep_once(input int kind, input longint delay, input bit late,
                            output longint offset);
    int ep = 2;
    int id = 20;
    int acked = (kind == 1) ? 0 : 1;
    int unloads = unload_count[0][ep];
    int first = 100;
    longint reference;
    logic [31:0] status;
    string what = $sformatf("%s refusal %0d cycles after its reference", event_name[kind], delay);
    data_next = HIGH + 32'h0009_0000;
    setup_stream(0, ep, id, 3, first);
    post(0, ep, id, 512, 0);
    post(0, ep, id, 512, 0);
    post(0, ep, id, 300, 1);
    publish(0, ep, id);
    acks_left[ep] = 0;
    in_packets[ep].delete();
    event_cycle = '{-1, -1, -1};
    refusal_cycle = -1;
    sweep_ep = ep;

    reference = cycle;
    set_load(0, ep, 1, id);
    if (kind != 1) begin
      for (int n = 0; n < 20000 && in_packets[ep].size() < 3; n++) @(posedge clk);
      repeat (50) @(posedge clk);
      reference = cycle + 20;
      forced_ack_cycle[ep] = reference;
    end

    // Refuse in the chosen cycle, or well after the event when calibrating. The protocol
    // layer rewinds only while the DMA allows it, and a stream it cannot rewind stays loaded.
    if (late) begin
      for (int n = 0; n < 20000 && event_cycle[kind] < 0; n++) @(posedge clk);
      repeat (40) @(posedge clk);
    end else begin
      while (cycle < reference + delay) @(posedge clk);
    end
    if (!in_rewind_ok[ep]) begin
      fail($sformatf("%s: refusal not allowed, the stream stays loaded", what));
      for (int n = 0; n < 1000 && !in_rewind_ok[ep]; n++) @(posedge clk);
    end
    str_in_rewind[ep] <= 1;
    repeat (2) @(posedge clk);
    in_dropped[ep] = 1;
    in_held[ep] = 0;
    in_packets[ep].delete();
    @(posedge clk);
    str_in_load[ep] <= 0;
    wait_unload(0, ep, unloads, what);
    repeat (20) @(posedge clk);
    sweep_ep = -1;
    forced_ack_cycle[ep] = -1;
    acks_left[ep] = -1;
    if (late) begin
      event_delay = (event_cycle[kind] < 0) ? -1 : event_cycle[kind] - reference;
      offset = (event_cycle[kind] < 0) ? 1000 : refusal_cycle - event_cycle[kind];
    end else begin
      offset = refusal_cycle - (reference + event_delay);
    end
    what = $sformatf("%s refusal at %0d (%0d from the event in this run)", event_name[kind],
                     offset, (event_cycle[kind] < 0) ? 1000 : refusal_cycle - event_cycle[kind]);
    $display("tb_stream_dma: %s", what);

    // The ring restarts at the first packet that the host has not acknowledged
    check(get16(context_addr(0, ep, id) + 12) == first + acked && context_offset(ep, id) == 0,
          $sformatf("%s: context CONSUMER %0d OFFSET %0d, expected %0d and 0", what,
                    get16(context_addr(0, ep, id) + 12), context_offset(ep, id), first + acked));
    for (int i = 0; i < 3; i++) begin
      status = get32(streams[0][ep][id].ring + 16 * ((first + i) % 8) + 12);
      if (i < acked) check_status(0, ep, id, first + i, 1, 512, what);
      else check(!status[31], $sformatf("%s: descriptor %0d status %08x written", what, i, status));
    end
    streams[0][ep][id].consumer = first + acked;
    resume_in(ep, id, 0, 3 - acked, what);
    for (int i = acked; i < 3; i++)
      check_status(0, ep, id, first + i, 1, i < 2 ? 512 : 300, what);
  endtask

  task automatic run_in_rewind_sweep();
    int ep = 2;
    setup_endpoint(0, ep);
    for (int id = 1; id <= 32; id++) setup_stream(0, ep, id, 3, 0);
    busy_pct = 0;
    fixed_align = 0;
    @(posedge clk);
    for (int kind = 0; kind < 3; kind++) begin
      longint offset;
      bit reached[int];
      // Measure the event's delay from its reference with a refusal well after it
      $display("tb_stream_dma: %s, refusal after it", event_name[kind]);
      sweep_once(kind, 0, 1, offset);
      check(offset != 1000, $sformatf("%s never happened", event_name[kind]));
      for (int want = -4; want <= 4 && event_delay >= 0; want++) begin
        longint delay;
        // The refusal reaches the DMA a cycle after the test drives it
        delay = event_delay + want - 1;
        // Aim at the event's cycle in the measuring run, then correct by the miss
        for (int attempt = 0; attempt < 3 && !reached.exists(want); attempt++) begin
          $display("tb_stream_dma: %s, refusal aimed at %0d", event_name[kind], want);
          sweep_once(kind, delay, 0, offset);
          if (offset == 1000) break;
          reached[int'(offset)] = 1;
          delay = delay + (want - offset);
        end
        check(reached.exists(want), $sformatf("%s: no refusal at offset %0d", event_name[kind],
                                              want));
      end
    end
  endtask

  // Cycles, as the DMA sees them, of the held-status writer's choice of a stream completion of
  // the swept endpoint, of its status write, and of the abort
  int abort_ep = -1;
  longint choice_cycle;
  longint take_cycle;
  longint abort_cycle;

  always @(posedge clk) begin
    if (abort_ep >= 0) begin
      if (choice_cycle < 0 && u_dma.u_desc.late_state_busy && u_dma.u_desc.late_stream_q &&
          u_dma.u_desc.late_ep_q == 4'(abort_ep))
        choice_cycle = cycle;
      if (take_cycle < 0 && u_dma.u_desc.late_take && u_dma.u_desc.late_stream_q &&
          u_dma.u_desc.late_ep_q == 4'(abort_ep))
        take_cycle = cycle;
      if (abort_cycle < 0 && cmd_valid && cmd_in && cmd_ep == 4'(abort_ep) && cmd_bits[0])
        abort_cycle = cycle;
    end
  end

  // One transfer of three descriptors (512, 512 and 300 bytes) and a queued one of 200 bytes.
  // A forced acknowledgement of the first packet lets the writer release the first descriptor,
  // and the stream is aborted a set number of cycles after that acknowledgement, or well after
  // the status write when calibrating. The next transfer of the stream must then move. Returns
  // the abort's offset from the writer's choice in the calibrating run (choice_delay after the
  // acknowledgement), 1000 when the choice did not happen there.
  longint choice_delay = -1;
  longint take_delay = -1;

  task automatic abort_once(input longint delay, input bit late, output longint offset);
    int ep = 2;
    int id = 22;
    int unloads = unload_count[0][ep];
    int first = 100;
    int errors_before = errors;
    longint reference;
    logic [31:0] status;
    string what;
    data_next = HIGH + 32'h0009_0000;
    setup_stream(0, ep, id, 3, first);
    post(0, ep, id, 512, 0);
    post(0, ep, id, 512, 0);
    post(0, ep, id, 300, 1);
    post(0, ep, id, 200, 1);
    publish(0, ep, id);
    acks_left[ep] = 0;
    in_packets[ep].delete();
    choice_cycle = -1;
    take_cycle = -1;
    abort_cycle = -1;
    abort_ep = ep;

    // Let the first transfer fill the buffer, then acknowledge its first packet
    set_load(0, ep, 1, id);
    for (int n = 0; n < 20000 && in_packets[ep].size() < 3; n++) @(posedge clk);
    check(in_packets[ep].size() == 3, $sformatf("abort sweep: %0d of 3 packets before the abort",
                                                in_packets[ep].size()));
    repeat (50) @(posedge clk);
    reference = cycle + 20;
    forced_ack_cycle[ep] = reference;

    // Abort in the chosen cycle, or well after the status write when calibrating
    if (late) begin
      for (int n = 0; n < 20000 && take_cycle < 0; n++) @(posedge clk);
      repeat (40) @(posedge clk);
    end else begin
      while (cycle < reference + delay) @(posedge clk);
    end
    command(0, ep, 5'b00001, id);
    repeat (2) @(posedge clk);
    in_dropped[ep] = 1;
    in_held[ep] = 0;
    in_packets[ep].delete();
    forced_ack_cycle[ep] = -1;
    for (int n = 0; n < 5000 && !halt_reg(0, ep) [0]; n++) @(posedge clk);

    if (late) begin
      choice_delay = (choice_cycle < 0) ? -1 : choice_cycle - reference;
      take_delay = (take_cycle < 0) ? -1 : take_cycle - reference;
      offset = (choice_cycle < 0) ? 1000 : abort_cycle - choice_cycle;
    end else begin
      offset = abort_cycle - (reference + choice_delay);
    end
    what = $sformatf("abort at %0d from the writer's choice (%0d from its status write)", offset,
                     offset - (take_delay - choice_delay));
    $display("tb_stream_dma: %s", what);

    // The ring halts, writes every held descriptor and unloads the stream
    check(halt_reg(0, ep) == 4'b1001, $sformatf("%s: halt %b, expected cause 4", what,
                                                halt_reg(0, ep)));
    set_load(0, ep, 0, id);
    wait_unload(0, ep, unloads, what);
    check(get16(context_addr(0, ep, id) + 12) == first + 3 && context_offset(ep, id) == 0,
          $sformatf("%s: context CONSUMER %0d OFFSET %0d, expected %0d and 0", what,
                    get16(context_addr(0, ep, id) + 12), context_offset(ep, id), first + 3));
    // The acknowledged descriptor is written with success once the writer has it, else aborted
    status = get32(streams[0][ep][id].ring + 16 * (first % 8) + 12);
    if (late) check_status(0, ep, id, first, 1, 512, what);
    else
      check(status[31] && (status[27:0] == {4'd1, 24'd512} || status[27:0] == {4'd3, 24'd0}),
            $sformatf("%s: descriptor 0 status %08x", what, status));
    for (int i = 1; i < 3; i++) check_status(0, ep, id, first + i, 3, 0, what);
    status = get32(streams[0][ep][id].ring + 16 * ((first + 3) % 8) + 12);
    check(!status[31], $sformatf("%s: queued descriptor status %08x written", what, status));
    command(0, ep, 5'b00010, 0);
    repeat (10) @(posedge clk);
    check(halt_reg(0, ep) == 0, $sformatf("%s: halt not cleared", what));

    // The queued transfer moves after the abort
    acks_left[ep] = -1;
    streams[0][ep][id].consumer = first + 3;
    serve_in(ep, id, {what, ", next transfer"});
    check_status(0, ep, id, first + 3, 1, 200, {what, ", next transfer"});
    abort_ep = -1;
    // Later runs would start from a broken ring
    if (errors != errors_before) $fatal(1, "FATAL %s: failed, sweep stopped", what);
  endtask

  task automatic run_in_abort_held();
    int ep = 2;
    longint offset;
    bit reached[int];
    setup_endpoint(0, ep);
    for (int id = 1; id <= 32; id++) setup_stream(0, ep, id, 3, 0);
    busy_pct = 0;
    fixed_align = 0;
    @(posedge clk);

    // Measure the writer's choice and status write with an abort well after them
    $display("tb_stream_dma: abort after the held-status write");
    abort_once(0, 1, offset);
    check(offset != 1000 && take_delay > choice_delay, "the writer never released the descriptor");

    // Sweep the abort from two cycles before the choice to two after the status write
    for (int want = -2; want <= take_delay - choice_delay + 2 && choice_delay >= 0; want++) begin
      longint delay = choice_delay + want - 1;
      for (int attempt = 0; attempt < 3 && !reached.exists(want); attempt++) begin
        $display("tb_stream_dma: abort aimed at %0d from the writer's choice", want);
        abort_once(delay, 0, offset);
        reached[int'(offset)] = 1;
        delay = delay + (want - offset);
      end
      check(reached.exists(want), $sformatf("no abort at offset %0d from the writer's choice",
                                            want));
    end
  endtask

  // ---------------------------------------------------------------------
  // Hand-back of a started stream IN descriptor to another IN ring
  // ---------------------------------------------------------------------

  // Hand-backs of the IN channel per endpoint, seen inside the DMA
  int hand_backs[IN_EPS+1];
  always @(posedge clk) begin
    if (u_dma.u_desc.in_park) hand_backs[u_dma.u_desc.g_chan[0].u_chan.ep_q]++;
  end

  // Wait until an endpoint's slots hold a number of packets and nothing moves for a while
  task automatic wait_filled(input int ep, input int packets, input string what);
    for (int n = 0, still = 0; n < 100000 && still < 500; n++) begin
      @(posedge clk);
      still = (in_held[ep] == packets) ? still + 1 : 0;
    end
    check(in_held[ep] == packets, $sformatf("%s: %0d packets filled, expected %0d", what,
                                            in_held[ep], packets));
  endtask

  // Status word address of a descriptor
  function automatic longint status_addr(input int ep, input int id, input int index);
    stream_t st = streams[0][ep][id];
    return st.ring + 16 * ((index & 16'hFFFF) % (1 << st.log2)) + 8;
  endfunction

  // Check that another IN ring moves a whole transfer while a stream ring waits for the host
  // inside a descriptor, so the waiting ring must have handed its descriptor back
  task automatic serve_other(input int ep, input int other, input int id, input string what);
    int backs = hand_backs[ep];
    logic [31:0] status;
    post(0, other, id, 1500, 1);
    publish(0, other, id);
    serve_in(other, id, what);
    check(hand_backs[ep] > backs, $sformatf("%s: IN %0d never handed its descriptor back", what,
                                             ep));
  endtask

  // Take the remaining packets of a loaded stream, from its first undelivered one
  task automatic take_rest(input int ep, input int id, input packet_t expect_q[$], input int descs,
                           input string what);
    int unloads = unload_count[0][ep];
    int got = 0;
    acks_left[ep] = -1;
    for (int n = 0; n < 200000 && got < expect_q.size(); n++) begin
      @(posedge clk);
      while (in_packets[ep].size() > 0 && got < expect_q.size()) begin
        packet_t p = in_packets[ep].pop_front();
        check(p.data == expect_q[got].data && p.eot == expect_q[got].eot, $sformatf(
              "%s: packet %0d differs (%0d bytes, eot %b, expected %0d bytes)",
              what, got, p.data.size(), p.eot, expect_q[got].data.size()));
        got++;
      end
    end
    check(got == expect_q.size(), $sformatf("%s: %0d of %0d packets", what, got, expect_q.size()));
    repeat (400) @(posedge clk);
    check(in_packets[ep].size() == 0, $sformatf("%s: packets after the end of the transfer", what));
    while (in_held[ep] > 0) @(posedge clk);
    set_load(0, ep, 0, id);
    streams[0][ep][id].consumer = (streams[0][ep][id].consumer + descs) & 16'hFFFF;
    wait_unload(0, ep, unloads, what);
    check_unload(0, ep, id, what);
    check(context_offset(ep, id) == 0, $sformatf(
          "%s: context OFFSET %0d after a whole transfer", what, context_offset(ep, id)));
  endtask

  // A stream whose host stops taking packets inside a descriptor hands it back to endpoint 2,
  // and the descriptor resumes at its next packet and completes with its whole length
  task automatic run_in_hand_back();
    int ep = 1;
    int other = 2;
    int first;
    packet_t expect_q[$];
    logic [31:0] status;
    in_slots = 4;
    setup_endpoint(0, ep);
    setup_endpoint(0, other);
    for (int id = 1; id <= 32; id++) setup_stream(0, ep, id, 3, $urandom % 65536);
    for (int id = 1; id <= 32; id++) setup_stream(0, other, id, 3, $urandom % 65536);
    @(posedge clk);

    $display("tb_stream_dma: IN stream 3 waits inside its first descriptor, endpoint 2 served");
    first = streams[0][ep][3].consumer;
    post(0, ep, 3, 3000, 0);
    post(0, ep, 3, 100, 1);
    publish(0, ep, 3);
    void'(expected_in(ep, 3, expect_q));
    acks_left[ep] = 0;
    in_packets[ep].delete();
    set_load(0, ep, 1, 3);
    wait_filled(ep, in_slots, "IN stream 3 before the hand-back");
    serve_other(ep, other, 6, "IN endpoint 2 while stream 3 waits");
    for (int i = 0; i < 2; i++) begin
      status = get32(status_addr(ep, 3, first + i) + 4);
      check(!status[31], $sformatf("IN stream 3 handed back: descriptor %0d status %08x", i,
                                   status));
    end
    check(consumer_reg(0, ep) == first, "IN stream 3 handed back: CONSUMER moved");

    // The host takes the packets, and the stream resumes where it stopped
    $display("tb_stream_dma: IN stream 3 resumed after the hand-back");
    take_rest(ep, 3, expect_q, 2, "IN stream 3 after the hand-back");
    check_status(0, ep, 3, first, 1, 3000, "IN stream 3 first descriptor");
    check_status(0, ep, 3, (first + 1) & 16'hFFFF, 1, 100, "IN stream 3 second descriptor");

    // A descriptor without EOT handed back twice in a row
    $display("tb_stream_dma: IN stream 4 handed back twice");
    first = streams[0][ep][4].consumer;
    post(0, ep, 4, 5000, 0);
    post(0, ep, 4, 512, 1);
    publish(0, ep, 4);
    void'(expected_in(ep, 4, expect_q));
    acks_left[ep] = 0;
    in_packets[ep].delete();
    set_load(0, ep, 1, 4);
    wait_filled(ep, in_slots, "IN stream 4 before the first hand-back");
    serve_other(ep, other, 7, "IN endpoint 2 while stream 4 waits");
    acks_left[ep] = 3;
    wait_filled(ep, in_slots, "IN stream 4 before the second hand-back");
    serve_other(ep, other, 8, "IN endpoint 2 while stream 4 waits again");
    take_rest(ep, 4, expect_q, 2, "IN stream 4 after two hand-backs");
    check_status(0, ep, 4, first, 1, 5000, "IN stream 4 first descriptor");
    check_status(0, ep, 4, (first + 1) & 16'hFFFF, 1, 512, "IN stream 4 second descriptor");

    // A single descriptor with EOT is handed back between its packets, and the next
    // transfer queued behind it waits for the next load
    $display("tb_stream_dma: IN stream 5, one descriptor with EOT handed back");
    first = streams[0][ep][5].consumer;
    post(0, ep, 5, 16384, 1);
    post(0, ep, 5, 300, 1);
    publish(0, ep, 5);
    void'(expected_in(ep, 5, expect_q));
    acks_left[ep] = 0;
    in_packets[ep].delete();
    set_load(0, ep, 1, 5);
    wait_filled(ep, in_slots, "IN stream 5 before the hand-back");
    serve_other(ep, other, 9, "IN endpoint 2 while stream 5 waits");
    take_rest(ep, 5, expect_q, 1, "IN stream 5 after the hand-back");
    check_status(0, ep, 5, first, 1, 16384, "IN stream 5 descriptor with EOT");
    check(!get32(status_addr(ep, 5, first + 1) + 4) [31],
          "IN stream 5: the next transfer completed before its load");
    serve_in(ep, 5, "IN stream 5 next transfer");

    // A descriptor with EOT of whole packets is handed back before its zero-length packet
    $display("tb_stream_dma: IN stream 6 handed back before its zero-length packet");
    first = streams[0][ep][6].consumer;
    post(0, ep, 6, in_slots * MAX_PACKET, 1);
    publish(0, ep, 6);
    void'(expected_in(ep, 6, expect_q));
    acks_left[ep] = 0;
    in_packets[ep].delete();
    set_load(0, ep, 1, 6);
    wait_filled(ep, in_slots, "IN stream 6 before the hand-back");
    serve_other(ep, other, 10, "IN endpoint 2 while stream 6 waits");
    take_rest(ep, 6, expect_q, 1, "IN stream 6 after the hand-back");
    check_status(0, ep, 6, first, 1, in_slots * MAX_PACKET, "IN stream 6 descriptor with EOT");
  endtask

  // Refuse a stream after one acknowledged packet, with or without a hand-back before, and
  // check the context and the statuses, which must be the same
  task automatic refuse_handed(input int ep, input int other, input int id, input int other_id,
                               input string what);
    int unloads = unload_count[0][ep];
    int first = streams[0][ep][id].consumer;
    logic [31:0] status;
    post(0, ep, id, 3000, 0);
    post(0, ep, id, 100, 1);
    publish(0, ep, id);
    acks_left[ep] = 1;
    in_packets[ep].delete();
    set_load(0, ep, 1, id);
    wait_filled(ep, in_slots, what);
    check(in_packets[ep].size() == in_slots + 1, $sformatf("%s: %0d packets before the refusal",
                                                           what, in_packets[ep].size()));
    if (other >= 0) serve_other(ep, other, other_id, {what, ", endpoint 2"});
    check(in_rewind_ok[ep], $sformatf("%s: rewind not allowed", what));
    @(posedge clk);
    str_in_rewind[ep] <= 1;
    repeat (2) @(posedge clk);
    in_dropped[ep] = 1;
    in_held[ep] = 0;
    in_packets[ep].delete();
    acks_left[ep] = -1;
    @(posedge clk);
    str_in_load[ep] <= 0;
    wait_unload(0, ep, unloads, what);
    check(get16(context_addr(0, ep, id) + 12) == first && context_offset(ep, id) == MAX_PACKET,
          $sformatf("%s: context CONSUMER %0d OFFSET %0d, expected %0d and %0d", what,
                    get16(context_addr(0, ep, id) + 12), context_offset(ep, id), first,
                    MAX_PACKET));
    check(consumer_reg(0, ep) == first, $sformatf("%s: CONSUMER register moved", what));
    for (int i = 0; i < 2; i++) begin
      status = get32(status_addr(ep, id, first + i) + 4);
      check(!status[31], $sformatf("%s: descriptor %0d status %08x written", what, i, status));
    end
  endtask

  task automatic run_in_hand_back_rewind();
    int ep = 1;
    int other = 2;
    int first;
    packet_t expect_q[$];
    in_slots = 4;
    setup_endpoint(0, ep);
    setup_endpoint(0, other);
    for (int id = 1; id <= 32; id++) setup_stream(0, ep, id, 3, $urandom % 65536);
    for (int id = 1; id <= 32; id++) setup_stream(0, other, id, 3, $urandom % 65536);
    @(posedge clk);

    $display("tb_stream_dma: IN stream 4 refused with no other ring");
    refuse_handed(ep, -1, 4, 0, "IN stream 4 refused");
    $display("tb_stream_dma: IN stream 5 refused after a hand-back");
    refuse_handed(ep, other, 5, 6, "IN stream 5 refused after a hand-back");

    // The next load starts at the acknowledged offset in a fresh packet, is handed back
    // there, and resumes on the bytes it placed
    $display("tb_stream_dma: IN stream 5 loaded at its offset and handed back");
    first = streams[0][ep][5].consumer;
    expected_from(ep, 5, MAX_PACKET, expect_q);
    acks_left[ep] = 0;
    in_packets[ep].delete();
    set_load(0, ep, 1, 5);
    wait_filled(ep, in_slots, "IN stream 5 at its offset");
    serve_other(ep, other, 7, "IN endpoint 2 while stream 5 waits at its offset");
    take_rest(ep, 5, expect_q, 2, "IN stream 5 after its offset and a hand-back");
    check_status(0, ep, 5, first, 1, 3000, "IN stream 5 first descriptor");
    check_status(0, ep, 5, (first + 1) & 16'hFFFF, 1, 100, "IN stream 5 second descriptor");
    resume_in(ep, 4, MAX_PACKET, 2, "IN stream 4 after the refusal");
  endtask

  // Cycles of the last load of endpoint 2, of the first hand-back of endpoint 1 after it, and
  // hand-backs of endpoint 1 in the cycle of its abort
  longint other_load_cycle = -1;
  longint hand_back_cycle = -1;
  longint measured_load_cycle = -1;
  longint ep1_abort_cycle = -1;
  longint other_load_cycle_seen = -1;
  int abort_at_hand_back = 0;
  always @(posedge clk) begin
    if (str_in_load[2] && other_load_cycle < 0) other_load_cycle = cycle;
    if (!str_in_load[2]) other_load_cycle = -1;
    if (u_dma.u_desc.in_park && u_dma.u_desc.g_chan[0].u_chan.ep_q == 4'd1 &&
        other_load_cycle >= 0 && hand_back_cycle < 0) begin
      hand_back_cycle = cycle;
      measured_load_cycle = other_load_cycle;
    end
    if (u_dma.u_desc.in_park && u_dma.u_desc.g_chan[0].u_chan.ep_q == 4'd1 &&
        u_dma.u_desc.abort_ring[1])
      abort_at_hand_back++;
    if (cmd_valid && cmd_in && cmd_ep == 4'd1 && cmd_bits[0]) ep1_abort_cycle = cycle;
  end

  // Abort a stream that holds the completion of its first descriptor and waits inside the
  // second, with or without a hand-back before, and check the statuses and their order. With
  // a delay, the abort comes that many cycles after the load of endpoint 2.
  task automatic abort_handed(input int ep, input int other, input int id, input int other_id,
                              input string what, input int delay = -1);
    int unloads = unload_count[0][ep];
    int first = streams[0][ep][id].consumer;
    longint addr0, addr1;
    int place0 = -1, place1 = -1;
    logic [31:0] status;
    post(0, ep, id, 600, 0);
    post(0, ep, id, 3000, 0);
    post(0, ep, id, 100, 1);
    publish(0, ep, id);
    acks_left[ep] = 0;
    in_packets[ep].delete();
    set_load(0, ep, 1, id);
    wait_filled(ep, in_slots, what);
    status_log.delete();
    if (delay >= 0) begin
      post(0, other, other_id, 1500, 1);
      publish(0, other, other_id);
      hand_back_cycle = -1;
      fork
        serve_in(other, other_id, {what, ", endpoint 2"});
        begin
          while (other_load_cycle < 0) @(posedge clk);
          other_load_cycle_seen = other_load_cycle;
          while (cycle < other_load_cycle + delay) @(posedge clk);
          command(0, ep, 5'b00001, id);
        end
      join
    end else begin
      if (other >= 0) serve_other(ep, other, other_id, {what, ", endpoint 2"});
      status_log.delete();
      command(0, ep, 5'b00001, id);
    end
    repeat (2) @(posedge clk);
    in_dropped[ep] = 1;
    in_held[ep] = 0;
    in_packets[ep].delete();
    acks_left[ep] = -1;

    // Both statuses must be in memory once HALTED shows
    for (int n = 0; n < 20000 && !halt_reg(0, ep) [0]; n++) @(posedge clk);
    check(halt_reg(0, ep) == 4'b1001, $sformatf("%s: halt %b, expected cause 4", what,
                                                halt_reg(0, ep)));
    check_status(0, ep, id, first, 3, 0, what);
    check_status(0, ep, id, (first + 1) & 16'hFFFF, 3, 4 * MAX_PACKET - 600, what);
    status = get32(status_addr(ep, id, first + 2) + 4);
    check(!status[31], $sformatf("%s: queued descriptor status %08x written", what, status));
    check(consumer_reg(0, ep) == ((first + 2) & 16'hFFFF), $sformatf(
          "%s: CONSUMER %0d at the halt, expected %0d", what, consumer_reg(0, ep),
          (first + 2) & 16'hFFFF));
    addr0 = status_addr(ep, id, first);
    addr1 = status_addr(ep, id, first + 1);
    foreach (status_log[n]) begin
      if (status_log[n] == addr0 && place0 < 0) place0 = n;
      if (status_log[n] == addr1 && place1 < 0) place1 = n;
    end
    check(place0 >= 0 && place1 > place0, $sformatf(
          "%s: status writes out of ring order (first at %0d, second at %0d)", what, place0,
          place1));

    // The stream unloads with CONSUMER past the two
    set_load(0, ep, 0, id);
    wait_unload(0, ep, unloads, what);
    check(get16(context_addr(0, ep, id) + 12) == ((first + 2) & 16'hFFFF) &&
          context_offset(ep, id) == 0, $sformatf(
          "%s: context CONSUMER %0d OFFSET %0d, expected %0d and 0", what,
          get16(context_addr(0, ep, id) + 12), context_offset(ep, id), (first + 2) & 16'hFFFF));
    streams[0][ep][id].consumer = (first + 2) & 16'hFFFF;
    command(0, ep, 5'b00010, 0);
    repeat (10) @(posedge clk);
    check(halt_reg(0, ep) == 0, $sformatf("%s: halt not cleared", what));
  endtask

  // Abort a handed-back stream that holds no completion and let it go at once. The stream must
  // not unload before the aborted status is written, so its context carries the CONSUMER past it.
  task automatic abort_unload_handed(input int ep, input int other, input int id,
                                     input int other_id, input string what);
    int unloads = unload_count[0][ep];
    int first = streams[0][ep][id].consumer;
    post(0, ep, id, 3000, 0);
    post(0, ep, id, 100, 1);
    publish(0, ep, id);
    acks_left[ep] = 0;
    in_packets[ep].delete();
    set_load(0, ep, 1, id);
    wait_filled(ep, in_slots, what);
    serve_other(ep, other, other_id, {what, ", endpoint 2"});
    fork
      command(0, ep, 5'b00001, id);
      set_load(0, ep, 0, id);
    join
    repeat (2) @(posedge clk);
    in_dropped[ep] = 1;
    in_held[ep] = 0;
    in_packets[ep].delete();
    acks_left[ep] = -1;
    wait_unload(0, ep, unloads, what);
    check_status(0, ep, id, first, 3, in_slots * MAX_PACKET, what);
    check(get16(context_addr(0, ep, id) + 12) == ((first + 1) & 16'hFFFF) &&
          context_offset(ep, id) == 0, $sformatf(
          "%s: context CONSUMER %0d OFFSET %0d, expected %0d and 0", what,
          get16(context_addr(0, ep, id) + 12), context_offset(ep, id), (first + 1) & 16'hFFFF));
    check(consumer_reg(0, ep) == ((first + 1) & 16'hFFFF), $sformatf(
          "%s: CONSUMER register %0d, expected %0d", what, consumer_reg(0, ep),
          (first + 1) & 16'hFFFF));
    for (int n = 0; n < 20000 && !halt_reg(0, ep) [0]; n++) @(posedge clk);
    check(halt_reg(0, ep) == 4'b1001, $sformatf("%s: halt %b, expected cause 4", what,
                                                halt_reg(0, ep)));
    streams[0][ep][id].consumer = (first + 1) & 16'hFFFF;
    command(0, ep, 5'b00010, 0);
    repeat (10) @(posedge clk);
    check(halt_reg(0, ep) == 0, $sformatf("%s: halt not cleared", what));
  endtask


  // Hand-back of a stream descriptor with EOT
  task automatic eot_resume(input int ep, input int other, input int id, input int other_id,
                            input int len, input string what);
    int first = streams[0][ep][id].consumer;
    packet_t expect_q[$];
    logic [31:0] status;
    post(0, ep, id, len, 1);
    post(0, ep, id, 700, 1);
    publish(0, ep, id);
    void'(expected_in(ep, id, expect_q));
    $display("tb_stream_dma: %s expects %0d packets", what, expect_q.size());
    acks_left[ep] = 0;
    in_packets[ep].delete();
    set_load(0, ep, 1, id);
    wait_filled(ep, in_slots, what);
    serve_other(ep, other, other_id, {what, ", endpoint 2"});
    status = get32(status_addr(ep, id, first) + 4);
    check(!status[31], $sformatf("%s: handed-back status %08x written", what, status));
    take_rest(ep, id, expect_q, 1, what);
    check_status(0, ep, id, first, 1, len, what);
    status = get32(status_addr(ep, id, first + 1) + 4);
    check(!status[31], $sformatf("%s: next transfer status %08x written", what, status));
    serve_in(ep, id, {what, ", next transfer"});
  endtask

  task automatic eot_refuse(input int ep, input int other, input int id, input int other_id,
                            input string what);
    int unloads = unload_count[0][ep];
    int first = streams[0][ep][id].consumer;
    logic [31:0] status;
    post(0, ep, id, 3100, 1);
    publish(0, ep, id);
    acks_left[ep] = 1;
    in_packets[ep].delete();
    set_load(0, ep, 1, id);
    wait_filled(ep, in_slots, what);
    serve_other(ep, other, other_id, {what, ", endpoint 2"});
    check(in_rewind_ok[ep], $sformatf("%s: rewind not allowed", what));
    @(posedge clk);
    str_in_rewind[ep] <= 1;
    repeat (2) @(posedge clk);
    in_dropped[ep] = 1;
    in_held[ep] = 0;
    in_packets[ep].delete();
    acks_left[ep] = -1;
    @(posedge clk);
    str_in_load[ep] <= 0;
    wait_unload(0, ep, unloads, what);
    check(get16(context_addr(0, ep, id) + 12) == first && context_offset(ep, id) == MAX_PACKET,
          $sformatf("%s: context CONSUMER %0d OFFSET %0d, expected %0d and %0d", what,
                    get16(context_addr(0, ep, id) + 12), context_offset(ep, id), first,
                    MAX_PACKET));
    status = get32(status_addr(ep, id, first) + 4);
    check(!status[31], $sformatf("%s: status %08x written", what, status));
    resume_in(ep, id, MAX_PACKET, 1, {what, ", resumed"});
  endtask

  task automatic eot_abort(input int ep, input int other, input int id, input int other_id,
                           input string what);
    int unloads = unload_count[0][ep];
    int first = streams[0][ep][id].consumer;
    post(0, ep, id, 3000, 1);
    publish(0, ep, id);
    acks_left[ep] = 0;
    in_packets[ep].delete();
    set_load(0, ep, 1, id);
    wait_filled(ep, in_slots, what);
    serve_other(ep, other, other_id, {what, ", endpoint 2"});
    fork
      command(0, ep, 5'b00001, id);
      set_load(0, ep, 0, id);
    join
    repeat (2) @(posedge clk);
    in_dropped[ep] = 1;
    in_held[ep] = 0;
    in_packets[ep].delete();
    acks_left[ep] = -1;
    wait_unload(0, ep, unloads, what);
    check_status(0, ep, id, first, 3, in_slots * MAX_PACKET, what);
    check(get16(context_addr(0, ep, id) + 12) == ((first + 1) & 16'hFFFF), $sformatf(
          "%s: context CONSUMER %0d", what, get16(context_addr(0, ep, id) + 12)));
    for (int n = 0; n < 20000 && !halt_reg(0, ep) [0]; n++) @(posedge clk);
    check(halt_reg(0, ep) == 4'b1001, $sformatf("%s: halt %b", what, halt_reg(0, ep)));
    streams[0][ep][id].consumer = (first + 1) & 16'hFFFF;
    command(0, ep, 5'b00010, 0);
    repeat (10) @(posedge clk);
    check(halt_reg(0, ep) == 0, $sformatf("%s: halt not cleared", what));
  endtask

  task automatic run_in_hand_back_eot();
    int ep = 1;
    int other = 2;
    in_slots = 4;
    setup_endpoint(0, ep);
    setup_endpoint(0, other);
    for (int id = 1; id <= 32; id++) setup_stream(0, ep, id, 3, $urandom % 65536);
    for (int id = 1; id <= 32; id++) setup_stream(0, other, id, 3, $urandom % 65536);
    @(posedge clk);
    $display("tb_stream_dma: EOT descriptor handed back inside its data");
    eot_resume(ep, other, 3, 6, 3000, "EOT stream 3");
    $display("tb_stream_dma: EOT descriptor handed back before its zero-length packet");
    eot_resume(ep, other, 4, 7, in_slots * MAX_PACKET, "EOT stream 4 ZLP");
    $display("tb_stream_dma: EOT descriptor handed back and refused");
    eot_refuse(ep, other, 5, 8, "EOT stream 5 refused");
    $display("tb_stream_dma: EOT descriptor handed back and aborted");
    eot_abort(ep, other, 9, 10, "EOT stream 9 aborted");
  endtask


  task automatic eot_fetch_error(input int ep, input int other, input int id, input int other_id,
                                 input string what);
    int first = streams[0][ep][id].consumer;
    int eots = 0;
    logic [31:0] status;
    post(0, ep, id, 3000, 1);
    post(0, ep, id, 700, 1);
    publish(0, ep, id);
    acks_left[ep] = 0;
    in_packets[ep].delete();
    set_load(0, ep, 1, id);
    wait_filled(ep, in_slots, what);
    serve_other(ep, other, other_id, {what, ", endpoint 2"});
    err_lo = status_addr(ep, id, first) - 8;
    err_hi = err_lo + 16;
    acks_left[ep] = -1;
    for (int n = 0; n < 40000 && !halt_reg(0, ep) [0]; n++) @(posedge clk);
    $display("tb_stream_dma: %s halt %b", what, halt_reg(0, ep));
    check(halt_reg(0, ep) [0], $sformatf("%s: no halt", what));
    status = get32(status_addr(ep, id, first) + 4);
    $display("tb_stream_dma: %s EOT descriptor status %08x", what, status);
    err_lo = -1;
    err_hi = -1;
    streams[0][ep][id].consumer = consumer_reg(0, ep);
    command(0, ep, 5'b00010, 0);
    repeat (8000) @(posedge clk);
    status = get32(status_addr(ep, id, first + 1) + 4);
    foreach (in_packets[ep][n]) if (in_packets[ep][n].eot) eots++;
    $display("tb_stream_dma: %s after clear halt: next status %08x, %0d packets, %0d with eot",
             what, status, in_packets[ep].size(), eots);
    check(!status[31], $sformatf("%s: next transfer taken in the same load, status %08x", what,
                                 status));
    check(eots == 0, $sformatf("%s: %0d packets with EOT in the same load", what, eots));
  endtask

  task automatic run_in_hand_back_eot_error();
    int ep = 1;
    int other = 2;
    in_slots = 4;
    setup_endpoint(0, ep);
    setup_endpoint(0, other);
    for (int id = 1; id <= 32; id++) setup_stream(0, ep, id, 3, $urandom % 65536);
    for (int id = 1; id <= 32; id++) setup_stream(0, other, id, 3, $urandom % 65536);
    @(posedge clk);
    $display("tb_stream_dma: EOT descriptor handed back, fetch error on its refetch");
    eot_fetch_error(ep, other, 3, 6, "EOT stream 3 fetch error");
  endtask

  task automatic run_in_hand_back_abort();
    int ep = 1;
    int other = 2;
    in_slots = 4;
    setup_endpoint(0, ep);
    setup_endpoint(0, other);
    for (int id = 1; id <= 32; id++) setup_stream(0, ep, id, 3, $urandom % 65536);
    for (int id = 1; id <= 32; id++) setup_stream(0, other, id, 3, $urandom % 65536);
    @(posedge clk);

    $display("tb_stream_dma: IN stream 9 aborted with no other ring");
    abort_handed(ep, -1, 9, 0, "IN stream 9 aborted");
    $display("tb_stream_dma: IN stream 10 aborted after a hand-back");
    abort_handed(ep, other, 10, 11, "IN stream 10 aborted after a hand-back");

    // The queued transfer of the aborted stream moves after the halt is cleared
    $display("tb_stream_dma: IN stream 10 after the abort");
    serve_in(ep, 10, "IN stream 10 after the abort");

    // Sweep the abort across the cycle of the hand-back, measured first with a late abort, on a
    // memory without back-pressure so that the hand-back comes at the same cycle each time
    busy_pct = 0;
    fixed_align = 0;
    begin
      longint reach;
      abort_handed(ep, other, 14, 14, "IN stream 14 aborted after a measured hand-back", 3000);
      reach = hand_back_cycle - measured_load_cycle;
      check(hand_back_cycle >= 0, "IN stream 14: no hand-back before the late abort");
      $display("tb_stream_dma: hand-back %0d cycles after the load of endpoint 2", reach);
      for (int want = -3; want <= 3 && reach > 0; want++) begin
        $display("tb_stream_dma: abort aimed at %0d cycles from the hand-back", want);
        abort_handed(ep, other, 15 + want + 3, 15 + want + 3, $sformatf(
                     "IN stream %0d aborted %0d cycles from the hand-back", 15 + want + 3, want),
                     int'(reach) + want - 2);
        if (hand_back_cycle < 0)
          $display("tb_stream_dma: abort %0d cycles after the load, no hand-back",
                   ep1_abort_cycle - other_load_cycle_seen);
        else
          $display("tb_stream_dma: abort %0d cycles after the load, hand-back %0d cycles after",
                   ep1_abort_cycle - other_load_cycle_seen, hand_back_cycle - other_load_cycle_seen);
      end
      check(abort_at_hand_back > 0, "no abort met the hand-back cycle");
    end

    $display("tb_stream_dma: IN stream 12 aborted and let go after a hand-back");
    abort_unload_handed(ep, other, 12, 13, "IN stream 12 aborted and let go");
    serve_in(ep, 12, "IN stream 12 after the abort");
  endtask

  task automatic run_out();
    int ep = 2;
    int ids[2] = '{3, 30};
    setup_endpoint(1, ep);
    for (int id = 1; id <= 32; id++) setup_stream(1, ep, id, 3, $urandom % 65536);
    @(posedge clk);
    foreach (ids[k]) begin
      int id = ids[k];
      for (int d = 0; d < 6; d++) post(1, ep, id, 600 + 100 * d, 0);
      publish(1, ep, id);
    end
    for (int round = 0; round < 3; round++) begin
      string what;
      what = $sformatf("OUT stream 3 transfer %0d", round);
      $display("tb_stream_dma: %s", what);
      context_log.delete();
      serve_out(ep, 3, 400 + 700 * round, what);
      check_context_access(1, ep, 3, what);
      what = $sformatf("OUT stream 30 transfer %0d", round);
      $display("tb_stream_dma: %s", what);
      serve_out(ep, 30, 512 * round + 17, what);
    end
  endtask

  task automatic run_abort();
    int ep = 3;
    int unloads;
    setup_endpoint(0, ep);
    for (int id = 1; id <= 32; id++) setup_stream(0, ep, id, 4, 100);
    @(posedge clk);

    // Abort of the loaded stream in the middle of a long transfer
    $display("tb_stream_dma: abort of the loaded stream");
    for (int d = 0; d < 8; d++) post(0, ep, 7, 2000, d == 7);
    publish(0, ep, 7);
    host_takes_in = 0;
    unloads = unload_count[0][ep];
    set_load(0, ep, 1, 7);
    while (in_packets[ep].size() < 3) @(posedge clk);
    command(0, ep, 5'b00001, 7);
    for (int n = 0; n < 5000 && !halt_reg(0, ep) [0]; n++) @(posedge clk);
    check(halt_reg(0, ep) == 4'b1001, $sformatf("abort halt %b", halt_reg(0, ep)));
    set_load(0, ep, 0, 7);
    host_takes_in = 1;
    wait_unload(0, ep, unloads, "abort of stream 7");
    begin
      int written = get16(context_addr(0, ep, 7) + 12);
      int done = 0;
      for (int i = 0; i < 8; i++) begin
        logic [31:0] status = get32(streams[0][ep][7].ring + 16 * ((100 + i) % 16) + 12);
        if (status[31]) done++;
        if (status[31])
          check(status[27:24] == 1 || status[27:24] == 3, $sformatf(
                "aborted stream descriptor code %0d", status[27:24]));
      end
      check(written == 100 + done, $sformatf(
            "context CONSUMER %0d after %0d completions", written, done));
      check(!last_empty[0][ep], "aborted stream with descriptors left reported empty");
      streams[0][ep][7].consumer = written;
    end
    command(0, ep, 5'b00010, 0);
    repeat (10) @(posedge clk);
    check(halt_reg(0, ep) == 0, "halt not cleared");

    // Abort of a stream that is not loaded, and of the endpoint with nothing loaded
    $display("tb_stream_dma: abort of other streams");
    command(0, ep, 5'b00001, 9);
    command(0, ep, 5'b00001, 0);
    repeat (50) @(posedge clk);
    check(halt_reg(0, ep) == 0, "an abort with no stream loaded halted the endpoint");

    // Software drops the rest of the aborted transfer and queues a new one
    streams[0][ep][7].consumer = streams[0][ep][7].producer;
    put16(context_addr(0, ep, 7) + 12, streams[0][ep][7].producer);
    for (int i = 0; i < 3; i++) post(0, ep, 7, 333, i == 2);
    publish(0, ep, 7);
    in_packets[ep].delete();
    serve_in(ep, 7, "stream 7 after its abort");
  endtask

  task automatic run_error();
    int ep = 1;
    int unloads;
    int errors_before;
    setup_endpoint(1, ep);
    for (int id = 1; id <= 32; id++) setup_stream(1, ep, id, 3, 0);
    post(1, ep, 4, 1000, 0);
    publish(1, ep, 4);
    @(posedge clk);

    // A context read that fails halts the endpoint and loads nothing
    $display("tb_stream_dma: context read error");
    err_lo = context_addr(1, ep, 4);
    err_hi = err_lo + 16;
    unloads = unload_count[1][ep];
    errors_before = axi_errors;
    set_load(1, ep, 1, 4);
    wait_unload(1, ep, unloads, "failed context read");
    check(axi_errors == errors_before + 1, "context read error not counted");
    check(axi_detail[9:8] == 2'd3 && axi_detail[3:0] == ep && !axi_detail[7], $sformatf(
          "context error detail %08x", axi_detail));
    check(end_count[1][ep] == 0, "a failed load reported a stream end");
    check(!last_empty[1][ep], "a failed load reported an empty ring");
    for (int n = 0; n < 2000 && !halt_reg(1, ep) [0]; n++) @(posedge clk);
    check(halt_reg(1, ep) == 4'b0011, $sformatf("context error halt %b", halt_reg(1, ep)));
    set_load(1, ep, 0, 4);
    err_lo = -1;
    err_hi = -1;
    command(1, ep, 5'b00010, 0);
    repeat (10) @(posedge clk);
    unload_count[1][ep] = 0;
    end_count[1][ep] = 0;
    serve_out(ep, 4, 300, "OUT stream 4 after the error");
  endtask

  // Cycles of the first context error of a load and of the last CLEAR_HALT, as the ring engine sees them
  longint error_cycle = -1, clear_cycle = -1;
  bit clear_taken = 0, clear_hit = 0;

  always @(posedge clk) begin
    if (err_axi != 0 && error_cycle < 0) error_cycle = cycle;
    if (cmd_valid && cmd_bits[1]) begin
      clear_cycle = cycle;
      clear_taken = u_dma.u_desc.u_index.halt_clear[{~cmd_in, cmd_ep}];
      clear_hit = clear_taken && u_dma.u_desc.u_index.ring_error[{~cmd_in, cmd_ep}];
    end
  end

  // Write CMD.CLEAR_HALT so that the engine takes it in the given cycle
  task automatic clear_halt_at(input int out, input int ep, input longint when);
    register_port.get(1);
    @(posedge clk);
    while (cycle < when - 1) @(posedge clk);
    cmd_valid <= 1;
    cmd_in <= !out;
    cmd_ep <= 4'(ep);
    cmd_bits <= 5'b00010;
    cmd_stream <= 8'd0;
    @(posedge clk);
    cmd_valid <= 0;
    register_port.put(1);
  endtask

  // Context reads of one endpoint's array in the access log
  function automatic int context_reads(input int out, input int ep);
    int count = 0;
    foreach (context_log[n])
      if (!context_log[n].write && context_log[n].addr >= array_base[out][ep] &&
          context_log[n].addr < array_base[out][ep] + 32'h1000)
        count++;
    return count;
  endfunction

  // Load a stream whose context read fails, and return the cycles from the load to the error.
  // The halt is sampled shortly after the unload, into halt_after.
  task automatic failed_load(input int ep, input int id, input longint clear_offset,
                             input longint lead, input string what, output longint delay,
                             output logic [3:0] halt_after);
    int unloads = unload_count[1][ep];
    int errors_before = axi_errors;
    int reads_before = context_reads(1, ep);
    int reads;
    longint load_cycle;
    error_cycle = -1;
    set_load(1, ep, 1, id);
    load_cycle = cycle;
    if (lead >= 0) begin
      fork
        clear_halt_at(1, ep, load_cycle + lead + clear_offset);
      join_none
    end
    wait_unload(1, ep, unloads, what);
    wait fork;
    delay = error_cycle - load_cycle;
    repeat (20) @(posedge clk);
    halt_after = halt_reg(1, ep);
    check(error_cycle >= 0, $sformatf("%s: no context error seen", what));
    check(axi_detail[9:8] == 2'd3 && axi_detail[3:0] == ep && !axi_detail[7], $sformatf(
          "%s: error detail %08x", what, axi_detail));

    // Wait for the read port to go idle. The failed context is read once more, because the
    // load is dropped only in the cycle after the unload.
    repeat (600) @(posedge clk);
    check(reads_open == 0 && !str_out_load[ep], $sformatf("%s: context read still open", what));
    reads = context_reads(1, ep) - reads_before;
    $display("tb_stream_dma: %s: %0d context reads, %0d errors counted", what, reads,
             axi_errors - errors_before);
    check(reads >= 1 && axi_errors - errors_before == reads, $sformatf(
          "%s: error log counted %0d errors for %0d failed context reads", what,
          axi_errors - errors_before, reads));
  endtask

  // CMD.CLEAR_HALT of a halted OUT stream ring a few cycles either side of the context read
  // error of its next load. The error must halt the ring again unless the clear comes later.
  task automatic run_ctx_error_clear_halt();
    int ep = 2;
    int id = 5;
    int hits = 0;
    longint delay, measured;
    logic [3:0] halt;
    setup_endpoint(1, ep);
    for (int s = 1; s <= 32; s++) setup_stream(1, ep, s, 3, 0);
    post(1, ep, id, 1000, 0);
    publish(1, ep, id);
    @(posedge clk);

    // Hold the memory to a fixed latency, so that each load takes as long as the first
    busy_pct = 0;
    err_lo = context_addr(1, ep, id);
    err_hi = err_lo + 16;

    // Halt the ring with a failed load, and time the error
    $display("tb_stream_dma: context read error halts OUT %0d", ep);
    failed_load(ep, id, 0, -1, "first failed load", delay, halt);
    check(halt == 4'b0011, $sformatf("first failed load: halt %b, expected cause 1", halt));
    $display("tb_stream_dma: context error %0d cycles after the load", delay);

    for (longint offset = -3; offset <= 3; offset++) begin
      string what = $sformatf("CLEAR_HALT at error offset %0d", offset);
      longint pass_delay;

      // Halt the ring again after a pass whose clear came after the error
      if (!halt_reg(1, ep) [0]) begin
        failed_load(ep, id, 0, -1, {what, ", halting load"}, pass_delay, halt);
        check(pass_delay == delay, $sformatf("%s: halting load error after %0d cycles, expected %0d",
                                             what, pass_delay, delay));
      end
      check(halt_reg(1, ep) == 4'b0011, $sformatf("%s: halt %b before the clear", what,
                                                  halt_reg(1, ep)));

      clear_cycle = -1;
      clear_taken = 0;
      clear_hit = 0;
      failed_load(ep, id, offset, delay, what, pass_delay, halt);
      measured = clear_cycle - error_cycle;
      if (clear_hit) hits++;
      $display("tb_stream_dma: %s, clear %0d cycles from the error, taken %b, same cycle %b, halt %b",
               what, measured, clear_taken, clear_hit, halt);
      check(clear_cycle >= 0 && clear_taken, $sformatf("%s: CLEAR_HALT not taken", what));
      check(measured == offset, $sformatf("%s: clear %0d cycles from the error", what, measured));
      check(clear_hit == (measured == 0), $sformatf("%s: same-cycle flag %b", what, clear_hit));
      check(pass_delay == delay, $sformatf("%s: error after %0d cycles, expected %0d", what,
                                           pass_delay, delay));
      if (measured <= 0)
        check(halt == 4'b0011, $sformatf(
              "%s: halt %b, expected the ring halted again with cause 1", what, halt));
      else
        check(halt == 4'b0000, $sformatf(
              "%s: halt %b, expected the halt cleared after the error", what, halt));
    end
    $display("tb_stream_dma: %0d of 7 passes took CLEAR_HALT in the cycle of the error", hits);
    check(hits > 0, "no pass took CLEAR_HALT in the cycle of the context error");

    // Clear the halt, and serve the stream once its context reads again
    set_load(1, ep, 0, id);
    err_lo = -1;
    err_hi = -1;
    busy_pct = 30;
    command(1, ep, 5'b00010, 0);
    repeat (10) @(posedge clk);
    check(halt_reg(1, ep) == 0, $sformatf("halt %b not cleared", halt_reg(1, ep)));
    unload_count[1][ep] = 0;
    end_count[1][ep] = 0;
    serve_out(ep, id, 300, "OUT stream after the context errors");
  endtask

  // Two IN endpoints at once with up to twelve descriptors per transfer, many of them
  // short, and slots for sixteen packets, so that rings reach their limit of waiting
  // descriptors inside packets and hand the channel to each other
  task automatic run_in_limit_random(input int transfers);
    int eps[2] = '{1, 2};
    int running = 2;
    in_slots = 16;
    foreach (eps[k]) begin
      setup_endpoint(0, eps[k]);
      for (int id = 1; id <= 32; id++) setup_stream(0, eps[k], id, 4, $urandom % 65536);
    end
    @(posedge clk);
    fork
      // The host stops acknowledging an endpoint now and then, for up to 3,000 cycles
      while (running > 0) begin
        int e = eps[$urandom % 2];
        acks_left[e] = 0;
        repeat (200 + $urandom % 2800) @(posedge clk);
        acks_left[e] = -1;
        repeat (200 + $urandom % 1000) @(posedge clk);
      end
      for (int t = 0; t < transfers; t++) begin
        int id = 1 + $urandom % 32;
        int descs = 1 + $urandom % 12;
        string what = $sformatf("IN 1 transfer %0d on stream %0d, %0d descriptors", t, id, descs);
        for (int d = 0; d < descs; d++)
          post(0, 1, id, (d == descs - 1) ? $urandom % 600 :
               MAX_PACKET / 8 + (chance(70) ? $urandom % 100 : $urandom % 1500), d == descs - 1);
        publish(0, 1, id);
        serve_in(1, id, what);
        if (t == transfers - 1) running--;
      end
      for (int t = 0; t < transfers; t++) begin
        int id = 1 + $urandom % 32;
        int descs = 1 + $urandom % 12;
        string what = $sformatf("IN 2 transfer %0d on stream %0d, %0d descriptors", t, id, descs);
        for (int d = 0; d < descs; d++)
          post(0, 2, id, (d == descs - 1) ? $urandom % 600 :
               MAX_PACKET / 8 + (chance(70) ? $urandom % 100 : $urandom % 1500), d == descs - 1);
        publish(0, 2, id);
        serve_in(2, id, what);
        if (t == transfers - 1) running--;
      end
    join
    $display("tb_stream_dma: %0d IN transfers on each of two endpoints, %0d cycles at the limit, %0d packets set aside at it",
             transfers, limit_cycles, limit_parks);
    check(limit_cycles > 0 && limit_parks > 0, "no ring reached its limit inside a packet");
  endtask

  // Random transfers with long descriptors on two IN stream endpoints of four slots each,
  // whose host stops now and then, so that started descriptors, those with EOT included, are
  // handed back from one endpoint to the other
  task automatic run_in_hand_back_random(input int transfers);
    int eps[2] = '{1, 2};
    int running = 2;
    in_slots = 4;
    foreach (eps[k]) begin
      setup_endpoint(0, eps[k]);
      for (int id = 1; id <= 32; id++) setup_stream(0, eps[k], id, 4, $urandom % 65536);
    end
    @(posedge clk);
    fork
      // The host stops acknowledging an endpoint now and then, for up to 3,000 cycles
      while (running > 0) begin
        int e = eps[$urandom % 2];
        acks_left[e] = 0;
        repeat (200 + $urandom % 2800) @(posedge clk);
        acks_left[e] = -1;
        repeat (200 + $urandom % 1000) @(posedge clk);
      end
      foreach (eps[k]) begin
        automatic int ep = eps[k];
        fork
          for (int t = 0; t < transfers; t++) begin
            int id = 1 + $urandom % 32;
            int descs = 1 + $urandom % 4;
            string what = $sformatf("IN %0d transfer %0d on stream %0d, %0d descriptors", ep, t,
                                    id, descs);
            for (int d = 0; d < descs; d++)
              post(0, ep, id, (d == descs - 1 && chance(30)) ? MAX_PACKET * (1 + $urandom % 8) :
                   MAX_PACKET / 8 + $urandom % 5000, d == descs - 1);
            publish(0, ep, id);
            serve_in(ep, id, what);
            if (t == transfers - 1) running--;
          end
        join_none
      end
      while (running != 0) @(posedge clk);
    join
    $display("tb_stream_dma: %0d IN transfers on each of two endpoints, %0d hand-backs",
             transfers, hand_backs.sum());
    check(hand_backs[1] > 0 && hand_backs[2] > 0, "an endpoint never handed a descriptor back");
  endtask

  // Random transfers on several streams of an IN and an OUT endpoint at once,
  // so that context reads and write-backs of the two meet on the shared ports
  task automatic run_random(input int transfers);
    int exact_transfers = 0;
    int cut_transfers = 0;
    int in_ep = 2;
    int out_ep = 3;
    setup_endpoint(0, in_ep);
    setup_endpoint(1, out_ep);
    for (int id = 1; id <= 32; id++) begin
      setup_stream(0, in_ep, id, 4, $urandom % 65536);
      setup_stream(1, out_ep, id, 4, $urandom % 65536);
    end
    @(posedge clk);
    fork
      for (int t = 0; t < transfers; t++) begin
        int id = 1 + $urandom % 32;
        int descs = 1 + $urandom % 3;
        string what = $sformatf("random IN transfer %0d on stream %0d", t, id);
        // Only a descriptor with EOT may be shorter than an eighth of a packet
        for (int d = 0; d < descs; d++)
          post(0, in_ep, id, (d == descs - 1) ? $urandom % 1500 :
               MAX_PACKET / 8 + $urandom % (1501 - MAX_PACKET / 8), d == descs - 1);
        publish(0, in_ep, id);
        if (chance(30)) doorbell(0, in_ep, id, streams[0][in_ep][id].producer);
        serve_in(in_ep, id, what);
      end
      for (int t = 0; t < transfers; t++) begin
        int id = 1 + $urandom % 32;
        int bytes = $urandom % 2000;
        int capacity = 0;
        string what = $sformatf("random OUT transfer %0d on stream %0d", t, id);
        // Some transfers are whole packets that end at a descriptor with EOT
        if (chance(30)) begin
          int packets = 1 + $urandom % 4;
          int left = packets * MAX_PACKET;
          streams[1][out_ep][id].producer = streams[1][out_ep][id].consumer;
          while (left > 0) begin
            int len = (left <= MAX_PACKET || chance(40)) ? left : 1 + $urandom % (left - 1);
            post(1, out_ep, id, len, len == left);
            left -= len;
          end
          publish(1, out_ep, id);
          serve_out_exact(out_ep, id, packets, {what, " of whole packets"});
          exact_transfers++;
          streams[1][out_ep][id].producer = streams[1][out_ep][id].consumer;
          publish(1, out_ep, id);
          continue;
        end
        // Some loads end inside a descriptor, as after a refusal, which cuts it with code 8
        if (chance(20)) begin
          int packets = 1 + $urandom % 3;
          int first = streams[1][out_ep][id].consumer;
          int lengths[$];
          byte sent[$];
          streams[1][out_ep][id].producer = first;
          post(1, out_ep, id, (packets + 1) * MAX_PACKET + $urandom % 500, 0);
          publish(1, out_ep, id);
          repeat (packets) lengths.push_back(MAX_PACKET);
          pass_out(out_ep, id, lengths, sent, {what, " cut by its unload"});
          check_out_descs(out_ep, id, first, '{8}, '{packets * MAX_PACKET}, sent,
                          {what, " cut by its unload"});
          streams[1][out_ep][id].consumer = (first + 1) & 16'hFFFF;
          check_unload(1, out_ep, id, {what, " cut by its unload"});
          cut_transfers++;
          continue;
        end
        // Queue descriptors until they hold the transfer and its short packet
        for (
            int index = streams[1][out_ep][id].consumer;
            index != streams[1][out_ep][id].producer;
            index = (index + 1) & 16'hFFFF
        )
        capacity += streams[1][out_ep][id].desc[index].len;
        while (capacity <= bytes) begin
          int len = 256 + $urandom % 1800;
          post(1, out_ep, id, len, 0);
          capacity += len;
        end
        publish(1, out_ep, id);
        serve_out(out_ep, id, bytes, what);
      end
    join
    $display("tb_stream_dma: %0d IN and %0d OUT transfers, %0d of them whole packets to EOT",
             transfers, transfers, exact_transfers);
    $display("tb_stream_dma: %0d OUT loads ended inside a descriptor", cut_transfers);
    check(exact_transfers > 0, "no OUT transfer ended at its descriptor with EOT");
    check(cut_transfers > 0, "no OUT load ended inside a descriptor");
  endtask

  // Abort a stream IN ring with a descriptor in progress and none handed back, and request a
  // rewind a given number of cycles later if the DMA allows it. Either the rewind wins and no
  // status is written, or the abort writes the statuses and the rewind is refused. The context
  // must point at the first byte that the host has not acknowledged, or past the aborted
  // statuses, and the next load must send from there.
  task automatic abort_rewind_once(input int ep, input int other, input int id, input int other_id,
                                   input int delay, input int rdelay, input string what);
    int unloads = unload_count[0][ep];
    int first = streams[0][ep][id].consumer;
    int lengths[3] = '{600, 3000, 100};
    bit rewound = 0;
    int consumer;
    int offset;
    int behind;
    logic [31:0] status;
    post(0, ep, id, lengths[0], 0);
    post(0, ep, id, lengths[1], 0);
    post(0, ep, id, lengths[2], 1);
    publish(0, ep, id);
    acks_left[ep] = 1;
    in_packets[ep].delete();
    set_load(0, ep, 1, id);
    wait_filled(ep, in_slots, what);
    post(0, other, other_id, 1500, 1);
    publish(0, other, other_id);
    hand_back_cycle = -1;
    fork
      serve_in(other, other_id, {what, ", endpoint 2"});
      begin
        while (other_load_cycle < 0) @(posedge clk);
        other_load_cycle_seen = other_load_cycle;
        while (cycle < other_load_cycle + delay) @(posedge clk);
        command(0, ep, 5'b00001, id);
        repeat (rdelay) @(posedge clk);
        if (in_rewind_ok[ep]) begin
          rewound = 1;
          str_in_rewind[ep] <= 1;
        end
      end
    join
    check(hand_back_cycle < 0, $sformatf("%s: a descriptor was handed back", what));
    repeat (2) @(posedge clk);
    in_dropped[ep] = 1;
    in_held[ep] = 0;
    in_packets[ep].delete();
    acks_left[ep] = -1;

    // The abort halts the ring in either case
    for (int n = 0; n < 20000 && !halt_reg(0, ep) [0]; n++) @(posedge clk);
    check(halt_reg(0, ep) == 4'b1001, $sformatf("%s: halt %b, expected cause 4", what,
                                                halt_reg(0, ep)));
    set_load(0, ep, 0, id);
    wait_unload(0, ep, unloads, what);
    consumer = get16(context_addr(0, ep, id) + 12);
    offset = context_offset(ep, id);
    behind = (consumer - first) & 16'hFFFF;
    $display("tb_stream_dma: %s: rewind %b, context CONSUMER %0d OFFSET %0d (first %0d)", what,
             rewound, consumer, offset, first);

    // A rewind writes no status and keeps the acknowledged packet as OFFSET, an abort writes
    // the held descriptor and the one in progress as aborted
    if (rewound) begin
      check(behind == 0 && offset == MAX_PACKET, $sformatf(
            "%s: rewound context CONSUMER %0d OFFSET %0d, expected %0d and %0d", what, consumer,
            offset, first, MAX_PACKET));
      for (int k = 0; k < 3; k++) begin
        status = get32(status_addr(ep, id, first + k) + 4);
        check(!status[31], $sformatf("%s: status %0d written as %08x after the rewind", what, k,
                                     status));
      end
    end else begin
      check(behind == 2 && offset == 0, $sformatf(
            "%s: aborted context CONSUMER %0d OFFSET %0d, expected %0d and 0", what, consumer,
            offset, (first + 2) & 16'hFFFF));
      check_status(0, ep, id, first, 3, 0, what);
      check_status(0, ep, id, (first + 1) & 16'hFFFF, 3, (in_slots + 1) * MAX_PACKET - lengths[0],
                   what);
      status = get32(status_addr(ep, id, first + 2) + 4);
      check(!status[31], $sformatf("%s: queued descriptor status %08x written", what, status));
    end

    // Clear the halt and take the rest of the transfer from the context
    command(0, ep, 5'b00010, 0);
    repeat (10) @(posedge clk);
    check(halt_reg(0, ep) == 0, $sformatf("%s: halt not cleared", what));
    if (behind <= 2 && offset < lengths[behind]) begin
      streams[0][ep][id].consumer = consumer;
      resume_in(ep, id, offset, 3 - behind, {what, ", resumed"});
    end
  endtask

  task automatic run_in_abort_rewind();
    int ep = 1;
    int other = 2;
    longint reach;
    in_slots = 4;
    setup_endpoint(0, ep);
    setup_endpoint(0, other);
    for (int id = 1; id <= 32; id++) setup_stream(0, ep, id, 3, $urandom % 65536);
    for (int id = 1; id <= 32; id++) setup_stream(0, other, id, 3, $urandom % 65536);
    @(posedge clk);
    busy_pct = 0;
    fixed_align = 0;
    abort_handed(ep, other, 1, 1, "IN stream 1 aborted after a measured hand-back", 3000);
    reach = hand_back_cycle - measured_load_cycle;
    check(hand_back_cycle >= 0, "IN stream 1: no hand-back before the late abort");
    $display("tb_stream_dma: hand-back %0d cycles after the load of endpoint 2", reach);

    // Abort two cycles before the hand-back would come, then sweep the rewind
    for (int rdelay = 0; rdelay <= 20 && reach > 0; rdelay++) begin
      $display("tb_stream_dma: rewind %0d cycles after the abort", rdelay);
      abort_rewind_once(ep, other, 2 + rdelay, 2 + rdelay, int'(reach) - 4, rdelay, $sformatf(
                        "IN stream %0d, rewind %0d cycles after the abort", 2 + rdelay, rdelay));
    end
  endtask

  // Request the rewind of a stream IN ring with two held completions, then abort the stream a
  // few cycles later, before the rewind forgets them. Either the rewind or the abort must win
  // whole: the halt shows, the stream unloads, CONSUMER stands past the written statuses only,
  // and the rest of the transfer resumes from the context after CMD.CLEAR_HALT.
  task automatic rewind_abort_once(input int ep, input int id, input int delay,
                                   input string what);
    int unloads = unload_count[0][ep];
    int first = streams[0][ep][id].consumer;
    int lengths[3] = '{300, 300, 3000};
    int written = 0;
    int consumer;
    int offset;
    int behind;
    logic [31:0] status;
    post(0, ep, id, lengths[0], 0);
    post(0, ep, id, lengths[1], 0);
    post(0, ep, id, lengths[2], 1);
    publish(0, ep, id);
    in_packets[ep].delete();
    acks_left[ep] = 0;
    set_load(0, ep, 1, id);
    for (int n = 0; n < 20000 && in_held[ep] < in_slots; n++) @(posedge clk);
    repeat (300) @(posedge clk);
    check(in_rewind_ok[ep], $sformatf("%s: rewind not allowed with nothing acknowledged", what));

    // Refuse, and abort the stream a few cycles later
    @(posedge clk);
    str_in_rewind[ep] <= 1;
    repeat (delay) @(posedge clk);
    command(0, ep, 5'b00001, id);
    in_dropped[ep] = 1;
    in_held[ep] = 0;
    in_packets[ep].delete();
    acks_left[ep] = -1;

    // The abort halts the ring, whose halt must show by itself
    for (int n = 0; n < 20000 && !halt_reg(0, ep) [0]; n++) @(posedge clk);
    $display("tb_stream_dma: %s: halt %b, CONSUMER register %0d (first %0d)", what,
             halt_reg(0, ep), consumer_reg(0, ep), first);
    check(halt_reg(0, ep) == 4'b1001, $sformatf("%s: halt %b, expected cause 4", what,
                                                halt_reg(0, ep)));
    set_load(0, ep, 0, id);
    wait_unload(0, ep, unloads, what);
    consumer = get16(context_addr(0, ep, id) + 12);
    offset = context_offset(ep, id);
    behind = (consumer - first) & 16'hFFFF;
    for (int k = 0; k < 3; k++) begin
      status = get32(status_addr(ep, id, first + k) + 4);
      if (status[31]) written++;
      if (status[31]) check(written == k + 1, $sformatf(
          "%s: status %0d written as %08x after an unwritten one", what, k, status));
    end
    $display("tb_stream_dma: %s: context CONSUMER %0d OFFSET %0d, %0d statuses written", what,
             consumer, offset, written);
    check(behind == written, $sformatf(
          "%s: context CONSUMER %0d with %0d statuses written from %0d", what, consumer,
          written, first));
    check(consumer_reg(0, ep) == consumer, $sformatf(
          "%s: CONSUMER register %0d, context CONSUMER %0d", what, consumer_reg(0, ep),
          consumer));
    check(behind > 2 || offset < lengths[behind], $sformatf(
          "%s: context OFFSET %0d past descriptor %0d", what, offset, behind));

    // Clear the halt and take the rest of the transfer from the context
    command(0, ep, 5'b00010, 0);
    repeat (10) @(posedge clk);
    check(halt_reg(0, ep) == 0, $sformatf("%s: halt %b after CLEAR_HALT", what,
                                          halt_reg(0, ep)));
    if (behind <= 2 && offset < lengths[behind]) begin
      streams[0][ep][id].consumer = consumer;
      resume_in(ep, id, offset, 3 - behind, {what, ", resumed"});
    end
  endtask

  task automatic run_in_rewind_abort();
    int ep = 1;
    int only = -1;
    if (!$value$plusargs("ABORT_DELAY=%d", only)) only = -1;
    in_slots = 4;
    setup_endpoint(0, ep);
    for (int id = 1; id <= 32; id++) setup_stream(0, ep, id, 3, $urandom % 65536);
    @(posedge clk);
    busy_pct = 0;
    fixed_align = 0;
    for (int delay = 0; delay <= 12; delay++)
      if (only < 0 || delay == only) rewind_abort_once(ep, 1 + delay, delay, $sformatf(
                        "IN stream %0d aborted %0d cycles after its rewind", 1 + delay, delay));
  endtask

  // Abort a stream ring that holds a completion and has a descriptor handed back, and write
  // CLEAR_HALT a few cycles later, before the halt shows
  task automatic run_in_hand_back_clear_early();
    int ep = 1;
    int other = 2;
    int id = 3;
    int gap;
    int first;
    logic [31:0] status[3];
    if (!$value$plusargs("GAP=%d", gap)) gap = 0;
    in_slots = 4;
    setup_endpoint(0, ep);
    setup_endpoint(0, other);
    for (int i = 1; i <= 32; i++) setup_stream(0, ep, i, 3, $urandom % 65536);
    for (int i = 1; i <= 32; i++) setup_stream(0, other, i, 3, $urandom % 65536);
    @(posedge clk);
    $display("tb_stream_dma: abort with a descriptor handed back, CLEAR_HALT %0d cycles later", gap);
    first = streams[0][ep][id].consumer;
    post(0, ep, id, 600, 0);
    post(0, ep, id, 3000, 0);
    post(0, ep, id, 100, 1);
    publish(0, ep, id);
    acks_left[ep] = 0;
    in_packets[ep].delete();
    set_load(0, ep, 1, id);
    wait_filled(ep, in_slots, "early clear");
    serve_other(ep, other, 6, "early clear, endpoint 2");
    command(0, ep, 5'b00001, id);
    repeat (gap) @(posedge clk);
    command(0, ep, 5'b00010, 0);
    repeat (2) @(posedge clk);
    in_dropped[ep] = 1;
    in_held[ep] = 0;
    in_packets[ep].delete();
    acks_left[ep] = -1;
    repeat (20000) @(posedge clk);
    for (int n = 0; n < 3; n++) status[n] = get32(status_addr(ep, id, first + n) + 4);
    $display("tb_stream_dma: early clear: HALT %b CONSUMER %0d (first %0d) status %08x %08x %08x",
             halt_reg(0, ep), consumer_reg(0, ep), first, status[0], status[1], status[2]);
    check(halt_reg(0, ep) == 4'b1001, $sformatf(
          "early clear: HALT %b, expected the abort shown and the early CLEAR_HALT ignored",
          halt_reg(0, ep)));
    check(status[1] == (32'h83000000 | (4 * MAX_PACKET - 600)), $sformatf(
          "early clear: handed-back descriptor status %08x, expected aborted with %0d bytes",
          status[1], 4 * MAX_PACKET - 600));
    check(!status[2][31], $sformatf("early clear: queued descriptor status %08x written",
                                    status[2]));
    check(consumer_reg(0, ep) == ((first + 2) & 16'hFFFF), $sformatf(
          "early clear: CONSUMER %0d, expected %0d", consumer_reg(0, ep), first + 2));
  endtask

  // Abort a stream ring near the hand-back of its descriptor and ask for a rewind a few cycles
  // later. The abort ends the rewind permission until the next load, so the handed-back
  // descriptor gets its aborted status, and the halt shows and clears.
  task automatic run_in_hand_back_abort_rewind();
    int ep = 1;
    int other = 2;
    int id = 3;
    int want;
    int rewind_delay;
    int first;
    int unloads;
    longint reach;
    bit rewind_ok;
    logic [31:0] status;
    if (!$value$plusargs("WANT=%d", want)) want = 0;
    if (!$value$plusargs("RDELAY=%d", rewind_delay)) rewind_delay = 0;
    in_slots = 4;
    busy_pct = 0;
    fixed_align = 0;
    setup_endpoint(0, ep);
    setup_endpoint(0, other);
    for (int i = 1; i <= 32; i++) setup_stream(0, ep, i, 3, $urandom % 65536);
    for (int i = 1; i <= 32; i++) setup_stream(0, other, i, 3, $urandom % 65536);
    @(posedge clk);
    abort_handed(ep, other, 14, 14, "measure", 3000);
    reach = hand_back_cycle - measured_load_cycle;
    $display("tb_stream_dma: hand-back %0d cycles after the load; abort %0d cycles from it, rewind %0d later",
             reach, want, rewind_delay);

    first = streams[0][ep][id].consumer;
    unloads = unload_count[0][ep];
    post(0, ep, id, 600, 0);
    post(0, ep, id, 3000, 0);
    post(0, ep, id, 100, 1);
    publish(0, ep, id);
    acks_left[ep] = 1;
    in_packets[ep].delete();
    set_load(0, ep, 1, id);
    wait_filled(ep, in_slots, "abort and rewind");
    post(0, other, 20, 1500, 1);
    publish(0, other, 20);
    hand_back_cycle = -1;
    fork
      serve_in(other, 20, "abort and rewind, endpoint 2");
      begin
        while (other_load_cycle < 0) @(posedge clk);
        other_load_cycle_seen = other_load_cycle;
        while (cycle < other_load_cycle + reach + want - 2) @(posedge clk);
        command(0, ep, 5'b00001, id);
        repeat (rewind_delay) @(posedge clk);
        rewind_ok = in_rewind_ok[ep];
        if (rewind_ok) str_in_rewind[ep] <= 1;
      end
    join
    repeat (2) @(posedge clk);
    in_dropped[ep] = 1;
    in_held[ep] = 0;
    in_packets[ep].delete();
    acks_left[ep] = -1;
    repeat (3000) @(posedge clk);
    status = get32(status_addr(ep, id, first + 1) + 4);
    $display("tb_stream_dma: abort and rewind: abort %0d, hand-back %0d cycles after the load; rewind %b; HALT %b; handed-back status %08x",
             ep1_abort_cycle - other_load_cycle_seen,
             hand_back_cycle < 0 ? -1 : hand_back_cycle - other_load_cycle_seen, rewind_ok,
             halt_reg(0, ep), status);
    check(!rewind_ok, "abort and rewind: rewind allowed after the abort");
    check(halt_reg(0, ep) == 4'b1001, $sformatf("abort and rewind: HALT %b, expected the abort shown",
                                                halt_reg(0, ep)));
    check(status[31] && status[27:24] == 4'd3, $sformatf(
          "abort and rewind: handed-back descriptor status %08x, expected aborted", status));
    @(posedge clk);
    str_in_load[ep] <= 0;
    wait_unload(0, ep, unloads, "abort and rewind");
    str_in_rewind[ep] <= 0;
    streams[0][ep][id].consumer = get16(context_addr(0, ep, id) + 12);
    check(streams[0][ep][id].consumer == ((first + 2) & 16'hFFFF), $sformatf(
          "abort and rewind: context CONSUMER %0d, expected past the handed-back descriptor %0d",
          streams[0][ep][id].consumer, first + 2));
    command(0, ep, 5'b00010, 0);
    repeat (20) @(posedge clk);
    check(halt_reg(0, ep) == 0, $sformatf("abort and rewind: HALT %b after CLEAR_HALT",
                                          halt_reg(0, ep)));
  endtask

  // Abort a stream loaded with OFFSET before any descriptor is taken, and write CLEAR_HALT with
  // the stream still loaded. The first descriptor taken starts OFFSET bytes in.
  task automatic run_in_skip_abort_loaded();
    int ep = 1;
    int id = 1;
    int first;
    int got = 0;
    int unloads;
    packet_t expect_q[$];
    in_slots = 4;
    setup_endpoint(0, ep);
    for (int i = 1; i <= 32; i++) setup_stream(0, ep, i, 3, $urandom % 65536);
    put16(context_addr(0, ep, id) + 14, MAX_PACKET);
    @(posedge clk);
    $display("tb_stream_dma: load with OFFSET %0d and no fill slot, abort, CLEAR_HALT while loaded",
             MAX_PACKET);
    first = streams[0][ep][id].consumer;
    post(0, ep, id, 600, 0);
    post(0, ep, id, 1500, 1);
    publish(0, ep, id);
    expected_from(ep, id, MAX_PACKET, expect_q);
    in_held[ep] = in_slots;
    acks_left[ep] = 0;
    in_packets[ep].delete();
    unloads = unload_count[0][ep];
    set_load(0, ep, 1, id);
    repeat (600) @(posedge clk);
    command(0, ep, 5'b00001, id);
    for (int n = 0; n < 20000 && !halt_reg(0, ep) [0]; n++) @(posedge clk);
    check(halt_reg(0, ep) == 4'b1001, $sformatf("loaded abort: HALT %b, expected the abort shown",
                                                halt_reg(0, ep)));
    in_held[ep] = 0;
    acks_left[ep] = -1;
    command(0, ep, 5'b00010, 0);
    for (int n = 0; n < 200000 && got < expect_q.size(); n++) begin
      @(posedge clk);
      while (in_packets[ep].size() > 0 && got < expect_q.size()) begin
        packet_t p = in_packets[ep].pop_front();
        $display("tb_stream_dma: loaded abort: packet %0d has %0d bytes eot %b, expected %0d bytes",
                 got, p.data.size(), p.eot, expect_q[got].data.size());
        check(p.data == expect_q[got].data && p.eot == expect_q[got].eot, $sformatf(
              "loaded abort: packet %0d differs from the transfer after OFFSET", got));
        got++;
      end
    end
    repeat (2000) @(posedge clk);
    check(got == expect_q.size(), $sformatf("loaded abort: %0d packets of %0d sent", got,
                                            expect_q.size()));
    check(in_packets[ep].size() == 0, "loaded abort: packets after the end of the transfer");
    check_status(0, ep, id, first, 1, 600, "loaded abort first");
    check_status(0, ep, id, (first + 1) & 16'hFFFF, 1, 1500, "loaded abort second");
    set_load(0, ep, 0, id);
    wait_unload(0, ep, unloads, "loaded abort");
    check(context_offset(ep, id) == 0, $sformatf(
          "loaded abort: context OFFSET %0d after a whole transfer", context_offset(ep, id)));
  endtask

  // A data read error behind held completions writes them as aborted and halts the ring. A
  // refusal may not rewind the ring over them afterwards, and the next stream of the endpoint
  // starts with no held completion left from this one.
  task automatic run_in_error_rewind();
    int ep = 1;
    int id = 3;
    int next_id = 4;
    int unloads;
    int first;
    int next_first;
    bit rewound = 0;
    int refuse;
    logic [31:0] status;
    if (!$value$plusargs("REFUSE=%d", refuse)) refuse = 1;
    in_slots = 4;
    setup_endpoint(0, ep);
    for (int stream = 1; stream <= 32; stream++) setup_stream(0, ep, stream, 3, $urandom % 65536);
    @(posedge clk);

    // Hold two completions in one packet and a half, then fail the read of the third's data
    $display("tb_stream_dma: IN stream %0d, read error behind two held completions", id);
    first = streams[0][ep][id].consumer;
    post(0, ep, id, 700, 0);
    post(0, ep, id, 300, 0);
    post(0, ep, id, 1000, 1);
    publish(0, ep, id);
    err_lo = streams[0][ep][id].desc[(first+2)&16'hFFFF].addr;
    err_hi = err_lo + 1000;
    acks_left[ep] = 1;
    in_packets[ep].delete();
    unloads = unload_count[0][ep];
    set_load(0, ep, 1, id);
    for (int n = 0; n < 20000 && !halt_reg(0, ep) [0]; n++) @(posedge clk);
    check(halt_reg(0, ep) == 4'b0011, $sformatf("read error: halt %b, expected cause 1",
                                                halt_reg(0, ep)));
    for (int n = 0; n < 20000 && acks_left[ep] != 0; n++) @(posedge clk);
    repeat (20) @(posedge clk);
    err_lo = -1;
    err_hi = -1;
    check_status(0, ep, id, first, 3, 0, "read error, first held");
    check_status(0, ep, id, (first + 1) & 16'hFFFF, 3, 0, "read error, second held");
    status = get32(status_addr(ep, id, first + 2) + 4);
    check(status[31] && status[27:24] == 4'd5, $sformatf(
          "read error: failed descriptor status %08x, expected code 5", status));
    check(consumer_reg(0, ep) == ((first + 3) & 16'hFFFF), $sformatf(
          "read error: CONSUMER %0d, expected %0d", consumer_reg(0, ep), (first + 3) & 16'hFFFF));

    // The host refuses the stream, or the transfer ends without a refusal. The protocol layer
    // rewinds a refused stream only where the DMA allows.
    $display("tb_stream_dma: %s after the read error, rewind allowed %b",
             refuse ? "refusal" : "unload", in_rewind_ok[ep]);
    check(!in_rewind_ok[ep], "read error: rewind allowed over completions written as aborted");
    if (refuse && in_rewind_ok[ep]) begin
      rewound = 1;
      str_in_rewind[ep] <= 1;
    end
    repeat (2) @(posedge clk);
    in_dropped[ep] = rewound;
    in_held[ep] = 0;
    in_packets[ep].delete();
    acks_left[ep] = -1;
    @(posedge clk);
    str_in_load[ep] <= 0;
    wait_unload(0, ep, unloads, "read error unload");
    in_dropped[ep] = 0;
    check(get16(context_addr(0, ep, id) + 12) == ((first + 3) & 16'hFFFF), $sformatf(
          "read error unload: context CONSUMER %0d, expected %0d",
          get16(context_addr(0, ep, id) + 12), (first + 3) & 16'hFFFF));
    check(consumer_reg(0, ep) == ((first + 3) & 16'hFFFF), $sformatf(
          "read error unload: CONSUMER %0d, expected %0d", consumer_reg(0, ep),
          (first + 3) & 16'hFFFF));
    check(halt_reg(0, ep) == 4'b0011, $sformatf("read error unload: halt %b, expected cause 1",
                                                halt_reg(0, ep)));
    check(u_dma.u_desc.held_count_all[4*ep+:4] == 0, $sformatf(
          "read error unload: %0d completions still counted as held",
          u_dma.u_desc.held_count_all[4*ep+:4]));

    // Clear the halt and serve another stream of the endpoint, whose statuses carry its own lengths
    command(0, ep, 5'b00010, 0);
    repeat (10) @(posedge clk);
    check(halt_reg(0, ep) == 0, $sformatf("read error: halt %b not cleared", halt_reg(0, ep)));
    $display("tb_stream_dma: IN stream %0d after the read error", next_id);
    next_first = streams[0][ep][next_id].consumer;
    post(0, ep, next_id, 1500, 1);
    publish(0, ep, next_id);
    serve_in(ep, next_id, "IN stream after the read error");
    check_status(0, ep, next_id, next_first, 1, 1500, "IN stream after the read error");
  endtask

  // A data read error, then CMD.CLEAR_HALT and a new descriptor while the stream stays loaded.
  // The error comes behind two held completions, the host acknowledging their whole packets
  // before the resume or only after it (LATE=1), or inside a lone descriptor whose partly
  // filled packet holds some of its bytes (PARTIAL=1), before a new descriptor whose last
  // packet is one byte short. The new descriptor's status waits for the host to acknowledge its
  // own packets, and is written once it has, and the stream still unloads.
  task automatic run_in_error_resume();
    int ep = 1;
    int id = 5;
    int first;
    int failed;
    int unloads;
    int late;
    int partial;
    int whole;
    int next_len;
    int sizes[$];
    logic [31:0] status;
    if (!$value$plusargs("LATE=%d", late)) late = 0;
    if (!$value$plusargs("PARTIAL=%d", partial)) partial = 0;
    in_slots = 4;
    setup_endpoint(0, ep);
    for (int stream = 1; stream <= 32; stream++) setup_stream(0, ep, stream, 3, $urandom % 65536);
    @(posedge clk);

    // Fail a descriptor without EOT, so that the ring takes more descriptors of the transfer
    first = streams[0][ep][id].consumer;
    if (partial) begin
      $display("tb_stream_dma: IN stream %0d, read error inside a descriptor, resumed loaded", id);
      failed = first;
      whole = 1;
      fixed_align = 5;
      post(0, ep, id, 1000, 0);
      err_lo = streams[0][ep][id].desc[failed].addr + 600;
      next_len = 2 * MAX_PACKET - 1;
    end else begin
      $display("tb_stream_dma: IN stream %0d, read error behind held completions, resumed loaded%s",
               id, late ? ", acknowledged late" : "");
      failed = (first + 2) & 16'hFFFF;
      whole = 2;
      post(0, ep, id, 2 * MAX_PACKET + 76, 0);
      post(0, ep, id, 300, 0);
      post(0, ep, id, 1000, 0);
      err_lo = streams[0][ep][id].desc[failed].addr;
      next_len = MAX_PACKET + 88;
    end
    publish(0, ep, id);
    err_hi = streams[0][ep][id].desc[failed].addr + 1000;
    acks_left[ep] = late ? 0 : -1;
    in_packets[ep].delete();
    unloads = unload_count[0][ep];
    set_load(0, ep, 1, id);
    for (int n = 0; n < 20000 && !halt_reg(0, ep) [0]; n++) @(posedge clk);
    check(halt_reg(0, ep) == 4'b0011, $sformatf("resumed error: halt %b, expected cause 1",
                                                halt_reg(0, ep)));
    for (int n = 0; n < 20000 && in_packets[ep].size() < whole; n++) @(posedge clk);
    for (int n = 0; n < 20000 && !late && in_held[ep] != 0; n++) @(posedge clk);
    repeat (40) @(posedge clk);
    err_lo = -1;
    err_hi = -1;
    check(in_packets[ep].size() == whole, $sformatf(
          "resumed error: %0d whole packets before the halt, expected %0d", in_packets[ep].size(),
          whole));
    if (!partial) begin
      check_status(0, ep, id, first, 3, 0, "resumed error, first held");
      check_status(0, ep, id, (first + 1) & 16'hFFFF, 3, 0, "resumed error, second held");
    end
    status = get32(status_addr(ep, id, failed) + 4);
    check(status[31] && status[27:24] == 4'd5, $sformatf(
          "resumed error: failed descriptor status %08x, expected code 5", status));
    $display("tb_stream_dma: failed descriptor status %08x, acknowledged count %0d", status,
             $signed(u_dma.u_desc.u_restart.restart_q[ep]));

    // Clear the halt with the stream still loaded and queue a descriptor, whose packets the
    // host does not take yet
    acks_left[ep] = 0;
    command(0, ep, 5'b00010, 0);
    repeat (10) @(posedge clk);
    check(halt_reg(0, ep) == 0, $sformatf("resumed error: halt %b not cleared", halt_reg(0, ep)));
    post(0, ep, id, next_len, 1);
    doorbell(0, ep, id, streams[0][ep][id].producer);
    for (int n = 0; n < 20000 && in_packets[ep].size() < whole + 2; n++) @(posedge clk);
    repeat (600) @(posedge clk);
    check(in_packets[ep].size() == whole + 2, $sformatf(
          "resumed error: %0d packets in all, expected %0d", in_packets[ep].size(), whole + 2));
    for (int n = 0; n < whole; n++) void'(in_packets[ep].pop_front());

    // Let the host take the packets from before the halt that it has not taken yet
    if (late) begin
      acks_left[ep] = whole;
      for (int n = 0; n < 20000 && acks_left[ep] != 0; n++) @(posedge clk);
      repeat (300) @(posedge clk);
    end
    status = get32(status_addr(ep, id, failed + 1) + 4);
    $display("tb_stream_dma: new descriptor status %08x with none of its packets acknowledged",
             status);
    check(!status[31], $sformatf(
          "resumed error: new descriptor status %08x written before the host acknowledged it",
          status));

    // Let the host take the new packets, then unload
    acks_left[ep] = -1;
    for (int n = 0; n < 20000 && in_held[ep] != 0; n++) @(posedge clk);
    repeat (200) @(posedge clk);
    foreach (in_packets[ep][n]) sizes.push_back(in_packets[ep][n].data.size());
    check(sizes.size() == 2 && sizes[0] == MAX_PACKET && sizes[1] == next_len - MAX_PACKET &&
          in_packets[ep][1].eot, $sformatf("resumed error: packets %p of the new descriptor",
          sizes));
    check_status(0, ep, id, failed + 1, 1, next_len, "resumed error, new descriptor");
    set_load(0, ep, 0, id);
    wait_unload(0, ep, unloads, "resumed error unload");
    check(get16(context_addr(0, ep, id) + 12) == ((failed + 2) & 16'hFFFF), $sformatf(
          "resumed error unload: context CONSUMER %0d, expected %0d",
          get16(context_addr(0, ep, id) + 12), (failed + 2) & 16'hFFFF));
  endtask

  // Fail the fetch of a handed-back stream descriptor while an unacknowledged completion is
  // held before it. The halt must complete both as a halt of a descriptor in progress does: the
  // held one aborted with length 0, then the handed-back one aborted with the bytes it placed,
  // with the rewind refused. A refusal in the meantime must not drop the aborted status.
  task automatic run_in_hand_back_halt_held();
    int ep = 1;
    int other = 2;
    int id = 3;
    int unloads;
    int first;
    int moved;
    bit rewind_ok;
    logic [31:0] status;
    in_slots = 4;
    setup_endpoint(0, ep);
    setup_endpoint(0, other);
    for (int s = 1; s <= 32; s++) setup_stream(0, ep, s, 3, $urandom % 65536);
    for (int s = 1; s <= 32; s++) setup_stream(0, other, s, 3, $urandom % 65536);
    @(posedge clk);

    $display("tb_stream_dma: IN stream 3 holds a completion and hands the next descriptor back");
    first = streams[0][ep][id].consumer;
    post(0, ep, id, 700, 0);
    post(0, ep, id, 3000, 0);
    post(0, ep, id, 100, 1);
    publish(0, ep, id);
    moved = in_slots * MAX_PACKET - 700;
    acks_left[ep] = 0;
    in_packets[ep].delete();
    unloads = unload_count[0][ep];
    set_load(0, ep, 1, id);
    wait_filled(ep, in_slots, "IN stream 3 before the hand-back");
    serve_other(ep, other, 6, "IN endpoint 2 while stream 3 waits");

    // One acknowledgement frees a slot but not the held completion, and the fetch again fails
    $display("tb_stream_dma: the fetch of the handed-back descriptor fails");
    err_lo = status_addr(ep, id, first + 1) - 8;
    err_hi = err_lo + 8;
    acks_left[ep] = 1;
    for (int n = 0; n < 20000 && !u_dma.u_desc.halted_q[ep]; n++) @(posedge clk);
    check(u_dma.u_desc.halted_q[ep], "no halt from the failed fetch");
    for (int n = 0; n < 20000 && !halt_reg(0, ep) [0]; n++) @(posedge clk);
    rewind_ok = in_rewind_ok[ep];
    $display("tb_stream_dma: halt %b, rewind allowed %b, held %0d, statuses %08x %08x",
             halt_reg(0, ep), rewind_ok, u_dma.u_desc.held_count_all[4*ep+:4],
             get32(status_addr(ep, id, first) + 4), get32(status_addr(ep, id, first + 1) + 4));
    check(halt_reg(0, ep) == 4'b0011, $sformatf("halt %b, expected cause 1", halt_reg(0, ep)));
    check_status(0, ep, id, first, 3, 0, "held descriptor after the halt");
    check_status(0, ep, id, (first + 1) & 16'hFFFF, 3, moved, "handed-back descriptor");
    check(!rewind_ok, "rewind allowed over a halted handed-back descriptor");
    err_lo = -1;
    err_hi = -1;

    // The host refuses the stream where the DMA allows it, as the protocol layer does
    if (rewind_ok) begin
      $display("tb_stream_dma: IN stream 3 refused and rewound");
      str_in_rewind[ep] <= 1;
    end
    repeat (2) @(posedge clk);
    in_dropped[ep] = rewind_ok;
    in_held[ep] = 0;
    in_packets[ep].delete();
    acks_left[ep] = -1;
    @(posedge clk);
    str_in_load[ep] <= 0;
    wait_unload(0, ep, unloads, "IN stream 3 after the halt");
    str_in_rewind[ep] <= 0;
    in_dropped[ep] = 0;
    for (int n = 0; n < 20000 && !halt_reg(0, ep) [0]; n++) @(posedge clk);
    status = get32(status_addr(ep, id, first + 1) + 4);
    $display("tb_stream_dma: after the unload halt %b, CONSUMER %0d (first %0d), context %0d %0d",
             halt_reg(0, ep), consumer_reg(0, ep), first, get16(context_addr(0, ep, id) + 12),
             context_offset(ep, id));
    $display("tb_stream_dma: statuses %08x %08x", get32(status_addr(ep, id, first) + 4), status);
    check(status[31] && status[27:24] == 4'd3 && status[23:0] == moved, $sformatf(
          "handed-back descriptor of a halted ring: status %08x after the unload, %s %0d",
          status, "expected code 3 length", moved));
  endtask

  // Fail the fetch of the descriptor after a held completion whose bytes all lie in the packet
  // kept for the ring. The halt drops that packet, so the host can never acknowledge them. The
  // halt must still show, with the held completion aborted as beside a handed-back descriptor.
  task automatic run_in_fetch_halt_kept();
    int ep = 1;
    int id = 3;
    int first;
    logic [31:0] status;
    in_slots = 4;
    setup_endpoint(0, ep);
    for (int s = 1; s <= 32; s++) setup_stream(0, ep, s, 3, $urandom % 65536);
    @(posedge clk);

    $display("tb_stream_dma: IN stream %0d holds a short completion in its kept packet", id);
    first = streams[0][ep][id].consumer;
    post(0, ep, id, 300, 0);
    publish(0, ep, id);
    acks_left[ep] = -1;
    in_packets[ep].delete();
    set_load(0, ep, 1, id);
    for (int n = 0; n < 20000 && u_dma.u_desc.held_count_all[4*ep+:4] == 0; n++) @(posedge clk);
    repeat (200) @(posedge clk);
    check(u_dma.u_desc.held_count_all[4*ep+:4] == 1, $sformatf(
          "kept packet: %0d completions held, expected 1", u_dma.u_desc.held_count_all[4*ep+:4]));
    check(in_packets[ep].size() == 0, $sformatf(
          "kept packet: %0d packets committed, expected none", in_packets[ep].size()));

    $display("tb_stream_dma: the fetch of the next descriptor fails");
    err_lo = status_addr(ep, id, first + 1) - 8;
    err_hi = err_lo + 16;
    post(0, ep, id, 200, 1);
    publish(0, ep, id);
    doorbell(0, ep, id, streams[0][ep][id].producer);
    for (int n = 0; n < 20000 && !u_dma.u_desc.halted_q[ep]; n++) @(posedge clk);
    check(u_dma.u_desc.halted_q[ep], "kept packet: no halt from the failed fetch");
    for (int n = 0; n < 20000 && !halt_reg(0, ep) [0]; n++) @(posedge clk);
    status = get32(status_addr(ep, id, first) + 4);
    $display("tb_stream_dma: halt %b, held %0d, packets %0d, count %0d, rewind allowed %b",
             halt_reg(0, ep), u_dma.u_desc.held_count_all[4*ep+:4], in_packets[ep].size(),
             $signed(u_dma.u_desc.u_restart.restart_q[ep]), in_rewind_ok[ep]);
    $display("tb_stream_dma: CONSUMER %0d (first %0d), held descriptor status %08x",
             consumer_reg(0, ep), first, status);
    check(halt_reg(0, ep) == 4'b0011, $sformatf(
          "kept packet: halt %b 20000 cycles after the fetch error, expected cause 1",
          halt_reg(0, ep)));
    check(status[31] && status[27:24] == 4'd3 && status[23:0] == 0, $sformatf(
          "kept packet: held descriptor status %08x, expected code 3 length 0", status));
    err_lo = -1;
    err_hi = -1;
  endtask


  // Fail the fetch of the descriptor after held completions while the host has acknowledged
  // none of their packets, then resume the stream still loaded. The halt writes no completion
  // of its own, yet the next descriptor must count from its first byte, so the late
  // acknowledgements of the packets from before the halt must not release it. With EARLY set,
  // CMD.CLEAR_HALT comes while the held completions are still being written, and it must be
  // ignored as any written before HALTED reads 1.
  task automatic run_in_fetch_halt_resume();
    int ep = 1;
    int id = 3;
    int first;
    int failed;
    int early;
    int next_len = MAX_PACKET + 88;
    int held_descs = 2;
    int whole;
    logic [31:0] status;
    if (!$value$plusargs("EARLY=%d", early)) early = 0;
    in_slots = 4;
    setup_endpoint(0, ep);
    for (int s = 1; s <= 32; s++) setup_stream(0, ep, s, 3, $urandom % 65536);
    @(posedge clk);

    $display("tb_stream_dma: IN stream %0d holds %0d completions that the host does not take%s",
             id, held_descs, early ? ", halt cleared early" : "");
    first = streams[0][ep][id].consumer;
    for (int n = 0; n < held_descs; n++) post(0, ep, id, 600, 0);
    publish(0, ep, id);
    whole = held_descs * 600 / MAX_PACKET;
    acks_left[ep] = 0;
    in_packets[ep].delete();
    set_load(0, ep, 1, id);
    for (int n = 0; n < 20000 && u_dma.u_desc.held_count_all[4*ep+:4] != held_descs; n++)
      @(posedge clk);
    repeat (200) @(posedge clk);
    check(u_dma.u_desc.held_count_all[4*ep+:4] == held_descs && in_packets[ep].size() == whole,
          $sformatf("resume: %0d held, %0d packets, expected %0d and %0d",
                    u_dma.u_desc.held_count_all[4*ep+:4], in_packets[ep].size(), held_descs,
                    whole));

    $display("tb_stream_dma: the fetch of the next descriptor fails");
    failed = (first + held_descs) & 16'hFFFF;
    err_lo = status_addr(ep, id, failed) - 8;
    err_hi = err_lo + 16;
    post(0, ep, id, next_len, 1);
    publish(0, ep, id);
    doorbell(0, ep, id, streams[0][ep][id].producer);
    for (int n = 0; n < 20000 && !u_dma.u_desc.halted_q[ep]; n++) @(posedge clk);
    check(u_dma.u_desc.halted_q[ep], "resume: no halt from the failed fetch");
    if (early) begin
      repeat (2) @(posedge clk);
      err_lo = -1;
      err_hi = -1;
      $display("tb_stream_dma: CMD.CLEAR_HALT with %0d held, halt %b, retire %b",
               u_dma.u_desc.u_iso.held_q[ep], halt_reg(0, ep),
               u_dma.u_desc.u_iso.retire_iso_q[ep]);
      command(0, ep, 5'b00010, 0);
      repeat (3) @(posedge clk);
      $display("tb_stream_dma: after it halted_q %b, held %0d, retire %b, channel active %b ep %0d",
               u_dma.u_desc.halted_q[ep], u_dma.u_desc.u_iso.held_q[ep],
               u_dma.u_desc.u_iso.retire_iso_q[ep], u_dma.u_desc.chan_active[0],
               u_dma.u_desc.chan_ep[0]);
      check(u_dma.u_desc.halted_q[ep],
            "resume: CMD.CLEAR_HALT before HALTED reads 1 was not ignored");
    end
    for (int n = 0; n < 20000 && !halt_reg(0, ep) [0]; n++) @(posedge clk);
    $display("tb_stream_dma: halt %b, held %0d, packets %0d, count %0d, rewind allowed %b",
             halt_reg(0, ep), u_dma.u_desc.held_count_all[4*ep+:4], in_packets[ep].size(),
             $signed(u_dma.u_desc.u_restart.restart_q[ep]), in_rewind_ok[ep]);
    if (halt_reg(0, ep) [0]) begin
      for (int n = 0; n < held_descs; n++)
        check_status(0, ep, id, (first + n) & 16'hFFFF, 3, 0, "resume, held descriptor");
      check(consumer_reg(0, ep) == failed, $sformatf("resume: CONSUMER %0d, expected %0d",
                                                     consumer_reg(0, ep), failed));
      err_lo = -1;
      err_hi = -1;
      command(0, ep, 5'b00010, 0);
    end
    repeat (10) @(posedge clk);
    check(halt_reg(0, ep) == 0, $sformatf("resume: halt %b not cleared", halt_reg(0, ep)));

    // The new descriptor's packets wait while the host takes only those from before the halt
    for (int n = 0; n < 20000 && in_packets[ep].size() < whole + 2; n++) @(posedge clk);
    repeat (600) @(posedge clk);
    status = get32(status_addr(ep, id, failed) + 4);
    $display("tb_stream_dma: %0d packets, new descriptor status %08x, count %0d",
             in_packets[ep].size(), status, $signed(u_dma.u_desc.u_restart.restart_q[ep]));
    check(in_packets[ep].size() == whole + 2, $sformatf("resume: %0d packets, expected %0d",
                                                       in_packets[ep].size(), whole + 2));
    check(!status[31], $sformatf(
          "resume: new descriptor status %08x written before any acknowledgement", status));
    acks_left[ep] = whole;
    for (int n = 0; n < 20000 && acks_left[ep] != 0; n++) @(posedge clk);
    repeat (300) @(posedge clk);
    status = get32(status_addr(ep, id, failed) + 4);
    $display("tb_stream_dma: after the %0d old acknowledgements, count %0d, new status %08x",
             whole, $signed(u_dma.u_desc.u_restart.restart_q[ep]), status);
    check(!status[31], $sformatf(
          "resume: new descriptor status %08x written before the host acknowledged its packets",
          status));

    // Let the host take the new packets
    acks_left[ep] = -1;
    for (int n = 0; n < 20000 && in_held[ep] != 0; n++) @(posedge clk);
    repeat (300) @(posedge clk);
    check_status(0, ep, id, failed, 1, next_len, "resume, new descriptor");
  endtask

  // Stop a stream IN ring near its rewind request, either by clearing CFG.ENABLE DELAY cycles
  // after the request (kind 0) or by a status write error of its first held completion, the
  // request coming DELAY cycles after the host acknowledges that completion (kind 1). Either
  // order must leave one status per completed descriptor in ring order, a halt that shows by
  // itself, and a context that resumes from the first unacknowledged byte.
  task automatic rewind_stop_once(input int ep, input int id, input int kind, input int delay,
                                  input string what);
    int unloads = unload_count[0][ep];
    int first = streams[0][ep][id].consumer;
    int lengths[3] = '{300, 300, 3000};
    int written = 0;
    int skipped;
    int consumer;
    int halted_consumer;
    int offset;
    int behind;
    longint reference;
    logic [31:0] status;
    post(0, ep, id, lengths[0], 0);
    post(0, ep, id, lengths[1], 0);
    post(0, ep, id, lengths[2], 1);
    publish(0, ep, id);
    in_packets[ep].delete();
    acks_left[ep] = 0;
    set_load(0, ep, 1, id);
    for (int n = 0; n < 20000 && in_held[ep] < in_slots; n++) @(posedge clk);
    repeat (300) @(posedge clk);
    check(in_rewind_ok[ep], $sformatf("%s: rewind not allowed with nothing acknowledged", what));

    // Refuse, and disable the endpoint a few cycles later
    if (kind == 0) begin
      @(posedge clk);
      str_in_rewind[ep] <= 1;
      repeat (delay) @(posedge clk);
      in_cfg[32*ep] <= 1'b0;
    end else begin
      // Fail the status write of the first completion, which the first packet acknowledges
      err_lo = status_addr(ep, id, first);
      err_hi = err_lo + 8;
      reference = cycle + 5;
      forced_ack_cycle[ep] = reference;
      while (cycle < reference + delay) @(posedge clk);
      $display("tb_stream_dma: %s: rewind requested with rewind allowed %b, halt %b", what,
               in_rewind_ok[ep], halt_reg(0, ep));
      // The protocol layer rewinds only where the DMA allows, and unloads the stream otherwise
      if (kind == 1 && in_rewind_ok[ep]) str_in_rewind[ep] <= 1;
      if (kind == 2) command(0, ep, 5'b00001, id);
      if (kind == 3) in_cfg[32*ep] <= 1'b0;
    end
    repeat (2) @(posedge clk);
    in_dropped[ep] = 1;
    in_held[ep] = 0;
    in_packets[ep].delete();
    acks_left[ep] = -1;

    // The halt must show by itself
    for (int n = 0; n < 20000 && !halt_reg(0, ep) [0]; n++) @(posedge clk);
    halted_consumer = consumer_reg(0, ep);
    if (kind == 1) $display("tb_stream_dma: %s: halt shows %0d cycles after the acknowledgement",
                            what, cycle - reference);
    forced_ack_cycle[ep] = -1;
    $display("tb_stream_dma: %s: halt %b, CONSUMER register %0d (first %0d)", what,
             halt_reg(0, ep), halted_consumer, first);
    if (kind < 2)
      check(halt_reg(0, ep) == (kind == 0 ? 4'b1001 : 4'b0011), $sformatf(
            "%s: halt %b, expected cause %0d", what, halt_reg(0, ep), kind == 0 ? 4 : 1));
    else
      check(halt_reg(0, ep) == 4'b1001 || halt_reg(0, ep) == 4'b0011, $sformatf(
            "%s: halt %b, expected cause 1 or 4", what, halt_reg(0, ep)));
    repeat (200) @(posedge clk);
    err_lo = -1;
    err_hi = -1;
    if (kind == 0 || kind == 3) in_cfg[32*ep] <= 1'b1;
    set_load(0, ep, 0, id);
    wait_unload(0, ep, unloads, what);
    consumer = get16(context_addr(0, ep, id) + 12);
    offset = context_offset(ep, id);
    behind = (consumer - first) & 16'hFFFF;

    // A failed status write leaves its word as software wrote it
    skipped = 0;
    if (kind >= 1) begin
      status = get32(status_addr(ep, id, first) + 4);
      check(!status[31], $sformatf("%s: status %08x written despite its error", what, status));
      skipped = 1;
    end
    for (int k = skipped; k < 3; k++) begin
      status = get32(status_addr(ep, id, first + k) + 4);
      if (status[31]) written++;
      if (status[31]) check(written == k + 1 - skipped, $sformatf(
          "%s: status %0d written as %08x after an unwritten one", what, k, status));
    end
    $display("tb_stream_dma: %s: context CONSUMER %0d OFFSET %0d, %0d statuses written", what,
             consumer, offset, written);
    check(behind == written + skipped, $sformatf(
          "%s: context CONSUMER %0d with %0d statuses written from %0d", what, consumer,
          written, first));
    check(consumer_reg(0, ep) == consumer && halted_consumer == consumer, $sformatf(
          "%s: CONSUMER register %0d at the halt and %0d after it, context CONSUMER %0d", what,
          halted_consumer, consumer_reg(0, ep), consumer));
    check(behind > 2 || offset < lengths[behind], $sformatf(
          "%s: context OFFSET %0d past descriptor %0d", what, offset, behind));
    if (kind >= 2)
      check(behind == 3, $sformatf("%s: context CONSUMER %0d, expected %0d past the stop", what,
                                   consumer, (first + 3) & 16'hFFFF));
    if (kind == 1 && behind == 1)
      check(offset == MAX_PACKET - lengths[0], $sformatf(
            "%s: context OFFSET %0d, expected %0d acknowledged", what, offset,
            MAX_PACKET - lengths[0]));

    // Clear the halt and take the rest of the transfer from the context
    command(0, ep, 5'b00010, 0);
    repeat (10) @(posedge clk);
    check(halt_reg(0, ep) == 0, $sformatf("%s: halt %b after CLEAR_HALT", what,
                                          halt_reg(0, ep)));
    if (behind <= 2 && offset < lengths[behind]) begin
      streams[0][ep][id].consumer = consumer;
      resume_in(ep, id, offset, 3 - behind, {what, ", resumed"});
    end else begin
      streams[0][ep][id].consumer = consumer;
    end
  endtask

  task automatic run_in_rewind_stop();
    string stop_name[4] = '{"disabled", "rewind requested", "aborted", "disabled"};
    int ep = 1;
    int kind;
    int only;
    int last;
    if (!$value$plusargs("KIND=%d", kind)) kind = 0;
    if (!$value$plusargs("DELAY=%d", only)) only = -1;
    if (!$value$plusargs("LAST=%d", last)) last = 12;
    in_slots = 4;
    setup_endpoint(0, ep);
    for (int id = 1; id <= 32; id++) setup_stream(0, ep, id, 3, $urandom % 65536);
    @(posedge clk);
    busy_pct = 0;
    fixed_align = 0;
    for (int delay = 0; delay <= last; delay++)
      if (only < 0 || delay == only) rewind_stop_once(ep, 1 + delay % 32, kind, delay, $sformatf(
                        "IN stream %0d, %s %0d cycles %s", 1 + delay % 32,
                        stop_name[kind], delay,
                        kind == 0 ? "after its rewind" : "after the acknowledgement of a failed status"));
  endtask

  // Fail the status write of a held completion of a stream that waits inside its next
  // descriptor, while endpoint 2 starts a transfer DELAY cycles after the acknowledgement, so the
  // halt meets the hand-back in every order. The halt must write the started descriptor as
  // aborted with the bytes it placed, after the failed write, before HALTED shows.
  task automatic status_error_handed_once(input int ep, input int other, input int id,
                                          input int other_id, input int delay,
                                          input string what, input int abort_at = -1);
    int unloads;
    int first;
    int backs = hand_backs[ep];
    int taken;
    longint reference;
    longint addr0, addr1;
    int place0 = -1, place1 = -1;
    logic [31:0] status;
    setup_stream(0, ep, id, 3, $urandom % 65536);
    unloads = unload_count[0][ep];
    first = streams[0][ep][id].consumer;
    post(0, ep, id, 400, 0);
    post(0, ep, id, 3000, 0);
    post(0, ep, id, 100, 1);
    publish(0, ep, id);
    acks_left[ep] = 0;
    in_packets[ep].delete();
    set_load(0, ep, 1, id);
    wait_filled(ep, in_slots, what);
    status_log.delete();

    // Acknowledge the first packet, whose completion's status write fails
    if (abort_at < 0) begin
      err_lo = status_addr(ep, id, first);
      err_hi = err_lo + 8;
    end
    reference = cycle + 610;
    forced_ack_cycle[ep] = reference;
    post(0, other, other_id, 1500, 1);
    publish(0, other, other_id);
    fork
      if (abort_at >= 0) begin
        while (cycle < reference + abort_at) @(posedge clk);
        command(0, ep, 5'b00001, id);
      end
    join_none
    while (cycle < reference + delay - 600) @(posedge clk);
    fork
      serve_in(other, other_id, {what, ", endpoint 2"});
      begin
        for (int n = 0; n < 20000 && !halt_reg(0, ep) [0]; n++) @(posedge clk);
        taken = in_packets[ep].size();
        in_dropped[ep] = 1;
        in_held[ep] = 0;
        in_packets[ep].delete();
        acks_left[ep] = -1;
      end
    join
    forced_ack_cycle[ep] = -1;
    err_lo = -1;
    err_hi = -1;
    $display("tb_stream_dma: %s: halt %b, %0d hand-backs, CONSUMER %0d (first %0d)", what,
             halt_reg(0, ep), hand_backs[ep] - backs, consumer_reg(0, ep), first);
    $display("tb_stream_dma: %s: statuses %08x %08x, %0d packets taken before the halt", what,
             get32(status_addr(ep, id, first) + 4), get32(status_addr(ep, id, first + 1) + 4),
             taken);
    check(halt_reg(0, ep) == (abort_at < 0 ? 4'b0011 : 4'b1001), $sformatf(
          "%s: halt %b, expected cause %0d", what, halt_reg(0, ep), abort_at < 0 ? 1 : 4));
    status = get32(status_addr(ep, id, first) + 4);
    if (abort_at < 0)
      check(!status[31], $sformatf("%s: failed status written as %08x", what, status));
    // The length also counts the bytes of the dropped packet that was being filled
    status = get32(status_addr(ep, id, first + 1) + 4);
    check(status[31] && status[27:24] == 4'd3 && status[23:0] >= taken * MAX_PACKET - 400 &&
          status[23:0] < (taken + 1) * MAX_PACKET - 400, $sformatf(
          "%s: started descriptor status %08x, expected code 3 and %0d bytes placed", what,
          status, taken * MAX_PACKET - 400));
    status = get32(status_addr(ep, id, first + 2) + 4);
    check(!status[31], $sformatf("%s: queued descriptor status %08x written", what, status));
    check(consumer_reg(0, ep) == ((first + 2) & 16'hFFFF), $sformatf(
          "%s: CONSUMER %0d at the halt, expected %0d", what, consumer_reg(0, ep),
          (first + 2) & 16'hFFFF));
    addr0 = status_addr(ep, id, first);
    addr1 = status_addr(ep, id, first + 1);
    foreach (status_log[n]) begin
      if (status_log[n] == addr0 && place0 < 0) place0 = n;
      if (status_log[n] == addr1 && place1 < 0) place1 = n;
    end
    check(place0 >= 0 && place1 > place0, $sformatf(
          "%s: status writes out of ring order (first at %0d, second at %0d)", what, place0,
          place1));

    // Unload with CONSUMER past the two, and clear the halt
    set_load(0, ep, 0, id);
    wait_unload(0, ep, unloads, what);
    check(get16(context_addr(0, ep, id) + 12) == ((first + 2) & 16'hFFFF) &&
          context_offset(ep, id) == 0, $sformatf(
          "%s: context CONSUMER %0d OFFSET %0d, expected %0d and 0", what,
          get16(context_addr(0, ep, id) + 12), context_offset(ep, id), (first + 2) & 16'hFFFF));
    check(consumer_reg(0, ep) == ((first + 2) & 16'hFFFF), $sformatf(
          "%s: CONSUMER register %0d after the unload", what, consumer_reg(0, ep)));
    streams[0][ep][id].consumer = (first + 2) & 16'hFFFF;
    command(0, ep, 5'b00010, 0);
    repeat (10) @(posedge clk);
    check(halt_reg(0, ep) == 0, $sformatf("%s: halt not cleared", what));
  endtask

  task automatic run_in_hand_back_status_error();
    int ep = 1;
    int other = 2;
    int last;
    int only;
    int abort_at;
    int from;
    if (!$value$plusargs("ABORT_AT=%d", abort_at)) abort_at = -1;
    if (!$value$plusargs("LAST=%d", last)) last = 800;
    if (!$value$plusargs("FROM=%d", from)) from = 0;
    if (!$value$plusargs("DELAY=%d", only)) only = -1;
    in_slots = 4;
    setup_endpoint(0, ep);
    setup_endpoint(0, other);
    for (int id = 1; id <= 32; id++) setup_stream(0, ep, id, 3, $urandom % 65536);
    for (int id = 1; id <= 32; id++) setup_stream(0, other, id, 3, $urandom % 65536);
    @(posedge clk);
    busy_pct = 0;
    fixed_align = 0;
    for (int delay = from; delay <= last; delay++)
      if (only < 0 || delay == only)
        status_error_handed_once(ep, other, 1 + delay % 32, 1 + delay % 32, delay, $sformatf(
            "IN stream %0d, status write error, endpoint 2 loaded %0d cycles after the acknowledgement",
            1 + delay % 32, delay - 600), abort_at);
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test)) test = "in";
    repeat (4) @(posedge clk);
    rst_n = 1;
    repeat (4) @(posedge clk);
    case (test)
      "in": run_in();
      "out": run_out();
      "abort": run_abort();
      "error": run_error();
      "out_eot": run_out_eot();
      "out_cut": run_out_cut();
      "out_past_eot": run_out_past_eot();
      "out_two_eot": run_out_two_eot();
      "out_abort_write": run_out_abort_write();
      "in_rewind": run_in_rewind();
      "in_held_limit": run_in_held_limit();
      "in_rewind_sweep": run_in_rewind_sweep();
      "in_limit_random": run_in_limit_random(80);
      "in_abort_held": run_in_abort_held();
      "in_hand_back": run_in_hand_back();
      "in_hand_back_rewind": run_in_hand_back_rewind();
      "in_hand_back_abort": run_in_hand_back_abort();
      "in_abort_rewind": run_in_abort_rewind();
      "in_hand_back_random": run_in_hand_back_random(30);
      "in_hand_back_eot": run_in_hand_back_eot();
      "in_hand_back_eot_error": run_in_hand_back_eot_error();
      "random": run_random(40);
      "in_skip_unload": run_in_skip_left(0);
      "in_skip_abort": run_in_skip_left(1);
      "in_hand_back_clear_early": run_in_hand_back_clear_early();
      "in_hand_back_abort_rewind": run_in_hand_back_abort_rewind();
      "in_skip_abort_loaded": run_in_skip_abort_loaded();
      "in_error_rewind": run_in_error_rewind();
      "in_error_resume": run_in_error_resume();
      "in_hand_back_halt_held": run_in_hand_back_halt_held();
      "in_fetch_halt_kept": run_in_fetch_halt_kept();
      "in_fetch_halt_resume": run_in_fetch_halt_resume();
      "in_rewind_abort": run_in_rewind_abort();
      "ctx_error_clear_halt": run_ctx_error_clear_halt();
      "in_rewind_stop": run_in_rewind_stop();
      "in_hand_back_status_error": run_in_hand_back_status_error();
      default: $fatal(1, "FATAL unknown test %s", test);
    endcase
    repeat (100) @(posedge clk);
    if (first_packet_ns.size() > 0) begin
      real worst_first = 0, worst_unload = 0, sum_first = 0;
      foreach (first_packet_ns[n]) begin
        sum_first += first_packet_ns[n];
        if (first_packet_ns[n] > worst_first) worst_first = first_packet_ns[n];
      end
      foreach (unload_ns[n]) if (unload_ns[n] > worst_unload) worst_unload = unload_ns[n];
      $display("tb_stream_dma: load to first IN packet %0.0f ns on average, %0.0f ns at worst",
               sum_first / first_packet_ns.size(), worst_first);
      $display("tb_stream_dma: over %0d loads; unload %0.0f ns at worst", first_packet_ns.size(),
               worst_unload);
    end
    $display("tb_stream_dma: %0d IN hand-backs", hand_backs.sum());
    $display("tb_stream_dma: %0d checks, %0d errors", checks, errors);
    if (errors != 0 || checks == 0) $fatal(1, "FAIL tb_stream_dma %s", test);
    $display("PASS %s", test);
    $finish;
  end

endmodule
