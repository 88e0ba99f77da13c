// IN stream left unanswered next to a bulk IN ring

  // Allow b 100 us from its doorbell to its last byte at the host. Its ring needs the IN channel
  // once, for one fetch and at most three packets, which take under 20 us at Gen 1.
  localparam real HANDBACK_BOUND_US = 100.0;

  // Core cycles of 100 us at 575 MHz, the longest wait for one packet
  localparam int HANDBACK_WAIT_CYCLES = 57500;

  // Descriptor status writes to the watched slot, counted at the AXI write address channel
  longint unsigned handback_slot = 0;
  int handback_status_writes = 0;

  always @(posedge tb.core_clk)
    if (handback_slot != 0 && tb.axi_awvalid && awready &&
        tb.axi_awaddr >= handback_slot && tb.axi_awaddr < handback_slot + 16)
      handback_status_writes++;

  // Stream IN endpoint with its own packet size, burst and partition, and 32 empty rings
  task automatic handback_setup_stream(input int ep, input int max_packet, input int burst,
                                       input int part_base, input int part_size);
    logic [31:0] config_word = '0;
    logic [31:0] size_word = '0;
    stream_context[1] = BUFFER_AREA + 64'h0110_0000;
    for (int s = 1; s <= STREAM_COUNT; s++) begin
      longint unsigned context_address = stream_context[1] + 16 * longint'(s);
      longint unsigned ring = stream_ring(1'b1, s);
      memory.poke32(context_address, ring[31:0] | 32'(STREAM_RING_LOG2));
      memory.poke32(context_address + 4, ring[63:32]);
      memory.poke32(context_address + 8, 32'h0);
      memory.poke32(context_address + 12, 32'h0);
      memory.allow_writes(context_address + 10, context_address + 15);
      stream_producer[1][s] = 0;
    end
    size_word[RING_PART_BASE_LSB+:7] = 7'(part_base);
    size_word[RING_PART_SIZE_LSB+:7] = 7'(part_size);
    sw.write(sw.ep_reg(1'b1, ep, EPREG_RING_BASE_LO), stream_context[1][31:0]);
    sw.write(sw.ep_reg(1'b1, ep, EPREG_RING_BASE_HI), stream_context[1][63:32]);
    sw.write(sw.ep_reg(1'b1, ep, EPREG_RING_SIZE), size_word);
    config_word[CFG_ENABLE_BIT] = 1'b1;
    config_word[CFG_TYPE_LSB+:2] = EPTYPE_BULK;
    config_word[CFG_MAXP_LSB+:CFG_MAXP_W] = 11'(max_packet);
    config_word[CFG_BURST_LSB+:4] = 4'(burst - 1);
    config_word[CFG_STREAMS_BIT] = 1'b1;
    sw.write(sw.ep_reg(1'b1, ep, EPREG_CFG), config_word);
    stream_seq[1] = 0;
  endtask

  // Check the loaded stream and the stream state of EP1 IN
  task automatic handback_check_state(input int stream, input int state, input string when);
    int seen_stream;
    int seen_state;
    stream_status(1'b1, seen_stream, seen_state);
    check(seen_stream == stream && seen_state == state, $sformatf(
          "a: STATUS.STREAM %0d and STREAM_STATE %0d %s, expected %0d and %0d", seen_stream,
          seen_state, when, stream, state));
  endtask

  // Check that a's descriptor and ring have not moved while the host has not read a
  task automatic handback_check_held(input int stream, input int index, input string when);
    logic [31:0] status = memory.peek32(handback_slot + 12);
    int consumer;
    sw.read_consumer(1'b1, 1, consumer);
    check(status == 32'h0 && handback_status_writes == 0, $sformatf(
          "a (stream %0d): descriptor status 0x%08h after %0d status writes %s, expected none",
          stream, status, handback_status_writes, when));
    check(consumer == index, $sformatf("a (stream %0d): CONSUMER %0d %s, expected %0d", stream,
                                       consumer, when, index));
  endtask

  // Host side of a's stream once it answers the ERDY: every DP carries the stream ID and the
  // next sequence number, and the transfer ends with a short or zero-length packet
  task automatic handback_read_stream(input int stream, input int max_packet, input int burst,
                                      input int length, input core_scoreboard board);
    core_packet packet;
    int seq = stream_seq[1];
    int received = 0;
    int packets = 0;
    host.port.send(stream_tp(core_pkg::TP_ACK, 1'b1, seq, burst, 16'(stream)));
    forever begin
      host.next(1, 1'b1, packet, HANDBACK_WAIT_CYCLES);
      if (packet == null || !host.for_pipe(packet, 1, 1'b1)) begin
        check(0, $sformatf("a (stream %0d): %s after %0d of %0d bytes, expected a DP of EP1 IN",
                           stream, packet == null ? "nothing" : packet.describe(), received,
                           length));
        return;
      end

      // Flow control, answered with the stream ID as on any bulk pipe
      if (packet.is_tp(core_pkg::TP_NRDY) || packet.is_tp(core_pkg::TP_ERDY)) begin
        check(stream_of(packet) == 16'(stream), $sformatf(
              "a (stream %0d): %s after %0d bytes, expected stream %0d", stream,
              packet.describe(), received, stream));
        if (packet.is_tp(core_pkg::TP_ERDY))
          host.port.send(stream_tp(core_pkg::TP_ACK, 1'b1, seq, burst, 16'(stream)));
        continue;
      end
      if (!packet.is_dp()) begin
        check(0, $sformatf("a (stream %0d): %s after %0d bytes, expected a DP", stream,
                           packet.describe(), received));
        return;
      end
      if (stream_of(packet) != 16'(stream) || int'(packet.dp_seq()) != seq ||
          packet.length() != packet.payload.size()) begin
        check(0, $sformatf(
              "a (stream %0d): %s with %0d payload bytes after %0d bytes, expected stream %0d and sequence %0d",
              stream, packet.describe(), packet.payload.size(), received, stream, seq));
        return;
      end
      board.consume(packet.payload, $sformatf("host a, packet %0d", packets));
      received += packet.length();
      packets++;
      seq = (seq + 1) % SEQ_MOD;
      stream_seq[1] = seq;
      if (received > length) begin
        check(0, $sformatf("a (stream %0d): %0d bytes, more than the %0d queued", stream,
                           received, length));
        return;
      end

      // Short or zero-length packet ends the transfer
      if (packet.length() < max_packet) begin
        host.port.send(stream_tp(core_pkg::TP_ACK, 1'b1, seq, 0, 16'(stream)));
        note($sformatf("a (stream %0d): %0d bytes in %0d packets", stream, received, packets));
        check(received == length, $sformatf(
              "a (stream %0d): transfer ended by a %0d-byte packet after %0d bytes, expected %0d",
              stream, packet.length(), received, length));
        return;
      end

      // End of burst: acknowledge, the ERDY follows
      if (packet.eob()) host.port.send(stream_tp(core_pkg::TP_ACK, 1'b1, seq, 0, 16'(stream)));
      else host.port.send(stream_tp(core_pkg::TP_ACK, 1'b1, seq, burst, 16'(stream)));
    end
  endtask

  //---------------------------------------------------------------------------
  task automatic stream_in_handback();
    core_scoreboard board_a = new_board("a: EP1 IN stream, 16,384 bytes");
    core_scoreboard board_b = new_board("b: EP2 IN");
    byte unsigned data_a[$];
    byte unsigned data_b[$];
    byte unsigned received[$];
    longint unsigned buffer_a;
    longint unsigned buffer_b;
    logic [31:0] value;
    realtime start;
    realtime taken;
    int max_packet = $urandom_range(1, 0) ? 1024 : 512;
    int burst = $urandom_range(8, 1);
    int length_b = $urandom_range(2200, 200);
    int stream = $urandom_range(STREAM_COUNT, 1);
    int index_a;
    int index_b;
    int old_limit = host.limit_cycles;
    int old_erdy_limit = host.errdy_limit_cycles;
    int nump;
    bit host_ok;
    bit ok;

    // Bound the whole test, about 1 ms after bring-up
    tb.watchdog_cycles = tb.core_cycles + 64'd575_000;
    note($sformatf(
         "a: stream %0d, max packet %0d, MAX_BURST %0d, partition 2+12; b: %0d bytes, partition 14+8",
         stream, max_packet, burst - 1, length_b));

    // Stream IN endpoint a and bulk IN endpoint b
    handback_setup_stream(1, max_packet, burst, 2, 12);
    sw.setup_endpoint(1'b1, 2, EPTYPE_BULK, 1024, 4, 4, 14, 8);

    // Prime the pipe of a
    host.port.send(stream_tp(core_pkg::TP_ACK, 1'b1, 0, burst, STREAM_PRIME));
    expect_stream_tp(core_pkg::TP_NRDY, 1'b1, STREAM_PRIME, "Prime of EP1 IN");
    handback_check_state(0, STREAM_STATE_IDLE, "after the Prime");

    // One 16,384-byte transfer on stream s, whose ERDY the host leaves unanswered
    fill_random(data_a, 16384);
    board_a.produce(data_a);
    buffer_a = new_buffer(16384, 1'b0);
    write_buffer(buffer_a, data_a);
    index_a = stream_producer[1][stream];
    handback_slot = stream_ring(1'b1, stream) +
        16 * longint'(index_a % (1 << STREAM_RING_LOG2));
    handback_status_writes = 0;
    queue_stream(1'b1, stream, buffer_a, 16384);
    expect_stream_tp(core_pkg::TP_ERDY, 1'b1, 16'(stream), "ERDY of IN stream s");
    note($sformatf("a: ERDY of stream %0d seen, left unanswered", stream));
    #(20.0 * 1.0e6);
    handback_check_state(stream, 3, "20 us after its ERDY");
    handback_check_held(stream, index_a, "20 us after its ERDY");

    // Endpoint b gets its whole transfer while a waits for the host
    fill_random(data_b, length_b);
    board_b.produce(data_b);
    buffer_b = new_buffer(length_b, 1'b0);
    write_buffer(buffer_b, data_b);
    index_b = sw.put_descriptor(1'b1, 2, buffer_b, length_b, 1'b1, 1'b1);
    sw.doorbell(1'b1, 2);
    start = $realtime;
    host.limit_cycles = HANDBACK_WAIT_CYCLES;
    host.errdy_limit_cycles = HANDBACK_WAIT_CYCLES;
    host.bulk_in(2, 1024, 4, length_b, received, host_ok);
    host.limit_cycles = old_limit;
    host.errdy_limit_cycles = old_erdy_limit;
    taken = ($realtime - start) / 1.0e6;
    if (!host_ok) begin
      check(0, $sformatf(
            "b (%0d bytes) beside stream %0d of a left unanswered: %0d bytes at the host %0.3f us after b's doorbell, expected all of them within %0.0f us",
            length_b, stream, received.size(), taken, HANDBACK_BOUND_US));
      board_b.consume(received, "host b, cut short");
    end else begin
      note($sformatf("b: %0d bytes at the host %0.3f us after its doorbell", received.size(),
                     taken));
      check(taken <= HANDBACK_BOUND_US, $sformatf(
            "b (%0d bytes) beside stream %0d of a left unanswered: whole transfer %0.3f us after b's doorbell, expected %0.0f us at most",
            length_b, stream, taken, HANDBACK_BOUND_US));
      board_b.consume(received, "host b");

      // Its status is written once its bytes are in the IN buffer, before they leave
      sw.wait_consumer(1'b1, 2, sw.producer[1][2], 10, ok);
      sw.check_descriptor(1'b1, 2, index_b, 1, length_b);
      sw.read(REG_EP_IRQ_IN, value);
      check(value[2], $sformatf("EP_IRQ_IN 0x%08h after b's descriptor with IOC", value));
      sw.write(REG_EP_IRQ_IN, 32'h4);
    end
    handback_check_state(stream, 3, "after b");
    handback_check_held(stream, index_a, "after b");

    // The host answers a's ERDY and reads the whole stream
    note($sformatf("a: answering the ERDY of stream %0d", stream));
    handback_read_stream(stream, max_packet, burst, 16384, board_a);
    wait_stream_end(1'b1, "a after its last packet");
    value = memory.peek32(handback_slot + 12);
    check(value[31] && int'(value[27:24]) == 1 && int'(value[23:0]) == 16384 &&
              handback_status_writes == 1, $sformatf(
          "a (stream %0d): descriptor status 0x%08h after %0d status writes, expected DONE, success, 16384 bytes, written once",
          stream, value, handback_status_writes));
    value = memory.peek32(stream_context[1] + 16 * longint'(stream) + 8);
    check(value == 32'h0000_0001, $sformatf(
          "a (stream %0d): context PRODUCER and OFFSET_HIGH word 0x%08h, expected 0x00000001",
          stream, value));
    value = memory.peek32(stream_context[1] + 16 * longint'(stream) + 12);
    check(value == 32'h0000_0001, $sformatf(
          "a (stream %0d): context CONSUMER and OFFSET word 0x%08h, expected CONSUMER 1, OFFSET 0",
          stream, value));
    handback_check_state(0, STREAM_STATE_IDLE, "after the unload");
    sw.read_consumer(1'b1, 1, index_a);
    check(index_a == 1, $sformatf("a: CONSUMER %0d after the unload, expected 1", index_a));
    handback_slot = 0;

    // Let b finish after a, so the rest of the checks still run
    if (!host_ok) begin
      note("b held behind a: reading b again");
      if (host.erdy_owed[2][1]) host.wait_erdy(2, 1'b1, nump, ok);
      host.bulk_in(2, 1024, 4, length_b - received.size(), received, host_ok);
      note($sformatf("b after a was read: %0d bytes, completed %0d", received.size(), host_ok));
      board_b.consume(received, "host b after a");
      sw.wait_consumer(1'b1, 2, sw.producer[1][2], 100, ok);
      sw.check_descriptor(1'b1, 2, index_b, 1, length_b);
    end
  endtask
