// Endpoint buffer checker

module az_epbuf_sva #(
    parameter int IN_EPS  = 15,
    parameter int OUT_EPS = 15
) (
    input logic clk,
    input logic rst_n,
    input logic dib_valid,
    input logic dib_ready,
    input logic dib_commit,
    input logic [3:0] dib_ep,
    input logic [6:0] dib_word,
    input logic [10:0] dib_len,
    input logic dob_valid,
    input logic dob_ready,
    input logic dob_release,
    input logic [3:0] dob_ep,
    input logic [IN_EPS:0] epb_in_space,
    input logic [OUT_EPS:0] epb_out_avail,
    input logic [5*(OUT_EPS+1)-1:0] epb_out_free,
    input logic [5*(IN_EPS+1)-1:0] epb_in_filled,
    input logic prx_wr_valid,
    input logic [3:0] prx_wr_ep,
    input logic prx_commit_valid,
    input logic [3:0] prx_commit_ep,
    input logic ptx_send_valid,
    input logic [3:0] ptx_send_ep,
    input logic [IN_EPS:0] in_open_q,
    input logic [IN_EPS:0] in_stale_q,
    input logic [IN_EPS:0] in_iso_q,
    input logic [IN_EPS:0] in_enable_q,
    input logic epb_iso_done_valid,
    input logic dma_iso_done_ready,
    input logic [3:0] epb_iso_done_ep,
    input logic [10:0] epb_iso_done_len,
    input logic epb_iso_done_missed,
    input logic pep_in_drop_valid,
    input logic epb_in_drop_busy,
    input logic [IN_EPS:0] epb_in_drop_pending,
    input logic [4:0] in_fill_q[0:(1<<$clog2(IN_EPS+1))-1],
    input logic [4:0] in_ack_q[0:IN_EPS],
    input logic [3:0] dib_slot,
    input logic dib_store,
    input logic ptx_rd_valid,
    input logic [3:0] ptx_rd_ep,
    input logic [3:0] ptx_rd_slot,
    input logic ptx_rd_busy,
    input logic epb_in_rdata_valid
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // No slot is written before it has been released. The DMA sees a disable a
  // few cycles after the buffer and goes on filling until it aborts, so words
  // of a disabled endpoint are allowed. The buffer drops them, and the first
  // take after the endpoint is enabled again must start a new packet.
  a_dma_fill_free :
  assert property (dib_valid && dib_ready |-> epb_in_space[dib_ep] || !in_enable_q[dib_ep]);

  // Mark an endpoint whose packet was open or filled while it was disabled
  logic [IN_EPS:0] fill_open_q;
  logic [IN_EPS:0] fill_disabled_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_open_q <= '0;
      fill_disabled_q <= '0;
    end else begin
      for (int ep = 0; ep <= IN_EPS; ep++) begin
        if (dib_valid && dib_ready && dib_ep == ep) begin
          fill_open_q[ep] <= !dib_commit;
          fill_disabled_q[ep] <= !in_enable_q[ep] && !dib_commit;
        end else if (!in_enable_q[ep] && fill_open_q[ep]) begin
          fill_disabled_q[ep] <= 1'b1;
        end
      end
    end
  end

  a_disabled_fill_dropped :
  assert property (dib_valid && dib_ready && in_enable_q[dib_ep] && fill_disabled_q[dib_ep] |->
      (dib_commit ? dib_len == 11'd0 : dib_word == 7'd0));

  // No word of a disabled endpoint is stored, nor one of a packet that was
  // open across a disable
  a_disabled_not_stored :
  assert property (dib_store |-> in_enable_q[dib_ep] &&
      !(fill_disabled_q[dib_ep] && dib_word != 7'd0));

  // Note a commit that was offered while its endpoint was disabled
  logic commit_late_q;
  logic late_taken_q;
  logic [3:0] late_ep_q;
  logic [4:0] late_fill_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_late_q <= 1'b0;
      late_taken_q <= 1'b0;
      late_ep_q <= '0;
      late_fill_q <= '0;
    end else begin
      commit_late_q <= dib_valid && dib_commit && !dib_ready &&
          (commit_late_q || !in_enable_q[dib_ep]);
      late_taken_q <= dib_valid && dib_ready && dib_commit && commit_late_q && in_enable_q[dib_ep];
      late_ep_q <= dib_ep;
      late_fill_q <= in_fill_q[dib_ep];
    end
  end

  // Such a commit leaves the fill pointer where it was once it is taken
  a_late_commit_dropped :
  assert property (late_taken_q |-> !in_enable_q[late_ep_q] || in_fill_q[late_ep_q] == late_fill_q);

  // Note an item offered while its endpoint is disabled and held ever since
  logic [IN_EPS:0] held_disabled_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_disabled_q <= '0;
    end else begin
      for (int ep = 0; ep <= IN_EPS; ep++) begin
        held_disabled_q[ep] <= dib_valid && !dib_ready && dib_ep == ep &&
            (!in_enable_q[ep] || held_disabled_q[ep]);
      end
    end
  end

  // Such an item belongs to a packet begun before the disable. It is taken
  // while the buffer still sees the endpoint disabled, so it is never stored
  // or committed after the enable, however soon the enable follows.
  a_held_offer_disabled :
  assert property (dib_valid && held_disabled_q[dib_ep] |-> !in_enable_q[dib_ep]);

  a_prot_write_free :
  assert property (prx_wr_valid |-> epb_out_free[5*prx_wr_ep+:5] != 5'd0);
  a_prot_commit_free :
  assert property (prx_commit_valid |-> epb_out_free[5*prx_commit_ep+:5] != 5'd0);

  // Drains and sends use committed slots only
  a_drain_committed :
  assert property (dob_valid && dob_ready |-> epb_out_avail[dob_ep]);
  a_send_committed :
  assert property (ptx_send_valid |-> epb_in_filled[5*ptx_send_ep+:5] != 5'd0);

  // Handshakes hold their request until it is taken, except that the DMA
  // withdraws a drain request at a disable of its endpoint
  a_dib_hold :
  assert property (dib_valid && !dib_ready |=> dib_valid);
  a_dob_hold :
  assert property (dob_valid && !dob_ready |=> dob_valid || !epb_out_avail[$past(dob_ep)]);
  // Only a packet that is being filled can be stale
  a_stale_open :
  assert property ((in_stale_q & ~in_open_q) == '0);

  // A report of a packet that left names an isochronous endpoint and holds until taken
  a_report_iso :
  assert property (epb_iso_done_valid |-> in_iso_q[epb_iso_done_ep]);
  a_report_stable :
  assert property (epb_iso_done_valid && !dma_iso_done_ready ##1 epb_iso_done_valid |->
      $stable({epb_iso_done_ep, epb_iso_done_len, epb_iso_done_missed}));

  // The endpoint table hands over one drop at a time
  a_drop_one :
  assert property (pep_in_drop_valid |-> !epb_in_drop_busy);
  // No DP of an endpoint starts while a drop of its packets is held
  a_no_send_in_drop :
  assert property (ptx_send_valid |-> !epb_in_drop_pending[ptx_send_ep]);

  // The registered filled count follows the fill and acknowledge pointers
  for (genvar ep = 0; ep <= IN_EPS; ep++) begin : g_filled
    a_filled_count :
    assert property (epb_in_filled[5*ep+:5] == 5'(in_fill_q[ep] - in_ack_q[ep]));
  end

  // Queue the slot of every IN read until its data returns
  localparam int READS = 16;
  logic [7:0] read_slot_q[READS];
  logic [4:0] read_count_q;
  logic [3:0] read_head_q;
  logic [3:0] read_tail_q;
  logic fill_write;
  logic fill_hits_read;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_count_q <= '0;
      read_head_q <= '0;
      read_tail_q <= '0;
    end else begin
      if (ptx_rd_valid) begin
        read_slot_q[read_tail_q] <= {ptx_rd_ep, ptx_rd_slot};
        read_tail_q <= read_tail_q + 4'd1;
      end
      if (epb_in_rdata_valid) read_head_q <= read_head_q + 4'd1;
      read_count_q <= read_count_q + 5'(ptx_rd_valid) - 5'(epb_in_rdata_valid);
    end
  end

  // Match a fill write against the slot being read and every read in flight
  always_comb begin
    fill_write = dib_store;
    fill_hits_read = ptx_rd_busy && {ptx_rd_ep, ptx_rd_slot} == {dib_ep, dib_slot};
    for (int entry = 0; entry < READS; entry++) begin
      if (5'(entry) < read_count_q &&
          read_slot_q[4'(read_head_q + 4'(entry))] == {dib_ep, dib_slot}) begin
        fill_hits_read = 1'b1;
      end
    end
  end

  // Every read returns data once, and never more than the queue holds are in flight
  a_read_returns :
  assert property (epb_in_rdata_valid |-> read_count_q != '0);
  a_read_queue :
  assert property (read_count_q < 5'(READS));

  // No DMA word is stored in a slot that the transmitter still reads, counting
  // the reads in the buffer's read pipeline up to the cycle their data returns
  a_fill_after_read :
  assert property (fill_write |-> !fill_hits_read);

  a_known :
  assert property (!$isunknown({dib_valid, dob_valid, dib_commit, dob_release}));

endmodule

bind az_epbuf az_epbuf_sva #(
    .IN_EPS (IN_EPS),
    .OUT_EPS(OUT_EPS)
) u_az_epbuf_sva (
    .clk(clk),
    .rst_n(rst_n),
    .dib_valid(dib_valid),
    .dib_ready(dib_ready),
    .dib_commit(dib_commit),
    .dib_ep(dib_ep),
    .dib_word(dib_word),
    .dib_len(dib_len),
    .dob_valid(dob_valid),
    .dob_ready(dob_ready),
    .dob_release(dob_release),
    .dob_ep(dob_ep),
    .epb_in_space(epb_in_space),
    .epb_out_avail(epb_out_avail),
    .epb_out_free(epb_out_free),
    .epb_in_filled(epb_in_filled),
    .prx_wr_valid(prx_wr_valid),
    .prx_wr_ep(prx_wr_ep),
    .prx_commit_valid(prx_commit_valid),
    .prx_commit_ep(prx_commit_ep),
    .ptx_send_valid(ptx_send_valid),
    .ptx_send_ep(ptx_send_ep),
    .in_open_q(in_open_q),
    .in_stale_q(in_stale_q),
    .in_iso_q(in_iso_q),
    .in_enable_q(in_enable_q),
    .epb_iso_done_valid(epb_iso_done_valid),
    .dma_iso_done_ready(dma_iso_done_ready),
    .epb_iso_done_ep(epb_iso_done_ep),
    .epb_iso_done_len(epb_iso_done_len),
    .epb_iso_done_missed(epb_iso_done_missed),
    .pep_in_drop_valid(pep_in_drop_valid),
    .epb_in_drop_busy(epb_in_drop_busy),
    .epb_in_drop_pending(epb_in_drop_pending),
    .in_fill_q(in_fill_q),
    .in_ack_q(in_ack_q),
    .dib_slot(dib_slot),
    .dib_store(dib_store),
    .ptx_rd_valid(ptx_rd_valid),
    .ptx_rd_ep(ptx_rd_ep),
    .ptx_rd_slot(ptx_rd_slot),
    .ptx_rd_busy(ptx_rd_busy),
    .epb_in_rdata_valid(epb_in_rdata_valid)
);
