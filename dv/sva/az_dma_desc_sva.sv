// Descriptor ring checker

module az_dma_desc_sva (
    input logic clk,
    input logic rst_n,
    input logic [2:0] in_wr,
    input logic [2:0] in_take,
    input logic [2:0] in_done,
    input logic [2:0] out_wr,
    input logic [2:0] out_take,
    input logic [2:0] out_done,
    input logic wb_resp_valid,
    input logic [15:0] resp_consumer,
    input logic [15:0] resp_dequeue,
    input logic in_desc_take,
    input logic in_desc_valid,
    input logic out_desc_take,
    input logic out_desc_valid,
    input logic in_done_valid,
    input logic in_done_ready,
    input logic out_done_valid,
    input logic out_done_ready,
    input logic [15:0] park_abort,
    input logic [15:0] park_close,
    input logic [15:0] in_park_abort,
    input logic in_park,
    input logic [15:0] in_abort_ring,
    input logic [31:0] ring_hold,
    input logic wb_take,
    input logic [3:0] wb_code,
    input logic [23:0] wb_len,
    input logic [31:0] halted,
    input logic [31:0] retiring,
    input logic parked_take,
    input logic [1:0] chan_done_take,
    input logic [1:0] chan_active,
    input logic [1:0] chan_release,
    input logic [1:0] chan_fetching,
    input logic [1:0] chan_desc_error,
    input logic [3:0] out_chan_ep,
    input logic [7:0] chan_ep_all,
    input logic late_take,
    input logic [5:0] late_held,
    input logic [6*16-1:0] held_all,
    input logic [15:0] in_rewind,
    input logic [15:0] restart_negative,
    input logic in_silent,
    input logic in_done_written,
    input logic [23:0] in_desc_skip,
    input logic [23:0] in_desc_len,
    input logic [4*16-1:0] held_count_all,
    input logic [15:0] stream_in,
    input logic [15:0] in_handed,
    input logic [15:0] in_forget,
    input logic [15:0] ring_idle,
    input logic [4:0] parked_ring,
    input logic [4*16-1:0] unwritten_all,
    input logic [31:0] halt_shown,
    input logic [15:0] in_parked,
    input logic [15:0] out_parked,
    input logic [16*32-1:0] dequeue_all,
    input logic [16*32-1:0] consumer_all,
    input logic [31:0] error_stop,
    input logic [1:0] chan_stopping,
    input logic [1:0] chan_flushing
);

  default clocking cb @(posedge clk);
  endclocking

  // Check queue pointers: done, take and write in order, at most four held
  assert property (disable iff (!rst_n)
      3'(in_wr - in_done) <= 3'd4 && 3'(in_take - in_done) <= 3'(in_wr - in_done))
  else $error("IN descriptor queue pointers out of order");

  assert property (disable iff (!rst_n)
      3'(out_wr - out_done) <= 3'd4 && 3'(out_take - out_done) <= 3'(out_wr - out_done))
  else $error("OUT descriptor queue pointers out of order");

  // A parked descriptor completes on a halted or retiring ring, or on a stream ring held for its
  // unload, that no channel serves, and never together with a channel's completion
  for (genvar ep = 0; ep < 16; ep++) begin : g_parked
    assert property (disable iff (!rst_n)
        park_abort[ep] |-> halted[16+ep] || retiring[16+ep] || park_close[ep])
    else $error("OUT %0d: parked descriptor completed on a running ring", ep);
    assert property (disable iff (!rst_n)
        park_close[ep] |-> ring_hold[16+ep] && !(chan_active[1] && out_chan_ep == ep))
    else $error("OUT %0d: descriptor cut by an unload while its ring is served", ep);
    assert property (disable iff (!rst_n)
        park_abort[ep] |-> !(chan_active[1] && out_chan_ep == ep && out_done_valid))
    else $error("OUT %0d: parked descriptor also completed by the channel", ep);
  end
  // An IN descriptor handed back between packets completes as aborted on a halted or retiring
  // ring, also when the abort comes in the cycle of the hand-back
  for (genvar ep = 0; ep < 16; ep++) begin : g_in_parked
    assert property (disable iff (!rst_n) in_park_abort[ep] |-> halted[ep] || retiring[ep])
    else $error("IN %0d: handed-back descriptor completed on a running ring", ep);
    assert property (disable iff (!rst_n)
        in_park && chan_ep_all[3:0] == ep && in_abort_ring[ep] |=> in_park_abort[ep])
    else $error("IN %0d: abort in the cycle of a hand-back lost", ep);
  end
  assert property (disable iff (!rst_n) parked_take |-> chan_done_take == 2'b00)
  else $error("two status write-backs in one cycle");

  // Check that a descriptor cut by an unload holds at least one byte
  assert property (disable iff (!rst_n) wb_take && wb_code == 4'd8 |-> wb_len != 24'd0)
  else $error("descriptor cut by an unload completed with no byte");

  // No channel serves an EP0 ring while the descriptors of an old SETUP are retired
  for (genvar dir = 0; dir < 2; dir++) begin : g_retire
    wire ep0_served = chan_active[dir] && chan_ep_all[4*dir+:4] == 4'd0;
    assert property (disable iff (!rst_n) retiring[16*dir] && !ep0_served |=> !ep0_served)
    else $error("a channel took an EP0 ring while its old descriptors were retired");
  end

  // An isochronous status write has a held descriptor and the write-back port to itself
  assert property (disable iff (!rst_n) late_take |-> late_held != 6'd0)
  else $error("isochronous status written with no descriptor held");
  assert property (disable iff (!rst_n) late_take |-> !parked_take && chan_done_take == 2'b00)
  else $error("isochronous status write met another write-back");
  for (genvar ep = 0; ep < 16; ep++) begin : g_held
    assert property (disable iff (!rst_n) held_all[6*ep+:6] <= 6'd16)
    else $error("IN %0d holds more descriptors than the buffer has slots", ep);
  end

  // Check that a rewound IN stream ring restarts at a byte of a descriptor not completed, and
  // that none of its completions reaches memory while the rewind lasts
  for (genvar ep = 0; ep < 16; ep++) begin : g_rewind
    assert property (disable iff (!rst_n) in_rewind[ep] |-> !restart_negative[ep])
    else $error("IN %0d rewound before a completed descriptor", ep);
  end
  assert property (disable iff (!rst_n)
      in_done_written && chan_active[0] |-> !in_rewind[chan_ep_all[3:0]])
  else $error("completion of a rewound IN ring written");
  assert property (disable iff (!rst_n) in_silent |-> in_rewind[chan_ep_all[3:0]])
  else $error("IN completion dropped outside a rewind");

  // Check that a resumed descriptor starts inside itself, and that a stream ring holds at
  // most nine completions, so no completion finds its queue full
  assert property (disable iff (!rst_n) in_desc_take |-> in_desc_skip <= in_desc_len)
  else $error("IN descriptor resumed past its end");
  for (genvar ep = 0; ep < 16; ep++) begin : g_stream_held
    assert property (disable iff (!rst_n) held_count_all[4*ep+:4] <= 4'd9)
    else $error("IN %0d holds more than nine stream completions", ep);
  end

  // Check that a stream ring's held count steps by at most one a cycle or empties, so that a
  // release never takes it below zero
  logic [4*16-1:0] held_count_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) held_count_q <= '0;
    else held_count_q <= held_count_all;
  end
  for (genvar ep = 0; ep < 16; ep++) begin : g_stream_step
    wire [4:0] held_now = {1'b0, held_count_all[4*ep+:4]};
    wire [4:0] held_before = {1'b0, held_count_q[4*ep+:4]};
    assert property (disable iff (!rst_n)
        held_now <= held_before + 5'd1 && (held_now == 5'd0 || held_now + 5'd1 >= held_before))
    else $error("IN %0d stream held count jumped by more than one", ep);
  end

  // Check that a stream ring with a descriptor handed back keeps its work: it is never idle to
  // the stream contexts, and no engine takes the descriptor while the stream is unloaded
  for (genvar ep = 0; ep < 16; ep++) begin : g_stream_handed
    assert property (disable iff (!rst_n) stream_in[ep] && in_handed[ep] |-> !ring_idle[ep])
    else $error("IN %0d: stream ring with a handed-back descriptor reported idle", ep);
    assert property (disable iff (!rst_n)
        in_desc_take && chan_ep_all[3:0] == ep && in_handed[ep] |-> !ring_hold[ep])
    else $error("IN %0d: handed-back descriptor taken while its stream is unloaded", ep);
    // Check that a rewind forgets the hand-back, and that a halt shows only after the
    // handed-back descriptor's status
    assert property (disable iff (!rst_n) in_forget[ep] |=> !in_handed[ep])
    else $error("IN %0d: hand-back kept through a rewind", ep);
    assert property (disable iff (!rst_n) halt_shown[ep] |-> !in_handed[ep])
    else $error("IN %0d: halt shown before the handed-back descriptor's status", ep);
  end

  // Check that the restart unit counts the held completions of a stream ring as the
  // held-status writer does, since the hand-back's status waits for that count
  for (genvar ep = 0; ep < 16; ep++) begin : g_unwritten
    assert property (disable iff (!rst_n)
        stream_in[ep] |-> {2'd0, unwritten_all[4*ep+:4]} == held_all[6*ep+:6])
    else $error("IN %0d: held completions counted apart from the held-status writer", ep);
  end

  // Check that the aborted status of a handed-back stream descriptor follows every held
  // completion of its ring
  assert property (disable iff (!rst_n)
      parked_take && !parked_ring[4] && stream_in[parked_ring[3:0]] |->
      held_all[6*parked_ring[3:0]+:6] == 6'd0)
  else $error("handed-back stream descriptor written before the held completions of its ring");

  // Check that a ring shows its halt only with every status in memory and with no place kept
  // that a later descriptor could resume
  for (genvar ring = 0; ring < 32; ring++) begin : g_halt_shown
    wire chan_on_ring = chan_active[ring/16] && chan_ep_all[4*(ring/16)+:4] == ring % 16;
    wire parked_here = (ring < 16) ? in_parked[ring%16] || in_park_abort[ring%16] :
        park_abort[ring%16];
    assert property (disable iff (!rst_n)
        halt_shown[ring] |-> !chan_on_ring && !parked_here && !retiring[ring] &&
            dequeue_all[16*ring+:16] == consumer_all[16*ring+:16])
    else $error("ring %0d shows its halt with a status still to write", ring);
    if (ring >= 16) begin : g_out
      assert property (disable iff (!rst_n) halt_shown[ring] |-> !out_parked[ring%16])
      else $error("OUT %0d keeps a parked place after its halt", ring % 16);
    end
  end
  for (genvar ep = 0; ep < 16; ep++) begin : g_out_halt_drop
    assert property (disable iff (!rst_n)
        halted[16+ep] && out_parked[ep] |=> !out_parked[ep])
    else $error("OUT %0d kept its parked place a cycle into a halt", ep);
  end

  // Check that CONSUMER holds while HALTED shows
  for (genvar ring = 0; ring < 32; ring++) begin : g_halt_consumer
    assert property (disable iff (!rst_n)
        halt_shown[ring] |=> consumer_all[16*ring+:16] == $past(consumer_all[16*ring+:16]))
    else $error("ring %0d moved CONSUMER while its halt showed", ring);
  end

  // Check that a write-back or fetch error stops the channel that serves the ring
  for (genvar dir = 0; dir < 2; dir++) begin : g_error_stop
    wire [3:0] served = chan_ep_all[4*dir+:4];
    assert property (disable iff (!rst_n)
        chan_active[dir] && !chan_release[dir] && error_stop[16*dir+served] |=> chan_stopping[dir])
    else $error("channel %0d kept its descriptors going after a write-back or fetch error", dir);
  end

  // Check that an abort or a halt of an IN ring with a descriptor handed back notes its aborted
  // status, that the halt stays until that status is written or a rewind forgets the descriptor,
  // and that the forget never meets the status write
  for (genvar ep = 0; ep < 16; ep++) begin : g_hand_back_halt
    assert property (disable iff (!rst_n)
        (in_abort_ring[ep] || halted[ep]) && in_handed[ep] |=> in_park_abort[ep] || !in_handed[ep])
    else $error("IN %0d: abort of a handed-back descriptor not noted", ep);
    assert property (disable iff (!rst_n) in_park_abort[ep] |-> in_handed[ep])
    else $error("IN %0d: aborted status noted with no descriptor handed back", ep);
    assert property (disable iff (!rst_n) halted[ep] && in_handed[ep] |=> halted[ep])
    else $error("IN %0d: halt cleared with a descriptor handed back", ep);
    assert property (disable iff (!rst_n)
        in_forget[ep] |-> !(parked_take && parked_ring == {1'b0, 4'(ep)}))
    else $error("IN %0d: rewind forget met the handed-back status write", ep);
  end

  // Check that CONSUMER never passes the completed index
  assert property (disable iff (!rst_n) wb_resp_valid |-> resp_consumer != resp_dequeue)
  else $error("CONSUMER passed the completed descriptors");

  // Check the engine handshakes
  assert property (disable iff (!rst_n) in_desc_take |-> in_desc_valid)
  else $error("IN engine took a descriptor that was not offered");

  assert property (disable iff (!rst_n) out_desc_take |-> out_desc_valid)
  else $error("OUT engine took a descriptor that was not offered");

  // Check that no release meets a take of the head, which would leave the take pointer ahead
  assert property (disable iff (!rst_n)
      !(in_desc_take && chan_release[0]) && !(out_desc_take && chan_release[1]))
  else $error("descriptor channel released its ring as the engine took a descriptor");

  assert property (disable iff (!rst_n) (chan_release & chan_desc_error) == 2'b00)
  else $error("descriptor channel released its ring as it completed a bad descriptor");

  // Check that an idle channel holds no abort or flush for the next ring
  assert property (disable iff (!rst_n) ((chan_stopping | chan_flushing) & ~chan_active) == 2'b00)
  else $error("descriptor channel kept an abort or flush with no ring");

  // Check that a channel keeps no descriptor fetch going once it has let its ring go
  assert property (disable iff (!rst_n) (chan_fetching & ~chan_active) == 2'b00)
  else $error("descriptor channel fetches with no ring");

  assert property (disable iff (!rst_n) in_done_valid && !in_done_ready |=> in_done_valid)
  else $error("IN completion withdrawn");

  assert property (disable iff (!rst_n) out_done_valid && !out_done_ready |=> out_done_valid)
  else $error("OUT completion withdrawn");

endmodule

bind az_dma_desc az_dma_desc_sva u_az_dma_desc_sva (
    .clk(clk),
    .rst_n(rst_n),
    .in_wr(g_chan[0].u_chan.wr_q),
    .in_take(g_chan[0].u_chan.take_q),
    .in_done(g_chan[0].u_chan.done_q),
    .out_wr(g_chan[1].u_chan.wr_q),
    .out_take(g_chan[1].u_chan.take_q),
    .out_done(g_chan[1].u_chan.done_q),
    .wb_resp_valid(resp_valid_q),
    .resp_consumer(u_index.consumer_q[resp_ring]),
    .resp_dequeue(u_index.dequeue_q[resp_ring]),
    .in_desc_take(in_desc_take),
    .in_desc_valid(in_desc_valid),
    .out_desc_take(out_desc_take),
    .out_desc_valid(out_desc_valid),
    .in_done_valid(in_done_valid),
    .in_done_ready(in_done_ready),
    .out_done_valid(out_done_valid),
    .out_done_ready(out_done_ready),
    .park_abort(park_abort_q),
    .park_close(park_close_q),
    .in_park_abort(in_park_abort_q),
    .in_park(in_park),
    .in_abort_ring(abort_ring[15:0]),
    .ring_hold(ring_hold),
    .wb_take(wb_take && !late_take),
    .wb_code(wb_code),
    .wb_len(wb_len),
    .halted(halted_q),
    .retiring(ring_retiring),
    .parked_take(parked_take),
    .chan_done_take(chan_done_take & {1'b1, ~iso_hold & ~in_silent}),
    .chan_active(chan_active),
    .chan_release(chan_release),
    .chan_fetching({
      g_chan[1].u_chan.fetch_state_q != 3'd0, g_chan[0].u_chan.fetch_state_q != 3'd0
    }),
    .chan_desc_error(chan_desc_error),
    .out_chan_ep(chan_ep[1]),
    .chan_ep_all({chan_ep[1], chan_ep[0]}),
    .late_take(late_take),
    .late_held(u_iso.held_q[late_ep_q]),
    .held_all({
      u_iso.held_q[15],
      u_iso.held_q[14],
      u_iso.held_q[13],
      u_iso.held_q[12],
      u_iso.held_q[11],
      u_iso.held_q[10],
      u_iso.held_q[9],
      u_iso.held_q[8],
      u_iso.held_q[7],
      u_iso.held_q[6],
      u_iso.held_q[5],
      u_iso.held_q[4],
      u_iso.held_q[3],
      u_iso.held_q[2],
      u_iso.held_q[1],
      u_iso.held_q[0]
    }),
    .in_rewind(in_rewind_all),
    // The count less a release not yet taken into it, as the rewind permission counts it
    .restart_negative(~u_restart.count_settled),
    .in_silent(in_silent),
    .in_done_written(in_done_written),
    .in_desc_skip(in_desc_skip),
    .in_desc_len(in_desc_len),
    .held_count_all(held_count_all),
    .stream_in(stream_in),
    .in_handed(u_restart.parked_here),
    .in_forget(stream_forget),
    .ring_idle(ring_idle[15:0]),
    .parked_ring(parked_ring_q),
    .unwritten_all({
      u_restart.unwritten_q[15],
      u_restart.unwritten_q[14],
      u_restart.unwritten_q[13],
      u_restart.unwritten_q[12],
      u_restart.unwritten_q[11],
      u_restart.unwritten_q[10],
      u_restart.unwritten_q[9],
      u_restart.unwritten_q[8],
      u_restart.unwritten_q[7],
      u_restart.unwritten_q[6],
      u_restart.unwritten_q[5],
      u_restart.unwritten_q[4],
      u_restart.unwritten_q[3],
      u_restart.unwritten_q[2],
      u_restart.unwritten_q[1],
      u_restart.unwritten_q[0]
    }),
    .halt_shown(u_index.halt_shown_q),
    .in_parked(in_parked),
    .out_parked(out_parked_all),
    .dequeue_all(dequeue_all),
    .consumer_all({
      u_index.consumer_q[31],
      u_index.consumer_q[30],
      u_index.consumer_q[29],
      u_index.consumer_q[28],
      u_index.consumer_q[27],
      u_index.consumer_q[26],
      u_index.consumer_q[25],
      u_index.consumer_q[24],
      u_index.consumer_q[23],
      u_index.consumer_q[22],
      u_index.consumer_q[21],
      u_index.consumer_q[20],
      u_index.consumer_q[19],
      u_index.consumer_q[18],
      u_index.consumer_q[17],
      u_index.consumer_q[16],
      u_index.consumer_q[15],
      u_index.consumer_q[14],
      u_index.consumer_q[13],
      u_index.consumer_q[12],
      u_index.consumer_q[11],
      u_index.consumer_q[10],
      u_index.consumer_q[9],
      u_index.consumer_q[8],
      u_index.consumer_q[7],
      u_index.consumer_q[6],
      u_index.consumer_q[5],
      u_index.consumer_q[4],
      u_index.consumer_q[3],
      u_index.consumer_q[2],
      u_index.consumer_q[1],
      u_index.consumer_q[0]
    }),
    .error_stop(error_stop_q),
    .chan_stopping({g_chan[1].u_chan.abort_q, g_chan[0].u_chan.abort_q}),
    .chan_flushing({g_chan[1].u_chan.flushing_q, g_chan[0].u_chan.flushing_q})
);
