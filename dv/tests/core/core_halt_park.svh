// Halts beside a handed-back IN descriptor and a parked OUT descriptor

  //---------------------------------------------------------------------------
  // AXI latency of 150 to 350 core cycles, and the delay of the late status response
  localparam int HALT_LATENCY_LOW = 150;
  localparam int HALT_LATENCY_HIGH = 350;
  localparam real HALT_LATE_NS = 20000.0;

  // Core cycles allowed for either test, about 2.6 ms at 575 MHz
  localparam longint HALT_TEST_CYCLES = 1_500_000;

  // Bytes of the IN case: d0 without EOT, then d1 with EOT, two 1,024-byte packets filled
  localparam int HALT_D0_BYTES = 1500;
  localparam int HALT_D1_BYTES = 16384;
  localparam int HALT_D1_MOVED = 2 * 1024 - HALT_D0_BYTES;
  localparam int HALT_NEW_IN_BYTES = 600;

  // Bytes of the OUT case
  localparam int PARK_D0_BYTES = 8192;
  localparam int PARK_WRITTEN = 2 * 1024;
  localparam int PARK_LATE_BYTES = 700;
  localparam int PARK_NEW_BYTES = 4096;

  // Monitor state, sampled at falling edges for the handshakes of the next rising edge
  bit halt_watch_on = 1'b0;
  real halt_period_ns = 1.739;
  longint unsigned halt_status_target = 0;
  logic [1:0] halt_status_resp = 2'b10;
  int halt_status_burst = 0;
  realtime halt_status_aw_time = 0;
  realtime halt_status_b_time = 0;
  longint unsigned halt_other_low = 0;
  longint unsigned halt_other_high = 0;
  int halt_other_reads = 0;
  int halt_read_collisions = 0;
  longint unsigned halt_ring_low = 1;
  longint unsigned halt_ring_high = 0;
  longint unsigned halt_fetch_low = 0;
  longint unsigned halt_fetch_high = 0;
  int halt_fetch_hits = 0;

  function automatic logic [1:0] halt_error_resp();
    return $test$plusargs("decerr") ? 2'b11 : 2'b10;
  endfunction

  function automatic string halt_resp_name(input logic [1:0] resp);
    return resp == 2'b11 ? "DECERR" : "SLVERR";
  endfunction

  // Measure the core clock for the latency draw
  task automatic halt_measure_clock();
    realtime first;
    @(posedge tb.core_clk);
    first = $realtime;
    @(posedge tb.core_clk);
    halt_period_ns = ($realtime - first) / 1000.0;
  endtask

  // Draw the latency of each burst, delay and fail the armed status write, count watched reads
  task automatic halt_watch_axi();
    int aw_count = 0;
    int w_count = 0;
    int b_count = 0;
    longint unsigned open_writes[$];
    while (halt_watch_on) begin
      real latency;
      @(negedge tb.core_clk);
      latency = real'($urandom_range(HALT_LATENCY_HIGH, HALT_LATENCY_LOW)) * halt_period_ns;

      // Write address: fail the status write of the armed slot
      if (tb.axi_awvalid === 1'b1 && awready) begin
        longint unsigned address = longint'(tb.axi_awaddr);
        aw_count++;
        open_writes.push_back(address);
        if (address >= halt_ring_low && address <= halt_ring_high)
          note($sformatf("status write to ring slot %0d", (address - halt_ring_low) / 16));
        if (halt_status_target != 0 && halt_status_burst == 0 &&
            (address & ~64'h7) == (halt_status_target & ~64'h7) && tb.axi_awlen == 8'd0) begin
          halt_status_burst = aw_count;
          halt_status_aw_time = $realtime;
          memory.add_error_range(halt_status_target, halt_status_target + 3, halt_status_resp);
          note($sformatf("status write of the armed slot at 0x%0h, answered with %s", address,
               halt_resp_name(halt_status_resp)));
        end
      end

      // Last write beat: the response of the armed write comes late
      if (tb.axi_wvalid === 1'b1 && wready && tb.axi_wlast === 1'b1) begin
        w_count++;
        if (halt_status_burst != 0 && w_count == halt_status_burst) begin
          latency += HALT_LATE_NS;
          if (tb.axi_arvalid === 1'b1 && arready) halt_read_collisions++;
        end
      end

      // Write responses, the armed one timed
      if (bvalid && tb.axi_bready === 1'b1) begin
        longint unsigned address = open_writes.size() > 0 ? open_writes.pop_front() : 0;
        b_count++;
        if (address >= halt_ring_low && address <= halt_ring_high)
          note($sformatf("response %0d to the status write of ring slot %0d", bresp,
               (address - halt_ring_low) / 16));
        if (halt_status_burst != 0 && b_count == halt_status_burst) begin
          halt_status_b_time = $realtime;
          note("response of the armed status write");
        end
      end

      // Reads of the other endpoint while the armed response is out, and fetches of a slot
      if (tb.axi_arvalid === 1'b1 && arready) begin
        longint unsigned first = longint'(tb.axi_araddr) & ~64'h7;
        longint unsigned last = first + 8 * (longint'(tb.axi_arlen) + 1) - 1;
        if (halt_status_aw_time > 0 && halt_status_b_time == 0 && first <= halt_other_high &&
            last >= halt_other_low)
          halt_other_reads++;
        if (halt_fetch_high != 0 && first <= halt_fetch_high && last >= halt_fetch_low) begin
          halt_fetch_hits++;
          note($sformatf("read of the watched descriptor slot: 0x%0h, %0d beats", first,
               int'(tb.axi_arlen) + 1));
        end
      end
      memory.latency_ns = latency;
    end
    memory.latency_ns = 300.0;
  endtask

  // Poll STATUS until HALTED reads 1, then read CONSUMER at once
  task automatic halt_poll(input bit in, input int ep, input real limit_us,
                           output logic [31:0] status, output int consumer,
                           output realtime seen_at);
    realtime start = $realtime;
    consumer = -1;
    seen_at  = 0;
    do begin
      sw.read(sw.ep_reg(in, ep, EPREG_STATUS), status);
      if (status[0]) begin
        seen_at = $realtime;
        sw.read_consumer(in, ep, consumer);
        return;
      end
      repeat (4) @(posedge tb.core_clk);
    end while (($realtime - start) / 1.0e6 < limit_us);
  endtask

  //---------------------------------------------------------------------------
  // IN ring halted by a status write error while its next descriptor is handed back

  // Software and host side of a, whose doorbell goes just ahead of b's
  task automatic halt_in_side(input core_scoreboard board_a);
    byte unsigned data_d0[$];
    byte unsigned data_d1[$];
    byte unsigned data_new[$];
    byte unsigned received_a[$];
    byte unsigned expected_head[$];
    longint unsigned buffer_d0;
    longint unsigned buffer_d1;
    longint unsigned buffer_new;
    logic [31:0] status;
    logic [31:0] value;
    logic [31:0] d1_status;
    logic [31:0] new_status;
    int index_d0;
    int index_d1;
    int index_new;
    int consumer;
    int later;
    realtime halted_at;
    bit head_ok;
    bit host_a_ok;
    bit ok;

    // d0 without EOT and d1 with EOT behind one doorbell on a
    fill_random(data_d0, HALT_D0_BYTES);
    fill_random(data_d1, HALT_D1_BYTES);
    buffer_d0 = new_buffer(HALT_D0_BYTES, 1'b0);
    buffer_d1 = new_buffer(HALT_D1_BYTES, 1'b0);
    write_buffer(buffer_d0, data_d0);
    write_buffer(buffer_d1, data_d1);
    index_d0 = sw.put_descriptor(1'b1, 1, buffer_d0, HALT_D0_BYTES, 1'b0, 1'b0);
    index_d1 = sw.put_descriptor(1'b1, 1, buffer_d1, HALT_D1_BYTES, 1'b1, 1'b1);
    halt_status_target = sw.slot_address(1'b1, 1, index_d0) + 12;
    sw.doorbell(1'b1, 1);
    sw.doorbell(1'b1, 2);
    note($sformatf(
         "a: d0 (%0d bytes) and d1 (%0d bytes, EOT) queued, d0's status write armed, then b's doorbell",
         HALT_D0_BYTES, HALT_D1_BYTES));

    // Wait for the halt
    halt_poll(1'b1, 1, 300.0, status, consumer, halted_at);
    d1_status = sw.descriptor_status(1'b1, 1, index_d1);
    if (halted_at == 0) begin
      check(0, $sformatf(
            "a: STATUS 0x%08h, HALTED not set within 300 us of the doorbell (d0's status write at %0.3f us, its %s at %0.3f us)",
            status, halt_status_aw_time / 1.0e6, halt_resp_name(halt_status_resp),
            halt_status_b_time / 1.0e6));
      return;
    end
    note($sformatf("a: HALTED, STATUS 0x%08h, CONSUMER %0d, d1 status 0x%08h", status,
         consumer, d1_status));

    // The case: d0's status late with the error, and b served while d1 waited
    check(halt_status_burst != 0 && halt_status_b_time != 0 && halt_status_b_time < halted_at,
          $sformatf(
          "case not reached: d0's status write at %0.3f us and its response at %0.3f us, HALTED at %0.3f us",
          halt_status_aw_time / 1.0e6, halt_status_b_time / 1.0e6, halted_at / 1.0e6));
    check(halt_other_reads > 0, $sformatf(
          "case not reached: no read of b's buffers between d0's status write (%0.3f us) and its response (%0.3f us), so d1 was not handed back",
          halt_status_aw_time / 1.0e6, halt_status_b_time / 1.0e6));
    note($sformatf("b: %0d reads while d0's status response was out", halt_other_reads));
    if (halt_read_collisions > 0)
      note("a read burst was taken in the same cycle as the late status write");

    // HALTED only once every completed status is in memory
    check(int'(status[3:1]) == 1, $sformatf("a: STATUS 0x%08h, expected HALT_CAUSE 1", status));
    check(consumer == index_d0 + 2, $sformatf(
          "a: CONSUMER %0d when HALTED first read 1 at %0.3f us, expected %0d (past d0 and d1)",
          consumer, halted_at / 1.0e6, index_d0 + 2));
    check(d1_status[31] && int'(d1_status[27:24]) == 3 && int'(d1_status[23:0]) == HALT_D1_MOVED,
          $sformatf(
          "a: d1 status 0x%08h when HALTED first read 1 at %0.3f us, expected DONE, aborted, %0d bytes",
          d1_status, halted_at / 1.0e6, HALT_D1_MOVED));
    status = sw.descriptor_status(1'b1, 1, index_d0);
    check(status == 32'h0, $sformatf(
          "a: d0 status 0x%08h after its write got %s, expected 0 as software wrote it", status,
          halt_resp_name(halt_status_resp)));
    sw.read(REG_EP_IRQ_IN, value);
    check(value[1], $sformatf("EP_IRQ_IN 0x%08h after d1 completed with IOC", value));
    sw.write(REG_EP_IRQ_IN, 32'h2);

    // Reuse the ring from CONSUMER at once
    fill_random(data_new, HALT_NEW_IN_BYTES);
    buffer_new = new_buffer(HALT_NEW_IN_BYTES, 1'b0);
    write_buffer(buffer_new, data_new);
    sw.producer[1][1] = consumer;
    index_new = sw.put_descriptor(1'b1, 1, buffer_new, HALT_NEW_IN_BYTES, 1'b1, 1'b1);
    note($sformatf("a: new %0d-byte descriptor written at index %0d", HALT_NEW_IN_BYTES,
         index_new));

    // CONSUMER and the new slot stay while the ring is halted
    for (int i = 0; i < 20; i++) begin
      #(0.5 * 1.0e6);
      sw.read_consumer(1'b1, 1, later);
      new_status = sw.descriptor_status(1'b1, 1, index_new);
      if (later != consumer || new_status != 32'h0) begin
        check(0, $sformatf(
              "a: CONSUMER %0d and new descriptor status 0x%08h at %0.3f us, %0.3f us after HALTED read 1 with CONSUMER %0d, expected both unchanged",
              later, new_status, $realtime / 1.0e6, ($realtime - halted_at) / 1.0e6, consumer));
        break;
      end
    end

    // Resume and read a: the two packets in its buffer, then the new descriptor
    sw.write(sw.ep_reg(1'b1, 1, EPREG_CMD), 32'h2);
    sw.doorbell(1'b1, 1);
    for (int i = 0; i < HALT_D0_BYTES; i++) expected_head.push_back(data_d0[i]);
    for (int i = 0; i < HALT_D1_MOVED; i++) expected_head.push_back(data_d1[i]);
    board_a.produce(expected_head);
    board_a.produce(data_new);
    host.pipe_busy[2*1+1] = 1'b1;
    host.bulk_in(1, 1024, 3, 2048 + HALT_NEW_IN_BYTES, received_a, host_a_ok);
    host.pipe_busy[2*1+1] = 1'b0;
    note($sformatf("a: host read %0d bytes after CLEAR_HALT, completed %0d", received_a.size(),
         host_a_ok));
    check(host_a_ok, $sformatf("a: IN transfer after CLEAR_HALT did not complete, %0d of %0d bytes",
          received_a.size(), 2048 + HALT_NEW_IN_BYTES));
    head_ok = received_a.size() >= 2048;
    for (int i = 0; head_ok && i < 2048; i++) if (received_a[i] != expected_head[i]) head_ok = 1'b0;
    check(head_ok, $sformatf(
          "case not reached: the host's first two packets of a (%0d bytes in all) are not d0 and the first %0d bytes of d1",
          received_a.size(), HALT_D1_MOVED));
    board_a.consume(received_a, "host a");
    sw.wait_consumer(1'b1, 1, sw.producer[1][1], 100, ok);
    sw.check_descriptor(1'b1, 1, index_new, 1, HALT_NEW_IN_BYTES);
  endtask

  task automatic in_halt_handback();
    core_scoreboard board_a = new_board("a: EP1 IN after the halt");
    core_scoreboard board_b = new_board("b: EP2 IN");
    byte unsigned received_b[$];
    longint unsigned buffers_b[$];
    int indices_b[$];
    int total_b = 4 * 16384;
    bit host_b_ok;
    bit ok;

    tb.watchdog_cycles = tb.core_cycles + HALT_TEST_CYCLES;
    halt_measure_clock();
    halt_status_resp = halt_error_resp();
    note($sformatf("core clock %0.3f ns, AXI latency %0d to %0d cycles, status error %s",
         halt_period_ns, HALT_LATENCY_LOW, HALT_LATENCY_HIGH, halt_resp_name(halt_status_resp)));

    // a with two packets of buffer, b with four
    sw.setup_endpoint(1'b1, 1, EPTYPE_BULK, 1024, 3, 4, 2, 4);
    sw.setup_endpoint(1'b1, 2, EPTYPE_BULK, 1024, 3, 4, 6, 8);
    halt_ring_low  = sw.slot_address(1'b1, 1, 0);
    halt_ring_high = halt_ring_low + 16 * 16 - 1;
    host.shared_port = 1'b1;
    host.pipe_busy[2*2+1] = 1'b1;
    halt_watch_on = 1'b1;
    fork
      halt_watch_axi();
    join_none

    // Four 16,384-byte descriptors on b, the last with EOT
    for (int i = 0; i < 4; i++) begin
      byte unsigned data[$];
      longint unsigned buffer = new_buffer(16384, 1'b0);
      fill_random(data, 16384);
      write_buffer(buffer, data);
      board_b.produce(data);
      buffers_b.push_back(buffer);
      indices_b.push_back(sw.put_descriptor(1'b1, 2, buffer, 16384, i == 3, i == 3));
    end
    halt_other_low  = buffers_b[0] - 8;
    halt_other_high = buffers_b[3] + 16384 + 8;

    // The host reads b throughout
    fork
      begin
        host.bulk_in(2, 1024, 3, total_b, received_b, host_b_ok);
        note($sformatf("b: host read %0d bytes, completed %0d", received_b.size(), host_b_ok));
      end
      halt_in_side(board_a);
    join

    // b completes whole
    check(host_b_ok, "b: IN transfer did not complete");
    board_b.consume(received_b, "host b");
    sw.wait_consumer(1'b1, 2, sw.producer[1][2], 200, ok);
    foreach (indices_b[i]) sw.check_descriptor(1'b1, 2, indices_b[i], 1, 16384);
    halt_watch_on = 1'b0;
    host.pipe_busy[2*2+1] = 1'b0;
    host.shared_port = 1'b0;
    repeat (4) @(posedge tb.core_clk);
  endtask

  //---------------------------------------------------------------------------
  // OUT ring halted by the fetch of its parked descriptor
  task automatic out_halt_park();
    core_scoreboard board_a = new_board("a: EP1 OUT after the halt");
    core_scoreboard board_b = new_board("b: EP2 OUT");
    byte unsigned pattern[$];
    byte unsigned first_data[$];
    byte unsigned late_data[$];
    byte unsigned data_b[$];
    byte unsigned stored[$];
    longint unsigned buffer_old;
    longint unsigned buffer_new;
    longint unsigned buffer_b;
    logic [31:0] status;
    logic [31:0] d0_status;
    logic [1:0] resp = halt_error_resp();
    int length_b;
    int index_d0;
    int index_b;
    int consumer;
    int changed;
    realtime halted_at;
    realtime start;
    bit written;
    bit host_ok;
    bit ok;

    tb.watchdog_cycles = tb.core_cycles + HALT_TEST_CYCLES;
    halt_measure_clock();
    note($sformatf("core clock %0.3f ns, AXI latency %0d to %0d cycles, fetch error %s",
         halt_period_ns, HALT_LATENCY_LOW, HALT_LATENCY_HIGH, halt_resp_name(resp)));
    halt_watch_on = 1'b1;
    fork
      halt_watch_axi();
    join_none

    // a and b with a 3 KB partition each, two 1,024-byte slots
    sw.setup_endpoint(1'b0, 1, EPTYPE_BULK, 1024, 3, 4, out_part_base, 6);
    sw.setup_endpoint(1'b0, 2, EPTYPE_BULK, 1024, 3, 4, out_part_base + 6, 6);
    halt_ring_low  = sw.slot_address(1'b0, 1, 0);
    halt_ring_high = halt_ring_low + 16 * 16 - 1;

    // d0 over an old buffer filled with a pattern
    buffer_old = new_buffer(PARK_D0_BYTES, 1'b1);
    fill_random(pattern, PARK_D0_BYTES);
    write_buffer(buffer_old, pattern);
    index_d0 = sw.put_descriptor(1'b0, 1, buffer_old, PARK_D0_BYTES, 1'b1, 1'b0);
    sw.doorbell(1'b0, 1);

    // Two full packets into d0
    fill_random(first_data, PARK_WRITTEN);
    host.bulk_out(1, first_data, 1024, 3, host_ok);
    check(host_ok, "a: the host's two packets were not acknowledged");
    start = $realtime;
    do begin
      repeat (64) @(posedge tb.core_clk);
      read_buffer(buffer_old, PARK_WRITTEN, stored);
      written = 1'b1;
      foreach (stored[i]) if (stored[i] != first_data[i]) written = 1'b0;
    end while (!written && ($realtime - start) / 1.0e6 < 50.0);
    check(written, $sformatf(
          "case not reached: d0's buffer does not hold the host's first %0d bytes within 50 us",
          PARK_WRITTEN));
    sw.read_consumer(1'b0, 1, consumer);
    check(consumer == index_d0, $sformatf(
          "a: CONSUMER %0d with d0 part written, expected %0d", consumer, index_d0));
    note($sformatf("a: d0 holds %0d bytes and waits for the host", PARK_WRITTEN));

    // b's transfer parks d0 and completes
    do length_b = $urandom_range(2500, 500); while (length_b % 1024 == 0);
    fill_random(data_b, length_b);
    board_b.produce(data_b);
    buffer_b = new_buffer(PARK_NEW_BYTES, 1'b1);
    index_b = sw.put_descriptor(1'b0, 2, buffer_b, PARK_NEW_BYTES, 1'b1, 1'b0);
    sw.doorbell(1'b0, 2);
    host.bulk_out(2, data_b, 1024, 3, host_ok);
    check(host_ok, $sformatf("b: the host's %0d bytes were not acknowledged", length_b));
    sw.wait_consumer(1'b0, 2, sw.producer[0][2], 100, ok);
    check(ok, "case not reached: b did not complete while d0 waited, so d0 was not parked");
    sw.check_descriptor(1'b0, 2, index_b, 2, length_b);
    read_buffer(buffer_b, length_b, stored);
    board_b.consume(stored, "b's buffer");
    note($sformatf("b: %0d bytes moved while d0 was parked", length_b));

    // The next read of d0's slot fails
    halt_fetch_low  = sw.slot_address(1'b0, 1, index_d0);
    halt_fetch_high = halt_fetch_low + 15;
    halt_fetch_hits = 0;
    memory.add_error_range(halt_fetch_low, halt_fetch_high, resp);

    // A short packet to a takes the channel and halts the ring
    fill_random(late_data, PARK_LATE_BYTES);
    board_a.produce(late_data);
    host.bulk_out(1, late_data, 1024, 3, host_ok);
    check(host_ok, $sformatf("a: the host's %0d-byte packet was not acknowledged",
          PARK_LATE_BYTES));
    halt_poll(1'b0, 1, 200.0, status, consumer, halted_at);
    d0_status = sw.descriptor_status(1'b0, 1, index_d0);
    memory.error_ranges.delete();
    halt_fetch_high = 0;
    if (halted_at == 0) begin
      check(0, $sformatf(
            "a: STATUS 0x%08h, HALTED not set within 200 us of the %0d-byte packet (%0d reads of d0's slot with %s)",
            status, PARK_LATE_BYTES, halt_fetch_hits, halt_resp_name(resp)));
      halt_watch_on = 1'b0;
      return;
    end
    note($sformatf("a: HALTED, STATUS 0x%08h, CONSUMER %0d, d0 status 0x%08h", status, consumer,
         d0_status));
    check(halt_fetch_hits > 0, "case not reached: the ring halted without reading d0's slot");
    check(int'(status[3:1]) == 1, $sformatf("a: STATUS 0x%08h, expected HALT_CAUSE 1", status));
    check(consumer == index_d0, $sformatf(
          "a: CONSUMER %0d after the failed fetch of d0, expected %0d", consumer, index_d0));
    check(d0_status == 32'h0, $sformatf(
          "a: d0 status 0x%08h after the failed fetch, expected 0 (no status write)", d0_status));

    // Reuse d0's slot with a new buffer
    buffer_new = new_buffer(PARK_NEW_BYTES, 1'b1);
    sw.producer[0][1] = consumer;
    void'(sw.put_descriptor(1'b0, 1, buffer_new, PARK_NEW_BYTES, 1'b1, 1'b0));
    sw.write(sw.ep_reg(1'b0, 1, EPREG_CMD), 32'h2);
    sw.doorbell(1'b0, 1);
    note($sformatf("a: new %0d-byte descriptor at index %0d, halt cleared", PARK_NEW_BYTES,
         consumer));
    sw.wait_consumer(1'b0, 1, sw.producer[0][1], 100, ok);

    // The kept packet lands at the start of the new buffer
    sw.check_descriptor(1'b0, 1, consumer, 2, PARK_LATE_BYTES);
    read_buffer(buffer_new, PARK_LATE_BYTES, stored);
    board_a.consume(stored, "the new buffer");
    read_buffer(buffer_old, PARK_D0_BYTES, stored);
    changed = -1;
    for (int i = 0; i < PARK_D0_BYTES; i++) begin
      byte unsigned expected = i < PARK_WRITTEN ? first_data[i] : pattern[i];
      if (stored[i] != expected) begin
        changed = i;
        check(0, $sformatf(
              "a: d0's old buffer changed at offset %0d (0x%02h, expected 0x%02h): expected the host's first %0d bytes and the pattern untouched after them",
              i, stored[i], expected, PARK_WRITTEN));
        break;
      end
    end
    if (changed < 0) note("a: d0's old buffer holds the first two packets and the pattern after them");
    halt_watch_on = 1'b0;
    repeat (4) @(posedge tb.core_clk);
  endtask
