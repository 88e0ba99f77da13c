// OUT ring waiting inside a packet next to another OUT ring

  localparam int MID_A = 1;
  localparam int MID_B = 2;

  // Bytes a slice of a packet should hold
  function automatic void mid_slice(input byte unsigned data[$], input int first, input int count,
                                    ref byte unsigned slice[$]);
    slice.delete();
    for (int i = first; i < first + count; i++) slice.push_back(data[i]);
  endfunction

  // Compare a buffer with the bytes expected there
  function automatic void mid_check_bytes(input string what, input longint unsigned buffer,
                                          input byte unsigned expected[$]);
    byte unsigned stored[$];
    int wrong = 0;
    int first_wrong = -1;
    read_buffer(buffer, expected.size(), stored);
    foreach (expected[i])
      if (stored[i] !== expected[i]) begin
        if (first_wrong < 0) first_wrong = i;
        wrong++;
      end
    check(wrong == 0, $sformatf(
          "%s: %0d of %0d bytes wrong, first at byte %0d: expected 0x%02h, seen 0x%02h", what,
          wrong, expected.size(), first_wrong, first_wrong < 0 ? 8'h0 : expected[first_wrong],
          first_wrong < 0 ? 8'h0 : stored[first_wrong]));
  endfunction

  // Bytes of a buffer past the reported length must keep the memory's background
  function automatic void mid_check_untouched(input string what, input longint unsigned buffer,
                                              input int from, input int to);
    int touched = 0;
    int first_touched = -1;
    for (int i = from; i < to; i++)
      if (memory.peek(buffer + longint'(i)) !== memory.background(buffer + longint'(i))) begin
        if (first_touched < 0) first_touched = i;
        touched++;
      end
    check(touched == 0, $sformatf("%s: %0d bytes written in bytes %0d to %0d, first at byte %0d",
                                  what, touched, from, to - 1, first_touched));
  endfunction

  // Poll CONSUMER until it reaches a target, bounded in microseconds
  task automatic mid_wait_consumer(input int ep, input int target, input real limit_us,
                                   input string what, output bit ok);
    realtime start = $realtime;
    int consumer;
    ok = 1'b0;
    forever begin
      sw.read_consumer(1'b0, ep, consumer);
      if (consumer == target) begin
        ok = 1'b1;
        note($sformatf("%s: EP%0d OUT CONSUMER %0d after %0.2f us", what, ep, consumer,
                       ($realtime - start) / 1.0e6));
        return;
      end
      if (($realtime - start) / 1.0e6 > limit_us) begin
        check(0, $sformatf("%s: EP%0d OUT CONSUMER %0d, expected %0d within %0.0f us", what, ep,
                           consumer, target, limit_us));
        return;
      end
      repeat (16) @(posedge tb.core_clk);
    end
  endtask

  // One short packet to a ring, with a single descriptor for it
  task automatic mid_transfer_b(input int length, input string what, input string when);
    byte unsigned data[$];
    longint unsigned buffer = new_buffer(2000, 1'b1);
    int index;
    bit host_ok;
    bit ok;
    fill_random(data, length);
    index = sw.put_descriptor(1'b0, MID_B, buffer, 2000, 1'b1, 1'b0);
    sw.doorbell(1'b0, MID_B);
    note($sformatf("%s: EP%0d descriptor %0d of 2000 bytes queued, host sends %0d bytes", what,
                   MID_B, index, length));
    host.bulk_out(MID_B, data, 1024, 4, host_ok);
    check(host_ok, $sformatf("%s: EP%0d DP of %0d bytes not acknowledged", what, MID_B, length));
    mid_wait_consumer(MID_B, (index + 1) % 65536, 20.0, $sformatf(
                      "%s: EP%0d descriptor %0d of 2000 bytes after a %0d-byte DP %s", what,
                      MID_B, index, length, when), ok);
    sw.check_descriptor(1'b0, MID_B, index, 2, length);
    mid_check_bytes($sformatf("%s: EP%0d descriptor %0d", what, MID_B, index), buffer, data);
    mid_check_untouched($sformatf("%s: EP%0d descriptor %0d past its %0d bytes", what, MID_B,
                                  index, length), buffer, length, 2000);
  endtask

  // Ring a waits for software 500 bytes into a 1000-byte packet while ring b moves packets.
  // Variant 0 queues a's next descriptor after one transfer on b, variant 1 after two, and
  // variant 2 aborts a instead and sends it a new packet.
  task automatic out_mid_wait(input int variant);
    string what = variant == 0 ? "queued after one EP2 transfer" :
        variant == 1 ? "queued after two EP2 transfers" : "aborted while waiting";
    byte unsigned packet_a[$];
    byte unsigned expected[$];
    longint unsigned first_buffer;
    longint unsigned second_buffer;
    logic [31:0] status;
    int first_index;
    int second_index;
    int consumer;
    bit host_ok;
    bit ok;

    tb.watchdog_cycles = tb.core_cycles + 64'd400_000;
    sw.setup_endpoint(1'b0, MID_A, EPTYPE_BULK, 1024, 4, 4, 2, 4);
    sw.setup_endpoint(1'b0, MID_B, EPTYPE_BULK, 1024, 4, 4, 6, 4);

    // First 500 bytes of the packet fill a's only descriptor
    first_buffer = new_buffer(500, 1'b1);
    first_index  = sw.put_descriptor(1'b0, MID_A, first_buffer, 500, 1'b1, 1'b0);
    sw.doorbell(1'b0, MID_A);
    fill_random(packet_a, 1000);
    note($sformatf("%s: EP%0d descriptor %0d of 500 bytes queued, host sends 1000 bytes", what,
                   MID_A, first_index));
    host.bulk_out(MID_A, packet_a, 1024, 4, host_ok);
    check(host_ok, $sformatf("%s: EP%0d DP of 1000 bytes not acknowledged", what, MID_A));
    mid_wait_consumer(MID_A, (first_index + 1) % 65536, 20.0, $sformatf(
                      "%s: EP%0d descriptor %0d of 500 bytes after a 1000-byte DP", what, MID_A,
                      first_index), ok);
    sw.check_descriptor(1'b0, MID_A, first_index, 1, 500);
    mid_slice(packet_a, 0, 500, expected);
    mid_check_bytes($sformatf("%s: EP%0d descriptor %0d", what, MID_A, first_index), first_buffer,
                    expected);

    // Ring b gets the OUT channel while a waits for software
    mid_transfer_b(100, what, "while EP1 waits inside its packet");
    if (variant == 1) mid_transfer_b(777, what, "while EP1 still waits inside its packet");
    sw.read_consumer(1'b0, MID_A, consumer);
    check(consumer == (first_index + 1) % 65536, $sformatf(
          "%s: EP%0d CONSUMER %0d with no descriptor queued, expected %0d", what, MID_A, consumer,
          (first_index + 1) % 65536));

    if (variant == 2) begin
      byte unsigned fresh[$];

      // Abort a ring that has nothing queued: the rest is released and the ring keeps running
      note($sformatf("%s: CMD.ABORT on EP%0d with no descriptor queued", what, MID_A));
      sw.write(sw.ep_reg(1'b0, MID_A, EPREG_CMD), 32'h1);
      repeat (2000) @(posedge tb.core_clk);
      sw.read(sw.ep_reg(1'b0, MID_A, EPREG_STATUS), status);
      check(!status[0], $sformatf(
            "%s: EP%0d STATUS 0x%08h after an abort with no descriptor queued, expected not halted",
            what, MID_A, status));
      if (status[0]) sw.write(sw.ep_reg(1'b0, MID_A, EPREG_CMD), 32'h2);
      sw.read_consumer(1'b0, MID_A, consumer);
      check(consumer == (first_index + 1) % 65536, $sformatf(
            "%s: EP%0d CONSUMER %0d after the abort, expected %0d", what, MID_A, consumer,
            (first_index + 1) % 65536));

      sw.check_descriptor(1'b0, MID_A, first_index, 1, 500);
      mid_check_bytes($sformatf("%s: EP%0d descriptor %0d after the abort", what, MID_A,
                                first_index), first_buffer, expected);

      // The next packet starts a new descriptor, and no byte of the old rest is written
      second_buffer = new_buffer(1000, 1'b1);
      second_index  = sw.put_descriptor(1'b0, MID_A, second_buffer, 1000, 1'b1, 1'b0);
      sw.doorbell(1'b0, MID_A);
      repeat (2000) @(posedge tb.core_clk);
      status = sw.descriptor_status(1'b0, MID_A, second_index);
      check(status == 32'h0, $sformatf(
            "%s: EP%0d descriptor %0d status 0x%08h before the next DP, expected untouched", what,
            MID_A, second_index, status));
      mid_check_untouched($sformatf("%s: EP%0d descriptor %0d before the next DP", what, MID_A,
                                    second_index), second_buffer, 0, 1000);
      fill_random(fresh, 300);
      note($sformatf("%s: EP%0d descriptor %0d of 1000 bytes queued, host sends 300 bytes", what,
                     MID_A, second_index));
      host.bulk_out(MID_A, fresh, 1024, 4, host_ok);
      check(host_ok, $sformatf("%s: EP%0d DP of 300 bytes not acknowledged", what, MID_A));
      mid_wait_consumer(MID_A, (second_index + 1) % 65536, 20.0, $sformatf(
                        "%s: EP%0d descriptor %0d of 1000 bytes after a 300-byte DP", what, MID_A,
                        second_index), ok);
      sw.check_descriptor(1'b0, MID_A, second_index, 2, 300);
      mid_check_bytes($sformatf("%s: EP%0d descriptor %0d", what, MID_A, second_index),
                      second_buffer, fresh);
      mid_check_untouched($sformatf("%s: EP%0d descriptor %0d past its 300 bytes", what, MID_A,
                                    second_index), second_buffer, 300, 1000);

    end else begin
      // The rest of the packet lands at the start of a's next descriptor
      second_buffer = new_buffer(1000, 1'b1);
      second_index  = sw.put_descriptor(1'b0, MID_A, second_buffer, 1000, 1'b1, 1'b0);
      sw.doorbell(1'b0, MID_A);
      note($sformatf("%s: EP%0d descriptor %0d of 1000 bytes queued for the rest of the packet",
                     what, MID_A, second_index));
      mid_wait_consumer(MID_A, (second_index + 1) % 65536, 20.0, $sformatf(
                        "%s: EP%0d descriptor %0d of 1000 bytes for bytes 500 to 999 of the DP",
                        what, MID_A, second_index), ok);
      sw.check_descriptor(1'b0, MID_A, second_index, 2, 500);
      mid_slice(packet_a, 500, 500, expected);
      mid_check_bytes($sformatf("%s: EP%0d descriptor %0d", what, MID_A, second_index),
                      second_buffer, expected);
      mid_check_untouched($sformatf("%s: EP%0d descriptor %0d past its 500 bytes", what, MID_A,
                                    second_index), second_buffer, 500, 1000);
    end

    // Both rings still move packets, and neither is halted
    mid_transfer_b(64, what, "after EP1 is served again");
    for (int ep = MID_A; ep <= MID_B; ep++) begin
      sw.read(sw.ep_reg(1'b0, ep, EPREG_STATUS), status);
      check(!status[0], $sformatf("%s: EP%0d STATUS 0x%08h at the end, expected not halted", what,
                                  ep, status));
    end
    note($sformatf("%s: done", what));
  endtask
