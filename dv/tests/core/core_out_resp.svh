// OUT write responses around zero-length packets

  localparam int RESP_RING_LOG2 = 5;
  localparam int RESP_TRANSFERS = 100;

  // Core cycles allowed for the directed case, about 700 us at 575 MHz
  localparam longint RESP_CASE_CYCLES = 400_000;

  // Core cycles allowed for each transfer of the random run, about 90 us
  localparam longint RESP_TRANSFER_CYCLES = 50_000;

  // AXI write bursts in issue order and the cycle of each write response
  bit resp_watch = 1'b0;
  longint resp_cycle = 0;
  longint resp_last_b = -10;
  int resp_back_to_back = 0;
  int resp_responses = 0;
  longint unsigned resp_aw_address[$];
  int resp_aw_beats[$];
  longint resp_b_cycle[$];

  always @(posedge tb.core_clk) begin
    resp_cycle++;
    if (resp_watch) begin
      if (tb.axi_awvalid === 1'b1 && awready === 1'b1) begin
        resp_aw_address.push_back(tb.axi_awaddr);
        resp_aw_beats.push_back(int'(tb.axi_awlen) + 1);
      end
      if (bvalid === 1'b1 && tb.axi_bready === 1'b1) begin
        if (resp_cycle == resp_last_b + 1) resp_back_to_back++;
        resp_last_b = resp_cycle;
        resp_responses++;
        resp_b_cycle.push_back(resp_cycle);
      end
    end
  end

  task automatic resp_start_watch();
    resp_aw_address.delete();
    resp_aw_beats.delete();
    resp_b_cycle.delete();
    resp_back_to_back = 0;
    resp_responses = 0;
    resp_last_b = -10;
    resp_watch = 1'b1;
  endtask

  // Buffer at a chosen offset from a 64 KB boundary
  function automatic longint unsigned resp_buffer(input int length, input int offset);
    longint unsigned address = BUFFER_AREA + BUFFER_STRIDE * longint'(buffers_used) +
        longint'(offset);
    buffers_used++;
    memory.allow_writes(address, address + longint'(length) - 1);
    return address;
  endfunction

  // Compare a buffer with the bytes expected in it, and check the rest of it is unwritten
  function automatic void resp_check_buffer(input string what, input longint unsigned buffer,
                                            input int length, input byte unsigned expected[$]);
    int wrong = 0;
    int first_wrong = -1;
    int stray = 0;
    for (int i = 0; i < expected.size(); i++) begin
      if (memory.peek(buffer + longint'(i)) != expected[i]) begin
        if (first_wrong < 0) first_wrong = i;
        wrong++;
      end
    end
    for (int i = expected.size(); i < length; i++)
      if (memory.storage.exists(buffer + longint'(i))) stray++;
    check(wrong == 0, $sformatf(
          "%s: %0d of %0d bytes differ, first at byte %0d (0x%02h, expected 0x%02h)", what,
          wrong, expected.size(), first_wrong,
          first_wrong < 0 ? 8'h0 : memory.peek(buffer + longint'(first_wrong)),
          first_wrong < 0 ? 8'h0 : expected[first_wrong]));
    check(stray == 0, $sformatf("%s: %0d bytes written past the %0d expected, in a %0d-byte buffer",
                                what, stray, expected.size(), length));
  endfunction

  // Check one completed descriptor with the stimulus that led to it
  function automatic void resp_check_status(input string what, input int ep, input int index,
                                            input int code, input int actual);
    logic [31:0] status = sw.descriptor_status(1'b0, ep, index);
    check(status[31] && int'(status[27:24]) == code && int'(status[23:0]) == actual, $sformatf(
          "%s: EP%0d OUT descriptor %0d status 0x%08h, expected DONE, code %0d, %0d bytes", what,
          ep, index, status, code, actual));
  endfunction

  //---------------------------------------------------------------------------
  // A 512-byte packet in three bursts, a zero-length packet and a 44-byte packet, with the
  // responses of the last data burst of the first descriptor and the burst of the second one in
  // consecutive cycles
  task automatic out_zlp_resp();
    localparam int MAX_PACKET = 512;
    localparam int BURST = 4;
    string what = "512-byte DP, zero-length DP, 44-byte DP into descriptors of 552 and 69 bytes";
    byte unsigned full[$];
    byte unsigned none[$];
    byte unsigned tail[$];
    longint unsigned warm_buffers[$];
    longint unsigned first_buffer;
    longint unsigned second_buffer;
    int first;
    int second;
    int consumer;
    int data_bursts[$];
    int tail_burst = -1;
    int first_sizes[$];
    bit host_ok;
    bit ok;
    realtime start;

    tb.watchdog_cycles = tb.core_cycles + RESP_CASE_CYCLES;
    memory.ready_percent = 100;
    memory.valid_percent = 100;
    sw.setup_endpoint(1'b0, 1, EPTYPE_BULK, MAX_PACKET, BURST, RESP_RING_LOG2, out_part_base, 8);

    // Move the ring to index 30 with full packets into 512-byte descriptors
    begin
      byte unsigned warm[$];
      byte unsigned part[$];
      fill_random(warm, 30 * MAX_PACKET);
      for (int i = 0; i < 30; i++) begin
        warm_buffers.push_back(new_buffer(MAX_PACKET, 1'b1));
        void'(sw.put_descriptor(1'b0, 1, warm_buffers[i], MAX_PACKET, 1'b0, 1'b0));
      end
      sw.doorbell(1'b0, 1);
      host.bulk_out(1, warm, MAX_PACKET, BURST, host_ok);
      check(host_ok, "30 packets before the case were not all acknowledged");
      sw.wait_consumer(1'b0, 1, 30, 400, ok);
      for (int i = 0; i < 30; i++) begin
        resp_check_status("before the case", 1, i, 1, MAX_PACKET);
        part.delete();
        for (int j = 0; j < MAX_PACKET; j++) part.push_back(warm[i*MAX_PACKET+j]);
        resp_check_buffer($sformatf("before the case, descriptor %0d", i), warm_buffers[i],
                          MAX_PACKET, part);
      end
      note("ring at index 30 after 30 full packets");
    end

    // Bursts of 144, 256 and 112 bytes into the first buffer, one 6-beat burst into the second
    first_buffer  = resp_buffer(552, 256 - 144);
    second_buffer = resp_buffer(69, 3);
    fill_random(full, MAX_PACKET);
    fill_random(tail, 44);
    while (memory.writes_open != 0) @(posedge tb.core_clk);
    memory.hold_responses = 1'b1;
    resp_start_watch();
    first  = sw.put_descriptor(1'b0, 1, first_buffer, 552, 1'b1, 1'b0);
    second = sw.put_descriptor(1'b0, 1, second_buffer, 69, 1'b1, 1'b0);
    sw.doorbell(1'b0, 1);
    note($sformatf("descriptors %0d (552 bytes at 0x%0h) and %0d (69 bytes at 0x%0h) queued", first,
                   first_buffer, second, second_buffer));

    // Host sends the three DPs while the write responses are held
    host.bulk_out(1, full, MAX_PACKET, BURST, host_ok);
    check(host_ok, $sformatf("%s: the 512-byte DP was not acknowledged", what));
    host.bulk_out(1, none, MAX_PACKET, BURST, host_ok);
    check(host_ok, $sformatf("%s: the zero-length DP was not acknowledged", what));
    host.bulk_out(1, tail, MAX_PACKET, BURST, host_ok);
    check(host_ok, $sformatf("%s: the 44-byte DP was not acknowledged", what));

    // Release the responses once the one of the burst into the second buffer is due too
    start = $realtime;
    forever begin
      bit tail_written = 1'b0;
      foreach (memory.write_responses[i])
        if (memory.write_responses[i].address >= (second_buffer & ~64'h7) &&
            memory.write_responses[i].address < second_buffer + 69 &&
            memory.write_responses[i].ready_time <= $realtime)
          tail_written = 1'b1;
      if (tail_written || ($realtime - start) / 1.0e6 > 50.0) break;
      @(posedge tb.core_clk);
    end
    note($sformatf("%0d write bursts waiting for their responses, releasing them",
                   memory.write_responses.size()));
    memory.hold_responses = 1'b0;

    // Expect CONSUMER past both descriptors
    sw.wait_consumer(1'b0, 1, second + 1, 200, ok);
    sw.read_consumer(1'b0, 1, consumer);
    resp_watch = 1'b0;

    // Write bursts and their responses, which come back in order
    foreach (resp_aw_address[i]) begin
      string kind = "status or descriptor";
      // Bursts start on the 8-byte beat that holds their first byte
      if (resp_aw_address[i] >= (first_buffer & ~64'h7) &&
          resp_aw_address[i] < first_buffer + 552) begin
        kind = $sformatf("data of descriptor %0d", first);
        data_bursts.push_back(i);
        first_sizes.push_back(resp_aw_beats[i] * 8 - int'(resp_aw_address[i] % 8));
      end else if (resp_aw_address[i] >= (second_buffer & ~64'h7) &&
                   resp_aw_address[i] < second_buffer + 69) begin
        kind = $sformatf("data of descriptor %0d", second);
        if (tail_burst < 0) tail_burst = i;
      end
      note($sformatf("write burst %0d: 0x%0h, %0d beats, %s, response %s", i,
                     resp_aw_address[i], resp_aw_beats[i], kind,
                     i < resp_b_cycle.size() ? $sformatf("in cycle %0d", resp_b_cycle[i]) :
                     "not seen"));
    end

    // The timing named by the case
    check(data_bursts.size() == 3 && first_sizes.size() == 3 && first_sizes[0] == 144 &&
              resp_aw_beats[data_bursts[0]] == 18 && resp_aw_beats[data_bursts[1]] == 32 &&
              resp_aw_beats[data_bursts[2]] == 14,
          $sformatf("case not reached: %0d data bursts into descriptor %0d, expected 18, 32 and 14 beats",
                    data_bursts.size(), first));
    check(tail_burst >= 0 && resp_aw_beats[tail_burst] == 6, $sformatf(
          "case not reached: no 6-beat burst into descriptor %0d", second));
    if (data_bursts.size() == 3 && tail_burst >= 0) begin
      check(tail_burst < resp_b_cycle.size() &&
                resp_b_cycle[tail_burst] == resp_b_cycle[data_bursts[2]] + 1,
            $sformatf("case not reached: responses of the third and the fourth data burst in cycles %0d and %0d, expected consecutive",
                      resp_b_cycle[data_bursts[2]],
                      tail_burst < resp_b_cycle.size() ? resp_b_cycle[tail_burst] : -1));
    end

    // Completions and data
    check(consumer == second + 1, $sformatf(
          "%s: CONSUMER %0d 200 us after the responses were released, expected %0d", what,
          consumer, second + 1));
    resp_check_status(what, 1, first, 2, MAX_PACKET);
    resp_check_status(what, 1, second, 2, 44);
    resp_check_buffer($sformatf("%s, descriptor %0d", what, first), first_buffer, 552, full);
    resp_check_buffer($sformatf("%s, descriptor %0d", what, second), second_buffer, 69, tail);
    note($sformatf("CONSUMER %0d, %0d write responses, %0d of them in the cycle after another",
                   consumer, resp_responses, resp_back_to_back));
  endtask

  //---------------------------------------------------------------------------
  // Random OUT transfers of full, short and zero-length packets over a few endpoints, with random
  // write response delays

  bit resp_random_done;

  // Vary the write response timing. Most phases hold the responses until two to four bursts
  // wait and are due, or for up to about 10 us, then let them come back back to back.
  task automatic resp_vary_responses();
    while (!resp_random_done) begin
      int choice = $urandom_range(4, 0);
      memory.latency_ns = choice == 0 ? 0.0 : (choice == 1 ? 20.0 : real'($urandom_range(600, 0)));
      if ($urandom_range(9, 0) < 7) begin
        int want = $urandom_range(1, 0) ? 4 : $urandom_range(3, 2);
        int limit = $urandom_range(1, 0) ? $urandom_range(6000, 1500) : $urandom_range(1500, 50);
        memory.valid_percent = 100;
        memory.hold_responses = 1'b1;
        for (int c = 0; c < limit && memory.write_responses.size() < want; c++)
          @(posedge tb.core_clk);
        for (int c = 0; c < 1000 && memory.write_responses.size() > 0 &&
             memory.write_responses[memory.write_responses.size() - 1].ready_time > $realtime; c++)
          @(posedge tb.core_clk);
        memory.hold_responses = 1'b0;
        repeat ($urandom_range(20, 1)) @(posedge tb.core_clk);
      end else begin
        memory.valid_percent = $urandom_range(1, 0) ? 100 : $urandom_range(100, 40);
        repeat ($urandom_range(300, 1)) @(posedge tb.core_clk);
      end
    end
    memory.hold_responses = 1'b0;
    memory.latency_ns = 300.0;
    memory.valid_percent = 100;
  endtask

  // Check a descriptor that CONSUMER has passed against the model of its ring
  function automatic void resp_check_descriptor(input int ep, input int index, input bit known,
                                                input int code, input int length,
                                                input longint unsigned buffer,
                                                input byte unsigned expected[$]);
    string what = $sformatf("EP%0d descriptor %0d of %0d bytes", ep, index, length);
    if (!known) begin
      check(0, $sformatf("%s: passed by CONSUMER before the packets that end it were sent, status 0x%08h",
                         what, sw.descriptor_status(1'b0, ep, index)));
      return;
    end
    resp_check_status(what, ep, index, code, expected.size());
    resp_check_buffer(what, buffer, length, expected);
  endfunction

  // Report the rings of a transfer that has taken most of its watchdog time
  int resp_transfer;

  task automatic resp_report_stall(input int transfer, input int eps, input int expected[4]);
    repeat (RESP_TRANSFER_CYCLES * 3 / 4) @(posedge tb.core_clk);
    if (resp_transfer != transfer || resp_random_done) return;
    for (int ep = 1; ep <= eps; ep++) begin
      int consumer;
      sw.read_consumer(1'b0, ep, consumer);
      check(0, $sformatf(
            "transfer %0d stalled: EP%0d OUT CONSUMER %0d, producer %0d, %0d descriptors ended before this transfer, %0d write bursts outstanding",
            transfer, ep, consumer, sw.producer[0][ep], expected[ep], memory.writes_open));
    end
  endtask

  task automatic out_resp_random();
    int eps = $urandom_range(3, 2);
    int transfers = RESP_TRANSFERS;
    int max_packet[4];
    int burst[4];
    // Descriptor model of each ring: the next to fill and the bytes in it
    int current[4];
    int filled[4];
    int checked[4];
    int lengths[4][int];
    longint unsigned buffers[4][int];
    int codes[4][int];
    byte unsigned stored[4][int][$];
    int kinds[3] = '{0, 0, 0};

    resp_random_done = 1'b0;
    resp_start_watch();
    for (int ep = 1; ep <= eps; ep++) begin
      int choice = $urandom_range(2, 0);
      max_packet[ep] = choice == 0 ? 256 : (choice == 1 ? 512 : 1024);
      burst[ep] = $urandom_range(max_packet[ep] == 1024 ? 2 : 4, 1);
      current[ep] = 0;
      filled[ep] = 0;
      checked[ep] = 0;
      sw.setup_endpoint(1'b0, ep, EPTYPE_BULK, max_packet[ep], burst[ep], RESP_RING_LOG2,
                        2 + 4 * (ep - 1), 4);
    end
    note($sformatf("%0d OUT endpoints, %0d transfers", eps, transfers));

    // Keep late OUT responses for their own pipe. A DP sent past an NRDY can arrive after the
    // ERDY, and the ACK with Rty it draws may come after the host ends the transfer.
    host.shared_port = 1'b1;
    for (int ep = 1; ep <= eps; ep++) host.pipe_busy[2*ep] = 1'b1;

    fork
      resp_vary_responses();
      begin
        for (int t = 0; t < transfers; t++) begin
          int ep = $urandom_range(eps, 1);
          int full_packets = $urandom_range(3, 0);
          int ending = $urandom_range(2, 0);  // 0 short, 1 zero-length, 2 none
          int short_length;
          int packets[$];
          byte unsigned data[$];
          int offset = 0;
          int consumer;
          string what;
          bit host_ok;
          bit ok;

          tb.watchdog_cycles = tb.core_cycles + RESP_TRANSFER_CYCLES;
          resp_transfer = t;
          fork
            resp_report_stall(t, eps, current);
          join_none
          if (full_packets == 0 && ending == 2) ending = 1;
          short_length = $urandom_range(max_packet[ep] - 1, 1);
          for (int p = 0; p < full_packets; p++) packets.push_back(max_packet[ep]);
          if (ending == 0) packets.push_back(short_length);
          if (ending == 1) packets.push_back(0);
          kinds[ending]++;
          what = $sformatf("transfer %0d on EP%0d: %0d full packets of %0d bytes%s", t, ep,
                           full_packets, max_packet[ep],
                           ending == 0 ? $sformatf(" and a %0d-byte packet", short_length) :
                           (ending == 1 ? " and a zero-length packet" : ""));

          // Check the descriptors that CONSUMER has passed before their slots are reused, and
          // keep the ring at most 12 descriptors ahead before this transfer queues more
          forever begin
            sw.read_consumer(1'b0, ep, consumer);
            for (; checked[ep] != consumer; checked[ep] = (checked[ep] + 1) % 65536)
              resp_check_descriptor(ep, checked[ep], codes[ep].exists(checked[ep]),
                                    codes[ep][checked[ep]], lengths[ep][checked[ep]],
                                    buffers[ep][checked[ep]], stored[ep][checked[ep]]);
            if ((sw.producer[0][ep] - consumer + 65536) % 65536 <= 12) break;
            repeat (64) @(posedge tb.core_clk);
          end

          // Model the descriptors, queueing one wherever a packet needs it
          fill_random(data, full_packets * max_packet[ep] + (ending == 0 ? short_length : 0));
          foreach (packets[p]) begin
            int left = packets[p];
            do begin
              int index = current[ep];
              int take;
              if (index == sw.producer[0][ep]) begin
                int size;
                int pick = $urandom_range(3, 0);
                int maxp = max_packet[ep];
                size = pick == 0 ? maxp : (pick == 1 ? 2 * maxp :
                    (pick == 2 ? $urandom_range(3 * maxp, maxp / 2) :
                    $urandom_range(maxp, maxp / 4)));
                lengths[ep][index] = size;
                buffers[ep][index] = new_buffer(size, 1'b1);
                stored[ep][index].delete();
                void'(sw.put_descriptor(1'b0, ep, buffers[ep][index], size, $urandom_range(1, 0),
                                        1'b0));
              end
              take = left < lengths[ep][index] - filled[ep] ? left :
                  lengths[ep][index] - filled[ep];
              for (int i = 0; i < take; i++) stored[ep][index].push_back(data[offset+i]);
              offset += take;
              left -= take;
              filled[ep] += take;
              if (filled[ep] == lengths[ep][index]) begin
                codes[ep][index] = 1;
                current[ep] = (index + 1) % 65536;
                filled[ep] = 0;
              end else if (packets[p] < max_packet[ep] && left == 0) begin
                // A short or zero-length packet ends the descriptor it leaves unfilled
                codes[ep][index] = 2;
                current[ep] = (index + 1) % 65536;
                filled[ep] = 0;
              end
            end while (left > 0);
          end
          sw.doorbell(1'b0, ep);

          // Host sends the transfer
          note(what);
          if (data.size() > 0) begin
            host.bulk_out(ep, data, max_packet[ep], burst[ep], host_ok);
            check(host_ok, $sformatf("%s: not acknowledged", what));
          end
          if (ending == 1) begin
            byte unsigned none[$];
            host.bulk_out(ep, none, max_packet[ep], burst[ep], host_ok);
            check(host_ok, $sformatf("%s: zero-length packet not acknowledged", what));
          end
          if ($urandom_range(1, 0)) #(real'($urandom_range(2000, 0)) * 1.0e3);
        end

        // Close each ring with a zero-length packet where a descriptor is partly filled
        tb.watchdog_cycles = tb.core_cycles + RESP_TRANSFER_CYCLES;
        resp_transfer = transfers;
        fork
          resp_report_stall(transfers, eps, current);
        join_none
        for (int ep = 1; ep <= eps; ep++) begin
          if (current[ep] != sw.producer[0][ep]) begin
            byte unsigned none[$];
            bit host_ok;
            codes[ep][current[ep]] = 2;
            current[ep] = (current[ep] + 1) % 65536;
            filled[ep] = 0;
            host.bulk_out(ep, none, max_packet[ep], burst[ep], host_ok);
            check(host_ok, $sformatf("EP%0d: closing zero-length packet not acknowledged", ep));
          end
        end

        // Every ring ends with CONSUMER at its producer index
        for (int ep = 1; ep <= eps; ep++) begin
          int consumer;
          bit ok;
          sw.wait_consumer(1'b0, ep, sw.producer[0][ep], 200, ok);
          sw.read_consumer(1'b0, ep, consumer);
          check(consumer == sw.producer[0][ep], $sformatf(
                "EP%0d OUT: CONSUMER %0d after the last transfer, expected %0d", ep, consumer,
                sw.producer[0][ep]));
        end
        resp_random_done = 1'b1;
        resp_transfer = -1;
      end
    join
    resp_watch = 1'b0;

    // The descriptors left to check
    for (int ep = 1; ep <= eps; ep++) begin
      for (; checked[ep] != sw.producer[0][ep]; checked[ep] = (checked[ep] + 1) % 65536)
        resp_check_descriptor(ep, checked[ep], codes[ep].exists(checked[ep]),
                              codes[ep][checked[ep]], lengths[ep][checked[ep]],
                              buffers[ep][checked[ep]], stored[ep][checked[ep]]);
      note($sformatf("EP%0d: max packet %0d, burst %0d, %0d descriptors", ep, max_packet[ep],
                     burst[ep], sw.producer[0][ep]));
    end
    // Take the ERDYs and late ACKs with Rty left for the OUT pipes. Such an ACK must ask for the
    // sequence number after the transfer.
    begin
      core_packet packet;
      #(5.0 * 1.0e6);
      while (host.port.rx.size() > 0) begin
        packet = host.port.rx.pop_front();
        if (packet.kind() == core_pkg::PKT_LMP) continue;
        if (packet.direction() || packet.endpoint() == 0 || int'(packet.endpoint()) > eps)
          check(0, $sformatf("late %s for a pipe of no transfer", packet.describe()));
        else host.held[2*int'(packet.endpoint())].push_back(packet);
      end
      for (int ep = 1; ep <= eps; ep++) begin
        for (int i = 0; i < host.held[2*ep].size(); i++) begin
          packet = host.held[2*ep][i];
          if (packet.is_tp(core_pkg::TP_ERDY)) begin
            host.take_stray_erdy(packet);
            continue;
          end
          note($sformatf("late response %s", packet.describe()));
          check(packet.is_tp(core_pkg::TP_ACK) && packet.retry() &&
                    int'(packet.tp_seq()) == host.out_seq[ep],
                $sformatf("late %s, expected only an ACK with Rty and sequence %0d",
                          packet.describe(), host.out_seq[ep]));
        end
        host.held[2*ep].delete();
        host.pipe_busy[2*ep] = 1'b0;
      end
      host.shared_port = 1'b0;
    end

    note($sformatf("%0d transfers ending short, %0d with a zero-length packet, %0d on a full packet",
                   kinds[0], kinds[1], kinds[2]));
    note($sformatf("%0d write responses, %0d of them in the cycle after another", resp_responses,
                   resp_back_to_back));
    check(resp_back_to_back > 0, "case not reached: no write response in the cycle after another");
  endtask
