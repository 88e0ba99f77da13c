  //---------------------------------------------------------------------------
  // IN endpoints that share the IN channel while the host leaves one unread

  // Draw one transfer of one to three descriptors, the last with EOT
  function automatic void in_share_transfer(input int partition_bytes, input bit long_first,
                                            ref int lengths[$], ref bit eots[$]);
    int count = $urandom_range(3, 1);
    for (int i = 0; i < count; i++) begin
      int length = $urandom_range(3 * partition_bytes, 1);
      if (i == count - 1 && $urandom_range(3, 0) == 0) length = 0;
      if (long_first && i == 0) length = $urandom_range(3 * partition_bytes, partition_bytes + 1);
      lengths.push_back(length);
      eots.push_back(i == count - 1);
    end
  endfunction

  task automatic in_share_random(input bit abort_mode = 1'b0);
    int eps = (IN_EPS >= 4) ? $urandom_range(4, 3) : 3;
    int victim;
    int max_packet[16];
    int burst[16];
    int part_units[16];
    int lengths[16][$];
    bit eots[16][$];
    int transfer_bytes[16][$];
    int indices[16][$];
    longint unsigned buffers[16][$];
    int total[16];
    int taken[16];
    bit host_done[16];
    core_scoreboard board[16];
    int stretch_us;
    bit stretching;
    bit queued;
    realtime start;
    bit ok;

    memory.ready_percent = 70;
    memory.valid_percent = 70;
    host.shared_port = 1'b1;

    // Configure the endpoints with small partitions
    for (int ep = 1; ep <= eps; ep++) begin
      int choice = $urandom_range(2, 0);
      logic [1:0] kind = (IN_EPS > 4 && ep == eps) ? EPTYPE_INTERRUPT : EPTYPE_BULK;
      max_packet[ep] = choice == 0 ? 256 : (choice == 1 ? 512 : 1024);
      burst[ep] = $urandom_range(4, 1);
      part_units[ep] = $urandom_range(4, 2);
      sw.setup_endpoint(1'b1, ep, kind, max_packet[ep], burst[ep], 4, 2 + 4 * (ep - 1),
                        part_units[ep]);
      host.pipe_busy[2*ep+1] = 1'b1;
      board[ep] = new_board($sformatf("EP%0d IN", ep));
    end
    victim = $urandom_range(eps, 1);
    note($sformatf("%0d IN endpoints, EP%0d left unread at the start", eps, victim));

    // Draw the chains. The victim's first descriptor is longer than its partition.
    for (int ep = 1; ep <= eps; ep++) begin
      int transfers = (abort_mode && ep == victim) ? 1 : $urandom_range(4, 2);
      total[ep] = 0;
      for (int t = 0; t < transfers; t++) begin
        int first = lengths[ep].size();
        int bytes = 0;
        in_share_transfer(512 * part_units[ep], ep == victim && t == 0, lengths[ep], eots[ep]);
        if (abort_mode && ep == victim) begin
          lengths[ep] = '{lengths[ep][0]};
          eots[ep] = '{1'b1};
        end
        for (int i = first; i < lengths[ep].size(); i++) bytes += lengths[ep][i];
        transfer_bytes[ep].push_back(bytes);
        total[ep] += bytes;
      end
      for (int i = 0; i < lengths[ep].size(); i++) begin
        byte unsigned data[$];
        longint unsigned buffer = new_buffer(lengths[ep][i], 1'b0);
        fill_random(data, lengths[ep][i]);
        write_buffer(buffer, data);
        if (!(abort_mode && ep == victim)) board[ep].produce(data);
        buffers[ep].push_back(buffer);
      end
      taken[ep] = 0;
      host_done[ep] = 1'b0;
    end

    stretch_us = $urandom_range(60, 40);
    stretching = 1'b1;
    queued = 1'b0;
    start = $realtime;
    fork
      // Software: queue every descriptor with doorbells at random times
      begin
        int next[16];
        int left = 0;
        for (int ep = 1; ep <= eps; ep++) begin
          next[ep] = 0;
          left += lengths[ep].size();
        end

        // Start the victim first so that its long descriptor is in progress
        indices[victim].push_back(sw.put_descriptor(1'b1, victim, buffers[victim][0],
                                                    lengths[victim][0], 1'b1, eots[victim][0]));
        next[victim] = 1;
        left--;
        sw.doorbell(1'b1, victim);
        while (left > 0) begin
          int ep = $urandom_range(eps, 1);
          int count;
          if (next[ep] == lengths[ep].size()) continue;
          count = $urandom_range(lengths[ep].size() - next[ep], 1);
          for (int i = 0; i < count; i++) begin
            int k = next[ep];
            indices[ep].push_back(sw.put_descriptor(1'b1, ep, buffers[ep][k], lengths[ep][k],
                                                    1'b1, eots[ep][k]));
            next[ep]++;
            left--;
          end
          #(real'($urandom_range(250, 0)) * 1.0e3);
          sw.doorbell(1'b1, ep);
        end
        queued = 1'b1;
        note("every descriptor queued");
      end

      // Host: one reader per endpoint, the victim after a long stretch and again later
      begin
        for (int ep = 1; ep <= eps; ep++) begin
          fork
            automatic int e = ep;
            begin
              byte unsigned received[$];
              bit host_ok;
              foreach (transfer_bytes[e][t]) begin
                if (abort_mode && e == victim) begin
                  wait (!stretching);
                  break;
                end
                if (e == victim && t == 0) #(real'(stretch_us) * 1.0e6);
                else if (!stretching && $urandom_range(3, 0) == 0)
                  #(real'($urandom_range(20, 5)) * 1.0e6);
                host.bulk_in(e, max_packet[e], burst[e], transfer_bytes[e][t], received, host_ok);
                check(host_ok, $sformatf("EP%0d IN transfer %0d did not complete", e, t));
                taken[e] += received.size();
                board[e].consume(received, $sformatf("host EP%0d transfer %0d", e, t));
              end
              host_done[e] = 1'b1;
            end
          join_none
        end
        wait fork;
      end

      // Progress while the victim is unread. The channel must leave the victim at its next
      // packet boundary, so any other endpoint with work gets a packet within one packet fill
      // of the victim and one of its own plus one DP time, about 6 us with AXI stalls at Gen 1.
      // At least 20 us is allowed, from the last doorbell to 1 us before the stretch ends. The
      // other readers do not pause during the stretch.
      begin
        int seq_before[16];
        int left_before[16];
        realtime window_start;
        wait (queued);
        #1.0e6;
        window_start = $realtime;
        for (int ep = 1; ep <= eps; ep++) begin
          seq_before[ep]  = host.in_seq[ep];
          left_before[ep] = total[ep] - taken[ep];
        end
        #(start + real'(stretch_us - 1) * 1.0e6 - $realtime);
        check(($realtime - window_start) / 1.0e6 >= 20.0, $sformatf(
              "progress window of %0.1f us, the doorbells took too long",
              ($realtime - window_start) / 1.0e6));
        for (int ep = 1; ep <= eps; ep++) begin
          if (ep == victim || left_before[ep] == 0) continue;
          check(host.in_seq[ep] != seq_before[ep] || host_done[ep], $sformatf(
                "EP%0d IN: no packet in %0.1f us while EP%0d was unread, %0d bytes still to send",
                ep, ($realtime - window_start) / 1.0e6, victim, left_before[ep]));
        end
        if (abort_mode) in_share_abort(victim, max_packet[victim], burst[victim],
                                       part_units[victim], indices[victim][0],
                                       lengths[victim][0]);
        stretching = 1'b0;
      end
    join

    // Completions in ring order with their lengths
    for (int ep = 1; ep <= eps; ep++) begin
      sw.wait_consumer(1'b1, ep, sw.producer[1][ep], 400, ok);
      if (!(abort_mode && ep == victim))
        foreach (indices[ep][i]) sw.check_descriptor(1'b1, ep, indices[ep][i], 1, lengths[ep][i]);
      host.pipe_busy[2*ep+1] = 1'b0;
      note($sformatf("EP%0d: max packet %0d, burst %0d, %0d units, %0d descriptors, %0d bytes",
                     ep, max_packet[ep], burst[ep], part_units[ep], lengths[ep].size(),
                     total[ep]));
    end
    host.shared_port = 1'b0;
    if (abort_mode) begin
      byte unsigned received[$];
      bit host_ok;
      int length = $urandom_range(3000, 1);
      byte unsigned data[$];
      core_scoreboard fresh = new_board($sformatf("EP%0d IN after the halt", victim));
      longint unsigned buffer = new_buffer(length, 1'b0);
      int index;
      fill_random(data, length);
      write_buffer(buffer, data);
      fresh.produce(data);
      index = sw.put_descriptor(1'b1, victim, buffer, length, 1'b1, 1'b1);
      sw.doorbell(1'b1, victim);
      host.bulk_in(victim, max_packet[victim], burst[victim], length, received, host_ok);
      check(host_ok, $sformatf("EP%0d IN transfer after the halt did not complete", victim));
      fresh.consume(received, "host after the halt");
      sw.wait_consumer(1'b1, victim, sw.producer[1][victim], 400, ok);
      sw.check_descriptor(1'b1, victim, index, 1, length);
    end
    check(memory.stalls > 0, "no AXI response stall seen");
  endtask

  // Abort or disable the unread endpoint, then clear its halt and sequence
  task automatic in_share_abort(input int ep, input int max_packet, input int burst,
                                input int part_units, input int index, input int length);
    logic [31:0] config_word;
    logic [31:0] status;
    int consumer;
    int slot_bytes;
    int least;
    bit disable_it = $urandom_range(1, 0);
    sw.read(sw.ep_reg(1'b1, ep, EPREG_CFG), config_word);
    note($sformatf("EP%0d IN: %s with its %0d-byte descriptor in progress", ep,
                   disable_it ? "CFG.ENABLE cleared" : "CMD.ABORT", length));
    if (disable_it) sw.write(sw.ep_reg(1'b1, ep, EPREG_CFG), config_word & ~(32'h1 << CFG_ENABLE_BIT));
    else sw.write(sw.ep_reg(1'b1, ep, EPREG_CMD), 32'h1);
    repair_wait_status(1'b1, ep, 0, 1'b1, 100.0, "unread endpoint", status);
    check(int'(status[3:1]) == 4, $sformatf("EP%0d IN STATUS 0x%08h, expected HALT_CAUSE 4", ep,
                                            status));

    // The descriptor cannot have finished, because it is longer than the partition. Every
    // slot but the fill slot holds a whole packet of it, so at least that much was moved.
    slot_bytes = max_packet > 512 ? 1024 : 512;
    least = ((512 * part_units) / slot_bytes - 1) * max_packet;
    status = sw.descriptor_status(1'b1, ep, index);
    check(status[31] && int'(status[27:24]) == 3 && int'(status[23:0]) <= length &&
              int'(status[23:0]) >= least, $sformatf(
          "EP%0d IN aborted descriptor status 0x%08h, expected DONE, code 3, %0d to %0d bytes",
          ep, status, least, length));
    sw.read_consumer(1'b1, ep, consumer);
    check(consumer == sw.producer[1][ep], $sformatf("EP%0d IN CONSUMER %0d after the halt, expected %0d",
                                                    ep, consumer, sw.producer[1][ep]));

    // Drop the packets left from before the halt, then resume from a fresh sequence
    if (!disable_it) sw.write(sw.ep_reg(1'b1, ep, EPREG_CFG), config_word & ~(32'h1 << CFG_ENABLE_BIT));
    sw.write(sw.ep_reg(1'b1, ep, EPREG_CMD), 32'h2);
    sw.write(sw.ep_reg(1'b1, ep, EPREG_CMD), 32'h4);
    sw.write(sw.ep_reg(1'b1, ep, EPREG_CFG), config_word);
    host.in_seq[ep] = 0;
  endtask
