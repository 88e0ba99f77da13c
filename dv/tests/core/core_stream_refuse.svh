// Stream IN ring left waiting while another IN endpoint is served

  // Stream endpoint a is EP1 IN and bulk endpoint b is EP2 IN, partitions in 512-byte units
  localparam int WAIT_A_UNITS = 12;
  localparam int WAIT_B_BASE = 14;
  localparam int WAIT_B_UNITS = 8;
  localparam int WAIT_LENGTH = 16384;
  localparam int WAIT_B_LENGTH = 1500;
  localparam int WAIT_NEXT_LENGTH = 2000;

  // Second transfer of b, more than its slots hold, left unread while a is refused or aborted
  localparam int WAIT_BUSY_LENGTH = 8192;

  // Whole packets that the host reads and acknowledges before it refuses the stream
  localparam int WAIT_READ_PACKETS = 3;

  int wait_stream;
  int wait_b_erdys;
  int wait_status_writes;
  int wait_fetches;
  longint unsigned wait_slot;
  int wait_slot_count;

  // Fill slots of a: the largest power of two of 1,024-byte slots, at most 16, in its partition
  function automatic int wait_slots();
    int slots = 1;
    while (2 * slots <= WAIT_A_UNITS / 2 && 2 * slots <= 16) slots *= 2;
    return slots;
  endfunction

  // Count the AXI writes into a's first descriptors, which only their status writes may make,
  // and the reads of them. A read after the first shows that a descriptor was handed back.
  task automatic wait_watch_status();
    fork
      forever begin
        @(posedge tb.core_clk);
        if (tb.axi_awvalid && awready && tb.axi_awaddr >= wait_slot &&
            tb.axi_awaddr < wait_slot + 16 * longint'(wait_slot_count)) begin
          wait_status_writes++;
          note($sformatf("write to a's descriptors at 0x%0h (%0d so far)", tb.axi_awaddr,
                         wait_status_writes));
        end
        if (tb.axi_arvalid && arready && tb.axi_araddr >= wait_slot &&
            tb.axi_araddr < wait_slot + 16 * longint'(wait_slot_count))
          wait_fetches++;
      end
    join_none
  endtask

  // Next packet, with ERDYs of b taken aside. Any other packet of b is an error here.
  task automatic wait_receive(output core_packet packet, input int limit_cycles);
    forever begin
      stream_receive(packet, limit_cycles);
      if (packet == null || packet.endpoint() != 2) return;
      if (packet.is_tp(core_pkg::TP_ERDY) && packet.direction()) begin
        wait_b_erdys++;
        note($sformatf("%s of b taken aside", packet.describe()));
        if (host.erdy_owed[2][1]) host.take_stray_erdy(packet);
      end else check(0, $sformatf("%s while no transfer of b runs", packet.describe()));
    end
  endtask

  // A good DP of stream s on a with the sequence number given and the bytes of data from offset
  function automatic bit wait_dp_ok(input core_packet packet, input int seq,
                                    input byte unsigned data[$], input int offset,
                                    input string what);
    int length = data.size() - offset > 1024 ? 1024 : data.size() - offset;
    bit ok = packet != null && packet.is_dp() && packet.endpoint() == 1 && packet.direction() &&
        stream_of(packet) == 16'(wait_stream) && int'(packet.dp_seq()) == seq &&
        packet.length() == length && packet.payload.size() == length &&
        packet.dpp_end == END_GOOD;
    check(ok, $sformatf(
          "%s: %s, expected a good DP of a with stream %0d, sequence %0d and %0d bytes", what,
          packet == null ? "nothing" : packet.describe(), wait_stream, seq, length));
    if (!ok) return 1'b0;
    for (int i = 0; i < length; i++) begin
      if (packet.payload[i] != data[offset+i]) begin
        check(0, $sformatf(
              "%s: byte %0d of the DP is 0x%02h, expected byte %0d of the transfer, 0x%02h",
              what, i, packet.payload[i], offset + i, data[offset+i]));
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // The host selects stream s of a and reads from byte offset to the end of the transfer,
  // acknowledging every DP
  task automatic wait_take(input byte unsigned data[$], input int offset,
                           input core_scoreboard board, input string what, output bit done);
    core_packet packet;
    bit last;
    done = 1'b0;
    note($sformatf("%s: host selects stream %0d for bytes %0d to %0d, sequence %0d", what,
                   wait_stream, offset, data.size(), stream_seq[1]));
    host.port.send(stream_tp(core_pkg::TP_ACK, 1'b1, stream_seq[1], 4, 16'(wait_stream)));
    forever begin
      last = data.size() - offset < 1024;
      wait_receive(packet, 40000);

      // Flow control with the stream ID
      if (packet != null && packet.endpoint() == 1 &&
          (packet.is_tp(core_pkg::TP_NRDY) || packet.is_tp(core_pkg::TP_ERDY))) begin
        check(stream_of(packet) == 16'(wait_stream), $sformatf(
              "%s: %s, expected stream %0d", what, packet.describe(), wait_stream));
        if (packet.is_tp(core_pkg::TP_ERDY))
          host.port.send(stream_tp(core_pkg::TP_ACK, 1'b1, stream_seq[1], 4, 16'(wait_stream)));
        continue;
      end
      if (!wait_dp_ok(packet, stream_seq[1], data, offset, $sformatf(
                      "%s, at byte %0d", what, offset)))
        return;
      board.consume(packet.payload, what);
      offset += packet.length();
      stream_seq[1] = (stream_seq[1] + 1) % SEQ_MOD;

      // Acknowledge, asking for more unless the transfer ended or the burst did
      if (last || packet.eob())
        host.port.send(stream_tp(core_pkg::TP_ACK, 1'b1, stream_seq[1], 0, 16'(wait_stream)));
      else host.port.send(stream_tp(core_pkg::TP_ACK, 1'b1, stream_seq[1], 4, 16'(wait_stream)));
      if (last) break;
    end
    done = 1'b1;
  endtask

  // Nothing of a for a while, with ERDYs of b taken aside
  task automatic wait_quiet(input string what);
    core_packet packet;
    wait_receive(packet, 3000);
    check(packet == null, $sformatf("%s: %s, expected nothing", what,
                                    packet == null ? "" : packet.describe()));
  endtask

  // Read b later when it did not move while a waited, then its second transfer if queued
  task automatic wait_late_b(input bit b_ok, input core_scoreboard board, input int busy_index);
    byte unsigned late[$];
    bit host_ok;
    bit ok;
    if (!b_ok) begin
      host.bulk_in(2, 1024, 3, WAIT_B_LENGTH, late, host_ok);
      note($sformatf("b read again at the end: %0d bytes, completed %0d, %0d ERDYs of b taken aside",
                     late.size(), host_ok, wait_b_erdys));
      board.consume(late, "host b, read at the end");
    end
    if (busy_index < 0) return;
    host.bulk_in(2, 1024, 3, WAIT_BUSY_LENGTH, late, host_ok);
    check(host_ok, $sformatf("b: second transfer of %0d bytes did not complete", WAIT_BUSY_LENGTH));
    board.consume(late, "host b, second transfer");
    sw.wait_consumer(1'b1, 2, sw.producer[1][2], 100, ok);
    sw.check_descriptor(1'b1, 2, busy_index, 1, WAIT_BUSY_LENGTH);
  endtask

  // Queue a second transfer on b that the host leaves unread, so b has work while a is refused
  // or aborted
  task automatic wait_busy_b(input core_scoreboard board, output int index);
    byte unsigned data[$];
    longint unsigned buffer;
    fill_random(data, WAIT_BUSY_LENGTH);
    board.produce(data);
    buffer = new_buffer(WAIT_BUSY_LENGTH, 1'b0);
    write_buffer(buffer, data);
    index = sw.put_descriptor(1'b1, 2, buffer, WAIT_BUSY_LENGTH, 1'b1, 1'b1);
    sw.doorbell(1'b1, 2);
    note($sformatf("b: second transfer of %0d bytes queued and left unread", WAIT_BUSY_LENGTH));
  endtask

  //---------------------------------------------------------------------------
  // Statuses of a's first descriptors are all unwritten
  function automatic void wait_expect_unwritten(input int indices[$], input string what);
    foreach (indices[i])
      check(rewind_status(wait_stream, indices[i]) == 32'h0, $sformatf(
            "%s: descriptor %0d status 0x%08h, expected unwritten", what, indices[i],
            rewind_status(wait_stream, indices[i])));
    check(wait_status_writes == 0, $sformatf("%s: %0d writes to a's descriptors, expected none",
                                             what, wait_status_writes));
  endfunction

  // Take the ERDY that offers a's stream for its next transfer, if it comes before the host asks
  task automatic wait_offer(input string what);
    core_packet packet;
    wait_receive(packet, 40000);
    if (fault_is_erdy(packet, 1'b1, wait_stream)) note($sformatf("%s: ERDY of the stream", what));
    else
      check(packet == null, $sformatf("%s: %s, expected ERDY of stream %0d", what,
                                      packet == null ? "" : packet.describe(), wait_stream));
  endtask

  //---------------------------------------------------------------------------
  // Endpoint a holds a started descriptor of stream s whose ERDY the host leaves unanswered,
  // with every fill slot full. Bulk endpoint b must be read meanwhile. Then either the host
  // reads three packets of s and refuses it, or software aborts s. The transfer of s is one
  // 16,384-byte descriptor with EOT, or with +wait_split two of 8,192 bytes, the second with
  // EOT. With +wait_b_busy, b has a second transfer that the host leaves unread meanwhile.
  task automatic stream_in_wait(input bit by_abort);
    core_scoreboard board_a;
    core_scoreboard board_b = new_board("b: EP2 IN");
    core_scoreboard board_rest;
    byte unsigned data[$];
    byte unsigned rest[$];
    byte unsigned next[$];
    core_packet packet;
    logic [31:0] status;
    logic [31:0] halted_status;
    int slots = wait_slots();
    int lengths[$];
    int indices[$];
    int index;
    int index_b;
    int next_index;
    int consumer;
    int moved;
    int offset;
    int seq;
    int errors_before;
    bit b_ok;
    bit ended;
    bit done;
    bit halted;
    bit busy = $test$plusargs("wait_b_busy");
    bit split = $test$plusargs("wait_split");
    int busy_index = -1;

    // The aborted descriptor is never checked at the end, because its data must not arrive
    if (by_abort) board_a = new("a: EP1 IN stream, aborted");
    else board_a = new_board("a: EP1 IN stream");
    if (split) lengths = '{WAIT_LENGTH / 2, WAIT_LENGTH / 2};
    else lengths = '{WAIT_LENGTH};

    wait_stream = $urandom_range(STREAM_COUNT, 1);
    wait_b_erdys = 0;
    wait_status_writes = 0;
    wait_fetches = 0;
    note($sformatf("a: EP1 IN stream %0d, %0d descriptors, partition of %0d units (%0d slots), b: EP2 IN, %0d units%s",
                   wait_stream, lengths.size(), WAIT_A_UNITS, slots, WAIT_B_UNITS,
                   busy ? ", b busy during the refusal or abort" : ""));
    setup_stream_endpoint(1'b1, 2, WAIT_A_UNITS);
    sw.setup_endpoint(1'b1, 2, EPTYPE_BULK, 1024, 3, 4, WAIT_B_BASE, WAIT_B_UNITS);
    fault_prime(1'b1);

    // Queue the whole transfer of s, which fills every slot of a and draws an ERDY
    fill_random(data, WAIT_LENGTH);
    board_a.produce(data);
    offset = 0;
    foreach (lengths[i]) begin
      byte unsigned part[$] = data[offset:offset+lengths[i]-1];
      rewind_queue(wait_stream, part, i == lengths.size() - 1, index);
      indices.push_back(index);
      offset += lengths[i];
    end
    index = indices[0];
    wait_slot = stream_ring(1'b1, wait_stream) + 16 * longint'(index % (1 << STREAM_RING_LOG2));
    wait_slot_count = lengths.size();
    wait_watch_status();
    expect_stream_tp(core_pkg::TP_ERDY, 1'b1, 16'(wait_stream), "ERDY of a's stream");
    #(20.0 * 1.0e6);
    note("a: every slot full, its ERDY unanswered");

    // Read b while a waits
    errors_before = failures + host.errors;
    park_read_b(WAIT_B_LENGTH, board_b, index_b);
    b_ok = failures + host.errors == errors_before;
    if (!b_ok) note("b did not move while a's stream waited unread");
    note($sformatf("a: its descriptors read in %0d bursts so far", wait_fetches));
    wait_expect_unwritten(indices, "a while the host has read nothing");
    if (busy) wait_busy_b(board_b, busy_index);

    if (!by_abort) begin
      // The host answers the ERDY and reads three packets, acknowledging each
      seq = stream_seq[1];
      note($sformatf("a: host reads %0d packets of stream %0d from sequence %0d",
                     WAIT_READ_PACKETS, wait_stream, seq));
      host.port.send(stream_tp(core_pkg::TP_ACK, 1'b1, seq, WAIT_READ_PACKETS,
                               16'(wait_stream)));
      for (int i = 0; i < WAIT_READ_PACKETS; i++) begin
        wait_receive(packet, 40000);
        if (!wait_dp_ok(packet, (seq + i) % SEQ_MOD, data, 1024 * i, $sformatf(
                        "a: packet %0d before the refusal", i))) begin
          wait_late_b(b_ok, board_b, busy_index);
          return;
        end
        board_a.consume(packet.payload, "a before the refusal");
        host.port.send(stream_tp(core_pkg::TP_ACK, 1'b1, (seq + i + 1) % SEQ_MOD,
                                 WAIT_READ_PACKETS - i - 1, 16'(wait_stream)));
      end
      stream_seq[1] = (seq + WAIT_READ_PACKETS) % SEQ_MOD;

      // The stream has more packets, so it offers itself again, and the host refuses it
      wait_receive(packet, 40000);
      check(fault_is_erdy(packet, 1'b1, wait_stream), $sformatf(
            "a after %0d packets acknowledged with NumP 0: %s, expected ERDY of stream %0d",
            WAIT_READ_PACKETS, packet == null ? "nothing" : packet.describe(), wait_stream));
      host.port.send(stream_tp(core_pkg::TP_ACK, 1'b1, stream_seq[1], 4, STREAM_NONE));
      note($sformatf("a: stream %0d refused with NoStream after %0d bytes acknowledged",
                     wait_stream, 1024 * WAIT_READ_PACKETS));
      fault_stream_ended(1'b1, 100.0, ended);
      check(ended, "a: stream not unloaded within 100 us of NoStream");
      note($sformatf("a: its descriptors read in %0d bursts by the refusal", wait_fetches));
      rewind_expect_context(wait_stream, index, 1024 * WAIT_READ_PACKETS,
                            "a after the refusal");
      wait_expect_unwritten(indices, "a after the refusal");
      wait_quiet("a after the refusal, before the host selects the stream");

      // The host selects the stream, which resumes at the refusal point in a fresh packet
      wait_take(data, 1024 * WAIT_READ_PACKETS, board_a, "a after the refusal", done);
      if (done) begin
        fault_stream_ended(1'b1, 100.0, ended);
        check(ended, "a: stream not unloaded after its last packet was acknowledged");
        repeat (2000) @(posedge tb.core_clk);
        foreach (indices[i])
          fault_expect_status(rewind_status(wait_stream, indices[i]), 1, lengths[i], $sformatf(
                              "a: descriptor %0d after the refusal and the rest of the transfer",
                              indices[i]));
        check(wait_status_writes == lengths.size(), $sformatf(
              "a: %0d writes to its %0d descriptors, expected each status once",
              wait_status_writes, lengths.size()));
        rewind_expect_context(wait_stream, index + lengths.size(), 0,
                              "a at the end of its transfer");
      end
      wait_late_b(b_ok, board_b, busy_index);
      note($sformatf("checked: b %s while a waited, refusal point in the context, no status before it, the rest from that byte once, one status of each descriptor's whole length",
                     b_ok ? "served" : "NOT served"));
      return;
    end

    // Software aborts s while its ERDY is still unanswered
    moved = lengths[0] < 1024 * slots ? lengths[0] : 1024 * slots;
    note($sformatf("a: CMD.ABORT of stream %0d with %0d bytes in its slots", wait_stream, moved));
    sw.write(sw.ep_reg(1'b1, 1, EPREG_CMD), (32'h1 << CMD_ABORT_BIT) |
             (32'(wait_stream) << CMD_STREAM_LSB));

    note($sformatf("a: its descriptors read in %0d bursts by the abort", wait_fetches));

    // The status must be in memory when HALTED first reads 1
    halted = 1'b0;
    for (int poll = 0; poll < 4000 && !halted; poll++) begin
      sw.read(sw.ep_reg(1'b1, 1, EPREG_STATUS), status);
      if (status[0]) begin
        halted = 1'b1;
        halted_status = rewind_status(wait_stream, index);
        sw.read_consumer(1'b1, 1, consumer);
        note($sformatf("a: HALTED read 1, STATUS 0x%08h, descriptor status 0x%08h, CONSUMER %0d",
                       status, halted_status, consumer));
      end
    end
    check(halted && int'(status[3:1]) == 4, $sformatf(
          "a: STATUS 0x%08h after the abort, expected HALTED with HALT_CAUSE 4", status));
    if (halted) begin
      fault_expect_status(halted_status, 3, moved, "a: descriptor status when HALTED first read 1");
      check(consumer == (index + 1) % 65536, $sformatf(
            "a: CONSUMER %0d when HALTED first read 1, expected %0d", consumer,
            (index + 1) % 65536));
    end
    fault_stream_ended(1'b1, 100.0, ended);
    check(ended, "a: stream not unloaded after its abort");
    rewind_expect_context(wait_stream, index + 1, 0, "a after the abort");

    // Nothing moves while the ring is halted
    wait_quiet("a while halted");
    #(20.0 * 1.0e6);
    sw.read_consumer(1'b1, 1, next_index);
    check(next_index == consumer, $sformatf(
          "a: CONSUMER %0d 20 us after HALTED read 1, expected %0d as then", next_index,
          consumer));
    fault_expect_status(rewind_status(wait_stream, index), 3, moved,
                        "a: aborted descriptor 20 us after the halt");
    for (int i = 1; i < indices.size(); i++)
      check(rewind_status(wait_stream, indices[i]) == 32'h0, $sformatf(
            "a: descriptor %0d, not started, has status 0x%08h after the abort, expected unwritten",
            indices[i], rewind_status(wait_stream, indices[i])));
    check(wait_status_writes == 1, $sformatf(
          "a: %0d writes to a's descriptors by 20 us after the halt, expected the aborted status once",
          wait_status_writes));
    wait_late_b(b_ok, board_b, busy_index);

    // Clear the halt and queue a new transfer, so the ring is served from CONSUMER again
    sw.write(sw.ep_reg(1'b1, 1, EPREG_CMD), 32'h2);
    for (int poll = 0; poll < 100; poll++) begin
      sw.read(sw.ep_reg(1'b1, 1, EPREG_STATUS), status);
      if (!status[0]) break;
    end
    check(!status[0], $sformatf("a: STATUS 0x%08h 100 reads after CMD.CLEAR_HALT", status));
    if (split) begin
      board_rest = new_board("a: second descriptor, left queued by the abort");
      rest = data[lengths[0]:WAIT_LENGTH-1];
      board_rest.produce(rest);
    end
    board_a = new_board("a: EP1 IN stream after the abort");
    fill_random(next, WAIT_NEXT_LENGTH);
    board_a.produce(next);
    rewind_queue(wait_stream, next, 1'b1, next_index);
    check(next_index == indices[$] + 1, $sformatf(
          "a: new descriptor at index %0d, expected %0d", next_index, indices[$] + 1));
    stream_seq[1] = 0;

    // The descriptor left queued is its own transfer, from its first byte
    if (split) begin
      wait_offer("a after the new doorbell");
      wait_take(rest, 0, board_rest, "a: queued descriptor after the abort", done);
      if (done) begin
        fault_stream_ended(1'b1, 100.0, ended);
        check(ended, "a: stream not unloaded after the queued descriptor");
        repeat (2000) @(posedge tb.core_clk);
        fault_expect_status(rewind_status(wait_stream, indices[1]), 1, lengths[1],
                            "a: descriptor left queued by the abort");
        rewind_expect_context(wait_stream, indices[1] + 1, 0, "a after the queued descriptor");
      end
    end

    // The new transfer
    wait_offer("a before the new transfer");
    wait_take(next, 0, board_a, "a after the abort", done);
    if (done) begin
      fault_stream_ended(1'b1, 100.0, ended);
      check(ended, "a: stream not unloaded after the new transfer");
      repeat (2000) @(posedge tb.core_clk);
      fault_expect_status(rewind_status(wait_stream, next_index), 1, WAIT_NEXT_LENGTH,
                          "a: new descriptor after CMD.CLEAR_HALT");
      rewind_expect_context(wait_stream, next_index + 1, 0, "a after the new transfer");
    end
    fault_expect_status(rewind_status(wait_stream, index), 3, moved,
                        "a: aborted descriptor at the end");
    note($sformatf("checked: b %s while a waited, aborted status with the bytes moved before HALTED, CONSUMER held while halted, the ring served from CONSUMER after CMD.CLEAR_HALT",
                   b_ok ? "served" : "NOT served"));
  endtask
