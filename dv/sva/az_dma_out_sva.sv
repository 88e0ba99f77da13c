// OUT data mover checker

module az_dma_out_sva #(
    parameter integer AXI_ADDR_W = 64,
    parameter integer KEPT_N = 16
) (
    input logic clk,
    input logic rst_n,
    input logic dob_valid,
    input logic dob_ready,
    input logic dob_release,
    input logic [3:0] dob_ep,
    input logic [6:0] dob_word,
    input logic dob_rdata_valid,
    input logic drain_void,
    input logic [3:0] reads,
    input logic data_req_valid,
    input logic [AXI_ADDR_W-1:0] data_req_addr,
    input logic [5:0] data_req_beats,
    input logic wd_valid,
    input logic wd_ready,
    input logic [63:0] wd_data,
    input logic [7:0] wd_strb,
    input logic in_send,
    input logic [55:0] addr_high_q,
    input logic [55:0] addr_high_next_q,
    input logic resume,
    input logic park,
    input logic resumed_q,
    input logic burst_empty,
    input logic packet_open_q,
    input logic marker_push,
    input logic error_stop,
    input logic head_valid_q,
    input logic head_take,
    input logic [63:0] head_data_q,
    input logic resp_valid,
    input logic burst_pop,
    input logic head_burst,
    input logic [2:0] held_count,
    input logic [KEPT_N-1:0] kept_valid_q,
    input logic [KEPT_N-1:0] kept_drop_q,
    input logic [KEPT_N-1:0] kept_abort,
    input logic kept_engine,
    input logic engine_busy,
    input logic keep,
    input logic release_ep,
    input logic dropping_q,
    input logic desc_take
);

  default clocking cb @(posedge clk);
  endclocking

  // Only a packet voided by a disable of its endpoint withdraws its request
  assert property (disable iff (!rst_n) dob_valid && !dob_ready |=> drain_void || dob_valid && $stable(
      dob_release
  ) && $stable(
      dob_ep
  ) && (dob_release || $stable(
      dob_word
  )))
  else $error("drain request changed before dob_ready");

  assert property (disable iff (!rst_n) reads <= 4'd8)
  else $error("more than eight buffer reads outstanding");

  assert property (disable iff (!rst_n) dob_rdata_valid |-> reads != 4'd0)
  else $error("buffer data with no read outstanding");

  assert property (disable iff (!rst_n)
      data_req_valid |-> data_req_beats != 6'd0 && data_req_beats <= 6'd32 &&
      ({1'b0, data_req_addr[11:0]} + {4'd0, data_req_beats, 3'd0}) <= 13'h1000)
  else $error("write request crosses 4 KB or is too long");

  assert property (disable iff (!rst_n) wd_valid && !wd_ready |=> wd_valid && $stable(
      wd_data
  ) && $stable(
      wd_strb
  ))
  else $error("write data changed before it was taken");

  // A void packet issues no further burst
  a_void_no_burst :
  assert property (@(posedge clk) disable iff (!rst_n) data_req_valid |-> !drain_void);

  // The page increment computed a cycle ahead is current whenever a burst is sent
  a_next_page :
  assert property (@(posedge clk) disable iff (!rst_n)
                   in_send |-> addr_high_next_q == addr_high_q + 56'd1);

  // Only a descriptor between packets is parked or taken up again
  a_park_between_packets :
  assert property (@(posedge clk) disable iff (!rst_n) (resume || park) |-> !packet_open_q);

  // A resumed descriptor takes its base before any record pops
  a_resume_base :
  assert property (@(posedge clk) disable iff (!rst_n) resumed_q |-> burst_empty);

  // Only a bus or data error cuts a packet whose write has begun
  a_abort_between_packets :
  assert property (@(posedge clk) disable iff (!rst_n) marker_push && packet_open_q |-> error_stop);

  // The packer's input register holds its word until the packer takes it
  a_head_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   head_valid_q && !head_take |=> head_valid_q && $stable(head_data_q));

  // Count write responses not yet taken by a burst record
  int untaken;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) untaken <= 0;
    else untaken <= untaken + (resp_valid ? 1 : 0) - ((burst_pop && head_burst) ? 1 : 0);
  end

  // A burst record retires only with a response
  a_resp_for_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
                   burst_pop && head_burst |-> untaken > 0 || resp_valid);

  // A burst record at the head takes a waiting response at once
  a_resp_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !burst_empty && head_burst && (untaken > 0 || resp_valid) |-> burst_pop);

  // The held responses are those no burst record has taken, so a record
  // without a burst never takes one and no response is dropped
  a_resp_held :
  assert property (@(posedge clk) disable iff (!rst_n) held_count == untaken);

  a_resp_room :
  assert property (@(posedge clk) disable iff (!rst_n) untaken <= 4);

  // A response never waits with no burst record queued
  a_resp_owner :
  assert property (@(posedge clk) disable iff (!rst_n) burst_empty |-> untaken == 0 && !resp_valid);

  // A kept place belongs to an endpoint the engine does not serve
  a_kept_not_served :
  assert property (@(posedge clk) disable iff (!rst_n) engine_busy |-> !kept_engine);

  // A place is kept only as its ring leaves the channel
  a_keep_at_release :
  assert property (@(posedge clk) disable iff (!rst_n)
                   keep |-> release_ep && packet_open_q ##1 !packet_open_q);

  // An abort or a halt before the take drops the kept place
  a_kept_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
                   |kept_abort |=> (kept_valid_q & $past(kept_abort)) == '0);

  // A dropped place is not kept at the same time
  a_kept_or_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) (kept_valid_q & kept_drop_q) == '0);

  // No descriptor is taken while the rest of a dropped packet is released
  a_drop_no_take :
  assert property (@(posedge clk) disable iff (!rst_n) dropping_q |-> !desc_take);

endmodule

bind az_dma_out az_dma_out_sva #(
    .AXI_ADDR_W(AXI_ADDR_W),
    .KEPT_N(OUT_P2)
) u_az_dma_out_sva (
    .clk(clk),
    .rst_n(rst_n),
    .dob_valid(dob_valid),
    .dob_ready(dob_ready),
    .dob_release(dob_release),
    .dob_ep(dob_ep),
    .dob_word(dob_word),
    .dob_rdata_valid(dob_rdata_valid),
    .drain_void(void_now),
    .reads(reads_q),
    .data_req_valid(data_req_valid),
    .data_req_addr(data_req_addr),
    .data_req_beats(data_req_beats),
    .wd_valid(wd_valid),
    .wd_ready(wd_ready),
    .wd_data(wd_data),
    .wd_strb(wd_strb),
    .in_send(issue_state_q == ISSUE_SEND),
    .addr_high_q(addr_high_q),
    .addr_high_next_q(addr_high_next),
    .resume(resume),
    .park(park),
    .resumed_q(resumed_q),
    .burst_empty(burst_empty),
    .packet_open_q(packet_open_q),
    .marker_push(marker_push),
    .error_stop(error_stop),
    .head_valid_q(head_valid_q),
    .head_take(head_take),
    .head_data_q(head_data_q),
    .resp_valid(resp_valid),
    .burst_pop(burst_pop),
    .head_burst(head_burst),
    .held_count(held_count_q),
    .kept_valid_q(kept_valid_q),
    .kept_drop_q(kept_drop_q),
    .kept_abort(({{(OUT_P2 - 1) {1'b0}}, kept_halt} << chan_index) | (OUT_P2)'(abort_ring)),
    .kept_engine(kept_valid_q[ep_q[OUT_IDX_W-1:0]]),
    .engine_busy(packet_open_q || issue_state_q != ISSUE_IDLE),
    .keep(keep),
    .release_ep(release_ep),
    .dropping_q(dropping_q),
    .desc_take(desc_take)
);
