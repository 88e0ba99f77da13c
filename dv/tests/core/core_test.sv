// End-to-end protocol and DMA tests

/* verilator lint_off DECLFILENAME */  // The testbench top instantiates every test module as tb_test
/* verilator lint_off UNUSEDSIGNAL */  // Register words and completion flags are used in part
/* verilator lint_off ZERODLY */  // Delays in microseconds come from task arguments

module tb_test #(
    parameter integer GEN2_EN = 1,
    parameter integer IN_EPS = 15,
    parameter integer OUT_EPS = 15,
    parameter integer TIMER_SCALE = 6,
    parameter integer SELF_TEST = 0
);

  import core_pkg::*;
  import core_host_pkg::*;

  `include "az_regmap.vh"
  `include "az_packet.vh"
  `include "az_ltssm_states.vh"

  localparam longint unsigned BUFFER_AREA = 64'h0000_0002_0000_0000;
  localparam longint unsigned BUFFER_STRIDE = 64'h0001_0000;

  string name = "get_descriptor";
  int failures = 0;
  int buffers_used = 0;
  int out_part_base = 2;
  int buf_banks = 1;
  bit gen2 = 1'b0;

  //---------------------------------------------------------------------------
  // AXI memory in place of the quiet slave of the testbench top
  core_clock_if core_clock (.clk(tb.core_clk));

  wire awready;
  wire wready;
  wire [3:0] bid;
  wire [1:0] bresp;
  wire bvalid;
  wire arready;
  wire [3:0] rid;
  wire [63:0] rdata;
  wire [1:0] rresp;
  wire rlast;
  wire rvalid;

  tb_axi_mem #(
      .ID_W  (4),
      .ADDR_W(64)
  ) memory (
      .clk(tb.core_clk),
      .rst_n(tb.core_rst_n),
      .awid(tb.axi_awid),
      .awaddr(tb.axi_awaddr),
      .awlen(tb.axi_awlen),
      .awsize(tb.axi_awsize),
      .awburst(tb.axi_awburst),
      .awlock(tb.axi_awlock),
      .awcache(tb.axi_awcache),
      .awprot(tb.axi_awprot),
      .awvalid(tb.axi_awvalid),
      .awready(awready),
      .wdata(tb.axi_wdata),
      .wstrb(tb.axi_wstrb),
      .wlast(tb.axi_wlast),
      .wvalid(tb.axi_wvalid),
      .wready(wready),
      .bid(bid),
      .bresp(bresp),
      .bvalid(bvalid),
      .bready(tb.axi_bready),
      .arid(tb.axi_arid),
      .araddr(tb.axi_araddr),
      .arlen(tb.axi_arlen),
      .arsize(tb.axi_arsize),
      .arburst(tb.axi_arburst),
      .arlock(tb.axi_arlock),
      .arcache(tb.axi_arcache),
      .arprot(tb.axi_arprot),
      .arvalid(tb.axi_arvalid),
      .arready(arready),
      .rid(rid),
      .rdata(rdata),
      .rresp(rresp),
      .rlast(rlast),
      .rvalid(rvalid),
      .rready(tb.axi_rready)
  );

  // Override the tied-off slave inputs of the controller
  initial begin
    force tb.dut.axi_awready = awready;
    force tb.dut.axi_wready = wready;
    force tb.dut.axi_bid = bid;
    force tb.dut.axi_bresp = bresp;
    force tb.dut.axi_bvalid = bvalid;
    force tb.dut.axi_arready = arready;
    force tb.dut.axi_rid = rid;
    force tb.dut.axi_rdata = rdata;
    force tb.dut.axi_rresp = rresp;
    force tb.dut.axi_rlast = rlast;
    force tb.dut.axi_rvalid = rvalid;
  end

  tb_core_link #(
      .DEVICE_SIDE(1'b0)
  ) host_link (
      .rx_clk(tb.phy_tx_clk),
      .rx_data(tb.host_rx_data),
      .rx_elec_idle(tb.host_rx_elec_idle),
      .rx_lfps(tb.host_rx_lfps)
  );

  tb_core_sw sw ();

  core_port host_port;
  core_host host;
  core_scoreboard boards[$];

  //---------------------------------------------------------------------------
  function automatic void check(input bit condition, input string message);
    if (!condition) begin
      failures++;
      $error("%s: %s", name, message);
    end
  endfunction

  function automatic void note(input string message);
    $display("[%0.3f us] %s: %s", $realtime / 1.0e6, name, message);
  endfunction

  function automatic core_scoreboard new_board(input string board_name);
    core_scoreboard board = new(board_name);
    boards.push_back(board);
    return board;
  endfunction

  // Unaligned buffer of its own, with random contents where the DMA reads
  function automatic longint unsigned new_buffer(input int length, input bit writable);
    longint unsigned address = BUFFER_AREA + BUFFER_STRIDE * longint'(buffers_used) +
        longint'($urandom_range(
        7, 1
    ));
    buffers_used++;
    if (writable && length > 0) memory.allow_writes(address, address + longint'(length) - 1);
    return address;
  endfunction

  function automatic void write_buffer(input longint unsigned address, input byte unsigned data[$]);
    foreach (data[i]) memory.poke(address + longint'(i), data[i]);
  endfunction

  function automatic void read_buffer(input longint unsigned address, input int length,
                                      ref byte unsigned data[$]);
    data.delete();
    for (int i = 0; i < length; i++) data.push_back(memory.peek(address + longint'(i)));
  endfunction

  //---------------------------------------------------------------------------
  // Resets and link bring-up
  task automatic reset_all();
    tb.core_rst_n = 1'b0;
    tb.link_rst_n = 1'b0;
    tb.rx_rst_n   = 1'b0;
    #200000.0;
    tb.rx_rst_n   = 1'b1;
    tb.link_rst_n = 1'b1;
    @(posedge tb.core_clk);
    #300.0;
    tb.core_rst_n = 1'b1;
    repeat (4) @(posedge tb.core_clk);
  endtask

  task automatic bring_up();
    logic [31:0] value;
    logic [31:0] control = '0;
    realtime start;
    real limit_us = 400.0 + 4000.0 / (2.0 ** TIMER_SCALE) + 2000.0 / (2.0 ** TIMER_SCALE) +
        (gen2 ? 1500.0 : 0.0);

    // Identify the build
    sw.read(REG_ID, value);
    check(value == AZ_ID_VALUE, $sformatf("ID 0x%08h", value));
    sw.read(REG_HWCFG, value);
    check(value[0] == (GEN2_EN != 0) && int'(value[5:1]) == IN_EPS && int'(value[10:6]) == OUT_EPS,
          $sformatf("HWCFG 0x%08h", value));
    buf_banks = int'(value[13:12]);
    out_part_base = 2;

    // Connect and train against the host, at Gen 1 unless +gen2 is given
    sw.write(REG_IRQ_ENABLE, 32'h0000_03FF);
    control[LINK_CTRL_CONNECT] = 1'b1;
    control[LINK_CTRL_GEN1_ONLY] = (GEN2_EN != 0) && !gen2;
    tb.host.gen2 = gen2;
    tb.host.enable = 1'b1;
    sw.write(REG_LINK_CTRL, control);
    start = $realtime;
    while (!(int'(tb.host.ltssm) == int'(LT_U0) && tb.host.port_config_done)) begin
      repeat (64) @(posedge tb.core_clk);
      if (($realtime - start) / 1.0e6 > limit_us) begin
        $fatal(
            1, "%s",
            $sformatf(
                "%s: no Port Configuration exchange within %0.0f us: host in state %0d after %0d U0 entries, %0d headers and %0d link commands received",
                name, limit_us, tb.host.ltssm, tb.host.u0_entries, tb.host.rx_headers,
                tb.host.rx_commands));
      end
    end
    note("link in U0, Port Configuration exchanged");
    repeat (200) @(posedge tb.core_clk);
    sw.read(REG_IRQ_STATUS, value);
    check(value[IRQ_U0_ENTRY] && value[IRQ_PORT_CONFIG], $sformatf(
          "IRQ_STATUS 0x%08h after bring-up, expected U0_ENTRY and PORT_CONFIG", value));
    sw.write(REG_IRQ_STATUS, 32'hFFFF_FFFF);

    // Control endpoint rings, one 1 KB partition each
    sw.setup_endpoint(1'b1, 0, EPTYPE_CONTROL, EP0_MAX_PACKET, 1, 3, 0, 2);
    sw.setup_endpoint(1'b0, 0, EPTYPE_CONTROL, EP0_MAX_PACKET, 1, 3, 0, 2);

    // Error counts for the check at the end
    link_take_counts();
  endtask

  //---------------------------------------------------------------------------
  // Control transfers
  function automatic logic [63:0] make_request(input logic [7:0] request_type,
                                               input logic [7:0] request, input int value,
                                               input int index, input int length);
    return {16'(length), 16'(index), 16'(value), request, request_type};
  endfunction

  // Software side of a control read
  task automatic answer_control_in(input logic [63:0] request, input byte unsigned data[$]);
    logic [63:0] seen;
    logic [7:0] tag;
    logic [31:0] value;
    longint unsigned buffer;
    int index;
    bit ok;
    sw.wait_irq(IRQ_SETUP, 400, ok);
    if (!ok) return;
    sw.read_setup(seen, tag);
    check(seen == request, $sformatf("SETUP %016h, host sent %016h", seen, request));
    buffer = new_buffer(data.size(), 1'b0);
    write_buffer(buffer, data);
    index = sw.put_descriptor(1'b1, 0, buffer, data.size(), 1'b1, 1'b1);
    sw.doorbell(1'b1, 0, tag);
    sw.wait_consumer(1'b1, 0, sw.producer[1][0], 400, ok);
    sw.check_descriptor(1'b1, 0, index, 1, data.size());
    sw.read(REG_EP_IRQ_IN, value);
    check(value[0], $sformatf("EP_IRQ_IN 0x%08h after an EP0 IN descriptor with IOC", value));
    sw.write(REG_EP_IRQ_IN, 32'h1);
    sw.ep0_command(1'b0, 1'b1, tag);
  endtask

  // Software side of a control write
  task automatic answer_control_out(input logic [63:0] request, input int length,
                                    input core_scoreboard board);
    logic [63:0] seen;
    logic [7:0] tag;
    longint unsigned buffer;
    byte unsigned data[$];
    int index;
    bit ok;
    sw.wait_irq(IRQ_SETUP, 400, ok);
    if (!ok) return;
    sw.read_setup(seen, tag);
    check(seen == request, $sformatf("SETUP %016h, host sent %016h", seen, request));
    buffer = new_buffer(EP0_MAX_PACKET, 1'b1);
    index  = sw.put_descriptor(1'b0, 0, buffer, EP0_MAX_PACKET, 1'b1, 1'b0);
    sw.doorbell(1'b0, 0, tag);
    sw.wait_consumer(1'b0, 0, sw.producer[0][0], 400, ok);
    sw.check_descriptor(1'b0, 0, index, 2, length);
    read_buffer(buffer, length, data);
    board.consume(data, "EP0 OUT buffer");
    sw.ep0_command(1'b0, 1'b1, tag);
  endtask

  // Software side of a request without data
  task automatic answer_no_data(input logic [63:0] request, input int expected_address);
    logic [63:0] seen;
    logic [7:0] tag;
    logic [31:0] value;
    bit ok;
    sw.wait_irq(IRQ_SETUP, 400, ok);
    if (!ok) return;
    sw.read_setup(seen, tag);
    check(seen == request, $sformatf("SETUP %016h, host sent %016h", seen, request));
    sw.read(REG_DEV_ADDR, value);
    check(int'(value[6:0]) == expected_address, $sformatf(
          "DEV_ADDR %0d before the status stage, expected %0d", value[6:0], expected_address));
    repeat (500) @(posedge tb.core_clk);
    sw.ep0_command(1'b0, 1'b1, tag);
  endtask

  task automatic control_in(input int length);
    logic [63:0] request = make_request(8'h80, 8'h06, 'h0100, 0, length);
    byte unsigned no_data[$];
    byte unsigned descriptor[$];
    byte unsigned received[$];
    core_scoreboard board = new_board($sformatf("EP0 IN %0d bytes", length));
    int result;
    fill_random(descriptor, length);
    board.produce(descriptor);
    fork
      host.control(request, no_data, received, result);
      answer_control_in(request, descriptor);
    join
    check(result == CTRL_OK, $sformatf("GET_DESCRIPTOR of %0d bytes ended with %0d", length, result
          ));
    board.consume(received, "host");
  endtask

  task automatic control_out(input int length);
    logic [63:0] request = make_request(8'h40, 8'h01, 0, 0, length);
    byte unsigned data[$];
    byte unsigned unused[$];
    core_scoreboard board = new_board($sformatf("EP0 OUT %0d bytes", length));
    int result;
    fill_random(data, length);
    board.produce(data);
    fork
      host.control(request, data, unused, result);
      answer_control_out(request, length, board);
    join
    check(result == CTRL_OK, $sformatf("control write of %0d bytes ended with %0d", length, result
          ));
  endtask

  task automatic set_address(input int address);
    logic [63:0] request = make_request(8'h00, 8'h05, address, 0, 0);
    byte unsigned no_data[$];
    byte unsigned unused[$];
    logic [31:0] value;
    int old_address = int'(host.address);
    int result;
    fork
      host.control(request, no_data, unused, result);
      answer_no_data(request, old_address);
    join
    check(result == CTRL_OK, $sformatf("SET_ADDRESS ended with %0d", result));
    sw.read(REG_DEV_ADDR, value);
    check(int'(value[6:0]) == address, $sformatf(
          "DEV_ADDR %0d after SET_ADDRESS(%0d)", value[6:0], address));
  endtask

  //---------------------------------------------------------------------------
  // Bulk transfers on endpoint 1
  task automatic bulk_out(input int length, input int max_packet, input int burst,
                          input int descriptor_length, input int part_base, input int part_size,
                          input int starve_us = 0);
    core_scoreboard board = new_board($sformatf("EP1 OUT %0d bytes", length));
    byte unsigned data[$];
    longint unsigned buffers[$];
    int lengths[$];
    int indices[$];
    int remaining = length;
    bit ok;
    bit host_ok;

    sw.setup_endpoint(1'b0, 1, EPTYPE_BULK, max_packet, burst, 4, part_base, part_size);
    fill_random(data, length);
    board.produce(data);

    // Descriptors cover the transfer, the last one ends with the short packet
    while (remaining >= 0) begin
      int take = remaining < descriptor_length ? remaining : descriptor_length;
      int size = (take < descriptor_length) ? descriptor_length : take;
      buffers.push_back(new_buffer(size, 1'b1));
      lengths.push_back(take);
      remaining -= descriptor_length;
      if (take < descriptor_length) break;
    end

    fork
      host.bulk_out(1, data, max_packet, burst, host_ok);
      begin
        foreach (buffers[i]) begin
          if (starve_us > 0 && i > 0) begin
            sw.wait_consumer(1'b0, 1, sw.producer[0][1], 2000, ok);
            #(real'(starve_us) * 1.0e6);
          end
          indices.push_back(sw.put_descriptor(
                            1'b0, 1, buffers[i], descriptor_length, i == buffers.size() - 1, 1'b0));
          sw.doorbell(1'b0, 1);
        end
        sw.wait_consumer(1'b0, 1, sw.producer[0][1], 4000, ok);
      end
    join
    check(host_ok, "bulk OUT did not complete at the host");

    // Check every descriptor and the bytes it holds
    foreach (buffers[i]) begin
      byte unsigned stored[$];
      sw.check_descriptor(1'b0, 1, indices[i], lengths[i] == descriptor_length ? 1 : 2, lengths[i]);
      read_buffer(buffers[i], lengths[i], stored);
      board.consume(stored, $sformatf("OUT descriptor %0d", i));
    end
  endtask

  task automatic bulk_in(input int lengths[$], input int max_packet, input int burst,
                         input int part_base, input int part_size, input int gap_us = 0);
    core_scoreboard board = new_board("EP1 IN");
    byte unsigned received[$];
    int indices[$];
    int total = 0;
    bit ok;
    bit host_ok;

    sw.setup_endpoint(1'b1, 1, EPTYPE_BULK, max_packet, burst, 4, part_base, part_size);
    foreach (lengths[i]) total += lengths[i];

    fork
      host.bulk_in(1, max_packet, burst, total, received, host_ok);
      begin
        foreach (lengths[i]) begin
          byte unsigned data[$];
          longint unsigned buffer = new_buffer(lengths[i], 1'b0);
          fill_random(data, lengths[i]);
          write_buffer(buffer, data);
          board.produce(data);
          if (gap_us > 0) #(real'(gap_us) * 1.0e6);
          indices.push_back(sw.put_descriptor(
                            1'b1, 1, buffer, lengths[i], 1'b1, i == lengths.size() - 1));
          sw.doorbell(1'b1, 1);
        end
        sw.wait_consumer(1'b1, 1, sw.producer[1][1], 4000, ok);
      end
    join
    check(host_ok, "bulk IN did not complete at the host");
    board.consume(received, "host");
    foreach (indices[i]) sw.check_descriptor(1'b1, 1, indices[i], 1, lengths[i]);
  endtask

  //---------------------------------------------------------------------------
  // A doorbell with the tag of a replaced SETUP must be ignored
  task automatic late_setup();
    logic [63:0] first = make_request(8'h80, 8'h06, 'h0100, 0, 18);
    logic [63:0] second = make_request(8'h80, 8'h06, 'h0200, 0, 32);
    logic [63:0] seen;
    logic [7:0] old_tag;
    logic [7:0] tag;
    byte unsigned stale[$];
    byte unsigned fresh[$];
    byte unsigned received[$];
    core_scoreboard board = new_board("EP0 IN after a replaced SETUP");
    longint unsigned buffer;
    int consumer;
    int result;
    bit ok;

    fill_random(stale, 18);
    fill_random(fresh, 32);
    board.produce(fresh);

    // First SETUP, read by software
    host.send_setup(first, ok);
    sw.wait_irq(IRQ_SETUP, 400, ok);
    sw.read_setup(seen, old_tag);
    check(seen == first, "first SETUP not captured");

    // Second SETUP replaces it before software answers
    host.send_setup(second, ok);
    sw.wait_irq(IRQ_SETUP, 400, ok);
    sw.read_setup(seen, tag);
    check(seen == second, "second SETUP not captured");
    check(tag == old_tag + 8'd1, $sformatf("SETUP_TAG %0d after %0d", tag, old_tag));

    // Stale doorbell and status command
    buffer = new_buffer(18, 1'b0);
    write_buffer(buffer, stale);
    void'(sw.put_descriptor(1'b1, 0, buffer, 18, 1'b1, 1'b1));
    sw.doorbell(1'b1, 0, old_tag);
    sw.ep0_command(1'b0, 1'b1, old_tag);
    repeat (3000) @(posedge tb.core_clk);
    sw.read_consumer(1'b1, 0, consumer);
    check(consumer == sw.producer[1][0] - 1, $sformatf(
          "EP0 IN CONSUMER %0d after a doorbell with the old tag, expected %0d",
          consumer,
          sw.producer[1][0] - 1
          ));
    check(host_port.rx.size() == 0, "device sent a packet after the stale doorbell");

    // Answer the second request properly from the same ring slot
    sw.producer[1][0] = consumer;
    buffer = new_buffer(32, 1'b0);
    write_buffer(buffer, fresh);
    fork
      begin
        host.data_in_stage(32, received, result);
        if (result == CTRL_OK) host.status_stage(1'b0, result);
      end
      begin
        void'(sw.put_descriptor(1'b1, 0, buffer, 32, 1'b1, 1'b1));
        sw.doorbell(1'b1, 0, tag);
        sw.wait_consumer(1'b1, 0, sw.producer[1][0], 400, ok);
        sw.ep0_command(1'b0, 1'b1, tag);
      end
    join
    check(result == CTRL_OK, $sformatf("second control read ended with %0d", result));
    board.consume(received, "host");
  endtask

  //---------------------------------------------------------------------------
  // SETUP to a disabled EP0, first sent with a CRC-32 error
  task automatic setup_rules();
    logic [63:0] request = make_request(8'h80, 8'h06, 'h0300, 0, 18);
    logic [63:0] seen;
    logic [31:0] value;
    logic [7:0] old_tag;
    logic [7:0] tag;
    byte unsigned descriptor[$];
    byte unsigned received[$];
    core_scoreboard board = new_board("EP0 IN after a SETUP to a disabled EP0");
    longint unsigned buffer;
    int result;
    bit ok;

    fill_random(descriptor, 18);
    board.produce(descriptor);

    // Disable both EP0 rings
    sw.write(sw.ep_reg(1'b1, 0, EPREG_CFG), 32'h0);
    sw.write(sw.ep_reg(1'b0, 0, EPREG_CFG), 32'h0);
    sw.read(REG_SETUP_TAG, value);
    old_tag = value[7:0];

    // Send the damaged SETUP, then its resend
    host.retries_seen = 0;
    host.setup_crc32_errors = 1;
    host.send_setup(request, ok);
    check(ok && host.retries_seen == 1, $sformatf(
          "SETUP to a disabled EP0: accepted %0d after %0d ACKs with Rty, expected one",
          ok,
          host.retries_seen
          ));
    sw.wait_irq(IRQ_SETUP, 400, ok);
    sw.read_setup(seen, tag);
    check(seen == request, $sformatf("SETUP %016h, host sent %016h", seen, request));
    check(tag == old_tag + 8'd1, $sformatf(
          "SETUP_TAG %0d after %0d, expected the good SETUP alone to count", tag, old_tag));

    // Enable EP0 and answer the request
    sw.setup_endpoint(1'b1, 0, EPTYPE_CONTROL, EP0_MAX_PACKET, 1, 3, 0, 2);
    sw.setup_endpoint(1'b0, 0, EPTYPE_CONTROL, EP0_MAX_PACKET, 1, 3, 0, 2);
    buffer = new_buffer(18, 1'b0);
    write_buffer(buffer, descriptor);
    fork
      begin
        host.data_in_stage(18, received, result);
        if (result == CTRL_OK) host.status_stage(1'b0, result);
      end
      begin
        void'(sw.put_descriptor(1'b1, 0, buffer, 18, 1'b1, 1'b1));
        sw.doorbell(1'b1, 0, tag);
        sw.wait_consumer(1'b1, 0, sw.producer[1][0], 400, ok);
        sw.ep0_command(1'b0, 1'b1, tag);
      end
    join
    check(result == CTRL_OK, $sformatf("control read after the SETUP ended with %0d", result));
    board.consume(received, "host");
    sw.read(REG_SETUP_TAG, value);
    check(value[7:0] == tag, $sformatf("SETUP_TAG %0d at the end, expected %0d", value[7:0], tag));
  endtask

  //---------------------------------------------------------------------------
  // Sixteen 1,024-byte slots: NumP 16 only while every slot is free
  task automatic numP_sixteen(input int part_base);
    core_scoreboard board = new_board("EP1 OUT sixteen slots");
    byte unsigned data[$];
    longint unsigned buffer;
    byte unsigned stored[$];
    logic [31:0] status;
    int length = 24 * 1024 + 300;
    int base = host.out_seq[1];
    int index;
    int accepted;
    int good_acks = 0;
    bit host_ok;
    bit ok;
    bit drained = 1'b0;
    realtime start;

    sw.setup_endpoint(1'b0, 1, EPTYPE_BULK, 1024, 16, 4, part_base, 32);
    fill_random(data, length);
    board.produce(data);

    // Damage the first packet, so its ACK with Rty is built with every slot free
    host.out_crc32_errors = '{0};
    fork
      host.bulk_out(1, data, 1024, 16, host_ok);
      begin
        // Wait for the host to take the ACK with NumP 0, with no descriptor queued
        start = $realtime;
        while (host.zero_nump_seen == 0 && ($realtime - start) / 1.0e6 < 400.0)
        @(posedge tb.core_clk);
        check(host.zero_nump_seen > 0, "no ACK with NumP 0 once the slots were full");
        sw.read(sw.ep_reg(1'b0, 1, EPREG_STATUS), status);
        check(status[9], $sformatf(
              "EP_OUT[1] STATUS 0x%08h after ACK with NumP 0, expected FLOW_CONTROLLED", status));
        check(host.nrdy_seen == 0, $sformatf(
              "%0d NRDY before any descriptor, expected none", host.nrdy_seen));

        // Drain the slots with one descriptor for the whole transfer
        buffer = new_buffer(length + 100, 1'b1);
        index  = sw.put_descriptor(1'b0, 1, buffer, length + 100, 1'b1, 1'b0);
        sw.doorbell(1'b0, 1);
        sw.wait_consumer(1'b0, 1, sw.producer[0][1], 4000, ok);
      end
    join
    check(host_ok, "bulk OUT did not complete at the host");

    // Check every response against the free slots when it was built
    check(host.out_responses.size() > 0 && host.out_responses[0].is_tp(core_pkg::TP_ACK
          ) && host.out_responses[0].retry() && int'(host.out_responses[0].tp_seq()) == base &&
              host.out_responses[0].nump() == 5'd16,
          $sformatf(
          "first response %s, expected ACK with Rty, sequence %0d and NumP 16",
          host.out_responses.size() > 0 ? host.out_responses[0].describe() : "missing",
          base
          ));
    foreach (host.out_responses[i]) begin
      core_packet packet = host.out_responses[i];
      if (packet.is_tp(core_pkg::TP_ERDY)) begin
        check(!drained && packet.nump() >= 5'd1 && packet.nump() <= 5'd16, $sformatf(
              "%s, expected one ERDY with NumP 1 to 16", packet.describe()));
        drained = 1'b1;
        continue;
      end
      if (!packet.is_tp(core_pkg::TP_ACK)) continue;
      accepted = (int'(packet.tp_seq()) - base + SEQ_MOD) % SEQ_MOD;
      if (!packet.retry()) good_acks++;
      if (!drained)
        check(int'(packet.nump()) == 16 - accepted, $sformatf(
              "%s with %0d packets stored and none drained, expected NumP %0d",
              packet.describe(),
              accepted,
              16 - accepted
              ));
      else if (!packet.retry())
        check(packet.nump() <= 5'd15, $sformatf(
              "%s for a good packet in sixteen slots, expected NumP 15 at most", packet.describe()
              ));
    end
    check(drained, "no ERDY after the slots drained");
    note($sformatf(
         "%0d responses, %0d ACKs for good packets, largest NumP %0d",
         host.out_responses.size(),
         good_acks,
         host.max_out_nump[1]
         ));
    sw.check_descriptor(1'b0, 1, index, 2, length);
    read_buffer(buffer, length, stored);
    board.consume(stored, "OUT buffer");
  endtask

  `include "dv/tests/core/core_traffic.svh"
  `include "dv/tests/core/core_review.svh"
  `include "dv/tests/core/core_power.svh"
  `include "dv/tests/core/core_gen2.svh"
  `include "dv/tests/tb_test_streams.svh"
  `include "dv/tests/tb_test_power_gen2.svh"
  `include "dv/tests/core/core_test_faults.svh"
  `include "dv/tests/core/core_resets.svh"
  `include "dv/tests/core/core_repairs.svh"
  `include "dv/tests/core/core_in_park.svh"
  `include "dv/tests/core/core_out_disable.svh"
  `include "dv/tests/core/core_post_race.svh"
  `include "dv/tests/core/core_out_resp.svh"
  `include "dv/tests/core/core_stream_handback.svh"
  `include "dv/tests/core/core_halt_park.svh"
  `include "dv/tests/core/core_stream_refuse.svh"
  `include "dv/tests/core/core_out_mid.svh"
  // Left out of the coverage build, whose C++ then redefines the AXI memory's struct types
`ifndef VERILATOR
  `include "dv/tests/core/core_in_share.svh"
`endif
`ifdef AZ_RAM_FAULTS
  `include "dv/tests/tb_test_ecc.svh"
`endif

  //---------------------------------------------------------------------------
  // Link events that each test causes on purpose, compared at its end with what the host and
  // the error counters saw. A test that is not listed enters U0 once and counts no error.
  bit link_declared;
  int link_recoveries_low;
  int link_recoveries_high;
  int link_trainings;
  bit link_counts_cleared;
  int link_count_low[ERR_CLASSES];
  int link_count_high[ERR_CLASSES];
  logic [31:0] link_error_base[ERR_CLASSES];

  task automatic link_take_counts();
    for (int i = 0; i < ERR_CLASSES; i++)
      sw.read(REG_ERR_COUNT_BASE + 12'(4 * i), link_error_base[i]);
  endtask

  function automatic void expect_count(input logic [4:0] error_class, input int low,
                                       input int high);
    link_count_low[error_class]  += low;
    link_count_high[error_class] += high;
  endfunction

  // The device counts every Recovery it enters, whichever side started it
  function automatic void expect_recoveries(input int low, input int high);
    link_recoveries_low  += low;
    link_recoveries_high += high;
    expect_count(ERR_RECOVERY_ENTRY, low, high);
  endfunction

  // An exit from U1, U2 or U3 passes through Recovery, but the device counts only a Recovery
  // entered from U0
  function automatic void expect_low_power_exits(input int count);
    link_recoveries_low  += count;
    link_recoveries_high += count;
  endfunction

  // Bound the reactions to errors of one kind by the error run's reference, over all variants.
  // A Recovery that the host starts on its own timer can take the place of the device's reaction,
  // so only the upper bound of each class is kept, and host-started Recoveries are added on top.
  function automatic void expect_reactions(input int kind, input int count);
    int high[ERR_CLASSES];
    int recovery_low = 1;
    int recovery_high = 0;
    foreach (high[i]) high[i] = 0;
    for (int variant = 0; variant < 16; variant++) begin
      reference_reaction(kind);
      if (gen2) gen2_reaction(kind, variant);
      foreach (high[i]) if (reaction_high[i] > high[i]) high[i] = reaction_high[i];
      if (reaction_recovery != REC_YES) recovery_low = 0;
      if (reaction_recovery != REC_NO) recovery_high = 1;
    end
    for (int i = 0; i < ERR_CLASSES; i++)
      if (i != int'(ERR_RECOVERY_ENTRY)) expect_count(5'(i), 0, count * high[i]);
    expect_recoveries(count * recovery_low, count * recovery_high);
  endfunction

  function automatic void declare_link_events();
    int rounds;
    link_recoveries_low  = 0;
    link_recoveries_high = 0;
    link_trainings       = 0;
    link_counts_cleared  = 1'b0;
    link_declared        = 1'b1;
    foreach (link_count_low[i]) begin
      link_count_low[i]  = 0;
      link_count_high[i] = 0;
    end

    case (name)
      // One DP with a CRC-32 error, and the DPs of its burst behind it dropped
      "review_seq", "review_slots", "g2_bulk": begin
        expect_count(ERR_CRC32, 1, 1);
        expect_count(ERR_DPP_DISCARDED, 0, 16);
      end
      "setup_rules": begin
        expect_count(ERR_CRC32, 1, 1);
        expect_count(ERR_DPP_DISCARDED, 0, 1);
      end

      // The damaged DP, two DPs without a slot and two to a stalled endpoint
      "pending_responses": begin
        expect_count(ERR_CRC32, 1, 1);
        expect_count(ERR_DPP_DISCARDED, 0, 5);
      end

      // The test clears the counters, the last time after its last error
      "error_log": link_counts_cleared = 1'b1;

      "iso_service": begin
        expect_count(ERR_CRC32, 1, 1);
        expect_count(ERR_DPP_DISCARDED, 1, 1);
        expect_count(ERR_ISO_MISSED, 4, 4);
      end

      // At most one missed interval for each of 32 rounds or intervals
      "fault_iso_itp_race", "repair_iso_in_release": expect_count(ERR_ISO_MISSED, 0, 32);

      // A burst of four DPs cut by the disable in each of three rounds
      "repair_out_disable": expect_count(ERR_DPP_DISCARDED, 3, 12);

      // DPs in flight at the disable, at most a burst of three in each round
      "out_disable_read": expect_count(ERR_DPP_DISCARDED, 0, 3 * 94);

      // DPs of a burst of up to four that meet a full buffer, in at most 15 OUT transfers a round
      "out_post_race": expect_count(ERR_DPP_DISCARDED, 0, 4 * 15 * RACE_ROUNDS);

      // DPs of a burst of up to four that meet a full buffer, in each transfer or closing packet
      "out_resp_random": expect_count(ERR_DPP_DISCARDED, 0, 4 * (RESP_TRANSFERS + 3));

      // DPs of a burst of four that meet a full buffer in every round
      "repair_erdy_behind_nrdy": begin
        rounds = gen2 ? (4000 - 500) / 50 + 1 : (8000 - 1500) / 100 + 1;
        expect_count(ERR_DPP_DISCARDED, 0, 4 * rounds);
      end

      // DPs that the stream rules drop: an OUT Prime, an OUT DP with NoStream, a DP refused
      // or cut by an abort
      "repair_stream_out_eot", "fault_stream_eot_overrun": expect_count(ERR_DPP_DISCARDED, 1, 1);
      "streams_bulk", "streams_rules", "fault_stream_out_refused":
      expect_count(ERR_DPP_DISCARDED, 2, 2);
      "fault_stream_abort_dp": expect_count(ERR_DPP_DISCARDED, 1, 1 + 21);

      // One status write answered with an error
      "in_halt_handback": expect_count(ERR_AXI, 1, 1);

      // One descriptor fetch answered with an error. b's two 1,024-byte slots can both be full
      // when the third DP of its burst arrives, and a DP that finds no free slot is answered
      // NRDY and not committed, so it counts as a discarded DPP (Protocol layer and endpoint
      // buffers, Received packets).
      "out_halt_park": begin
        expect_count(ERR_AXI, 1, 1);
        expect_count(ERR_DPP_DISCARDED, 0, 1);
      end

      // A receive reset loses symbol alignment, then Recovery
      "reset_rx_dma": expect_reactions(EK_ALIGNMENT, 1);

      // A link reset drops the link and the DPs in flight. A core reset clears the counters too,
      // so they are taken again at the new bring-up.
      "reset_link_dma": begin
        link_trainings = 1;
        expect_count(ERR_DPP_DISCARDED, 0, 8);
      end
      "reset_core_dma": link_trainings = 1;

      // Two warm resets sent from U0. Each one can first take the device into Recovery, whose
      // scaled timeout (12 ms / 2^6) ends before the warm reset is detected.
      "repair_ep0_out_warm_reset": begin
        link_trainings = 2;
        expect_count(ERR_RECOVERY_ENTRY, 0, 2);
        expect_count(ERR_LTSSM_TIMEOUT, 0, 2);
      end

      // Two hot resets, each after a Recovery
      "repair_ep0_out_hot_reset": expect_recoveries(2, 2);

      "low_power_traffic": expect_low_power_exits(3);
      "td7_37_packet_pending": expect_low_power_exits(2);

      "fault_dpp_start_header": expect_reactions(EK_LOST_DPP_START, 3);
      "fault_lost_alignment": expect_reactions(EK_ALIGNMENT, 20);

      // The injected errors, by the kinds drawn
      "traffic_errors": foreach (kind_drawn[kind]) expect_reactions(kind, kind_drawn[kind]);

      // The test clears the counters, and its error log model holds what its faults allow
      "ecc_buffers": begin
        link_counts_cleared = 1'b1;
`ifdef AZ_RAM_FAULTS
        if (ecc_log != null)
          for (int i = 0; i < ERR_CLASSES; i++) expect_count(5'(i), ecc_log.low[i], ecc_log.high[i]);
`endif
      end

      // The low-power, reset and tiebreaker tests at Gen 2 of the top-level list are not declared
      // here yet
      default: if (name inside {power_gen2_tests}) link_declared = 1'b0;
    endcase
  endfunction

  // U0 entries, Recoveries and error counts against the test's own events
  task automatic check_link_events();
    logic [31:0] value;
    int grown;
    int host_started;
    int taken = 0;

    declare_link_events();
    if (!link_declared) begin
      note("link events not declared for this test, U0 entries, Recoveries and error counts not checked");
      return;
    end
    host_started = tb.host.recovery_requests;
    if (name inside {"fault_dpp_start_header", "fault_lost_alignment", "traffic_errors"}) begin
      // Recoveries on the host's timers, and every Recovery inside the window of its error
      link_recoveries_high += host_started;
      link_count_high[ERR_RECOVERY_ENTRY] += host_started;
    end
    if (name == "traffic_errors") begin
      foreach (kind_recoveries[kind]) taken += kind_recoveries[kind];
      check(tb.host.recoveries == taken, $sformatf(
            "%0d Recoveries at the host, %0d of them after an injected error", tb.host.recoveries,
            taken));
    end

    note($sformatf(
         "link: %0d U0 entries, %0d Recoveries (%0d started by the host), %0d link losses, %0d hot resets, %0d low-power exits",
         tb.host.u0_entries,
         tb.host.recoveries,
         host_started,
         tb.host.link_losses,
         tb.host.hot_resets,
         tb.host.lp_exits_by_host + tb.host.lp_exits_by_device
         ));
    check(tb.host.recoveries >= link_recoveries_low && tb.host.recoveries <= link_recoveries_high,
          $sformatf(
          "%0d Recoveries at the host, expected %0d to %0d",
          tb.host.recoveries,
          link_recoveries_low,
          link_recoveries_high
          ));
    check(tb.host.u0_entries == 1 + tb.host.recoveries + link_trainings, $sformatf(
          "%0d U0 entries after %0d Recoveries, expected %0d",
          tb.host.u0_entries,
          tb.host.recoveries,
          1 + tb.host.recoveries + link_trainings
          ));

    for (int i = 0; i < ERR_CLASSES; i++) begin
      sw.read(REG_ERR_COUNT_BASE + 12'(4 * i), value);
      grown = int'(value) - (link_counts_cleared ? 0 : int'(link_error_base[i]));
      if (grown != 0) note($sformatf("error class %0d counted %0d", i, grown));
      check(grown >= link_count_low[i] && grown <= link_count_high[i], $sformatf(
            "error class %0d counted %0d during the test, expected %0d to %0d",
            i,
            grown,
            link_count_low[i],
            link_count_high[i]
            ));
    end
  endtask

  //---------------------------------------------------------------------------
  task automatic run();
    int large_part = (buf_banks >= 2) ? 32 : 0;
    logic [31:0] value;
    if (name.substr(0, 2) == "g2_") begin
      gen2_test();
      return;
    end
    if (name.substr(0, 5) == "fault_") begin
      fault_test();
      return;
    end
    if (name.substr(0, 6) == "repair_") begin
      repair_test();
      return;
    end
    if (name == "get_descriptor") begin
      control_in(18);
      control_in(600);

    end else if (name == "set_address") begin
      set_address(5);
      check(host.address == 7'd5, "host did not take the new address");
      control_in(18);

    end else if (name == "control_out") begin
      control_out(100);
      control_in(64);

    end else if (name == "bulk_out") begin
      bulk_out(6000, 1024, 8, 2500, out_part_base, 16);

    end else if (name == "bulk_in") begin
      bulk_in('{2000, 3000, 1500}, 1024, 8, 2, 16);

    end else if (name == "axi_backpressure") begin
      memory.ready_percent = 30;
      memory.valid_percent = 50;
      bulk_out(9000, 1024, 8, 3001, out_part_base, 16);
      bulk_in('{4097, 1, 4000}, 1024, 8, 2, 16);
      check(memory.stalls > 0, "no AXI response stall seen");

    end else if (name == "review_erdy") begin
      // OUT slots run out while descriptors are starved, then drain
      bulk_out(20000, 1024, 8, 4096, out_part_base, 16, 20);
      check(host.zero_nump_seen + host.nrdy_seen > 0, "OUT endpoint never flow controlled");
      check(host.erdy_seen > 0, "no ERDY on the OUT endpoint");
      note($sformatf(
           "OUT: %0d ACK with NumP 0, %0d NRDY, %0d ERDY",
           host.zero_nump_seen,
           host.nrdy_seen,
           host.erdy_seen
           ));

      // IN data arrives in pieces, so the device answers NRDY and ends bursts early
      host.nrdy_seen = 0;
      host.erdy_seen = 0;
      bulk_in('{2048, 1024, 3000}, 1024, 8, 2, 16, 30);
      check(host.nrdy_seen > 0, "IN endpoint never answered NRDY");
      check(host.erdy_seen > 0, "no ERDY on the IN endpoint");
      note($sformatf(
           "IN: %0d NRDY, %0d EOB, %0d ERDY", host.nrdy_seen, host.eob_seen, host.erdy_seen));

    end else if (name == "review_seq") begin
      host.out_crc32_errors = '{2};
      bulk_out(16 * 1024 + 500, 1024, 16, 17 * 1024, large_part, 32);
      check(host.retries_seen > 0, "no ACK with Rty after the CRC-32 error");
      sw.read(REG_ERR_COUNT_BASE + 4 * 12'(ERR_CRC32), value);
      check(value == 1, $sformatf("CRC-32 error count %0d, expected 1", value));

    end else if (name == "review_slots") begin
      numP_sixteen(large_part);

    end else if (name == "late_setup") begin
      late_setup();

    end else if (name == "setup_rules") begin
      setup_rules();

    end else if (name == "reset_rx_dma") begin
      reset_rx_dma();

    end else if (name == "reset_link_dma") begin
      reset_link_dma();

    end else if (name == "reset_core_dma") begin
      reset_core_dma();

    end else if (name == "traffic_errors") begin
      traffic_errors();

    end else if (name == "setup_during_fill") begin
      setup_during_fill();

    end else if (name == "in_channel_release") begin
      in_channel_release();

    end else if (name == "pending_responses") begin
      pending_responses();

    end else if (name == "error_log") begin
      error_log();

    end else if (name == "low_power_traffic") begin
      low_power_traffic();

    end else if (name == "td7_37_packet_pending") begin
      td7_37_packet_pending();

    end else if (name == "iso_service") begin
      iso_service();

    end else if (name == "streams_bulk") begin
      streams_bulk();

    end else if (name == "in_park_unread") begin
      in_park_unread(1'b0);

    end else if (name == "in_park_abort") begin
      in_park_unread(1'b1);

    end else if (name == "ep0_in_unread") begin
      ep0_in_unread(1'b0);

    end else if (name == "ep0_in_abort") begin
      ep0_in_unread(1'b1);

    end else if (name == "out_disable_read") begin
      out_disable_read();

    end else if (name == "in_post_race") begin
      post_race(1'b1);

    end else if (name == "out_post_race") begin
      post_race(1'b0);

    end else if (name == "out_zlp_resp") begin
      out_zlp_resp();

    end else if (name == "out_resp_random") begin
      out_resp_random();

    end else if (name == "stream_in_handback") begin
      stream_in_handback();

    end else if (name == "in_halt_handback") begin
      in_halt_handback();

    end else if (name == "out_halt_park") begin
      out_halt_park();

    end else if (name == "stream_in_wait_refuse") begin
      stream_in_wait(1'b0);

    end else if (name == "stream_in_wait_abort") begin
      stream_in_wait(1'b1);

    end else if (name == "out_mid_wait") begin
      out_mid_wait(0);

    end else if (name == "out_mid_late") begin
      out_mid_wait(1);

    end else if (name == "out_mid_abort") begin
      out_mid_wait(2);

`ifndef VERILATOR
    end else if (name == "in_share_random") begin
      in_share_random();

    end else if (name == "in_share_abort") begin
      in_share_random(1'b1);
`endif

    end else if (name == "in_retry_race") begin
      in_retry_race(160);

    end else if (name inside {power_gen2_tests}) begin
      run_power_gen2_test();

    end else if (name == "streams_rules") begin
      streams_rules();

    end else if (name == "ecc_buffers") begin
`ifdef AZ_RAM_FAULTS
      ecc_buffers();
`else
      check(0, "ecc_buffers needs the macro models with fault injection (dv/models/models.f)");
`endif

    end else begin
      check(0, $sformatf("unknown test %s", name));
    end
  endtask

  //---------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("test=%s", name)) name = "get_descriptor";
    if (SELF_TEST != 0) $fatal(1, "%s: the end-to-end tests need the controller", name);
    host_port = new("host", core_clock);
    host_port.trace = $test$plusargs("trace");
    fork
      begin
        real from_us;
        if ($value$plusargs("link_trace=%f", from_us)) begin
          #(from_us * 1.0e6);
          host_port.trace = 1'b1;
        end
      end
    join_none
    host_link.port = host_port;
    host = new(host_port);
    memory.guard_writes = 1'b1;

    note("reset");
    reset_all();
    bring_up();
    note("running");
    run();
    repeat (1000) @(posedge tb.core_clk);
    host.collect_erdys(20000);
    check_link_events();

    // Verdict
    foreach (boards[i]) begin
      boards[i].finish();
      failures += boards[i].errors;
    end
    check(host_port.rx.size() == 0, $sformatf(
          "%0d packets left unread, first %s",
          host_port.rx.size(),
          host_port.rx.size() > 0 ? host_port.rx[0].describe() : ""
          ));
    failures += host.errors + sw.errors + memory.errors + host_link.errors + tb.host.errors +
        tb.apb.errors;
    note($sformatf(
         "AXI: %0d read and %0d write bursts, peak %0d and %0d outstanding",
         memory.read_bursts,
         memory.write_bursts,
         memory.peak_reads,
         memory.peak_writes
         ));
    if (failures == 0) $display("PASS %s", name);
    else $fatal(1, "%s: %0d failures", name, failures);
    $finish;
  end

endmodule

/* verilator lint_on ZERODLY */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on DECLFILENAME */
