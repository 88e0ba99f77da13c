// DMA unit test

`timescale 1ns / 1ps

module tb_dma;

  localparam integer IN_EPS = 3;
  localparam integer OUT_EPS = 3;
  localparam integer AXI_ID_W = 4;
  localparam integer AXI_ADDR_W = 64;
  localparam longint HIGH = 64'h0000_0001_0000_0000;
  localparam integer MEM_BYTES = 1 << 20;
  localparam real LATENCY_NS = 300.0;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #0.87 clk = ~clk;
  initial #0.2 rst_n = 1'b0;

  // ---------------------------------------------------------------------
  // Register side, driven by the test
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
  logic ev_hot = 0, ev_warm = 0, ev_down = 0;
  logic setup_valid = 0;

  wire [16*(IN_EPS+1)-1:0] in_consumer;
  wire [16*(OUT_EPS+1)-1:0] out_consumer;
  wire [4*(IN_EPS+1)-1:0] in_halt;
  wire [4*(OUT_EPS+1)-1:0] out_halt;
  wire [IN_EPS:0] in_done;
  wire [OUT_EPS:0] out_done;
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

  // Isochronous endpoints: the test reports each packet that leaves, and a flush drops them
  bit iso_model[IN_EPS+1];
  logic epb_iso_done_valid = 0;
  logic [3:0] epb_iso_done_ep = 0;
  logic [10:0] epb_iso_done_len = 0;
  logic epb_iso_done_missed = 0;
  wire dma_iso_done_ready;
  wire [IN_EPS:0] dma_iso_flush;
  int iso_flush_cycles[IN_EPS+1];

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

  // ---------------------------------------------------------------------
  // DMA
  // ---------------------------------------------------------------------

  az_dma #(
      .IN_EPS(IN_EPS),
      .OUT_EPS(OUT_EPS),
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
      .ctl_setup_valid(setup_valid),
      .brg_ev_hot_reset(ev_hot),
      .brg_ev_warm_reset(ev_warm),
      .brg_ev_link_down(ev_down),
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
      .epb_in_space(epb_in_space),
      .dib_valid(dib_valid),
      .dib_ready(dib_ready),
      .dib_commit(dib_commit),
      .dib_ep(dib_ep),
      .dib_word(dib_word),
      .dib_data(dib_data),
      .dib_len(dib_len),
      .dib_eot(dib_eot),
      .epb_iso_done_valid(epb_iso_done_valid),
      .dma_iso_done_ready(dma_iso_done_ready),
      .epb_iso_done_ep(epb_iso_done_ep),
      .epb_iso_done_len(epb_iso_done_len),
      .epb_iso_done_missed(epb_iso_done_missed),
      .dma_iso_flush(dma_iso_flush),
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
  longint cycle = 0;
  longint watchdog_limit = 400000;
  int busy_pct = 30;

  task automatic fail(input string what);
    errors++;
    $error("%s", what);
    if (errors > 20) $fatal(1, "FATAL too many errors");
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_limit) $fatal(1, "FATAL watchdog: test hung at cycle %0d", cycle);
  end

  function automatic bit chance(input int percent);
    return ($urandom % 100) < percent;
  endfunction

  // ---------------------------------------------------------------------
  // AXI memory
  // ---------------------------------------------------------------------

  logic [7:0] mem[0:MEM_BYTES-1];
  longint err_lo = -1, err_hi = -1;
  int axi_reads_open = 0, axi_writes_open = 0;
  int max_reads_open = 0, max_writes_open = 0;
  int bursts_read = 0, bursts_written = 0, errors_returned = 0;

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

  // Fail only the read beats inside the error range, instead of the whole burst
  bit err_by_beat = 0;

  // Mark the read beats that get an error response
  function automatic bit [31:0] read_error_beats(input longint addr, input int beats);
    bit [31:0] marks = 0;
    bit whole = in_error_range(addr, beats * 8);
    for (int b = 0; b < beats; b++)
      marks[b] = err_by_beat ? in_error_range(addr + 8 * b, 8) : whole;
    return marks;
  endfunction

  task automatic check_burst(input string kind, input logic [63:0] addr, input logic [7:0] len,
                             input logic [2:0] size, input logic [1:0] burst);
    if (size !== 3'd3 || burst !== 2'b01) fail($sformatf("%s burst type or size", kind));
    if (len > 8'd31) fail($sformatf("%s burst of %0d beats", kind, len + 1));
    if (addr[2:0] != 0) fail($sformatf("%s address 0x%x not beat aligned", kind, addr));
    if ({1'b0, addr[11:0]} + (13'(len) + 13'd1) * 13'd8 > 13'h1000)
      fail($sformatf("%s burst at 0x%x of %0d beats crosses 4 KB", kind, addr, len + 1));
  endtask

  typedef struct {
    longint addr;
    int beats;
    realtime due;
    bit err;
    bit [31:0] err_beats;
  } burst_t;

  burst_t read_queue[$];
  burst_t write_queue[$];
  // Hold AWREADY low, count the data beats that carry no strobe and the
  // bursts that start in a watched range
  bit aw_hold = 0;
  // Hold write responses back, and let one follow another on the next cycle
  bit b_hold = 0, b_back_to_back = 0;
  int void_beats = 0;
  longint watch_lo = 0, watch_hi = 0;
  int watch_bursts = 0;
  burst_t resp_queue[$];
  // Delay the response to writes that start in a range, and fail them with slow_err
  longint slow_lo = -1, slow_hi = -1;
  real slow_ns = 0.0;
  bit slow_err = 0;
  int read_beat = 0;
  int write_beat = 0;

  // Read address and data
  always @(posedge clk) begin
    if (!rst_n) begin
      arready <= 0;
      rvalid  <= 0;
    end else begin
      if (arvalid && arready) begin
        burst_t burst;
        check_burst("read", araddr, arlen, arsize, arburst);
        if (arid !== 0 || arcache !== 4'b0011 || arprot !== 0 || arlock !== 0)
          fail("read attributes");
        burst.addr  = araddr;
        burst.beats = arlen + 1;
        burst.due   = $realtime + LATENCY_NS;
        burst.err_beats = read_error_beats(araddr, burst.beats);
        burst.err   = burst.err_beats != 0;
        read_queue.push_back(burst);
        axi_reads_open++;
        if (axi_reads_open > max_reads_open) max_reads_open = axi_reads_open;
        if (axi_reads_open > 4) fail("more than four reads outstanding");
      end
      arready <= chance(100 - busy_pct);

      if (rvalid && rready) begin
        read_beat++;
        if (rlast) begin
          void'(read_queue.pop_front());
          read_beat = 0;
          axi_reads_open--;
          bursts_read++;
        end
      end
      if ((!rvalid || rready) && read_queue.size() > 0 && read_queue[0].due <= $realtime && chance(
              100 - busy_pct
          ) && !(rvalid && rready && rlast && read_queue.size() == 0)) begin
        burst_t head;
        int base;
        head = read_queue[0];
        base = mem_index(head.addr + 8 * read_beat);
        rvalid <= 1;
        for (int b = 0; b < 8; b++) rdata[8*b+:8] <= mem[base+b];
        rresp <= head.err_beats[read_beat] ? 2'b10 : 2'b00;
        rlast <= (read_beat == head.beats - 1);
        if (head.err && read_beat == 0) errors_returned++;
      end else if (rready) begin
        rvalid <= 0;
      end
    end
  end

  // Write address, data and response
  always @(posedge clk) begin
    if (!rst_n) begin
      awready <= 0;
      wready  <= 0;
      bvalid  <= 0;
    end else begin
      if (awvalid && awready) begin
        burst_t burst;
        check_burst("write", awaddr, awlen, awsize, awburst);
        if (awid !== 0 || awcache !== 4'b0011 || awprot !== 0 || awlock !== 0)
          fail("write attributes");
        burst.addr  = awaddr;
        burst.beats = awlen + 1;
        burst.due   = 0;
        burst.err   = in_error_range(awaddr, burst.beats * 8);
        if (awaddr >= slow_lo && awaddr < slow_hi) begin
          burst.due = slow_ns;
          burst.err = burst.err | slow_err;
        end
        write_queue.push_back(burst);
        if (awaddr >= watch_lo && awaddr < watch_hi) watch_bursts++;
        axi_writes_open++;
        if (axi_writes_open > max_writes_open) max_writes_open = axi_writes_open;
        if (axi_writes_open > 4) fail("more than four writes outstanding");
      end
      awready <= chance(100 - busy_pct) && !aw_hold;

      if (wvalid && wready) begin
        if (write_queue.size() == 0) begin
          fail("write data before its address");
        end else begin
          int base;
          base = mem_index(write_queue[0].addr + 8 * write_beat);
          if (!write_queue[0].err)
            for (int b = 0; b < 8; b++) if (wstrb[b]) mem[base+b] = wdata[8*b+:8];
          if (wstrb == 8'h00) void_beats++;
          if (wlast !== (write_beat == write_queue[0].beats - 1)) fail("wlast on the wrong beat");
          write_beat++;
          if (write_beat == write_queue[0].beats) begin
            burst_t head;
            head = write_queue.pop_front();
            head.due = $realtime + LATENCY_NS + head.due;
            resp_queue.push_back(head);
            write_beat = 0;
          end
        end
      end
      wready <= chance(100 - busy_pct);

      if (bvalid && bready) begin
        bvalid <= 0;
        axi_writes_open--;
        bursts_written++;
      end
      if ((!bvalid || (b_back_to_back && bready)) && !b_hold && resp_queue.size() > 0 &&
          resp_queue[0].due <= $realtime && chance(100 - busy_pct)) begin
        burst_t head;
        head = resp_queue.pop_front();
        bvalid <= 1;
        bresp  <= head.err ? 2'b10 : 2'b00;
        if (head.err) errors_returned++;
      end
    end
  end

  // End of the last read and write burst addresses
  longint last_read_end = 0, last_write_end = 0;
  always @(posedge clk) begin
    if (arvalid && arready) last_read_end = araddr + 8 * (longint'(arlen) + 1);
    if (awvalid && awready) last_write_end = awaddr + 8 * (longint'(awlen) + 1);
  end

  // ---------------------------------------------------------------------
  // Endpoint buffers
  // ---------------------------------------------------------------------

  int in_free[IN_EPS+1];
  int in_slots = 4;
  logic [63:0] fill[IN_EPS+1][128];
  typedef struct {
    byte data[$];
    bit  eot;
  } packet_t;
  packet_t in_packets[IN_EPS+1][$];
  int in_taken[IN_EPS+1];
  bit host_reads_in = 1;
  // Empty the EP0 IN slots at a SETUP as the protocol layer does, in the test that asks for it
  bit ep0_flush_model = 0;


  always @(posedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e <= IN_EPS; e++) in_free[e] = in_slots;
      epb_in_space <= 0;
      dib_ready <= 0;
    end else begin
      if (dib_valid && dib_ready) begin
        if (dib_ep > IN_EPS) fail("dib endpoint out of range");
        else if (!dib_commit) begin
          if (dib_word * 8 >= 1024) fail("dib word out of slot");
          fill[dib_ep][dib_word] = dib_data;
        end else begin
          packet_t packet;
          packet.data = {};
          if (in_free[dib_ep] == 0) fail($sformatf("commit on IN %0d without a free slot", dib_ep));
          if (dib_len > 1024) fail("packet longer than 1,024 bytes");
          for (int n = 0; n < dib_len; n++) packet.data.push_back(fill[dib_ep][n/8][8*(n%8)+:8]);
          packet.eot = dib_eot;
          in_packets[dib_ep].push_back(packet);
          in_free[dib_ep]--;
        end
      end
      if (ep0_flush_model && setup_valid) begin
        in_taken[0] = in_packets[0].size();
        in_free[0]  = in_slots;
      end
      // The host takes packets at random, and a flush empties an isochronous endpoint
      for (int e = 0; e <= IN_EPS; e++) begin
        if (dma_iso_flush[e]) begin
          iso_flush_cycles[e]++;
          in_taken[e] = in_packets[e].size();
          in_free[e]  = in_slots;
        end
        if (host_reads_in && !iso_model[e] && in_taken[e] < in_packets[e].size() && chance(20)) begin
          in_taken[e]++;
          in_free[e]++;
        end
        epb_in_space[e] <= in_free[e] > 0;
      end
      dib_ready <= chance(100 - busy_pct / 2);
    end
  end

  byte out_queue[OUT_EPS+1][$][$];
  int out_ecc_word = -1;
  typedef struct {
    realtime due;
    logic [63:0] data;
    bit err;
  } read_t;
  read_t dob_pipe[$];

  // Empty a disabled endpoint as the OUT buffer does, in the test that asks for it
  bit out_disable_model = 0;
  logic [OUT_EPS:0] out_on_q = '1;
  // Words read from the packet at the head of each endpoint
  int out_words_read[OUT_EPS+1];

  always @(posedge clk) begin
    if (!rst_n) begin
      epb_out_avail <= 0;
      dob_ready <= 0;
      dob_rdata_valid <= 0;
    end else begin
      dob_rdata_valid <= 0;
      dob_rdata_err   <= 0;
      if (dob_pipe.size() > 0 && dob_pipe[0].due <= $realtime) begin
        read_t head;
        head = dob_pipe.pop_front();
        dob_rdata_valid <= 1;
        dob_rdata <= head.data;
        dob_rdata_err <= head.err;
      end
      if (out_disable_model && dob_valid && dob_ready && !out_on_q[dob_ep])
        fail($sformatf("dob access to disabled OUT %0d", dob_ep));
      if (dob_valid && dob_ready) begin
        if (out_queue[dob_ep].size() == 0) begin
          fail($sformatf("dob access to OUT %0d with no slot", dob_ep));
        end else if (dob_release) begin
          void'(out_queue[dob_ep].pop_front());
          out_words_read[dob_ep] = 0;
        end else begin
          read_t word;
          out_words_read[dob_ep] = int'(dob_word) + 1;
          word.due = $realtime + 3.0;
          for (int b = 0; b < 8; b++) begin
            int n;
            n = dob_word * 8 + b;
            word.data[8*b+:8] = (n < out_queue[dob_ep][0].size()) ? out_queue[dob_ep][0][n] : 8'hEE;
          end
          word.err = (out_ecc_word == dob_word);
          if (word.err) out_ecc_word = -1;
          if (dob_pipe.size() >= 8) fail("more than eight OUT buffer reads outstanding");
          dob_pipe.push_back(word);
        end
      end
      for (int e = 0; e <= OUT_EPS; e++) begin
        if (out_disable_model && !out_on_q[e]) out_queue[e] = {};
        out_on_q[e] <= out_cfg[32*e];
      end
      for (int e = 0; e <= OUT_EPS; e++) begin
        epb_out_avail[e] <= out_queue[e].size() > 0 && (!out_disable_model || out_cfg[32*e]);
        epb_out_len[11*e+:11] <= out_queue[e].size() > 0 ? 11'(out_queue[e][0].size()) : 11'd0;
      end
      dob_ready <= chance(100 - busy_pct / 2);
    end
  end

  // ---------------------------------------------------------------------
  // Software model
  // ---------------------------------------------------------------------

  typedef struct {
    longint addr;
    int len;
    bit ioc;
    bit eot;
  } desc_t;

  int producer[2][16];
  logic [31:0] status_log[2][16][int];
  longint ring_at[2][16];
  int ring_log2[2][16];
  int done_pulses[2][16];
  int axi_error_pulses = 0, desc_error_pulses = 0;
  logic [31:0] axi_detail_seen = '0, desc_detail_seen = '0;

  always @(posedge clk) begin
    for (int e = 0; e <= IN_EPS; e++) if (in_done[e]) done_pulses[0][e]++;
    for (int e = 0; e <= OUT_EPS; e++) if (out_done[e]) done_pulses[1][e]++;
    axi_error_pulses += err_axi;
    if (err_axi != 0) axi_detail_seen = err_axi_detail;
    if (err_desc) desc_error_pulses++;
    if (err_desc) desc_detail_seen = err_desc_detail;
  end

  function automatic int consumer(input int out, input int ep);
    return out ? out_consumer[16*ep+:16] : in_consumer[16*ep+:16];
  endfunction

  function automatic logic [3:0] halt(input int out, input int ep);
    return out ? out_halt[4*ep+:4] : in_halt[4*ep+:4];
  endfunction

  task automatic setup_ring(input int out, input int ep, input longint base, input int log2_size,
                            input int max_packet);
    logic [31:0] cfg;
    cfg = 32'h1 | (32'd2 << 1) | (32'(max_packet) << 3);
    ring_at[out][ep] = base;
    ring_log2[out][ep] = log2_size;
    producer[out][ep] = 0;
    if (out) begin
      out_cfg[32*ep+:32] = cfg;
      out_ring_base[64*ep+:64] = base;
      out_ring_size[32*ep+:32] = log2_size;
    end else begin
      in_cfg[32*ep+:32] = cfg;
      in_ring_base[64*ep+:64] = base;
      in_ring_size[32*ep+:32] = log2_size;
    end
  endtask

  semaphore register_port = new(1);

  task automatic doorbell(input int out, input int ep, input int value);
    register_port.get(1);
    @(posedge clk);
    doorbell_valid <= 1;
    doorbell_in <= !out;
    doorbell_ep <= 4'(ep);
    doorbell_value <= 32'(value & 16'hFFFF);
    @(posedge clk);
    doorbell_valid <= 0;
    register_port.put(1);
  endtask

  task automatic command(input int out, input int ep, input logic [4:0] bits);
    register_port.get(1);
    @(posedge clk);
    cmd_valid <= 1;
    cmd_in <= !out;
    cmd_ep <= 4'(ep);
    cmd_bits <= bits;
    @(posedge clk);
    cmd_valid <= 0;
    register_port.put(1);
  endtask

  function automatic longint desc_address(input int out, input int ep, input int index);
    return ring_at[out][ep] + 16 * (index % (1 << ring_log2[out][ep]));
  endfunction

  function automatic logic [31:0] status_of(input int out, input int ep, input int index);
    int base;
    base = mem_index(desc_address(out, ep, index));
    return {mem[base+15], mem[base+14], mem[base+13], mem[base+12]};
  endfunction

  // Write a descriptor into its ring slot
  task automatic post(input int out, input int ep, input desc_t desc, input bit ring = 1);
    int base;
    logic [31:0] ctrl;
    while (producer[out][ep] - consumer(
        out, ep
    ) >= (1 << ring_log2[out][ep]) && (producer[out][ep] & 16'hFFFF) != consumer(
        out, ep
    ))
      @(posedge clk);
    while (((producer[out][ep] - consumer(
        out, ep
    )) & 16'hFFFF) >= (1 << ring_log2[out][ep]))
      @(posedge clk);
    base = mem_index(desc_address(out, ep, producer[out][ep]));
    if (producer[out][ep] >= (1 << ring_log2[out][ep]))
      status_log[out][ep][producer[out][ep]-(1<<ring_log2[out][ep])] = status_of(
          out, ep, producer[out][ep]
      );
    ctrl = (desc.len & 24'hFFFFFF) | (desc.ioc << 24) | (desc.eot << 25);
    for (int b = 0; b < 8; b++) mem[base+b] = 8'(desc.addr >> (8 * b));
    for (int b = 0; b < 4; b++) mem[base+8+b] = 8'(ctrl >> (8 * b));
    for (int b = 0; b < 4; b++) mem[base+12+b] = 8'h00;
    producer[out][ep]++;
    if (ring) doorbell(out, ep, producer[out][ep]);
  endtask


  task automatic wait_consumer(input int out, input int ep, input int value, input string what);
    longint start = cycle;
    while (((consumer(
        out, ep
    ) - value) & 16'hFFFF) != 0) begin
      @(posedge clk);
      if (cycle - start > 150000) begin
        fail($sformatf("%s: consumer stuck at %0d, expected %0d", what, consumer(out, ep), value));
        return;
      end
    end
  endtask

  task automatic check_status(input int out, input int ep, input int index, input int code,
                              input int len, input string what);
    logic [31:0] status;
    status = status_log[out][ep].exists(index) ? status_log[out][ep][index] :
        status_of(out, ep, index);
    if (status[31] !== 1'b1 || status[27:24] !== 4'(code) || (len >= 0 && status[23:0] !== 24'(len)))
      fail($sformatf(
           "%s: %s %0d descriptor %0d status 0x%08x, expected code %0d length %0d",
           what,
           out ? "OUT" : "IN",
           ep,
           index,
           status,
           code,
           len
           ));
  endtask

  // Fill a buffer with random bytes and return them
  task automatic random_buffer(input longint addr, input int len, output byte data[$]);
    int base;
    data = {};
    for (int n = 0; n < len; n++) begin
      byte value = 8'($urandom);
      base = mem_index(addr + n);
      mem[base] = value;
      data.push_back(value);
    end
  endtask

  // Expected IN packets of a list of descriptors
  task automatic expect_in_packets(input desc_t descs[$], input byte streams[$][$],
                                   input int max_packet, output packet_t packets[$]);
    packet_t current;
    packets = {};
    current.data = {};
    current.eot = 0;
    foreach (descs[d]) begin
      foreach (streams[d][n]) begin
        current.data.push_back(streams[d][n]);
        if (current.data.size() == max_packet) begin
          packets.push_back(current);
          current.data = {};
        end
      end
      if (descs[d].eot) begin
        current.eot = 1;
        packets.push_back(current);
        current.data = {};
        current.eot  = 0;
      end
    end
  endtask

  task automatic compare_in(input int ep, input int first, input packet_t expected[$],
                            input string what);
    int got = in_packets[ep].size() - first;
    if (got != expected.size())
      fail($sformatf("%s: IN %0d sent %0d packets, expected %0d", what, ep, got, expected.size()));
    for (int p = 0; p < expected.size() && p < got; p++) begin
      packet_t actual = in_packets[ep][first+p];
      if (actual.data.size() != expected[p].data.size() || actual.eot != expected[p].eot) begin
        fail($sformatf(
             "%s: IN %0d packet %0d has %0d bytes eot %0d, expected %0d eot %0d",
             what,
             ep,
             p,
             actual.data.size(),
             actual.eot,
             expected[p].data.size(),
             expected[p].eot
             ));
      end else begin
        foreach (actual.data[n]) begin
          if (actual.data[n] !== expected[p].data[n]) begin
            fail($sformatf(
                 "%s: IN %0d packet %0d byte %0d is %02x, expected %02x",
                 what,
                 ep,
                 p,
                 n,
                 actual.data[n],
                 expected[p].data[n]
                 ));
            break;
          end
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------

  function automatic longint unaligned(input longint base);
    return base + ($urandom % 8) + 8 * ($urandom % 64);
  endfunction

  task automatic run_in(input int ep, input int descs_count, input int max_len, input longint area,
                        input string what);
    desc_t descs[$];
    byte streams[$][$];
    packet_t expected[$];
    int first = in_packets[ep].size();
    int start_index = producer[0][ep];
    longint addr = area;
    $display("tb_dma: %s, IN %0d, %0d descriptors", what, ep, descs_count);
    for (int d = 0; d < descs_count; d++) begin
      desc_t desc;
      byte   data [$];
      desc.addr = unaligned(addr);
      desc.len  = (d % 5 == 4) ? 0 : 1 + ($urandom % max_len);
      if (d == descs_count - 1 && desc.len == 0) desc.len = 1024;
      desc.eot = (desc.len == 0) || (d == descs_count - 1) || chance(30);
      desc.ioc = chance(50);
      random_buffer(desc.addr, desc.len, data);
      descs.push_back(desc);
      streams.push_back(data);
      addr = desc.addr + desc.len + 8;
    end
    expect_in_packets(descs, streams, in_cfg[32*ep+3+:11], expected);
    fork
      foreach (descs[d]) post(0, ep, descs[d]);
    join_none
    wait_consumer(0, ep, start_index + descs_count, what);
    wait fork;
    repeat (50) @(posedge clk);
    foreach (descs[d]) check_status(0, ep, start_index + d, 1, descs[d].len, what);
    compare_in(ep, first, expected, what);
  endtask

  task automatic run_out(input int ep, input int packets_count, input int descs_count,
                         input longint area, input string what);
    desc_t descs[$];
    byte packets[$][$];
    longint addr = area;
    int start_index = producer[1][ep];
    int max_packet = out_cfg[32*ep+3+:11];
    int d, fill_bytes;
    int expect_len[$];
    int expect_code[$];
    byte expect_data[$][$];
    byte current[$];
    $display("tb_dma: %s, OUT %0d, %0d packets into %0d descriptors", what, ep, packets_count,
             descs_count);

    // Descriptors with guard bytes around every buffer
    for (int k = 0; k < descs_count; k++) begin
      desc_t desc;
      desc.addr = unaligned(addr);
      desc.len  = 1 + ($urandom % 3000);
      desc.ioc  = 1;
      desc.eot  = 0;
      for (int n = -16; n < desc.len + 16; n++) mem[mem_index(desc.addr+n)] = 8'hA5;
      descs.push_back(desc);
      addr = desc.addr + desc.len + 40;
    end

    // Packets that fit, filled into descriptors as the DMA must
    d = 0;
    fill_bytes = 0;
    current = {};
    for (int p = 0; p < packets_count; p++) begin
      byte packet[$];
      int len = chance(70) ? max_packet : ($urandom % max_packet);
      int room = 0;
      for (int k = d; k < descs_count; k++) room += descs[k].len;
      room -= fill_bytes;
      if (len > room) break;
      for (int n = 0; n < len; n++) packet.push_back(8'($urandom));
      packets.push_back(packet);
      foreach (packet[n]) begin
        current.push_back(packet[n]);
        fill_bytes++;
        if (fill_bytes == descs[d].len) begin
          expect_len.push_back(fill_bytes);
          expect_code.push_back(1);
          expect_data.push_back(current);
          current = {};
          fill_bytes = 0;
          d++;
        end
      end
      if (len < max_packet && (len == 0 || fill_bytes > 0)) begin
        expect_len.push_back(fill_bytes);
        expect_code.push_back(2);
        expect_data.push_back(current);
        current = {};
        fill_bytes = 0;
        d++;
      end
      if (d == descs_count) break;
    end

    // Close a partly filled descriptor with a zero-length packet
    if (fill_bytes > 0 || (d < descs_count && expect_len.size() == 0)) begin
      byte empty[$];
      packets.push_back(empty);
      expect_len.push_back(fill_bytes);
      expect_code.push_back(2);
      expect_data.push_back(current);
    end

    foreach (packets[p]) out_queue[ep].push_back(packets[p]);
    fork
      for (int k = 0; k < expect_len.size(); k++) post(1, ep, descs[k]);
    join_none
    wait_consumer(1, ep, start_index + expect_len.size(), what);
    wait fork;
    repeat (50) @(posedge clk);
    foreach (expect_len[k]) begin
      check_status(1, ep, start_index + k, expect_code[k], expect_len[k], what);
      for (int n = -16; n < descs[k].len + 16; n++) begin
        logic [7:0] want = (n >= 0 && n < expect_len[k]) ? expect_data[k][n] : 8'hA5;
        if (mem[mem_index(descs[k].addr+n)] !== want) begin
          fail($sformatf(
               "%s: OUT %0d descriptor %0d byte %0d is %02x, expected %02x",
               what,
               ep,
               k,
               n,
               mem[mem_index(
                   descs[k].addr+n
               )],
               want
               ));
          break;
        end
      end
    end
    if (out_queue[ep].size() != 0)
      fail($sformatf("%s: %0d OUT packets left", what, out_queue[ep].size()));
  endtask


  // Wait until nothing moves on the AXI ports for a while
  task automatic wait_quiet(input string what);
    int still = 0;
    longint start = cycle;
    while (still < 1000) begin
      @(posedge clk);
      if (arvalid || awvalid || wvalid || rvalid || bvalid || axi_reads_open != 0 || axi_writes_open != 0)
        still = 0;
      else still++;
      if (cycle - start > 100000) begin
        fail($sformatf("%s: AXI never went quiet", what));
        return;
      end
    end
  endtask

  // Completed descriptors: successes, then at least one with the given code
  task automatic check_stopped(input int out, input int ep, input int first, input int posted,
                               input int code, input int cause, input string what);
    int last = consumer(out, ep);
    int count = (last - first) & 16'hFFFF;
    bit seen = 0;
    if (halt(out, ep) !== {3'(cause), 1'b1})
      fail($sformatf("%s: halt 0x%x, expected cause %0d", what, halt(out, ep), cause));
    if (count > posted)
      fail($sformatf("%s: %0d descriptors completed of %0d", what, count, posted));
    for (int k = 0; k < count; k++) begin
      logic [31:0] status = status_log[out][ep].exists(
          first + k
      ) ? status_log[out][ep][first+k] : status_of(
          out, ep, first + k
      );
      if (status[31] !== 1'b1) fail($sformatf("%s: descriptor %0d not done", what, k));
      if (status[27:24] == 4'(code)) seen = 1;
      else if (seen && status[27:24] != 4'd3)
        fail($sformatf("%s: descriptor %0d code %0d after the stop", what, k, status[27:24]));
      else if (!seen && status[27:24] != 4'd1 && status[27:24] != 4'd2)
        fail($sformatf("%s: descriptor %0d code %0d before the stop", what, k, status[27:24]));
    end
    if (!seen) fail($sformatf("%s: no descriptor completed with code %0d", what, code));
    for (int k = count; k < posted; k++) begin
      if (status_of(out, ep, first + k) !== 32'd0)
        fail($sformatf("%s: descriptor %0d written after the stop", what, k));
    end
  endtask

  // Post IN descriptors and return what was posted
  task automatic post_in(input int ep, input int count, input int len, input longint area,
                         output desc_t descs[$], output byte streams[$][$]);
    longint addr = area;
    descs   = {};
    streams = {};
    for (int d = 0; d < count; d++) begin
      desc_t desc;
      byte   data [$];
      desc.addr = unaligned(addr);
      desc.len  = len;
      desc.eot  = (d == count - 1);
      desc.ioc  = 1;
      random_buffer(desc.addr, desc.len, data);
      descs.push_back(desc);
      streams.push_back(data);
      addr = desc.addr + desc.len + 8;
    end
    fork
      foreach (descs[d]) post(0, ep, descs[d]);
    join_none
  endtask

  // Once HALTED reads 1, every descriptor in progress has its status in memory
  task automatic wait_halt_settled(input int out, input int ep, input string what);
    int at_halt;
    longint start = cycle;
    while (halt(out, ep)[0] !== 1'b1) begin
      @(posedge clk);
      if (cycle - start > 100000) begin
        fail($sformatf("%s: never halted", what));
        return;
      end
    end
    at_halt = consumer(out, ep);
    repeat (3000) @(posedge clk);
    if (consumer(out, ep) != at_halt)
      fail($sformatf("%s: CONSUMER moved from %0d to %0d after HALTED was set", what, at_halt,
                     consumer(out, ep)));
    else $display("tb_dma: %s halted with CONSUMER %0d", what, at_halt);
  endtask

  // Clear CFG.ENABLE of an OUT endpoint while the DMA reads a packet. The
  // disable falls in packet at_packet, at its word 30, or with hold_writes
  // once the first burst, of two words, has been read and waits for its address.
  task automatic disable_in_read(input int ep, input int gap, input int at_packet,
                                 input bit hold_writes, input longint addr, input string what);
    int first = producer[1][ep];
    int released = 0;
    int whole = 1024 * at_packet;
    int kept;
    byte sent[$];
    desc_t desc;
    logic [31:0] status;

    $display("tb_dma: %s, OUT %0d", what, ep);
    for (int p = 0; p < 6; p++) begin
      byte packet[$];
      for (int n = 0; n < 1024; n++) packet.push_back(8'($urandom));
      out_queue[ep].push_back(packet);
      if (p <= at_packet) sent = {sent, packet};
    end
    desc.addr = hold_writes ? addr + 64'hF0 : unaligned(addr);
    desc.len  = 4200;
    desc.ioc  = 1;
    desc.eot  = 0;
    for (int n = -16; n < desc.len + 16; n++) mem[mem_index(desc.addr+n)] = 8'hA5;
    void_beats = 0;
    watch_lo = desc.addr & ~64'h7;
    watch_hi = desc.addr + desc.len;
    watch_bursts = 0;
    aw_hold = hold_writes;
    fork
      post(1, ep, desc);
    join_none

    // Disable in the middle of the packet's reads
    if (hold_writes) begin
      do @(posedge clk); while (!(awvalid && out_words_read[ep] == 2));
      repeat (20) @(posedge clk);
      if (out_words_read[ep] != 2 || released != 0)
        fail($sformatf("%s: %0d words read before the disable, expected the 2 of the first burst",
                       what, out_words_read[ep]));
    end else begin
      do begin
        @(posedge clk);
        if (dob_valid && dob_ready && dob_release && dob_ep == 4'(ep)) released++;
      end while (!(dob_valid && dob_ready && !dob_release && dob_ep == 4'(ep) &&
                   dob_word == 7'd30 && released == at_packet));
    end
    @(negedge clk);
    out_cfg[32*ep] = 1'b0;
    repeat (gap) @(negedge clk);
    out_cfg[32*ep] = 1'b1;
    aw_hold = 0;

    // Commit a short packet at once after the enable
    repeat (2) @(negedge clk);
    begin
      byte packet[$];
      for (int n = 0; n < 300; n++) packet.push_back(8'($urandom));
      out_queue[ep].push_back(packet);
    end

    wait_halt_settled(1, ep, what);
    wait_quiet(what);
    wait fork;
    check_stopped(1, ep, first, 1, 3, 4, what);

    // Count the whole packets only. Bytes read before the disable may be
    // written, and the rest of the void packet leaves memory untouched.
    kept = whole + 8 * out_words_read[ep];
    $display("tb_dma: %s, %0d bytes read before the disable, %0d void beats", what, kept,
             void_beats);
    status = status_of(1, ep, first);
    if (status[23:0] !== 24'(whole))
      fail($sformatf("%s: aborted descriptor holds %0d bytes, expected %0d", what, status[23:0],
                     whole));
    if (!hold_writes && void_beats == 0) fail($sformatf("%s: no write beat without strobes", what));
    if (hold_writes && watch_bursts != 1)
      fail($sformatf("%s: %0d bursts written, expected the first one only", what, watch_bursts));
    for (int n = -16; n < desc.len + 16; n++) begin
      logic [7:0] want = (n >= 0 && n < kept) ? sent[n] : 8'hA5;
      if (mem[mem_index(desc.addr+n)] !== want) begin
        fail($sformatf("%s: byte %0d is %02x, expected %02x (%0d bytes read)", what, n,
                       mem[mem_index(desc.addr+n)], want, kept));
        break;
      end
    end

    // The new packet lands whole in the next descriptor
    command(1, ep, 5'b00010);
    if (out_queue[ep].size() != 1)
      fail($sformatf("%s: %0d OUT packets held, expected the new one", what, out_queue[ep].size()));
    begin
      byte fresh[$] = out_queue[ep][0];
      desc_t next;
      next.addr = unaligned(addr + 64'h2000);
      next.len  = 1000;
      next.ioc  = 1;
      next.eot  = 0;
      for (int n = -16; n < next.len + 16; n++) mem[mem_index(next.addr+n)] = 8'hA5;
      post(1, ep, next);
      wait_consumer(1, ep, first + 2, what);
      repeat (50) @(posedge clk);
      check_status(1, ep, first + 1, 2, 300, {what, ", new packet"});
      for (int n = -16; n < next.len + 16; n++) begin
        logic [7:0] want = (n >= 0 && n < 300) ? fresh[n] : 8'hA5;
        if (mem[mem_index(next.addr+n)] !== want) begin
          fail($sformatf("%s: new packet byte %0d is %02x, expected %02x", what, n,
                         mem[mem_index(next.addr+n)], want));
          break;
        end
      end
      if (out_queue[ep].size() != 0) fail($sformatf("%s: new packet not released", what));
    end
    run_out(ep, 6, 3, addr + 64'h4000, {what, ", then full packets"});
  endtask

  task automatic test_out_disable();
    out_disable_model = 1;
    disable_in_read(1, 1, 0, 0, HIGH + 64'h8_0000, "disable and enable again at once");
    disable_in_read(3, 40, 0, 0, HIGH + 64'hA_0000, "disable for 40 cycles");
    disable_in_read(3, 1, 1, 0, HIGH + 64'hC_0000, "disable in the second packet");
    disable_in_read(1, 20, 0, 1, HIGH + 64'hE_0000, "disable with the first burst unsent");
  endtask

  task automatic test_abort();
    desc_t descs[$];
    byte streams[$][$];
    desc_t rest[$];
    byte rest_streams[$][$];
    packet_t expected[$];
    int first = producer[0][1];
    int snapshot;
    int done;
    int reads_before;

    $display("tb_dma: abort an IN ring in mid-transfer");
    post_in(1, 8, 3000, HIGH + 64'h1_0000, descs, streams);
    while (in_packets[1].size() < 4) @(posedge clk);
    command(0, 1, 5'b00001);
    wait_halt_settled(0, 1, "IN abort");
    wait_quiet("IN abort");
    wait fork;
    check_stopped(0, 1, first, 8, 3, 4, "IN abort");
    reads_before = bursts_read;
    repeat (2000) @(posedge clk);
    if (bursts_read != reads_before) fail("IN abort: reads after the ring stopped");

    $display("tb_dma: clear the halt and finish the ring");
    done = (consumer(0, 1) - first) & 16'hFFFF;
    for (int d = done; d < 8; d++) begin
      rest.push_back(descs[d]);
      rest_streams.push_back(streams[d]);
    end
    expect_in_packets(rest, rest_streams, 1024, expected);
    snapshot = in_packets[1].size();
    command(0, 1, 5'b00010);
    wait_consumer(0, 1, first + 8, "IN after abort");
    repeat (50) @(posedge clk);
    for (int d = done; d < 8; d++) check_status(0, 1, first + d, 1, descs[d].len, "IN after abort");
    compare_in(1, snapshot, expected, "IN after abort");
    if (halt(0, 1) !== 4'd0) fail("IN after abort: ring still halted");

    $display("tb_dma: abort an OUT ring in mid-transfer");
    begin
      int out_first = producer[1][1];
      longint addr = HIGH + 64'h8_0000;
      for (int p = 0; p < 24; p++) begin
        byte packet[$];
        for (int n = 0; n < 1024; n++) packet.push_back(8'($urandom));
        out_queue[1].push_back(packet);
      end
      for (int k = 0; k < 6; k++) begin
        desc_t desc;
        desc.addr = unaligned(addr);
        desc.len  = 4000;
        desc.ioc  = 1;
        desc.eot  = 0;
        fork
          post(1, 1, desc);
        join_none
        addr = desc.addr + desc.len + 8;
      end
      while (((consumer(1, 1) - out_first) & 16'hFFFF) < 2) @(posedge clk);
      command(1, 1, 5'b00001);
      wait_halt_settled(1, 1, "OUT abort");
      wait_quiet("OUT abort");
      wait fork;
      check_stopped(1, 1, out_first, 6, 3, 4, "OUT abort");
      out_queue[1] = {};
      command(1, 1, 5'b00010);
    end

    $display("tb_dma: link down stops both directions");
    begin
      int in_first = producer[0][2];
      int out_first = producer[1][3];
      longint addr = HIGH + 64'hA_0000;
      post_in(2, 4, 3000, HIGH + 64'h4_0000, descs, streams);
      for (int p = 0; p < 16; p++) begin
        byte packet[$];
        for (int n = 0; n < 1024; n++) packet.push_back(8'($urandom));
        out_queue[3].push_back(packet);
      end
      for (int k = 0; k < 4; k++) begin
        desc_t desc;
        desc.addr = unaligned(addr);
        desc.len  = 4000;
        desc.ioc  = 0;
        desc.eot  = 0;
        fork
          post(1, 3, desc);
        join_none
        addr = desc.addr + desc.len + 8;
      end
      while (in_packets[2].size() < snapshot + 2 && ((consumer(
          1, 3
      ) - out_first) & 16'hFFFF) < 1)
      @(posedge clk);
      repeat (200) @(posedge clk);
      @(posedge clk);
      ev_down <= 1;
      @(posedge clk);
      ev_down <= 0;
      wait_quiet("link down");
      wait fork;
      check_stopped(0, 2, in_first, 4, 3, 4, "link down IN");
      check_stopped(1, 3, out_first, 4, 3, 4, "link down OUT");
    end
  endtask

  task automatic check_detail(input logic [31:0] seen, input logic [31:0] expected,
                              input string what);
    if (seen !== expected) fail($sformatf("%s: detail %h, expected %h", what, seen, expected));
    else $display("tb_dma: %s detail %h", what, seen);
  endtask

  // Post one IN descriptor and remember its bytes
  task automatic post_one_in(input int ep, input longint addr, input int len, input bit eot,
                             output desc_t desc, output byte data[$]);
    desc.addr = addr;
    desc.len  = len;
    desc.eot  = eot;
    desc.ioc  = 0;
    random_buffer(desc.addr, desc.len, data);
    post(0, ep, desc);
  endtask

  task automatic test_park();
    desc_t descs[$];
    byte streams[$][$];
    packet_t expected[$];
    desc_t desc;
    byte data[$];
    int first;
    int start_index;

    $display("tb_dma: a partly filled IN packet leaves the channel to other rings");
    first = in_packets[1].size();
    start_index = producer[0][1];
    post_one_in(1, HIGH + 64'h5_0003, 300, 0, desc, data);
    descs.push_back(desc);
    streams.push_back(data);
    wait_consumer(0, 1, start_index + 1, "first part of the packet");
    run_in(2, 6, 1500, HIGH + 64'h6_0000, "IN ring served while IN 1 waits");
    if (in_packets[1].size() != first) fail("the partial packet was committed early");
    post_one_in(1, HIGH + 64'h5_1005, 900, 1, desc, data);
    descs.push_back(desc);
    streams.push_back(data);
    wait_consumer(0, 1, start_index + 2, "rest of the packet");
    repeat (200) @(posedge clk);
    expect_in_packets(descs, streams, 1024, expected);
    compare_in(1, first, expected, "parked packet");
    check_status(0, 1, start_index, 1, 300, "parked packet");
    check_status(0, 1, start_index + 1, 1, 900, "parked packet");

    $display("tb_dma: an OUT ring that waits for the host leaves the channel to a ring with data");
    begin
      desc_t big;
      byte sent[$];
      byte packet[$];
      int out_first = producer[1][1];
      big.addr = HIGH + 64'hC_0003;
      big.len  = 4096;
      big.ioc  = 0;
      big.eot  = 0;
      for (int n = 0; n < 4096; n++) mem[mem_index(big.addr+n)] = 8'hA5;
      for (int p = 0; p < 2; p++) begin
        packet = {};
        for (int n = 0; n < 1024; n++) packet.push_back(8'($urandom));
        sent = {sent, packet};
        out_queue[1].push_back(packet);
      end
      post(1, 1, big);
      while (out_queue[1].size() != 0) @(posedge clk);
      repeat (200) @(posedge clk);
      run_out(3, 6, 4, HIGH + 64'hD_0000, "OUT ring served while OUT 1 waits");
      if (consumer(1, 1) != out_first) fail("the waiting OUT descriptor completed early");
      packet = {};
      for (int n = 0; n < 700; n++) packet.push_back(8'($urandom));
      sent = {sent, packet};
      out_queue[1].push_back(packet);
      wait_consumer(1, 1, out_first + 1, "parked OUT descriptor");
      repeat (50) @(posedge clk);
      check_status(1, 1, out_first, 2, 2748, "parked OUT descriptor");
      foreach (sent[n])
      if (mem[mem_index(big.addr+n)] !== sent[n]) begin
        fail($sformatf("parked OUT descriptor: byte %0d is %02x, expected %02x", n,
                       mem[mem_index(big.addr+n)], sent[n]));
        break;
      end
    end

    $display("tb_dma: an abort completes a parked OUT descriptor with its length");
    begin
      desc_t big;
      desc_t next;
      byte sent[$];
      byte packet[$];
      int out_first = producer[1][1];
      int pulses = done_pulses[1][1];
      big.addr = HIGH + 64'hE_0005;
      big.len  = 4096;
      big.ioc  = 1;
      big.eot  = 0;
      for (int n = 0; n < 4096; n++) mem[mem_index(big.addr+n)] = 8'h5A;
      packet = {};
      for (int n = 0; n < 1024; n++) packet.push_back(8'($urandom));
      out_queue[1].push_back(packet);
      post(1, 1, big);
      while (out_queue[1].size() != 0) @(posedge clk);
      repeat (200) @(posedge clk);
      run_out(3, 4, 2, HIGH + 64'hF_0000, "OUT ring served while OUT 1 is parked");
      if (consumer(1, 1) != out_first) fail("the parked OUT descriptor completed early");
      command(1, 1, 5'b00001);
      wait_halt_settled(1, 1, "abort of a parked OUT descriptor");
      if (halt(1, 1) !== 4'b1001)
        fail($sformatf("abort of a parked OUT descriptor: halt 0x%x, expected cause 4", halt(1, 1)));
      if (consumer(1, 1) != ((out_first + 1) & 16'hFFFF))
        fail($sformatf("abort of a parked OUT descriptor: CONSUMER %0d, expected %0d",
                       consumer(1, 1), out_first + 1));
      check_status(1, 1, out_first, 3, 1024, "aborted parked OUT descriptor");
      if (done_pulses[1][1] != pulses + 1)
        fail("aborted parked OUT descriptor: no completion interrupt for its IOC");
      command(1, 1, 5'b00010);
      next.addr = HIGH + 64'hE_2003;
      next.len  = 2048;
      next.ioc  = 0;
      next.eot  = 0;
      packet = {};
      for (int n = 0; n < 300; n++) packet.push_back(8'($urandom));
      out_queue[1].push_back(packet);
      post(1, 1, next);
      wait_consumer(1, 1, out_first + 2, "OUT descriptor after the aborted parked one");
      repeat (50) @(posedge clk);
      check_status(1, 1, out_first + 1, 2, 300, "OUT descriptor after the aborted parked one");
      foreach (packet[n])
      if (mem[mem_index(next.addr+n)] !== packet[n]) begin
        fail($sformatf("packet after the abort: byte %0d is %02x, expected %02x", n,
                       mem[mem_index(next.addr+n)], packet[n]));
        break;
      end
      if (mem[mem_index(big.addr+1024)] !== 8'h5A)
        fail("the aborted parked descriptor's buffer was written past its length");
    end

    $display("tb_dma: an abort drops a parked packet");
    first = in_packets[1].size();
    start_index = producer[0][1];
    post_one_in(1, HIGH + 64'h5_2001, 100, 0, desc, data);
    wait_consumer(0, 1, start_index + 1, "packet to drop");
    repeat (50) @(posedge clk);
    command(0, 1, 5'b00001);
    repeat (50) @(posedge clk);
    if (halt(0, 1) !== 4'b0000) fail($sformatf("abort of a waiting ring halted it: 0x%x", halt(0, 1)));
    descs = {};
    streams = {};
    post_one_in(1, HIGH + 64'h5_3002, 50, 1, desc, data);
    descs.push_back(desc);
    streams.push_back(data);
    wait_consumer(0, 1, start_index + 2, "packet after the abort");
    repeat (200) @(posedge clk);
    expect_in_packets(descs, streams, 1024, expected);
    compare_in(1, first, expected, "packet after the abort");
  endtask

  // A new SETUP completes the EP0 descriptors queued before it and leaves the rings running
  task automatic test_setup();
    desc_t desc;
    byte data[$];
    byte packet[$];
    int in_first;
    int out_first;
    int packets_at_setup;
    bit held_commit;
    packet_t expected[$];
    desc_t descs[$];
    byte streams[$][$];

    setup_ring(0, 0, HIGH + 64'h2_0000, 3, 64);
    setup_ring(1, 0, HIGH + 64'h2_1000, 3, 64);
    repeat (10) @(posedge clk);

    $display("tb_dma: EP0 IN descriptors in progress and queued when a SETUP arrives");
    host_reads_in = 0;
    in_first = producer[0][0];
    for (int d = 0; d < 5; d++) post_one_in(0, HIGH + 64'h2_2000 + 64'(d * 300), 100, 0, desc, data);
    post_one_in(0, HIGH + 64'h2_3000, 0, 1, desc, data);
    while (in_packets[0].size() < in_slots) @(posedge clk);
    repeat (300) @(posedge clk);

    $display("tb_dma: EP0 OUT descriptor parked and two queued");
    out_first = producer[1][0];
    for (int d = 0; d < 3; d++) begin
      desc.addr = HIGH + 64'h2_4000 + 64'(d * 512);
      desc.len = 256;
      desc.ioc = 0;
      desc.eot = 0;
      post(1, 0, desc);
    end
    packet = {};
    for (int n = 0; n < 64; n++) packet.push_back(8'($urandom));
    out_queue[0].push_back(packet);
    while (out_queue[0].size() != 0) @(posedge clk);
    repeat (300) @(posedge clk);
    run_out(3, 2, 1, HIGH + 64'h2_8000, "OUT ring served while EP0 OUT is parked");

    @(negedge clk);
    held_commit = dib_valid && dib_commit && !dib_ready && dib_ep == 0;
    setup_valid = 1;
    @(posedge clk);
    #0.1 setup_valid = 0;
    packets_at_setup = in_packets[0].size();

    wait_consumer(0, 0, in_first + 6, "EP0 IN after the SETUP");
    wait_consumer(1, 0, out_first + 3, "EP0 OUT after the SETUP");
    repeat (100) @(posedge clk);
    for (int d = 0; d < 2; d++) check_status(0, 0, in_first + d, 1, 100, "EP0 IN moved before the SETUP");
    check_status(0, 0, in_first + 2, 3, 56, "EP0 IN in progress at the SETUP");
    for (int d = 3; d < 6; d++) check_status(0, 0, in_first + d, 3, 0, "EP0 IN queued before the SETUP");
    check_status(1, 0, out_first, 3, 64, "EP0 OUT parked at the SETUP");
    for (int d = 1; d < 3; d++) check_status(1, 0, out_first + d, 3, 0, "EP0 OUT queued before the SETUP");
    if (halt(0, 0) !== 4'd0 || halt(1, 0) !== 4'd0)
      fail($sformatf("a SETUP halted an EP0 ring: IN 0x%x OUT 0x%x", halt(0, 0), halt(1, 0)));
    if (in_packets[0].size() != packets_at_setup + int'(held_commit))
      fail($sformatf("%0d EP0 IN packets committed after the SETUP", in_packets[0].size() -
                     packets_at_setup));

    $display("tb_dma: the EP0 rings serve the new request");
    host_reads_in = 1;
    packets_at_setup = in_packets[0].size();
    post_one_in(0, HIGH + 64'h2_5003, 40, 1, desc, data);
    descs.push_back(desc);
    streams.push_back(data);
    wait_consumer(0, 0, in_first + 7, "EP0 IN data stage of the new request");
    repeat (100) @(posedge clk);
    check_status(0, 0, in_first + 6, 1, 40, "EP0 IN data stage of the new request");
    expect_in_packets(descs, streams, 64, expected);
    compare_in(0, packets_at_setup, expected, "EP0 IN data stage of the new request");
    desc.addr = HIGH + 64'h2_6001;
    desc.len = 256;
    desc.ioc = 0;
    desc.eot = 0;
    post(1, 0, desc);
    packet = {};
    for (int n = 0; n < 20; n++) packet.push_back(8'($urandom));
    out_queue[0].push_back(packet);
    wait_consumer(1, 0, out_first + 4, "EP0 OUT data stage of the new request");
    repeat (50) @(posedge clk);
    check_status(1, 0, out_first + 3, 2, 20, "EP0 OUT data stage of the new request");
    foreach (packet[n])
    if (mem[mem_index(desc.addr+n)] !== packet[n]) begin
      fail($sformatf("EP0 OUT after the SETUP: byte %0d is %02x, expected %02x", n,
                     mem[mem_index(desc.addr+n)], packet[n]));
      break;
    end
  endtask

  // Takes of a ring's head while its buffer cannot move a packet and another ring has work,
  // and IN 1 let go with its head queued while its buffer was full
  int in_unready_takes = 0, out_unready_takes = 0, in_handovers = 0;
  always @(posedge clk) begin
    if (u_dma.in_desc_take && u_dma.in_desc_ep == 4'd1 && !epb_in_space[1] &&
        producer[0][2] != consumer(0, 2))
      in_unready_takes++;
    if (u_dma.in_release && u_dma.in_desc_ep == 4'd1 && u_dma.u_desc.g_chan[0].u_chan.untaken &&
        in_free[1] == 0)
      in_handovers++;
    if (u_dma.out_desc_take && u_dma.out_desc_ep == 4'd1 && !epb_out_avail[1] &&
        epb_out_avail[3] && producer[1][3] != consumer(1, 3))
      out_unready_takes++;
  end

  // IN 1 gets its next descriptor while its buffer is full and IN 2 has work
  task automatic handover_in(input int delay, input longint area);
    desc_t first, next, other;
    byte first_data[$], next_data[$], other_data[$];
    desc_t descs[$];
    byte streams[$][$];
    packet_t expected[$];
    int packets_1 = in_packets[1].size();
    int packets_2 = in_packets[2].size();
    int index_1 = producer[0][1];
    int index_2 = producer[0][2];
    longint start = cycle;
    string what = $sformatf("IN handover, doorbell %0d cycles after the last read", delay);

    host_reads_in = 0;
    first.addr = area + 3;
    first.len = 4096;
    first.eot = 0;
    first.ioc = 0;
    random_buffer(first.addr, first.len, first_data);
    post(0, 1, first);
    while (last_read_end < first.addr + first.len) begin
      @(posedge clk);
      if (cycle - start > 50000) begin
        fail($sformatf("%s: the last read of the first descriptor never came", what));
        return;
      end
    end

    // Queue the next descriptor of each ring, a few cycles apart
    repeat (delay) @(posedge clk);
    next.addr = area + 64'h1405;
    next.len = 584;
    next.eot = 1;
    next.ioc = 0;
    random_buffer(next.addr, next.len, next_data);
    other.addr = area + 64'h1806;
    other.len = 246;
    other.eot = 1;
    other.ioc = 0;
    random_buffer(other.addr, other.len, other_data);
    post(0, 1, next);
    repeat (2) @(posedge clk);
    post(0, 2, other);
    repeat (1500) @(posedge clk);
    host_reads_in = 1;

    wait_consumer(0, 1, index_1 + 2, what);
    wait_consumer(0, 2, index_2 + 1, what);
    repeat (200) @(posedge clk);
    check_status(0, 1, index_1, 1, first.len, what);
    check_status(0, 1, index_1 + 1, 1, next.len, what);
    check_status(0, 2, index_2, 1, other.len, what);
    descs = '{first, next};
    streams = '{first_data, next_data};
    expect_in_packets(descs, streams, 1024, expected);
    compare_in(1, packets_1, expected, what);
    descs = '{other};
    streams = '{other_data};
    expect_in_packets(descs, streams, 512, expected);
    compare_in(2, packets_2, expected, what);
    while (in_taken[1] < in_packets[1].size() || in_taken[2] < in_packets[2].size())
      @(posedge clk);
  endtask

  // OUT 1 gets its next descriptor after its packet has gone and OUT 3 has a packet
  task automatic handover_out(input int delay, input longint area);
    desc_t first, next, other;
    byte first_packet[$], next_packet[$], other_packet[$];
    int index_1 = producer[1][1];
    int index_3 = producer[1][3];
    longint start = cycle;
    string what = $sformatf("OUT handover, doorbell %0d cycles after the last write", delay);
    desc_t descs[3];
    byte packets[3][$];

    first.addr = area + 5;
    first.len = 2048;
    next.addr = area + 64'h1003;
    next.len = 1024;
    other.addr = area + 64'h1807;
    other.len = 1024;
    descs = '{first, next, other};
    foreach (descs[k]) begin
      descs[k].ioc = 0;
      descs[k].eot = 0;
      for (int n = -16; n < descs[k].len + 16; n++) mem[mem_index(descs[k].addr+n)] = 8'hA5;
    end
    for (int n = 0; n < 333; n++) first_packet.push_back(8'($urandom));
    for (int n = 0; n < 81; n++) next_packet.push_back(8'($urandom));
    for (int n = 0; n < 194; n++) other_packet.push_back(8'($urandom));
    packets = '{first_packet, next_packet, other_packet};

    out_queue[1].push_back(first_packet);
    post(1, 1, descs[0]);
    while (last_write_end < descs[0].addr + 333) begin
      @(posedge clk);
      if (cycle - start > 50000) begin
        fail($sformatf("%s: the last write of the first packet never came", what));
        return;
      end
    end

    // Queue the next descriptor of each ring, a few cycles apart
    repeat (delay) @(posedge clk);
    post(1, 1, descs[1]);
    repeat (2) @(posedge clk);
    out_queue[3].push_back(other_packet);
    post(1, 3, descs[2]);
    repeat (1500) @(posedge clk);
    out_queue[1].push_back(next_packet);

    wait_consumer(1, 1, index_1 + 2, what);
    wait_consumer(1, 3, index_3 + 1, what);
    repeat (100) @(posedge clk);
    check_status(1, 1, index_1, 2, 333, what);
    check_status(1, 1, index_1 + 1, 2, 81, what);
    check_status(1, 3, index_3, 2, 194, what);
    foreach (descs[k]) begin
      for (int n = -16; n < descs[k].len + 16; n++) begin
        logic [7:0] want = (n >= 0 && n < packets[k].size()) ? packets[k][n] : 8'hA5;
        if (mem[mem_index(descs[k].addr+n)] !== want) begin
          fail($sformatf("%s: descriptor %0d byte %0d is %02x, expected %02x", what, k, n,
                         mem[mem_index(descs[k].addr+n)], want));
          break;
        end
      end
    end
    if (out_queue[1].size() != 0 || out_queue[3].size() != 0) fail($sformatf("%s: OUT packets left", what));
  endtask

  // Two rings of one direction hand the channel over while the first waits for its buffer
  task automatic test_handover();
    int delays[6] = '{20, 50, 80, 110, 140, 170};
    foreach (delays[k]) handover_in(delays[k], HIGH + 64'h1_0000 + 64'(k) * 64'h2000);
    foreach (delays[k]) handover_out(delays[k] + 10, HIGH + 64'h8_0000 + 64'(k) * 64'h2000);
    $display("tb_dma: %0d IN and %0d OUT heads taken while their ring waited and another had work",
             in_unready_takes, out_unready_takes);
    $display("tb_dma: IN 1 let go %0d times with its head queued and its buffer full", in_handovers);
    if (in_unready_takes != 0) fail("the IN engine took a head while its endpoint had no free slot");
    if (in_handovers == 0) fail("IN 1 never let the channel go with its head queued");
    if (out_unready_takes == 0) fail("no OUT head was taken while its ring waited for a packet");
  endtask

  // IN 2 gets work while IN 1 has every fill slot full and its next descriptor queued
  task automatic hold_in(input int delay, input bit other_first, input longint area);
    desc_t first, next, other;
    byte first_data[$], next_data[$], other_data[$];
    desc_t descs[$];
    byte streams[$][$];
    packet_t expected[$];
    int packets_1 = in_packets[1].size();
    int packets_2 = in_packets[2].size();
    int index_1 = producer[0][1];
    int index_2 = producer[0][2];
    longint start = cycle;
    longint posted;
    string what = $sformatf("IN hold, doorbells %0d cycles after the last packet's first read%s",
                            delay, other_first ? ", IN 2 first" : "");

    // Fill every slot of IN 1 and keep the host away
    host_reads_in = 0;
    first.addr = area + 1;
    first.len = 1024 * in_slots;
    first.eot = 0;
    first.ioc = 0;
    random_buffer(first.addr, first.len, first_data);
    post(0, 1, first);
    while (last_read_end <= first.addr + first.len - 1024) begin
      @(posedge clk);
      if (cycle - start > 50000) begin
        fail($sformatf("%s: the reads of the last packet never came", what));
        host_reads_in = 1;
        return;
      end
    end

    // Queue the next descriptor of IN 1 and one of IN 2
    repeat (delay) @(posedge clk);
    next.addr = area + 64'h1402;
    next.len = 584;
    next.eot = 1;
    next.ioc = 0;
    random_buffer(next.addr, next.len, next_data);
    other.addr = area + 64'h1807;
    other.len = 246;
    other.eot = 1;
    other.ioc = 0;
    random_buffer(other.addr, other.len, other_data);
    if (other_first) post(0, 2, other);
    else post(0, 1, next);
    posted = cycle;
    repeat (2) @(posedge clk);
    if (other_first) post(0, 1, next);
    else post(0, 2, other);

    // IN 2 must be served while IN 1 still waits for the host
    while (consumer(0, 2) != ((index_2 + 1) & 16'hFFFF) || in_packets[2].size() == packets_2) begin
      @(posedge clk);
      if (cycle - posted > 3000) begin
        fail($sformatf("%s: IN 2 waited %0d cycles while IN 1, with no free fill slot, kept the channel",
                       what, cycle - posted));
        break;
      end
    end
    if (in_free[1] != 0) fail($sformatf("%s: IN 1 had a free slot while IN 2 was served", what));
    if (in_packets[1].size() != packets_1 + in_slots)
      fail($sformatf("%s: IN 1 sent %0d packets before the host read, expected %0d", what,
                     in_packets[1].size() - packets_1, in_slots));
    $display("tb_dma: %s: IN 2 served %0d cycles after the doorbells", what, cycle - posted);

    // Let the host read, then check both rings
    host_reads_in = 1;
    wait_consumer(0, 1, index_1 + 2, what);
    wait_consumer(0, 2, index_2 + 1, what);
    repeat (200) @(posedge clk);
    check_status(0, 1, index_1, 1, first.len, what);
    check_status(0, 1, index_1 + 1, 1, next.len, what);
    check_status(0, 2, index_2, 1, other.len, what);
    descs = '{first, next};
    streams = '{first_data, next_data};
    expect_in_packets(descs, streams, 1024, expected);
    compare_in(1, packets_1, expected, what);
    descs = '{other};
    streams = '{other_data};
    expect_in_packets(descs, streams, 512, expected);
    compare_in(2, packets_2, expected, what);
    while (in_taken[1] < in_packets[1].size() || in_taken[2] < in_packets[2].size())
      @(posedge clk);
  endtask

  // A blocked IN endpoint must not keep the channel from another IN ring
  task automatic test_hold();
    int handovers = in_handovers;
    longint area = HIGH + 64'h1_0000;
    for (int delay = 0; delay <= 320; delay += 10) begin
      hold_in(delay, 0, area);
      hold_in(delay, 1, area + 64'h2000);
      area += 64'h4000;
    end
    $display("tb_dma: IN 1 let go %0d times with its head queued and its buffer full",
             in_handovers - handovers);
    if (in_handovers == handovers) fail("IN 1 never let the channel go with its head queued");
  endtask

  // A started IN descriptor on a full endpoint must let another IN ring through
  task automatic inpark_case(input bit abort_first, input longint area);
    desc_t first, other, after;
    byte first_data[$], other_data[$], after_data[$];
    desc_t descs[$];
    byte streams[$][$];
    packet_t expected[$];
    int packets_1 = in_packets[1].size();
    int packets_2 = in_packets[2].size();
    int index_1 = producer[0][1];
    int index_2 = producer[0][2];
    longint start = cycle;
    longint posted;
    string what = abort_first ? "IN parked, then aborted" : "IN parked at a packet boundary";

    // Queue one descriptor on IN 1 longer than its fill slots, with the host away
    $display("tb_dma: %s", what);
    host_reads_in = 0;
    first.addr = area + 3;
    first.len = 1024 * (in_slots + 3) + 300;
    first.eot = 1;
    first.ioc = 1;
    random_buffer(first.addr, first.len, first_data);
    post(0, 1, first);
    while (in_packets[1].size() != packets_1 + in_slots || in_free[1] != 0) begin
      @(posedge clk);
      if (cycle - start > 50000) begin
        fail($sformatf("%s: IN 1 never filled its slots", what));
        host_reads_in = 1;
        return;
      end
    end
    repeat (200) @(posedge clk);

    // Queue a short descriptor on IN 2, which must move while IN 1 stays unread
    other.addr = area + 64'h8005;
    other.len = 777;
    other.eot = 1;
    other.ioc = 0;
    random_buffer(other.addr, other.len, other_data);
    post(0, 2, other);
    posted = cycle;
    while (consumer(0, 2) != ((index_2 + 1) & 16'hFFFF) || in_packets[2].size() == packets_2) begin
      @(posedge clk);
      if (cycle - posted > 3000) begin
        fail($sformatf("%s: IN 2 waited %0d cycles behind the started descriptor of IN 1",
                       what, cycle - posted));
        break;
      end
    end
    $display("tb_dma: %s: IN 2 served %0d cycles after its doorbell", what, cycle - posted);
    if (in_packets[1].size() != packets_1 + in_slots)
      fail($sformatf("%s: IN 1 sent %0d packets unread, expected %0d", what,
                     in_packets[1].size() - packets_1, in_slots));
    check_status(0, 2, index_2, 1, other.len, what);
    descs = '{other};
    streams = '{other_data};
    expect_in_packets(descs, streams, 512, expected);
    compare_in(2, packets_2, expected, what);

    if (abort_first) begin
      // Abort IN 1 while its descriptor is parked
      command(0, 1, 5'b00001);
      wait_consumer(0, 1, index_1 + 1, what);
      repeat (200) @(posedge clk);
      check_status(0, 1, index_1, 3, 1024 * in_slots, what);
      host_reads_in = 1;
      while (in_taken[1] < in_packets[1].size()) @(posedge clk);
      command(0, 1, 5'b00010);
      repeat (100) @(posedge clk);

      // A new descriptor on IN 1 starts at its own first byte
      after.addr = area + 64'h9001;
      after.len = 1500;
      after.eot = 1;
      after.ioc = 0;
      random_buffer(after.addr, after.len, after_data);
      packets_1 = in_packets[1].size();
      post(0, 1, after);
      wait_consumer(0, 1, index_1 + 2, what);
      repeat (200) @(posedge clk);
      check_status(0, 1, index_1 + 1, 1, after.len, what);
      descs = '{after};
      streams = '{after_data};
      expect_in_packets(descs, streams, 1024, expected);
      compare_in(1, packets_1, expected, what);
    end else begin
      // Let the host read IN 1, which must finish with every byte once
      host_reads_in = 1;
      wait_consumer(0, 1, index_1 + 1, what);
      repeat (200) @(posedge clk);
      check_status(0, 1, index_1, 1, first.len, what);
      descs = '{first};
      streams = '{first_data};
      expect_in_packets(descs, streams, 1024, expected);
      compare_in(1, packets_1, expected, what);
    end
    host_reads_in = 1;
    while (in_taken[1] < in_packets[1].size() || in_taken[2] < in_packets[2].size())
      @(posedge clk);
  endtask

  task automatic test_inpark();
    inpark_case(0, HIGH + 64'h1_0000);
    inpark_case(0, HIGH + 64'h3_0000);
  endtask

  task automatic test_inpark_abort();
    inpark_case(1, HIGH + 64'h1_0000);
  endtask

  // Raise a SETUP in the cycle in which the IN channel hands an EP0 descriptor back
  bit setup_at_park = 0;
  int setups_at_park = 0;
  always @(negedge clk) begin
    if (setup_at_park && u_dma.u_desc.g_chan[0].u_chan.park &&
        u_dma.u_desc.g_chan[0].u_chan.ep == 4'd0) begin
      setup_valid = 1;
      setup_at_park = 0;
      setups_at_park++;
    end else if (setup_valid && setups_at_park != 0 && !setup_at_park) begin
      setup_valid = 0;
    end
  end

  // A started EP0 IN descriptor on a full endpoint must let another IN ring through. A new
  // SETUP while it is handed back, or in the cycle of the hand-back, completes it as aborted
  // with the bytes it has moved, and the next data stage starts at its own first byte.
  typedef enum {
    EP0_READ,
    EP0_SETUP,
    EP0_SETUP_AT_PARK
  } ep0park_mode_t;

  task automatic ep0park_case(input ep0park_mode_t mode, input longint area);
    desc_t first, queued, other, after;
    byte first_data[$], queued_data[$], other_data[$], after_data[$];
    desc_t descs[$];
    byte streams[$][$];
    packet_t expected[$];
    int packets_0 = in_packets[0].size();
    int packets_2 = in_packets[2].size();
    int index_0 = producer[0][0];
    int index_2 = producer[0][2];
    int pulses_0 = done_pulses[0][0];
    int setups = setups_at_park;
    longint start = cycle;
    longint posted;
    string what = mode.name();

    // Queue a data stage longer than the EP0 slots, with the host away
    $display("tb_dma: EP0 hand-back, %s", what);
    host_reads_in = 0;
    first.addr = area + 5;
    first.len = 512 * (in_slots + 2) + 100;
    first.eot = 1;
    first.ioc = 1;
    random_buffer(first.addr, first.len, first_data);
    post(0, 0, first);
    if (mode != EP0_READ) begin
      queued.addr = area + 64'h4003;
      queued.len = 200;
      queued.eot = 1;
      queued.ioc = 0;
      random_buffer(queued.addr, queued.len, queued_data);
      post(0, 0, queued);
    end
    while (in_packets[0].size() != packets_0 + in_slots || in_free[0] != 0) begin
      @(posedge clk);
      if (cycle - start > 50000) begin
        fail($sformatf("%s: EP0 never filled its slots", what));
        host_reads_in = 1;
        return;
      end
    end
    repeat (200) @(posedge clk);

    // Queue a short descriptor on IN 2, which must move while EP0 stays unread
    setup_at_park = (mode == EP0_SETUP_AT_PARK);
    other.addr = area + 64'h8005;
    other.len = 777;
    other.eot = 1;
    other.ioc = 0;
    random_buffer(other.addr, other.len, other_data);
    post(0, 2, other);
    posted = cycle;
    while (consumer(0, 2) != ((index_2 + 1) & 16'hFFFF) || in_packets[2].size() == packets_2) begin
      @(posedge clk);
      if (cycle - posted > 3000) begin
        fail($sformatf("%s: IN 2 waited %0d cycles behind the started EP0 descriptor",
                       what, cycle - posted));
        setup_at_park = 0;
        host_reads_in = 1;
        return;
      end
    end
    $display("tb_dma: %s: IN 2 served %0d cycles after its doorbell", what, cycle - posted);
    if (in_packets[0].size() != packets_0 + in_slots)
      fail($sformatf("%s: EP0 sent %0d packets unread, expected %0d", what,
                     in_packets[0].size() - packets_0, in_slots));
    check_status(0, 2, index_2, 1, other.len, what);
    descs = '{other};
    streams = '{other_data};
    expect_in_packets(descs, streams, 512, expected);
    compare_in(2, packets_2, expected, what);

    if (mode == EP0_READ) begin
      // Let the host read EP0, which must finish with every byte once
      host_reads_in = 1;
      wait_consumer(0, 0, index_0 + 1, what);
      repeat (200) @(posedge clk);
      check_status(0, 0, index_0, 1, first.len, what);
      descs = '{first};
      streams = '{first_data};
      expect_in_packets(descs, streams, 512, expected);
      compare_in(0, packets_0, expected, what);
      return;
    end

    // End the control transfer with a new SETUP
    if (mode == EP0_SETUP) begin
      @(negedge clk);
      setup_valid = 1;
      @(posedge clk);
      #0.1 setup_valid = 0;
    end else if (setups_at_park == setups) begin
      fail($sformatf("%s: the EP0 descriptor was never handed back", what));
      setup_at_park = 0;
      host_reads_in = 1;
      return;
    end
    wait_consumer(0, 0, index_0 + 2, what);
    repeat (200) @(posedge clk);
    check_status(0, 0, index_0, 3, 512 * in_slots, what);
    check_status(0, 0, index_0 + 1, 3, 0, what);
    if (done_pulses[0][0] != pulses_0 + 1)
      fail($sformatf("%s: %0d EP0 IN completion pulses, expected 1", what,
                     done_pulses[0][0] - pulses_0));
    if (halt(0, 0) !== 4'd0) fail($sformatf("%s: the SETUP halted EP0 IN: 0x%x", what, halt(0, 0)));

    // The next data stage starts at its own first byte
    host_reads_in = 1;
    after.addr = area + 64'h9001;
    after.len = 700;
    after.eot = 1;
    after.ioc = 0;
    random_buffer(after.addr, after.len, after_data);
    packets_0 = in_packets[0].size();
    post(0, 0, after);
    wait_consumer(0, 0, index_0 + 3, what);
    repeat (200) @(posedge clk);
    check_status(0, 0, index_0 + 2, 1, after.len, what);
    descs = '{after};
    streams = '{after_data};
    expect_in_packets(descs, streams, 512, expected);
    compare_in(0, packets_0, expected, what);
    while (in_taken[0] < in_packets[0].size() || in_taken[2] < in_packets[2].size())
      @(posedge clk);
  endtask

  task automatic test_ep0park();
    setup_ring(0, 0, HIGH + 64'h5_0000, 3, 512);
    ep0_flush_model = 1;
    repeat (10) @(posedge clk);
    ep0park_case(EP0_READ, HIGH + 64'h6_0000);
    if (errors == 0) ep0park_case(EP0_SETUP, HIGH + 64'h8_0000);
    if (errors == 0) ep0park_case(EP0_SETUP_AT_PARK, HIGH + 64'hA_0000);
  endtask

  // ---------------------------------------------------------------------
  // Hand-back races of the IN channel
  // ---------------------------------------------------------------------

  // Count the cycles that make each race, so a test fails when timing drifts off it
  int release_fetch_in = 0;
  int release_fetch_out = 0;
  int park_abort_hits = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dma.u_desc.g_chan[0].u_chan.release_now && u_dma.u_desc.g_chan[0].u_chan.fetch_allowed)
        release_fetch_in++;
      if (u_dma.u_desc.g_chan[1].u_chan.release_now && u_dma.u_desc.g_chan[1].u_chan.fetch_allowed)
        release_fetch_out++;
      if (u_dma.u_desc.in_park && u_dma.u_desc.abort_ring[u_dma.u_desc.g_chan[0].u_chan.ep_q])
        park_abort_hits++;
    end
  end

  // Fill IN 1's slots with the host away, so its started descriptor waits
  task automatic fill_in1(input longint area, input int len, output desc_t first,
                          output byte first_data[$]);
    longint start = cycle;
    int packets_1 = in_packets[1].size();
    host_reads_in = 0;
    first.addr = area + 3;
    first.len = len;
    first.eot = 1;
    first.ioc = 1;
    random_buffer(first.addr, first.len, first_data);
    post(0, 1, first);
    while (in_packets[1].size() != packets_1 + in_slots || in_free[1] != 0) begin
      @(posedge clk);
      if (cycle - start > 50000) begin
        fail("IN 1 never filled its slots");
        return;
      end
    end
    repeat (200) @(posedge clk);
  endtask

  // Clear IN 1's halt and reuse the ring from CONSUMER with a new descriptor
  task automatic reuse_in1(input longint area, input string what);
    desc_t after;
    byte after_data[$];
    desc_t descs[$];
    byte streams[$][$];
    packet_t expected[$];
    int packets_1;
    after.addr = area + 64'h9001; after.len = 5000; after.eot = 1; after.ioc = 0;
    random_buffer(after.addr, after.len, after_data);
    producer[0][1] = consumer(0, 1);
    packets_1 = in_packets[1].size();
    command(0, 1, 5'b00010);
    repeat (100) @(posedge clk);
    post(0, 1, after);
    wait_consumer(0, 1, producer[0][1], what);
    repeat (300) @(posedge clk);
    check_status(0, 1, producer[0][1] - 1, 1, after.len, what);
    descs = '{after};
    streams = '{after_data};
    expect_in_packets(descs, streams, 1024, expected);
    compare_in(1, packets_1, expected, what);
  endtask

  // Hand-back of IN 1 in the cycle the channel would start its next fetch
  task automatic test_fetch_race();
    desc_t first, d1, d2, other;
    byte first_data[$], d1_data[$], d2_data[$], other_data[$];
    desc_t descs[$];
    byte streams[$][$];
    packet_t expected[$];
    longint area = HIGH + 64'h1_0000;
    int index_1 = producer[0][1];
    int index_2 = producer[0][2];
    int packets_1 = in_packets[1].size();
    int packets_2 = in_packets[2].size();
    longint posted;
    $display("tb_dma: hand-back in the cycle of a fetch start");
    fill_in1(area, 1024 * (in_slots + 3) + 300, first, first_data);
    d1.addr = area + 64'h8003; d1.len = 2000; d1.eot = 1; d1.ioc = 1;
    d2.addr = area + 64'h9005; d2.len = 1500; d2.eot = 1; d2.ioc = 1;
    other.addr = area + 64'hA007; other.len = 777; other.eot = 1; other.ioc = 1;
    random_buffer(d1.addr, d1.len, d1_data);
    random_buffer(d2.addr, d2.len, d2_data);
    random_buffer(other.addr, other.len, other_data);
    post(0, 1, d1);
    post(0, 1, d2);
    post(0, 2, other);
    posted = cycle;
    while (consumer(0, 2) != ((index_2 + 1) & 16'hFFFF) && cycle - posted < 5000) @(posedge clk);
    repeat (500) @(posedge clk);
    if (release_fetch_in == 0) fail("fetch race: the hand-back never met a fetch start");
    check_status(0, 2, index_2, 1, other.len, "fetch race, IN 2");
    descs = '{other};
    streams = '{other_data};
    expect_in_packets(descs, streams, 512, expected);
    compare_in(2, packets_2, expected, "fetch race, IN 2");
    host_reads_in = 1;
    wait_consumer(0, 1, index_1 + 3, "fetch race, IN 1");
    repeat (200) @(posedge clk);
    check_status(0, 1, index_1, 1, first.len, "fetch race, IN 1 first");
    check_status(0, 1, index_1 + 1, 1, d1.len, "fetch race, IN 1 second");
    check_status(0, 1, index_1 + 2, 1, d2.len, "fetch race, IN 1 third");
    descs = '{first, d1, d2};
    streams = '{first_data, d1_data, d2_data};
    expect_in_packets(descs, streams, 1024, expected);
    compare_in(1, packets_1, expected, "fetch race, IN 1");
  endtask

  // Abort of IN 1 around the cycle its descriptor is handed back, then the ring reused
  task automatic test_abort_handback();
    desc_t first, other;
    byte first_data[$], other_data[$];
    longint area = HIGH + 64'h1_0000;
    int index_1 = producer[0][1];
    int index_2 = producer[0][2];
    int offset = 0;
    int base;
    logic [31:0] ctrl;
    void'($value$plusargs("offset=%d", offset));
    $display("tb_dma: abort around the hand-back, command offset %0d", offset);
    fill_in1(area, 1024 * (in_slots + 3) + 300, first, first_data);
    other.addr = area + 64'h8005; other.len = 777; other.eot = 1; other.ioc = 0;
    random_buffer(other.addr, other.len, other_data);

    // Write IN 2's descriptor, then ring its doorbell and abort IN 1 by hand
    base = mem_index(desc_address(0, 2, producer[0][2]));
    ctrl = (other.len & 24'hFFFFFF) | (other.eot << 25);
    for (int b = 0; b < 8; b++) mem[base+b] = 8'(other.addr >> (8 * b));
    for (int b = 0; b < 4; b++) mem[base+8+b] = 8'(ctrl >> (8 * b));
    for (int b = 0; b < 4; b++) mem[base+12+b] = 8'h00;
    producer[0][2]++;
    register_port.get(1);
    @(posedge clk);
    doorbell_valid <= 1;
    doorbell_in <= 1;
    doorbell_ep <= 4'd2;
    doorbell_value <= 32'(producer[0][2]);
    cmd_in <= 1;
    cmd_ep <= 4'd1;
    cmd_bits <= 5'b00001;
    // Drive each request once a cycle, so that no two assignments of one cycle race
    for (int step = 0; step < 4; step++) begin
      cmd_valid <= (offset == step);
      @(posedge clk);
      doorbell_valid <= 0;
    end
    cmd_valid <= 0;
    register_port.put(1);
    repeat (3000) @(posedge clk);
    if (offset == 1 && park_abort_hits == 0) fail("abort hand-back: the abort missed the hand-back cycle");
    if (consumer(0, 1) != index_1 + 1)
      fail($sformatf("abort hand-back: handed-back descriptor not completed, CONSUMER %0d",
                     consumer(0, 1)));
    else check_status(0, 1, index_1, 3, 1024 * in_slots, "abort hand-back");
    check_status(0, 2, index_2, 1, other.len, "abort hand-back, IN 2");
    host_reads_in = 1;
    while (in_taken[1] < in_packets[1].size() || in_taken[2] < in_packets[2].size()) @(posedge clk);

    reuse_in1(area, "abort hand-back, reuse");
  endtask

  // Descriptor with EOT that ends on a packet boundary, its zero-length packet waiting for a slot
  task automatic test_zlp_handback();
    desc_t first, other;
    byte first_data[$], other_data[$];
    desc_t descs[$];
    byte streams[$][$];
    packet_t expected[$];
    longint area = HIGH + 64'h1_0000;
    int index_1 = producer[0][1];
    int index_2 = producer[0][2];
    int packets_1 = in_packets[1].size();
    int packets_2 = in_packets[2].size();
    longint posted;
    $display("tb_dma: hand-back before a zero-length packet");
    fill_in1(area, 1024 * in_slots, first, first_data);
    other.addr = area + 64'h8005; other.len = 777; other.eot = 1; other.ioc = 0;
    random_buffer(other.addr, other.len, other_data);
    post(0, 2, other);
    posted = cycle;
    while (consumer(0, 2) != ((index_2 + 1) & 16'hFFFF)) begin
      @(posedge clk);
      if (cycle - posted > 3000) begin
        fail($sformatf("zlp hand-back: IN 2 waited %0d cycles behind IN 1's zero-length packet",
                       cycle - posted));
        break;
      end
    end
    descs = '{other};
    streams = '{other_data};
    expect_in_packets(descs, streams, 512, expected);
    compare_in(2, packets_2, expected, "zlp hand-back, IN 2");
    host_reads_in = 1;
    wait_consumer(0, 2, index_2 + 1, "zlp hand-back, IN 2");
    wait_consumer(0, 1, index_1 + 1, "zlp hand-back, IN 1");
    repeat (200) @(posedge clk);
    check_status(0, 1, index_1, 1, first.len, "zlp hand-back, IN 1");
    descs = '{first};
    streams = '{first_data};
    expect_in_packets(descs, streams, 1024, expected);
    compare_in(1, packets_1, expected, "zlp hand-back, IN 1");
  endtask

  // Fetch error on the fetch again of a handed-back descriptor, then the ring reused
  task automatic test_handback_fetch_error();
    desc_t first, other;
    byte first_data[$], other_data[$];
    longint area = HIGH + 64'h1_0000;
    int index_1 = producer[0][1];
    longint start;
    $display("tb_dma: fetch error after a hand-back");
    fill_in1(area, 1024 * (in_slots + 3) + 300, first, first_data);
    other.addr = area + 64'h8005; other.len = 777; other.eot = 1; other.ioc = 0;
    random_buffer(other.addr, other.len, other_data);
    post(0, 2, other);
    wait_consumer(0, 2, producer[0][2], "hand-back fetch error, IN 2");
    // Fail the fetch of the first half and leave the status word writable
    err_lo = desc_address(0, 1, index_1);
    err_hi = err_lo + 8;
    host_reads_in = 1;
    start = cycle;
    while (halt(0, 1) !== 4'b0011 && cycle - start < 20000) @(posedge clk);
    if (halt(0, 1) !== 4'b0011) fail($sformatf("hand-back fetch error: halt 0x%x, expected 0x3", halt(0, 1)));
    err_lo = -1;
    err_hi = -1;
    while (in_taken[1] < in_packets[1].size()) @(posedge clk);
    repeat (200) @(posedge clk);
    if (consumer(0, 1) != index_1 + 1)
      fail($sformatf("hand-back fetch error: handed-back descriptor not completed, CONSUMER %0d",
                     consumer(0, 1)));
    else check_status(0, 1, index_1, 3, 1024 * in_slots, "hand-back fetch error");

    reuse_in1(area, "hand-back fetch error, reuse");
  endtask

  // An IN stream load of IN 3 in the hand-back cycle of IN 1, forced at the restart unit,
  // because the unit testbench has no stream protocol to time one there
  bit force_load = 0;
  int forced_loads = 0;
  always @(negedge clk) begin
    if (force_load && u_dma.u_desc.in_park && forced_loads == 0) begin
      force u_dma.u_desc.u_restart.ring_load_valid = 1'b1;
      force u_dma.u_desc.u_restart.ring_load_id = 5'd3;
      force u_dma.u_desc.u_restart.ring_load_offset = 24'd0;
      forced_loads++;
      @(negedge clk);
      release u_dma.u_desc.u_restart.ring_load_valid;
      release u_dma.u_desc.u_restart.ring_load_id;
      release u_dma.u_desc.u_restart.ring_load_offset;
    end
  end

  task automatic test_load_handback();
    desc_t first, other;
    byte first_data[$], other_data[$];
    desc_t descs[$];
    byte streams[$][$];
    packet_t expected[$];
    longint area = HIGH + 64'h1_0000;
    int index_1 = producer[0][1];
    int packets_1 = in_packets[1].size();
    $display("tb_dma: stream load of IN 3 in the hand-back cycle of IN 1");
    force_load = 1;
    fill_in1(area, 1024 * (in_slots + 3) + 300, first, first_data);
    other.addr = area + 64'h8005; other.len = 777; other.eot = 1; other.ioc = 0;
    random_buffer(other.addr, other.len, other_data);
    post(0, 2, other);
    wait_consumer(0, 2, producer[0][2], "load hand-back, IN 2");
    if (forced_loads != 1) fail($sformatf("load hand-back: %0d loads forced, expected 1", forced_loads));
    host_reads_in = 1;
    wait_consumer(0, 1, index_1 + 1, "load hand-back, IN 1");
    repeat (300) @(posedge clk);
    check_status(0, 1, index_1, 1, first.len, "load hand-back, IN 1");
    descs = '{first};
    streams = '{first_data};
    expect_in_packets(descs, streams, 1024, expected);
    compare_in(1, packets_1, expected, "load hand-back, IN 1");
  endtask

  // The OUT channel parks OUT 1 in the cycle it would start a fetch
  task automatic test_out_fetch_race();
    desc_t d0, d1, d2, o;
    byte packet[$];
    longint area = HIGH + 64'h8_0000;
    int index_3 = producer[1][3];
    $display("tb_dma: OUT park in the cycle of a fetch start");
    d0.addr = area; d0.len = 3000; d0.ioc = 1; d0.eot = 0;
    d1.addr = area + 64'h1000; d1.len = 500; d1.ioc = 1; d1.eot = 0;
    d2.addr = area + 64'h2000; d2.len = 500; d2.ioc = 1; d2.eot = 0;
    o.addr = area + 64'h3000; o.len = 800; o.ioc = 1; o.eot = 0;
    for (int n = 0; n < 1024; n++) packet.push_back(8'($urandom));
    out_queue[1].push_back(packet);
    post(1, 1, d0);
    while (out_queue[1].size() != 0) @(posedge clk);
    repeat (300) @(posedge clk);
    post(1, 1, d1);
    post(1, 1, d2);
    packet = {};
    for (int n = 0; n < 300; n++) packet.push_back(8'($urandom));
    out_queue[3].push_back(packet);
    post(1, 3, o);
    repeat (3000) @(posedge clk);
    if (release_fetch_out == 0) fail("OUT fetch race: the park never met a fetch start");
    if (consumer(1, 3) != index_3 + 1)
      fail($sformatf("OUT fetch race: OUT 3 CONSUMER %0d, expected %0d", consumer(1, 3), index_3 + 1));
    check_status(1, 3, index_3, 2, 300, "OUT fetch race, OUT 3");
  endtask

  // IN 1 keeps a 300-byte packet while it waits for software, then the ring halts: its next
  // descriptor gets a fetch error (cause 0) or is malformed (1), or the status write of the
  // descriptor that left the packet gets an error response (2). The kept packet is dropped,
  // so the descriptor queued after CLEAR_HALT sends its own bytes alone.
  task automatic kept_halt(input int cause);
    desc_t kept, next, bad;
    byte kept_data[$], next_data[$];
    desc_t descs[$];
    byte streams[$][$];
    packet_t expected[$];
    longint area = HIGH + 64'h1_0000;
    int index_1 = producer[0][1];
    int packets_1 = in_packets[1].size();
    int axi_pulses = axi_error_pulses;
    int desc_pulses = desc_error_pulses;
    logic [3:0] halt_expected = (cause == 1) ? 4'b0101 : 4'b0011;
    string causes[3] = '{"fetch error", "malformed descriptor", "status write error"};
    longint start;

    $display("tb_dma: kept IN packet across a halt on a %s", causes[cause]);
    kept.addr = area + 3; kept.len = 300; kept.eot = 0; kept.ioc = 1;
    random_buffer(kept.addr, kept.len, kept_data);
    post(0, 1, kept);
    if (cause == 2) begin
      // Fail the status write alone, once the descriptor has been fetched and taken
      while (!u_dma.in_desc_take) @(posedge clk);
      err_lo = desc_address(0, 1, index_1) + 8;
      err_hi = err_lo + 8;
    end
    wait_consumer(0, 1, index_1 + 1, "kept packet, first descriptor");
    repeat (300) @(posedge clk);
    if (cause != 2) check_status(0, 1, index_1, 1, kept.len, "kept packet, first descriptor");
    if (in_packets[1].size() != packets_1) fail("kept packet: the partial packet was committed");

    // Halt the ring on the next descriptor
    if (cause == 0) begin
      err_lo = desc_address(0, 1, index_1 + 1);
      err_hi = err_lo + 8;
      next.addr = area + 64'h4001; next.len = 200; next.eot = 1; next.ioc = 0;
      random_buffer(next.addr, next.len, next_data);
      post(0, 1, next);
    end else if (cause == 1) begin
      bad.addr = area + 64'h4001; bad.len = 0; bad.eot = 0; bad.ioc = 0;
      post(0, 1, bad);
    end
    start = cycle;
    while (halt(0, 1) !== halt_expected && cycle - start < 20000) @(posedge clk);
    err_lo = -1;
    err_hi = -1;
    if (halt(0, 1) !== halt_expected)
      fail($sformatf("kept packet: HALT %b, expected %b", halt(0, 1), halt_expected));
    if (cause == 1) begin
      check_status(0, 1, index_1 + 1, 6, 0, "kept packet, malformed descriptor");
      if (desc_error_pulses != desc_pulses + 1) fail("kept packet: descriptor error not counted");
    end else if (axi_error_pulses != axi_pulses + 1) begin
      fail("kept packet: AXI error not counted once");
    end
    repeat (300) @(posedge clk);
    if (in_packets[1].size() != packets_1) fail("kept packet: a packet was sent at the halt");

    // Resume from CONSUMER with one descriptor with EOT
    $display("tb_dma: CLEAR_HALT and one 200-byte descriptor with EOT");
    producer[0][1] = consumer(0, 1);
    command(0, 1, 5'b00010);
    repeat (100) @(posedge clk);
    if (halt(0, 1) !== 4'd0) fail($sformatf("kept packet: HALT %b after CLEAR_HALT", halt(0, 1)));
    next.addr = area + 64'h6005; next.len = 200; next.eot = 1; next.ioc = 0;
    random_buffer(next.addr, next.len, next_data);
    post(0, 1, next);
    wait_consumer(0, 1, producer[0][1], "kept packet, after the halt");
    repeat (300) @(posedge clk);
    check_status(0, 1, producer[0][1] - 1, 1, next.len, "kept packet, after the halt");
    descs = '{next};
    streams = '{next_data};
    expect_in_packets(descs, streams, 1024, expected);
    compare_in(1, packets_1, expected, "kept packet, after the halt");
  endtask

  task automatic test_errors();
    desc_t descs[$];
    byte streams[$][$];
    int first;
    int pulses;

    $display("tb_dma: read error on an IN buffer");
    first  = producer[0][2];
    pulses = axi_error_pulses;
    post_in(2, 4, 2000, HIGH + 64'h4_0000, descs, streams);
    err_lo = descs[2].addr + 100;
    err_hi = err_lo + 1;
    wait_quiet("IN read error");
    wait fork;
    check_stopped(0, 2, first, 4, 5, 1, "IN read error");
    if (axi_error_pulses != pulses + 1) fail("IN read error: AXI error not counted once");
    check_detail(axi_detail_seen, {16'(first + 2), 16'h0082}, "IN read error");

    $display("tb_dma: write error on an OUT buffer");
    begin
      longint addr = HIGH + 64'h8_0000;
      first  = producer[1][1];
      pulses = axi_error_pulses;
      for (int p = 0; p < 12; p++) begin
        byte packet[$];
        for (int n = 0; n < 1024; n++) packet.push_back(8'($urandom));
        out_queue[1].push_back(packet);
      end
      for (int k = 0; k < 4; k++) begin
        desc_t desc;
        desc.addr = unaligned(addr);
        desc.len  = 2500;
        desc.ioc  = 1;
        desc.eot  = 0;
        if (k == 1) begin
          err_lo = desc.addr + 1000;
          err_hi = err_lo + 1;
        end
        fork
          post(1, 1, desc);
        join_none
        addr = desc.addr + desc.len + 8;
      end
      wait_quiet("OUT write error");
      wait fork;
      check_stopped(1, 1, first, 4, 5, 1, "OUT write error");
      if (axi_error_pulses != pulses + 1) fail("OUT write error: AXI error not counted once");
      check_detail(axi_detail_seen, {16'(first + 1), 16'h0001}, "OUT write error");
      out_queue[1] = {};
      err_lo = -1;
      err_hi = -1;
    end

    $display("tb_dma: malformed descriptor");
    begin
      desc_t desc;
      first = producer[1][3];
      command(1, 3, 5'b00010);
      pulses = desc_error_pulses;
      desc.addr = HIGH + 64'hC_0000;
      desc.len = 0;
      desc.ioc = 1;
      desc.eot = 0;
      begin
        byte packet[$];
        for (int n = 0; n < 100; n++) packet.push_back(8'($urandom));
        out_queue[3].push_back(packet);
      end
      post(1, 3, desc);
      wait_quiet("descriptor error");
      out_queue[3] = {};
      check_stopped(1, 3, first, 1, 6, 2, "descriptor error");
      check_status(1, 3, first, 6, 0, "descriptor error");
      if (desc_error_pulses != pulses + 1) fail("descriptor error not counted once");
      check_detail(desc_detail_seen, {16'(first), 16'h0003}, "descriptor error");
    end

    $display("tb_dma: uncorrectable error in the OUT buffer");
    begin
      longint addr = HIGH + 64'hB_0000;
      first = producer[1][3];
      command(1, 3, 5'b00010);
      for (int p = 0; p < 6; p++) begin
        byte packet[$];
        for (int n = 0; n < 1024; n++) packet.push_back(8'($urandom));
        out_queue[3].push_back(packet);
      end
      out_ecc_word = 2;
      for (int k = 0; k < 3; k++) begin
        desc_t desc;
        desc.addr = unaligned(addr);
        desc.len  = 2048;
        desc.ioc  = 1;
        desc.eot  = 0;
        fork
          post(1, 3, desc);
        join_none
        addr = desc.addr + desc.len + 8;
      end
      wait_quiet("ECC error");
      wait fork;
      check_stopped(1, 3, first, 3, 4, 3, "ECC error");
      out_queue[3] = {};
      out_ecc_word = -1;
    end

    $display("tb_dma: read error on a descriptor fetch");
    begin
      desc_t desc;
      first = producer[0][1];
      command(0, 1, 5'b00010);
      pulses = axi_error_pulses;
      err_lo = desc_address(0, 1, first);
      err_hi = err_lo + 16;
      desc.addr = HIGH + 64'hC_0000;
      desc.len = 100;
      desc.ioc = 1;
      desc.eot = 1;
      post(0, 1, desc);
      wait_quiet("fetch error");
      if (halt(0, 1) !== 4'b0011) fail($sformatf("fetch error: halt 0x%x", halt(0, 1)));
      if (consumer(0, 1) != first) fail("fetch error: a descriptor completed");
      if (axi_error_pulses != pulses + 1) fail("fetch error: AXI error not counted once");
      check_detail(axi_detail_seen, 32'h0000_0181, "fetch error");
      err_lo = -1;
      err_hi = -1;
    end

    // The ring stops between descriptors with a packet partly filled. The packet is dropped,
    // the halt shows, and the IN channel goes on with the other rings.
    $display("tb_dma: malformed IN descriptor inside a packet");
    begin
      desc_t desc;
      byte data[$];
      first = producer[0][1];
      command(0, 1, 5'b00010);
      command(0, 2, 5'b00010);
      pulses = desc_error_pulses;
      post_one_in(1, HIGH + 64'hD_0000, 100, 0, desc, data);
      desc.addr = HIGH + 64'hD_1000;
      desc.len = 0;
      desc.eot = 0;
      post(0, 1, desc);
      wait_halt_settled(0, 1, "IN descriptor error inside a packet");
      if (halt(0, 1) !== 4'b0101)
        fail($sformatf("IN descriptor error inside a packet: halt 0x%x", halt(0, 1)));
      check_status(0, 1, first, 1, 100, "IN descriptor error inside a packet");
      check_status(0, 1, first + 1, 6, 0, "IN descriptor error inside a packet");
      if (desc_error_pulses != pulses + 1) fail("IN descriptor error not counted once");
      run_in(2, 3, 3000, HIGH + 64'hE_0000, "IN ring after a descriptor error on IN 1");
    end
  endtask

  task automatic test_throughput();
    desc_t descs[$];
    byte streams[$][$];
    packet_t expected[$];
    realtime start, stop;
    real rate;
    int first = producer[0][1];
    int packets_before = in_packets[1].size();
    longint bytes = 0;

    $display("tb_dma: IN throughput, 1,024-byte packets, 300 ns latency");
    in_slots = 16;
    start = $realtime;
    post_in(1, 8, 8192, HIGH + 64'h1_0000, descs, streams);
    wait_consumer(0, 1, first + 8, "IN throughput");
    stop = $realtime;
    wait fork;
    foreach (descs[d]) bytes += descs[d].len;
    rate = bytes / (stop - start) * 1000.0;
    $display("tb_dma: IN moved %0d bytes in %0.0f ns, %0.0f MB/s", bytes, stop - start, rate);
    if (rate < 1000.0)
      fail($sformatf("IN throughput %0.0f MB/s under the 1,000 MB/s target", rate));
    expect_in_packets(descs, streams, 1024, expected);
    compare_in(1, packets_before, expected, "IN throughput");

    $display("tb_dma: OUT throughput, 1,024-byte packets, 300 ns latency");
    begin
      longint addr = HIGH + 64'h8_0000;
      int out_first = producer[1][1];
      for (int p = 0; p < 64; p++) begin
        byte packet[$];
        for (int n = 0; n < 1024; n++) packet.push_back(8'($urandom));
        out_queue[1].push_back(packet);
      end
      start = $realtime;
      for (int k = 0; k < 8; k++) begin
        desc_t desc;
        desc.addr = unaligned(addr);
        desc.len  = 8192;
        desc.ioc  = 1;
        desc.eot  = 0;
        fork
          post(1, 1, desc);
        join_none
        addr = desc.addr + desc.len + 8;
      end
      wait_consumer(1, 1, out_first + 8, "OUT throughput");
      stop = $realtime;
      wait fork;
      rate = 65536.0 / (stop - start) * 1000.0;
      $display("tb_dma: OUT moved 65536 bytes in %0.0f ns, %0.0f MB/s", stop - start, rate);
      if (rate < 1000.0)
        fail($sformatf("OUT throughput %0.0f MB/s under the 1,000 MB/s target", rate));
      for (int k = 0; k < 8; k++) check_status(1, 1, out_first + k, 1, 8192, "OUT throughput");
    end
  endtask

  task automatic test_reset();
    $display("tb_dma: core reset in mid-transfer");
    fork
      run_in(1, 6, 3000, HIGH + 64'h1_0000, "IN before reset");
      run_out(1, 12, 6, HIGH + 64'h8_0000, "OUT before reset");
    join_none
    repeat (3000) @(posedge clk);
    disable fork;
    @(posedge clk);
    rst_n <= 0;
    repeat (2) @(posedge clk);
    if (arvalid || awvalid || wvalid || rready || bready) fail("AXI active in reset");
    // The interconnect and buffers are reset with the core
    read_queue = {};
    write_queue = {};
    resp_queue = {};
    read_beat = 0;
    write_beat = 0;
    axi_reads_open = 0;
    axi_writes_open = 0;
    dob_pipe = {};
    for (int e = 0; e <= IN_EPS; e++) begin
      in_packets[e] = {};
      in_taken[e]   = 0;
    end
    for (int e = 0; e <= OUT_EPS; e++) out_queue[e] = {};
    for (int r = 0; r < 16; r++) begin
      producer[0][r] = 0;
      producer[1][r] = 0;
      status_log[0][r].delete();
      status_log[1][r].delete();
    end
    repeat (3) @(posedge clk);
    if (arvalid || awvalid || wvalid || rready || bready) fail("AXI active in reset");
    rst_n <= 1;
    // Software rings restart at index 0 in fresh memory
    for (int n = 0; n < 'h10000; n++) mem[n] = 8'h00;
    fork
      run_in(1, 6, 3000, HIGH + 64'h1_0000, "IN after reset");
      run_out(1, 12, 6, HIGH + 64'h8_0000, "OUT after reset");
    join
  endtask

  // Write responses returned on consecutive cycles across a zero-length packet
  bit b_watch = 0;
  longint b_cycles[$];
  always @(posedge clk) if (b_watch && bvalid && bready) b_cycles.push_back(cycle);

  // Descriptors of 552 and 69 bytes take packets of 512, 0 and 44 bytes. The
  // first packet goes out in bursts of 144, 256 and 112 bytes, the last in
  // one burst of six beats, and the zero-length packet retires between them
  // with no burst. All four responses return on consecutive cycles.
  task automatic resp_pairing_case(input int ep, input longint ring, input longint area,
                                   input bit fail_last, input string what);
    desc_t first, second;
    byte packet[$], empty[$], tail[$];
    int index;
    int want_beats[4] = '{18, 32, 14, 6};
    longint start;
    int saved_busy = busy_pct;
    $display("tb_dma: %s, OUT %0d", what, ep);
    setup_ring(1, ep, ring, 3, 512);
    index = producer[1][ep];
    busy_pct = 0;
    b_hold = 1;

    first.addr = area + 64'h70; first.len = 552; first.ioc = 1; first.eot = 0;
    second.addr = area + 64'h1004; second.len = 69; second.ioc = 1; second.eot = 0;
    for (int n = -16; n < first.len + 16; n++) mem[mem_index(first.addr+n)] = 8'hA5;
    for (int n = -16; n < second.len + 16; n++) mem[mem_index(second.addr+n)] = 8'hA5;
    if (fail_last) begin
      err_lo = {second.addr[63:3], 3'b000};
      err_hi = err_lo + 48;
    end
    for (int n = 0; n < 512; n++) packet.push_back(8'($urandom));
    for (int n = 0; n < 44; n++) tail.push_back(8'($urandom));
    out_queue[ep].push_back(packet);
    out_queue[ep].push_back(empty);
    out_queue[ep].push_back(tail);
    post(1, ep, first);
    post(1, ep, second);

    // Gather the four responses, then return them back to back
    start = cycle;
    while (resp_queue.size() < 4 && cycle - start < 20000) @(posedge clk);
    if (resp_queue.size() != 4) begin
      fail($sformatf("%s: %0d of 4 write bursts finished", what, resp_queue.size()));
    end else begin
      foreach (want_beats[k])
        if (resp_queue[k].beats != want_beats[k])
          fail($sformatf("%s: burst %0d of %0d beats, expected %0d", what, k,
                         resp_queue[k].beats, want_beats[k]));
    end
    while (resp_queue.size() == 4 && resp_queue[3].due > $realtime) @(posedge clk);
    b_cycles = {};
    b_watch = 1;
    b_back_to_back = 1;
    b_hold = 0;

    start = cycle;
    while (((consumer(1, ep) - index - 2) & 16'hFFFF) != 0 && cycle - start < 20000) @(posedge clk);
    repeat (100) @(posedge clk);
    b_watch = 0;
    b_back_to_back = 0;
    busy_pct = saved_busy;
    err_lo = -1;
    err_hi = -1;

    if (b_cycles.size() < 4 || b_cycles[3] != b_cycles[2] + 1)
      fail($sformatf("%s: the third and fourth responses were not on consecutive cycles (%p)", what, b_cycles));
    if (((consumer(1, ep) - index - 2) & 16'hFFFF) != 0)
      fail($sformatf("%s: CONSUMER %0d, expected %0d", what, consumer(1, ep), index + 2));
    check_status(1, ep, index, 2, 512, what);
    check_status(1, ep, index + 1, fail_last ? 5 : 2, fail_last ? -1 : 44, what);
    for (int n = -16; n < first.len + 16; n++) begin
      logic [7:0] want = (n >= 0 && n < 512) ? packet[n] : 8'hA5;
      if (mem[mem_index(first.addr+n)] !== want) begin
        fail($sformatf("%s: first buffer byte %0d is %02x, expected %02x", what, n,
                       mem[mem_index(first.addr+n)], want));
        break;
      end
    end
    for (int n = -16; n < second.len + 16 && !fail_last; n++) begin
      logic [7:0] want = (n >= 0 && n < 44) ? tail[n] : 8'hA5;
      if (mem[mem_index(second.addr+n)] !== want) begin
        fail($sformatf("%s: second buffer byte %0d is %02x, expected %02x", what, n,
                       mem[mem_index(second.addr+n)], want));
        break;
      end
    end
    if (fail_last && halt(1, ep) !== {3'd1, 1'b1})
      fail($sformatf("%s: halt 0x%x, expected cause 1", what, halt(1, ep)));
  endtask

  task automatic test_resp_pairing();
    resp_pairing_case(2, HIGH + 64'h3400, HIGH + 64'h8_0000, 0, "responses around a zero-length packet");
    resp_pairing_case(3, HIGH + 64'h3500, HIGH + 64'hA_0000, 1,
                      "responses around a zero-length packet, the last one an error");
  endtask

  // Report the oldest isochronous packet of an endpoint as sent or dropped
  task automatic iso_report(input int ep, input bit missed, input string what);
    longint start = cycle;
    if (in_taken[ep] >= in_packets[ep].size()) begin
      fail($sformatf("%s: IN %0d has no packet to report", what, ep));
      return;
    end
    @(posedge clk);
    epb_iso_done_valid <= 1;
    epb_iso_done_ep <= 4'(ep);
    epb_iso_done_len <= 11'(in_packets[ep][in_taken[ep]].data.size());
    epb_iso_done_missed <= missed;
    do begin
      @(posedge clk);
      if (cycle - start > 5000) begin
        fail($sformatf("%s: report of IN %0d never taken", what, ep));
        break;
      end
    end while (!dma_iso_done_ready);
    epb_iso_done_valid <= 0;
    in_taken[ep]++;
    in_free[ep]++;
  endtask

  task automatic wait_packets(input int ep, input int count, input string what);
    longint start = cycle;
    while (in_packets[ep].size() < count) begin
      @(posedge clk);
      if (cycle - start > 50000) begin
        fail($sformatf("%s: IN %0d filled %0d packets, expected %0d", what, ep,
                       in_packets[ep].size(), count));
        return;
      end
    end
  endtask

  task automatic check_not_done(input int ep, input int index, input string what);
    if (status_of(0, ep, index) !== 32'd0)
      fail($sformatf("%s: IN %0d descriptor %0d has status 0x%08x before its packet left", what,
                     ep, index, status_of(0, ep, index)));
  endtask

  task automatic test_iso();
    int lens[5] = '{100, 512, 0, 300, 512};
    bit eots[5] = '{0, 1, 1, 0, 0};
    byte datas[5][$];
    desc_t desc;
    byte data[$];
    int first;
    int base;
    int done_before;
    int desc_errors_before;

    $display("tb_dma: isochronous IN, each descriptor one packet, status when the packet leaves");
    setup_ring(0, 3, HIGH + 64'h3400, 4, 512);
    in_cfg[32*3+1+:2] = 2'd1;
    iso_model[3] = 1;
    repeat (4) @(posedge clk);
    first = in_packets[3].size();
    base = producer[0][3];
    done_before = done_pulses[0][3];
    for (int d = 0; d < 5; d++) begin
      desc.addr = unaligned(HIGH + 64'hC_0000 + 64'h1000 * d);
      desc.len = lens[d];
      desc.eot = eots[d];
      desc.ioc = (d == 3);
      random_buffer(desc.addr, desc.len, datas[d]);
      post(0, 3, desc);
    end

    wait_packets(3, first + 4, "four slots filled");
    repeat (500) @(posedge clk);
    if (in_packets[3].size() != first + 4) fail("a fifth packet was filled without a free slot");
    if (consumer(0, 3) != base) fail("CONSUMER moved before any packet left the buffer");
    for (int d = 0; d < 5; d++) check_not_done(3, base + d, "held");

    iso_report(3, 0, "first packet sent");
    wait_packets(3, first + 5, "fifth packet after a slot was reported");
    iso_report(3, 1, "second packet dropped");
    iso_report(3, 1, "zero-length packet dropped");
    iso_report(3, 0, "fourth packet sent");
    iso_report(3, 0, "fifth packet sent");
    wait_consumer(0, 3, base + 5, "five isochronous statuses");
    repeat (50) @(posedge clk);
    for (int d = 0; d < 5; d++) begin
      packet_t actual = in_packets[3][first+d];
      if (actual.data.size() != lens[d])
        fail($sformatf("isochronous packet %0d has %0d bytes, expected %0d", d,
                       actual.data.size(), lens[d]));
      else if (actual.data != datas[d]) fail($sformatf("isochronous packet %0d data differs", d));
    end
    check_status(0, 3, base, 1, 100, "sent");
    check_status(0, 3, base + 1, 7, 0, "dropped");
    check_status(0, 3, base + 2, 7, 0, "zero-length dropped");
    check_status(0, 3, base + 3, 1, 300, "sent with IOC");
    check_status(0, 3, base + 4, 1, 512, "sent, full size without EOT");
    if (done_pulses[0][3] != done_before + 1)
      fail($sformatf("%0d completion interrupts, expected 1", done_pulses[0][3] - done_before));
    if (iso_flush_cycles[3] != 0) fail("flush without an abort or error");

    $display("tb_dma: a descriptor longer than a packet waits for the held ones and halts");
    first = in_packets[3].size();
    base = producer[0][3];
    desc_errors_before = desc_error_pulses;
    for (int d = 0; d < 2; d++) post_one_in(3, HIGH + 64'hC_8000 + 64'h400 * d, 200, 0, desc, data);
    wait_packets(3, first + 2, "two packets held");
    repeat (200) @(posedge clk);
    desc.addr = HIGH + 64'hC_9000;
    desc.len = 600;
    desc.eot = 1;
    desc.ioc = 0;
    post(0, 3, desc);
    wait_consumer(0, 3, base + 3, "held packets retired before the descriptor error");
    wait_halt_settled(0, 3, "isochronous descriptor error");
    check_status(0, 3, base, 3, 0, "held, flushed by the error");
    check_status(0, 3, base + 1, 3, 0, "held, flushed by the error");
    check_status(0, 3, base + 2, 6, 0, "longer than a packet");
    if (halt(0, 3) != {3'd2, 1'b1}) fail($sformatf("halt 0x%h, expected cause 2", halt(0, 3)));
    if (desc_error_pulses != desc_errors_before + 1) fail("descriptor error not counted once");
    if (iso_flush_cycles[3] == 0) fail("the held packets were not flushed from the buffer");
    command(0, 3, 5'b00010);
    repeat (20) @(posedge clk);

    $display("tb_dma: an abort completes the held packets as aborted");
    first = in_packets[3].size();
    base = producer[0][3];
    iso_flush_cycles[3] = 0;
    for (int d = 0; d < 2; d++) post_one_in(3, HIGH + 64'hC_A000 + 64'h400 * d, 64, 0, desc, data);
    wait_packets(3, first + 2, "two packets after the halt");
    repeat (200) @(posedge clk);
    iso_report(3, 0, "sent before the abort");
    repeat (20) @(posedge clk);
    command(0, 3, 5'b00001);
    wait_consumer(0, 3, base + 2, "abort of held packets");
    check_status(0, 3, base, 1, 64, "sent before the abort");
    check_status(0, 3, base + 1, 3, 0, "held at the abort");
    if (iso_flush_cycles[3] == 0) fail("the abort did not flush the buffer");
    repeat (50) @(posedge clk);
    if (halt(0, 3) != 4'd0) fail("an abort with nothing queued halted the ring");

    $display("tb_dma: the ring runs after the abort");
    first = in_packets[3].size();
    base = producer[0][3];
    post_one_in(3, HIGH + 64'hC_B000, 48, 1, desc, data);
    wait_packets(3, first + 1, "packet after the abort");
    iso_report(3, 0, "sent after the abort");
    wait_consumer(0, 3, base + 1, "after the abort");
    check_status(0, 3, base, 1, 48, "after the abort");
  endtask

  // A late status write error of IN 1 while its next descriptor is handed back. HALTED shows
  // only once the handed-back descriptor has its aborted status, and the ring is reused from
  // CONSUMER at once.
  task automatic test_halt_handback();
    desc_t d0, d1, other, after;
    byte d0_data[$], d1_data[$], other_data[$], after_data[$];
    desc_t descs[$];
    byte streams[$][$];
    packet_t expected[$];
    longint area = HIGH + 64'h1_0000;
    int index_1 = producer[0][1];
    int packets_1 = in_packets[1].size();
    int packets_2 = in_packets[2].size();
    int at_halt;
    longint start;
    $display("tb_dma: late status write error of IN 1 while its next descriptor is handed back");
    host_reads_in = 0;
    // The status word is written in the upper half of the descriptor's second beat
    slow_lo = desc_address(0, 1, index_1) + 8;
    slow_hi = slow_lo + 8;
    slow_ns = 20000.0;
    slow_err = 1;
    d0.addr = area + 3; d0.len = 1500; d0.eot = 0; d0.ioc = 1;
    d1.addr = area + 64'h1005; d1.len = 16384; d1.eot = 1; d1.ioc = 1;
    random_buffer(d0.addr, d0.len, d0_data);
    random_buffer(d1.addr, d1.len, d1_data);
    post(0, 1, d0);
    post(0, 1, d1);
    start = cycle;
    while (in_packets[1].size() != packets_1 + in_slots || in_free[1] != 0) begin
      @(posedge clk);
      if (cycle - start > 50000) begin
        fail("halt at hand-back: IN 1 never filled its slots");
        break;
      end
    end
    repeat (200) @(posedge clk);

    // IN 2 takes the channel from the started descriptor of IN 1
    other.addr = area + 64'h8005; other.len = 777; other.eot = 1; other.ioc = 0;
    random_buffer(other.addr, other.len, other_data);
    post(0, 2, other);
    start = cycle;
    while (in_packets[2].size() != packets_2 + 2 && cycle - start < 5000) @(posedge clk);
    if (in_packets[2].size() != packets_2 + 2)
      fail("halt at hand-back: IN 2 was not served beside IN 1");
    if (halt(0, 1) !== 4'b0000) fail("halt at hand-back: IN 1 halted before the error");

    // Act on HALTED in the cycle it reads 1, as software may
    start = cycle;
    while (halt(0, 1)[0] !== 1'b1 && cycle - start < 40000) @(posedge clk);
    at_halt = consumer(0, 1);
    $display("tb_dma: halt at hand-back: HALTED with CONSUMER %0d", at_halt);
    if (halt(0, 1) !== 4'b0011)
      fail($sformatf("halt at hand-back: halt 0x%x, expected cause 1", halt(0, 1)));
    if (at_halt != index_1 + 2)
      fail($sformatf("halt at hand-back: CONSUMER %0d at HALTED, expected %0d", at_halt,
                     index_1 + 2));
    if (status_of(0, 1, index_1) !== 32'd0)
      fail($sformatf("halt at hand-back: status 0x%08x written with an error response",
                     status_of(0, 1, index_1)));
    check_status(0, 1, index_1 + 1, 3, 1024 * in_slots - d0.len, "halt at hand-back");
    slow_lo = -1;
    slow_hi = -1;
    slow_err = 0;

    // Queue a new descriptor at CONSUMER, clear the halt and ring
    after.addr = area + 64'h9001; after.len = 3000; after.eot = 1; after.ioc = 0;
    random_buffer(after.addr, after.len, after_data);
    producer[0][1] = at_halt;
    post(0, 1, after, 0);
    command(0, 1, 5'b00010);
    doorbell(0, 1, producer[0][1]);
    host_reads_in = 1;
    packets_1 = in_packets[1].size();
    wait_consumer(0, 1, at_halt + 1, "halt at hand-back, reuse");
    repeat (300) @(posedge clk);
    if (halt(0, 1) !== 4'b0000)
      fail($sformatf("halt at hand-back: halt 0x%x after CLEAR_HALT", halt(0, 1)));
    if (consumer(0, 1) != ((at_halt + 1) & 16'hFFFF))
      fail($sformatf("halt at hand-back: CONSUMER %0d after reuse, expected %0d", consumer(0, 1),
                     at_halt + 1));
    check_status(0, 1, at_halt, 1, after.len, "halt at hand-back, reuse");
    descs = '{after};
    streams = '{after_data};
    expect_in_packets(descs, streams, 1024, expected);
    compare_in(1, packets_1, expected, "halt at hand-back, reuse");
  endtask

  // Park OUT 1 with two 1,024-byte packets written into d0, served beside OUT 3
  task automatic park_out1(input desc_t d0, input string what);
    byte packet[$];
    int index_1 = producer[1][1];
    for (int n = 0; n < d0.len; n++) mem[mem_index(d0.addr+n)] = 8'hA5;
    for (int p = 0; p < 2; p++) begin
      packet = {};
      for (int n = 0; n < 1024; n++) packet.push_back(8'($urandom));
      out_queue[1].push_back(packet);
    end
    post(1, 1, d0);
    while (out_queue[1].size() != 0) @(posedge clk);
    repeat (200) @(posedge clk);
    run_out(3, 4, 2, HIGH + 64'hD_0000, what);
    if (consumer(1, 1) != index_1) fail($sformatf("%s: OUT 1 completed early", what));
  endtask

  // Reuse OUT 1 from CONSUMER with a 4,096-byte descriptor. The held packet of 700 bytes must
  // land at the start of the new buffer.
  task automatic reuse_out1(input longint addr, input byte packet[$], input string what);
    desc_t next;
    int at = consumer(1, 1);
    next.addr = addr; next.len = 4096; next.ioc = 0; next.eot = 0;
    for (int n = 0; n < next.len; n++) mem[mem_index(next.addr+n)] = 8'h5A;
    producer[1][1] = at;
    post(1, 1, next, 0);
    command(1, 1, 5'b00010);
    doorbell(1, 1, producer[1][1]);
    wait_consumer(1, 1, at + 1, what);
    repeat (100) @(posedge clk);
    if (halt(1, 1) !== 4'b0000) fail($sformatf("%s: halt 0x%x after CLEAR_HALT", what, halt(1, 1)));
    check_status(1, 1, at, 2, packet.size(), what);
    foreach (packet[n])
    if (mem[mem_index(next.addr+n)] !== packet[n]) begin
      fail($sformatf("%s: byte %0d is %02x, expected %02x", what, n, mem[mem_index(next.addr+n)],
                     packet[n]));
      break;
    end
    if (mem[mem_index(next.addr+packet.size())] !== 8'h5A)
      fail($sformatf("%s: new buffer written past the packet", what));
  endtask

  // A fetch error of a parked OUT descriptor halts its ring with no status write and drops the
  // kept place, so a new descriptor in the same slot starts at its own first byte
  task automatic test_out_park_fetch_error();
    desc_t d0;
    byte packet[$];
    longint area = HIGH + 64'h8_0000;
    int index_1 = producer[1][1];
    longint start;
    string what = "fetch error of a parked OUT descriptor";
    $display("tb_dma: %s", what);
    d0.addr = area + 3; d0.len = 8192; d0.ioc = 1; d0.eot = 0;
    park_out1(d0, what);

    // Fail the fetch of d0 when OUT 1 gets a packet again
    err_lo = desc_address(1, 1, index_1);
    err_hi = err_lo + 8;
    for (int n = 0; n < 700; n++) packet.push_back(8'($urandom));
    out_queue[1].push_back(packet);
    start = cycle;
    while (halt(1, 1)[0] !== 1'b1 && cycle - start < 20000) @(posedge clk);
    repeat (2000) @(posedge clk);
    err_lo = -1;
    err_hi = -1;
    if (halt(1, 1) !== 4'b0011) fail($sformatf("%s: halt 0x%x, expected cause 1", what, halt(1, 1)));
    if (consumer(1, 1) != index_1)
      fail($sformatf("%s: CONSUMER %0d, expected %0d", what, consumer(1, 1), index_1));
    if (status_of(1, 1, index_1) !== 32'd0)
      fail($sformatf("%s: status 0x%08x written", what, status_of(1, 1, index_1)));
    if (out_queue[1].size() != 1) fail($sformatf("%s: the held packet left the buffer", what));

    reuse_out1(area + 64'h4001, packet, {what, ", reuse"});
    for (int n = 2048; n < 2048 + 700; n++)
    if (mem[mem_index(d0.addr+n)] !== 8'hA5) begin
      fail($sformatf("%s: old buffer written at offset %0d", what, n));
      break;
    end
  endtask

  // OUT 3's packet swept from the start of a CMD.ABORT of OUT 1 on, so that the abort meets the
  // cycle in which OUT 1's descriptor in progress is parked for OUT 3. Whichever side of the park the abort falls on, the descriptor completes as aborted
  // with the two packets it holds, and the ring halts with cause 4 once that status is written.
  task automatic test_out_park_abort_sweep();
    desc_t d0, d3;
    byte packet[$];
    longint area = HIGH + 64'h8_0000;
    int index_1, index_3;
    int hits = 0;
    bit hit;
    string what;
    for (int offset = -8; offset < 8; offset++) begin
      what = $sformatf("OUT 3's packet %0d cycles into the abort of OUT 1", offset);
      $display("tb_dma: %s", what);
      index_1 = producer[1][1];
      index_3 = producer[1][3];
      d0.addr = area + 3; d0.len = 8192; d0.ioc = 1; d0.eot = 0;
      for (int n = 0; n < d0.len; n++) mem[mem_index(d0.addr+n)] = 8'hA5;
      for (int p = 0; p < 2; p++) begin
        packet = {};
        for (int n = 0; n < 1024; n++) packet.push_back(8'($urandom));
        out_queue[1].push_back(packet);
      end
      post(1, 1, d0);
      while (out_queue[1].size() != 0) @(posedge clk);
      repeat (200) @(posedge clk);

      // Give OUT 3 a descriptor, then its packet a chosen number of cycles into the abort of OUT 1
      d3.addr = HIGH + 64'hD_0005; d3.len = 2000; d3.ioc = 0; d3.eot = 0;
      post(1, 3, d3);
      repeat (50) @(posedge clk);
      packet = {};
      for (int n = 0; n < 100; n++) packet.push_back(8'($urandom));
      hit = 0;
      fork
        begin
          if (offset > 0) repeat (offset) @(posedge clk);
          out_queue[3].push_back(packet);
        end
        begin
          if (offset < 0) repeat (-offset) @(posedge clk);
          command(1, 1, 5'b00001);
        end
        begin
          repeat (400) begin
            @(posedge clk);
            if (u_dma.u_desc.g_chan[1].u_chan.park && u_dma.u_desc.abort_ring[17]) hit = 1;
          end
        end
      join
      hits += hit;
      wait_halt_settled(1, 1, what);
      if (halt(1, 1) !== 4'b1001) fail($sformatf("%s: halt 0x%x, expected cause 4", what, halt(1, 1)));
      if (consumer(1, 1) != ((index_1 + 1) & 16'hFFFF))
        fail($sformatf("%s: CONSUMER %0d, expected %0d", what, consumer(1, 1), index_1 + 1));
      check_status(1, 1, index_1, 3, 2048, what);
      wait_consumer(1, 3, index_3 + 1, {what, ", OUT 3"});
      command(1, 1, 5'b00010);
      repeat (20) @(posedge clk);
      if (halt(1, 1) !== 4'b0000) fail($sformatf("%s: halt 0x%x after CLEAR_HALT", what, halt(1, 1)));
    end
    $display("tb_dma: the abort met the park cycle in %0d passes", hits);
    if (hits == 0) fail("no abort reached the channel in the cycle of OUT 1's park");
  endtask

  // A halt of OUT 1 from another cause while it is parked, forced at the descriptor unit's
  // context error input because the unit testbench has no stream protocol. The parked
  // descriptor completes as aborted with the bytes written, and its place is dropped.
  task automatic test_out_park_halt();
    desc_t d0;
    byte packet[$];
    longint area = HIGH + 64'h8_0000;
    int index_1 = producer[1][1];
    int pulses;
    string what = "halt of a parked OUT ring";
    $display("tb_dma: %s", what);
    d0.addr = area + 3; d0.len = 8192; d0.ioc = 1; d0.eot = 0;
    park_out1(d0, what);
    pulses = done_pulses[1][1];
    @(negedge clk);
    force u_dma.u_desc.ring_error = 32'h0002_0000;
    @(negedge clk);
    release u_dma.u_desc.ring_error;
    wait_halt_settled(1, 1, what);
    if (halt(1, 1) !== 4'b0011) fail($sformatf("%s: halt 0x%x, expected cause 1", what, halt(1, 1)));
    if (consumer(1, 1) != ((index_1 + 1) & 16'hFFFF))
      fail($sformatf("%s: CONSUMER %0d, expected %0d", what, consumer(1, 1), index_1 + 1));
    check_status(1, 1, index_1, 3, 2048, what);
    if (done_pulses[1][1] != pulses + 1) fail($sformatf("%s: no interrupt for its IOC", what));

    for (int n = 0; n < 700; n++) packet.push_back(8'($urandom));
    out_queue[1].push_back(packet);
    repeat (500) @(posedge clk);
    reuse_out1(area + 64'h4001, packet, {what, ", reuse"});
    for (int n = 2048; n < 2048 + 700; n++)
    if (mem[mem_index(d0.addr+n)] !== 8'hA5) begin
      fail($sformatf("%s: old buffer written at offset %0d", what, n));
      break;
    end
  endtask

  // One pass of the group read error behind a parked OUT descriptor. OUT 1 is parked with d1
  // queued behind d0, and the read that fetches both fails only d1's beats. The engine takes a
  // descriptor in the cycle after its second beat, so CMD.ABORT of OUT 3, which has a kept
  // packet, is given a chosen number of cycles after the read's address. The drop of OUT 3's
  // packet then holds the engine's take back, and the error can reach d1 before d0 is taken.
  task automatic out_park_group_pass(input int delay, input longint area, output bit hit);
    desc_t d0, d1, only_3;
    byte packet[$], packet_3[$];
    int index_1 = producer[1][1], index_3;
    int pulses;
    bit taken = 0, seen = 0, read_seen = 0;
    longint start;
    string what = $sformatf("group read error behind a parked OUT descriptor, abort at %0d", delay);
    $display("tb_dma: %s", what);
    hit = 0;
    d0.addr = area + 3; d0.len = 8192; d0.ioc = 1; d0.eot = 0;
    park_out1(d0, what);

    // Queue d1 behind the parked d0, with no packet for OUT 1 yet
    d1.addr = area + 64'h6000; d1.len = 4096; d1.ioc = 0; d1.eot = 0;
    for (int n = 0; n < d1.len; n++) mem[mem_index(d1.addr+n)] = 8'hC3;
    post(1, 1, d1);

    // Leave OUT 3 inside a packet that runs past its only descriptor
    index_3 = producer[1][3];
    only_3.addr = HIGH + 64'hE_0005; only_3.len = 500; only_3.ioc = 0; only_3.eot = 0;
    for (int n = 0; n < 1024; n++) packet_3.push_back(8'($urandom));
    out_queue[3].push_back(packet_3);
    post(1, 3, only_3);
    wait_consumer(1, 3, index_3 + 1, {what, ", OUT 3"});
    repeat (200) @(posedge clk);
    if (consumer(1, 1) != index_1) fail($sformatf("%s: OUT 1 moved without a packet", what));
    if (out_queue[3].size() != 1) fail($sformatf("%s: OUT 3's packet left the buffer", what));
    pulses = done_pulses[1][1];

    // Fail only d1's two beats, and abort OUT 3 the chosen cycles after the read's address
    err_by_beat = 1;
    err_lo = desc_address(1, 1, index_1 + 1);
    err_hi = err_lo + 16;
    for (int n = 0; n < 700; n++) packet.push_back(8'($urandom));
    out_queue[1].push_back(packet);
    fork
      begin
        start = cycle;
        while (!(arvalid && arready && araddr == desc_address(1, 1, index_1)) &&
               cycle - start < 20000)
          @(posedge clk);
        read_seen = (cycle - start < 20000);
        if (read_seen && arlen != 8'd3)
          fail($sformatf("%s: d0 fetched in %0d beats, expected 4", what, arlen + 1));
        repeat (delay) @(posedge clk);
        command(1, 3, 5'b00001);
      end
      begin
        start = cycle;
        while (!seen && cycle - start < 20000) begin
          @(posedge clk);
          if (u_dma.u_desc.chan_fetch_error[1]) begin
            seen = 1;
            hit = !taken && !u_dma.u_desc.out_desc_take;
          end
          if (u_dma.u_desc.out_desc_take && u_dma.u_desc.out_desc_ep == 4'd1) taken = 1;
        end
      end
    join
    if (!read_seen) fail($sformatf("%s: no read of d0", what));
    wait_halt_settled(1, 1, what);
    err_by_beat = 0;
    err_lo = -1;
    err_hi = -1;
    $display("tb_dma: %s, error before the take %0d", what, hit);

    // Complete d0 with the bytes written, halt with cause 1 and leave CONSUMER on d1
    if (halt(1, 1) !== 4'b0011) fail($sformatf("%s: halt 0x%x, expected cause 1", what, halt(1, 1)));
    if (consumer(1, 1) != ((index_1 + 1) & 16'hFFFF))
      fail($sformatf("%s: CONSUMER %0d, expected %0d", what, consumer(1, 1), index_1 + 1));
    if (status_of(1, 1, index_1 + 1) !== 32'd0)
      fail($sformatf("%s: d1 status 0x%08x written", what, status_of(1, 1, index_1 + 1)));
    for (int n = 0; n < 700; n++)
    if (mem[mem_index(d1.addr+n)] !== 8'hC3) begin
      fail($sformatf("%s: d1 buffer written at offset %0d", what, n));
      break;
    end
    if (hit) begin
      check_status(1, 1, index_1, 3, 2048, what);
      if (done_pulses[1][1] != pulses + 1) fail($sformatf("%s: no interrupt for d0's IOC", what));
      if (out_queue[1].size() != 1) fail($sformatf("%s: the held packet left the buffer", what));
      for (int n = 2048; n < 2048 + 700; n++)
      if (mem[mem_index(d0.addr+n)] !== 8'hA5) begin
        fail($sformatf("%s: old buffer written at offset %0d", what, n));
        break;
      end
    end else if (status_of(1, 1, index_1) === 32'd0) begin
      fail($sformatf("%s: d0 taken by the engine but not completed", what));
    end

    // Reuse OUT 1 from CONSUMER with the held packet, or a new one if d0 took it
    if (out_queue[1].size() == 0) begin
      packet = {};
      for (int n = 0; n < 700; n++) packet.push_back(8'($urandom));
      out_queue[1].push_back(packet);
    end
    reuse_out1(area + 64'h4001, packet, {what, ", reuse"});
  endtask

  // OUT 1 parked with d1 queued behind d0, and the read that fetches both fails only d0's second
  // beat. The error is on the parked descriptor's own fetch, so the ring halts with no status
  // and CONSUMER stays on d0.
  task automatic test_out_park_group_own_error();
    desc_t d0, d1;
    byte packet[$];
    longint area = HIGH + 64'h8_0000;
    int index_1 = producer[1][1];
    bit read_seen = 0;
    longint start;
    string what = "group read error on a parked OUT descriptor's own beat";
    $display("tb_dma: %s", what);
    d0.addr = area + 3; d0.len = 8192; d0.ioc = 1; d0.eot = 0;
    park_out1(d0, what);
    d1.addr = area + 64'h6000; d1.len = 4096; d1.ioc = 0; d1.eot = 0;
    for (int n = 0; n < d1.len; n++) mem[mem_index(d1.addr+n)] = 8'hC3;
    post(1, 1, d1);
    repeat (200) @(posedge clk);

    // Fail only the second beat of d0
    err_by_beat = 1;
    err_lo = desc_address(1, 1, index_1) + 8;
    err_hi = err_lo + 8;
    for (int n = 0; n < 700; n++) packet.push_back(8'($urandom));
    out_queue[1].push_back(packet);
    start = cycle;
    while (halt(1, 1)[0] !== 1'b1 && cycle - start < 20000) begin
      @(posedge clk);
      if (arvalid && arready && araddr == desc_address(1, 1, index_1)) begin
        read_seen = 1;
        if (arlen != 8'd3)
          fail($sformatf("%s: d0 fetched in %0d beats, expected 4", what, arlen + 1));
      end
    end
    repeat (2000) @(posedge clk);
    err_by_beat = 0;
    err_lo = -1;
    err_hi = -1;
    if (!read_seen) fail($sformatf("%s: no read of d0", what));
    if (halt(1, 1) !== 4'b0011) fail($sformatf("%s: halt 0x%x, expected cause 1", what, halt(1, 1)));
    if (consumer(1, 1) != index_1)
      fail($sformatf("%s: CONSUMER %0d, expected %0d", what, consumer(1, 1), index_1));
    if (status_of(1, 1, index_1) !== 32'd0)
      fail($sformatf("%s: status 0x%08x written", what, status_of(1, 1, index_1)));
    if (status_of(1, 1, index_1 + 1) !== 32'd0)
      fail($sformatf("%s: d1 status 0x%08x written", what, status_of(1, 1, index_1 + 1)));
    if (out_queue[1].size() != 1) fail($sformatf("%s: the held packet left the buffer", what));

    reuse_out1(area + 64'h4001, packet, {what, ", reuse"});
    for (int n = 2048; n < 2048 + 700; n++)
    if (mem[mem_index(d0.addr+n)] !== 8'hA5) begin
      fail($sformatf("%s: old buffer written at offset %0d", what, n));
      break;
    end
  endtask

  // Sweep the abort of OUT 3 across the return of the group read, and require that the error
  // reaches d1 before the engine takes d0 in at least one pass
  task automatic test_out_park_group_error();
    int hits = 0;
    bit hit;
    for (int delay = 160; delay < 190; delay += 2) begin
      // Give each pass its own watchdog span
      watchdog_limit = cycle + 200000;
      out_park_group_pass(delay, HIGH + 64'h8_0000, hit);
      hits += hit;
    end
    $display("tb_dma: the error reached d1 before the take of d0 in %0d passes", hits);
    if (hits == 0) fail("no pass failed d1 before the engine took d0");
  endtask

  // Start a packet on OUT 1 with one 500-byte descriptor, which completes with success and
  // leaves OUT 1 waiting for software inside the packet
  task automatic start_out1_mid(input longint addr, input int len, output byte packet[$],
                                input string what);
    desc_t first;
    int index_1 = producer[1][1];
    packet = {};
    for (int n = 0; n < len; n++) packet.push_back(8'($urandom));
    for (int n = 0; n < 600; n++) mem[mem_index(addr+n)] = 8'hA5;
    out_queue[1].push_back(packet);
    first.addr = addr; first.len = 500; first.ioc = 1; first.eot = 0;
    post(1, 1, first);
    wait_consumer(1, 1, index_1 + 1, what);
    check_status(1, 1, index_1, 1, 500, what);
    for (int n = 0; n < 500; n++)
    if (mem[mem_index(addr+n)] !== packet[n]) begin
      fail($sformatf("%s: first buffer byte %0d is %02x, expected %02x", what, n,
                     mem[mem_index(addr+n)], packet[n]));
      break;
    end
    if (mem[mem_index(addr+500)] !== 8'hA5) fail($sformatf("%s: first buffer overrun", what));
    repeat (200) @(posedge clk);
  endtask

  // Check that a buffer holds exactly the given bytes, followed by the fill byte
  task automatic check_out_bytes(input longint addr, input byte packet[$], input int from,
                                 input int count, input string what);
    for (int n = 0; n < count; n++)
    if (mem[mem_index(addr+n)] !== packet[from+n]) begin
      fail($sformatf("%s: byte %0d is %02x, expected %02x", what, n, mem[mem_index(addr+n)],
                     packet[from+n]));
      break;
    end
    if (mem[mem_index(addr+count)] !== 8'hA5) fail($sformatf("%s: buffer written past its data", what));
  endtask

  // OUT 1 waits for software inside a 1,024-byte packet, so OUT 3 is served in the meantime, and
  // the packet continues into OUT 1's next descriptor from the byte where it stopped. A short
  // packet of 10 bytes then completes that descriptor.
  task automatic test_out_mid_packet();
    desc_t next_1, only_3;
    byte packet_1[$], packet_3[$], short_1[$], expected[$];
    int index_1 = producer[1][1], index_3 = producer[1][3];
    longint start;
    string what = "OUT ring waiting inside a packet";
    $display("tb_dma: %s", what);
    start_out1_mid(HIGH + 64'h8_0003, 1024, packet_1, what);

    // Serve OUT 3 while OUT 1 waits
    for (int n = 0; n < 100; n++) packet_3.push_back(8'($urandom));
    only_3.addr = HIGH + 64'h9_0005; only_3.len = 2000; only_3.ioc = 1; only_3.eot = 0;
    for (int n = 0; n < 200; n++) mem[mem_index(only_3.addr+n)] = 8'hA5;
    out_queue[3].push_back(packet_3);
    post(1, 3, only_3);
    start = cycle;
    while (consumer(1, 3) != ((index_3 + 1) & 16'hFFFF) && cycle - start < 20000) @(posedge clk);
    $display("tb_dma: OUT 3 served after %0d cycles", cycle - start);
    if (consumer(1, 3) != ((index_3 + 1) & 16'hFFFF))
      fail($sformatf("%s: OUT 3 not served within 20,000 cycles", what));
    check_status(1, 3, index_3, 2, 100, {what, ", OUT 3"});
    check_out_bytes(only_3.addr, packet_3, 0, 100, {what, ", OUT 3"});
    if (consumer(1, 1) != ((index_1 + 1) & 16'hFFFF))
      fail($sformatf("%s: OUT 1 CONSUMER moved without a descriptor", what));
    if (out_queue[1].size() != 1) fail($sformatf("%s: OUT 1's packet left the buffer", what));

    // Continue the packet into OUT 1's next descriptor
    next_1.addr = HIGH + 64'hA_0007; next_1.len = 1000; next_1.ioc = 1; next_1.eot = 0;
    for (int n = 0; n < 600; n++) mem[mem_index(next_1.addr+n)] = 8'hA5;
    post(1, 1, next_1);
    start = cycle;
    while (out_queue[1].size() != 0 && cycle - start < 20000) @(posedge clk);
    if (out_queue[1].size() != 0) fail($sformatf("%s: OUT 1's packet not released", what));
    for (int n = 0; n < 10; n++) short_1.push_back(8'($urandom));
    out_queue[1].push_back(short_1);
    wait_consumer(1, 1, index_1 + 2, {what, ", OUT 1 next"});
    check_status(1, 1, index_1 + 1, 2, 534, {what, ", OUT 1 next"});
    for (int n = 500; n < 1024; n++) expected.push_back(packet_1[n]);
    expected = {expected, short_1};
    check_out_bytes(next_1.addr, expected, 0, 534, {what, ", OUT 1 next"});
  endtask

  // An abort of OUT 1 while it waits inside a packet releases the packet's rest unwritten, and
  // the next packet starts at the first byte of the next descriptor
  task automatic test_out_mid_abort();
    desc_t next_1;
    byte packet_1[$], packet_2[$];
    int index_1 = producer[1][1];
    longint start;
    string what = "abort of an OUT ring waiting inside a packet";
    $display("tb_dma: %s", what);
    start_out1_mid(HIGH + 64'h8_0003, 1000, packet_1, what);

    command(1, 1, 5'b00001);
    start = cycle;
    while (out_queue[1].size() != 0 && cycle - start < 5000) @(posedge clk);
    if (out_queue[1].size() != 0) fail($sformatf("%s: the packet's rest was not released", what));
    repeat (500) @(posedge clk);
    if (halt(1, 1) !== 4'b0000)
      fail($sformatf("%s: halt 0x%x on a ring with no descriptor queued", what, halt(1, 1)));
    if (consumer(1, 1) != ((index_1 + 1) & 16'hFFFF))
      fail($sformatf("%s: CONSUMER moved without a descriptor", what));

    for (int n = 0; n < 300; n++) packet_2.push_back(8'($urandom));
    out_queue[1].push_back(packet_2);
    next_1.addr = HIGH + 64'hA_0007; next_1.len = 1000; next_1.ioc = 1; next_1.eot = 0;
    for (int n = 0; n < 600; n++) mem[mem_index(next_1.addr+n)] = 8'hA5;
    post(1, 1, next_1);
    wait_consumer(1, 1, index_1 + 2, {what, ", next packet"});
    check_status(1, 1, index_1 + 1, 2, 300, {what, ", next packet"});
    check_out_bytes(next_1.addr, packet_2, 0, 300, {what, ", next packet"});
  endtask

  // A fetch error of OUT 1's next descriptor while its place is kept halts the ring with no status
  // write and drops the place, so the rest of the packet is released unwritten
  task automatic test_out_mid_fetch_error();
    desc_t next_1;
    byte packet_1[$], packet_2[$];
    int index_1 = producer[1][1];
    longint start;
    string what = "fetch error of an OUT ring waiting inside a packet";
    $display("tb_dma: %s", what);
    start_out1_mid(HIGH + 64'h8_0003, 1000, packet_1, what);

    next_1.addr = HIGH + 64'hA_0007; next_1.len = 1000; next_1.ioc = 1; next_1.eot = 0;
    for (int n = 0; n < 600; n++) mem[mem_index(next_1.addr+n)] = 8'hA5;
    err_lo = desc_address(1, 1, index_1 + 1);
    err_hi = err_lo + 8;
    post(1, 1, next_1);
    start = cycle;
    while (halt(1, 1)[0] !== 1'b1 && cycle - start < 20000) @(posedge clk);
    repeat (2000) @(posedge clk);
    err_lo = -1;
    err_hi = -1;
    if (halt(1, 1) !== 4'b0011) fail($sformatf("%s: halt 0x%x, expected cause 1", what, halt(1, 1)));
    if (consumer(1, 1) != ((index_1 + 1) & 16'hFFFF))
      fail($sformatf("%s: CONSUMER %0d, expected %0d", what, consumer(1, 1), index_1 + 1));
    if (status_of(1, 1, index_1 + 1) !== 32'd0)
      fail($sformatf("%s: status 0x%08x written", what, status_of(1, 1, index_1 + 1)));
    if (out_queue[1].size() != 0) fail($sformatf("%s: the packet's rest was not released", what));
    check_out_bytes(next_1.addr, packet_1, 0, 0, {what, ", buffer untouched"});

    // Resume from CONSUMER with a new packet, which starts at the first byte
    for (int n = 0; n < 300; n++) packet_2.push_back(8'($urandom));
    out_queue[1].push_back(packet_2);
    producer[1][1] = consumer(1, 1);
    post(1, 1, next_1, 0);
    command(1, 1, 5'b00010);
    doorbell(1, 1, producer[1][1]);
    wait_consumer(1, 1, index_1 + 2, {what, ", resume"});
    check_status(1, 1, index_1 + 1, 2, 300, {what, ", resume"});
    check_out_bytes(next_1.addr, packet_2, 0, 300, {what, ", resume"});
  endtask

  // A status write error of OUT 1's last descriptor that returns after the ring has left the
  // channel with its packet kept halts the ring, drops the place and releases the packet's rest
  task automatic test_out_mid_wb_error();
    desc_t first, next_1;
    byte packet_1[$], packet_2[$];
    int index_1 = producer[1][1];
    longint start;
    string what = "status write error of an OUT ring waiting inside a packet";
    $display("tb_dma: %s", what);
    for (int n = 0; n < 1000; n++) packet_1.push_back(8'($urandom));
    first.addr = HIGH + 64'h8_0003; first.len = 500; first.ioc = 1; first.eot = 0;
    for (int n = 0; n < 600; n++) mem[mem_index(first.addr+n)] = 8'hA5;
    slow_lo = desc_address(1, 1, index_1) + 8;
    slow_hi = slow_lo + 8;
    slow_ns = 5000.0;
    slow_err = 1;
    out_queue[1].push_back(packet_1);
    post(1, 1, first);

    start = cycle;
    while (halt(1, 1)[0] !== 1'b1 && cycle - start < 40000) @(posedge clk);
    wait_halt_settled(1, 1, what);
    slow_lo = -1;
    slow_hi = -1;
    slow_ns = 0.0;
    slow_err = 0;
    if (halt(1, 1) !== 4'b0011) fail($sformatf("%s: halt 0x%x, expected cause 1", what, halt(1, 1)));
    if (consumer(1, 1) != ((index_1 + 1) & 16'hFFFF))
      fail($sformatf("%s: CONSUMER %0d, expected %0d", what, consumer(1, 1), index_1 + 1));
    check_out_bytes(first.addr, packet_1, 0, 500, {what, ", first buffer"});
    start = cycle;
    while (out_queue[1].size() != 0 && cycle - start < 5000) @(posedge clk);
    if (out_queue[1].size() != 0) fail($sformatf("%s: the packet's rest was not released", what));

    // Resume from CONSUMER with a new packet, which starts at the first byte
    for (int n = 0; n < 300; n++) packet_2.push_back(8'($urandom));
    out_queue[1].push_back(packet_2);
    next_1.addr = HIGH + 64'hA_0007; next_1.len = 1000; next_1.ioc = 1; next_1.eot = 0;
    for (int n = 0; n < 600; n++) mem[mem_index(next_1.addr+n)] = 8'hA5;
    producer[1][1] = consumer(1, 1);
    post(1, 1, next_1, 0);
    command(1, 1, 5'b00010);
    doorbell(1, 1, producer[1][1]);
    wait_consumer(1, 1, index_1 + 2, {what, ", resume"});
    check_status(1, 1, index_1 + 1, 2, 300, {what, ", resume"});
    check_out_bytes(next_1.addr, packet_2, 0, 300, {what, ", resume"});
  endtask

  // Clearing CFG.ENABLE of OUT 1 while its place is kept drops the place, and the packet that
  // arrives after the enable is left in the buffer and lands whole in the next descriptor
  task automatic test_out_mid_disable();
    desc_t next_1;
    byte packet_1[$], packet_2[$];
    int index_1 = producer[1][1];
    string what = "disable of an OUT ring waiting inside a packet";
    $display("tb_dma: %s", what);
    out_disable_model = 1;
    start_out1_mid(HIGH + 64'h8_0003, 1000, packet_1, what);

    @(negedge clk);
    out_cfg[32*1] = 1'b0;
    repeat (20) @(negedge clk);
    out_cfg[32*1] = 1'b1;
    // Let the buffer model see the enable before the packet arrives
    repeat (2) @(posedge clk);
    for (int n = 0; n < 300; n++) packet_2.push_back(8'($urandom));
    out_queue[1].push_back(packet_2);
    repeat (500) @(posedge clk);
    if (out_queue[1].size() != 1)
      fail($sformatf("%s: %0d OUT packets held, expected the new one", what, out_queue[1].size()));
    if (halt(1, 1) !== 4'b0000)
      fail($sformatf("%s: halt 0x%x on a ring with no descriptor queued", what, halt(1, 1)));

    next_1.addr = HIGH + 64'hA_0007; next_1.len = 1000; next_1.ioc = 1; next_1.eot = 0;
    for (int n = 0; n < 600; n++) mem[mem_index(next_1.addr+n)] = 8'hA5;
    post(1, 1, next_1);
    wait_consumer(1, 1, index_1 + 2, {what, ", next packet"});
    check_status(1, 1, index_1 + 1, 2, 300, {what, ", next packet"});
    check_out_bytes(next_1.addr, packet_2, 0, 300, {what, ", next packet"});
  endtask

  // A new SETUP on an EP0 IN ring whose read error halt shows: the halt clears
  // before CONSUMER moves, and the queued descriptors are retired as aborted
  task automatic test_ep0_halt_setup();
    desc_t d;
    byte data[$];
    int first = producer[0][0];
    int at_halt;
    int fell_at = -1;
    longint start;
    $display("tb_dma: SETUP on an EP0 IN ring halted by a read error");
    setup_ring(0, 0, HIGH + 64'h5000, 3, 512);
    first = producer[0][0];
    repeat (4) @(posedge clk);
    for (int k = 0; k < 3; k++) begin
      d.addr = HIGH + 64'h6_0000 + 64'h1000 * k; d.len = 300; d.eot = 1; d.ioc = 1;
      random_buffer(d.addr, d.len, data);
      if (k == 0) begin err_lo = d.addr + 8; err_hi = err_lo + 1; end
      post(0, 0, d, 0);
    end
    doorbell(0, 0, producer[0][0]);
    start = cycle;
    while (halt(0, 0) !== 4'b0011 && cycle - start < 20000) @(posedge clk);
    err_lo = -1; err_hi = -1;
    repeat (2000) @(posedge clk);
    at_halt = consumer(0, 0);
    $display("tb_dma: EP0 IN halt 0x%x, CONSUMER %0d", halt(0, 0), at_halt);
    if (halt(0, 0) !== 4'b0011) fail($sformatf("EP0 halt: halt 0x%x, expected cause 1", halt(0, 0)));
    if (((at_halt - first - 1) & 16'hFFFF) != 0)
      fail($sformatf("EP0 halt: CONSUMER %0d at the halt, expected %0d", at_halt, first + 1));
    check_status(0, 0, first, 5, -1, "EP0 halt");

    // Store a new SETUP and watch the halt fall before CONSUMER moves
    @(posedge clk);
    setup_valid <= 1;
    @(posedge clk);
    setup_valid <= 0;
    start = cycle;
    while (cycle - start < 5000) begin
      @(posedge clk);
      if (halt(0, 0)[0] === 1'b1 && consumer(0, 0) != at_halt)
        fail($sformatf("EP0 SETUP: CONSUMER moved to %0d while HALTED read 1", consumer(0, 0)));
      if (halt(0, 0)[0] === 1'b1 && halt(0, 0) !== 4'b0011)
        fail($sformatf("EP0 SETUP: halt 0x%x while HALTED read 1", halt(0, 0)));
      if (halt(0, 0) === 4'd0 && fell_at < 0) fell_at = int'(cycle - start);
      if (((consumer(0, 0) - first - 3) & 16'hFFFF) == 0 && fell_at >= 0) break;
    end
    $display("tb_dma: EP0 SETUP, halt fell at +%0d, CONSUMER %0d", fell_at, consumer(0, 0));
    if (fell_at < 0 || fell_at > 4)
      fail($sformatf("EP0 SETUP: halt fell at +%0d, expected within 4 cycles", fell_at));
    wait_consumer(0, 0, first + 3, "EP0 SETUP retire");
    repeat (200) @(posedge clk);
    if (halt(0, 0) !== 4'd0) fail($sformatf("EP0 SETUP: halt 0x%x after the retire", halt(0, 0)));
    for (int k = 1; k < 3; k++) check_status(0, 0, first + k, 3, 0, "EP0 SETUP retire");

    // Serve the new data stage
    d.addr = HIGH + 64'h6_4000; d.len = 100; d.eot = 1; d.ioc = 1;
    random_buffer(d.addr, d.len, data);
    post(0, 0, d);
    wait_consumer(0, 0, first + 4, "EP0 new data stage");
    repeat (50) @(posedge clk);
    check_status(0, 0, first + 3, 1, 100, "EP0 new data stage");
    if (halt(0, 0) !== 4'd0) fail("EP0 new data stage: ring halted");
  endtask


  // A new SETUP arrives in the very cycle in which the halt of an EP0 IN ring
  // would first show. The halt does not show yet when the SETUP is stored, so
  // it must stay hidden until the queued descriptors are written, and HALTED
  // must never read 1 while CONSUMER moves.
  task automatic test_ep0_setup_show_race();
    desc_t d;
    byte data[$];
    int first;
    int shown_consumer = -1;
    bit hit = 0;
    longint start;
    $display("tb_dma: SETUP in the cycle an EP0 IN halt would show");
    setup_ring(0, 0, HIGH + 64'h5000, 3, 512);
    first = producer[0][0];
    repeat (4) @(posedge clk);
    for (int k = 0; k < 3; k++) begin
      d.addr = HIGH + 64'h6_0000 + 64'h1000 * k; d.len = 300; d.eot = 1; d.ioc = 1;
      random_buffer(d.addr, d.len, data);
      if (k == 0) begin err_lo = d.addr + 8; err_hi = err_lo + 1; end
      post(0, 0, d, 0);
    end
    doorbell(0, 0, producer[0][0]);

    // Drive the SETUP for the cycle whose edge would first show the halt
    start = cycle;
    while (cycle - start < 20000) begin
      @(negedge clk);
      if (u_dma.u_desc.u_index.halted_q[0] && !u_dma.u_desc.u_index.halt_shown_q[0] &&
          !(u_dma.u_desc.u_index.chan_active[0] && u_dma.u_desc.u_index.chan_ep[0] == 4'd0) &&
          u_dma.u_desc.u_index.dequeue_q[0] == u_dma.u_desc.u_index.consumer_q[0] &&
          !u_dma.u_desc.u_index.resp_valid && !u_dma.u_desc.u_index.park_abort[0] &&
          !u_dma.u_desc.u_index.ring_retiring[0]) begin
        setup_valid = 1;
        hit = 1;
        @(negedge clk);
        setup_valid = 0;
        break;
      end
    end
    err_lo = -1; err_hi = -1;
    if (!hit) fail("EP0 SETUP race: the halt never came near showing");
    $display("tb_dma: SETUP at cycle %0d, CONSUMER %0d, dequeue %0d, producer %0d", cycle,
             consumer(0, 0), u_dma.u_desc.u_index.dequeue_q[0], producer[0][0]);

    // Watch HALTED and CONSUMER while the queued descriptors are written
    start = cycle;
    while (cycle - start < 5000) begin
      @(posedge clk);
      if (halt(0, 0)[0] === 1'b1) begin
        if (shown_consumer < 0) begin
          shown_consumer = consumer(0, 0);
          $display("tb_dma: HALTED reads 1 at +%0d, CONSUMER %0d", int'(cycle - start),
                   shown_consumer);
        end else if (consumer(0, 0) != shown_consumer) begin
          fail($sformatf("EP0 SETUP race: CONSUMER moved from %0d to %0d while HALTED read 1",
                         shown_consumer, consumer(0, 0)));
          shown_consumer = consumer(0, 0);
        end
      end else begin
        shown_consumer = -1;
      end
    end
    $display("tb_dma: EP0 SETUP race: halt 0x%x, CONSUMER %0d (first %0d)", halt(0, 0),
             consumer(0, 0), first);
    if (((consumer(0, 0) - first - 3) & 16'hFFFF) != 0)
      fail($sformatf("EP0 SETUP race: CONSUMER %0d, expected %0d", consumer(0, 0), first + 3));
  endtask

  // The status write of an IN descriptor fails while the next one waits for a
  // fill slot that the host never frees: the halt must not wait for the host
  task automatic test_wb_error_wait();
    desc_t d0, d1;
    byte data0[$], data1[$];
    int first = producer[0][1];
    int packets = in_packets[1].size();
    int moved;
    int returned = errors_returned;
    int at_halt;
    longint start;
    longint area = HIGH + 64'h5_0000;
    $display("tb_dma: status write error while the next IN descriptor waits for the host");
    host_reads_in = 0;
    d0.addr = area + 3; d0.len = 300; d0.eot = 1; d0.ioc = 1;
    d1.addr = area + 64'h1005; d1.len = 1024 * 5; d1.eot = 0; d1.ioc = 1;
    random_buffer(d0.addr, d0.len, data0);
    random_buffer(d1.addr, d1.len, data1);
    slow_lo = desc_address(0, 1, first) + 8;
    slow_hi = slow_lo + 8;
    slow_ns = 5000.0;
    slow_err = 1;
    post(0, 1, d0, 0);
    post(0, 1, d1, 0);
    doorbell(0, 1, producer[0][1]);

    // Wait for the error response
    start = cycle;
    while (errors_returned == returned && cycle - start < 20000) @(posedge clk);
    if (errors_returned == returned) fail("status write error: no error response returned");
    if (in_packets[1].size() - packets != in_slots)
      fail($sformatf("status write error: %0d packets filled at the error, expected %0d",
                     in_packets[1].size() - packets, in_slots));

    // HALTED must show within a bound, with both descriptors completed
    start = cycle;
    while (halt(0, 1)[0] !== 1'b1 && cycle - start < 2000) @(posedge clk);
    $display("tb_dma: status write error, halt 0x%x after %0d cycles, CONSUMER %0d", halt(0, 1),
             cycle - start, consumer(0, 1));
    if (halt(0, 1) !== 4'b0011)
      fail($sformatf("status write error: halt 0x%x 2000 cycles after the error, expected 0x3",
                     halt(0, 1)));
    at_halt = consumer(0, 1);
    if (((at_halt - first - 2) & 16'hFFFF) != 0)
      fail($sformatf("status write error: CONSUMER %0d at the halt, expected %0d", at_halt,
                     first + 2));
    repeat (3000) @(posedge clk);
    if (consumer(0, 1) != at_halt || halt(0, 1) !== 4'b0011)
      fail($sformatf("status write error: CONSUMER %0d halt 0x%x after the halt showed",
                     consumer(0, 1), halt(0, 1)));

    // The first status is left as written, the second is aborted with the whole packets
    if (status_of(0, 1, first) !== 32'd0)
      fail($sformatf("status write error: failed status reads 0x%08x", status_of(0, 1, first)));
    moved = 0;
    for (int p = packets + 1; p < in_packets[1].size(); p++) begin
      foreach (in_packets[1][p].data[n])
        if (in_packets[1][p].data[n] !== data1[moved + n]) begin
          fail($sformatf("status write error: packet %0d byte %0d differs", p, n));
          break;
        end
      moved += in_packets[1][p].data.size();
    end
    if (in_packets[1].size() - packets != in_slots)
      fail($sformatf("status write error: %0d packets after the halt, expected %0d",
                     in_packets[1].size() - packets, in_slots));
    check_status(0, 1, first + 1, 3, moved, "status write error");
    slow_lo = -1;
    slow_hi = -1;
    slow_ns = 0.0;
    slow_err = 0;

    // Resume the ring from CONSUMER
    host_reads_in = 1;
    command(0, 1, 5'b00010);
    d0.addr = area + 64'h3000; d0.len = 200; d0.eot = 1; d0.ioc = 1;
    random_buffer(d0.addr, d0.len, data0);
    post(0, 1, d0);
    wait_consumer(0, 1, first + 3, "status write error, resume");
    repeat (50) @(posedge clk);
    check_status(0, 1, first + 2, 1, 200, "status write error, resume");
    if (halt(0, 1) !== 4'd0) fail("status write error, resume: ring halted");
  endtask

  // Abort IN 1 around the release of its last descriptor while IN 2 waits. The
  // release cycle is measured in a pass without the abort, and each pass reports
  // where its abort reached the channel.
  longint rel_a_cycle = -1, rel_abort_cycle = -1, rel_probe_cycle = -1;
  int rel_drops = 0;
  bit rel_watch = 0;
  int rel_activations[$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dma.u_desc.g_chan[0].u_chan.release_now && u_dma.u_desc.g_chan[0].u_chan.ep_q == 4'd1)
        rel_a_cycle <= cycle;
      if (u_dma.u_desc.g_chan[0].u_chan.abort_ring[1] && rel_abort_cycle < 0)
        rel_abort_cycle <= cycle;
      if (u_dma.u_desc.abort_ring[3]) rel_probe_cycle <= cycle;
      if (rel_watch && !u_dma.u_desc.g_chan[0].u_chan.active_q &&
          u_dma.u_desc.g_chan[0].u_chan.next_found)
        rel_activations.push_back(int'(u_dma.u_desc.g_chan[0].u_chan.next_ep));
      if (rel_watch && u_dma.u_desc.g_chan[0].u_chan.release_now &&
          u_dma.u_desc.g_chan[0].u_chan.ep_q == 4'd2)
        rel_drops <= rel_drops + 1;
      if (rel_watch && u_dma.in_desc_take && u_dma.in_desc_ep == 4'd2) rel_watch <= 0;
    end
  end

  task automatic release_abort_pass(input bit with_abort, input longint at, output longint taken,
                                    output longint released, output longint aborted);
    desc_t a, b;
    byte data_a[$], data_b[$];
    int index_a = producer[0][1];
    int index_b = producer[0][2];
    logic [31:0] status;
    longint start;
    a.addr = HIGH + 64'h1_0000; a.len = 64; a.eot = 1; a.ioc = 1;
    b.addr = HIGH + 64'h2_0000; b.len = 96; b.eot = 1; b.ioc = 1;
    random_buffer(a.addr, a.len, data_a);
    random_buffer(b.addr, b.len, data_b);
    rel_a_cycle = -1;
    rel_abort_cycle = -1;
    rel_drops = 0;
    rel_activations = {};
    post(0, 1, a);
    while (!(u_dma.in_desc_take && u_dma.in_desc_ep == 4'd1)) @(posedge clk);
    taken = cycle;
    rel_watch = 1;
    post(0, 2, b);
    if (with_abort) begin
      register_port.get(1);
      while (cycle < taken + at) @(posedge clk);
      cmd_valid <= 1;
      cmd_in <= 1;
      cmd_ep <= 4'd1;
      cmd_bits <= 5'b00001;
      @(posedge clk);
      cmd_valid <= 0;
      register_port.put(1);
    end
    start = cycle;
    while (consumer(0, 2) != ((index_b + 1) & 16'hFFFF) && cycle - start < 20000) @(posedge clk);
    repeat (2000) @(posedge clk);
    released = rel_a_cycle;
    aborted = rel_abort_cycle;

    // Check that IN 2 is served in the first activation after IN 1 leaves
    if (rel_activations.size() == 0 || rel_activations[0] != 2)
      fail($sformatf("release abort: activations after IN 1 left %p, expected IN 2 first",
                     rel_activations));
    if (rel_drops != 0)
      fail($sformatf("release abort: IN 2 released %0d times before its take", rel_drops));
    check_status(0, 2, index_b, 1, b.len, "release abort, IN 2");

    // Check IN 1 by the abort rules
    if (consumer(0, 1) != ((index_a + 1) & 16'hFFFF))
      fail($sformatf("release abort: IN 1 CONSUMER %0d, expected %0d", consumer(0, 1),
                     index_a + 1));
    status = status_of(0, 1, index_a);
    $display("tb_dma: release abort, IN 1 status 0x%08x halt 0x%x, activations %p", status,
             halt(0, 1), rel_activations);
    if (status[31] !== 1'b1 || !(status[27:24] == 4'd1 && status[23:0] == 24'(a.len) ||
                                 status[27:24] == 4'd3 && with_abort))
      fail($sformatf("release abort: IN 1 status 0x%08x", status));
    if (status[27:24] == 4'd3 && halt(0, 1) !== 4'b1001)
      fail($sformatf("release abort: IN 1 aborted with halt 0x%x", halt(0, 1)));
    if (halt(0, 1) !== 4'd0 && halt(0, 1) !== 4'b1001)
      fail($sformatf("release abort: IN 1 halt 0x%x", halt(0, 1)));
    if (halt(0, 1) !== 4'd0) command(0, 1, 5'b00010);
    if (halt(0, 2) !== 4'd0) fail($sformatf("release abort: IN 2 halt 0x%x", halt(0, 2)));
    repeat (100) @(posedge clk);
  endtask

  task automatic test_release_abort();
    longint taken, released, aborted, delay, latency;
    int hits[int];
    busy_pct = 0;

    // Measure the command latency on an idle ring
    register_port.get(1);
    @(posedge clk);
    cmd_valid <= 1;
    cmd_in <= 1;
    cmd_ep <= 4'd3;
    cmd_bits <= 5'b00001;
    taken = cycle;
    @(posedge clk);
    cmd_valid <= 0;
    register_port.put(1);
    repeat (20) @(posedge clk);
    latency = rel_probe_cycle - taken;
    $display("tb_dma: release abort, command reaches the channel after %0d cycles", latency);
    if (rel_probe_cycle < 0) fail("release abort: the abort of IN 3 never reached the rings");

    release_abort_pass(0, 0, taken, released, aborted);
    delay = released - taken;
    $display("tb_dma: release abort, IN 1 leaves %0d cycles after its take", delay);
    if (released < 0) fail("release abort: IN 1 never released");
    for (int offset = -4; offset <= 3; offset++) begin
      release_abort_pass(1, delay + offset - latency, taken, released, aborted);
      $display("tb_dma: release abort, target %0d, abort at %0d from the release", offset,
               aborted - released);
      hits[int'(aborted-released)] = 1;
    end
    for (int offset = -3; offset <= 3; offset++)
      if (!hits.exists(offset))
        fail($sformatf("release abort: no abort reached the channel at %0d from the release",
                       offset));
  endtask

  // Abort OUT 1 around its release with a packet place kept, while OUT 3 waits
  longint out_rel_cycle = -1, out_abort_cycle = -1;
  int out_rel_drops = 0;
  bit out_rel_watch = 0;
  int out_rel_activations[$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dma.u_desc.g_chan[1].u_chan.release_now && u_dma.u_desc.g_chan[1].u_chan.ep_q == 4'd1)
        out_rel_cycle <= cycle;
      if (u_dma.u_desc.g_chan[1].u_chan.abort_ring[17] && out_abort_cycle < 0)
        out_abort_cycle <= cycle;
      if (out_rel_watch && !u_dma.u_desc.g_chan[1].u_chan.active_q &&
          u_dma.u_desc.g_chan[1].u_chan.next_found)
        out_rel_activations.push_back(int'(u_dma.u_desc.g_chan[1].u_chan.next_ep));
      if (out_rel_watch && u_dma.u_desc.g_chan[1].u_chan.release_now &&
          u_dma.u_desc.g_chan[1].u_chan.ep_q == 4'd3)
        out_rel_drops <= out_rel_drops + 1;
      if (out_rel_watch && u_dma.out_desc_take && u_dma.out_desc_ep == 4'd3) out_rel_watch <= 0;
    end
  end

  task automatic release_abort_out_pass(input longint at, input bit after_release,
                                        output longint taken, output longint released,
                                        output longint aborted);
    desc_t a, b;
    byte packet_a[$], packet_b[$];
    int index_a = producer[1][1];
    int index_b = producer[1][3];
    logic [31:0] status;
    longint start;
    string what = "release abort OUT";
    a.addr = HIGH + 64'h8_0003; a.len = 500; a.ioc = 1; a.eot = 0;
    b.addr = HIGH + 64'hC_0005; b.len = 1000; b.ioc = 1; b.eot = 0;
    for (int n = 0; n < 1000; n++) packet_a.push_back(8'($urandom));
    for (int n = 0; n < 200; n++) packet_b.push_back(8'($urandom));
    out_rel_cycle = -1;
    out_abort_cycle = -1;
    out_rel_drops = 0;
    out_rel_activations = {};
    out_queue[1].push_back(packet_a);
    post(1, 1, a);
    while (!(u_dma.out_desc_take && u_dma.out_desc_ep == 4'd1)) @(posedge clk);
    taken = cycle;
    out_rel_watch = 1;
    out_queue[3].push_back(packet_b);
    post(1, 3, b);
    if (after_release) begin
      while (out_rel_cycle < 0 && cycle - taken < 20000) @(posedge clk);
      at = out_rel_cycle - taken + 50;
    end
    register_port.get(1);
    while (cycle < taken + at) @(posedge clk);
    cmd_valid <= 1;
    cmd_in <= 0;
    cmd_ep <= 4'd1;
    cmd_bits <= 5'b00001;
    @(posedge clk);
    cmd_valid <= 0;
    register_port.put(1);
    start = cycle;
    while ((out_queue[1].size() != 0 || consumer(1, 3) != ((index_b + 1) & 16'hFFFF)) &&
           cycle - start < 20000)
      @(posedge clk);
    repeat (500) @(posedge clk);
    released = out_rel_cycle;
    aborted = out_abort_cycle;
    status = status_of(1, 1, index_a);
    $display("tb_dma: %s, OUT 1 status 0x%08x halt 0x%x, activations %p", what, status,
             halt(1, 1), out_rel_activations);

    // Check that OUT 3 is served in the first activation after OUT 1 leaves
    if (out_rel_activations.size() == 0 || out_rel_activations[0] != 3)
      fail($sformatf("%s: activations after OUT 1 left %p, expected OUT 3 first", what,
                     out_rel_activations));
    if (out_rel_drops != 0)
      fail($sformatf("%s: OUT 3 released %0d times before its take", what, out_rel_drops));
    if (consumer(1, 3) != ((index_b + 1) & 16'hFFFF)) fail($sformatf("%s: OUT 3 not done", what));

    // Check OUT 1 by the abort rules, the rest of its packet released
    if (out_queue[1].size() != 0) fail($sformatf("%s: the rest of OUT 1's packet stayed", what));
    if (consumer(1, 1) != ((index_a + 1) & 16'hFFFF))
      fail($sformatf("%s: OUT 1 CONSUMER %0d, expected %0d", what, consumer(1, 1), index_a + 1));
    if (status[31] !== 1'b1 || !(status[27:24] == 4'd1 && status[23:0] == 24'(a.len) ||
                                 status[27:24] == 4'd3))
      fail($sformatf("%s: OUT 1 status 0x%08x", what, status));
    if (status[27:24] == 4'd3 && halt(1, 1) !== 4'b1001)
      fail($sformatf("%s: OUT 1 aborted with halt 0x%x", what, halt(1, 1)));
    if (halt(1, 1) !== 4'd0 && halt(1, 1) !== 4'b1001)
      fail($sformatf("%s: OUT 1 halt 0x%x", what, halt(1, 1)));
    if (halt(1, 1) !== 4'd0) command(1, 1, 5'b00010);
    if (halt(1, 3) !== 4'd0) fail($sformatf("%s: OUT 3 halt 0x%x", what, halt(1, 3)));
    out_queue[1] = {};
    out_queue[3] = {};
    repeat (100) @(posedge clk);
  endtask

  task automatic test_release_abort_out();
    longint taken, released, aborted, delay;
    int hits[int];
    busy_pct = 0;
    release_abort_out_pass(0, 1, taken, released, aborted);
    delay = released - taken;
    $display("tb_dma: release abort OUT, OUT 1 leaves %0d cycles after its take", delay);
    if (released < 0) fail("release abort OUT: OUT 1 never released");
    for (int offset = -4; offset <= 3; offset++) begin
      release_abort_out_pass(delay + offset - 1, 0, taken, released, aborted);
      $display("tb_dma: release abort OUT, target %0d, abort at %0d from the release", offset,
               aborted - released);
      hits[int'(aborted-released)] = 1;
    end
    // An abort before the release moves the release, so only one early offset is reached
    if (!hits.exists(-4)) fail("release abort OUT: no abort reached the channel before the release");
    for (int offset = 0; offset <= 3; offset++)
      if (!hits.exists(offset))
        fail($sformatf("release abort OUT: no abort reached the channel at %0d from the release",
                       offset));
  endtask

  // Watch that CONSUMER stays put while HALTED reads 1, for one ring
  bit still_watch = 0;
  int still_out = 0, still_ep = 0;
  int still_at = -1;
  always @(posedge clk) begin
    if (still_watch && halt(still_out, still_ep)[0] === 1'b1) begin
      if (still_at < 0) still_at = consumer(still_out, still_ep);
      else if (consumer(still_out, still_ep) != still_at) begin
        fail($sformatf("%s %0d: CONSUMER moved from %0d to %0d while HALTED read 1",
                       still_out ? "OUT" : "IN", still_ep, still_at, consumer(still_out, still_ep)));
        still_at = consumer(still_out, still_ep);
      end
    end else begin
      still_at = -1;
    end
  end

  // A fetch error of an isochronous IN ring whose two earlier completions are held, swept
  // against the report of the first held packet. The held completions not yet reported are
  // written as aborted, and HALTED shows without waiting for the buffer.
  task automatic test_iso_fetch_error_held();
    desc_t desc;
    byte data[$];
    int first, base, reported;
    longint start;
    string what;
    setup_ring(0, 3, HIGH + 64'h3400, 4, 512);
    in_cfg[32*3+1+:2] = 2'd1;
    iso_model[3] = 1;
    repeat (4) @(posedge clk);
    still_out = 0; still_ep = 3; still_watch = 1;
    for (int offset = -1; offset < 13; offset++) begin
      what = offset < 0 ? "isochronous IN fetch error with two held completions" :
          $sformatf("isochronous IN fetch error %0d cycles after a held packet is reported", offset);
      $display("tb_dma: %s", what);
      first = in_packets[3].size();
      base = producer[0][3];
      for (int d = 0; d < 2; d++) post_one_in(3, HIGH + 64'hC_8000 + 64'h400 * d, 200, 0, desc, data);
      wait_packets(3, first + 2, {what, ", two packets held"});
      repeat (200) @(posedge clk);
      desc.addr = HIGH + 64'hC_9000; desc.len = 100; desc.eot = 1; desc.ioc = 0;
      err_lo = desc_address(0, 3, base + 2);
      err_hi = err_lo + 8;
      reported = 0;
      fork
        if (offset >= 0) begin
          iso_report(3, 0, what);
          reported = 1;
        end
        begin
          if (offset >= 0) repeat (offset) @(posedge clk);
          post(0, 3, desc);
        end
      join
      start = cycle;
      while (halt(0, 3)[0] !== 1'b1 && cycle - start < 3000) @(posedge clk);
      err_lo = -1; err_hi = -1;
      $display("tb_dma: %s, halt 0x%x after %0d cycles, CONSUMER %0d, ring halt pending %0d",
               what, halt(0, 3), int'(cycle - start), consumer(0, 3) - base,
               u_dma.u_desc.u_index.halted_q[3]);
      if (halt(0, 3) !== 4'b0011)
        fail($sformatf("%s: halt 0x%x 3000 cycles after the fetch error, expected 0x3", what,
                       halt(0, 3)));
      if (((consumer(0, 3) - base - 2) & 16'hFFFF) != 0)
        fail($sformatf("%s: CONSUMER %0d, expected %0d", what, consumer(0, 3), base + 2));
      if (reported) check_status(0, 3, base, 1, 200, what);
      for (int d = reported; d < 2; d++) check_status(0, 3, base + d, 3, 0, what);
      if (status_of(0, 3, base + 2) !== 32'd0)
        fail($sformatf("%s: failed descriptor has status 0x%08x", what, status_of(0, 3, base + 2)));

      // Report what is left so the next pass starts clean
      while (in_taken[3] < in_packets[3].size()) iso_report(3, 1, {what, ", clean up"});
      wait_consumer(0, 3, base + 2, {what, ", clean up"});
      repeat (100) @(posedge clk);
      $display("tb_dma: %s, after the reports halt 0x%x, statuses 0x%08x 0x%08x", what, halt(0, 3),
               status_of(0, 3, base), status_of(0, 3, base + 1));
      if (halt(0, 3) !== 4'b0011) fail($sformatf("%s: halt 0x%x after the reports", what, halt(0, 3)));

      // Resume, and send the descriptor whose fetch failed
      first = in_packets[3].size();
      command(0, 3, 5'b00010);
      wait_packets(3, first + 1, {what, ", resume"});
      iso_report(3, 0, {what, ", resume"});
      wait_consumer(0, 3, base + 3, {what, ", resume"});
      repeat (50) @(posedge clk);
      check_status(0, 3, base + 2, 1, 100, {what, ", resume"});
    end
    still_watch = 0;
  endtask

  string test_name;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "transfer";
    if ($test$plusargs("nobackpressure")) busy_pct = 0;
    for (int n = 0; n < MEM_BYTES; n++) mem[n] = (n < 'h10000) ? 8'h00 : 8'($urandom);
    for (int e = 0; e < 16; e++) begin
      producer[0][e] = 0;
      producer[1][e] = 0;
      in_taken[e%(IN_EPS+1)] = 0;
    end

    repeat (4) @(posedge clk);
    rst_n <= 1;
    repeat (4) @(posedge clk);

    // Rings: IN 1 ends 48 bytes before a 4 KB boundary to split a fetch group
    setup_ring(0, 1, HIGH + 64'h0FD0, 3, 1024);
    setup_ring(0, 2, HIGH + 64'h2000, 2, 512);
    setup_ring(1, 1, HIGH + 64'h3000, 3, 1024);
    setup_ring(1, 3, HIGH + 64'h3100, 4, 1024);
    repeat (4) @(posedge clk);

    case (test_name)
      "transfer": begin
        run_in(1, 10, 3000, HIGH + 64'h1_0000, "IN unaligned");
        run_in(2, 6, 1500, HIGH + 64'h2_0000, "IN wrap, 512-byte packets");
        run_out(1, 12, 8, HIGH + 64'h8_0000, "OUT unaligned");
        run_out(3, 8, 6, HIGH + 64'h9_0000, "OUT second ring");
        fork
          run_in(2, 6, 3000, HIGH + 64'h2_0000, "IN with the host paused");
          begin
            host_reads_in = 0;
            repeat (20000) @(posedge clk);
            host_reads_in = 1;
          end
        join
        fork
          run_in(1, 8, 4000, HIGH + 64'h3_0000, "IN concurrent");
          run_out(1, 16, 8, HIGH + 64'hA_0000, "OUT concurrent");
          run_in(2, 5, 2000, HIGH + 64'h4_0000, "IN concurrent second");
        join
        $display("tb_dma: most reads open %0d, most writes open %0d", max_reads_open,
                 max_writes_open);
        if (max_reads_open != 4 || max_writes_open < 2)
          fail("outstanding bursts never reached four");
      end
      "abort": test_abort();
      "errors": test_errors();
      "throughput": test_throughput();
      "reset": test_reset();
      "park": test_park();
      "setup": test_setup();
      "iso": test_iso();
      "handover": test_handover();
      "hold": test_hold();
      "out_disable": test_out_disable();
      "inpark": test_inpark();
      "inpark_abort": test_inpark_abort();
      "ep0park": test_ep0park();
      "fetch_race": test_fetch_race();
      "out_fetch_race": test_out_fetch_race();
      "abort_handback": test_abort_handback();
      "handback_fetch_error": test_handback_fetch_error();
      "load_handback": test_load_handback();
      "zlp_handback": test_zlp_handback();
      "resp_pairing": test_resp_pairing();
      "halt_handback": test_halt_handback();
      "out_park_fetch_error": test_out_park_fetch_error();
      "out_park_halt": test_out_park_halt();
      "out_park_group_error": test_out_park_group_error();
      "out_park_group_own_error": test_out_park_group_own_error();
      "kept_fetch_error": kept_halt(0);
      "kept_malformed": kept_halt(1);
      "kept_write_error": kept_halt(2);
      "out_mid_packet": test_out_mid_packet();
      "out_mid_abort": test_out_mid_abort();
      "out_mid_fetch_error": test_out_mid_fetch_error();
      "out_mid_disable": test_out_mid_disable();
      "out_mid_wb_error": test_out_mid_wb_error();
      "out_park_abort_sweep": test_out_park_abort_sweep();
      "ep0_halt_setup": test_ep0_halt_setup();
      "ep0_setup_show_race": test_ep0_setup_show_race();
      "wb_error_wait": test_wb_error_wait();
      "release_abort": test_release_abort();
      "release_abort_out": test_release_abort_out();
      "iso_fetch_error_held": test_iso_fetch_error_held();
      default: $fatal(1, "FATAL unknown test %s", test_name);
    endcase

    repeat (100) @(posedge clk);
    if (errors != 0) $fatal(1, "FAIL tb_dma %s: %0d errors", test_name, errors);
    $display("PASS tb_dma %s", test_name);
    $finish;
  end

endmodule
