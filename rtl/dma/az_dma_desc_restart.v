// Restart points of IN stream rings

module az_dma_desc_restart #(
    parameter integer IN_EPS = 15
) (
    input wire clk,
    input wire rst_n,

    // Maximum packet size and stream flag of each IN endpoint
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [32*(IN_EPS+1)-1:0] reg_ep_in_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // Loads, rewinds and aborts of the rings, IN rings only
    input wire ring_load_valid,
    input wire [4:0] ring_load_id,
    input wire [23:0] ring_load_offset,
    input wire [15:0] ring_rewind,
    input wire [15:0] in_abort_all,
    input wire [15:0] in_skip_drop,
    // Failing completions that wait behind held ones, of which only the IN rings present are
    // read, and rings whose held ones are retired
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [15:0] in_fail_wait,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [15:0] in_retire,
    // Halted rings with a descriptor handed back, whose retire starts a cycle later, of which
    // only the IN rings present are read
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [15:0] in_halt_retire,
    /* verilator lint_on UNUSEDSIGNAL */

    // Descriptor handed back by the IN channel, with the bytes it has moved
    input wire in_park,
    input wire [23:0] in_moved,
    output wire [15:0] in_parked,
    output wire [15:0] in_handed_back,
    // Handed-back status write in flight, of which only the IN rings present are read
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [15:0] in_park_busy,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [3:0] in_park_query_ep,
    output wire [23:0] in_park_query_len,
    input wire [15:0] in_parked_done,

    // Host acknowledgements of IN packets, and packets committed to the IN buffer
    input wire prot_in_ack_valid,
    input wire [3:0] prot_in_ack_ep,
    input wire [4:0] prot_in_ack_release,
    input wire in_commit,
    input wire [3:0] in_commit_ep,

    // IN channel, its completions and the held-status writer
    input wire chan_active,
    input wire [3:0] chan_ep,
    input wire [23:0] chan_done_len,
    input wire done_written,
    input wire done_pop,
    input wire in_desc_take,
    input wire iso_hold,
    input wire late_take,
    input wire late_stream,
    input wire [3:0] late_ep_q,
    input wire late_busy,

    // Offset of the first descriptor after a load, for the engine and for its completion
    output wire [23:0] skip_take,
    output wire [23:0] skip_done,

    // Held completions of stream IN rings
    output wire [15:0] stream_in,
    output wire [15:0] stream_release,
    output wire [24*16-1:0] stream_head_len,
    output wire [15:0] stream_forget,
    output wire [4*16-1:0] held_count_all,
    output wire [15:0] stream_full_hold,
    output wire [15:0] rewind_waiting,

    // Restart points for the context write-back, and the rewind they allow
    output wire [24*(IN_EPS+1)-1:0] dma_in_restart,
    output wire [IN_EPS:0] dst_in_rewind_ok
);

  // Shared constant tables, of which each module uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "az_packet.vh"
  /* verilator lint_on UNUSEDPARAM */

  // A stream IN ring holds each successful completion until the host has
  // acknowledged the descriptor's last byte. Count, per IN endpoint, the bytes
  // that the host has acknowledged from the start of the oldest descriptor whose
  // status is not written. Every packet of a transfer but the last is full, and
  // the last ends the transfer, so an acknowledgement adds the released packets
  // times the maximum packet size. Each status write subtracts the descriptor's
  // length.
  // The IN channel takes no descriptor of a stream ring whose held and taken
  // descriptors fill the queue, also inside a packet. A stream descriptor without
  // EOT holds at least an eighth of a packet, so an open packet holds the ends of
  // at most eight and the oldest of nine always lies in a packet the host can take.
  localparam integer HELD_DEPTH = 9;
  // Wait this many cycles from a rewind request to the forget, so that an
  // acknowledgement reported up to four cycles after the refusal still counts
  localparam [2:0] REWIND_WAIT = 3'd4;
  reg [24:0] restart_q[0:15];
  reg [23:0] skip_q[0:15];
  reg [15:0] skip_take_q;
  reg [15:0] skip_done_q;
  reg [15:0] skip_park_q;
  reg [23:0] held_len_q[0:16*HELD_DEPTH-1];
  reg [3:0] held_count_q[0:15];
  reg [15:0] forgot_q;
  reg [2:0] rewind_age_q[0:15];
  reg [2:0] taken_q;
  reg [15:0] full_hold_q;
  wire [15:0] full_hold;
  reg ack_valid_q;
  reg [3:0] ack_ep_q;
  reg [4:0] ack_release_q;
  reg [10:0] ack_max_packet_q;
  reg [15:0] ack_hit_q;
  reg [15:0] ack_bytes_q;
  reg [15:0] done_hit_q;
  reg [23:0] done_len_q;
  reg [15:0] release_hit_q;
  reg [15:0] release_shift_q;
  reg [15:0] commit_hit_q;
  reg [10:0] commit_bytes_q;
  reg [15:0] unacked_q[0:15];
  reg [15:0] rebase_hit_q;

  wire [32*16-1:0] restart_cfg_all = {{(32 * (15 - IN_EPS)) {1'b0}}, reg_ep_in_cfg};
  wire [10:0] ack_cfg_max_packet = restart_cfg_all[32*prot_in_ack_ep+CFG_MAXP_LSB+:CFG_MAXP_W];
  wire [10:0] ack_max_packet = (ack_cfg_max_packet == 11'd0 || ack_cfg_max_packet > 11'd1024) ?
      11'd1024 : ack_cfg_max_packet;
  wire [10:0] commit_cfg_max_packet = restart_cfg_all[32*in_commit_ep+CFG_MAXP_LSB+:CFG_MAXP_W];
  wire [10:0] commit_max_packet = (commit_cfg_max_packet == 11'd0 ||
      commit_cfg_max_packet > 11'd1024) ? 11'd1024 : commit_cfg_max_packet;
  // Handed-back descriptors that no engine has taken again. The one of a stream ring is shown
  // only once the ring's held completions are taken for writing, so that an abort writes them
  // first, in ring order.
  wire [15:0] parked_here = skip_park_q & skip_take_q;
  reg [3:0] unwritten_q[0:15];
  reg [15:0] held_unwritten;
  integer unwritten_ep;
  always @(*) begin
    for (unwritten_ep = 0; unwritten_ep < 16; unwritten_ep = unwritten_ep + 1) begin
      held_unwritten[unwritten_ep] = unwritten_q[unwritten_ep] != 4'd0;
    end
  end
  assign in_parked = parked_here & ~(stream_in & held_unwritten);
  // The halt sees a hand-back at once
  assign in_handed_back = parked_here;
  assign in_park_query_len = skip_q[in_park_query_ep];

  assign skip_take = skip_take_q[chan_ep] ? skip_q[chan_ep] : 24'd0;
  assign skip_done = skip_done_q[chan_ep] ? skip_q[chan_ep] : 24'd0;
  // An abort, a forget or a disable that empties a ring's queue after the writer chose its
  // oldest held completion, or as it takes it, voids that release, so the take leaves the
  // count, the lengths and the restart point alone. The writer still writes the status, which
  // the host has acknowledged.
  wire [15:0] held_clear;
  reg [15:0] held_clear_q;
  reg late_busy_q;
  reg release_void_q;
  wire release_void = late_busy_q ? release_void_q : held_clear_q[late_ep_q];
  wire stream_release_taken = late_take & late_stream & ~release_void;
  wire [15:0] rewind_settled;
  // Count not negative, less a release not yet taken into it
  /* verilator lint_off UNUSEDSIGNAL */
  wire [15:0] count_settled;
  /* verilator lint_on UNUSEDSIGNAL */
  assign stream_forget = ring_rewind & ~forgot_q & rewind_settled;
  // The retire of a failing ring writes its held completions as aborted, as an abort does
  assign held_clear = stream_forget | (in_abort_all & ~ring_rewind) | in_retire | ~stream_in;
  // Take the hold from a register, off the engine's take. The engine needs three cycles
  // from one take to the next, and the hold follows a take two cycles later.
  assign stream_full_hold = full_hold_q;
  // A stream ring with a descriptor handed back still has work, so it does not report itself
  // idle to the stream contexts
  assign rewind_waiting = (ring_rewind & ~forgot_q) | (stream_in & parked_here);

  // Count the bytes that the host will still acknowledge for the whole packets of each ring in
  // the IN buffer, at the maximum packet size each, as the acknowledgements count them. An error
  // or abort completion of a stream ring drops its partly filled packet, so the next descriptor
  // starts in a fresh packet, and the written completion sets the count to minus these bytes.
  wire [16:0] unacked_sum[0:15];
  wire [15:0] unacked_next[0:15];
  wire [24:0] rebase_count[0:15];
  wire [3:0] held_at[0:15];
  wire [15:0] oldest_acknowledged;
  genvar stream_gen;
  generate
    for (stream_gen = 0; stream_gen < 16; stream_gen = stream_gen + 1) begin : g_stream_in
      if (stream_gen != 0 && stream_gen <= IN_EPS) begin : g_present
        // Take the flag a cycle late, off the wide configuration fan-out. Software changes it
        // only while the endpoint is disabled.
        reg stream_q;
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            stream_q <= 1'b0;
          end else begin
            stream_q <= reg_ep_in_cfg[32*stream_gen+CFG_STREAMS_BIT] &&
                reg_ep_in_cfg[32*stream_gen+CFG_TYPE_LSB+:2] == EPTYPE_BULK;
          end
        end
        assign stream_in[stream_gen] = stream_q;
      end else begin : g_absent
        assign stream_in[stream_gen] = 1'b0;
      end
      // Release the oldest held descriptor once its last byte is acknowledged. The writer's
      // take reaches the count and the queue a cycle later, and the ring releases nothing in
      // that cycle, in which the oldest length is still the released one.
      assign stream_head_len[24*stream_gen+:24] = held_len_q[HELD_DEPTH*stream_gen];
      assign held_count_all[4*stream_gen+:4] = held_count_q[stream_gen];
      // Take acknowledgements beyond the committed packets as none left, to avoid a wrap
      wire [15:0] commit_term = commit_hit_q[stream_gen] ? {5'd0, commit_bytes_q} : 16'd0;
      wire [15:0] ack_term = ack_hit_q[stream_gen] ? ack_bytes_q : 16'd0;
      assign unacked_sum[stream_gen] = {1'b0, unacked_q[stream_gen]} + {1'b0, commit_term} -
          {1'b0, ack_term};
      assign unacked_next[stream_gen] = unacked_sum[stream_gen][16] ? 16'd0 :
          unacked_sum[stream_gen][15:0];
      assign rebase_count[stream_gen] = {9'd0, ack_term} - {9'd0, unacked_q[stream_gen]} -
          {9'd0, commit_term};
      // A completion that meets the release of the oldest goes one place lower
      assign held_at[stream_gen] = held_count_q[stream_gen] - {3'd0, release_hit_q[stream_gen]};
      assign oldest_acknowledged[stream_gen] = !restart_q[stream_gen][24] &&
          restart_q[stream_gen][23:0] >= held_len_q[HELD_DEPTH*stream_gen];
      assign stream_release[stream_gen] = held_count_q[stream_gen] != 4'd0 &&
          !release_hit_q[stream_gen] && oldest_acknowledged[stream_gen];
      // Count the descriptors that the engine holds only on the channel's own ring
      wire chan_here = chan_active && chan_ep == stream_gen;
      wire [3:0] unacknowledged = held_count_q[stream_gen] + (chan_here ? {1'b0, taken_q} : 4'd0);
      assign full_hold[stream_gen] = stream_in[stream_gen] && unacknowledged >= HELD_DEPTH[3:0];
    end
  endgenerate

  integer restart_ep;
  integer held_slot;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (restart_ep = 0; restart_ep < 16; restart_ep = restart_ep + 1) begin
        restart_q[restart_ep] <= 25'd0;
        skip_q[restart_ep] <= 24'd0;
        held_count_q[restart_ep] <= 4'd0;
        rewind_age_q[restart_ep] <= 3'd0;
        unwritten_q[restart_ep] <= 4'd0;
      end
      for (held_slot = 0; held_slot < 16 * HELD_DEPTH; held_slot = held_slot + 1) begin
        held_len_q[held_slot] <= 24'd0;
      end
      skip_take_q <= 16'd0;
      skip_done_q <= 16'd0;
      skip_park_q <= 16'd0;
      forgot_q <= 16'd0;
      taken_q <= 3'd0;
      full_hold_q <= 16'd0;
      held_clear_q <= 16'd0;
      late_busy_q <= 1'b0;
      release_void_q <= 1'b0;
      ack_valid_q <= 1'b0;
      ack_ep_q <= 4'd0;
      ack_release_q <= 5'd0;
      ack_max_packet_q <= 11'd0;
      ack_hit_q <= 16'd0;
      ack_bytes_q <= 16'd0;
      done_hit_q <= 16'd0;
      done_len_q <= 24'd0;
      release_hit_q <= 16'd0;
      release_shift_q <= 16'd0;
      commit_hit_q <= 16'd0;
      commit_bytes_q <= 11'd0;
      rebase_hit_q <= 16'd0;
      for (restart_ep = 0; restart_ep < 16; restart_ep = restart_ep + 1) begin
        unacked_q[restart_ep] <= 16'd0;
      end
    end else begin
      // Take acknowledgements, written completions and released lengths through
      // registers, with their rings decoded, to keep the product, the length and
      // the take off the count's adder
      ack_valid_q <= prot_in_ack_valid;
      ack_ep_q <= prot_in_ack_ep;
      ack_release_q <= prot_in_ack_release;
      ack_max_packet_q <= ack_max_packet;
      ack_hit_q <= ack_valid_q ? 16'd1 << ack_ep_q : 16'd0;
      ack_bytes_q <= ack_release_q * ack_max_packet_q;
      done_hit_q <= done_written ? 16'd1 << chan_ep : 16'd0;
      done_len_q <= chan_done_len;
      // Every completion of a stream ring written at once has an error or aborted code, and so
      // has the status of a handed-back descriptor and a held one that a retire writes. A retire
      // that writes nothing leaves the count, which may still hold a load offset not yet taken.
      rebase_hit_q <= (done_written ? stream_in & (16'd1 << chan_ep) : 16'd0) |
          (stream_in & in_parked_done) |
          (late_take && in_retire[late_ep_q] ? stream_in & (16'd1 << late_ep_q) : 16'd0);
      commit_hit_q <= in_commit ? stream_in & (16'd1 << in_commit_ep) : 16'd0;
      commit_bytes_q <= commit_max_packet;
      release_hit_q <= stream_release_taken && !held_clear[late_ep_q] ? 16'd1 << late_ep_q : 16'd0;
      // Shift the lengths from a copy, to keep their wide enables off the count's adder. A
      // shift of a queue emptied in the same cycle is harmless.
      release_shift_q <= stream_release_taken ? 16'd1 << late_ep_q : 16'd0;
      forgot_q <= ring_rewind & (forgot_q | rewind_settled);
      for (restart_ep = 0; restart_ep < 16; restart_ep = restart_ep + 1) begin
        if (!ring_rewind[restart_ep]) begin
          rewind_age_q[restart_ep] <= 3'd0;
        end else if (rewind_age_q[restart_ep] != REWIND_WAIT) begin
          rewind_age_q[restart_ep] <= rewind_age_q[restart_ep] + 3'd1;
        end
      end
      full_hold_q <= full_hold;
      held_clear_q <= held_clear;
      late_busy_q <= late_busy;
      release_void_q <= late_busy & (release_void | held_clear[late_ep_q]);
      taken_q <= taken_q + {2'd0, in_desc_take} - {2'd0, done_pop} - {2'd0, in_park};

      for (restart_ep = 0; restart_ep < 16; restart_ep = restart_ep + 1) begin
        if (ring_load_valid && ring_load_id == {1'b0, restart_ep[3:0]}) begin
          unacked_q[restart_ep] <= 16'd0;
        end else begin
          unacked_q[restart_ep] <= unacked_next[restart_ep];
        end
      end

      // Start the count after a written error or abort completion of a stream ring at the
      // acknowledgements still due for the packets before it. The written completion's length
      // and any release in that cycle belong to the descriptors before it.
      for (restart_ep = 0; restart_ep < 16; restart_ep = restart_ep + 1) begin
        if ((ring_load_valid && ring_load_id == {1'b0, restart_ep[3:0]}) ||
            rebase_hit_q[restart_ep]) begin
          restart_q[restart_ep] <= rebase_hit_q[restart_ep] && !(ring_load_valid &&
              ring_load_id == {1'b0, restart_ep[3:0]}) ? rebase_count[restart_ep] :
              {1'b0, ring_load_offset};
        end else begin
          restart_q[restart_ep] <= restart_q[restart_ep] +
              (ack_hit_q[restart_ep] ? {9'd0, ack_bytes_q} : 25'd0) -
              (done_hit_q[restart_ep] ? {1'b0, done_len_q} : 25'd0) -
              (release_hit_q[restart_ep] ? {1'b0, held_len_q[HELD_DEPTH*restart_ep]} : 25'd0);
        end
      end

      // Count the held completions of each stream ring whose status is not yet taken for writing,
      // as the held-status writer does, through an abort too
      for (restart_ep = 0; restart_ep < 16; restart_ep = restart_ep + 1) begin
        if (stream_forget[restart_ep]) begin
          unwritten_q[restart_ep] <= 4'd0;
        end else begin
          unwritten_q[restart_ep] <= unwritten_q[restart_ep] +
              {3'd0, iso_hold && stream_in[restart_ep] && chan_ep == restart_ep[3:0]} -
              {3'd0, late_take && late_ep_q == restart_ep[3:0] && unwritten_q[restart_ep] != 4'd0};
        end
      end

      // Keep the lengths of the held completions of each stream ring, oldest first. A
      // rewind forgets them, and an abort writes them as aborted. Only the count is
      // cleared, because the lengths past it are never read, and that keeps the abort
      // decode off the lengths' enables.
      for (restart_ep = 0; restart_ep < 16; restart_ep = restart_ep + 1) begin
        if (held_clear[restart_ep]) begin
          held_count_q[restart_ep] <= 4'd0;
        end else begin
          held_count_q[restart_ep] <= held_count_q[restart_ep] +
              {3'd0, iso_hold && chan_ep == restart_ep[3:0]} -
              {3'd0, release_hit_q[restart_ep]};
        end
        if (stream_in[restart_ep]) begin
          if (release_shift_q[restart_ep]) begin
            for (held_slot = 0; held_slot < HELD_DEPTH - 1; held_slot = held_slot + 1) begin
              held_len_q[HELD_DEPTH*restart_ep+held_slot] <=
                  held_len_q[HELD_DEPTH*restart_ep+held_slot+1];
            end
          end
          if (iso_hold && chan_ep == restart_ep[3:0]) begin
            held_len_q[HELD_DEPTH*restart_ep+{28'd0, held_at[restart_ep]}] <= chan_done_len;
          end
        end
      end

      // Clear the skip once its descriptor is taken or completed
      if (in_desc_take) skip_take_q[chan_ep] <= 1'b0;
      if (done_pop) begin
        skip_take_q[chan_ep] <= 1'b0;
        skip_done_q[chan_ep] <= 1'b0;
        skip_park_q[chan_ep] <= 1'b0;
      end

      // Forget a load's offset that no descriptor took before the unload, a disable or a reset
      // of the ring. A handed-back descriptor keeps its place until its status is taken.
      for (restart_ep = 0; restart_ep < 16; restart_ep = restart_ep + 1) begin
        if (in_skip_drop[restart_ep] && skip_take_q[restart_ep] && !skip_park_q[restart_ep] &&
            !(in_desc_take && chan_ep == restart_ep[3:0])) begin
          skip_take_q[restart_ep] <= 1'b0;
          skip_done_q[restart_ep] <= 1'b0;
        end
      end

      // Resume a handed-back descriptor past its moved bytes, and count them in its completion
      if (in_park) begin
        skip_q[chan_ep] <= in_moved;
        skip_take_q[chan_ep] <= 1'b1;
        skip_done_q[chan_ep] <= 1'b1;
        skip_park_q[chan_ep] <= 1'b1;
      end

      // Forget the place of a handed-back descriptor once its aborted status is taken, or when
      // a rewind forgets the ring's held completions. The next load then starts at the
      // acknowledged offset.
      for (restart_ep = 0; restart_ep < 16; restart_ep = restart_ep + 1) begin
        if (in_parked_done[restart_ep] || stream_forget[restart_ep]) begin
          skip_take_q[restart_ep] <= 1'b0;
          skip_done_q[restart_ep] <= 1'b0;
          skip_park_q[restart_ep] <= 1'b0;
        end
      end

      // Start the first descriptor after a load at the context's offset, and count the skipped
      // bytes in its completion. The load overrides the updates above for its own ring only.
      if (ring_load_valid && !ring_load_id[4]) begin
        skip_q[ring_load_id[3:0]] <= ring_load_offset;
        skip_take_q[ring_load_id[3:0]] <= ring_load_offset != 24'd0;
        skip_done_q[ring_load_id[3:0]] <= ring_load_offset != 24'd0;
        skip_park_q[ring_load_id[3:0]] <= 1'b0;
      end
    end
  end

  // Refuse the rewind of a ring from its abort, its failing completion or its halt with a
  // descriptor handed back to its next load. Each writes the held completions as aborted, so the
  // count no longer starts at CONSUMER.
  reg [IN_EPS:0] aborted_q;
  integer aborted_ep;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aborted_q <= {(IN_EPS + 1) {1'b0}};
    end else begin
      for (aborted_ep = 0; aborted_ep <= IN_EPS; aborted_ep = aborted_ep + 1) begin
        if (ring_load_valid && ring_load_id == {1'b0, aborted_ep[3:0]}) begin
          aborted_q[aborted_ep] <= 1'b0;
        end else if (in_abort_all[aborted_ep] || in_retire[aborted_ep]) begin
          aborted_q[aborted_ep] <= 1'b1;
        end
      end
    end
  end

  // Forget the held completions of a rewound ring only once every acknowledgement,
  // completion and status write of it has reached the count. The ring is held and
  // its completions are dropped from the rewind request on, so this takes a few
  // cycles. No acknowledgement of a refused stream follows, so the count then stays
  // below the oldest length. The protocol layer may rewind while the count is not
  // negative.
  genvar restart_gen;
  generate
    for (restart_gen = 0; restart_gen <= IN_EPS; restart_gen = restart_gen + 1) begin : g_restart
      localparam [3:0] EP = restart_gen;
      wire ack_near = (prot_in_ack_valid && prot_in_ack_ep == EP) ||
          (ack_valid_q && ack_ep_q == EP) || ack_hit_q[restart_gen];
      wire done_near = done_hit_q[restart_gen] || stream_release[restart_gen] ||
          (late_busy && late_ep_q == EP) || release_hit_q[restart_gen] || in_park_busy[restart_gen];
      assign dma_in_restart[24*restart_gen+:24] = restart_q[restart_gen][23:0];
      assign rewind_settled[restart_gen] = rewind_age_q[restart_gen] == REWIND_WAIT && !ack_near &&
          !done_near;
      // The count less a release not yet taken into it is not negative exactly when that
      // release's length is acknowledged
      assign count_settled[restart_gen] = release_hit_q[restart_gen] ?
          oldest_acknowledged[restart_gen] : !restart_q[restart_gen][24];
      assign dst_in_rewind_ok[restart_gen] = !aborted_q[restart_gen] &&
          !in_abort_all[restart_gen] && !in_fail_wait[restart_gen] && !in_retire[restart_gen] &&
          !in_halt_retire[restart_gen] && count_settled[restart_gen];
    end
    for (restart_gen = IN_EPS + 1; restart_gen < 16; restart_gen = restart_gen + 1) begin : g_absent
      assign rewind_settled[restart_gen] = 1'b1;
      assign count_settled[restart_gen] = 1'b1;
    end
  endgenerate

endmodule
